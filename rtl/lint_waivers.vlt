`verilator_config

// The package holds the constants of every unit and build, and no single build
// uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tg_pkg.sv"

// Only the egress reads the look-ahead free-running time of tg_time_t
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/tg_rx_mac.sv" -match "*'time_now'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpu/tg_cpu_inject.sv" -match "*'time_now'*"
