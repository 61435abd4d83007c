rtl/tg_pkg.sv
rtl/common/tg_reset_stage.sv
rtl/xbar/tg_xbar_out.sv
rtl/xbar/tg_xbar.sv
rtl/chk/tg_xbar_chk.sv
dv/unit/xbar/tb_xbar.sv
