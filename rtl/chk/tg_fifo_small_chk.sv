// Handshake and occupancy rules of the small FIFO
module tg_fifo_small_chk #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned SLOT_W  = 2,
    parameter int unsigned COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic [WIDTH-1:0] fifo_push_data,
    input logic fifo_pop,
    input logic [WIDTH-1:0] fifo_head_data,
    input logic [COUNT_W-1:0] fifo_count,
    input logic [SLOT_W-1:0] fifo_head_slot,
    input logic [SLOT_W-1:0] fifo_tail_slot
);

  if ((DEPTH < 2) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_depth
    $error("tg_fifo_small DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> (fifo_count != '0));

  no_push_into_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && (32'(fifo_count) == DEPTH) |-> fifo_pop);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) <= DEPTH);

  count_matches_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_tail_slot == SLOT_W'(fifo_head_slot + SLOT_W'(fifo_count)));

  // A word pushed into an empty FIFO is the head in the next cycle
  logic [WIDTH-1:0] push_data_q;

  always_ff @(posedge clk) begin
    push_data_q <= fifo_push_data;
  end

  first_word_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && (fifo_count == '0) |=> (fifo_head_data == push_data_q));

endmodule

bind tg_fifo_small tg_fifo_small_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .SLOT_W (SLOT_W),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_push(fifo_push),
    .fifo_push_data(fifo_push_data),
    .fifo_pop(fifo_pop),
    .fifo_head_data(fifo_head_data),
    .fifo_count(fifo_count),
    .fifo_head_slot(fifo_head_slot),
    .fifo_tail_slot(fifo_tail_slot)
);
