rtl/tg_pkg.sv
rtl/common/tg_crc32_16.sv
rtl/common/tg_ram_1r1w.sv
rtl/common/tg_reset_stage.sv
rtl/egress/tg_egress_pkg.sv
rtl/egress/tg_egress_fifo.sv
rtl/egress/tg_egress_parse.sv
rtl/egress/tg_departure_stamp.sv
rtl/egress/tg_ptp_patch.sv
rtl/egress/tg_editor_settings.sv
rtl/egress/tg_editor.sv
rtl/egress/tg_framer.sv
rtl/egress/tg_egress.sv
rtl/chk/tg_egress_chk.sv
rtl/chk/tg_egress_ptp_chk.sv
rtl/chk/tg_egress_fifo_chk.sv
rtl/chk/tg_framer_chk.sv
dv/common/tg_zlib_dpi_pkg.sv
dv/common/tg_zlib_dpi.c
dv/unit/egress/tb_egress.sv
