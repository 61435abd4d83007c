# RAM macros in columns along the left and right sides of the core

# The register file's pins lie along its left edge (R0) at a fine pitch. The
# columns at the right side keep R0 and those at the left are mirrored (MY),
# so every pin faces the standard cells. Each pin is centred between two M5
# tracks: with the pins under a track the router left about 1,700 faults on
# the CPU port, and about 150 with them halfway between, which the M5
# blockage at the end clears.
set track_offset 0.012
set track_pitch 0.048
set pin_width 0.024

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr { [$core xMin] / double($dbu) }]
set core_right [expr { [$core xMax] / double($dbu) }]
set core_bottom [expr { ceil([$core yMin] / double($dbu) / $track_pitch) * $track_pitch }]
set core_top [expr { [$core yMax] / double($dbu) }]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Moves x down until the pin centre at x + pin_offset lies halfway between tracks
proc tg_snap { x pin_offset } {
  global track_offset track_pitch
  set half [expr { $track_offset + $track_pitch / 2.0 }]
  set steps [expr { floor(($x + $pin_offset - $half) / $track_pitch) }]
  return [expr { $half + $steps * $track_pitch - $pin_offset }]
}

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# Fill a column bottom to top, then start the next one further in, taking
# the right and left sides in turn
set side_x [dict create right $core_right left $core_left]
set side_y [dict create right $core_bottom left $core_bottom]
set side_width [dict create right 0.0 left 0.0]
set side right
foreach entry $macros {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [expr { [$master getWidth] / double($dbu) }]
  set height [expr { [$master getHeight] / double($dbu) }]

  if { [dict get $side_y $side] + $height > $core_top } {
    set step [expr { [dict get $side_width $side] + 2 * $halo_x }]
    if { $side eq "right" } {
      dict set side_x right [expr { [dict get $side_x right] - $step }]
    } else {
      dict set side_x left [expr { [dict get $side_x left] + $step }]
    }
    dict set side_y $side $core_bottom
    dict set side_width $side 0.0
  }
  if { [dict get $side_width $side] < $width } {
    dict set side_width $side $width
  }

  if { $side eq "right" } {
    set x [tg_snap [expr { [dict get $side_x right] - $width }] [expr { $pin_width / 2 }]]
    set orientation R0
  } else {
    set pin_offset [expr { $width - $pin_width / 2 }]
    set x [expr { [tg_snap [dict get $side_x left] $pin_offset] + $track_pitch }]
    set orientation MY
  }
  set y [dict get $side_y $side]
  if { $x < $core_left || $x + $width > $core_right } {
    error "macro [$inst getName] does not fit in the core"
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation -exact
  dict set side_y $side [expr { $y + $height }]

  set side [expr { $side eq "right" ? "left" : "right" }]
}

# M5 keep-out inside the pin edge
#
# Without it the router drops some pins' vias onto the first M5 track inside
# the macro and pads their M4 for minimum area further in, onto the ends of the
# macro's own M4 power stripes. The blockage moves those vias to tracks outside
# the macro, and starts 30 nm in so that a via on the first of them keeps its
# M5 spacing.
set keepout_gap 0.030
set keepout_depth 0.300
set m5 [[ord::get_db_tech] findLayer M5]

foreach entry $macros {
  set inst [lindex $entry 1]
  set box [$inst getBBox]
  set pin_left {}
  set pin_right {}
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] in {POWER GROUND} } {
      continue
    }
    set pin_box [$iterm getBBox]
    if { $pin_left eq "" || [$pin_box xMin] < $pin_left } {
      set pin_left [$pin_box xMin]
    }
    if { $pin_right eq "" || [$pin_box xMax] > $pin_right } {
      set pin_right [$pin_box xMax]
    }
  }

  set gap [expr { round($keepout_gap * $dbu) }]
  set depth [expr { round($keepout_depth * $dbu) }]
  if { $pin_left == [$box xMin] } {
    set x1 [expr { [$box xMin] + $gap }]
    set x2 [expr { [$box xMin] + $depth }]
  } elseif { $pin_right == [$box xMax] } {
    set x1 [expr { [$box xMax] - $depth }]
    set x2 [expr { [$box xMax] - $gap }]
  } else {
    error "macro [$inst getName] has no pin edge on its left or right side"
  }
  odb::dbObstruction_create $block $m5 $x1 [$box yMin] $x2 [$box yMax]
}
