// Egress FIFO overflow, underflow and refill order checks
module tg_egress_fifo_chk
  import tg_pkg::*;
  import tg_egress_pkg::*;
#(
    parameter int unsigned COUNT_W = 9,
    parameter int unsigned QUEUE_W = 3,
    parameter int unsigned OCC_W   = 10
) (
    input logic clk,
    // Assertions sample the reset to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic fifo_flush,
    input logic fifo_write,
    input logic kept_write,
    input logic fifo_pop,
    input logic fifo_head_valid,
    input logic ram_write,
    input logic ram_read,
    input logic direct_write,
    input logic ram_read_pending_q,
    input logic [COUNT_W-1:0] ram_count_q,
    input logic [QUEUE_W-1:0] queue_count_q,
    input logic [OCC_W-1:0] occupancy_q,
    input logic fifo_room
);

  a_ram_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || fifo_flush)
                   ram_write |-> (ram_count_q < COUNT_W'(EGRESS_FIFO_WORDS) || ram_read));

  a_ram_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || fifo_flush)
                   ram_read |-> (ram_count_q != '0));

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || fifo_flush) fifo_pop |-> fifo_head_valid);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= QUEUE_W'(OUT_QUEUE_DEPTH));

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_q <= OCC_W'(EGRESS_FIFO_WORDS));

  // RAM bypass keeps order
  a_direct_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || fifo_flush)
                   direct_write |-> (ram_count_q == '0 && !ram_read_pending_q));

  // Each kept beat stored once
  a_write_one_place :
  assert property (@(posedge clk) disable iff (!rst_n || fifo_flush)
                   (ram_write || direct_write) |-> (kept_write && (ram_write != direct_write)));

  a_kept_written :
  assert property (@(posedge clk) disable iff (!rst_n || fifo_flush) kept_write |-> fifo_write);

  a_kept_stored :
  assert property (@(posedge clk) disable iff (!rst_n || fifo_flush)
                   kept_write |-> (ram_write || direct_write));

  // Room withdrawn before full
  a_room_margin :
  assert property (@(posedge clk) disable iff (!rst_n || fifo_flush)
                   fifo_room |-> (occupancy_q + OCC_W'(EGRESS_ROOM_WORDS) <=
                                  OCC_W'(EGRESS_FIFO_WORDS)));

endmodule

bind tg_egress_fifo tg_egress_fifo_chk #(
    .COUNT_W(COUNT_W),
    .QUEUE_W(QUEUE_W),
    .OCC_W  (OCC_W)
) u_egress_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_flush(fifo_flush),
    .fifo_write(fifo_write),
    .kept_write(kept_write),
    .fifo_pop(fifo_pop),
    .fifo_head_valid(fifo_head_valid),
    .ram_write(ram_write),
    .ram_read(ram_read),
    .direct_write(direct_write),
    .ram_read_pending_q(ram_read_pending_q),
    .ram_count_q(ram_count_q),
    .queue_count_q(queue_count_q),
    .occupancy_q(occupancy_q),
    .fifo_room(fifo_room)
);
