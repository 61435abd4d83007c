`verilator_config

// The package holds the constants of every unit and build, and no single build
// uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tg_pkg.sv"

// Only the egress reads the look-ahead free-running time of tg_time_t
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/tg_rx_mac.sv" -match "*'time_now'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpu/tg_cpu_inject.sv" -match "*'time_now'*"

// Each unit's own reset is sampled in disable iff by the checkers bound into
// the unit, which Verilator reports as a synchronous use of an asynchronous
// reset. No logic is built from that use.
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*'*.unit_rst_n'"
