rtl/tg_pkg.sv
rtl/common/tg_reset_stage.sv
rtl/arb/tg_round_robin_pick.sv
rtl/arb/tg_arb_fast.sv
rtl/arb/tg_arb_grant.sv
rtl/arb/tg_arb_request.sv
rtl/arb/tg_arb_accept.sv
rtl/arb/tg_arbiter.sv
rtl/chk/tg_arbiter_chk.sv
dv/unit/arbiter/tb_arbiter.sv
