// Proof harness of the arbiter alone, for its round bound and exclusive
// egress. Requests, fast requests, releases, egress idle and CPU room are free
// inputs, under the rules of tg_formal_arb_env.
module tg_formal_arb_top
  import tg_pkg::*;
(
    input logic clk,

    input logic [NUM_XPORTS-1:0] any_fast_map,
    input logic [NUM_XPORTS-1:0] any_enable_map,
    input logic [NUM_XPORTS-1:0] any_idle_map,
    input logic [WORD_CNT_W-1:0] any_cpu_room,
    input tg_fast_req_t any_fast_req[NUM_XPORTS],
    input tg_arb_req_t any_req[NUM_XPORTS],
    input tg_release_t any_release[NUM_XPORTS]
);

  localparam logic [NUM_XPORTS-1:0] LINE_PORTS = ~(NUM_XPORTS'(1) << CPU_PORT);

  logic [1:0] reset_count_q = '0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd2) begin
      reset_count_q <= reset_count_q + 2'd1;
    end
  end

  assign rst_n = (reset_count_q == 2'd2);

  // The units' reset pins rise a cycle ahead of rst_n, so that their own
  // reset stages release them in the cycle that rst_n rises, as in the switch
  logic unit_pin_rst_n;

  assign unit_pin_rst_n = (reset_count_q != 2'd0);

  // Speed and enable maps, held after reset
  logic [NUM_XPORTS-1:0] fast_map_q;
  logic [NUM_XPORTS-1:0] enable_map_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fast_map_q   <= any_fast_map | ~LINE_PORTS;
      enable_map_q <= any_enable_map;
    end
  end

  tg_grant_t arb_ibm_grant[NUM_XPORTS];
  tg_xconn_t arb_xbar_conn[NUM_XPORTS];
  tg_launch_t arb_egress_launch[NUM_XPORTS];

  tg_arbiter u_arbiter (
      .clk(clk),
      .rst_n(unit_pin_rst_n),
      .egress_fast_map(fast_map_q),
      .egress_enable_map(enable_map_q),
      .egress_idle_map(any_idle_map),
      .cpu_room_words(any_cpu_room),
      .ibm_arb_fast_req(any_fast_req),
      .ibm_arb_req(any_req),
      .arb_ibm_grant(arb_ibm_grant),
      .ibm_arb_release(any_release),
      .arb_xbar_conn(arb_xbar_conn),
      .arb_egress_stale(),
      .arb_egress_launch(arb_egress_launch)
  );

  tg_formal_arb_env #(
      .ASSUME(1'b1)
  ) u_env (
      .rst_n(rst_n),
      .ibm_arb_fast_req(any_fast_req),
      .arb_ibm_grant(arb_ibm_grant),
      .ibm_arb_release(any_release),
      .egress_next_q(u_arbiter.egress_next_q),
      .next_src_q(u_arbiter.next_src_q),
      .next_stream_q(u_arbiter.next_stream_q)
  );

endmodule
