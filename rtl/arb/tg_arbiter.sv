// Crossbar arbiter. The normal path is a pipeline of request masking, a
// round-robin grant per egress and an accept per ingress (iSLIP with one
// iteration), each in its own register stage. Each ingress watches one of
// its copies in turn and reserves its next stream and budget for it once it
// has waited long, and a CPU copy that has waited as long claims the CPU
// egress.
// The fast path decides in the cycle of its request on the stream kept for
// the bypass, and wins any egress or ingress the accept stage wants in that
// cycle. Releases only clear the busy registers, and grants, launches and
// connections leave from registers. A unicast copy that announces its end lets
// the egress take one next unicast grant, held in a second connection that
// replaces the first when the end beat leaves.
module tg_arbiter
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_XPORTS-1:0] egress_fast_map,
    input logic [NUM_XPORTS-1:0] egress_enable_map,
    input logic [NUM_XPORTS-1:0] egress_idle_map,
    input logic [WORD_CNT_W-1:0] cpu_room_words,

    input tg_fast_req_t ibm_arb_fast_req[NUM_XPORTS],
    input tg_arb_req_t ibm_arb_req[NUM_XPORTS],
    output tg_grant_t arb_ibm_grant[NUM_XPORTS],
    input tg_release_t ibm_arb_release[NUM_XPORTS],
    output tg_chain_t arb_ibm_chain[NUM_XPORTS],

    output tg_xconn_t arb_xbar_conn[NUM_XPORTS],
    output logic [NUM_XPORTS-1:0] arb_egress_stale,
    output tg_launch_t arb_egress_launch[NUM_XPORTS]
);

  // Second reset synchronizer stage
  logic unit_rst_n;

  tg_reset_stage u_reset_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n)
  );

  // The CPU egress stays closed this long after a release so that the
  // last beats of the previous frame, still in the crossbar, show in
  // cpu_room_words before the next room check is sampled.
  localparam int unsigned CPU_HOLD_CYCLES = 4;
  localparam int unsigned CPU_HOLD_W = $clog2(CPU_HOLD_CYCLES + 1);

  // Local copies of the settings, one cycle behind the switch's own, so
  // that the wide masks do not load the switch-wide registers. The accept
  // stage and the fast path use the enable map as it is, because a stopped
  // port must get no grant at once.
  logic [NUM_XPORTS-1:0] speed_map_q;
  logic [NUM_XPORTS-1:0] enable_map_q;

  // Egress state
  logic [NUM_XPORTS-1:0] egress_busy_q;
  logic [NUM_XPORTS-1:0] egress_busy_next;
  // A connection in place while its egress was stopped, kept through the
  // handover and chained copies until the egress is idle again
  logic [NUM_XPORTS-1:0] egress_stale_q;
  logic [NUM_XPORTS-1:0] egress_release;
  logic [NUM_XPORTS-1:0] egress_usable;
  logic [NUM_XPORTS-1:0] egress_commit;
  logic [NUM_XPORTS-1:0] egress_accept;
  logic [NUM_XPORTS-1:0] grant_held_q;
  logic [CPU_HOLD_W-1:0] cpu_hold_q;

  // Handover to the next source
  logic [NUM_XPORTS-1:0] egress_ending;
  logic [NUM_XPORTS-1:0] egress_ending_q;
  logic [NUM_XPORTS-1:0] egress_next_q;
  logic [NUM_XPORTS-1:0] egress_next_usable;
  logic [NUM_XPORTS-1:0] egress_next_take;
  logic [NUM_XPORTS-1:0] egress_switch;
  logic [PORT_W-1:0] next_src_q[NUM_XPORTS];
  logic [STREAM_W-1:0] next_stream_q[NUM_XPORTS];
  logic [PORT_W-1:0] switch_src[NUM_XPORTS];
  logic [STREAM_W-1:0] switch_stream[NUM_XPORTS];
  logic [STREAMS-1:0] ingress_go[NUM_XPORTS];

  // Ingress state
  logic [STREAMS-1:0] stream_busy_q[NUM_XPORTS];
  logic [RATE_W-1:0] stream_rate_q[NUM_XPORTS][STREAMS];
  logic [RATE_W-1:0] ingress_rate_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] ingress_one_free;
  logic [NUM_XPORTS-1:0] ingress_two_free;
  logic [NUM_XPORTS-1:0] ingress_three_free;
  logic [STREAM_W-1:0] ingress_stream_pick[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] fast_stream_ok;

  // Request stage
  logic [NUM_XPORTS-1:0] unicast_allow[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] multicast_allow[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] unicast_request_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] multicast_request_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] reserve_valid_q;
  logic [NUM_XPORTS-1:0] reserve_multicast_q;
  logic [NUM_XPORTS-1:0] reserve_map_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] reserve_fast;
  logic [NUM_XPORTS-1:0] reserve_ok;
  logic [NUM_XPORTS-1:0] watch_valid_q;
  logic [NUM_XPORTS-1:0] watch_start;
  logic [NUM_XPORTS-1:0] reserve_ready;
  logic [NUM_XPORTS-1:0] cpu_aged;
  logic [NUM_XPORTS-1:0] cpu_claim_q;
  logic [NUM_XPORTS-1:0] cpu_claim_hold;
  logic cpu_claim_ready_q;
  logic cpu_claim_start;

  // Grant and accept stages
  logic [NUM_XPORTS-1:0] grant_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] grant_any_q;
  logic [NUM_XPORTS-1:0] accept_valid;
  logic [NUM_XPORTS-1:0] accept_multicast;
  logic [NUM_XPORTS-1:0] accept_rate_fast;
  logic [NUM_XPORTS-1:0] accept_cpu;
  logic [NUM_XPORTS-1:0] accept_map[NUM_XPORTS];

  // Fast path
  logic [NUM_XPORTS-1:0] fast_grant;
  logic [NUM_XPORTS-1:0] fast_grant_map[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] fast_taken;
  tg_launch_t fast_launch[NUM_XPORTS];

  // Commit
  logic [NUM_XPORTS-1:0] commit_valid;
  logic [NUM_XPORTS-1:0] commit_map[NUM_XPORTS];
  logic [STREAM_W-1:0] commit_stream[NUM_XPORTS];
  logic [PORT_W-1:0] egress_commit_src[NUM_XPORTS];
  logic [STREAM_W-1:0] egress_commit_stream[NUM_XPORTS];

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      speed_map_q  <= '1;
      enable_map_q <= '0;
    end else begin
      speed_map_q  <= egress_fast_map;
      enable_map_q <= egress_enable_map;
    end
  end

  // Whether at least two, and at least one, of the bits are set, as a tree
  localparam int unsigned LEAVES = 1 << $clog2(NUM_XPORTS);

  function automatic logic [1:0] at_least_two(input logic [NUM_XPORTS-1:0] bits);
    logic [LEAVES-1:0] any;
    logic [LEAVES-1:0] two;
    any = '0;
    two = '0;
    any[NUM_XPORTS-1:0] = bits;
    for (int width = LEAVES / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        two[k] = two[2*k] || two[2*k+1] || (any[2*k] && any[2*k+1]);
        any[k] = any[2*k] || any[2*k+1];
      end
    end
    return {two[0], any[0]};
  endfunction

  // Free read streams per ingress
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      int unsigned free_count;
      free_count = 0;
      ingress_stream_pick[i] = '0;
      for (int s = READ_STREAMS - 1; s >= 0; s--) begin
        if (!stream_busy_q[i][s]) begin
          ingress_stream_pick[i] = STREAM_W'(s);
          free_count = free_count + 1;
        end
      end
      ingress_one_free[i] = free_count >= 1;
      ingress_two_free[i] = free_count >= 2;
      ingress_three_free[i] = free_count >= 3;
      // A bypass end beat leaving now frees the stream, because the next
      // bypass unit sends nothing before the second cycle after its grant.
      // The request says so itself, since the release comes too late in the
      // cycle for the fast grant.
      fast_stream_ok[i] = !stream_busy_q[i][BYPASS_STREAM] ||
          ibm_arb_fast_req[i].stream_ending;
    end
  end

  // Release and ending decode, which only act on busy egresses
  always_comb begin
    for (int e = 0; e < NUM_XPORTS; e++) begin
      egress_release[e] = 1'b0;
      egress_ending[e]  = 1'b0;
      for (int i = 0; i < NUM_XPORTS; i++) begin
        if (arb_xbar_conn[e].src_port == PORT_W'(i) && ibm_arb_release[i].valid &&
            ibm_arb_release[i].stream == arb_xbar_conn[e].stream) begin
          egress_release[e] = egress_busy_q[e];
        end
        if (arb_xbar_conn[e].src_port == PORT_W'(i) && ibm_arb_release[i].ending &&
            ibm_arb_release[i].ending_stream == arb_xbar_conn[e].stream) begin
          egress_ending[e] = egress_busy_q[e];
        end
      end
    end
  end

  // An ending egress takes one next unicast copy. The CPU egress never does,
  // because its room check must see the previous frame whole.
  always_comb begin
    egress_next_usable = egress_enable_map & egress_busy_q & egress_ending_q & ~egress_next_q &
        ~egress_stale_q;
    egress_next_usable[CPU_PORT] = 1'b0;
  end

  always_comb begin
    egress_usable = egress_enable_map & ~egress_busy_q;
    if (cpu_hold_q != '0) begin
      egress_usable[CPU_PORT] = 1'b0;
    end
  end

  tg_arb_request u_request (
      .clk(clk),
      .rst_n(unit_rst_n),
      .ibm_arb_req(ibm_arb_req),
      .arb_ibm_grant(arb_ibm_grant),
      .speed_map_q(speed_map_q),
      .enable_map_q(enable_map_q),
      .cpu_room_words(cpu_room_words),
      .ingress_one_free(ingress_one_free),
      .ingress_two_free(ingress_two_free),
      .ingress_three_free(ingress_three_free),
      .ingress_rate_q(ingress_rate_q),
      .unicast_allow(unicast_allow),
      .multicast_allow(multicast_allow),
      .unicast_request_q(unicast_request_q),
      .multicast_request_q(multicast_request_q),
      .reserve_valid_q(reserve_valid_q),
      .reserve_multicast_q(reserve_multicast_q),
      .reserve_map_q(reserve_map_q),
      .reserve_fast(reserve_fast),
      .reserve_ok(reserve_ok),
      .reserve_ready_q(reserve_ready),
      .watch_valid_q(watch_valid_q),
      .watch_start(watch_start),
      .cpu_aged(cpu_aged),
      .cpu_claim_q(cpu_claim_q),
      .cpu_claim_hold(cpu_claim_hold),
      .cpu_claim_ready_q(cpu_claim_ready_q),
      .cpu_claim_start(cpu_claim_start)
  );

  tg_arb_grant u_grant (
      .clk(clk),
      .rst_n(unit_rst_n),
      .unicast_request_q(unicast_request_q),
      .multicast_request_q(multicast_request_q),
      .egress_accept(egress_accept),
      .grant_q(grant_q),
      .grant_any_q(grant_any_q)
  );

  tg_arb_fast u_fast (
      .ibm_arb_fast_req(ibm_arb_fast_req),
      .speed_map_q(speed_map_q),
      .egress_enable_map(egress_enable_map),
      .egress_idle_map(egress_idle_map),
      .egress_busy_q(egress_busy_q),
      .grant_held_q(grant_held_q),
      .fast_stream_ok(fast_stream_ok),
      .fast_grant(fast_grant),
      .fast_grant_map(fast_grant_map),
      .fast_taken(fast_taken),
      .fast_launch(fast_launch)
  );

  tg_arb_accept u_accept (
      .clk(clk),
      .rst_n(unit_rst_n),
      .grant_q(grant_q),
      .unicast_request_q(unicast_request_q),
      .multicast_request_q(multicast_request_q),
      .egress_usable(egress_usable),
      .egress_next_usable(egress_next_usable),
      .speed_map_q(speed_map_q),
      .unicast_allow(unicast_allow),
      .multicast_allow(multicast_allow),
      .reserve_valid_q(reserve_valid_q),
      .reserve_multicast_q(reserve_multicast_q),
      .reserve_map_q(reserve_map_q),
      .reserve_fast(reserve_fast),
      .reserve_ok(reserve_ok),
      .cpu_claim_q(cpu_claim_q),
      .fast_grant(fast_grant),
      .fast_taken(fast_taken),
      .accept_valid(accept_valid),
      .accept_multicast(accept_multicast),
      .accept_rate_fast(accept_rate_fast),
      .accept_cpu(accept_cpu),
      .accept_map(accept_map)
  );

  // Commit per ingress, fast path first
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      commit_valid[i]  = fast_grant[i] || accept_valid[i];
      commit_stream[i] = fast_grant[i] ? BYPASS_STREAM : ingress_stream_pick[i];
      if (fast_grant[i]) begin
        commit_map[i] = fast_grant_map[i];
      end else if (accept_valid[i]) begin
        commit_map[i] = accept_map[i];
      end else begin
        commit_map[i] = '0;
      end
    end
  end

  // Commit per egress
  always_comb begin
    for (int e = 0; e < NUM_XPORTS; e++) begin
      egress_commit[e] = 1'b0;
      egress_accept[e] = 1'b0;
      egress_commit_src[e] = '0;
      egress_commit_stream[e] = '0;
      for (int i = 0; i < NUM_XPORTS; i++) begin
        if (commit_map[i][e]) begin
          egress_commit[e] = 1'b1;
          egress_accept[e] = !fast_grant[i];
          egress_commit_src[e] = egress_commit_src[e] | PORT_W'(i);
          egress_commit_stream[e] = egress_commit_stream[e] | ingress_stream_pick[i];
        end
      end
      if (fast_taken[e]) begin
        egress_commit_stream[e] = BYPASS_STREAM;
      end
    end
  end

  // Next connection. A commit to a busy egress is always a next copy, and the
  // release of the current copy hands the egress over, in its own cycle when
  // the two meet.
  always_comb begin
    for (int e = 0; e < NUM_XPORTS; e++) begin
      egress_next_take[e] = egress_commit[e] && egress_busy_q[e];
      egress_switch[e] = egress_release[e] && (egress_next_q[e] || egress_next_take[e]);
      switch_src[e] = egress_next_q[e] ? next_src_q[e] : egress_commit_src[e];
      switch_stream[e] = egress_next_q[e] ? next_stream_q[e] : egress_commit_stream[e];
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      ingress_go[i] = '0;
      for (int e = 0; e < NUM_XPORTS; e++) begin
        if (egress_switch[e] && switch_src[e] == PORT_W'(i)) begin
          ingress_go[i][switch_stream[e]] = 1'b1;
        end
      end
    end
  end

  assign egress_busy_next = (egress_busy_q & ~(egress_release & ~egress_switch)) | egress_commit;
  assign arb_egress_stale = egress_stale_q;

  // Egress state and connections. The end beat of a copy enters the crossbar
  // in the cycle of its release, and the next source sends from the cycle
  // after, when its connection is in place, so no idle cycle lies between.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      egress_busy_q <= '0;
      egress_stale_q <= '0;
      egress_ending_q <= '0;
      egress_next_q <= '0;
      grant_held_q <= '0;
      for (int e = 0; e < NUM_XPORTS; e++) begin
        arb_xbar_conn[e] <= '0;
        next_src_q[e] <= '0;
        next_stream_q[e] <= '0;
      end
    end else begin
      egress_busy_q <= egress_busy_next;
      egress_stale_q <= (egress_stale_q | ~egress_enable_map) & egress_busy_next;
      egress_ending_q <= (egress_ending_q | egress_ending) & egress_busy_q & ~egress_release;
      egress_next_q <= (egress_next_q | egress_next_take) & ~egress_switch;
      grant_held_q <= grant_any_q;
      for (int e = 0; e < NUM_XPORTS; e++) begin
        arb_xbar_conn[e].valid <= egress_busy_q[e] || egress_commit[e];
        if (egress_switch[e]) begin
          arb_xbar_conn[e].src_port <= switch_src[e];
          arb_xbar_conn[e].stream   <= switch_stream[e];
        end else if (egress_commit[e] && !egress_busy_q[e]) begin
          arb_xbar_conn[e].src_port <= egress_commit_src[e];
          arb_xbar_conn[e].stream   <= egress_commit_stream[e];
        end
        if (egress_next_take[e]) begin
          next_src_q[e] <= egress_commit_src[e];
          next_stream_q[e] <= egress_commit_stream[e];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      cpu_hold_q <= '0;
    end else if (egress_release[CPU_PORT]) begin
      cpu_hold_q <= CPU_HOLD_W'(CPU_HOLD_CYCLES);
    end else if (cpu_hold_q != '0) begin
      cpu_hold_q <= cpu_hold_q - 1'b1;
    end
  end

  // Streams and budget per ingress. A stream that gives its ending notice has
  // issued its last read, so its rate comes back then and the ingress can be
  // granted its next copy while this one still leaves.
  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    logic [STREAMS-1:0] stream_release;
    logic [STREAMS-1:0] stream_ending;
    logic [STREAMS-1:0] stream_take;
    logic [ RATE_W-1:0] release_rate;
    logic [ RATE_W-1:0] ending_rate;
    logic [ RATE_W-1:0] rate_base;
    logic [ RATE_W-1:0] rate_plus_slow;
    logic [ RATE_W-1:0] rate_plus_fast;
    logic [ RATE_W-1:0] commit_rate;

    always_comb begin
      release_rate = '0;
      ending_rate  = '0;
      for (int s = 0; s < STREAMS; s++) begin
        stream_release[s] = ibm_arb_release[i].valid &&
            (ibm_arb_release[i].stream == STREAM_W'(s)) && stream_busy_q[i][s];
        stream_ending[s] = ibm_arb_release[i].ending &&
            (ibm_arb_release[i].ending_stream == STREAM_W'(s)) && stream_busy_q[i][s] &&
            !stream_release[s];
        if (s == int'(BYPASS_STREAM)) begin
          stream_take[s] = fast_grant[i];
        end else begin
          stream_take[s] = accept_valid[i] && (ingress_stream_pick[i] == STREAM_W'(s));
        end
        if (stream_release[s]) begin
          release_rate = stream_rate_q[i][s];
        end
        if (stream_ending[s]) begin
          ending_rate = stream_rate_q[i][s];
        end
      end
    end

    // The sums are formed ahead of the accept, which only selects one
    always_comb begin
      rate_base = ingress_rate_q[i] - release_rate - ending_rate;
      rate_plus_slow = rate_base + RATE_10G;
      rate_plus_fast = rate_base + RATE_25G;
      if (!accept_valid[i]) begin
        commit_rate = '0;
      end else if (accept_cpu[i]) begin
        commit_rate = RATE_10G;
      end else if (accept_rate_fast[i]) begin
        commit_rate = RATE_25G;
      end else begin
        commit_rate = RATE_10G;
      end
    end

    always_ff @(posedge clk or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        stream_busy_q[i] <= '0;
      end else begin
        stream_busy_q[i] <= (stream_busy_q[i] & ~stream_release) | stream_take;
      end
    end

    always_ff @(posedge clk or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        ingress_rate_q[i] <= '0;
      end else if (commit_rate == RATE_25G) begin
        ingress_rate_q[i] <= rate_plus_fast;
      end else if (commit_rate == RATE_10G) begin
        ingress_rate_q[i] <= rate_plus_slow;
      end else begin
        ingress_rate_q[i] <= rate_base;
      end
    end

    for (genvar s = 0; s < STREAMS; s++) begin : g_stream
      always_ff @(posedge clk or negedge unit_rst_n) begin
        if (!unit_rst_n) begin
          stream_rate_q[i][s] <= '0;
        end else if (stream_take[s]) begin
          stream_rate_q[i][s] <= commit_rate;
        end else if (stream_ending[s]) begin
          stream_rate_q[i][s] <= '0;
        end
      end
    end
  end

  // Chained reads. An ingress may go on from a copy to the next head of the
  // same queue without a round while no other copy asks for that egress, its
  // own head of the other class included, and it holds no reservation for
  // another copy. The requests are the buffer managers' own, before any
  // masking, so an ingress without a free stream still stops the chain.
  logic [NUM_XPORTS-1:0] chain_any;
  logic [NUM_XPORTS-1:0] chain_two;

  always_comb begin
    for (int e = 0; e < NUM_XPORTS; e++) begin
      logic [NUM_XPORTS-1:0] column;
      for (int i = 0; i < NUM_XPORTS; i++) begin
        column[i] = ibm_arb_req[i].uc_req[e] || ibm_arb_req[i].mc_req[e];
      end
      {chain_two[e], chain_any[e]} = at_least_two(column);
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        arb_ibm_chain[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        for (int e = 0; e < NUM_XPORTS; e++) begin
          logic own;
          logic open;
          logic reserved_here;
          own = ibm_arb_req[i].uc_req[e] || ibm_arb_req[i].mc_req[e];
          open = enable_map_q[i] && enable_map_q[e] && !egress_stale_q[e] && (e != CPU_PORT) &&
              !chain_two[e] && !(chain_any[e] && !own);
          reserved_here = reserve_valid_q[i] && reserve_map_q[i][e];
          arb_ibm_chain[i].uc_map[e] <= open && !ibm_arb_req[i].mc_req[e] &&
              (!reserve_valid_q[i] || (reserved_here && !reserve_multicast_q[i]));
          arb_ibm_chain[i].mc_map[e] <= open && !ibm_arb_req[i].uc_req[e] &&
              (!reserve_valid_q[i] || (reserved_here && reserve_multicast_q[i]));
        end
        arb_ibm_chain[i].go <= ingress_go[i];
      end
    end
  end

  // Grant and launch registers. The valid bits load every cycle and the
  // fields only with their valid bit, as they are read only under it.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        arb_ibm_grant[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        arb_ibm_grant[i].valid <= commit_valid[i];
        if (commit_valid[i]) begin
          arb_ibm_grant[i].fast <= fast_grant[i];
          arb_ibm_grant[i].mc <= fast_grant[i] ? ibm_arb_fast_req[i].mc_class : accept_multicast[i];
          arb_ibm_grant[i].hold <= !fast_grant[i] && ((commit_map[i] & egress_busy_q) != '0);
          arb_ibm_grant[i].rate_fast <= accept_rate_fast[i];
          arb_ibm_grant[i].stream <= commit_stream[i];
          arb_ibm_grant[i].port_map <= commit_map[i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      for (int e = 0; e < NUM_XPORTS; e++) begin
        arb_egress_launch[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_XPORTS; e++) begin
        arb_egress_launch[e].valid <= fast_launch[e].valid;
        if (fast_launch[e].valid) begin
          arb_egress_launch[e].src_port  <= fast_launch[e].src_port;
          arb_egress_launch[e].src_speed <= fast_launch[e].src_speed;
          arb_egress_launch[e].sof_cycle <= fast_launch[e].sof_cycle;
        end
      end
    end
  end

endmodule
