// No accumulator wraps before its flush
module tg_ctrl_counter_chk
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_COUNTERS-1:0] acc_carry[NUM_XPORTS]
);

  for (genvar port = 0; port < NUM_XPORTS; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n) acc_carry[port] == '0)
    else $error("accumulator of port %0d wrapped", port);
  end

endmodule

bind tg_stats tg_ctrl_counter_chk u_counter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .acc_carry(acc_carry)
);
