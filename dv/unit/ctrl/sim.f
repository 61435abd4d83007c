rtl/tg_pkg.sv
rtl/common/tg_ram_1r1w.sv
rtl/common/tg_reset_stage.sv
rtl/ctrl/tg_axil_slave.sv
rtl/ctrl/tg_reg_file.sv
rtl/ctrl/tg_shadow.sv
rtl/ctrl/tg_stats.sv
rtl/ctrl/tg_counter_bank.sv
rtl/ctrl/tg_ctrl.sv
rtl/chk/tg_ctrl_chk.sv
rtl/chk/tg_ctrl_counter_chk.sv
rtl/chk/tg_ctrl_bank_chk.sv
dv/common/tg_zlib_dpi_pkg.sv
dv/common/tg_zlib_dpi.c
dv/unit/ctrl/tb_ctrl.sv
