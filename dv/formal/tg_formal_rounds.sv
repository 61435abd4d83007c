// Round bound of the arbiter for the proofs, bound into tg_arbiter. A copy
// (ingress, Ethernet egress, class) waits from the cycle after the arbiter
// first sees its request, both ports enabled, until its normal grant, and
// the wait ends without a grant when the request drops or a port stops.
// While it waits its ingress starts at most ROUND_BOUND watches, and from the
// first cycle its reservation is ready until its grant, its egress goes to
// other ingresses at most NUM_XPORTS times. A CPU copy that has aged waits
// for at most NUM_XPORTS - 1 claims of the CPU egress by other ingresses.
module tg_formal_rounds
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_arb_req_t ibm_arb_req[NUM_XPORTS],
    input tg_grant_t arb_ibm_grant[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] enable_map_q,
    input logic [NUM_XPORTS-1:0] watch_start,
    input logic [NUM_XPORTS-1:0] reserve_valid_q,
    input logic [NUM_XPORTS-1:0] reserve_multicast_q,
    input logic [NUM_XPORTS-1:0] reserve_map_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] reserve_ok,
    input logic [NUM_XPORTS-1:0] reserve_ready,

    // Arbiter state for the strengthening of the egress share
    input logic [NUM_XPORTS-1:0] unicast_request_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] multicast_request_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] grant_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] grant_any_q,
    input logic [NUM_XPORTS-1:0] grant_held_q,
    input logic [NUM_XPORTS-1:0] egress_busy_q,
    input logic [NUM_XPORTS-1:0] egress_ending_q,
    input logic [NUM_XPORTS-1:0] egress_next_q,
    input logic [STREAMS-1:0] stream_busy_q[NUM_XPORTS],
    input logic [RATE_W-1:0] stream_rate_q[NUM_XPORTS][STREAMS],
    input logic [RATE_W-1:0] ingress_rate_q[NUM_XPORTS],

    // Accept stage, for the progress of a standing grant
    input logic [NUM_XPORTS-1:0] egress_usable,
    input logic [NUM_XPORTS-1:0] unicast_allow  [NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] multicast_allow[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] fast_grant,
    input logic [NUM_XPORTS-1:0] fast_taken,
    input logic [NUM_XPORTS-1:0] accept_valid
);

  localparam int unsigned ROUND_BOUND = 2 * NUM_PORTS;
  localparam int unsigned PASS_BOUND = NUM_XPORTS;
  // Passes that the reach task must see, so that the egress share is known
  // to be exercised
  localparam int unsigned REACH_PASSES = 3;
  localparam int unsigned COUNT_W = $clog2(ROUND_BOUND + 2);
  localparam int unsigned CLASSES = 2;

  logic [COUNT_W-1:0] rounds_q[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic [COUNT_W-1:0] passes_q[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic seen_q[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic held_q[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic request[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic granted[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic ready[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic [NUM_PORTS-1:0] granted_other[NUM_XPORTS];

  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        request[0][i][e] = ibm_arb_req[i].uc_req[e] && enable_map_q[i] && enable_map_q[e];
        request[1][i][e] = ibm_arb_req[i].mc_req[e] && enable_map_q[i] && enable_map_q[e];
        for (int c = 0; c < CLASSES; c++) begin
          granted[c][i][e] = arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
              (arb_ibm_grant[i].mc == 1'(c)) && arb_ibm_grant[i].port_map[e];
          ready[c][i][e] = reserve_ready[i] && (reserve_multicast_q[i] == 1'(c)) && reserve_map_q[i][e];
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

  // A copy waits once its request has been seen for a cycle. Its egress count
  // starts at the first ready cycle of its reservation and stays on while the
  // reservation is held.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          seen_q[c][i][e] <= rst_n && request[c][i][e] && !granted[c][i][e];
          if (!rst_n || !request[c][i][e] || !seen_q[c][i][e] || granted[c][i][e]) begin
            rounds_q[c][i][e] <= '0;
            passes_q[c][i][e] <= '0;
            held_q[c][i][e]   <= 1'b0;
          end else begin
            if (watch_start[i] && rounds_q[c][i][e] <= COUNT_W'(ROUND_BOUND)) begin
              rounds_q[c][i][e] <= rounds_q[c][i][e] + 1'b1;
            end
            held_q[c][i][e] <= (held_q[c][i][e] && reserve_valid_q[i]) || ready[c][i][e];
            if ((held_q[c][i][e] || ready[c][i][e]) && granted_other[i][e] &&
                passes_q[c][i][e] <= COUNT_W'(PASS_BOUND)) begin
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
            reach_egress_passes : assert (passes_q[c][i][e] < COUNT_W'(REACH_PASSES));
          end
        end
      end
    end
  end

  // An ingress that holds a usable grant of a copy it may take accepts in
  // that cycle, unless the fast path takes the ingress or one of its granted
  // egresses. The pointers move only on an accept, so a grant refused in a
  // steady state would idle its egress for good while both counts above stay
  // at zero (two reserved multicast sets granted crosswise, for example).
  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_accept
    logic [NUM_XPORTS-1:0] granted_here;
    logic [NUM_XPORTS-1:0] takeable;

    always_comb begin
      for (int e = 0; e < NUM_XPORTS; e++) begin
        granted_here[e] = grant_q[e][i];
        takeable[e] = grant_q[e][i] && egress_usable[e] &&
            ((unicast_request_q[i][e] && unicast_allow[i][e]) ||
             (multicast_request_q[i][e] && multicast_allow[i][e] && e != int'(CPU_PORT)));
      end
      if (rst_n) begin
        round_egress_state_accept :
        assert (takeable == '0 || fast_grant[i] || (granted_here & fast_taken) != '0 ||
                accept_valid[i]);
      end
    end
  end

  // Strengthening of the round bound. Each watch that a waiting copy sees
  // start on another slot moves the ingress's slot pointer at least one slot
  // nearer to the copy's own, so the watches counted plus the pointer's
  // distance to that slot never grow until the copy is watched.
  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_watch
    localparam int unsigned SLOTS = 2 * NUM_PORTS;
    localparam int unsigned SLOT_W = $clog2(SLOTS);

    logic [SLOTS-1:0] slot_request;
    logic [SLOT_W-1:0] slot_pointer;
    logic watching;
    logic [NUM_XPORTS-1:0] watch_map;

    assign slot_request = u_request.g_ingress[i].slot_request_q;
    assign slot_pointer = u_request.g_ingress[i].slot_pointer_q;
    assign watching = u_request.watch_valid_q[i];
    assign watch_map = reserve_map_q[i];

    always_comb begin
      if (rst_n) begin
        round_state_watch_map :
        assert (watching ? ((watch_map & (watch_map - 1'b1)) == '0 &&
                            watch_map[NUM_XPORTS-1:NUM_PORTS] == '0 && watch_map != '0) :
                    watch_map == '0);
      end
    end

    for (genvar c = 0; c < CLASSES; c++) begin : g_class
      for (genvar e = 0; e < NUM_PORTS; e++) begin : g_egress
        localparam int unsigned SLOT = 2 * e + c;
        logic watched;
        logic [SLOT_W-1:0] distance;

        assign watched  = watching && watch_map[e] && (reserve_multicast_q[i] == 1'(c));
        assign distance = SLOT_W'(SLOT) - slot_pointer;

        always_comb begin
          if (rst_n) begin
            round_state_seen : assert (!seen_q[c][i][e] || slot_request[SLOT]);
            round_state_distance :
            assert (watched ||
                    ({1'b0, rounds_q[c][i][e]} + (COUNT_W + 1)'(distance) <
                     (COUNT_W + 1)'(ROUND_BOUND)));
          end
        end
      end
    end
  end

  // Strengthening of the egress share. Once the reserved copy is ready it
  // keeps its stream, budget and request, so after its first cycle its
  // request stands in the grant stage, and after its second the fast path
  // can no longer take the egress. Every normal grant of the egress to
  // another ingress then moves the egress pointer nearer to the copy's
  // ingress. The passes counted, the grant now visible, the pointer's
  // distance to the ingress (or N - 1 in the first ready cycle, whose grant
  // was picked before the copy asked) and one for a fast grant still
  // possible never add up to more than N while the copy waits.
  localparam logic [PORT_W-1:0] LAST_PORT = PORT_W'(NUM_XPORTS - 1);

  logic [PORT_W-1:0] egress_pointer[NUM_XPORTS];
  logic [PORT_W-1:0] egress_pick[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] granted_any;
  logic [NUM_XPORTS-1:0] fast_possible;
  logic [NUM_XPORTS-1:0] closed;
  logic ready_last_q[CLASSES][NUM_XPORTS][NUM_PORTS];

  function automatic logic [PORT_W-1:0] distance(input logic [PORT_W-1:0] from,
                                                 input logic [PORT_W-1:0] to);
    return (to >= from) ? to - from : to + PORT_W'(NUM_XPORTS) - from;
  endfunction

  always_comb begin
    for (int e = 0; e < NUM_XPORTS; e++) begin
      egress_pointer[e] = u_grant.grant_pointer_q[e];
      egress_pick[e] = u_grant.grant_index_q[e];
      granted_any[e] = 1'b0;
      for (int i = 0; i < NUM_XPORTS; i++) begin
        if (arb_ibm_grant[i].valid && arb_ibm_grant[i].port_map[e]) begin
          granted_any[e] = 1'b1;
        end
      end
      // Busy and taking no next copy, as in the cycle after every accept
      closed[e] = egress_busy_q[e] && !(egress_ending_q[e] && !egress_next_q[e]);
      // Now, or next cycle once a release frees the egress
      fast_possible[e] = (!egress_busy_q[e] && !grant_held_q[e]) ||
          (!grant_any_q[e] && !granted_any[e]);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          ready_last_q[c][i][e] <= rst_n && ready[c][i][e];
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_XPORTS; e++) begin : g_pick
    always_comb begin
      if (rst_n) begin
        round_egress_state_pointer :
        assert (egress_pointer[e] <= LAST_PORT && egress_pick[e] <= LAST_PORT);
        round_egress_state_pick :
        assert (grant_q[e] == (grant_any_q[e] ? NUM_XPORTS'(1) << egress_pick[e] : '0));
      end
    end
  end

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_rate
    always_comb begin
      logic [RATE_W+1:0] rate_sum;
      rate_sum = '0;
      for (int s = 0; s < STREAMS; s++) begin
        if (stream_busy_q[i][s]) begin
          rate_sum = rate_sum + (RATE_W + 2)'(stream_rate_q[i][s]);
        end
      end
      if (rst_n) begin
        round_egress_state_rate :
        assert (rate_sum == (RATE_W + 2)'(ingress_rate_q[i]) &&
                ingress_rate_q[i] <= READ_BUDGET &&
                stream_rate_q[i][BYPASS_STREAM] == '0);
      end
    end
  end

  // Strengthening for the claim of the CPU egress. One ingress holds the
  // claim, and where its claimed copy and its reservation both hold a stream,
  // the free read streams and the budget cover the two.
  logic [NUM_XPORTS-1:0] claim;
  logic [NUM_XPORTS-1:0] claim_hold;
  logic claim_ready;

  assign claim = u_request.cpu_claim_q;
  assign claim_hold = u_request.cpu_claim_hold;
  assign claim_ready = u_request.cpu_claim_ready_q;

  always_comb begin
    if (rst_n) begin
      round_egress_state_claim_one : assert ((claim & (claim - 1'b1)) == '0);
      round_egress_state_claim_ready : assert (!claim_ready || claim != '0);
    end
  end

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_claim
    logic line_holds;
    logic cpu_holds;
    logic line_taken;
    logic [1:0] free_reads;
    logic [RATE_W+1:0] rate_needed;

    assign line_taken = arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
        (arb_ibm_grant[i].mc == reserve_multicast_q[i]) &&
        ((arb_ibm_grant[i].port_map & reserve_map_q[i]) != '0);
    assign line_holds = reserve_ready[i] && !line_taken;
    assign cpu_holds = claim_ready && claim_hold[i];

    always_comb begin
      free_reads = '0;
      for (int s = 0; s < READ_STREAMS; s++) begin
        free_reads = free_reads + 2'(!stream_busy_q[i][s]);
      end
      rate_needed = (RATE_W + 2)'(ingress_rate_q[i]);
      if (line_holds) begin
        rate_needed = rate_needed + (RATE_W + 2)'(u_request.reserve_fast[i] ? RATE_25G : RATE_10G);
      end
      if (cpu_holds) begin
        rate_needed = rate_needed + (RATE_W + 2)'(RATE_10G);
      end
      if (rst_n) begin
        round_egress_state_claim_streams : assert (free_reads >= 2'(line_holds) + 2'(cpu_holds));
        round_egress_state_claim_budget : assert (rate_needed <= (RATE_W + 2)'(READ_BUDGET));
      end
    end
  end

  // Claim share of the CPU bound. While an aged CPU copy waits unclaimed,
  // each claim of another ingress moves the claim pointer at least one
  // ingress nearer to it, so the claims counted plus the pointer's distance
  // to its ingress stay below N.
  localparam int unsigned CLAIM_BOUND = NUM_XPORTS - 1;
  // Claims that the reach task must see an aged copy wait for
  localparam int unsigned REACH_CLAIMS = 2;

  logic [NUM_XPORTS-1:0] aged;
  logic [NUM_XPORTS-1:0] claim_pick;
  logic [PORT_W-1:0] claim_pointer;
  logic [COUNT_W-1:0] claims_q[NUM_XPORTS];

  assign aged = u_request.cpu_aged;
  assign claim_pick = u_request.claim_pick;
  assign claim_pointer = u_request.claim_pointer_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      if (!rst_n || !aged[i] || claim[i]) begin
        claims_q[i] <= '0;
      end else if (u_request.cpu_claim_start && !claim_pick[i] &&
                   claims_q[i] <= COUNT_W'(CLAIM_BOUND)) begin
        claims_q[i] <= claims_q[i] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      round_cpu_state_pointer : assert (claim_pointer <= LAST_PORT);
    end
  end

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_cpu
    logic [PORT_W:0] claim_sum;

    assign claim_sum = (PORT_W + 1)'(claims_q[i]) + (PORT_W + 1)'(distance(
        claim_pointer, PORT_W'(i)
    ));

    always_comb begin
      if (rst_n) begin
        round_cpu_bound : assert (claims_q[i] <= COUNT_W'(CLAIM_BOUND));
        reach_cpu_claims : assert (claims_q[i] < COUNT_W'(REACH_CLAIMS));
        round_cpu_state_distance :
        assert (!aged[i] || claim[i] || claim_sum <= (PORT_W + 1)'(CLAIM_BOUND));
      end
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_share
    for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
      for (genvar e = 0; e < NUM_PORTS; e++) begin : g_egress
        logic requested;
        logic [PORT_W-1:0] pointer_distance;
        logic [PORT_W-1:0] pick_distance;
        logic [COUNT_W+2:0] share_sum;

        assign requested = (c == 0) ? unicast_request_q[i][e] : multicast_request_q[i][e];
        assign pointer_distance = distance(egress_pointer[e], PORT_W'(i));
        assign pick_distance = distance(egress_pointer[e], egress_pick[e]);

        always_comb begin
          share_sum = (COUNT_W + 3)'(passes_q[c][i][e]) + (COUNT_W + 3)'(granted_other[i][e]) +
              (COUNT_W + 3)'(fast_possible[e]) +
              (ready_last_q[c][i][e] ? (COUNT_W + 3)'(pointer_distance) :
                                       (COUNT_W + 3)'(NUM_XPORTS - 1));
          if (rst_n) begin
            round_egress_state_ready :
            assert (!ready[c][i][e] || (reserve_valid_q[i] && requested &&
                                        (reserve_ok[i] || granted[c][i][e])));
            round_egress_state_held : assert (!held_q[c][i][e] || ready[c][i][e]);
            round_egress_state_last : assert (!held_q[c][i][e] || ready_last_q[c][i][e]);
            round_egress_state_idle : assert (held_q[c][i][e] || passes_q[c][i][e] == '0);
            round_egress_state_asked : assert (!ready_last_q[c][i][e] || grant_any_q[e]);
            round_egress_state_order :
            assert (!ready_last_q[c][i][e] || closed[e] || pick_distance <= pointer_distance);
            round_egress_state_potential :
            assert (!ready[c][i][e] || granted[c][i][e] || share_sum <= (COUNT_W + 3)'(PASS_BOUND));
          end
        end
      end
    end
  end

endmodule

bind tg_arbiter tg_formal_rounds u_formal_rounds (
    .clk(clk),
    .rst_n(unit_rst_n),
    .ibm_arb_req(ibm_arb_req),
    .arb_ibm_grant(arb_ibm_grant),
    .enable_map_q(enable_map_q),
    .watch_start(watch_start),
    .reserve_valid_q(reserve_valid_q),
    .reserve_multicast_q(reserve_multicast_q),
    .reserve_map_q(reserve_map_q),
    .reserve_ok(reserve_ok),
    .reserve_ready(reserve_ready),
    .unicast_request_q(unicast_request_q),
    .multicast_request_q(multicast_request_q),
    .grant_q(grant_q),
    .grant_any_q(grant_any_q),
    .grant_held_q(grant_held_q),
    .egress_busy_q(egress_busy_q),
    .egress_ending_q(egress_ending_q),
    .egress_next_q(egress_next_q),
    .stream_busy_q(stream_busy_q),
    .stream_rate_q(stream_rate_q),
    .ingress_rate_q(ingress_rate_q),
    .egress_usable(egress_usable),
    .unicast_allow(unicast_allow),
    .multicast_allow(multicast_allow),
    .fast_grant(fast_grant),
    .fast_taken(fast_taken),
    .accept_valid(accept_valid)
);
