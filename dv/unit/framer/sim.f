rtl/tg_pkg.sv
rtl/common/tg_crc32_16.sv
rtl/egress/tg_egress_pkg.sv
rtl/egress/tg_framer.sv
rtl/chk/tg_framer_chk.sv
rtl/chk/tg_underrun_chk.sv
dv/common/tg_zlib_dpi_pkg.sv
dv/common/tg_zlib_dpi.c
dv/unit/framer/tb_framer.sv
