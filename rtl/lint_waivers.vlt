`verilator_config

// The package holds the constants of every unit and build, and no single build
// uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tg_pkg.sv"
