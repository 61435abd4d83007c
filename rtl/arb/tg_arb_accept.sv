// Accept stage of the arbiter. Each ingress takes at most one new stream a
// cycle: the grant of its reserved copy when that grant is there, then that of
// its claimed CPU copy, otherwise one unicast grant picked round-robin or every
// multicast grant of one egress speed. We alternate between the two classes,
// and for multicast between the two speeds. Where the fast path takes an
// egress or ingress in the same cycle it wins, and nothing moves here.
module tg_arb_accept
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_XPORTS-1:0] grant_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] unicast_request_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] multicast_request_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] egress_usable,
    input logic [NUM_XPORTS-1:0] egress_next_usable,
    input logic [NUM_XPORTS-1:0] speed_map_q,
    input logic [NUM_XPORTS-1:0] unicast_allow[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] multicast_allow[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] reserve_valid_q,
    input logic [NUM_XPORTS-1:0] reserve_multicast_q,
    input logic [NUM_XPORTS-1:0] reserve_map_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] reserve_fast,
    input logic [NUM_XPORTS-1:0] reserve_ok,
    input logic [NUM_XPORTS-1:0] cpu_claim_q,
    input logic [NUM_XPORTS-1:0] fast_grant,
    input logic [NUM_XPORTS-1:0] fast_taken,

    output logic [NUM_XPORTS-1:0] accept_valid,
    output logic [NUM_XPORTS-1:0] accept_multicast,
    output logic [NUM_XPORTS-1:0] accept_rate_fast,
    output logic [NUM_XPORTS-1:0] accept_cpu,
    output logic [NUM_XPORTS-1:0] accept_map[NUM_XPORTS]
);

  localparam logic [NUM_XPORTS-1:0] CPU_BIT = NUM_XPORTS'(1) << CPU_PORT;

  logic [NUM_XPORTS-1:0] unicast_candidate[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] multicast_granted[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] unicast_pick[NUM_XPORTS];
  logic [PORT_W-1:0] unicast_pick_index[NUM_XPORTS];
  logic [PORT_W-1:0] unicast_pointer_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] prefer_multicast_q;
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
            !(reserve_valid_q[i] && reserve_multicast_q[i] && reserve_map_q[i][e]);
        unicast_candidate[i][e] = grant_q[e][i] && (egress_usable[e] || next_ok) &&
            unicast_request_q[i][e] && unicast_allow[i][e];
        multicast_granted[i][e] = grant_q[e][i] && egress_usable[e] && multicast_request_q[i][e];
      end
      multicast_granted[i] = multicast_granted[i] & ~CPU_BIT;
    end
  end

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    logic [NUM_XPORTS-1:0] multicast_fast_all;
    logic [NUM_XPORTS-1:0] multicast_slow_all;
    logic [NUM_XPORTS-1:0] multicast_fast;
    logic [NUM_XPORTS-1:0] multicast_slow;
    logic [NUM_XPORTS-1:0] reserved_set;
    logic [NUM_XPORTS-1:0] chosen_map;
    logic reserved_unicast_hit;
    logic reserved_multicast_hit;
    logic claimed_cpu_hit;
    logic unicast_any;
    logic multicast_any;
    logic take_multicast;
    logic take_fast;
    logic take_reserved;
    logic reserve_lost;

    tg_round_robin_pick #(
        .WIDTH(NUM_XPORTS)
    ) u_pick (
        .request(unicast_candidate[i]),
        .pointer(unicast_pointer_q[i]),
        .grant(unicast_pick[i]),
        .grant_index(unicast_pick_index[i])
    );

    always_comb begin
      multicast_fast_all = multicast_granted[i] & speed_map_q;
      multicast_slow_all = multicast_granted[i] & ~speed_map_q;
      multicast_fast = multicast_fast_all & multicast_allow[i];
      multicast_slow = multicast_slow_all & multicast_allow[i];

      // The reserved copy goes first. Its multicast set shares the stream.
      reserved_set = reserve_fast[i] ? multicast_fast_all : multicast_slow_all;
      reserved_unicast_hit = reserve_valid_q[i] && !reserve_multicast_q[i] &&
          ((unicast_candidate[i] & reserve_map_q[i]) != '0);
      reserved_multicast_hit = reserve_valid_q[i] && reserve_multicast_q[i] && reserve_ok[i] &&
          ((reserved_set & reserve_map_q[i]) != '0);
      take_reserved = reserved_unicast_hit || reserved_multicast_hit;
      claimed_cpu_hit = cpu_claim_q[i] && unicast_candidate[i][CPU_PORT];

      // Class, then multicast speed
      unicast_any = unicast_candidate[i] != '0;
      multicast_any = (multicast_fast != '0) || (multicast_slow != '0);
      take_multicast = multicast_any && (!unicast_any || prefer_multicast_q[i]);
      take_fast = (multicast_fast != '0) && ((multicast_slow == '0) || prefer_fast_q[i]);

      if (reserved_multicast_hit) begin
        chosen_map = reserved_set;
        accept_multicast[i] = 1'b1;
        accept_rate_fast[i] = reserve_fast[i];
      end else if (reserved_unicast_hit) begin
        chosen_map = reserve_map_q[i];
        accept_multicast[i] = 1'b0;
        accept_rate_fast[i] = reserve_fast[i];
      end else if (claimed_cpu_hit) begin
        chosen_map = CPU_BIT;
        accept_multicast[i] = 1'b0;
        accept_rate_fast[i] = speed_map_q[CPU_PORT];
      end else if (take_multicast) begin
        chosen_map = take_fast ? multicast_fast : multicast_slow;
        accept_multicast[i] = 1'b1;
        accept_rate_fast[i] = take_fast;
      end else begin
        chosen_map = unicast_pick[i];
        accept_multicast[i] = 1'b0;
        accept_rate_fast[i] = (unicast_pick[i] & speed_map_q) != '0;
      end
      accept_cpu[i] = !accept_multicast[i] && chosen_map[CPU_PORT];

      // Fast path wins conflicts. Where it takes the reserved egress, the
      // rest of a reserved multicast set is dropped too, because taking it
      // would spend the stream and budget held for the reserved copy.
      reserve_lost = take_reserved && ((reserve_map_q[i] & fast_taken) != '0);
      accept_map[i] = chosen_map & ~fast_taken;
      accept_valid[i] = (accept_map[i] != '0) && !fast_grant[i] && !reserve_lost;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefer_multicast_q[i] <= 1'b0;
        prefer_fast_q[i] <= 1'b0;
        unicast_pointer_q[i] <= '0;
      end else if (accept_valid[i]) begin
        prefer_multicast_q[i] <= !accept_multicast[i];
        if (accept_multicast[i]) begin
          prefer_fast_q[i] <= !accept_rate_fast[i];
        end else if (!take_reserved && !claimed_cpu_hit) begin
          unicast_pointer_q[i] <= (unicast_pick_index[i] == PORT_W'(NUM_XPORTS - 1)) ?
              '0 : unicast_pick_index[i] + 1'b1;
        end
      end
    end
  end

endmodule
