// Proof harness of the arbiter alone, for its round bound. Requests, fast
// requests, releases, egress idle and CPU room are free inputs. A stream is
// released only two cycles or more after its grant, and a granted request
// stays low for two cycles, because the buffer manager's head leaves its
// request register in that time.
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
      .rst_n(rst_n),
      .egress_fast_map(fast_map_q),
      .egress_enable_map(enable_map_q),
      .egress_idle_map(any_idle_map),
      .cpu_room_words(any_cpu_room),
      .ibm_arb_fast_req(any_fast_req),
      .ibm_arb_req(any_req),
      .arb_ibm_grant(arb_ibm_grant),
      .ibm_arb_release(any_release),
      .arb_xbar_conn(arb_xbar_conn),
      .arb_egress_launch(arb_egress_launch)
  );

  // Environment of each ingress
  logic [STREAMS-1:0] stream_young_q[NUM_XPORTS][2];
  logic [NUM_XPORTS-1:0] uc_taken_q[NUM_XPORTS][2];
  logic [NUM_XPORTS-1:0] mc_taken_q[NUM_XPORTS][2];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      logic [STREAMS-1:0] taken_stream;
      taken_stream = '0;
      if (arb_ibm_grant[i].valid) begin
        taken_stream[arb_ibm_grant[i].stream] = 1'b1;
      end
      stream_young_q[i][0] <= rst_n ? taken_stream : '0;
      stream_young_q[i][1] <= rst_n ? stream_young_q[i][0] : '0;
      uc_taken_q[i][0] <= (rst_n && arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
                           !arb_ibm_grant[i].mc) ? arb_ibm_grant[i].port_map : '0;
      mc_taken_q[i][0] <= (rst_n && arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
                           arb_ibm_grant[i].mc) ? arb_ibm_grant[i].port_map : '0;
      uc_taken_q[i][1] <= rst_n ? uc_taken_q[i][0] : '0;
      mc_taken_q[i][1] <= rst_n ? mc_taken_q[i][0] : '0;
    end
  end

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    logic [STREAMS-1:0] young;
    logic [STREAMS-1:0] release_stream;

    assign young = arb_ibm_grant[i].valid ? (STREAMS'(1) << arb_ibm_grant[i].stream) : '0;
    assign release_stream = any_release[i].valid ? (STREAMS'(1) << any_release[i].stream) : '0;

    always_comb begin
      if (rst_n) begin
        assume ((release_stream & (young | stream_young_q[i][0] | stream_young_q[i][1])) == '0);
        assume ((any_req[i].uc_req & (uc_taken_q[i][0] | uc_taken_q[i][1])) == '0);
        assume ((any_req[i].mc_req & (mc_taken_q[i][0] | mc_taken_q[i][1])) == '0);
        assume ((any_fast_req[i].port_map & ~LINE_PORTS) == '0);
        assume (!any_fast_req[i].port_map[i]);
        assume (any_fast_req[i].valid || any_fast_req[i].port_map == '0);
      end
    end
  end

endmodule
