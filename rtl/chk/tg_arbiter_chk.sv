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

    input logic [NUM_XPORTS-1:0] egress_fast_map,
    input logic [NUM_XPORTS-1:0] egress_enable_map,
    input logic [NUM_XPORTS-1:0] egress_idle_map,
    input logic [WORD_CNT_W-1:0] cpu_room_words,
    input tg_arb_req_t ibm_arb_req[NUM_XPORTS],
    input tg_grant_t arb_ibm_grant[NUM_XPORTS],
    input tg_release_t ibm_arb_release[NUM_XPORTS],
    input tg_xconn_t arb_xbar_conn[NUM_XPORTS],

    input logic [NUM_XPORTS-1:0] egress_busy_q,
    input logic [NUM_XPORTS-1:0] egress_commit,
    input logic [NUM_XPORTS-1:0] egress_accept,
    input logic [NUM_XPORTS-1:0] fast_taken,
    input logic [NUM_XPORTS-1:0] accept_valid,
    input logic [NUM_XPORTS-1:0] commit_map[NUM_XPORTS],
    input logic [STREAMS-1:0] stream_busy_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] grant_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] req_uc_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] req_mc_q[NUM_XPORTS]
);

  localparam int unsigned ROUND_BOUND = 2 * NUM_XPORTS * NUM_XPORTS;
  localparam int unsigned ROUND_W = $clog2(ROUND_BOUND + 2);
  localparam int unsigned SERVICE_W = PORT_W + 1;
  localparam int unsigned AGE_W = $clog2(STREAM_CYCLES_MAX + 2);
  localparam int unsigned RATE_W = 7;
  localparam logic [RATE_W-1:0] READ_BUDGET = 7'd15;
  localparam logic [RATE_W-1:0] RATE_10G = 7'd4;
  localparam logic [RATE_W-1:0] RATE_25G = 7'd10;

  // Stream and rate shadow
  logic [STREAMS-1:0] shadow_busy_q[NUM_XPORTS];
  logic [RATE_W-1:0] shadow_rate_q[NUM_XPORTS][STREAMS];
  logic [AGE_W-1:0] stream_age_q[NUM_XPORTS][STREAMS];
  logic [STREAMS-1:0] stream_take[NUM_XPORTS];
  logic [STREAMS-1:0] stream_drop[NUM_XPORTS];
  logic [RATE_W-1:0] grant_rate[NUM_XPORTS];
  logic [RATE_W-1:0] shadow_rate_sum[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] fast_map_q;
  logic [NUM_XPORTS-1:0] cpu_fit;
  logic [NUM_XPORTS-1:0] cpu_fit_q[2];

  // Round and service counts
  logic [NUM_XPORTS-1:0] req_wait_q[NUM_XPORTS];
  logic [ROUND_W-1:0] rounds_q[NUM_XPORTS][NUM_XPORTS];
  logic [SERVICE_W-1:0] services_q[NUM_XPORTS][NUM_XPORTS];
  logic [NUM_XPORTS-1:0] egress_round;

  // Violations per egress
  logic [NUM_XPORTS-1:0] round_over[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] service_over[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] conn_orphan[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] conn_mismatch[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] commit_column[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] grant_column[NUM_XPORTS];
  logic [STREAMS-1:0] stream_stuck[NUM_XPORTS];

  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      cpu_fit[i] = cpu_room_words >= ibm_arb_req[i].cpu_head_words;
      if (arb_ibm_grant[i].fast || arb_ibm_grant[i].port_map[CPU_PORT]) begin
        grant_rate[i] = '0;
      end else if (|(arb_ibm_grant[i].port_map & fast_map_q)) begin
        grant_rate[i] = RATE_25G;
      end else begin
        grant_rate[i] = RATE_10G;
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
      egress_round[e] = |(grant_q[e] & accept_valid) && !egress_busy_q[e] && !fast_taken[e];
      for (int i = 0; i < NUM_XPORTS; i++) begin
        commit_column[e][i] = commit_map[i][e];
        grant_column[e][i] = arb_ibm_grant[i].valid && arb_ibm_grant[i].port_map[e];
        round_over[e][i] = rounds_q[i][e] > ROUND_W'(ROUND_BOUND);
        service_over[e][i] = services_q[i][e] > SERVICE_W'(NUM_XPORTS - 1);
        conn_orphan[e][i] = egress_busy_q[e] && arb_xbar_conn[e].src_port == PORT_W'(i) &&
            !stream_busy_q[i][arb_xbar_conn[e].stream];
        conn_mismatch[e][i] = grant_column[e][i] &&
            !(arb_xbar_conn[e].valid && arb_xbar_conn[e].src_port == PORT_W'(i) &&
              arb_xbar_conn[e].stream == arb_ibm_grant[i].stream);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_map_q <= '0;
      for (int k = 0; k < 2; k++) cpu_fit_q[k] <= '0;
      for (int i = 0; i < NUM_XPORTS; i++) begin
        shadow_busy_q[i] <= '0;
        req_wait_q[i] <= '0;
        for (int s = 0; s < STREAMS; s++) begin
          shadow_rate_q[i][s] <= '0;
          stream_age_q[i][s]  <= '0;
        end
      end
    end else begin
      fast_map_q   <= egress_fast_map;
      cpu_fit_q[0] <= cpu_fit;
      cpu_fit_q[1] <= cpu_fit_q[0];
      for (int i = 0; i < NUM_XPORTS; i++) begin
        req_wait_q[i] <= req_uc_q[i] | req_mc_q[i];
        for (int s = 0; s < STREAMS; s++) begin
          if (stream_drop[i][s]) begin
            shadow_busy_q[i][s] <= 1'b0;
            shadow_rate_q[i][s] <= '0;
          end else if (stream_take[i][s]) begin
            shadow_busy_q[i][s] <= 1'b1;
            shadow_rate_q[i][s] <= grant_rate[i];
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

  // In a round of egress e its grant stands and the granted ingress accepts
  // something. The count of a waiting ingress restarts when it drops its
  // request or is granted e.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        for (int e = 0; e < NUM_XPORTS; e++) begin
          rounds_q[i][e]   <= '0;
          services_q[i][e] <= '0;
        end
      end
    end else begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        for (int e = 0; e < NUM_XPORTS; e++) begin
          if (!req_wait_q[i][e] || commit_map[i][e]) begin
            rounds_q[i][e]   <= '0;
            services_q[i][e] <= '0;
          end else begin
            if (egress_round[e] && !round_over[e][i]) rounds_q[i][e] <= rounds_q[i][e] + 1'b1;
            if (egress_accept[e] && !service_over[e][i]) begin
              services_q[i][e] <= services_q[i][e] + 1'b1;
            end
          end
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    // Streams
    a_stream_free_at_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_ibm_grant[i].valid |-> !shadow_busy_q[i][arb_ibm_grant[i].stream]);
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
    assert property (@(posedge clk) disable iff (!rst_n) shadow_rate_sum[i] <= READ_BUDGET);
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
        ((arb_ibm_grant[i].port_map & fast_map_q) == '0 ||
         (arb_ibm_grant[i].port_map & ~fast_map_q) == '0));

    // CPU head fits its room
    a_cpu_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
        arb_ibm_grant[i].port_map[CPU_PORT] |-> cpu_fit_q[1][i]);
  end

  for (genvar e = 0; e < NUM_XPORTS; e++) begin : g_egress
    // Connection exclusive
    a_commit_free_egress :
    assert property (@(posedge clk) disable iff (!rst_n) egress_commit[e] |-> !egress_busy_q[e]);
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

    // Round bound, derived in tg_arbiter
    a_round_bound :
    assert property (@(posedge clk) disable iff (!rst_n) round_over[e] == '0);
    a_service_bound :
    assert property (@(posedge clk) disable iff (!rst_n) service_over[e] == '0);
  end

endmodule

bind tg_arbiter tg_arbiter_chk u_arbiter_chk (.*);
