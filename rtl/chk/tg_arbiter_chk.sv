// Arbiter assertions, bound into every tg_arbiter

// The assertions sample rst_n in disable iff, which Verilator reports as a
// synchronous use of the asynchronous reset. No logic is built from it.
// verilator lint_off SYNCASYNCNET
module tg_arbiter_chk
  import tg_pkg::*;
#(
    parameter int unsigned STREAM_CYCLES_MAX = 8192
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_XPORTS-1:0] egress_idle_map,
    input logic [WORD_CNT_W-1:0] cpu_room_words,
    input tg_arb_req_t ibm_arb_req[NUM_XPORTS],
    input tg_fast_req_t ibm_arb_fast_req[NUM_XPORTS],
    input tg_grant_t arb_ibm_grant[NUM_XPORTS],
    input tg_release_t ibm_arb_release[NUM_XPORTS],
    input tg_xconn_t arb_xbar_conn[NUM_XPORTS],

    input logic [NUM_XPORTS-1:0] egress_enable_map,
    input logic [NUM_XPORTS-1:0] speed_map_q,
    input logic [NUM_XPORTS-1:0] enable_map_q,
    input logic [NUM_XPORTS-1:0] egress_busy_q,
    input logic [NUM_XPORTS-1:0] egress_ending_q,
    input logic [NUM_XPORTS-1:0] egress_next_q,
    input logic [PORT_W-1:0] next_src_q[NUM_XPORTS],
    input logic [STREAM_W-1:0] next_stream_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] egress_commit,
    input logic [NUM_XPORTS-1:0] egress_accept,
    input logic [NUM_XPORTS-1:0] fast_taken,
    input logic [NUM_XPORTS-1:0] commit_map[NUM_XPORTS],
    input logic [STREAMS-1:0] stream_busy_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] grant_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] reserve_valid_q,
    input logic [NUM_XPORTS-1:0] reserve_map_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] watch_valid_q,
    input logic [NUM_XPORTS-1:0] watch_start,
    input logic [NUM_XPORTS-1:0] reserve_ready,

    input logic [NUM_XPORTS-1:0] cpu_aged,
    input logic [NUM_XPORTS-1:0] cpu_claim_q,
    input logic [NUM_XPORTS-1:0] cpu_claim_hold,
    input logic cpu_claim_ready_q,
    input logic cpu_claim_start
);

  // Bounds of the interface specification, section Arbitration bound
  localparam int unsigned ROUND_BOUND = 2 * NUM_PORTS;
  localparam int unsigned EGRESS_BOUND = NUM_XPORTS;
  localparam longint unsigned WAIT_BOUND = longint'(ROUND_BOUND) *
      (longint'(RESERVE_AGE) + longint'(STREAM_CYCLES_MAX) + longint'(NUM_XPORTS) *
       (longint'(STREAM_CYCLES_MAX) + longint'(NUM_XPORTS) * longint'(2 * NUM_XPORTS + 8)));

  localparam int unsigned ROUND_W = $clog2(ROUND_BOUND + 2);
  localparam int unsigned EGRESS_W = $clog2(EGRESS_BOUND + 2);
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);
  localparam int unsigned AGE_W = $clog2(STREAM_CYCLES_MAX + 2);
  localparam int unsigned SUM_W = 7;
  localparam int unsigned IDLE_GRANT_BOUND = NUM_XPORTS * (2 * NUM_XPORTS + 8);
  localparam int unsigned IDLE_GRANT_W = $clog2(IDLE_GRANT_BOUND + 2);
  localparam int unsigned CLASSES = 2;

  // Stream and rate shadow
  logic [STREAMS-1:0] shadow_busy_q[NUM_XPORTS];
  logic [SUM_W-1:0] shadow_rate_q[NUM_XPORTS][STREAMS];
  logic [AGE_W-1:0] stream_age_q[NUM_XPORTS][STREAMS];
  logic [STREAMS-1:0] stream_take[NUM_XPORTS];
  logic [STREAMS-1:0] stream_drop[NUM_XPORTS];
  logic [SUM_W-1:0] grant_rate[NUM_XPORTS];
  logic [SUM_W-1:0] shadow_rate_sum[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] speed_seen_q;
  logic [NUM_XPORTS-1:0] cpu_fit;
  logic [NUM_XPORTS-1:0] cpu_fit_q[3];

  // Waits per copy, [class][ingress][egress]
  logic [NUM_XPORTS-1:0] copy_request[CLASSES][NUM_XPORTS];
  logic [NUM_XPORTS-1:0] copy_seen_q[CLASSES][NUM_XPORTS];
  logic [NUM_XPORTS-1:0] copy_wait[CLASSES][NUM_XPORTS];
  logic [NUM_XPORTS-1:0] copy_granted[CLASSES][NUM_XPORTS];
  logic [ROUND_W-1:0] rounds_q[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic [WAIT_W-1:0] wait_cycles_q[CLASSES][NUM_XPORTS][NUM_PORTS];
  logic [NUM_PORTS-1:0] round_over[CLASSES][NUM_XPORTS];
  logic [NUM_PORTS-1:0] wait_over[CLASSES][NUM_XPORTS];

  // Watch of one copy per ingress
  localparam logic [NUM_XPORTS-1:0] ETHERNET_MAP = ~(NUM_XPORTS'(1) << CPU_PORT);
  localparam int unsigned WATCH_W = $clog2(RESERVE_AGE + 3);
  logic [NUM_XPORTS-1:0] copy_seen_any;
  logic [WATCH_W-1:0] watch_age_q[NUM_XPORTS];

  // Grants of the reserved egress to others, per ingress, counted while the
  // reservation is ready. Only a speed change can end that before the
  // reservation ends, and the count then starts again.
  logic [NUM_XPORTS-1:0] reserve_phase;
  logic [NUM_XPORTS-1:0] reserve_passed;
  logic [EGRESS_W-1:0] passes_q[NUM_XPORTS];

  // Claim of the CPU egress. Claims of other ingresses seen by an aged CPU
  // copy, its own start included, and free read streams per ingress.
  localparam int unsigned CLAIM_W = $clog2(NUM_XPORTS + 2);
  logic [CLAIM_W-1:0] claims_seen_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] speed_steady;
  logic [1:0] free_reads[NUM_XPORTS];

  // Per-egress views
  logic [NUM_XPORTS-1:0] conn_orphan[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] conn_mismatch[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] next_orphan;
  logic [NUM_XPORTS-1:0] next_released[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] commit_column[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] grant_column[NUM_XPORTS];
  logic [STREAMS-1:0] stream_stuck[NUM_XPORTS];

  // Cycles in a row that an idle, enabled egress holds a grant nobody takes.
  // A grant cycle that never ends in an accept would idle the egress for good
  // while the counts of rounds and passes stay at zero.
  logic [NUM_XPORTS-1:0] grant_idle;
  logic [IDLE_GRANT_W-1:0] grant_idle_q[NUM_XPORTS];

  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      cpu_fit[i] = cpu_room_words >= ibm_arb_req[i].cpu_head_words;
      if (arb_ibm_grant[i].fast) begin
        grant_rate[i] = '0;
      end else if (arb_ibm_grant[i].port_map[CPU_PORT]) begin
        grant_rate[i] = SUM_W'(RATE_10G);
      end else if ((arb_ibm_grant[i].port_map & speed_seen_q) != '0) begin
        grant_rate[i] = SUM_W'(RATE_25G);
      end else begin
        grant_rate[i] = SUM_W'(RATE_10G);
      end
      shadow_rate_sum[i] = '0;
      for (int s = 0; s < STREAMS; s++) begin
        stream_take[i][s]  = arb_ibm_grant[i].valid && arb_ibm_grant[i].stream == STREAM_W'(s);
        stream_drop[i][s]  = ibm_arb_release[i].valid && ibm_arb_release[i].stream == STREAM_W'(s);
        stream_stuck[i][s] = stream_age_q[i][s] > AGE_W'(STREAM_CYCLES_MAX);
        shadow_rate_sum[i] = shadow_rate_sum[i] + shadow_rate_q[i][s];
      end
    end

    for (int e = 0; e < NUM_XPORTS; e++) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        commit_column[e][i] = commit_map[i][e];
        grant_column[e][i] = arb_ibm_grant[i].valid && arb_ibm_grant[i].port_map[e];
        conn_orphan[e][i] = egress_busy_q[e] && arb_xbar_conn[e].src_port == PORT_W'(i) &&
            !stream_busy_q[i][arb_xbar_conn[e].stream];
        conn_mismatch[e][i] = grant_column[e][i] &&
            !(arb_xbar_conn[e].valid && arb_xbar_conn[e].src_port == PORT_W'(i) &&
              arb_xbar_conn[e].stream == arb_ibm_grant[i].stream) &&
            !(arb_ibm_grant[i].hold && egress_next_q[e] && next_src_q[e] == PORT_W'(i) &&
              next_stream_q[e] == arb_ibm_grant[i].stream);
        next_released[e][i] = egress_next_q[e] && next_src_q[e] == PORT_W'(i) &&
            ibm_arb_release[i].valid && ibm_arb_release[i].stream == next_stream_q[e];
      end
      next_orphan[e] = egress_next_q[e] && (int'(next_src_q[e]) >= NUM_XPORTS ||
                                            !stream_busy_q[next_src_q[e]][next_stream_q[e]]);
    end
  end

  // A copy to an Ethernet egress waits from the cycle after the request
  // stage first sees it, with both ports enabled, while its request stays
  // asserted and no normal grant of its class has taken it
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      for (int c = 0; c < CLASSES; c++) begin
        copy_request[c][i] = (c == 0) ? ibm_arb_req[i].uc_req : ibm_arb_req[i].mc_req;
        copy_wait[c][i] = copy_request[c][i] & copy_seen_q[c][i];
        copy_granted[c][i] = (arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
                              arb_ibm_grant[i].mc == (c == 1)) ? arb_ibm_grant[i].port_map : '0;
        for (int e = 0; e < NUM_PORTS; e++) begin
          round_over[c][i][e] = rounds_q[c][i][e] > ROUND_W'(ROUND_BOUND);
          wait_over[c][i][e]  = longint'(wait_cycles_q[c][i][e]) > WAIT_BOUND;
        end
      end
      copy_seen_any[i] = ((copy_seen_q[0][i] | copy_seen_q[1][i]) & ETHERNET_MAP) != '0;
      reserve_phase[i] = reserve_valid_q[i] && reserve_ready[i];
      reserve_passed[i] = reserve_phase[i] &&
          ((reserve_map_q[i] & egress_commit & ~commit_map[i]) != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      speed_seen_q <= '0;
      for (int k = 0; k < 3; k++) begin
        cpu_fit_q[k] <= '0;
      end
      for (int i = 0; i < NUM_XPORTS; i++) begin
        shadow_busy_q[i] <= '0;
        for (int s = 0; s < STREAMS; s++) begin
          shadow_rate_q[i][s] <= '0;
          stream_age_q[i][s]  <= '0;
        end
      end
    end else begin
      speed_seen_q <= speed_map_q;
      cpu_fit_q[0] <= cpu_fit;
      cpu_fit_q[1] <= cpu_fit_q[0];
      cpu_fit_q[2] <= cpu_fit_q[1];
      for (int i = 0; i < NUM_XPORTS; i++) begin
        for (int s = 0; s < STREAMS; s++) begin
          if (stream_drop[i][s]) begin
            shadow_busy_q[i][s] <= 1'b0;
            shadow_rate_q[i][s] <= '0;
          end else if (stream_take[i][s]) begin
            shadow_busy_q[i][s] <= 1'b1;
            shadow_rate_q[i][s] <= grant_rate[i];
          end else if (ibm_arb_release[i].ending && ibm_arb_release[i].ending_stream == STREAM_W'(s)) begin
            shadow_rate_q[i][s] <= '0;
          end
          if (stream_drop[i][s] || !(shadow_busy_q[i][s] || stream_take[i][s])) begin
            stream_age_q[i][s] <= '0;
          end else if (!stream_stuck[i][s]) begin
            stream_age_q[i][s] <= stream_age_q[i][s] + 1'b1;
          end
        end
      end
    end
  end

  // Rounds and cycles of every waiting copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int i = 0; i < NUM_XPORTS; i++) begin
          copy_seen_q[c][i] <= '0;
          for (int e = 0; e < NUM_PORTS; e++) begin
            rounds_q[c][i][e] <= '0;
            wait_cycles_q[c][i][e] <= '0;
          end
        end
      end
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int i = 0; i < NUM_XPORTS; i++) begin
          copy_seen_q[c][i] <= copy_request[c][i] & enable_map_q & {NUM_XPORTS{enable_map_q[i]}};
          for (int e = 0; e < NUM_PORTS; e++) begin
            if (!copy_wait[c][i][e] || copy_granted[c][i][e]) begin
              rounds_q[c][i][e] <= '0;
              wait_cycles_q[c][i][e] <= '0;
            end else begin
              if (watch_start[i] && !round_over[c][i][e]) begin
                rounds_q[c][i][e] <= rounds_q[c][i][e] + 1'b1;
              end
              if (!wait_over[c][i][e]) begin
                wait_cycles_q[c][i][e] <= wait_cycles_q[c][i][e] + 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        watch_age_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        if (watch_start[i] || !watch_valid_q[i]) begin
          watch_age_q[i] <= '0;
        end else if (watch_age_q[i] <= WATCH_W'(RESERVE_AGE)) begin
          watch_age_q[i] <= watch_age_q[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_XPORTS; e++) begin
      grant_idle[e] = (grant_q[e] != '0) && egress_enable_map[e] && enable_map_q[e] &&
          !egress_busy_q[e] && !egress_commit[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_XPORTS; e++) begin
        grant_idle_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_XPORTS; e++) begin
        if (!grant_idle[e]) begin
          grant_idle_q[e] <= '0;
        end else if (grant_idle_q[e] <= IDLE_GRANT_W'(IDLE_GRANT_BOUND)) begin
          grant_idle_q[e] <= grant_idle_q[e] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        passes_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        if (!reserve_phase[i]) begin
          passes_q[i] <= '0;
        end else if (reserve_passed[i] && passes_q[i] <= EGRESS_W'(EGRESS_BOUND)) begin
          passes_q[i] <= passes_q[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      free_reads[i] = '0;
      for (int s = 0; s < READ_STREAMS; s++) begin
        free_reads[i] = free_reads[i] + 2'(!stream_busy_q[i][s]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      speed_steady <= '0;
      for (int i = 0; i < NUM_XPORTS; i++) begin
        claims_seen_q[i] <= '0;
      end
    end else begin
      speed_steady <= ~(speed_map_q ^ speed_seen_q);
      for (int i = 0; i < NUM_XPORTS; i++) begin
        if (!cpu_aged[i] || cpu_claim_q[i]) begin
          claims_seen_q[i] <= '0;
        end else if (cpu_claim_start && claims_seen_q[i] <= CLAIM_W'(NUM_XPORTS)) begin
          claims_seen_q[i] <= claims_seen_q[i] + 1'b1;
        end
      end
    end
  end

  // One claim at a time, taken from the aged copies as soon as one is there
  a_cpu_claim_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cpu_claim_q));
  a_cpu_claim_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpu_aged != '0 && cpu_claim_q == '0 |=> cpu_claim_q != '0);
  a_cpu_claim_aged :
  assert property (@(posedge clk) disable iff (!rst_n) cpu_claim_start |=> (cpu_claim_q & ~$past(
      cpu_aged
  )) == '0);
  a_cpu_claim_ready_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) cpu_claim_ready_q |-> cpu_claim_q != '0);

  // A fast request behind a bypass end beat comes with that beat's release
  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_fast_ending
    a_fast_ending_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        ibm_arb_fast_req[i].stream_ending |->
        ibm_arb_fast_req[i].valid && ibm_arb_release[i].valid &&
        (ibm_arb_release[i].stream == BYPASS_STREAM));
  end

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_cpu_claim
    // The claim masks the CPU requests of other ingresses from its first cycle
    a_cpu_claim_alone :
    assert property (@(posedge clk) disable iff (!rst_n) commit_map[i][CPU_PORT] |-> $past(
        cpu_claim_q
    ) == '0 || $past(
        cpu_claim_q[i]
    ));

    // An aged copy is claimed before any other ingress claims twice
    a_cpu_claim_bound :
    assert property (@(posedge clk) disable iff (!rst_n) claims_seen_q[i] <= CLAIM_W'(NUM_XPORTS));

    // A ready claim keeps its free read stream beside that of a ready
    // reservation. A speed change can move the budget, so it is left out.
    a_cpu_claim_stream_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        cpu_claim_ready_q && cpu_claim_hold[i] && !arb_ibm_grant[i].valid && speed_steady == '1 &&
        speed_map_q == speed_seen_q |->
        free_reads[i] >= 2'(1) + 2'(reserve_ready[i]));
  end

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    // Streams
    a_stream_free_at_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_ibm_grant[i].valid |-> !shadow_busy_q[i][arb_ibm_grant[i].stream]);
    a_bypass_stream_fast_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_ibm_grant[i].valid |-> arb_ibm_grant[i].fast == (arb_ibm_grant[i].stream == BYPASS_STREAM));
    a_stream_state_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_busy_q[i] == (shadow_busy_q[i] | stream_take[i]));
    a_stream_released :
    assert property (@(posedge clk) disable iff (!rst_n) stream_stuck[i] == '0);

    // A transfer lasts at least three cycles, so a granted head has left
    // the request register before its egress can be granted again
    a_release_of_busy_stream :
    assert property (@(posedge clk) disable iff (!rst_n)
        ibm_arb_release[i].valid |-> shadow_busy_q[i][ibm_arb_release[i].stream] &&
        stream_age_q[i][ibm_arb_release[i].stream] >= AGE_W'(2));

    // Budget and grant shape
    a_read_budget :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_rate_sum[i] <= SUM_W'(READ_BUDGET));
    a_grant_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_ibm_grant[i].valid |-> arb_ibm_grant[i].port_map != '0);
    a_unicast_one_egress :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast && !arb_ibm_grant[i].mc |->
        $onehot(
        arb_ibm_grant[i].port_map
    ));
    a_multicast_one_speed :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast && arb_ibm_grant[i].mc |->
        !arb_ibm_grant[i].port_map[CPU_PORT] &&
        ((arb_ibm_grant[i].port_map & speed_seen_q) == '0 ||
         (arb_ibm_grant[i].port_map & ~speed_seen_q) == '0));

    // CPU head fits the room seen when it was masked
    a_cpu_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
        arb_ibm_grant[i].port_map[CPU_PORT] |-> cpu_fit_q[2][i]);

    // One watched copy at a time, reserved once it has waited long enough
    a_watch_one_egress :
    assert property (@(posedge clk) disable iff (!rst_n) watch_valid_q[i] |-> $onehot(
        reserve_map_q[i]
    ) && !reserve_map_q[i][CPU_PORT]);
    a_reserve_watched :
    assert property (@(posedge clk) disable iff (!rst_n) reserve_valid_q[i] |-> watch_valid_q[i]);
    a_watch_start_free :
    assert property (@(posedge clk) disable iff (!rst_n) watch_start[i] |-> !watch_valid_q[i]);
    a_watch_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        copy_seen_any[i] && enable_map_q[i] && !watch_valid_q[i] |-> watch_start[i]);
    a_watch_reserves :
    assert property (@(posedge clk) disable iff (!rst_n)
        watch_valid_q[i] && watch_age_q[i] > WATCH_W'(RESERVE_AGE) |-> reserve_valid_q[i]);

    // A ready reservation keeps its stream, budget and request until it
    // ends. A speed change may take the budget away, so it is left out.
    a_ready_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) reserve_ready[i] |-> reserve_valid_q[i]);
    a_ready_kept :
    assert property (@(posedge clk) disable iff (!rst_n) reserve_ready[i] && $stable(
        speed_map_q
    ) |=> reserve_ready[i] || !reserve_valid_q[i]);

    // Round bound per copy, and the egress bound of a reserved copy
    for (genvar c = 0; c < CLASSES; c++) begin : g_class
      a_round_bound :
      assert property (@(posedge clk) disable iff (!rst_n) round_over[c][i] == '0);
      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_over[c][i] == '0);
    end
    a_egress_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passes_q[i] <= EGRESS_W'(EGRESS_BOUND));
  end

  for (genvar e = 0; e < NUM_XPORTS; e++) begin : g_egress
    // Connection exclusive
    a_commit_free_egress :
    assert property (@(posedge clk) disable iff (!rst_n)
        egress_commit[e] |-> !egress_busy_q[e] || (egress_ending_q[e] && !egress_next_q[e]));
    a_next_unicast :
    assert property (@(posedge clk) disable iff (!rst_n)
        egress_commit[e] && egress_busy_q[e] |-> egress_accept[e] && e != CPU_PORT);
    a_next_has_stream :
    assert property (@(posedge clk) disable iff (!rst_n) !next_orphan[e]);
    a_next_held_until_go :
    assert property (@(posedge clk) disable iff (!rst_n) next_released[e] == '0);
    a_next_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        egress_next_q[e] |-> egress_busy_q[e] && egress_ending_q[e]);
    a_commit_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(commit_column[e]));
    a_grant_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_column[e]));
    a_fast_beats_normal :
    assert property (@(posedge clk) disable iff (!rst_n) !(fast_taken[e] && egress_accept[e]));
    a_grant_stage_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_q[e]));
    a_grant_connects :
    assert property (@(posedge clk) disable iff (!rst_n) conn_mismatch[e] == '0);
    a_connection_has_stream :
    assert property (@(posedge clk) disable iff (!rst_n) conn_orphan[e] == '0);

    // Granted egress idle and enabled
    a_fast_egress_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        fast_taken[e] |-> egress_idle_map[e] && egress_enable_map[e] && !egress_busy_q[e]);
    a_egress_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) egress_commit[e] |-> egress_enable_map[e]);

    // Progress of a standing grant
    a_grant_taken_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_idle_q[e] <= IDLE_GRANT_W'(IDLE_GRANT_BOUND));
  end

  // The budget speed that the grant carries to the reader is that of every
  // egress granted, as the accept saw the speed map
  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_rate_speed
    logic [NUM_XPORTS-1:0] line_map;
    logic [NUM_XPORTS-1:0] fast_part;
    assign line_map  = arb_ibm_grant[i].port_map & ~(NUM_XPORTS'(1) << CPU_PORT);
    assign fast_part = line_map & speed_seen_q;

    a_grant_rate_speed :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast && (line_map != '0) |->
        ((fast_part == line_map) == arb_ibm_grant[i].rate_fast) &&
        ((fast_part == '0) == !arb_ibm_grant[i].rate_fast));
  end

endmodule

bind tg_arbiter tg_arbiter_chk u_arbiter_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .egress_idle_map(egress_idle_map),
    .cpu_room_words(cpu_room_words),
    .ibm_arb_req(ibm_arb_req),
    .ibm_arb_fast_req(ibm_arb_fast_req),
    .arb_ibm_grant(arb_ibm_grant),
    .ibm_arb_release(ibm_arb_release),
    .arb_xbar_conn(arb_xbar_conn),
    .egress_enable_map(egress_enable_map),
    .speed_map_q(speed_map_q),
    .enable_map_q(enable_map_q),
    .egress_busy_q(egress_busy_q),
    .egress_ending_q(egress_ending_q),
    .egress_next_q(egress_next_q),
    .next_src_q(next_src_q),
    .next_stream_q(next_stream_q),
    .egress_commit(egress_commit),
    .egress_accept(egress_accept),
    .fast_taken(fast_taken),
    .commit_map(commit_map),
    .stream_busy_q(stream_busy_q),
    .grant_q(grant_q),
    .reserve_valid_q(reserve_valid_q),
    .reserve_map_q(reserve_map_q),
    .watch_valid_q(watch_valid_q),
    .watch_start(watch_start),
    .reserve_ready(reserve_ready),
    .cpu_aged(cpu_aged),
    .cpu_claim_q(cpu_claim_q),
    .cpu_claim_hold(cpu_claim_hold),
    .cpu_claim_ready_q(cpu_claim_ready_q),
    .cpu_claim_start(cpu_claim_start)
);
