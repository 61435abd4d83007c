// Accept stage of the arbiter. Each ingress takes at most one new stream a
// cycle, either one unicast grant picked round-robin or every multicast grant
// of one egress speed. We alternate between the two classes, and for
// multicast between the two speeds. Where the fast path takes an egress or
// ingress in the same cycle it wins, and nothing moves here.
module tg_arb_accept
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_XPORTS-1:0] grant_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] req_uc_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] req_mc_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] egress_fast_map,
    input logic [NUM_XPORTS-1:0] egress_enable_map,
    input logic [NUM_XPORTS-1:0] egress_busy,
    input logic [NUM_XPORTS-1:0] ingress_stream_free,
    input logic [NUM_XPORTS-1:0] ingress_fits_slow,
    input logic [NUM_XPORTS-1:0] ingress_fits_fast,
    input logic [NUM_XPORTS-1:0] fast_grant,
    input logic [NUM_XPORTS-1:0] fast_taken,

    output logic [NUM_XPORTS-1:0] accept_valid,
    output logic [NUM_XPORTS-1:0] accept_mc,
    output logic [NUM_XPORTS-1:0] accept_map  [NUM_XPORTS]
);

  logic [NUM_XPORTS-1:0] egress_usable;
  logic [NUM_XPORTS-1:0] uc_candidate[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] uc_pick[NUM_XPORTS];
  logic [PORT_W-1:0] uc_pick_index[NUM_XPORTS];
  logic [PORT_W-1:0] uc_pointer_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] prefer_mc_q;
  logic [NUM_XPORTS-1:0] prefer_fast_q;

  assign egress_usable = egress_enable_map & ~egress_busy;

  // Grants per ingress
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      for (int e = 0; e < NUM_XPORTS; e++) begin
        logic fits;
        fits = (e == CPU_PORT) ||
            (egress_fast_map[e] ? ingress_fits_fast[i] : ingress_fits_slow[i]);
        uc_candidate[i][e] = grant_q[e][i] && egress_usable[e] && req_uc_q[i][e] && fits;
      end
    end
  end

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    logic [NUM_XPORTS-1:0] mc_fast;
    logic [NUM_XPORTS-1:0] mc_slow;
    logic [NUM_XPORTS-1:0] mc_set;
    logic [NUM_XPORTS-1:0] chosen_map;
    logic uc_any;
    logic mc_any;
    logic take_mc;
    logic take_fast;

    tg_rr_pick #(
        .WIDTH(NUM_XPORTS)
    ) u_pick (
        .request(uc_candidate[i]),
        .pointer(uc_pointer_q[i]),
        .grant(uc_pick[i]),
        .grant_index(uc_pick_index[i])
    );

    always_comb begin
      mc_fast = '0;
      mc_slow = '0;
      for (int e = 0; e < NUM_XPORTS; e++) begin
        if (grant_q[e][i] && egress_usable[e] && req_mc_q[i][e] && e != CPU_PORT) begin
          mc_fast[e] = egress_fast_map[e] && ingress_fits_fast[i];
          mc_slow[e] = !egress_fast_map[e] && ingress_fits_slow[i];
        end
      end

      // Class, then multicast speed
      uc_any = |uc_candidate[i];
      mc_any = (|mc_fast) || (|mc_slow);
      take_mc = mc_any && (!uc_any || prefer_mc_q[i]);
      take_fast = (|mc_fast) && (~|mc_slow || prefer_fast_q[i]);
      mc_set = take_fast ? mc_fast : mc_slow;
      chosen_map = take_mc ? mc_set : uc_pick[i];

      // Fast path wins conflicts
      accept_map[i] = chosen_map & ~fast_taken;
      accept_valid[i] = (|accept_map[i]) && ingress_stream_free[i] && !fast_grant[i];
      accept_mc[i] = take_mc;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefer_mc_q[i]   <= 1'b0;
        prefer_fast_q[i] <= 1'b0;
        uc_pointer_q[i]  <= '0;
      end else if (accept_valid[i]) begin
        prefer_mc_q[i] <= !take_mc;
        if (take_mc) begin
          prefer_fast_q[i] <= !take_fast;
        end else begin
          uc_pointer_q[i] <= (uc_pick_index[i] == PORT_W'(NUM_XPORTS - 1)) ?
              '0 : uc_pick_index[i] + 1'b1;
        end
      end
    end
  end

endmodule
