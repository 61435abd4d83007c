rtl/tg_pkg.sv
rtl/common/tg_ram_1r1w.sv
rtl/common/tg_crc32_16.sv
rtl/common/tg_fifo_small.sv
rtl/common/tg_reset_stage.sv
rtl/cpu/tg_cpu_inject.sv
rtl/cpu/tg_cpu_extract.sv
rtl/cpu/tg_cpu_event_queue.sv
rtl/cpu/tg_cpu_stream_out.sv
rtl/cpu/tg_cpu_port.sv
rtl/chk/tg_fifo_small_chk.sv
rtl/chk/tg_cpu_port_chk.sv
rtl/chk/tg_cpu_fifo_chk.sv
rtl/chk/tg_cpu_event_chk.sv
dv/common/tg_zlib_dpi_pkg.sv
dv/common/tg_zlib_dpi.c
dv/unit/cpu_port/tb_cpu_port.sv
