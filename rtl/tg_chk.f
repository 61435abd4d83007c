// Bound checker modules, read by simulation, lint and the proofs but never by synthesis
rtl/chk/tg_arbiter_chk.sv
rtl/chk/tg_cpu_event_chk.sv
rtl/chk/tg_cpu_fifo_chk.sv
rtl/chk/tg_cpu_port_chk.sv
rtl/chk/tg_ctrl_bank_chk.sv
rtl/chk/tg_ctrl_chk.sv
rtl/chk/tg_ctrl_counter_chk.sv
rtl/chk/tg_fifo_small_chk.sv
rtl/chk/tg_egress_chk.sv
rtl/chk/tg_egress_fifo_chk.sv
rtl/chk/tg_egress_ptp_chk.sv
rtl/chk/tg_framer_chk.sv
rtl/chk/tg_ibm_chk.sv
rtl/chk/tg_ibm_queues_chk.sv
rtl/chk/tg_lookup_chk.sv
rtl/chk/tg_lookup_copy_chk.sv
rtl/chk/tg_lookup_engine_chk.sv
rtl/chk/tg_rx_mac_chk.sv
rtl/chk/tg_time_base_chk.sv
rtl/chk/tg_xbar_chk.sv
rtl/chk/tg_page_life_chk.sv
rtl/chk/tg_egress_owner.sv
rtl/chk/tg_transfer_chk.sv
rtl/chk/tg_reset_chk.sv
rtl/chk/tg_underrun_chk.sv
rtl/chk/tg_launch_chk.sv
