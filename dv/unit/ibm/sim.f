rtl/tg_pkg.sv
rtl/common/tg_ram_1p.sv
rtl/common/tg_ram_1r1w.sv
rtl/common/tg_reset_stage.sv
rtl/ibm/tg_ibm_pkg.sv
rtl/ibm/tg_ibm_fifo.sv
rtl/ibm/tg_ibm_banks.sv
rtl/ibm/tg_ibm_free_list.sv
rtl/ibm/tg_ibm_bypass.sv
rtl/ibm/tg_ibm_writer.sv
rtl/ibm/tg_ibm_queues.sv
rtl/ibm/tg_ibm_reader.sv
rtl/ibm/tg_ibm.sv
rtl/chk/tg_ibm_chk.sv
rtl/chk/tg_ibm_queues_chk.sv
rtl/chk/tg_page_life_chk.sv
dv/unit/ibm/tb_ibm_frame.sv
dv/unit/ibm/tb_ibm_port.sv
dv/unit/ibm/tb_ibm.sv
