// Event queue occupancy and drop checks
module tg_cpu_event_chk
  import tg_pkg::*;
#(
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned COUNT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [COUNT_W-1:0] count_q,
    input logic offered,
    input logic push,
    input logic port_stopped
);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH)
  else $error("event queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      offered && !push |-> port_stopped || 32'(count_q) == DEPTH)
  else $error("event dropped with room in the queue");

endmodule

bind tg_cpu_event_queue tg_cpu_event_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_event_chk (
    .clk(clk),
    .rst_n(rst_n),
    .count_q(count_q),
    .offered(offered),
    .push(push),
    .port_stopped(port_stopped)
);
