// Update engine, the only writer of the tables. It keeps the master copy,
// runs table commands, learn requests and the aging sweep one job at a time,
// and sends every row it writes to the master to all copies as well, one
// write at a time, waiting until each copy has applied it. Cuckoo insertion
// first walks a path of at most MAX_MOVES victims without writing, then
// writes it from the far end back, so each moved entry lands in its new row
// before the write of its old row replaces it.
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
    input logic copies_pending,

    output tg_event_t lookup_cpu_event,
    input logic cpu_lookup_event_ready,
    output logic engine_event_drop
);

  localparam int unsigned DEPTH_W = $clog2(MAX_MOVES + 1);
  localparam int unsigned STEP_W = $clog2(MAX_MOVES);
  localparam int unsigned TRIES_W = $clog2(WALK_TRIES);

  typedef enum logic [4:0] {
    ST_INIT,
    ST_IDLE,
    ST_KEY_READ,
    ST_KEY_MATCH,
    ST_WALK_READ,
    ST_WALK_CHECK,
    ST_EXEC_READ,
    ST_EXEC_MODIFY,
    ST_WRITE,
    ST_WAIT,
    ST_INDEX_READ,
    ST_INDEX_DATA,
    ST_VLAN_READ,
    ST_VLAN_DATA,
    ST_SWEEP_READ,
    ST_SWEEP_DATA,
    ST_SWEEP_EVENT,
    ST_SWEEP_NEXT,
    ST_FINISH
  } tg_engine_state_e;

  typedef enum logic [1:0] {
    JOB_CMD,
    JOB_LEARN,
    JOB_AGE,
    JOB_FLUSH
  } tg_job_e;

  tg_engine_state_e state_q;
  tg_engine_state_e resume_q;
  tg_job_e job_q;

  // Hashes of the key under work
  logic [VID_W-1:0] hash_vid_q;
  logic [MAC_W-1:0] hash_key_q;
  logic job_mc_q;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] uc_bucket;
  logic [WAYS-1:0][MC_BUCKET_W-1:0] mc_bucket;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] hash_bucket;

  tg_hash #(
      .KEY_W(UC_KEY_W),
      .POLY(HASH_POLY_WAY0),
      .SEED(HASH_SEED_WAY0),
      .BUCKETS(UC_BUCKETS),
      .INDEX_W(UC_BUCKET_W)
  ) u_hash_uc0 (
      .hash_key  ({hash_vid_q, hash_key_q}),
      .hash_index(uc_bucket[0])
  );

  tg_hash #(
      .KEY_W(UC_KEY_W),
      .POLY(HASH_POLY_WAY1),
      .SEED(HASH_SEED_WAY1),
      .BUCKETS(UC_BUCKETS),
      .INDEX_W(UC_BUCKET_W)
  ) u_hash_uc1 (
      .hash_key  ({hash_vid_q, hash_key_q}),
      .hash_index(uc_bucket[1])
  );

  tg_hash #(
      .KEY_W(MC_HASH_KEY_W),
      .POLY(HASH_POLY_WAY0),
      .SEED(HASH_SEED_WAY0),
      .BUCKETS(MC_BUCKETS),
      .INDEX_W(MC_BUCKET_W)
  ) u_hash_mc0 (
      .hash_key  ({hash_vid_q, hash_key_q[MC_GROUP_HASH_W-1:0]}),
      .hash_index(mc_bucket[0])
  );

  tg_hash #(
      .KEY_W(MC_HASH_KEY_W),
      .POLY(HASH_POLY_WAY1),
      .SEED(HASH_SEED_WAY1),
      .BUCKETS(MC_BUCKETS),
      .INDEX_W(MC_BUCKET_W)
  ) u_hash_mc1 (
      .hash_key  ({hash_vid_q, hash_key_q[MC_GROUP_HASH_W-1:0]}),
      .hash_index(mc_bucket[1])
  );

  for (genvar way = 0; way < WAYS; way++) begin : g_bucket
    assign hash_bucket[way] = job_mc_q ? UC_BUCKET_W'(mc_bucket[way]) : uc_bucket[way];
  end

  // Job registers
  logic cmd_active_q;
  tg_tbl_cmd_t cmd_q;
  tg_gen_entry_t job_entry_q;
  tg_tbl_rsp_t rsp_q;
  tg_event_t event_q;
  tg_tbl_write_t write_q;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] bucket_q;
  logic [ROW_W-1:0] sweep_row_q;
  logic [BUCKET_ENTRIES-1:0] sweep_aged_q;
  logic [AGE_SLOT_W-1:0] sweep_slot_q;
  logic index_way_q;
  logic index_stash_q;
  logic [UC_BUCKET_W-1:0] index_bucket_q;
  logic [SLOT_W-1:0] index_slot_q;
  logic [15:0] lfsr_q;

  // Cuckoo path: row positions 0..depth, victims 0..depth-1
  logic path_way_q[MAX_MOVES+1];
  logic [UC_BUCKET_W-1:0] path_bucket_q[MAX_MOVES+1];
  logic [SLOT_W-1:0] path_slot_q[MAX_MOVES+1];
  tg_gen_entry_t path_entry_q[MAX_MOVES];
  logic [DEPTH_W-1:0] depth_q;
  logic [DEPTH_W-1:0] exec_step_q;
  logic walk_way_q;
  logic [TRIES_W-1:0] walk_tries_q;

  // Init
  logic [TBL_ADDR_W-1:0] init_addr_q;
  logic init_done_q;

  assign init_active = (state_q == ST_INIT);
  assign init_addr   = init_addr_q;
  assign init_done   = init_done_q;

  // Sweep position
  logic sweep_stash;
  logic [STASH_W-1:0] sweep_stash_slot;
  logic sweep_way;
  logic [UC_BUCKET_W-1:0] sweep_bucket;

  // Master copy
  logic [WAYS-1:0] master_read;
  logic master_mc;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] master_bucket;
  logic master_vlan_read;
  logic [WAYS-1:0][UC_ROW_W-1:0] uc_rdata;
  logic [WAYS-1:0][MC_ROW_W-1:0] mc_rdata;
  logic [WAYS-1:0][ROW_W-1:0] row_rdata;
  tg_vlan_entry_t vlan_entry;
  tg_uc_entry_t uc_stash_q[STASH_ENTRIES];
  tg_mc_entry_t mc_stash_q[STASH_ENTRIES];

  // Rows each state reads
  always_comb begin
    master_read = '0;
    master_mc = job_mc_q;
    master_bucket = hash_bucket;
    master_vlan_read = 1'b0;
    unique case (state_q)
      ST_KEY_READ: begin
        master_read = '1;
      end
      ST_WALK_READ: begin
        master_read[walk_way_q] = 1'b1;
      end
      ST_EXEC_READ: begin
        master_read[path_way_q[exec_step_q]]   = 1'b1;
        master_bucket[path_way_q[exec_step_q]] = path_bucket_q[exec_step_q];
      end
      ST_INDEX_READ: begin
        master_read[index_way_q]   = 1'b1;
        master_bucket[index_way_q] = index_bucket_q;
      end
      ST_VLAN_READ: begin
        master_vlan_read = 1'b1;
      end
      ST_SWEEP_READ: begin
        master_mc = 1'b0;
        master_read[sweep_way] = !sweep_stash;
        master_bucket[sweep_way] = sweep_bucket;
      end
      default: begin
      end
    endcase
  end

  tg_master_store u_master (
      .clk(clk),
      .rst_n(rst_n),
      .store_init(state_q == ST_INIT),
      .store_init_addr(init_addr_q),
      .store_write(state_q == ST_WRITE),
      .store_write_data(write_q),
      .store_read(master_read),
      .store_mc(master_mc),
      .store_bucket(master_bucket),
      .store_vlan_read(master_vlan_read),
      .store_vlan_addr(cmd_q.vid),
      .store_uc_rdata(uc_rdata),
      .store_mc_rdata(mc_rdata),
      .store_vlan_rdata(vlan_entry),
      .store_uc_stash(uc_stash_q),
      .store_mc_stash(mc_stash_q)
  );

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    assign row_rdata[way] = job_mc_q ? ROW_W'(mc_rdata[way]) : ROW_W'(uc_rdata[way]);
  end

  // Search of the rows just read and the stash
  tg_gen_entry_t stash_entry[STASH_ENTRIES];
  tg_gen_entry_t row_view[WAYS][BUCKET_ENTRIES];
  logic found;
  logic found_stash;
  logic found_way;
  logic [SLOT_W-1:0] found_slot;
  logic [STASH_W-1:0] found_stash_slot;
  tg_gen_entry_t found_entry;
  logic [WAYS-1:0] row_has_free;
  logic [WAYS-1:0][SLOT_W-1:0] row_free_slot;
  logic stash_has_free;
  logic [STASH_W-1:0] stash_free_slot;

  always_comb begin
    for (int slot = 0; slot < STASH_ENTRIES; slot++) begin
      stash_entry[slot] = job_mc_q ? mc_to_gen(mc_stash_q[slot]) : uc_to_gen(uc_stash_q[slot]);
    end
  end

  tg_engine_search u_search (
      .search_mc(job_mc_q),
      .search_rows(row_rdata),
      .search_stash(stash_entry),
      .search_vid(hash_vid_q),
      .search_key(hash_key_q),
      .search_view(row_view),
      .search_found(found),
      .search_found_stash(found_stash),
      .search_found_way(found_way),
      .search_found_slot(found_slot),
      .search_found_stash_slot(found_stash_slot),
      .search_found_entry(found_entry),
      .search_row_has_free(row_has_free),
      .search_row_free_slot(row_free_slot),
      .search_stash_has_free(stash_has_free),
      .search_stash_free_slot(stash_free_slot)
  );

  // Software index of a bucket slot or stash slot
  function automatic logic [TBL_INDEX_W-1:0] slot_index(
      logic mc, logic way, logic [UC_BUCKET_W-1:0] bucket, logic [SLOT_W-1:0] slot);
    logic [TBL_INDEX_W-1:0] base;
    base = way ? (mc ? TBL_INDEX_W'(MC_WAY_ENTRIES) : TBL_INDEX_W'(UC_WAY_ENTRIES)) : '0;
    return base + TBL_INDEX_W'({bucket, slot});
  endfunction

  function automatic logic [TBL_INDEX_W-1:0] stash_index(logic mc, logic [STASH_W-1:0] slot);
    return (mc ? TBL_INDEX_W'(MC_STASH_BASE) : TBL_INDEX_W'(UC_STASH_BASE)) + TBL_INDEX_W'(slot);
  endfunction

  // Response fields of an entry
  function automatic tg_tbl_rsp_t entry_rsp(tg_tbl_rsp_t rsp, tg_gen_entry_t entry, logic mc);
    tg_tbl_rsp_t result;
    result = rsp;
    result.valid_entry = entry.valid;
    result.vid = entry.vid;
    result.key = mc ? {{(MAC_W - IP_W) {1'b0}}, entry.key[IP_W-1:0]} : entry.key;
    result.map = entry.map;
    result.port = entry.port;
    result.is_static = entry.is_static;
    result.hit = entry.hit;
    return result;
  endfunction

  // Entry after an insert over it or a learn of it
  tg_gen_entry_t found_updated;

  always_comb begin
    found_updated = job_entry_q;
    if (job_q == JOB_LEARN) begin
      found_updated = found_entry;
      found_updated.hit = 1'b1;
      if (!found_entry.is_static) begin
        found_updated.port = job_entry_q.port;
      end
    end
  end

  // Walk bookkeeping
  logic walk_repeat;
  logic [SLOT_W-1:0] victim_slot;
  tg_gen_entry_t victim_entry;
  tg_gen_entry_t exec_entry;
  logic [ROW_W-1:0] exec_row;

  always_comb begin
    walk_repeat = 1'b0;
    for (int step = 0; step < MAX_MOVES; step++) begin
      if ((DEPTH_W'(step) < depth_q) && (path_way_q[step] == walk_way_q) &&
          (path_bucket_q[step] == hash_bucket[walk_way_q])) begin
        walk_repeat = 1'b1;
      end
    end
    victim_slot = lfsr_q[SLOT_W:1];
    victim_entry = (state_q == ST_KEY_MATCH) ? row_view[lfsr_q[0]][victim_slot] :
        row_view[walk_way_q][victim_slot];
    exec_entry = (exec_step_q == '0) ? job_entry_q : path_entry_q[STEP_W'(exec_step_q-DEPTH_W'(1))];
    exec_row = row_replace(job_mc_q, row_rdata[path_way_q[exec_step_q]], path_slot_q[exec_step_q],
                           exec_entry);
  end

  // Aging sweep rows
  logic [ROW_W-1:0] sweep_row_in;
  logic [ROW_W-1:0] sweep_row_out;
  logic [BUCKET_ENTRIES-1:0] sweep_aged;
  logic sweep_changed;

  always_comb begin
    sweep_stash = sweep_slot_q >= AGE_SLOT_W'(AGE_ROWS);
    sweep_stash_slot = STASH_W'(sweep_slot_q - AGE_SLOT_W'(AGE_ROWS));
    sweep_way = sweep_slot_q >= AGE_SLOT_W'(UC_BUCKETS);
    sweep_bucket = sweep_way ? UC_BUCKET_W'(sweep_slot_q - AGE_SLOT_W'(UC_BUCKETS)) :
        sweep_slot_q[UC_BUCKET_W-1:0];
    if (sweep_stash) begin
      sweep_row_in = row_replace(1'b0, '0, '0, uc_to_gen(uc_stash_q[sweep_stash_slot]));
    end else begin
      sweep_row_in = ROW_W'(uc_rdata[sweep_way]);
    end
    sweep_row_out = sweep_row_in;
    sweep_aged = '0;
    sweep_changed = 1'b0;
    for (int slot = 0; slot < BUCKET_ENTRIES; slot++) begin
      tg_gen_entry_t entry;
      entry = row_entry(1'b0, sweep_row_in, SLOT_W'(slot));
      if (entry.valid && !entry.is_static) begin
        sweep_changed = 1'b1;
        if ((job_q == JOB_AGE) && entry.hit) begin
          entry.hit = 1'b0;
        end else begin
          entry.valid = 1'b0;
          sweep_aged[slot] = (job_q == JOB_AGE);
        end
        sweep_row_out = row_replace(1'b0, sweep_row_out, SLOT_W'(slot), entry);
      end
    end
  end

  // Aging clock and the row it asks for
  logic age_tick;
  logic [AGE_SLOT_W-1:0] age_tick_slot;
  logic age_pending_q;
  logic [AGE_SLOT_W-1:0] age_target_q;

  tg_age_timer u_age_timer (
      .clk(clk),
      .rst_n(rst_n),
      .timer_enable(init_done_q),
      .timer_period(global_aging_period),
      .timer_tick(age_tick),
      .timer_slot(age_tick_slot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_pending_q <= 1'b0;
      age_target_q  <= '0;
    end else begin
      if (age_tick && (age_tick_slot < AGE_SLOT_W'(AGE_SLOTS))) begin
        age_pending_q <= 1'b1;
        age_target_q  <= age_tick_slot;
      end else if ((state_q == ST_IDLE) && !cmd_q.valid && !queue_engine_learn.valid) begin
        age_pending_q <= 1'b0;
      end
    end
  end

  // Event queue towards the CPU port
  logic event_push;
  tg_event_t event_push_data;

  tg_event_queue u_event_queue (
      .clk(clk),
      .rst_n(rst_n),
      .queue_push(event_push),
      .queue_push_event(event_push_data),
      .lookup_cpu_event(lookup_cpu_event),
      .cpu_lookup_event_ready(cpu_lookup_event_ready),
      .queue_drop(engine_event_drop)
  );

  // Lowest aged slot of a sweep row
  logic [SLOT_W-1:0] aged_slot;
  // Only the key and port of an aged entry go into its event
  /* verilator lint_off UNUSEDSIGNAL */
  tg_gen_entry_t aged_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    aged_slot = '0;
    for (int slot = BUCKET_ENTRIES - 1; slot >= 0; slot--) begin
      if (sweep_aged_q[slot]) begin
        aged_slot = SLOT_W'(slot);
      end
    end
    aged_entry = row_entry(1'b0, sweep_row_q, aged_slot);
    event_push = 1'b0;
    event_push_data = '0;
    if (state_q == ST_SWEEP_EVENT && (sweep_aged_q != '0)) begin
      event_push = 1'b1;
      event_push_data.valid = 1'b1;
      event_push_data.kind = EVT_AGED;
      event_push_data.vid = aged_entry.vid;
      event_push_data.mac = aged_entry.key;
      event_push_data.port = aged_entry.port;
      event_push_data.old_port = aged_entry.port;
    end else if (state_q == ST_FINISH && event_q.valid) begin
      event_push = 1'b1;
      event_push_data = event_q;
    end
  end

  // Row write of one entry to a bucket slot or the stash
  function automatic tg_tbl_write_t slot_write(logic mc, logic way, logic [UC_BUCKET_W-1:0] bucket,
                                               logic [ROW_W-1:0] row, logic [SLOT_W-1:0] slot,
                                               tg_gen_entry_t entry);
    tg_tbl_write_t write;
    write.table_sel = mc ? TBL_MC : TBL_UC;
    write.stash = 1'b0;
    write.way = way;
    write.addr = TBL_ADDR_W'(bucket);
    write.data = row_replace(mc, row, slot, entry);
    return write;
  endfunction

  function automatic tg_tbl_write_t stash_write(logic mc, logic [STASH_W-1:0] slot,
                                                tg_gen_entry_t entry);
    tg_tbl_write_t write;
    write.table_sel = mc ? TBL_MC : TBL_UC;
    write.stash = 1'b1;
    write.way = 1'b0;
    write.addr = TBL_ADDR_W'(slot);
    write.data = stash_data(mc, entry);
    return write;
  endfunction

  // Copies take the row write while it is posted and pending
  assign engine_copy_write = write_q;
  assign engine_copy_post = (state_q == ST_WRITE);
  assign engine_queue_pop = (state_q == ST_IDLE) && init_done_q && !cmd_q.valid &&
      queue_engine_learn.valid;
  assign lookup_ctrl_busy = !init_done_q || cmd_q.valid || cmd_active_q;

  // Index decode for read by index
  logic [TBL_INDEX_W-1:0] index_way_entries;
  logic [TBL_INDEX_W-1:0] index_stash_base;
  logic [TBL_INDEX_W-1:0] index_in_way;

  always_comb begin
    index_way_entries = (cmd_q.table_sel == TBL_MC) ? TBL_INDEX_W'(MC_WAY_ENTRIES) :
        TBL_INDEX_W'(UC_WAY_ENTRIES);
    index_stash_base = (cmd_q.table_sel == TBL_MC) ? TBL_INDEX_W'(MC_STASH_BASE) :
        TBL_INDEX_W'(UC_STASH_BASE);
    index_in_way = (cmd_q.index >= index_way_entries) ? cmd_q.index - index_way_entries :
        cmd_q.index;
  end

  // Job sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_INIT;
      resume_q <= ST_IDLE;
      job_q <= JOB_CMD;
      init_addr_q <= '0;
      init_done_q <= 1'b0;
      cmd_active_q <= 1'b0;
      cmd_q <= '0;
      job_entry_q <= '0;
      job_mc_q <= 1'b0;
      hash_vid_q <= '0;
      hash_key_q <= '0;
      rsp_q <= '0;
      lookup_ctrl_rsp <= '0;
      event_q <= '0;
      write_q <= '0;
      bucket_q <= '0;
      sweep_row_q <= '0;
      sweep_aged_q <= '0;
      sweep_slot_q <= '0;
      index_way_q <= 1'b0;
      index_stash_q <= 1'b0;
      index_bucket_q <= '0;
      index_slot_q <= '0;
      lfsr_q <= 16'hACE1;
      depth_q <= '0;
      exec_step_q <= '0;
      walk_way_q <= 1'b0;
      walk_tries_q <= '0;
      for (int step = 0; step <= MAX_MOVES; step++) begin
        path_way_q[step] <= 1'b0;
        path_bucket_q[step] <= '0;
        path_slot_q[step] <= '0;
      end
      for (int step = 0; step < MAX_MOVES; step++) begin
        path_entry_q[step] <= '0;
      end
    end else begin
      lfsr_q <= {1'b0, lfsr_q[15:1]} ^ (lfsr_q[0] ? 16'hB400 : 16'h0000);
      lookup_ctrl_rsp.done <= 1'b0;

      // Accept a command
      if (ctrl_lookup_cmd.valid && !lookup_ctrl_busy) begin
        cmd_q <= ctrl_lookup_cmd;
      end

      unique case (state_q)
        ST_INIT: begin
          init_addr_q <= init_addr_q + TBL_ADDR_W'(1);
          if (init_addr_q == TBL_ADDR_W'(VLANS - 1)) begin
            init_done_q <= 1'b1;
            state_q <= ST_IDLE;
          end
        end

        ST_IDLE: begin
          event_q <= '0;
          walk_tries_q <= TRIES_W'(WALK_TRIES - 1);
          if (cmd_q.valid) begin
            cmd_q.valid <= 1'b0;
            cmd_active_q <= 1'b1;
            job_q <= JOB_CMD;
            job_mc_q <= (cmd_q.table_sel == TBL_MC);
            rsp_q <= '0;
            rsp_q.status <= TBL_OK;
            rsp_q.vid <= cmd_q.vid;
            rsp_q.key <= cmd_q.key;
            rsp_q.index <= cmd_q.index;
            hash_vid_q <= cmd_q.vid;
            hash_key_q <= (cmd_q.table_sel == TBL_MC) ?
                {{(MAC_W - IP_W) {1'b0}}, cmd_q.key[IP_W-1:0]} : cmd_q.key;
            job_entry_q.valid <= 1'b1;
            job_entry_q.is_static <= (cmd_q.table_sel == TBL_MC) || cmd_q.is_static;
            job_entry_q.hit <= (cmd_q.table_sel == TBL_UC);
            job_entry_q.port <= (cmd_q.table_sel == TBL_UC) ? cmd_q.port : '0;
            job_entry_q.map <= (cmd_q.table_sel == TBL_MC) ? cmd_q.map : '0;
            job_entry_q.vid <= cmd_q.vid;
            job_entry_q.key <= (cmd_q.table_sel == TBL_MC) ?
                {{(MAC_W - IP_W) {1'b0}}, cmd_q.key[IP_W-1:0]} : cmd_q.key;
            state_q <= ST_FINISH;
            unique case (cmd_q.op)
              TBL_OP_NOP: begin
              end
              TBL_OP_INSERT, TBL_OP_DELETE, TBL_OP_LOOKUP: begin
                if ((cmd_q.table_sel == TBL_UC) && !((cmd_q.op == TBL_OP_INSERT) &&
                    ((cmd_q.port > PORT_W'(CPU_PORT)) || cmd_q.key[40]))) begin
                  state_q <= ST_KEY_READ;
                end else if ((cmd_q.table_sel == TBL_MC) && (cmd_q.key[IP_W-1:IP_W-4] == 4'hE))
                begin
                  state_q <= ST_KEY_READ;
                end else begin
                  rsp_q.status <= TBL_BAD_ARG;
                end
              end
              TBL_OP_READ_INDEX: begin
                index_way_q <= (cmd_q.index >= index_way_entries);
                index_bucket_q <= UC_BUCKET_W'(index_in_way >> SLOT_W);
                index_slot_q <= index_in_way[SLOT_W-1:0];
                index_stash_q <= (cmd_q.index >= index_stash_base);
                if ((cmd_q.table_sel != TBL_UC) && (cmd_q.table_sel != TBL_MC)) begin
                  rsp_q.status <= TBL_BAD_ARG;
                end else if (cmd_q.index >= index_stash_base + TBL_INDEX_W'(STASH_ENTRIES)) begin
                  rsp_q.status <= TBL_BAD_ARG;
                end else begin
                  state_q <= ST_INDEX_READ;
                end
              end
              TBL_OP_VLAN_WRITE: begin
                if (cmd_q.table_sel == TBL_VLAN) begin
                  write_q.table_sel <= TBL_VLAN;
                  write_q.stash <= 1'b0;
                  write_q.way <= 1'b0;
                  write_q.addr <= cmd_q.vid;
                  write_q.data <= ROW_W'({cmd_q.untag_map, cmd_q.map});
                  rsp_q.map <= cmd_q.map;
                  rsp_q.untag_map <= cmd_q.untag_map;
                  resume_q <= ST_FINISH;
                  state_q <= ST_WRITE;
                end else begin
                  rsp_q.status <= TBL_BAD_ARG;
                end
              end
              TBL_OP_VLAN_READ: begin
                if (cmd_q.table_sel == TBL_VLAN) begin
                  state_q <= ST_VLAN_READ;
                end else begin
                  rsp_q.status <= TBL_BAD_ARG;
                end
              end
              TBL_OP_FLUSH_DYNAMIC: begin
                if (cmd_q.table_sel == TBL_UC) begin
                  job_q <= JOB_FLUSH;
                  sweep_slot_q <= '0;
                  state_q <= ST_SWEEP_READ;
                end else if (cmd_q.table_sel != TBL_MC) begin
                  rsp_q.status <= TBL_BAD_ARG;
                end
              end
              default: begin
                rsp_q.status <= TBL_BAD_ARG;
              end
            endcase
          end else if (queue_engine_learn.valid && init_done_q) begin
            job_q <= JOB_LEARN;
            job_mc_q <= 1'b0;
            hash_vid_q <= queue_engine_learn.vid;
            hash_key_q <= queue_engine_learn.mac;
            job_entry_q <= '0;
            job_entry_q.valid <= 1'b1;
            job_entry_q.hit <= 1'b1;
            job_entry_q.port <= queue_engine_learn.port;
            job_entry_q.vid <= queue_engine_learn.vid;
            job_entry_q.key <= queue_engine_learn.mac;
            state_q <= ST_KEY_READ;
          end else if (age_pending_q) begin
            job_q <= JOB_AGE;
            job_mc_q <= 1'b0;
            sweep_slot_q <= age_target_q;
            state_q <= ST_SWEEP_READ;
          end
        end

        ST_KEY_READ: begin
          bucket_q <= hash_bucket;
          state_q  <= ST_KEY_MATCH;
        end

        ST_KEY_MATCH: begin
          state_q  <= ST_FINISH;
          resume_q <= ST_FINISH;
          if (found) begin
            rsp_q <= entry_rsp(rsp_q, found_entry, job_mc_q);
            rsp_q.index <= found_stash ? stash_index(
                job_mc_q, found_stash_slot
            ) : slot_index(
                job_mc_q, found_way, bucket_q[found_way], found_slot
            );
          end
          if ((job_q == JOB_CMD) && (cmd_q.op == TBL_OP_LOOKUP)) begin
            if (!found) begin
              rsp_q.status <= TBL_NOT_FOUND;
            end
          end else if ((job_q == JOB_CMD) && (cmd_q.op == TBL_OP_DELETE)) begin
            if (found) begin
              write_q <= found_stash ? stash_write(
                  job_mc_q, found_stash_slot, '0
              ) : slot_write(
                  job_mc_q, found_way, bucket_q[found_way], row_rdata[found_way], found_slot, '0
              );
              state_q <= ST_WRITE;
            end else begin
              rsp_q.status <= TBL_NOT_FOUND;
            end
          end else if (found) begin
            // Insert over an existing key, or learn of a known address
            if (job_q == JOB_LEARN) begin
              if (!found_entry.is_static && (found_entry.port != job_entry_q.port)) begin
                event_q.valid <= 1'b1;
                event_q.kind <= EVT_MOVED;
                event_q.vid <= found_entry.vid;
                event_q.mac <= found_entry.key;
                event_q.port <= job_entry_q.port;
                event_q.old_port <= found_entry.port;
              end
            end else begin
              rsp_q <= entry_rsp(rsp_q, job_entry_q, job_mc_q);
              rsp_q.status <= TBL_EXISTS;
              rsp_q.index <= found_stash ? stash_index(
                  job_mc_q, found_stash_slot
              ) : slot_index(
                  job_mc_q, found_way, bucket_q[found_way], found_slot
              );
            end
            if ((job_q != JOB_LEARN) || (!found_entry.is_static && (!found_entry.hit ||
                (found_entry.port != job_entry_q.port)))) begin
              write_q <= found_stash ? stash_write(
                  job_mc_q, found_stash_slot, found_updated
              ) : slot_write(
                  job_mc_q,
                  found_way,
                  bucket_q[found_way],
                  row_rdata[found_way],
                  found_slot,
                  found_updated
              );
              state_q <= ST_WRITE;
            end
          end else begin
            // New entry: a free slot of either row, else a cuckoo walk
            rsp_q <= entry_rsp(rsp_q, job_entry_q, job_mc_q);
            event_q.vid <= job_entry_q.vid;
            event_q.mac <= job_entry_q.key;
            event_q.port <= job_entry_q.port;
            event_q.old_port <= job_entry_q.port;
            event_q.kind <= EVT_LEARNED;
            event_q.valid <= (job_q == JOB_LEARN);
            if (row_has_free[0] || row_has_free[1]) begin
              write_q <= slot_write(
                  job_mc_q,
                  !row_has_free[0],
                  bucket_q[!row_has_free[0]],
                  row_rdata[!row_has_free[0]],
                  row_free_slot[!row_has_free[0]],
                  job_entry_q
              );
              rsp_q.index <= slot_index(
                  job_mc_q,
                  !row_has_free[0],
                  bucket_q[!row_has_free[0]],
                  row_free_slot[!row_has_free[0]]
              );
              state_q <= ST_WRITE;
            end else begin
              path_way_q[0] <= lfsr_q[0];
              path_bucket_q[0] <= bucket_q[lfsr_q[0]];
              path_slot_q[0] <= victim_slot;
              path_entry_q[0] <= victim_entry;
              depth_q <= DEPTH_W'(1);
              hash_vid_q <= victim_entry.vid;
              hash_key_q <= victim_entry.key;
              walk_way_q <= !lfsr_q[0];
              state_q <= ST_WALK_READ;
            end
          end
        end

        ST_WALK_READ: begin
          state_q <= ST_WALK_CHECK;
        end

        ST_WALK_CHECK: begin
          path_way_q[depth_q] <= walk_way_q;
          path_bucket_q[depth_q] <= hash_bucket[walk_way_q];
          if (row_has_free[walk_way_q]) begin
            path_slot_q[depth_q] <= row_free_slot[walk_way_q];
            exec_step_q <= depth_q;
            state_q <= ST_EXEC_READ;
          end else if ((walk_repeat || (depth_q == DEPTH_W'(MAX_MOVES))) &&
                       (walk_tries_q != '0)) begin
            // Start again from the home rows, with other random victims
            walk_tries_q <= walk_tries_q - TRIES_W'(1);
            hash_vid_q <= job_entry_q.vid;
            hash_key_q <= job_entry_q.key;
            state_q <= ST_KEY_READ;
          end else if (walk_repeat || (depth_q == DEPTH_W'(MAX_MOVES))) begin
            state_q <= ST_FINISH;
            if (stash_has_free) begin
              write_q <= stash_write(job_mc_q, stash_free_slot, job_entry_q);
              rsp_q.index <= stash_index(job_mc_q, stash_free_slot);
              resume_q <= ST_FINISH;
              state_q <= ST_WRITE;
            end else begin
              rsp_q.status <= TBL_FULL;
              rsp_q.valid_entry <= 1'b0;
              event_q.kind <= EVT_TABLE_FULL;
            end
          end else begin
            path_slot_q[depth_q] <= victim_slot;
            path_entry_q[STEP_W'(depth_q)] <= victim_entry;
            depth_q <= depth_q + DEPTH_W'(1);
            hash_vid_q <= victim_entry.vid;
            hash_key_q <= victim_entry.key;
            walk_way_q <= !walk_way_q;
            state_q <= ST_WALK_READ;
          end
        end

        ST_EXEC_READ: begin
          state_q <= ST_EXEC_MODIFY;
        end

        ST_EXEC_MODIFY: begin
          write_q.table_sel <= job_mc_q ? TBL_MC : TBL_UC;
          write_q.stash <= 1'b0;
          write_q.way <= path_way_q[exec_step_q];
          write_q.addr <= TBL_ADDR_W'(path_bucket_q[exec_step_q]);
          write_q.data <= exec_row;
          if (exec_step_q == '0) begin
            rsp_q.index <= slot_index(job_mc_q, path_way_q[0], path_bucket_q[0], path_slot_q[0]);
            resume_q <= ST_FINISH;
          end else begin
            resume_q <= ST_EXEC_READ;
          end
          state_q <= ST_WRITE;
        end

        ST_WRITE: begin
          state_q <= ST_WAIT;
        end

        ST_WAIT: begin
          if (!copies_pending) begin
            state_q <= resume_q;
            if (resume_q == ST_EXEC_READ) begin
              exec_step_q <= exec_step_q - DEPTH_W'(1);
            end
          end
        end

        ST_INDEX_READ: begin
          if (index_stash_q) begin
            rsp_q <= entry_rsp(
                rsp_q, stash_entry[STASH_W'(cmd_q.index-index_stash_base)], job_mc_q
            );
            rsp_q.status <= stash_entry[STASH_W'(cmd_q.index - index_stash_base)].valid ?
                TBL_OK : TBL_EMPTY;
            state_q <= ST_FINISH;
          end else begin
            state_q <= ST_INDEX_DATA;
          end
        end

        ST_INDEX_DATA: begin
          rsp_q <= entry_rsp(rsp_q, row_view[index_way_q][index_slot_q], job_mc_q);
          rsp_q.status <= row_view[index_way_q][index_slot_q].valid ? TBL_OK : TBL_EMPTY;
          state_q <= ST_FINISH;
        end

        ST_VLAN_READ: begin
          state_q <= ST_VLAN_DATA;
        end

        ST_VLAN_DATA: begin
          rsp_q.map <= vlan_entry.member_map;
          rsp_q.untag_map <= vlan_entry.untag_map;
          rsp_q.valid_entry <= vlan_entry.member_map != '0;
          state_q <= ST_FINISH;
        end

        ST_SWEEP_READ: begin
          state_q <= ST_SWEEP_DATA;
        end

        ST_SWEEP_DATA: begin
          sweep_row_q <= sweep_row_in;
          sweep_aged_q <= sweep_aged;
          resume_q <= (job_q == JOB_AGE) ? ST_SWEEP_EVENT : ST_SWEEP_NEXT;
          if (sweep_changed) begin
            if (sweep_stash) begin
              write_q <= stash_write(1'b0, sweep_stash_slot, row_entry(1'b0, sweep_row_out, '0));
            end else begin
              write_q.table_sel <= TBL_UC;
              write_q.stash <= 1'b0;
              write_q.way <= sweep_way;
              write_q.addr <= TBL_ADDR_W'(sweep_bucket);
              write_q.data <= sweep_row_out;
            end
            state_q <= ST_WRITE;
          end else begin
            state_q <= (job_q == JOB_AGE) ? ST_IDLE : ST_SWEEP_NEXT;
          end
        end

        ST_SWEEP_EVENT: begin
          sweep_aged_q[aged_slot] <= 1'b0;
          if ((sweep_aged_q & ~(BUCKET_ENTRIES'(1) << aged_slot)) == '0) begin
            state_q <= ST_IDLE;
          end
        end

        ST_SWEEP_NEXT: begin
          sweep_slot_q <= sweep_slot_q + AGE_SLOT_W'(1);
          if (sweep_slot_q == AGE_SLOT_W'(AGE_SLOTS - 1)) begin
            state_q <= ST_FINISH;
          end else begin
            state_q <= ST_SWEEP_READ;
          end
        end

        ST_FINISH: begin
          if (job_q == JOB_CMD || job_q == JOB_FLUSH) begin
            lookup_ctrl_rsp <= rsp_q;
            lookup_ctrl_rsp.done <= 1'b1;
            cmd_active_q <= 1'b0;
          end
          state_q <= ST_IDLE;
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
