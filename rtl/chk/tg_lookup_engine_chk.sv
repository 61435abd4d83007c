// Bound checker of the update engine's internal handshakes
module tg_lookup_engine_chk (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic front_read,
    input logic walk_read,
    input logic sweep_read,
    input logic learn_read,
    input logic learn_write,
    input logic learn_idle,
    input logic front_idle,
    input logic walk_push,
    input logic walk_pop,
    input logic [1:0] walk_count,
    input logic retire_push,
    input logic retire_pop,
    input logic [3:0] retire_count,
    input logic front_write,
    input logic walk_write,
    input logic sweep_write,
    input logic write_done,
    input logic front_walk_start,
    input logic walk_front_retry,
    input logic walk_front_done,
    input logic front_sweep_flush,
    input logic front_sweep_grant,
    input logic sweep_front_pending,
    input logic sweep_front_done,
    input logic front_event_valid,
    input logic sweep_event_valid
);

  logic [2:0] write_valid;
  logic [3:0] read_active;
  logic sweep_start;

  assign write_valid = {front_write, walk_write, sweep_write};
  assign read_active = {front_read, walk_read, sweep_read, learn_read};
  assign sweep_start = front_sweep_flush || (front_sweep_grant && sweep_front_pending);

  // Jobs in flight, tracked from the handshakes alone
  logic write_open_q;
  logic walk_open_q;
  logic sweep_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q <= 1'b0;
      walk_open_q  <= 1'b0;
      sweep_open_q <= 1'b0;
    end else begin
      if (|write_valid) begin
        write_open_q <= 1'b1;
      end else if (write_done) begin
        write_open_q <= 1'b0;
      end
      if (front_walk_start) begin
        walk_open_q <= 1'b1;
      end else if (walk_front_retry || walk_front_done) begin
        walk_open_q <= 1'b0;
      end
      if (sweep_start) begin
        sweep_open_q <= 1'b1;
      end else if (sweep_front_done) begin
        sweep_open_q <= 1'b0;
      end
    end
  end

  // Row writes
  write_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) (|write_valid) |-> init_done);

  one_write_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_valid));

  write_request_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) (|write_valid) |-> !write_open_q);

  done_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) write_done |-> write_open_q);

  // Master reads
  one_master_reader :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_active));

  // Learn pipeline and slow path apart
  learn_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      learn_write |-> !(|write_valid) && !write_open_q);

  learn_read_while_front_idle :
  assert property (@(posedge clk) disable iff (!rst_n) learn_read |-> front_idle);

  slow_read_while_learn_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (front_read || walk_read || sweep_read) |-> learn_idle);

  // Learn pipeline queues
  walk_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_push |-> (int'(walk_count) - int'(walk_pop)) < 2);

  walk_pop_when_queued :
  assert property (@(posedge clk) disable iff (!rst_n) walk_pop |-> walk_count != '0);

  retire_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_push |-> (int'(retire_count) - int'(retire_pop)) < 8);

  // Walk and sweep
  walk_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) front_walk_start |-> !walk_open_q);

  walk_end_when_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_front_retry || walk_front_done |-> walk_open_q);

  walk_ends_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_front_retry && walk_front_done));

  sweep_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> !sweep_open_q);

  sweep_done_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_front_done |-> sweep_open_q);

  walk_and_sweep_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_open_q && sweep_open_q));

  // Events
  one_event_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(front_event_valid && sweep_event_valid));

endmodule

bind tg_update_engine tg_lookup_engine_chk u_lookup_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .front_read((front_master_read.read != '0) || front_master_read.vlan_read),
    .walk_read((walk_master_read.read != '0) || walk_master_read.vlan_read),
    .sweep_read((sweep_master_read.read != '0) || sweep_master_read.vlan_read),
    .learn_read(learn_master_read.read != '0),
    .learn_write(learn_write_req.valid),
    .learn_idle(learn_idle),
    .front_idle(front_walk_idle),
    .walk_push(u_learn.walk_push),
    .walk_pop(walk_pop),
    .walk_count(u_learn.walk_count_q),
    .retire_push(u_learn.retire_push),
    .retire_pop(u_learn.retire_pop),
    .retire_count(u_learn.retire_count_q),
    .front_write(front_write_req.valid),
    .walk_write(walk_write_req.valid),
    .sweep_write(sweep_write_req.valid),
    .write_done(write_done),
    .front_walk_start(front_walk_start),
    .walk_front_retry(walk_front_retry),
    .walk_front_done(walk_front_result.done),
    .front_sweep_flush(front_sweep_flush),
    .front_sweep_grant(front_sweep_grant),
    .sweep_front_pending(sweep_front_pending),
    .sweep_front_done(sweep_front_done),
    .front_event_valid(front_event.valid),
    .sweep_event_valid(sweep_event.valid)
);
