rtl/tg_pkg.sv
rtl/common/tg_sync_2ff.sv
rtl/common/tg_reset_stage.sv
rtl/time/tg_time_pkg.sv
rtl/time/tg_time_counter.sv
rtl/time/tg_time_dist.sv
rtl/time/tg_time_pps.sv
rtl/time/tg_time_base.sv
rtl/chk/tg_time_base_chk.sv
dv/common/tg_zlib_dpi_pkg.sv
dv/common/tg_zlib_dpi.c
dv/unit/time_base/tb_time_base.sv
