// Crossbar of two-stage outputs, several of which follow one stream for multicast
module tg_xbar
  import tg_pkg::*;
#(
    // Line ports whose egress holds the second stage register
    parameter bit LINE_OUT_REGISTER = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input tg_xin_t ibm_xbar_beat[NUM_XPORTS],
    input tg_xconn_t arb_xbar_conn[NUM_XPORTS],
    output tg_xout_t xbar_egress_beat[NUM_XPORTS]
);

  // Second reset synchronizer stage
  logic unit_rst_n;

  tg_reset_stage u_reset_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n)
  );

  for (genvar e = 0; e < NUM_XPORTS; e++) begin : g_out
    tg_xbar_out #(
        .PORT(e),
        .OUT_REGISTER(LINE_OUT_REGISTER || e >= NUM_PORTS)
    ) u_out (
        .clk(clk),
        .rst_n(unit_rst_n),
        .ibm_xbar_beat(ibm_xbar_beat),
        .arb_xbar_conn(arb_xbar_conn[e]),
        .xbar_egress_beat(xbar_egress_beat[e])
    );
  end

endmodule
