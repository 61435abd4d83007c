// Sources of the proof harness: the 4-port build with 8 pages a port, its
// buffer managers, arbiter, crossbar and egress FIFOs, and narrowed RAMs
+define+TG_NUM_PORTS=4
+define+TG_PAGES_PER_PORT=8
+define+TG_FORMAL_TAG_W=4
+define+TG_FORMAL_RAM_ROWS=32
rtl/tg_pkg.sv

dv/formal/ram/tg_ram_1p.sv
dv/formal/ram/tg_ram_1r1w.sv
rtl/common/tg_reset_stage.sv

rtl/ibm/tg_ibm_pkg.sv
rtl/egress/tg_egress_pkg.sv

// Every other module is found by its file name
-y rtl/ibm
-y rtl/arb
-y rtl/xbar
-y rtl/egress
+libext+.sv

dv/formal/tg_formal_pattern.sv
dv/formal/tg_formal_source.sv
rtl/chk/tg_egress_owner.sv
dv/formal/tg_formal_exclusive.sv
dv/formal/tg_formal_arb_env.sv
dv/formal/tg_formal_sink.sv
dv/formal/tg_formal_pages.sv
dv/formal/tg_formal_top.sv
