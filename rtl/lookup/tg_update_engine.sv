// Update engine, the only writer of the tables. It keeps the master copy,
// runs learn requests in a pipeline with several in flight, and runs table
// commands, aging visits and learns that need a cuckoo walk one job at a time
// in the slow path, between learns. Every row written to the master goes to
// all copies as well, through a short write queue in each copy.
module tg_update_engine
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [31:0] global_aging_period,

    input tg_tbl_cmd_t ctrl_lookup_cmd,
    output tg_tbl_rsp_t lookup_ctrl_rsp,
    output logic lookup_ctrl_busy,

    input tg_learn_req_t queue_engine_learn,
    output logic engine_queue_pop,

    output logic init_active,
    output logic [TBL_ADDR_W-1:0] init_addr,
    output logic init_done,

    output logic engine_copy_post,
    output tg_tbl_write_t engine_copy_write,
    input logic [COPY_WRITE_DEPTH-1:0] copies_fill,

    output tg_event_t lookup_cpu_event,
    input logic cpu_lookup_event_ready,
    output logic engine_event_drop
);

  // Key under work and its buckets
  logic job_mc;
  tg_engine_key_t hash_key;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] uc_bucket;
  logic [WAYS-1:0][MC_BUCKET_W-1:0] mc_bucket;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] hash_bucket;

  tg_hash_pair u_hash_uc (
      .hash_key({hash_key.vid, hash_key.key}),
      .hash_bucket(uc_bucket)
  );

  tg_hash_pair #(
      .KEY_W  (MC_HASH_KEY_W),
      .BUCKETS(MC_BUCKETS),
      .INDEX_W(MC_BUCKET_W)
  ) u_hash_mc (
      .hash_key({hash_key.vid, hash_key.key[MC_GROUP_HASH_W-1:0]}),
      .hash_bucket(mc_bucket)
  );

  for (genvar way = 0; way < WAYS; way++) begin : g_bucket
    assign hash_bucket[way] = job_mc ? UC_BUCKET_W'(mc_bucket[way]) : uc_bucket[way];
  end

  // Master reads of whichever step is active
  tg_master_read_t front_master_read;
  tg_master_read_t walk_master_read;
  tg_master_read_t sweep_master_read;
  tg_master_read_t learn_master_read;
  tg_master_read_t master_read;

  always_comb begin
    master_read = front_master_read | walk_master_read | sweep_master_read | learn_master_read;
    if (master_read.read == '0) begin
      master_read.mc = job_mc;
    end
    for (int way = 0; way < WAYS; way++) begin
      if (!master_read.read[way]) begin
        master_read.bucket[way] = hash_bucket[way];
      end
    end
  end

  // Master copy
  logic [WAYS-1:0][UC_ROW_W-1:0] uc_rdata;
  logic [WAYS-1:0][MC_ROW_W-1:0] mc_rdata;
  logic [WAYS-1:0][ROW_W-1:0] row_rdata;
  tg_vlan_entry_t vlan_entry;
  tg_uc_entry_t uc_stash[STASH_ENTRIES];
  tg_mc_entry_t mc_stash[STASH_ENTRIES];
  tg_gen_entry_t stash_entry[STASH_ENTRIES];

  tg_table_store u_master (
      .clk(clk),
      .rst_n(rst_n),
      .store_init(init_active),
      .store_init_addr(init_addr),
      .store_write(engine_copy_post),
      .store_write_data(engine_copy_write),
      .store_read(master_read.read),
      .store_mc(master_read.mc),
      .store_bucket(master_read.bucket),
      .store_vlan_read(master_read.vlan_read),
      .store_vlan_addr(master_read.vlan_addr),
      .store_uc_rdata(uc_rdata),
      .store_mc_rdata(mc_rdata),
      .store_vlan_rdata(vlan_entry),
      .store_uc_stash(uc_stash),
      .store_mc_stash(mc_stash)
  );

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    assign row_rdata[way] = job_mc ? ROW_W'(mc_rdata[way]) : ROW_W'(uc_rdata[way]);
  end

  always_comb begin
    for (int slot = 0; slot < STASH_ENTRIES; slot++) begin
      stash_entry[slot] = job_mc ? mc_to_gen(mc_stash[slot]) : uc_to_gen(uc_stash[slot]);
    end
  end

  // Key search
  tg_gen_entry_t row_view[WAYS][BUCKET_ENTRIES];
  tg_engine_match_t search_match;
  tg_engine_free_t search_free;

  tg_engine_search u_search (
      .search_mc(job_mc),
      .search_rows(row_rdata),
      .search_stash(stash_entry),
      .search_vid(hash_key.vid),
      .search_key(hash_key.key),
      .search_view(row_view),
      .search_match(search_match),
      .search_free(search_free)
  );

  // Learn pipeline
  logic learn_enable;
  logic learn_idle;
  tg_row_write_req_t learn_write_req;
  tg_learn_req_t learn_walk_req;
  logic walk_pop;
  tg_event_t learn_event;

  tg_engine_learn u_learn (
      .clk(clk),
      .rst_n(rst_n),
      .learn_enable(learn_enable),
      .queue_engine_learn(queue_engine_learn),
      .engine_queue_pop(engine_queue_pop),
      .learn_master_read(learn_master_read),
      .master_uc_row(uc_rdata),
      .master_uc_stash(uc_stash),
      .learn_write_req(learn_write_req),
      .copies_fill(copies_fill),
      .engine_copy_post(engine_copy_post),
      .learn_walk_req(learn_walk_req),
      .walk_pop(walk_pop),
      .learn_event(learn_event),
      .learn_idle(learn_idle)
  );

  // Commands, aging turns and walking learns
  tg_row_write_req_t front_write_req;
  logic write_done;
  logic front_walk_idle;
  logic front_walk_start;
  tg_gen_entry_t front_walk_entry;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] front_walk_bucket;
  logic walk_front_key_load;
  tg_engine_key_t walk_front_key;
  logic walk_front_retry;
  tg_walk_result_t walk_front_result;
  logic front_sweep_grant;
  logic front_sweep_flush;
  logic sweep_front_pending;
  logic sweep_front_done;
  tg_event_t front_event;

  tg_engine_front u_front (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_lookup_cmd(ctrl_lookup_cmd),
      .lookup_ctrl_rsp(lookup_ctrl_rsp),
      .lookup_ctrl_busy(lookup_ctrl_busy),
      .queue_engine_learn(learn_walk_req),
      .engine_queue_pop(walk_pop),
      .init_done(init_done),
      .learn_idle(learn_idle),
      .front_learn_enable(learn_enable),
      .front_job_mc(job_mc),
      .front_hash_key(hash_key),
      .hash_bucket(hash_bucket),
      .front_master_read(front_master_read),
      .master_row(row_rdata),
      .master_stash(stash_entry),
      .master_vlan(vlan_entry),
      .search_view(row_view),
      .search_match(search_match),
      .search_free(search_free),
      .front_write_req(front_write_req),
      .write_done(write_done),
      .front_walk_idle(front_walk_idle),
      .front_walk_start(front_walk_start),
      .front_walk_entry(front_walk_entry),
      .front_walk_bucket(front_walk_bucket),
      .walk_front_key_load(walk_front_key_load),
      .walk_front_key(walk_front_key),
      .walk_front_retry(walk_front_retry),
      .walk_front_result(walk_front_result),
      .front_sweep_grant(front_sweep_grant),
      .front_sweep_flush(front_sweep_flush),
      .sweep_front_pending(sweep_front_pending),
      .sweep_front_done(sweep_front_done),
      .front_event(front_event)
  );

  // Cuckoo walk
  tg_row_write_req_t walk_write_req;

  tg_engine_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .front_walk_idle(front_walk_idle),
      .front_walk_start(front_walk_start),
      .front_walk_mc(job_mc),
      .front_walk_entry(front_walk_entry),
      .front_walk_bucket(front_walk_bucket),
      .hash_bucket(hash_bucket),
      .master_row(row_rdata),
      .search_view(row_view),
      .search_free(search_free),
      .walk_master_read(walk_master_read),
      .walk_write_req(walk_write_req),
      .write_done(write_done),
      .walk_front_key_load(walk_front_key_load),
      .walk_front_key(walk_front_key),
      .walk_front_retry(walk_front_retry),
      .walk_front_result(walk_front_result)
  );

  // Aging and flush
  tg_row_write_req_t sweep_write_req;
  tg_event_t sweep_event;

  tg_engine_sweep u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .global_aging_period(global_aging_period),
      .init_done(init_done),
      .front_sweep_grant(front_sweep_grant),
      .front_sweep_flush(front_sweep_flush),
      .sweep_front_pending(sweep_front_pending),
      .sweep_front_done(sweep_front_done),
      .sweep_master_read(sweep_master_read),
      .master_uc_row(uc_rdata),
      .master_uc_stash(uc_stash),
      .sweep_write_req(sweep_write_req),
      .write_done(write_done),
      .sweep_event(sweep_event)
  );

  // Row writes to the master and the copies
  tg_engine_broadcast u_broadcast (
      .clk(clk),
      .rst_n(rst_n),
      .learn_write_req(learn_write_req),
      .front_write_req(front_write_req),
      .walk_write_req(walk_write_req),
      .sweep_write_req(sweep_write_req),
      .write_done(write_done),
      .init_active(init_active),
      .init_addr(init_addr),
      .init_done(init_done),
      .engine_copy_post(engine_copy_post),
      .engine_copy_write(engine_copy_write),
      .copies_fill(copies_fill)
  );

  // Events towards the CPU port
  tg_event_t event_push;

  // The slow path starts only once every learn event has left, so the
  // three sources never push in one cycle
  always_comb begin
    event_push = learn_event;
    if (sweep_event.valid) begin
      event_push = sweep_event;
    end else if (front_event.valid) begin
      event_push = front_event;
    end
  end

  tg_event_queue u_event_queue (
      .clk(clk),
      .rst_n(rst_n),
      .queue_push(event_push.valid),
      .queue_push_event(event_push),
      .lookup_cpu_event(lookup_cpu_event),
      .cpu_lookup_event_ready(cpu_lookup_event_ready),
      .queue_drop(engine_event_drop)
  );

endmodule
