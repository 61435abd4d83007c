// Crossbar arbiter. The normal path is a three-stage request, grant and
// accept pipeline (iSLIP with one iteration) whose accept stage is the
// only place, besides the fast path, where egresses and streams are
// taken. The fast path decides in the cycle of the request and wins any
// egress or ingress the accept stage wants in that cycle. Grants,
// launches and connections leave from registers.
//
// Round bound. Call a round of egress e a cycle in which e holds a grant
// at the accept stage, is still free, is not taken by the fast path, and
// the ingress it granted accepts some normal grant. While the requests at
// e stay asserted, their ingresses keeping a free stream and read budget,
// e keeps granting the same ingress j until j accepts e.
// j accepts unicast at least every other round (class alternation) and
// its unicast pointer reaches e within N unicast accepts, or it accepts
// e's speed set within two multicast accepts, so e passes j within 2N
// rounds. At most N - 1 ingresses sit between e's pointer and a waiting
// ingress, and none of them is granted twice before it, so a waiting head
// is granted within 2 * N * N rounds (N = NUM_XPORTS, 2178 for 33 ports)
// and within N - 1 accepted grants of e to other ingresses.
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

    output tg_xconn_t arb_xbar_conn[NUM_XPORTS],
    output tg_launch_t arb_egress_launch[NUM_XPORTS]
);

  // Rates in units of 2.5 Gb/s
  localparam int unsigned RATE_W = 4;
  localparam logic [RATE_W-1:0] READ_BUDGET = 4'd15;
  localparam logic [RATE_W-1:0] RATE_10G = 4'd4;
  localparam logic [RATE_W-1:0] RATE_25G = 4'd10;

  // The CPU egress stays closed this long after a release so that the
  // last beats of the previous frame, still in the crossbar, show in
  // cpu_room_words before the next room check is sampled.
  localparam int unsigned CPU_HOLD_CYCLES = 4;
  localparam int unsigned CPU_HOLD_W = $clog2(CPU_HOLD_CYCLES + 1);

  // Egress state
  logic [NUM_XPORTS-1:0] egress_busy_q;
  logic [NUM_XPORTS-1:0] egress_release;
  logic [NUM_XPORTS-1:0] egress_open;
  logic [NUM_XPORTS-1:0] egress_commit;
  logic [NUM_XPORTS-1:0] egress_accept;
  logic [CPU_HOLD_W-1:0] cpu_hold_q;

  // Ingress state
  logic [STREAMS-1:0] stream_busy_q[NUM_XPORTS];
  logic [RATE_W-1:0] stream_rate_q[NUM_XPORTS][STREAMS];
  logic [RATE_W-1:0] ingress_rate_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] ingress_stream_free;
  logic [STREAM_W-1:0] ingress_stream_pick[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] ingress_fits_slow;
  logic [NUM_XPORTS-1:0] ingress_fits_fast;

  // Pipeline
  logic [NUM_XPORTS-1:0] req_uc_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] req_mc_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] grant_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] accept_valid;
  logic [NUM_XPORTS-1:0] accept_mc;
  logic [NUM_XPORTS-1:0] accept_map[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] fast_grant;
  logic [NUM_XPORTS-1:0] fast_grant_map[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] fast_taken;
  tg_launch_t fast_launch[NUM_XPORTS];

  // Commit
  logic [NUM_XPORTS-1:0] commit_valid;
  logic [NUM_XPORTS-1:0] commit_map[NUM_XPORTS];
  logic [RATE_W-1:0] commit_rate[NUM_XPORTS];
  logic [PORT_W-1:0] egress_commit_src[NUM_XPORTS];
  logic [STREAM_W-1:0] egress_commit_stream[NUM_XPORTS];

  // Ingress streams and budget
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      ingress_stream_free[i] = ~&stream_busy_q[i];
      ingress_stream_pick[i] = '0;
      for (int s = STREAMS - 1; s >= 0; s--) begin
        if (!stream_busy_q[i][s]) ingress_stream_pick[i] = STREAM_W'(s);
      end
      ingress_fits_slow[i] = ingress_rate_q[i] <= READ_BUDGET - RATE_10G;
      ingress_fits_fast[i] = ingress_rate_q[i] <= READ_BUDGET - RATE_25G;
    end
  end

  // Egresses released this cycle
  always_comb begin
    for (int e = 0; e < NUM_XPORTS; e++) begin
      egress_release[e] = 1'b0;
      for (int i = 0; i < NUM_XPORTS; i++) begin
        if (arb_xbar_conn[e].src_port == PORT_W'(i) && ibm_arb_release[i].valid &&
            ibm_arb_release[i].stream == arb_xbar_conn[e].stream) begin
          egress_release[e] = egress_busy_q[e];
        end
      end
    end
  end

  // The grant stage may take an egress released in this cycle, because
  // the accept stage a cycle later sees it free. This puts the release
  // decode in front of the grant round-robin, which is the longest
  // path of the grant stage. The CPU egress waits out its hold instead.
  always_comb begin
    egress_open = (~egress_busy_q | egress_release) & egress_enable_map;
    egress_open[CPU_PORT] = !egress_busy_q[CPU_PORT] && (cpu_hold_q == '0) &&
        egress_enable_map[CPU_PORT];
  end

  tg_arb_grant u_grant (
      .clk(clk),
      .rst_n(rst_n),
      .ibm_arb_req(ibm_arb_req),
      .egress_fast_map(egress_fast_map),
      .egress_enable_map(egress_enable_map),
      .cpu_room_words(cpu_room_words),
      .ingress_stream_free(ingress_stream_free),
      .ingress_fits_slow(ingress_fits_slow),
      .ingress_fits_fast(ingress_fits_fast),
      .egress_open(egress_open),
      .egress_accept(egress_accept),
      .req_uc_q(req_uc_q),
      .req_mc_q(req_mc_q),
      .grant_q(grant_q)
  );

  tg_arb_fast u_fast (
      .ibm_arb_fast_req(ibm_arb_fast_req),
      .egress_fast_map(egress_fast_map),
      .egress_enable_map(egress_enable_map),
      .egress_idle_map(egress_idle_map),
      .egress_busy(egress_busy_q),
      .ingress_stream_free(ingress_stream_free),
      .fast_grant(fast_grant),
      .fast_grant_map(fast_grant_map),
      .fast_taken(fast_taken),
      .fast_launch(fast_launch)
  );

  tg_arb_accept u_accept (
      .clk(clk),
      .rst_n(rst_n),
      .grant_q(grant_q),
      .req_uc_q(req_uc_q),
      .req_mc_q(req_mc_q),
      .egress_fast_map(egress_fast_map),
      .egress_enable_map(egress_enable_map),
      .egress_busy(egress_busy_q),
      .ingress_stream_free(ingress_stream_free),
      .ingress_fits_slow(ingress_fits_slow),
      .ingress_fits_fast(ingress_fits_fast),
      .fast_grant(fast_grant),
      .fast_taken(fast_taken),
      .accept_valid(accept_valid),
      .accept_mc(accept_mc),
      .accept_map(accept_map)
  );

  // Commit per ingress, fast path first
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      commit_valid[i] = fast_grant[i] || accept_valid[i];
      commit_map[i]   = fast_grant[i] ? fast_grant_map[i] : (accept_valid[i] ? accept_map[i] : '0);
      if (fast_grant[i] || commit_map[i][CPU_PORT]) begin
        commit_rate[i] = '0;
      end else if (|(commit_map[i] & egress_fast_map)) begin
        commit_rate[i] = RATE_25G;
      end else begin
        commit_rate[i] = RATE_10G;
      end
      if (!commit_valid[i]) commit_rate[i] = '0;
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
    end
  end

  // Egress state and connections
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_busy_q <= '0;
      for (int e = 0; e < NUM_XPORTS; e++) begin
        arb_xbar_conn[e] <= '0;
      end
    end else begin
      egress_busy_q <= (egress_busy_q & ~egress_release) | egress_commit;
      for (int e = 0; e < NUM_XPORTS; e++) begin
        // A connection outlives its release by one cycle
        arb_xbar_conn[e].valid <= egress_busy_q[e] || egress_commit[e];
        if (egress_commit[e]) begin
          arb_xbar_conn[e].src_port <= egress_commit_src[e];
          arb_xbar_conn[e].stream   <= egress_commit_stream[e];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpu_hold_q <= '0;
    end else if (egress_release[CPU_PORT]) begin
      cpu_hold_q <= CPU_HOLD_W'(CPU_HOLD_CYCLES);
    end else if (cpu_hold_q != '0) begin
      cpu_hold_q <= cpu_hold_q - 1'b1;
    end
  end

  // Streams and budget per ingress
  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    logic [STREAMS-1:0] stream_release;
    logic [STREAMS-1:0] stream_take;
    logic [ RATE_W-1:0] release_rate;

    always_comb begin
      stream_release = '0;
      stream_take = '0;
      release_rate = '0;
      for (int s = 0; s < STREAMS; s++) begin
        stream_release[s] = ibm_arb_release[i].valid &&
            (ibm_arb_release[i].stream == STREAM_W'(s)) && stream_busy_q[i][s];
        stream_take[s] = commit_valid[i] && (ingress_stream_pick[i] == STREAM_W'(s));
        if (stream_release[s]) release_rate = stream_rate_q[i][s];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_busy_q[i]  <= '0;
        ingress_rate_q[i] <= '0;
        for (int s = 0; s < STREAMS; s++) begin
          stream_rate_q[i][s] <= '0;
        end
      end else begin
        stream_busy_q[i] <= (stream_busy_q[i] & ~stream_release) | stream_take;
        if (commit_valid[i] || (|stream_release)) begin
          ingress_rate_q[i] <= ingress_rate_q[i] - release_rate + commit_rate[i];
        end
        for (int s = 0; s < STREAMS; s++) begin
          if (stream_take[s]) stream_rate_q[i][s] <= commit_rate[i];
        end
      end
    end
  end

  // Grant and launch registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        arb_ibm_grant[i] <= '0;
        arb_egress_launch[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        arb_ibm_grant[i].valid <= commit_valid[i];
        arb_ibm_grant[i].fast <= fast_grant[i];
        arb_ibm_grant[i].mc <= fast_grant[i] ? ibm_arb_fast_req[i].mc_class : accept_mc[i];
        arb_ibm_grant[i].stream <= ingress_stream_pick[i];
        arb_ibm_grant[i].port_map <= commit_map[i];
        arb_egress_launch[i] <= fast_launch[i];
      end
    end
  end

endmodule
