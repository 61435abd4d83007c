// Cuckoo insertion walk of the update engine. Starting from a random victim
// in one of the two full home rows, we follow each victim to its other row
// until a row has a free slot, without writing anything. The path of at most
// MAX_MOVES victims is then written from the far end back, so every moved
// entry is in its new row before the write of its old row replaces it.
module tg_engine_walk
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic front_walk_idle,
    input logic front_walk_start,
    input logic front_walk_mc,
    input tg_gen_entry_t front_walk_entry,
    input logic [WAYS-1:0][UC_BUCKET_W-1:0] front_walk_bucket,

    input logic [WAYS-1:0][UC_BUCKET_W-1:0] hash_bucket,
    input logic [WAYS-1:0][ROW_W-1:0] master_row,
    input tg_gen_entry_t search_view[WAYS][BUCKET_ENTRIES],
    input tg_engine_free_t search_free,

    output tg_master_read_t walk_master_read,
    output tg_row_write_req_t walk_write_req,
    input logic write_done,

    output logic walk_front_key_load,
    output tg_engine_key_t walk_front_key,
    output logic walk_front_retry,
    output tg_walk_result_t walk_front_result
);

  localparam int unsigned DEPTH_W = $clog2(MAX_MOVES + 1);
  localparam int unsigned STEP_W = $clog2(MAX_MOVES);
  localparam int unsigned TRIES_W = $clog2(WALK_TRIES);
  localparam int unsigned LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_CHECK,
    WALK_EXEC_READ,
    WALK_EXEC_MODIFY,
    WALK_EXEC_WAIT,
    WALK_STASH_WAIT
  } tg_walk_state_e;

  tg_walk_state_e state_q;
  logic [LFSR_W-1:0] lfsr_q;
  logic [TBL_INDEX_W-1:0] index_q;

  // Row positions 0 to depth, victims 0 to depth - 1
  logic path_way_q[MAX_MOVES+1];
  logic [UC_BUCKET_W-1:0] path_bucket_q[MAX_MOVES+1];
  logic [SLOT_W-1:0] path_slot_q[MAX_MOVES+1];
  tg_gen_entry_t path_entry_q[MAX_MOVES];
  logic [DEPTH_W-1:0] depth_q;
  logic [DEPTH_W-1:0] exec_step_q;
  logic walk_way_q;
  logic [TRIES_W-1:0] walk_tries_q;

  // Victim and loop checks
  logic walk_repeat;
  logic walk_end;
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
    walk_end = walk_repeat || (depth_q == DEPTH_W'(MAX_MOVES));
    victim_slot = lfsr_q[SLOT_W:1];
    if (state_q == WALK_IDLE) begin
      victim_entry = search_view[lfsr_q[0]][victim_slot];
    end else begin
      victim_entry = search_view[walk_way_q][victim_slot];
    end
    exec_entry = (exec_step_q == '0) ? front_walk_entry :
        path_entry_q[STEP_W'(exec_step_q-DEPTH_W'(1))];
    exec_row = row_replace(front_walk_mc, master_row[path_way_q[exec_step_q]],
                           path_slot_q[exec_step_q], exec_entry);
  end

  // Step outcomes
  logic check_free;
  logic check_retry;
  logic check_stash;
  logic check_full;
  logic check_next;

  always_comb begin
    check_free  = 1'b0;
    check_retry = 1'b0;
    check_stash = 1'b0;
    check_full  = 1'b0;
    check_next  = 1'b0;
    if (state_q == WALK_CHECK) begin
      if (search_free.row_has_free[walk_way_q]) begin
        check_free = 1'b1;
      end else if (walk_end && (walk_tries_q != '0)) begin
        check_retry = 1'b1;
      end else if (walk_end && search_free.stash_has_free) begin
        check_stash = 1'b1;
      end else if (walk_end) begin
        check_full = 1'b1;
      end else begin
        check_next = 1'b1;
      end
    end
  end

  // Master reads
  always_comb begin
    walk_master_read = '0;
    walk_master_read.mc = front_walk_mc;
    if (state_q == WALK_READ) begin
      walk_master_read.read[walk_way_q]   = 1'b1;
      walk_master_read.bucket[walk_way_q] = hash_bucket[walk_way_q];
    end else if (state_q == WALK_EXEC_READ) begin
      walk_master_read.read[path_way_q[exec_step_q]]   = 1'b1;
      walk_master_read.bucket[path_way_q[exec_step_q]] = path_bucket_q[exec_step_q];
    end
    if (walk_master_read.read == '0) begin
      walk_master_read.mc = 1'b0;
    end
  end

  // Row writes
  always_comb begin
    walk_write_req = '0;
    if (check_stash) begin
      walk_write_req.valid = 1'b1;
      walk_write_req.write =
          stash_write(front_walk_mc, search_free.stash_free_slot, front_walk_entry);
    end else if (state_q == WALK_EXEC_MODIFY) begin
      walk_write_req.valid = 1'b1;
      walk_write_req.write.table_sel = front_walk_mc ? TBL_MC : TBL_UC;
      walk_write_req.write.stash = 1'b0;
      walk_write_req.write.way = path_way_q[exec_step_q];
      walk_write_req.write.addr = TBL_ADDR_W'(path_bucket_q[exec_step_q]);
      walk_write_req.write.data = exec_row;
    end
  end

  // Key to hash next: the first victim, the next victim, or the new entry again
  always_comb begin
    walk_front_key_load = 1'b0;
    walk_front_key = '0;
    if (((state_q == WALK_IDLE) && front_walk_start) || check_next) begin
      walk_front_key_load = 1'b1;
      walk_front_key.vid  = victim_entry.vid;
      walk_front_key.key  = victim_entry.key;
    end else if (check_retry) begin
      walk_front_key_load = 1'b1;
      walk_front_key.vid  = front_walk_entry.vid;
      walk_front_key.key  = front_walk_entry.key;
    end
  end

  assign walk_front_retry = check_retry;

  always_comb begin
    walk_front_result = '0;
    walk_front_result.index = index_q;
    walk_front_result.full = check_full;
    walk_front_result.done = check_full ||
        ((state_q == WALK_EXEC_WAIT) && write_done && (exec_step_q == '0)) ||
        ((state_q == WALK_STASH_WAIT) && write_done);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
      lfsr_q <= LFSR_SEED;
      index_q <= '0;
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
      lfsr_q <= {1'b0, lfsr_q[LFSR_W-1:1]} ^ (lfsr_q[0] ? LFSR_TAPS : '0);

      if (front_walk_idle) begin
        walk_tries_q <= TRIES_W'(WALK_TRIES - 1);
      end

      unique case (state_q)
        WALK_IDLE: begin
          if (front_walk_start) begin
            path_way_q[0] <= lfsr_q[0];
            path_bucket_q[0] <= front_walk_bucket[lfsr_q[0]];
            path_slot_q[0] <= victim_slot;
            path_entry_q[0] <= victim_entry;
            depth_q <= DEPTH_W'(1);
            walk_way_q <= !lfsr_q[0];
            state_q <= WALK_READ;
          end
        end

        WALK_READ: begin
          state_q <= WALK_CHECK;
        end

        WALK_CHECK: begin
          path_way_q[depth_q] <= walk_way_q;
          path_bucket_q[depth_q] <= hash_bucket[walk_way_q];
          if (check_free) begin
            path_slot_q[depth_q] <= search_free.row_free_slot[walk_way_q];
            exec_step_q <= depth_q;
            state_q <= WALK_EXEC_READ;
          end else if (check_retry) begin
            // Start again from the home rows, with other random victims
            walk_tries_q <= walk_tries_q - TRIES_W'(1);
            state_q <= WALK_IDLE;
          end else if (check_stash) begin
            index_q <= stash_index(front_walk_mc, search_free.stash_free_slot);
            state_q <= WALK_STASH_WAIT;
          end else if (check_full) begin
            state_q <= WALK_IDLE;
          end else begin
            path_slot_q[depth_q] <= victim_slot;
            path_entry_q[STEP_W'(depth_q)] <= victim_entry;
            depth_q <= depth_q + DEPTH_W'(1);
            walk_way_q <= !walk_way_q;
            state_q <= WALK_READ;
          end
        end

        WALK_EXEC_READ: begin
          state_q <= WALK_EXEC_MODIFY;
        end

        WALK_EXEC_MODIFY: begin
          if (exec_step_q == '0) begin
            index_q <= slot_index(front_walk_mc, path_way_q[0], path_bucket_q[0], path_slot_q[0]);
          end
          state_q <= WALK_EXEC_WAIT;
        end

        WALK_EXEC_WAIT: begin
          if (write_done && (exec_step_q == '0)) begin
            state_q <= WALK_IDLE;
          end else if (write_done) begin
            exec_step_q <= exec_step_q - DEPTH_W'(1);
            state_q <= WALK_EXEC_READ;
          end
        end

        WALK_STASH_WAIT: begin
          if (write_done) begin
            state_q <= WALK_IDLE;
          end
        end

        default: begin
          state_q <= WALK_IDLE;
        end
      endcase
    end
  end

endmodule
