// Sources of every build, package first, read by the three build files
rtl/tg_pkg.sv

rtl/common/tg_crc32_16.sv
rtl/common/tg_fifo_small.sv
rtl/common/tg_ram_1p.sv
rtl/common/tg_ram_1r1w.sv
rtl/common/tg_reset_stage.sv
rtl/common/tg_sync_2ff.sv

rtl/rx/tg_rx_decode.sv
rtl/rx/tg_rx_fcs_check.sv
rtl/rx/tg_rx_mac.sv
rtl/rx/tg_rx_out_queue.sv
rtl/rx/tg_rx_sof_stamp.sv

rtl/time/tg_time_pkg.sv
rtl/time/tg_time_base.sv
rtl/time/tg_time_counter.sv
rtl/time/tg_time_dist.sv
rtl/time/tg_time_pps.sv

rtl/lookup/tg_lookup_pkg.sv
rtl/lookup/tg_age_timer.sv
rtl/lookup/tg_engine_broadcast.sv
rtl/lookup/tg_engine_front.sv
rtl/lookup/tg_engine_learn.sv
rtl/lookup/tg_engine_search.sv
rtl/lookup/tg_engine_sweep.sv
rtl/lookup/tg_engine_walk.sv
rtl/lookup/tg_event_queue.sv
rtl/lookup/tg_fwd_decide.sv
rtl/lookup/tg_hash.sv
rtl/lookup/tg_hash_pair.sv
rtl/lookup/tg_learn_queue.sv
rtl/lookup/tg_lookup.sv
rtl/lookup/tg_lookup_copy.sv
rtl/lookup/tg_table_store.sv
rtl/lookup/tg_parser.sv
rtl/lookup/tg_pulse_merge.sv
rtl/lookup/tg_update_engine.sv

rtl/ibm/tg_ibm_pkg.sv
rtl/ibm/tg_ibm.sv
rtl/ibm/tg_ibm_banks.sv
rtl/ibm/tg_ibm_bypass.sv
rtl/ibm/tg_ibm_fifo.sv
rtl/ibm/tg_ibm_free_list.sv
rtl/ibm/tg_ibm_queues.sv
rtl/ibm/tg_ibm_reader.sv
rtl/ibm/tg_ibm_writer.sv

rtl/arb/tg_arb_accept.sv
rtl/arb/tg_arb_fast.sv
rtl/arb/tg_arb_grant.sv
rtl/arb/tg_arb_request.sv
rtl/arb/tg_arbiter.sv
rtl/arb/tg_round_robin_pick.sv

rtl/xbar/tg_xbar.sv
rtl/xbar/tg_xbar_out.sv

rtl/egress/tg_egress_pkg.sv
rtl/egress/tg_departure_stamp.sv
rtl/egress/tg_editor_settings.sv
rtl/egress/tg_editor.sv
rtl/egress/tg_egress.sv
rtl/egress/tg_egress_fifo.sv
rtl/egress/tg_egress_parse.sv
rtl/egress/tg_framer.sv
rtl/egress/tg_ptp_patch.sv

rtl/cpu/tg_cpu_event_queue.sv
rtl/cpu/tg_cpu_extract.sv
rtl/cpu/tg_cpu_inject.sv
rtl/cpu/tg_cpu_port.sv
rtl/cpu/tg_cpu_stream_out.sv

rtl/ctrl/tg_axil_slave.sv
rtl/ctrl/tg_counter_bank.sv
rtl/ctrl/tg_ctrl.sv
rtl/ctrl/tg_reg_file.sv
rtl/ctrl/tg_shadow.sv
rtl/ctrl/tg_stats.sv

rtl/top/tg_switch.sv
