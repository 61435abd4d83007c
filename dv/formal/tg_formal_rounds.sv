// Round bound of the arbiter for the proofs, bound into tg_arbiter. A copy
// (ingress, egress, class) waits from the first cycle its request is seen
// until its normal grant or until the request drops. While it waits its
// ingress starts at most ROUND_BOUND reservations, and once it holds the
// reservation with a stream and budget ready, its egress goes to other
// ingresses at most NUM_XPORTS - 1 times.
module tg_formal_rounds
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_arb_req_t ibm_arb_req[NUM_XPORTS],
    input tg_grant_t arb_ibm_grant[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] reserve_start,
    input logic [NUM_XPORTS-1:0] reserve_valid_q,
    input logic [NUM_XPORTS-1:0] reserve_mc_q,
    input logic [NUM_XPORTS-1:0] reserve_map_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] reserve_ready
);

  localparam int unsigned ROUND_BOUND = 2 * NUM_PORTS;
  localparam int unsigned PASS_BOUND = NUM_XPORTS - 1;
  localparam int unsigned COUNT_W = $clog2(ROUND_BOUND + 2);
  localparam int unsigned CLASSES = 2;

  logic [COUNT_W-1:0] rounds_q[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic [COUNT_W-1:0] passes_q[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic request[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic granted[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic held[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic held_q[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic [NUM_PORTS-1:0] granted_other[NUM_XPORTS];

  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        request[0][i][e] = ibm_arb_req[i].uc_req[e];
        request[1][i][e] = ibm_arb_req[i].mc_req[e];
        for (int c = 0; c < CLASSES; c++) begin
          granted[c][i][e] = arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
              (arb_ibm_grant[i].mc == 1'(c)) && arb_ibm_grant[i].port_map[e];
          held[c][i][e] = reserve_ready[i] && (reserve_mc_q[i] == 1'(c)) && reserve_map_q[i][e];
        end
        granted_other[i][e] = 1'b0;
        for (int other = 0; other < NUM_XPORTS; other++) begin
          if (other != i && arb_ibm_grant[other].valid && arb_ibm_grant[other].port_map[e]) begin
            granted_other[i][e] = 1'b1;
          end
        end
      end
    end
  end

  // The request seen at the port is the wait; the count restarts on the
  // copy's grant and whenever the request drops
  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          held_q[c][i][e] <= rst_n && held[c][i][e];
          if (!rst_n || !request[c][i][e] || granted[c][i][e]) begin
            rounds_q[c][i][e] <= '0;
            passes_q[c][i][e] <= '0;
          end else begin
            if (reserve_start[i] && rounds_q[c][i][e] <= COUNT_W'(ROUND_BOUND)) begin
              rounds_q[c][i][e] <= rounds_q[c][i][e] + 1'b1;
            end
            // A grant leaves its register a cycle after the decision, so the
            // grants that count are those seen a cycle after a held one
            if (!held_q[c][i][e]) begin
              passes_q[c][i][e] <= '0;
            end else if (granted_other[i][e] && passes_q[c][i][e] <= COUNT_W'(PASS_BOUND)) begin
              passes_q[c][i][e] <= passes_q[c][i][e] + 1'b1;
            end
          end
        end
      end
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
      for (genvar e = 0; e < NUM_PORTS; e++) begin : g_egress
        always_comb begin
          if (rst_n) begin
            round_bound : assert (rounds_q[c][i][e] <= COUNT_W'(ROUND_BOUND));
            round_egress_bound : assert (passes_q[c][i][e] <= COUNT_W'(PASS_BOUND));
          end
        end
      end
    end
  end

endmodule

bind tg_arbiter tg_formal_rounds u_formal_rounds (
    .clk(clk),
    .rst_n(rst_n),
    .ibm_arb_req(ibm_arb_req),
    .arb_ibm_grant(arb_ibm_grant),
    .reserve_start(reserve_start),
    .reserve_valid_q(reserve_valid_q),
    .reserve_mc_q(reserve_mc_q),
    .reserve_map_q(reserve_map_q),
    .reserve_ready(reserve_ready)
);
