// Learn pipeline of the update engine. A request is hashed, reads both master
// rows and the stash, is matched, and writes one row or stash slot to the
// master and every copy, with up to three requests in flight. The row written
// in the last stage is forwarded to the request just behind it, which read its
// rows a cycle before that write. A new key whose two rows are full leaves for
// the slow path (walk queue), and events wait until every copy holds the write.
module tg_engine_learn
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Low while the slow path has a job waiting or running
    input logic learn_enable,

    input tg_learn_req_t queue_engine_learn,
    output logic engine_queue_pop,

    output tg_master_read_t learn_master_read,
    input logic [WAYS-1:0][UC_ROW_W-1:0] master_uc_row,
    input tg_uc_entry_t master_uc_stash[STASH_ENTRIES],

    output tg_row_write_req_t learn_write_req,

    // Deepest copy write queue (thermometer), and whether anything was posted
    input logic [COPY_WRITE_DEPTH-1:0] copies_fill,
    input logic engine_copy_post,

    output tg_learn_req_t learn_walk_req,
    input logic walk_pop,

    output tg_event_t learn_event,
    output logic learn_idle
);

  localparam int unsigned RETIRE_DEPTH = 8;
  localparam int unsigned RETIRE_PTR_W = $clog2(RETIRE_DEPTH);
  localparam int unsigned AFTER_W = $clog2(COPY_WRITE_DEPTH + 1);
  localparam int unsigned WALK_DEPTH = 2;

  typedef struct packed {
    logic valid;
    tg_learn_req_t req;
    logic [WAYS-1:0][UC_BUCKET_W-1:0] bucket;
  } tg_learn_stage_t;

  // Key stage and hash
  tg_learn_req_t key_q;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] key_bucket;
  tg_learn_stage_t read_q;
  tg_learn_stage_t match_q;
  logic key_advance;
  logic read_go;

  tg_hash_pair u_hash (
      .hash_key({key_q.vid, key_q.mac}),
      .hash_bucket(key_bucket)
  );

  assign key_advance = key_q.valid && (!read_q.valid || read_go);
  assign engine_queue_pop = queue_engine_learn.valid && (!key_q.valid || key_advance);

  // Read stage
  //
  // A read waits while the write stage holds the master RAMs, and is started
  // only when the copies, the retire queue and the walk queue have room for
  // everything ahead of it, so the later stages never stall.
  tg_row_write_req_t write_q;
  logic post_q;
  logic [COPY_WRITE_DEPTH-1:0] copies_fill_q;
  logic [AFTER_W+1:0] copy_need;
  logic [RETIRE_PTR_W:0] retire_count_q;
  logic [RETIRE_PTR_W+1:0] retire_need;
  logic [$clog2(WALK_DEPTH+1)-1:0] walk_count_q;
  logic write_stage_valid_q;
  logic walk_room;

  always_comb begin
    copy_need = (AFTER_W + 2)'(1) + (AFTER_W + 2)'(post_q) + (AFTER_W + 2)'(write_q.valid) +
        (AFTER_W + 2)'(match_q.valid);
    for (int level = 0; level < COPY_WRITE_DEPTH; level++) begin
      copy_need = copy_need + (AFTER_W + 2)'(copies_fill_q[level]);
    end
    retire_need = (RETIRE_PTR_W + 2)'(retire_count_q) + (RETIRE_PTR_W + 2)'(1) +
        (RETIRE_PTR_W + 2)'(match_q.valid) + (RETIRE_PTR_W + 2)'(write_stage_valid_q);
  end

  assign walk_room = (walk_count_q == '0);
  assign read_go = read_q.valid && learn_enable && !write_q.valid && walk_room &&
      (copy_need <= (AFTER_W + 2)'(COPY_WRITE_DEPTH)) &&
      (retire_need <= (RETIRE_PTR_W + 2)'(RETIRE_DEPTH));

  // The engine ORs the reads of its steps, so an idle step drives zeros
  always_comb begin
    learn_master_read = '0;
    if (read_go) begin
      learn_master_read.read   = '1;
      learn_master_read.bucket = read_q.bucket;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q   <= '0;
      read_q  <= '0;
      match_q <= '0;
    end else begin
      if (engine_queue_pop) begin
        key_q <= queue_engine_learn;
      end else if (key_advance) begin
        key_q.valid <= 1'b0;
      end
      if (key_advance) begin
        read_q.valid <= 1'b1;
        read_q.req <= key_q;
        read_q.bucket <= key_bucket;
      end else if (read_go) begin
        read_q.valid <= 1'b0;
      end
      match_q.valid <= read_go;
      if (read_go) begin
        match_q.req <= read_q.req;
        match_q.bucket <= read_q.bucket;
      end
    end
  end

  // Match stage, with the write of the stage ahead forwarded
  logic [WAYS-1:0][ROW_W-1:0] match_rows;
  tg_gen_entry_t match_stash[STASH_ENTRIES];

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      match_rows[way] = ROW_W'(master_uc_row[way]);
      if (write_q.valid && !write_q.write.stash && (write_q.write.way == 1'(way)) &&
          (write_q.write.addr == TBL_ADDR_W'(match_q.bucket[way]))) begin
        match_rows[way] = write_q.write.data;
      end
    end
    for (int slot = 0; slot < STASH_ENTRIES; slot++) begin
      match_stash[slot] = uc_to_gen(master_uc_stash[slot]);
      if (write_q.valid && write_q.write.stash &&
          (write_q.write.addr[STASH_W-1:0] == STASH_W'(slot))) begin
        match_stash[slot] = uc_to_gen(tg_uc_entry_t'(write_q.write.data[UC_ENTRY_W-1:0]));
      end
    end
  end

  // Slot views and stash space serve only the slow path
  /* verilator lint_off UNUSEDSIGNAL */
  tg_gen_entry_t match_view[WAYS][BUCKET_ENTRIES];
  tg_engine_free_t match_free;
  /* verilator lint_on UNUSEDSIGNAL */
  tg_engine_match_t match_found;

  tg_engine_search u_search (
      .search_mc(1'b0),
      .search_rows(match_rows),
      .search_stash(match_stash),
      .search_vid(match_q.req.vid),
      .search_key(match_q.req.mac),
      .search_view(match_view),
      .search_match(match_found),
      .search_free(match_free)
  );

  // Outcome: update in place, a free slot, nothing, or the walk
  tg_gen_entry_t new_entry;
  tg_gen_entry_t moved_entry;
  logic free_way;
  logic match_update;
  logic match_insert;
  logic match_walk;
  tg_row_write_req_t match_write;
  tg_event_t match_event;

  always_comb begin
    new_entry = '0;
    new_entry.valid = 1'b1;
    new_entry.hit = 1'b1;
    new_entry.port = match_q.req.port;
    new_entry.vid = match_q.req.vid;
    new_entry.key = match_q.req.mac;

    moved_entry = match_found.found_entry;
    moved_entry.hit = 1'b1;
    moved_entry.port = match_q.req.port;

    free_way = !match_free.row_has_free[0];
    match_update = match_q.valid && match_found.found && !match_found.found_entry.is_static &&
        (!match_found.found_entry.hit || (match_found.found_entry.port != match_q.req.port));
    match_insert = match_q.valid && !match_found.found && (|match_free.row_has_free);
    match_walk = match_q.valid && !match_found.found && !(|match_free.row_has_free);

    match_write = '0;
    if (match_update && match_found.found_stash) begin
      match_write.valid = 1'b1;
      match_write.write = stash_write(1'b0, match_found.found_stash_slot, moved_entry);
    end else if (match_update) begin
      match_write.valid = 1'b1;
      match_write.write = slot_write(
        1'b0,
        match_found.found_way,
        match_q.bucket[match_found.found_way],
        match_rows[match_found.found_way],
        match_found.found_slot,
        moved_entry
      );
    end else if (match_insert) begin
      match_write.valid = 1'b1;
      match_write.write = slot_write(
        1'b0,
        free_way,
        match_q.bucket[free_way],
        match_rows[free_way],
        match_free.row_free_slot[free_way],
        new_entry
      );
    end

    match_event = '0;
    match_event.vid = match_q.req.vid;
    match_event.mac = match_q.req.mac;
    match_event.port = match_q.req.port;
    match_event.old_port = match_q.req.port;
    if (match_insert) begin
      match_event.valid = 1'b1;
      match_event.kind  = EVT_LEARNED;
    end else if (match_update && (match_found.found_entry.port != match_q.req.port)) begin
      match_event.valid = 1'b1;
      match_event.kind = EVT_MOVED;
      match_event.old_port = match_found.found_entry.port;
    end
  end

  // Write stage
  tg_event_t write_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
      write_event_q <= '0;
      write_stage_valid_q <= 1'b0;
      post_q <= 1'b0;
      copies_fill_q <= '0;
    end else begin
      write_q <= match_write;
      write_event_q <= match_event;
      write_stage_valid_q <= match_q.valid;
      post_q <= engine_copy_post;
      copies_fill_q <= copies_fill;
    end
  end

  assign learn_write_req = write_q;

  // Walk queue towards the slow path
  tg_learn_req_t walk_q[WALK_DEPTH];
  logic walk_push;
  logic walk_slot;

  assign walk_push = match_walk;
  assign walk_slot = (walk_count_q != '0) && !walk_pop;
  assign learn_walk_req = walk_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_count_q <= '0;
      for (int entry = 0; entry < WALK_DEPTH; entry++) begin
        walk_q[entry] <= '0;
      end
    end else begin
      if (walk_pop) begin
        walk_q[0] <= walk_q[1];
        walk_q[1] <= '0;
      end
      if (walk_push) begin
        walk_q[walk_slot] <= match_q.req;
      end
      if (walk_push != walk_pop) begin
        walk_count_q <= walk_count_q + 2'(walk_push) - 2'(walk_pop);
      end
    end
  end

  // Retire queue
  //
  // An event leaves once every copy holds its write. Beside each entry we count
  // the writes posted after its own, and a copy whose queue is no deeper than
  // that count has applied it.
  logic [AFTER_W-1:0] retire_after_q[RETIRE_DEPTH];
  logic [RETIRE_PTR_W-1:0] retire_head_slot;
  logic [RETIRE_PTR_W-1:0] retire_tail_slot;
  tg_event_t retire_head_event;
  logic retire_pop;
  logic retire_push;
  logic [AFTER_W-1:0] head_after;
  logic [RETIRE_DEPTH-1:0] retire_counting;

  assign retire_push = write_event_q.valid;
  assign head_after  = retire_after_q[retire_head_slot];
  always_comb begin
    retire_pop = retire_count_q != '0;
    if (head_after < AFTER_W'(COPY_WRITE_DEPTH)) begin
      retire_pop = (retire_count_q != '0) && !copies_fill[head_after[AFTER_W-2:0]];
    end
  end

  tg_fifo_small #(
      .WIDTH($bits(tg_event_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(retire_push),
      .fifo_push_data(write_event_q),
      .fifo_pop(retire_pop),
      .fifo_head_data(retire_head_event),
      .fifo_count(retire_count_q),
      .fifo_head_slot(retire_head_slot),
      .fifo_tail_slot(retire_tail_slot)
  );

  always_comb begin
    for (int entry = 0; entry < RETIRE_DEPTH; entry++) begin
      retire_counting[entry] = retire_after_q[entry] != AFTER_W'(COPY_WRITE_DEPTH);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < RETIRE_DEPTH; entry++) begin
        retire_after_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < RETIRE_DEPTH; entry++) begin
        if (retire_push && (retire_tail_slot == RETIRE_PTR_W'(entry))) begin
          retire_after_q[entry] <= '0;
        end else if (engine_copy_post && retire_counting[entry]) begin
          retire_after_q[entry] <= retire_after_q[entry] + AFTER_W'(1);
        end
      end
    end
  end

  always_comb begin
    learn_event = retire_head_event;
    learn_event.valid = retire_pop;
  end

  // The slow path starts only while its own demand holds reads back here
  assign learn_idle = !match_q.valid && !write_stage_valid_q && (retire_count_q == '0);

endmodule
