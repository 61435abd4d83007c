+define+TG_NUM_PORTS=8
rtl/tg_pkg.sv
rtl/common/tg_ram_1p.sv
rtl/common/tg_fifo_small.sv
rtl/common/tg_reset_stage.sv
rtl/lookup/tg_lookup_pkg.sv
rtl/lookup/tg_hash.sv
rtl/lookup/tg_hash_pair.sv
rtl/lookup/tg_parser.sv
rtl/lookup/tg_fwd_decide.sv
rtl/lookup/tg_lookup_copy.sv
rtl/lookup/tg_engine_search.sv
rtl/lookup/tg_age_timer.sv
rtl/lookup/tg_event_queue.sv
rtl/lookup/tg_table_store.sv
rtl/lookup/tg_engine_front.sv
rtl/lookup/tg_engine_learn.sv
rtl/lookup/tg_engine_walk.sv
rtl/lookup/tg_engine_sweep.sv
rtl/lookup/tg_engine_broadcast.sv
rtl/lookup/tg_update_engine.sv
rtl/lookup/tg_learn_queue.sv
rtl/lookup/tg_pulse_merge.sv
rtl/lookup/tg_lookup.sv
rtl/chk/tg_fifo_small_chk.sv
rtl/chk/tg_lookup_chk.sv
rtl/chk/tg_lookup_copy_chk.sv
rtl/chk/tg_lookup_engine_chk.sv
dv/common/tg_zlib_dpi_pkg.sv
dv/common/tg_zlib_dpi.c
dv/unit/lookup/tb_lookup.sv
