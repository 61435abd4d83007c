// Assertions on the egress port: discard rules and launch notices
module tg_egress_chk
  import tg_pkg::*;
(
    input logic clk,
    // Assertions sample the reset to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic port_off,
    input logic wait_header_q,
    input logic fifo_write,
    input logic beat_hdr,
    input logic launch_valid,
    input logic egress_idle
);

  // Nothing is stored while the port is off
  a_discard_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) port_off |-> !fifo_write);

  // After a reset or disable the first stored beat is a header
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_write && wait_header_q) |-> beat_hdr);

  // A launch notice only reaches an idle port
  a_launch_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (launch_valid && !port_off) |-> egress_idle);

endmodule

bind tg_egress tg_egress_chk u_egress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_off(port_off),
    .wait_header_q(wait_header_q),
    .fifo_write(fifo_write),
    .beat_hdr(xbar_egress_beat.beat.hdr),
    .launch_valid(arb_egress_launch.valid),
    .egress_idle(egress_idle)
);
