// Accept stage of the arbiter. Each ingress takes at most one new stream a
// cycle: the grant of its reserved copy when that grant is there, otherwise
// one unicast grant picked round-robin or every multicast grant of one egress
// speed. We alternate between the two classes, and for multicast between the
// two speeds. Where the fast path takes an egress or ingress in the same
// cycle it wins, and nothing moves here.
module tg_arb_accept
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_XPORTS-1:0] grant_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] req_uc_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] req_mc_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] egress_usable,
    input logic [NUM_XPORTS-1:0] egress_next_usable,
    input logic [NUM_XPORTS-1:0] speed_map_q,
    input logic [NUM_XPORTS-1:0] uc_allow[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] mc_allow[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] reserve_valid_q,
    input logic [NUM_XPORTS-1:0] reserve_mc_q,
    input logic [NUM_XPORTS-1:0] reserve_map_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] reserve_fast,
    input logic [NUM_XPORTS-1:0] reserve_ok,
    input logic [NUM_XPORTS-1:0] fast_grant,
    input logic [NUM_XPORTS-1:0] fast_taken,

    output logic [NUM_XPORTS-1:0] accept_valid,
    output logic [NUM_XPORTS-1:0] accept_mc,
    output logic [NUM_XPORTS-1:0] accept_rate_fast,
    output logic [NUM_XPORTS-1:0] accept_cpu,
    output logic [NUM_XPORTS-1:0] accept_map[NUM_XPORTS]
);

  localparam logic [NUM_XPORTS-1:0] CPU_BIT = NUM_XPORTS'(1) << CPU_PORT;

  logic [NUM_XPORTS-1:0] uc_candidate[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] mc_granted[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] uc_pick[NUM_XPORTS];
  logic [PORT_W-1:0] uc_pick_index[NUM_XPORTS];
  logic [PORT_W-1:0] uc_pointer_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] prefer_mc_q;
  logic [NUM_XPORTS-1:0] prefer_fast_q;

  // Grants per ingress. A next unicast copy is never taken at an egress that
  // the ingress has reserved for a multicast copy, which could not be taken
  // there until the egress is free. The pointer would pass the ingress and
  // break the egress share of the round bound.
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      for (int e = 0; e < NUM_XPORTS; e++) begin
        logic next_ok;
        next_ok = egress_next_usable[e] &&
            !(reserve_valid_q[i] && reserve_mc_q[i] && reserve_map_q[i][e]);
        uc_candidate[i][e] = grant_q[e][i] && (egress_usable[e] || next_ok) &&
            req_uc_q[i][e] && uc_allow[i][e];
        mc_granted[i][e] = grant_q[e][i] && egress_usable[e] && req_mc_q[i][e];
      end
      mc_granted[i] = mc_granted[i] & ~CPU_BIT;
    end
  end

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    logic [NUM_XPORTS-1:0] mc_fast_all;
    logic [NUM_XPORTS-1:0] mc_slow_all;
    logic [NUM_XPORTS-1:0] mc_fast;
    logic [NUM_XPORTS-1:0] mc_slow;
    logic [NUM_XPORTS-1:0] reserved_set;
    logic [NUM_XPORTS-1:0] chosen_map;
    logic reserved_uc_hit;
    logic reserved_mc_hit;
    logic uc_any;
    logic mc_any;
    logic take_mc;
    logic take_fast;
    logic take_reserved;
    logic reserve_lost;

    tg_rr_pick #(
        .WIDTH(NUM_XPORTS)
    ) u_pick (
        .request(uc_candidate[i]),
        .pointer(uc_pointer_q[i]),
        .grant(uc_pick[i]),
        .grant_index(uc_pick_index[i])
    );

    always_comb begin
      mc_fast_all = mc_granted[i] & speed_map_q;
      mc_slow_all = mc_granted[i] & ~speed_map_q;
      mc_fast = mc_fast_all & mc_allow[i];
      mc_slow = mc_slow_all & mc_allow[i];

      // The reserved copy goes first. Its multicast set shares the stream.
      reserved_set = reserve_fast[i] ? mc_fast_all : mc_slow_all;
      reserved_uc_hit = reserve_valid_q[i] && !reserve_mc_q[i] &&
          ((uc_candidate[i] & reserve_map_q[i]) != '0);
      reserved_mc_hit = reserve_valid_q[i] && reserve_mc_q[i] && reserve_ok[i] &&
          ((reserved_set & reserve_map_q[i]) != '0);
      take_reserved = reserved_uc_hit || reserved_mc_hit;

      // Class, then multicast speed
      uc_any = uc_candidate[i] != '0;
      mc_any = (mc_fast != '0) || (mc_slow != '0);
      take_mc = mc_any && (!uc_any || prefer_mc_q[i]);
      take_fast = (mc_fast != '0) && ((mc_slow == '0) || prefer_fast_q[i]);

      if (reserved_mc_hit) begin
        chosen_map = reserved_set;
        accept_mc[i] = 1'b1;
        accept_rate_fast[i] = reserve_fast[i];
      end else if (reserved_uc_hit) begin
        chosen_map = reserve_map_q[i];
        accept_mc[i] = 1'b0;
        accept_rate_fast[i] = reserve_fast[i];
      end else if (take_mc) begin
        chosen_map = take_fast ? mc_fast : mc_slow;
        accept_mc[i] = 1'b1;
        accept_rate_fast[i] = take_fast;
      end else begin
        chosen_map = uc_pick[i];
        accept_mc[i] = 1'b0;
        accept_rate_fast[i] = (uc_pick[i] & speed_map_q) != '0;
      end
      accept_cpu[i] = !accept_mc[i] && chosen_map[CPU_PORT];

      // Fast path wins conflicts. Where it takes the reserved egress, the
      // rest of a reserved multicast set is dropped too, because taking it
      // would spend the stream and budget held for the reserved copy.
      reserve_lost = take_reserved && ((reserve_map_q[i] & fast_taken) != '0);
      accept_map[i] = chosen_map & ~fast_taken;
      accept_valid[i] = (accept_map[i] != '0) && !fast_grant[i] && !reserve_lost;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefer_mc_q[i]   <= 1'b0;
        prefer_fast_q[i] <= 1'b0;
        uc_pointer_q[i]  <= '0;
      end else if (accept_valid[i]) begin
        prefer_mc_q[i] <= !accept_mc[i];
        if (accept_mc[i]) begin
          prefer_fast_q[i] <= !accept_rate_fast[i];
        end else if (!take_reserved) begin
          uc_pointer_q[i] <= (uc_pick_index[i] == PORT_W'(NUM_XPORTS - 1)) ?
              '0 : uc_pick_index[i] + 1'b1;
        end
      end
    end
  end

endmodule
