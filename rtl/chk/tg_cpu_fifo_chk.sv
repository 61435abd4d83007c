// CPU egress FIFO and event queue occupancy rules
module tg_cpu_fifo_chk
  import tg_pkg::*;
#(
    parameter int unsigned FIFO_WORDS = 640,
    parameter int unsigned USED_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic [USED_W-1:0] used_q,
    input logic [USED_W-1:0] avail_q,
    input logic data_write,
    input logic header_write_q,
    input logic overflow_drop,
    input logic [2:0] out_count_q
);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q) <= FIFO_WORDS)
  else $error("CPU egress FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) avail_q <= used_q)
  else $error("CPU egress FIFO has more committed words than stored ones");

  assert property (@(posedge clk) disable iff (!rst_n) !(data_write && header_write_q))
  else $error("CPU egress FIFO data and header write in one cycle");

  // The arbiter sends only whole frames that fit, so nothing is ever lost here
  assert property (@(posedge clk) disable iff (!rst_n) !overflow_drop)
  else $error("CPU egress frame lost to a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) out_count_q <= 3'd4)
  else $error("CPU output buffer overflow");

endmodule

bind tg_cpu_extract tg_cpu_fifo_chk #(
    .FIFO_WORDS(FIFO_WORDS),
    .USED_W(USED_W)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .used_q(used_q),
    .avail_q(avail_q),
    .data_write(data_write),
    .header_write_q(header_write_q),
    .overflow_drop(overflow_drop),
    .out_count_q(out_count_q)
);
