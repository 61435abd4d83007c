rtl/tg_pkg.sv
rtl/common/tg_crc32_16.sv
rtl/common/tg_reset_stage.sv
rtl/rx/tg_rx_decode.sv
rtl/rx/tg_rx_sof_stamp.sv
rtl/rx/tg_rx_fcs_check.sv
rtl/rx/tg_rx_out_queue.sv
rtl/rx/tg_rx_mac.sv
rtl/chk/tg_rx_mac_chk.sv
dv/common/tg_zlib_dpi_pkg.sv
dv/common/tg_zlib_dpi.c
dv/unit/rx_mac/tb_rx_mac.sv
