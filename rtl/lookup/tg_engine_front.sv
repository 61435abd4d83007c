// Slow path of the update engine. We take one table command, aging turn or
// learn request that needs a cuckoo walk at a time, in that order of
// priority, read the two master rows of the key and decide on the row write.
// A job starts only while the learn pipeline is idle, and holds new learns
// back until it ends. A cuckoo walk or a sweep runs in its own module while
// we wait, and the command is answered once its last row write has reached
// every copy.
module tg_engine_front
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_tbl_cmd_t ctrl_lookup_cmd,
    output tg_tbl_rsp_t lookup_ctrl_rsp,
    output logic lookup_ctrl_busy,

    input tg_learn_req_t queue_engine_learn,
    output logic engine_queue_pop,

    input  logic init_done,
    input  logic learn_idle,
    output logic front_learn_enable,

    output logic front_job_mc,
    output tg_engine_key_t front_hash_key,
    input logic [WAYS-1:0][UC_BUCKET_W-1:0] hash_bucket,

    output tg_master_read_t front_master_read,
    input logic [WAYS-1:0][ROW_W-1:0] master_row,
    input tg_gen_entry_t master_stash[STASH_ENTRIES],
    input tg_vlan_entry_t master_vlan,
    input tg_gen_entry_t search_view[WAYS][BUCKET_ENTRIES],
    input tg_engine_match_t search_match,
    // Stash space matters only to the walk
    /* verilator lint_off UNUSEDSIGNAL */
    input tg_engine_free_t search_free,
    /* verilator lint_on UNUSEDSIGNAL */

    output tg_row_write_req_t front_write_req,
    input logic write_done,

    output logic front_walk_idle,
    output logic front_walk_start,
    output tg_gen_entry_t front_walk_entry,
    output logic [WAYS-1:0][UC_BUCKET_W-1:0] front_walk_bucket,
    input logic walk_front_key_load,
    input tg_engine_key_t walk_front_key,
    input logic walk_front_retry,
    input tg_walk_result_t walk_front_result,

    output logic front_sweep_grant,
    output logic front_sweep_flush,
    input  logic sweep_front_pending,
    input  logic sweep_front_done,

    output tg_event_t front_event
);

  typedef enum logic [3:0] {
    FRONT_IDLE,
    FRONT_KEY_READ,
    FRONT_KEY_MATCH,
    FRONT_WRITE,
    FRONT_WALK,
    FRONT_SWEEP,
    FRONT_INDEX_READ,
    FRONT_INDEX_DATA,
    FRONT_VLAN_READ,
    FRONT_VLAN_DATA,
    FRONT_FINISH
  } tg_front_state_e;

  typedef enum logic [1:0] {
    JOB_CMD,
    JOB_LEARN,
    JOB_AGE
  } tg_front_job_e;

  tg_front_state_e state_q;
  tg_front_job_e job_q;
  logic cmd_active_q;
  tg_tbl_cmd_t cmd_q;
  logic job_mc_q;
  tg_engine_key_t hash_key_q;
  tg_gen_entry_t job_entry_q;
  tg_tbl_rsp_t rsp_q;
  tg_event_t event_q;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] bucket_q;
  logic index_way_q;
  logic index_stash_q;
  logic [UC_BUCKET_W-1:0] index_bucket_q;
  logic [SLOT_W-1:0] index_slot_q;

  assign front_job_mc = job_mc_q;
  assign front_hash_key = hash_key_q;
  assign front_walk_entry = job_entry_q;
  assign front_walk_bucket = bucket_q;
  assign front_walk_idle = (state_q == FRONT_IDLE);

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

  // Index decode for read by index
  logic [TBL_INDEX_W-1:0] index_way_entries;
  logic [TBL_INDEX_W-1:0] index_stash_base;
  logic [TBL_INDEX_W-1:0] index_in_way;
  logic [STASH_W-1:0] index_stash_slot;

  always_comb begin
    index_way_entries = (cmd_q.table_sel == TBL_MC) ? TBL_INDEX_W'(MC_WAY_ENTRIES) :
        TBL_INDEX_W'(UC_WAY_ENTRIES);
    index_stash_base = (cmd_q.table_sel == TBL_MC) ? TBL_INDEX_W'(MC_STASH_BASE) :
        TBL_INDEX_W'(UC_STASH_BASE);
    index_in_way = (cmd_q.index >= index_way_entries) ? cmd_q.index - index_way_entries :
        cmd_q.index;
    index_stash_slot = STASH_W'(cmd_q.index - index_stash_base);
  end

  // A job starts only once the learns ahead of it are in every copy
  logic job_start;

  assign job_start = (state_q == FRONT_IDLE) && learn_idle;

  // Checks of a new command
  logic cmd_key_ok;
  logic cmd_vlan_write;
  logic cmd_flush;

  always_comb begin
    cmd_key_ok = 1'b0;
    if (cmd_q.table_sel == TBL_UC) begin
      cmd_key_ok = !((cmd_q.op == TBL_OP_INSERT) &&
                     ((cmd_q.port > PORT_W'(CPU_PORT)) || cmd_q.key[40]));
    end else if (cmd_q.table_sel == TBL_MC) begin
      cmd_key_ok = (cmd_q.key[IP_W-1:IP_W-4] == 4'hE);
    end
    cmd_vlan_write = job_start && cmd_q.valid && (cmd_q.op == TBL_OP_VLAN_WRITE) &&
        (cmd_q.table_sel == TBL_VLAN);
    cmd_flush = job_start && cmd_q.valid && (cmd_q.op == TBL_OP_FLUSH_DYNAMIC) &&
        (cmd_q.table_sel == TBL_UC);
  end

  // Entry after an insert over it or a learn of it
  tg_gen_entry_t found_entry;
  tg_gen_entry_t found_updated;
  logic [TBL_INDEX_W-1:0] found_index;
  logic free_way;

  always_comb begin
    found_entry   = search_match.found_entry;
    found_updated = job_entry_q;
    if (job_q == JOB_LEARN) begin
      found_updated = found_entry;
      found_updated.hit = 1'b1;
      if (!found_entry.is_static) begin
        found_updated.port = job_entry_q.port;
      end
    end
    if (search_match.found_stash) begin
      found_index = stash_index(job_mc_q, search_match.found_stash_slot);
    end else begin
      found_index = slot_index(job_mc_q, search_match.found_way, bucket_q[search_match.found_way],
                               search_match.found_slot);
    end
    free_way = !search_free.row_has_free[0];
  end

  // Outcome of the key search
  logic match_lookup;
  logic match_delete;
  logic match_learn_write;
  logic match_free;
  tg_row_write_req_t match_write_req;

  always_comb begin
    match_lookup = (job_q == JOB_CMD) && (cmd_q.op == TBL_OP_LOOKUP);
    match_delete = (job_q == JOB_CMD) && (cmd_q.op == TBL_OP_DELETE);
    match_learn_write = !found_entry.is_static &&
        (!found_entry.hit || (found_entry.port != job_entry_q.port));
    match_free = search_free.row_has_free[0] || search_free.row_has_free[1];
    match_write_req = '0;
    front_walk_start = 1'b0;
    if (state_q == FRONT_KEY_MATCH) begin
      if (match_lookup) begin
        match_write_req.valid = 1'b0;
      end else if (match_delete) begin
        match_write_req.valid = search_match.found;
        if (search_match.found_stash) begin
          match_write_req.write = stash_write(job_mc_q, search_match.found_stash_slot, '0);
        end else begin
          match_write_req.write = slot_write(
            job_mc_q,
            search_match.found_way,
            bucket_q[search_match.found_way],
            master_row[search_match.found_way],
            search_match.found_slot,
            '0
          );
        end
      end else if (search_match.found) begin
        match_write_req.valid = (job_q != JOB_LEARN) || match_learn_write;
        if (search_match.found_stash) begin
          match_write_req.write =
              stash_write(job_mc_q, search_match.found_stash_slot, found_updated);
        end else begin
          match_write_req.write = slot_write(
            job_mc_q,
            search_match.found_way,
            bucket_q[search_match.found_way],
            master_row[search_match.found_way],
            search_match.found_slot,
            found_updated
          );
        end
      end else if (match_free) begin
        match_write_req.valid = 1'b1;
        match_write_req.write = slot_write(
          job_mc_q,
          free_way,
          bucket_q[free_way],
          master_row[free_way],
          search_free.row_free_slot[free_way],
          job_entry_q
        );
      end else begin
        front_walk_start = 1'b1;
      end
    end
    if (!match_write_req.valid) begin
      match_write_req.write = '0;
    end
  end

  // Row writes: a VLAN entry or the outcome of the search
  always_comb begin
    front_write_req = match_write_req;
    if (cmd_vlan_write) begin
      front_write_req.valid = 1'b1;
      front_write_req.write.table_sel = TBL_VLAN;
      front_write_req.write.stash = 1'b0;
      front_write_req.write.way = 1'b0;
      front_write_req.write.addr = cmd_q.vid;
      front_write_req.write.data = ROW_W'({cmd_q.untag_map, cmd_q.map});
    end
  end

  // Master reads
  always_comb begin
    front_master_read = '0;
    unique case (state_q)
      FRONT_KEY_READ: begin
        front_master_read.read = '1;
        front_master_read.mc = job_mc_q;
        front_master_read.bucket = hash_bucket;
      end
      FRONT_INDEX_READ: begin
        front_master_read.read[index_way_q] = 1'b1;
        front_master_read.mc = job_mc_q;
        front_master_read.bucket[index_way_q] = index_bucket_q;
      end
      FRONT_VLAN_READ: begin
        front_master_read.vlan_read = 1'b1;
        front_master_read.vlan_addr = cmd_q.vid;
      end
      default: begin
      end
    endcase
  end

  // An owed aging visit goes ahead of learn requests, which could otherwise
  // keep the engine busy for good under a stream of new addresses
  assign front_sweep_grant = job_start && init_done && !cmd_q.valid;
  assign front_sweep_flush = cmd_flush;

  assign front_event = ((state_q == FRONT_FINISH) && event_q.valid) ? event_q : '0;

  assign engine_queue_pop = job_start && init_done && !cmd_q.valid && !sweep_front_pending &&
      queue_engine_learn.valid;
  assign front_learn_enable = (state_q == FRONT_IDLE) && init_done && !cmd_q.valid &&
      !sweep_front_pending && !queue_engine_learn.valid;
  assign lookup_ctrl_busy = !init_done || cmd_q.valid || cmd_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FRONT_IDLE;
      job_q <= JOB_CMD;
      cmd_active_q <= 1'b0;
      cmd_q <= '0;
      job_entry_q <= '0;
      job_mc_q <= 1'b0;
      hash_key_q <= '0;
      rsp_q <= '0;
      lookup_ctrl_rsp <= '0;
      event_q <= '0;
      bucket_q <= '0;
      index_way_q <= 1'b0;
      index_stash_q <= 1'b0;
      index_bucket_q <= '0;
      index_slot_q <= '0;
    end else begin
      lookup_ctrl_rsp.done <= 1'b0;

      // Accept a command
      if (ctrl_lookup_cmd.valid && !lookup_ctrl_busy) begin
        cmd_q <= ctrl_lookup_cmd;
      end

      unique case (state_q)
        FRONT_IDLE: begin
          event_q <= '0;
          if (job_start && cmd_q.valid) begin
            cmd_q.valid <= 1'b0;
            cmd_active_q <= 1'b1;
            job_q <= JOB_CMD;
            job_mc_q <= (cmd_q.table_sel == TBL_MC);
            rsp_q <= '0;
            rsp_q.status <= TBL_OK;
            rsp_q.vid <= cmd_q.vid;
            rsp_q.key <= cmd_q.key;
            rsp_q.index <= cmd_q.index;
            hash_key_q.vid <= cmd_q.vid;
            hash_key_q.key <= (cmd_q.table_sel == TBL_MC) ?
                {{(MAC_W - IP_W) {1'b0}}, cmd_q.key[IP_W-1:0]} : cmd_q.key;
            job_entry_q.valid <= 1'b1;
            job_entry_q.is_static <= (cmd_q.table_sel == TBL_MC) || cmd_q.is_static;
            job_entry_q.hit <= (cmd_q.table_sel == TBL_UC);
            job_entry_q.port <= (cmd_q.table_sel == TBL_UC) ? cmd_q.port : '0;
            job_entry_q.map <= (cmd_q.table_sel == TBL_MC) ? cmd_q.map : '0;
            job_entry_q.vid <= cmd_q.vid;
            job_entry_q.key <= (cmd_q.table_sel == TBL_MC) ?
                {{(MAC_W - IP_W) {1'b0}}, cmd_q.key[IP_W-1:0]} : cmd_q.key;
            state_q <= FRONT_FINISH;
            unique case (cmd_q.op)
              TBL_OP_NOP: begin
              end
              TBL_OP_INSERT, TBL_OP_DELETE, TBL_OP_LOOKUP: begin
                if (cmd_key_ok) begin
                  state_q <= FRONT_KEY_READ;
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
                  state_q <= FRONT_INDEX_READ;
                end
              end
              TBL_OP_VLAN_WRITE: begin
                if (cmd_vlan_write) begin
                  rsp_q.map <= cmd_q.map;
                  rsp_q.untag_map <= cmd_q.untag_map;
                  state_q <= FRONT_WRITE;
                end else begin
                  rsp_q.status <= TBL_BAD_ARG;
                end
              end
              TBL_OP_VLAN_READ: begin
                if (cmd_q.table_sel == TBL_VLAN) begin
                  state_q <= FRONT_VLAN_READ;
                end else begin
                  rsp_q.status <= TBL_BAD_ARG;
                end
              end
              TBL_OP_FLUSH_DYNAMIC: begin
                if (cmd_flush) begin
                  state_q <= FRONT_SWEEP;
                end else if (cmd_q.table_sel != TBL_MC) begin
                  rsp_q.status <= TBL_BAD_ARG;
                end
              end
              default: begin
                rsp_q.status <= TBL_BAD_ARG;
              end
            endcase
          end else if (front_sweep_grant && sweep_front_pending) begin
            job_q <= JOB_AGE;
            job_mc_q <= 1'b0;
            state_q <= FRONT_SWEEP;
          end else if (engine_queue_pop) begin
            job_q <= JOB_LEARN;
            job_mc_q <= 1'b0;
            hash_key_q.vid <= queue_engine_learn.vid;
            hash_key_q.key <= queue_engine_learn.mac;
            job_entry_q <= '0;
            job_entry_q.valid <= 1'b1;
            job_entry_q.hit <= 1'b1;
            job_entry_q.port <= queue_engine_learn.port;
            job_entry_q.vid <= queue_engine_learn.vid;
            job_entry_q.key <= queue_engine_learn.mac;
            state_q <= FRONT_KEY_READ;
          end
        end

        FRONT_KEY_READ: begin
          bucket_q <= hash_bucket;
          state_q  <= FRONT_KEY_MATCH;
        end

        FRONT_KEY_MATCH: begin
          state_q <= FRONT_FINISH;
          if (search_match.found) begin
            rsp_q <= entry_rsp(rsp_q, found_entry, job_mc_q);
            rsp_q.index <= found_index;
          end
          if (match_lookup || match_delete) begin
            if (!search_match.found) begin
              rsp_q.status <= TBL_NOT_FOUND;
            end
          end else if (search_match.found) begin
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
              rsp_q.index <= found_index;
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
            if (match_free) begin
              rsp_q.index <= slot_index(job_mc_q, free_way, bucket_q[free_way],
                                        search_free.row_free_slot[free_way]);
            end
          end
          if (match_write_req.valid) begin
            state_q <= FRONT_WRITE;
          end else if (front_walk_start) begin
            state_q <= FRONT_WALK;
          end
        end

        FRONT_WRITE: begin
          if (write_done) begin
            state_q <= FRONT_FINISH;
          end
        end

        FRONT_WALK: begin
          if (walk_front_retry) begin
            state_q <= FRONT_KEY_READ;
          end else if (walk_front_result.done) begin
            state_q <= FRONT_FINISH;
            if (walk_front_result.full) begin
              rsp_q.status <= TBL_FULL;
              rsp_q.valid_entry <= 1'b0;
              event_q.kind <= EVT_TABLE_FULL;
            end else begin
              rsp_q.index <= walk_front_result.index;
            end
          end
        end

        FRONT_SWEEP: begin
          if (sweep_front_done && (job_q == JOB_AGE)) begin
            state_q <= FRONT_IDLE;
          end else if (sweep_front_done) begin
            state_q <= FRONT_FINISH;
          end
        end

        FRONT_INDEX_READ: begin
          if (index_stash_q) begin
            rsp_q <= entry_rsp(rsp_q, master_stash[index_stash_slot], job_mc_q);
            rsp_q.status <= master_stash[index_stash_slot].valid ? TBL_OK : TBL_EMPTY;
            state_q <= FRONT_FINISH;
          end else begin
            state_q <= FRONT_INDEX_DATA;
          end
        end

        FRONT_INDEX_DATA: begin
          rsp_q <= entry_rsp(rsp_q, search_view[index_way_q][index_slot_q], job_mc_q);
          rsp_q.status <= search_view[index_way_q][index_slot_q].valid ? TBL_OK : TBL_EMPTY;
          state_q <= FRONT_FINISH;
        end

        FRONT_VLAN_READ: begin
          state_q <= FRONT_VLAN_DATA;
        end

        FRONT_VLAN_DATA: begin
          rsp_q.map <= master_vlan.member_map;
          rsp_q.untag_map <= master_vlan.untag_map;
          rsp_q.valid_entry <= master_vlan.member_map != '0;
          state_q <= FRONT_FINISH;
        end

        FRONT_FINISH: begin
          if (job_q == JOB_CMD) begin
            lookup_ctrl_rsp <= rsp_q;
            lookup_ctrl_rsp.done <= 1'b1;
            cmd_active_q <= 1'b0;
          end
          state_q <= FRONT_IDLE;
        end

        default: begin
          state_q <= FRONT_IDLE;
        end
      endcase

      // The walk hashes each victim in turn, and the new entry again on a retry
      if (walk_front_key_load) begin
        hash_key_q <= walk_front_key;
      end
    end
  end

endmodule
