// Sources of the arbiter harness on the 4-port build
+define+TG_NUM_PORTS=4
+define+TG_PAGES_PER_PORT=8
rtl/tg_pkg.sv
rtl/common/tg_reset_stage.sv
-y rtl/arb
+libext+.sv
dv/formal/tg_formal_rounds.sv
rtl/chk/tg_egress_owner.sv
dv/formal/tg_formal_exclusive.sv
dv/formal/tg_formal_arb_env.sv
dv/formal/tg_formal_arb_top.sv
