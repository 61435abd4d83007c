// Grant stage of the arbiter. Every egress picks one requesting ingress
// round-robin from the registered requests, whether or not it is free, and
// the accept stage drops the grants of busy egresses. Keeping the egress
// state out of this stage leaves it a plain pick. A pointer moves past its
// ingress only when the grant is taken.
module tg_arb_grant
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // [ingress][egress]
    input logic [NUM_XPORTS-1:0] unicast_request_q  [NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] multicast_request_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] egress_accept,

    // [egress], one-hot ingress
    output logic [NUM_XPORTS-1:0] grant_q[NUM_XPORTS],
    output logic [NUM_XPORTS-1:0] grant_any_q
);

  logic [NUM_XPORTS-1:0] grant_column[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] grant_pick[NUM_XPORTS];
  logic [PORT_W-1:0] grant_pick_index[NUM_XPORTS];
  logic [PORT_W-1:0] grant_index_q[NUM_XPORTS];
  logic [PORT_W-1:0] grant_pointer_q[NUM_XPORTS];

  always_comb begin
    for (int e = 0; e < NUM_XPORTS; e++) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        grant_column[e][i] = unicast_request_q[i][e] || multicast_request_q[i][e];
      end
    end
  end

  for (genvar e = 0; e < NUM_XPORTS; e++) begin : g_egress
    tg_round_robin_pick #(
        .WIDTH(NUM_XPORTS)
    ) u_pick (
        .request(grant_column[e]),
        .pointer(grant_pointer_q[e]),
        .grant(grant_pick[e]),
        .grant_index(grant_pick_index[e])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_q[e] <= '0;
        grant_any_q[e] <= 1'b0;
        grant_index_q[e] <= '0;
      end else begin
        grant_q[e] <= grant_pick[e];
        grant_any_q[e] <= grant_column[e] != '0;
        if (grant_column[e] != '0) begin
          grant_index_q[e] <= grant_pick_index[e];
        end
      end
    end

    // Pointer past the accepted ingress
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_pointer_q[e] <= '0;
      end else if (egress_accept[e]) begin
        grant_pointer_q[e] <= (grant_index_q[e] == PORT_W'(NUM_XPORTS - 1)) ?
            '0 : grant_index_q[e] + 1'b1;
      end
    end
  end

endmodule
