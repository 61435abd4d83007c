// Time base internals shared by its submodules
package tg_time_pkg;

  import tg_pkg::*;

  localparam int unsigned FULL_INCR_W = 64;

  // Full time
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0] ns;
    logic [FRAC_W-1:0] frac;
    logic [NS_W-1:0] fr_ns;
    logic [FRAC_W-1:0] fr_frac;
    logic [CYCLE_W-1:0] cycle;
  } tg_time_full_t;

  // Time of cycle n after reset at the reset increment, for the reset
  // values of registers that run ahead of the ports
  function automatic tg_time_full_t time_after_reset(int unsigned cycles);
    tg_time_full_t value;
    logic [FULL_INCR_W-1:0] total;
    total = FULL_INCR_W'(cycles) * {24'd0, INCR_NS_RESET, INCR_FRAC_RESET};
    value.sec = '0;
    value.ns = total[FULL_INCR_W-1:FRAC_W];
    value.frac = total[FRAC_W-1:0];
    value.fr_ns = total[FULL_INCR_W-1:FRAC_W];
    value.fr_frac = total[FRAC_W-1:0];
    value.cycle = CYCLE_W'(cycles);
    return value;
  endfunction

  // Port view of a full time
  function automatic tg_time_t port_view(tg_time_full_t value);
    tg_time_t view;
    view.sec = value.sec;
    view.ns = value.ns;
    view.frac = value.frac[FRAC_W-1-:STAMP_FRAC_W];
    view.fr = {value.fr_ns, value.fr_frac[FRAC_W-1-:STAMP_FRAC_W]};
    view.cycle = value.cycle;
    return view;
  endfunction

endpackage
