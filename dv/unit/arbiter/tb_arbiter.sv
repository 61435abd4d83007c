// Arbiter testbench: buffer-manager stand-ins and a reference model of the grant rules
module tb_arbiter;
  import tg_pkg::*;

  localparam int unsigned N = NUM_XPORTS;
  localparam int unsigned HIST = 8;
  localparam int unsigned RATE_10G = 4;
  localparam int unsigned RATE_25G = 10;
  localparam int unsigned READ_BUDGET = 15;
  localparam int unsigned HEAD_TIMEOUT = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;

  logic [N-1:0] egress_fast_map;
  logic [N-1:0] egress_enable_map;
  logic [N-1:0] egress_idle_map;
  logic [WORD_CNT_W-1:0] cpu_room_words;
  tg_fast_req_t ibm_arb_fast_req[N];
  tg_arb_req_t ibm_arb_req[N];
  tg_grant_t arb_ibm_grant[N];
  tg_release_t ibm_arb_release[N];
  tg_chain_t arb_ibm_chain[N];
  tg_xconn_t arb_xbar_conn[N];
  tg_launch_t arb_egress_launch[N];

  tg_arbiter dut (
      .clk(clk),
      .rst_n(rst_n),
      .egress_fast_map(egress_fast_map),
      .egress_enable_map(egress_enable_map),
      .egress_idle_map(egress_idle_map),
      .cpu_room_words(cpu_room_words),
      .ibm_arb_fast_req(ibm_arb_fast_req),
      .ibm_arb_req(ibm_arb_req),
      .arb_ibm_grant(arb_ibm_grant),
      .ibm_arb_release(ibm_arb_release),
      .arb_ibm_chain(arb_ibm_chain),
      .arb_xbar_conn(arb_xbar_conn),
      .arb_egress_stale(),
      .arb_egress_launch(arb_egress_launch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Loop bound held in a variable so that the simulator keeps the loops rolled
  int n_ports;

  // Model state
  int cyc;
  int errors;
  int test_errors;
  bit m_stream_busy[N][STREAMS];
  int m_stream_rate[N][STREAMS];
  int m_stream_end[N][STREAMS];
  bit m_egress_busy[N];
  int m_egress_src[N];
  int m_egress_stream[N];
  int m_conn_last[N];
  int m_last_release[N];

  // Handover: ending notices, next connections and held streams
  bit m_stream_uc[N][STREAMS];
  bit m_stream_noticed[N][STREAMS];
  bit m_stream_held[N][STREAMS];
  bit m_egress_ending[N];
  bit m_egress_next[N];
  int m_next_src[N];
  int m_next_stream[N];
  int handovers;

  // Queue heads of the buffer-manager stand-ins
  bit pend_uc[N][N];
  bit pend_mc[N][N];
  int pend_since_uc[N][N];
  int pend_since_mc[N][N];
  int cpu_words[N];
  tg_fast_req_t fast_next[N];

  // Stimulus settings
  int p_uc;
  int p_mc;
  int p_cpu;
  int p_fast;
  int p_enable_flip;
  int p_idle;
  int p_ending;
  int len_min;
  int len_max;
  bit contention;
  bit random_on;
  bit room_random;
  int room_value;
  bit idle_block[N];
  logic [N-1:0] enable_want;
  logic [N-1:0] speed_want;
  int pair_grants[N][N];

  // What the DUT saw in cycle c, indexed by c % HIST
  bit h_stream_busy[HIST][N][STREAMS];
  int h_rate[HIST][N];
  bit h_egress_busy[HIST][N];
  bit h_egress_ending[HIST][N];
  bit h_egress_next[HIST][N];
  logic [STREAMS-1:0] exp_go[HIST][N];
  bit h_enable[HIST][N];
  bit h_fast_map[HIST][N];
  bit h_uc[HIST][N][N];
  bit h_mc[HIST][N][N];
  int h_room[HIST];
  int h_cpu_words[HIST][N];
  bit h_cpu_fit[HIST][N];
  bit exp_fast_valid[HIST][N];
  bit exp_fast_map[HIST][N][N];
  bit exp_fast_mc[HIST][N];
  bit exp_taken[HIST][N];
  int exp_launch_src[HIST][N];
  int exp_launch_sof[HIST][N];

  // Settings as the arbiter uses them: its own copy of the speed map is one
  // cycle behind
  logic [N-1:0] seen_speed;
  logic [N-1:0] seen_enable;
  logic [N-1:0] mask_enable;

  // Request stage model: reservations and masked requests
  bit r_valid[N];
  bit r_mc[N];
  int r_egress[N];
  int r_pointer[N];
  int r_starts;
  bit w_valid[N];
  int w_age[N];
  bit r_candidate_q[N][2][N];
  bit copy_seen_q[2][N][N];
  bit h_req_uc[HIST][N][N];
  bit h_req_mc[HIST][N][N];
  bit h_uc_allow[HIST][N][N];
  bit h_mc_allow[HIST][N][N];
  bit h_r_valid[HIST][N];
  bit h_r_mc[HIST][N];
  int h_r_egress[HIST][N];
  bit h_r_ok[HIST][N];
  bit h_r_fast[HIST][N];
  bit any_req[HIST][N];

  // Waits of every copy, [class][ingress][egress], in cycles and rounds
  int copy_since[2][N][N];
  int copy_rounds[2][N][N];
  int max_rounds;
  int max_wait_cycles;
  string max_wait_copy;
  bit r_phase[N];
  int r_passes[N];
  int max_passes;

  // Claim of the CPU egress: the age of each CPU copy, the claimed ingress
  // (-1 for none), whether the claim is older than the ingress's reservation
  // and whether it holds its stream, and the claims an aged copy has seen
  int cpu_age[N];
  int c_port;
  int c_pointer;
  bit c_older;
  bit c_ready;
  int c_seen[N];
  int c_starts;
  int max_claims_seen;
  int cpu_since[N];
  int max_cpu_wait;

  // Fairness and gap measurement
  int normal_grants;
  int fast_grants;
  int gap_max;
  int gap_count;
  int gap_hist[4];
  int max_head_wait;
  string max_head_pair;
  bit waiting_at_release[N];

  // Read streams only; the bypass has its own stream
  function automatic int stream_free_count(int i);
    int count = 0;
    for (int s = 0; s < READ_STREAMS; s++) if (!m_stream_busy[i][s]) count++;
    return count;
  endfunction

  function automatic bit bypass_free(int i);
    return !m_stream_busy[i][BYPASS_STREAM];
  endfunction

  // The buffer manager asks only while its bypass stream is free, but the
  // arbiter must refuse the odd request that comes while it is not
  function automatic bit fast_chance(int i);
    if ($urandom_range(999, 0) >= p_fast) return 1'b0;
    return bypass_free(i) || $urandom_range(9, 0) == 0;
  endfunction

  function automatic int ingress_rate(int i);
    int sum = 0;
    for (int s = 0; s < STREAMS; s++) if (m_stream_busy[i][s]) sum += m_stream_rate[i][s];
    return sum;
  endfunction

  task automatic fail(string msg);
    errors++;
    test_errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // Check the grants, launches and connections that appear in this cycle
  task automatic observe();
    int a;
    int q;
    int r;
    a = (cyc + HIST - 1) % HIST;
    q = (cyc + HIST - 2) % HIST;
    r = (cyc + HIST - 3) % HIST;

    for (int i = 0; i < n_ports; i++) begin
      tg_grant_t g;
      int count;
      int speed_fast;
      int speed_slow;
      int rate;
      g = arb_ibm_grant[i];
      if (exp_fast_valid[a][i] && !(g.valid && g.fast))
        fail($sformatf("fast grant to %0d missing", i));
      if (!g.valid) continue;
      if (g.port_map == '0) fail($sformatf("empty grant to %0d", i));
      if (h_stream_busy[a][i][g.stream])
        fail($sformatf("ingress %0d stream %0d busy", i, g.stream));
      if (g.fast != (g.stream == BYPASS_STREAM))
        fail($sformatf("ingress %0d grant on stream %0d, fast %0d", i, g.stream, g.fast));
      count = 0;
      speed_fast = 0;
      speed_slow = 0;
      for (int e = 0; e < n_ports; e++) begin
        if (!g.port_map[e]) continue;
        count++;
        if (h_fast_map[a][e]) speed_fast++;
        else speed_slow++;
        if (h_egress_busy[a][e] && !(g.hold && !g.mc && !g.fast && e != int'(CPU_PORT) &&
                                     h_egress_ending[a][e] && !h_egress_next[a][e])) begin
          fail($sformatf("egress %0d granted to %0d while busy", e, i));
        end
        if (g.hold != (!g.fast && h_egress_busy[a][e]))
          fail($sformatf("grant of egress %0d to %0d has hold %0d", e, i, g.hold));
        if (!h_enable[a][e]) fail($sformatf("egress %0d granted while disabled", e));
      end
      if (g.fast) begin
        fast_grants++;
        if (!exp_fast_valid[a][i]) fail($sformatf("unexpected fast grant to %0d", i));
        for (int e = 0; e < n_ports; e++) begin
          if (g.port_map[e] != exp_fast_map[a][i][e]) begin
            fail($sformatf("fast grant to %0d: egress %0d is %0d", i, e, g.port_map[e]));
          end
        end
        if (g.mc != exp_fast_mc[a][i]) fail("fast grant class");
        rate = 0;
      end else begin
        normal_grants++;
        rate = 0;
        for (int e = 0; e < n_ports; e++) begin
          if (g.port_map[e] && exp_taken[a][e])
            fail($sformatf("egress %0d taken by both paths", e));
        end
        if (!g.mc) begin
          if (count != 1) fail("unicast grant with several egresses");
          for (int e = 0; e < n_ports; e++) begin
            if (!g.port_map[e]) continue;
            if (!h_req_uc[q][i][e] || !(h_req_uc[r][i][e] || h_req_mc[r][i][e]))
              fail($sformatf("unicast %0d->%0d granted without a masked request", i, e));
            if (!h_uc_allow[a][i][e])
              fail($sformatf("unicast %0d->%0d accepted without stream or budget", i, e));
            if (e == int'(CPU_PORT) && h_room[q] < h_cpu_words[q][i]) begin
              fail($sformatf(
                   "CPU egress granted to %0d: %0d words, room %0d", i, h_cpu_words[q][i], h_room[q]
                   ));
            end
            rate = (e == int'(CPU_PORT)) ? RATE_10G : (h_fast_map[a][e] ? RATE_25G : RATE_10G);
          end
        end else begin
          bit reserved_set;
          reserved_set = h_r_valid[a][i] && h_r_mc[a][i] && g.port_map[h_r_egress[a][i]];
          if (speed_fast != 0 && speed_slow != 0) fail("multicast grant mixes speeds");
          if (g.port_map[CPU_PORT]) fail("multicast grant includes the CPU");
          if (reserved_set && !h_r_ok[a][i]) fail($sformatf("reserved multicast of %0d early", i));
          for (int e = 0; e < n_ports; e++) begin
            if (!g.port_map[e]) continue;
            if (!h_req_mc[q][i][e] || !(h_req_uc[r][i][e] || h_req_mc[r][i][e]))
              fail($sformatf("multicast %0d->%0d granted without a masked request", i, e));
            if (!reserved_set && !h_mc_allow[a][i][e])
              fail($sformatf("multicast %0d->%0d accepted without stream or budget", i, e));
          end
          rate = (speed_fast != 0) ? RATE_25G : RATE_10G;
        end
        if (h_rate[a][i] + rate > READ_BUDGET)
          fail($sformatf("ingress %0d over its read budget", i));
      end

      // Apply the grant. A held grant waits behind the copy still on its
      // egress, unless that copy was released in the cycle of the decision.
      m_stream_busy[i][g.stream] = 1'b1;
      m_stream_rate[i][g.stream] = rate;
      m_stream_end[i][g.stream] = cyc + $urandom_range(len_max, len_min) - 1;
      m_stream_uc[i][g.stream] = !g.fast && !g.mc && !g.port_map[CPU_PORT];
      m_stream_noticed[i][g.stream] = 1'b0;
      m_stream_held[i][g.stream] = 1'b0;
      for (int e = 0; e < n_ports; e++) begin
        if (!g.port_map[e]) continue;
        if (g.hold && m_egress_busy[e]) begin
          if (m_egress_next[e]) fail($sformatf("egress %0d takes a second next copy", e));
          m_egress_next[e] = 1'b1;
          m_next_src[e] = i;
          m_next_stream[e] = g.stream;
          m_stream_held[i][g.stream] = 1'b1;
          handovers++;
        end else begin
          if (g.hold) begin
            exp_go[cyc%HIST][i][g.stream] = 1'b1;
            handovers++;
          end
          if (m_egress_busy[e]) fail($sformatf("egress %0d taken twice", e));
        end
        if (!m_egress_next[e] && e != int'(CPU_PORT) && waiting_at_release[e] &&
            m_last_release[e] >= 0) begin
          int gap;
          gap = cyc - m_last_release[e] - 1;
          gap_count++;
          if (gap > gap_max) gap_max = gap;
          gap_hist[gap>3?3 : gap]++;
        end
        waiting_at_release[e] = 1'b0;
        if (!m_stream_held[i][g.stream]) begin
          m_egress_busy[e] = 1'b1;
          m_egress_src[e] = i;
          m_egress_stream[e] = g.stream;
        end
        if (!g.fast) begin
          if (!g.mc) pend_uc[i][e] = 1'b0;
          else pend_mc[i][e] = 1'b0;
          copy_since[g.mc][i][e]  = -1;
          copy_rounds[g.mc][i][e] = 0;
          pair_grants[i][e]++;
        end
        for (int j = 0; j < n_ports; j++) begin
          if (j != i && r_phase[j] && h_r_egress[a][j] == e) r_passes[j]++;
        end
      end
    end

    // Egress bound of a reserved copy
    for (int j = 0; j < n_ports; j++) begin
      if (r_passes[j] > max_passes) max_passes = r_passes[j];
      if (r_passes[j] > N) begin
        fail($sformatf(
             "reserved copy of %0d passed over %0d times at egress %0d", j, r_passes[j], r_egress[j]
             ));
        r_passes[j] = 0;
      end
    end

    // Launch notices
    for (int e = 0; e < n_ports; e++) begin
      tg_launch_t l;
      l = arb_egress_launch[e];
      if (l.valid != exp_taken[a][e]) fail($sformatf("launch %0d valid %0d", e, l.valid));
      if (l.valid && exp_taken[a][e]) begin
        if (int'(l.src_port) != exp_launch_src[a][e] || int'(l.sof_cycle) != exp_launch_sof[a][e] ||
            l.src_speed != tg_speed_e'(h_fast_map[a][exp_launch_src[a][e]])) begin
          fail($sformatf("launch %0d fields", e));
        end
      end
    end

    // Go of held streams
    for (int i = 0; i < n_ports; i++) begin
      if (arb_ibm_chain[i].go != exp_go[cyc%HIST][i]) begin
        fail($sformatf("go of %0d is %b, expected %b", i, arb_ibm_chain[i].go, exp_go[cyc%HIST][i]
             ));
      end
      exp_go[cyc%HIST][i] = '0;
    end

    // Connections
    for (int e = 0; e < n_ports; e++) begin
      bit expect_valid;
      expect_valid = m_egress_busy[e] || (m_conn_last[e] == cyc);
      if (arb_xbar_conn[e].valid != expect_valid) begin
        fail($sformatf(
             "connection %0d valid %0d, expected %0d", e, arb_xbar_conn[e].valid, expect_valid));
      end else if (expect_valid && (int'(arb_xbar_conn[e].src_port) != m_egress_src[e] ||
                                    int'(arb_xbar_conn[e].stream) != m_egress_stream[e])) begin
        fail($sformatf("connection %0d source", e));
      end
    end
  endtask

  bit cpu_granted[N];
  bit cpu_hold[N];
  bit cpu_ok[N];

  // Claim for the next cycle, from the CPU copies of this cycle. A CPU copy
  // that has waited RESERVE_AGE cycles is aged, and one aged ingress at a
  // time holds the claim, taken round-robin, until its copy is granted or its
  // request drops.
  task automatic claim_model();
    bit waiting[N];
    bit aged[N];
    bit any_aged;
    if ((c_port >= 0) != (dut.cpu_claim_q != '0) ||
        (c_port >= 0 && !dut.cpu_claim_q[c_port]) || dut.cpu_claim_ready_q != c_ready ||
        dut.u_request.cpu_claim_older_q != c_older)
      fail($sformatf("CPU claim differs from the model (port %0d, ready %0d, older %0d)", c_port,
                     c_ready, c_older));
    any_aged = 1'b0;
    for (int i = 0; i < n_ports; i++) begin
      waiting[i] = pend_uc[i][CPU_PORT] && mask_enable[i] && mask_enable[CPU_PORT];
      aged[i] = waiting[i] && cpu_age[i] == RESERVE_AGE && !cpu_granted[i];
      if (aged[i]) any_aged = 1'b1;
      if (!waiting[i] || cpu_granted[i]) begin
        if (cpu_since[i] >= 0 && cyc - cpu_since[i] > max_cpu_wait) max_cpu_wait = cyc - cpu_since[i];
        cpu_since[i] = -1;
      end else if (cpu_since[i] < 0) begin
        cpu_since[i] = cyc;
      end
    end

    if (c_port < 0) begin
      if (any_aged) begin
        for (int k = 0; k < n_ports; k++) begin
          int j;
          j = (c_pointer + k) % n_ports;
          if (aged[j]) begin
            c_port = j;
            c_older = !r_valid[j];
            c_ready = 1'b0;
            c_pointer = (j + 1) % n_ports;
            break;
          end
        end
        c_starts++;
        for (int i = 0; i < n_ports; i++) begin
          if (aged[i] && i != c_port) begin
            c_seen[i]++;
            if (c_seen[i] > max_claims_seen) max_claims_seen = c_seen[i];
            if (c_seen[i] > n_ports - 1)
              fail($sformatf("CPU copy of %0d passed over by %0d claims", i, c_seen[i]));
          end
        end
      end
    end else if (cpu_granted[c_port] || !waiting[c_port]) begin
      c_port = -1;
      c_older = 1'b0;
      c_ready = 1'b0;
    end else begin
      c_older = c_older || !r_valid[c_port];
      c_ready = cpu_hold[c_port] && (c_ready || cpu_ok[c_port]);
    end

    for (int i = 0; i < n_ports; i++) begin
      if (!aged[i] || c_port == i) c_seen[i] = 0;
      if (!waiting[i] || cpu_granted[i]) cpu_age[i] = 0;
      else if (cpu_age[i] != RESERVE_AGE) cpu_age[i]++;
    end
  endtask

  // Request stage model, written from the reservation rule: what each
  // ingress may take, its masked requests, and its reservation for the next
  // cycle. The arbiter's own reservation registers must match it.
  task automatic request_model(int c);
    int prev;
    prev = (cyc + HIST - 1) % HIST;
    for (int i = 0; i < n_ports; i++) begin
      int free;
      int rate;
      int rate_held;
      int reserve_rate;
      bit one_free;
      bit two_free;
      bit reserve_fast;
      bit reserve_fits;
      bit both_fit;
      bit other_stream;
      bit other_fast;
      bit other_slow;
      bit reserve_ok;
      bit ready;
      bit line_granted;
      bit line_ahead;
      bit cpu_ahead;
      free = stream_free_count(i);
      one_free = free >= 1;
      two_free = free >= 2;
      rate = h_rate[c][i];
      reserve_fast = r_valid[i] && seen_speed[r_egress[i]];
      reserve_rate = reserve_fast ? RATE_25G : RATE_10G;

      // The claim holds a stream and the 10G rate while its frame fits, as
      // the room and head were seen in the cycle before
      cpu_granted[i] = arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
          arb_ibm_grant[i].port_map[CPU_PORT];
      cpu_hold[i] = c_port == i && !cpu_granted[i] && h_cpu_fit[prev][i];

      rate_held = rate + (r_valid[i] ? reserve_rate : 0) + (cpu_hold[i] ? RATE_10G : 0);
      reserve_fits = r_valid[i] && rate + reserve_rate <= READ_BUDGET;
      both_fit = rate + reserve_rate + RATE_10G <= READ_BUDGET;
      other_stream = free >= 1 + int'(reserve_fits) + int'(cpu_hold[i]);
      other_fast = other_stream && rate_held + RATE_25G <= READ_BUDGET;
      other_slow = other_stream && rate_held + RATE_10G <= READ_BUDGET;

      // Phase in which the reserved copy holds its stream and budget, from
      // the first request that passes the mask with the reservation in force
      ready = r_valid[i] && h_r_valid[prev][i] && h_r_ok[prev][i] &&
          (r_mc[i] ? h_req_mc[prev][i][r_egress[i]] : h_req_uc[prev][i][r_egress[i]]);

      // Between the reservation and the claim the older goes first, and one
      // that already holds its stream keeps it
      line_granted = arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
          arb_ibm_grant[i].mc == r_mc[i] && arb_ibm_grant[i].port_map[r_egress[i]];
      line_ahead = reserve_fits && !line_granted && (ready || (!c_older && !c_ready));
      cpu_ahead = cpu_hold[i] && (c_ready || (c_older && !ready));
      reserve_ok = reserve_fits && (cpu_ahead ? (both_fit && two_free) : one_free);
      cpu_ok[i] = cpu_hold[i] && (line_ahead ? (both_fit && two_free) :
                                  (rate + RATE_10G <= READ_BUDGET && one_free));

      if (dut.watch_valid_q[i] != w_valid[i] || dut.reserve_valid_q[i] != r_valid[i] ||
          (w_valid[i] && (!dut.reserve_map_q[i][r_egress[i]] || dut.reserve_multicast_q[i] != r_mc[i])))
        fail($sformatf("ingress %0d reservation differs from the model", i));
      h_r_valid[c][i] = r_valid[i];
      h_r_mc[c][i] = r_mc[i];
      h_r_egress[c][i] = r_egress[i];
      h_r_ok[c][i] = reserve_ok;
      h_r_fast[c][i] = reserve_fast;

      for (int e = 0; e < n_ports; e++) begin
        bit speed_ok;
        bit here;
        speed_ok = seen_speed[e] ? other_fast : other_slow;
        here = r_valid[i] && r_egress[i] == e;
        if (e == int'(CPU_PORT)) begin
          h_uc_allow[c][i][e] = (c_port == i) ? cpu_ok[i] : other_slow;
          h_mc_allow[c][i][e] = 1'b0;
        end else if (here) begin
          h_uc_allow[c][i][e] = r_mc[i] ? speed_ok : reserve_ok;
          h_mc_allow[c][i][e] = r_mc[i] ? reserve_ok : speed_ok;
        end else begin
          h_uc_allow[c][i][e] = speed_ok;
          h_mc_allow[c][i][e] = speed_ok;
        end
        h_req_uc[c][i][e] = pend_uc[i][e] && h_uc_allow[c][i][e] && mask_enable[e] &&
            mask_enable[i];
        if (e == int'(CPU_PORT) && (cpu_words[i] > int'(cpu_room_words) || (c_port >= 0 && c_port != i)))
          h_req_uc[c][i][e] = 1'b0;
        h_req_mc[c][i][e] = pend_mc[i][e] && h_mc_allow[c][i][e] && mask_enable[e] &&
            mask_enable[i];
      end

      if (dut.reserve_ready[i] != ready)
        fail($sformatf(
             "ingress %0d reservation ready %0d, model %0d", i, dut.reserve_ready[i], ready));
      r_phase[i] = r_valid[i] && (r_phase[i] || ready);
      if (!r_phase[i]) r_passes[i] = 0;
    end

    for (int e = 0; e < n_ports; e++) begin
      any_req[c][e] = 1'b0;
      for (int i = 0; i < n_ports; i++) begin
        if (h_req_uc[c][i][e] || h_req_mc[c][i][e]) any_req[c][e] = 1'b1;
      end
    end

    // Waits of the copies to Ethernet egresses, from the cycle after the
    // arbiter first sees the request
    for (int i = 0; i < n_ports; i++) begin
      for (int e = 0; e < n_ports - 1; e++) begin
        for (int k = 0; k < 2; k++) begin
          bit pending;
          bit waiting;
          pending = k == 0 ? pend_uc[i][e] : pend_mc[i][e];
          waiting = pending && copy_seen_q[k][i][e];
          copy_seen_q[k][i][e] = pending && mask_enable[e] && mask_enable[i];
          if (!waiting) begin
            copy_since[k][i][e]  = -1;
            copy_rounds[k][i][e] = 0;
          end else if (copy_since[k][i][e] < 0) begin
            copy_since[k][i][e]  = cyc;
            copy_rounds[k][i][e] = 0;
          end
          if (waiting && cyc - copy_since[k][i][e] > max_wait_cycles) begin
            max_wait_cycles = cyc - copy_since[k][i][e];
            max_wait_copy   = $sformatf("%s %0d to %0d", k == 0 ? "unicast" : "multicast", i, e);
          end
        end
      end
    end

    claim_model();

    // Watch and reservation for the next cycle. The watch picks from the
    // copies requesting in the previous cycle.
    for (int i = 0; i < n_ports; i++) begin
      bit any_candidate;
      any_candidate = 1'b0;
      for (int e = 0; e < n_ports - 1; e++) begin
        if (r_candidate_q[i][0][e] || r_candidate_q[i][1][e]) any_candidate = 1'b1;
      end

      if (!w_valid[i] && mask_enable[i] && any_candidate) begin
        for (int k = 0; k < 2 * (n_ports - 1); k++) begin
          int slot;
          int e;
          bit mc;
          slot = (r_pointer[i] + k) % (2 * (n_ports - 1));
          e = slot / 2;
          mc = slot % 2;
          if (r_candidate_q[i][mc][e]) begin
            w_valid[i] = 1'b1;
            w_age[i] = 0;
            r_mc[i] = mc;
            r_egress[i] = e;
            r_pointer[i] = (slot + 1) % (2 * (n_ports - 1));
            break;
          end
        end
        r_starts++;
        for (int e = 0; e < n_ports - 1; e++) begin
          for (int k = 0; k < 2; k++) begin
            if (copy_since[k][i][e] >= 0) begin
              copy_rounds[k][i][e]++;
              if (copy_rounds[k][i][e] > max_rounds) max_rounds = copy_rounds[k][i][e];
              if (copy_rounds[k][i][e] > 2 * (n_ports - 1))
                fail($sformatf("copy %0d to %0d waited %0d rounds", i, e, copy_rounds[k][i][e]));
            end
          end
        end
      end else if (w_valid[i]) begin
        bit granted;
        bit wanted;
        granted = arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast &&
            arb_ibm_grant[i].mc == r_mc[i] && arb_ibm_grant[i].port_map[r_egress[i]];
        wanted = mask_enable[i] && mask_enable[r_egress[i]] &&
            (r_mc[i] ? pend_mc[i][r_egress[i]] : pend_uc[i][r_egress[i]]);
        if (granted || !wanted) begin
          w_valid[i] = 1'b0;
          r_valid[i] = 1'b0;
        end else if (!r_valid[i]) begin
          if (w_age[i] == RESERVE_AGE - 1) r_valid[i] = 1'b1;
          w_age[i]++;
        end
      end

      for (int e = 0; e < n_ports - 1; e++) begin
        r_candidate_q[i][0][e] = mask_enable[e] && pend_uc[i][e];
        r_candidate_q[i][1][e] = mask_enable[e] && pend_mc[i][e];
      end
    end
  endtask

  // Drive this cycle's inputs and predict the fast path
  task automatic drive();
    int c;
    int releasing[N];
    int noticing [N];
    c = cyc % HIST;

    // New heads
    for (int i = 0; i < n_ports; i++) begin
      if (!random_on) break;
      if (!egress_enable_map[i] && !contention) continue;
      for (int e = 0; e < n_ports; e++) begin
        if (contention) begin
          if (!pend_uc[i][e] && e != i && e != int'(CPU_PORT)) begin
            pend_uc[i][e] = 1'b1;
            pend_since_uc[i][e] = cyc;
          end
        end else begin
          if (!pend_uc[i][e] && e != i && $urandom_range(999, 0) < p_uc) begin
            if (e != int'(CPU_PORT) || $urandom_range(99, 0) < p_cpu) begin
              pend_uc[i][e] = 1'b1;
              pend_since_uc[i][e] = cyc;
              if (e == int'(CPU_PORT)) cpu_words[i] = $urandom_range(300, 2);
            end
          end
        end
      end
      if (!contention && $urandom_range(999, 0) < p_mc) begin
        bit empty;
        empty = 1'b1;
        for (int e = 0; e < n_ports; e++) if (pend_mc[i][e]) empty = 1'b0;
        if (empty) begin
          for (int e = 0; e < n_ports; e++) begin
            if (e != i && e != int'(CPU_PORT) && $urandom_range(99, 0) < 15) begin
              pend_mc[i][e] = 1'b1;
              pend_since_mc[i][e] = cyc;
            end
          end
        end
      end
      if (!contention && fast_chance(i)) begin
        fast_next[i].valid = 1'b1;
        fast_next[i].mc_class = $urandom_range(1, 0);
        fast_next[i].sof_cycle = $urandom_range(255, 0);
        fast_next[i].port_map = '0;
        for (int k = 0; k < $urandom_range(3, 1); k++) begin
          fast_next[i].port_map[$urandom_range(N-1, 0)] = 1'b1;
        end
        fast_next[i].port_map[i] = 1'b0;
      end
    end

    // Egress conditions, changed only here so that the model sees them
    seen_speed = egress_fast_map;
    mask_enable = egress_enable_map;
    egress_fast_map = speed_want;
    for (int e = 0; e < n_ports; e++) begin
      if ($urandom_range(999, 0) < p_enable_flip) enable_want[e] = !enable_want[e];
      egress_enable_map[e] = enable_want[e];
      egress_idle_map[e] = !m_egress_busy[e] && !idle_block[e] && ($urandom_range(99, 0) < p_idle);
    end
    seen_enable = egress_enable_map;
    if (room_random && $urandom_range(9, 0) == 0) cpu_room_words = $urandom_range(600, 0);
    if (!room_random) cpu_room_words = room_value;

    // Requests
    for (int i = 0; i < n_ports; i++) begin
      ibm_arb_req[i] = '0;
      for (int e = 0; e < n_ports; e++) begin
        ibm_arb_req[i].uc_req[e] = pend_uc[i][e];
        ibm_arb_req[i].mc_req[e] = pend_mc[i][e];
      end
      ibm_arb_req[i].cpu_head_words = pend_uc[i][CPU_PORT] ? WORD_CNT_W'(cpu_words[i]) : '0;
      ibm_arb_fast_req[i] = fast_next[i];
      fast_next[i] = '0;
    end

    // Releases: one per ingress and cycle, the lowest due stream
    for (int i = 0; i < n_ports; i++) begin
      releasing[i] = -1;
      for (int s = STREAMS - 1; s >= 0; s--) begin
        if (m_stream_busy[i][s] && !m_stream_held[i][s] && m_stream_end[i][s] <= cyc)
          releasing[i] = s;
      end
      ibm_arb_release[i] = '0;
      if (releasing[i] >= 0) begin
        ibm_arb_release[i].valid  = 1'b1;
        ibm_arb_release[i].stream = STREAM_W'(releasing[i]);
      end
    end

    // Ending notices: a unicast read stream that is sending gives one in its
    // last cycles, one stream per ingress and cycle
    for (int i = 0; i < n_ports; i++) begin
      noticing[i] = -1;
      if (p_ending == 0) continue;
      for (int s = READ_STREAMS - 1; s >= 0; s--) begin
        if (m_stream_busy[i][s] && m_stream_uc[i][s] && !m_stream_held[i][s] &&
            !m_stream_noticed[i][s] && s != releasing[i] && m_stream_end[i][s] - cyc <= 3 &&
            $urandom_range(
                999, 0
            ) < p_ending) begin
          noticing[i] = s;
        end
      end
      if (noticing[i] >= 0) begin
        ibm_arb_release[i].ending = 1'b1;
        ibm_arb_release[i].ending_stream = STREAM_W'(noticing[i]);
      end
    end

    // What the DUT state holds in this cycle
    for (int i = 0; i < n_ports; i++) begin
      h_rate[c][i] = ingress_rate(i);
      h_cpu_words[c][i] = cpu_words[i];
      h_cpu_fit[c][i] = !pend_uc[i][CPU_PORT] || cpu_words[i] <= int'(cpu_room_words);
      for (int s = 0; s < STREAMS; s++) h_stream_busy[c][i][s] = m_stream_busy[i][s];
    end
    h_room[c] = cpu_room_words;
    for (int e = 0; e < n_ports; e++) begin
      h_egress_busy[c][e] = m_egress_busy[e];
      h_egress_ending[c][e] = m_egress_ending[e];
      h_egress_next[c][e] = m_egress_next[e];
      h_enable[c][e] = seen_enable[e];
      h_fast_map[c][e] = seen_speed[e];
    end

    request_model(c);

    // Fast path prediction
    for (int e = 0; e < n_ports; e++) begin
      int count;
      int src;
      count = 0;
      src   = -1;
      for (int i = 0; i < n_ports; i++) begin
        if (ibm_arb_fast_req[i].valid && ibm_arb_fast_req[i].port_map[e] && seen_enable[i] &&
            e != int'(CPU_PORT) && seen_speed[e] == seen_speed[i]) begin
          count++;
          src = i;
        end
      end
      // A normal grant standing for a cycle keeps the fast path off
      exp_taken[c][e] = count == 1 && egress_idle_map[e] && seen_enable[e] && !m_egress_busy[e] &&
          !any_req[(cyc+HIST-3)%HIST][e] && bypass_free(src);
      exp_launch_src[c][e] = src;
      exp_launch_sof[c][e] = (src >= 0) ? int'(ibm_arb_fast_req[src].sof_cycle) : 0;
    end
    for (int i = 0; i < n_ports; i++) begin
      exp_fast_valid[c][i] = 1'b0;
      exp_fast_mc[c][i] = ibm_arb_fast_req[i].mc_class;
      for (int e = 0; e < n_ports; e++) begin
        exp_fast_map[c][i][e] = exp_taken[c][e] && exp_launch_src[c][e] == i;
        if (exp_fast_map[c][i][e]) exp_fast_valid[c][i] = 1'b1;
      end
    end

    // Notices and releases take effect for the next cycle. The release of a
    // copy with a next one behind it hands the egress over, and the go comes
    // with the new connection.
    for (int e = 0; e < n_ports; e++) begin
      if (m_egress_busy[e] && noticing[m_egress_src[e]] == m_egress_stream[e]) begin
        m_egress_ending[e] = 1'b1;
      end
    end
    for (int i = 0; i < n_ports; i++) begin
      if (noticing[i] >= 0) begin
        m_stream_noticed[i][noticing[i]] = 1'b1;
        m_stream_rate[i][noticing[i]] = 0;
      end
    end
    for (int e = 0; e < n_ports; e++) begin
      if (m_egress_busy[e] && releasing[m_egress_src[e]] == m_egress_stream[e] &&
          m_egress_next[e]) begin
        m_egress_src[e] = m_next_src[e];
        m_egress_stream[e] = m_next_stream[e];
        m_egress_next[e] = 1'b0;
        m_egress_ending[e] = 1'b0;
        m_stream_held[m_next_src[e]][m_next_stream[e]] = 1'b0;
        exp_go[(cyc+1)%HIST][m_next_src[e]][m_next_stream[e]] = 1'b1;
        if (m_stream_end[m_next_src[e]][m_next_stream[e]] < cyc + 3)
          m_stream_end[m_next_src[e]][m_next_stream[e]] = cyc + 3;
      end else if (m_egress_busy[e] && releasing[m_egress_src[e]] == m_egress_stream[e]) begin
        m_egress_busy[e] = 1'b0;
        m_egress_ending[e] = 1'b0;
        m_conn_last[e] = cyc + 1;
        m_last_release[e] = cyc;
        waiting_at_release[e] = 1'b0;
        for (int i = 0; i < n_ports; i++) begin
          if (h_req_uc[(cyc+HIST-1)%HIST][i][e] || h_req_mc[(cyc+HIST-1)%HIST][i][e])
            waiting_at_release[e] = 1'b1;
        end
      end
    end
    for (int i = 0; i < n_ports; i++) begin
      if (releasing[i] >= 0) m_stream_busy[i][releasing[i]] = 1'b0;
    end

    // Head ages
    for (int i = 0; i < n_ports; i++) begin
      for (int e = 0; e < n_ports; e++) begin
        if (pend_uc[i][e] && cyc - pend_since_uc[i][e] > max_head_wait) begin
          max_head_wait = cyc - pend_since_uc[i][e];
          max_head_pair = $sformatf("unicast %0d to %0d", i, e);
        end
        if (pend_mc[i][e] && cyc - pend_since_mc[i][e] > max_head_wait) begin
          max_head_wait = cyc - pend_since_mc[i][e];
          max_head_pair = $sformatf("multicast %0d to %0d", i, e);
        end
        if ((pend_uc[i][e] && cyc - pend_since_uc[i][e] == HEAD_TIMEOUT) ||
            (pend_mc[i][e] && cyc - pend_since_mc[i][e] == HEAD_TIMEOUT)) begin
          fail($sformatf("head %0d->%0d not granted in %0d cycles", i, e, HEAD_TIMEOUT));
        end
      end
    end
  endtask

  // The model runs once a cycle; tests wait on it
  event stepped;
  bit   model_on;

  always @(posedge clk) begin
    if (model_on) begin
      #1;
      cyc++;
      observe();
      drive();
      ->stepped;
    end
  end

  // Chain map, against the rule worked out here from the inputs of the cycle
  // before: open while no other ingress requests the egress, the ingress's
  // head of the other class does not, no reservation of the ingress is for
  // another copy, and the egress has no connection left from before a stop.
  // That last mark is the arbiter's own register, so this model does not
  // check it.
  tg_chain_t chain_expect[N];
  bit chain_expect_valid;
  int chain_open_seen;
  int chain_shut_seen;

  always @(posedge clk) begin
    #2;
    if (!model_on) begin
      chain_expect_valid = 1'b0;
    end else begin
      if (chain_expect_valid) begin
        for (int i = 0; i < n_ports; i++) begin
          if (arb_ibm_chain[i].uc_map != chain_expect[i].uc_map ||
              arb_ibm_chain[i].mc_map != chain_expect[i].mc_map) begin
            fail($sformatf(
                 "chain map of %0d is %h, expected %h", i, arb_ibm_chain[i], chain_expect[i]));
          end
          for (int e = 0; e < n_ports; e++) begin
            if (ibm_arb_req[i].uc_req[e] && chain_expect[i].uc_map[e]) chain_open_seen++;
            if (ibm_arb_req[i].uc_req[e] && !chain_expect[i].uc_map[e]) chain_shut_seen++;
          end
        end
      end
      for (int i = 0; i < n_ports; i++) begin
        for (int e = 0; e < n_ports; e++) begin
          bit other;
          bit open;
          bit here;
          other = 1'b0;
          for (int j = 0; j < n_ports; j++) begin
            if (j != i && (ibm_arb_req[j].uc_req[e] || ibm_arb_req[j].mc_req[e])) other = 1'b1;
          end
          open = dut.enable_map_q[i] && dut.enable_map_q[e] && !dut.egress_stale_q[e] &&
              e != int'(CPU_PORT) && !other;
          here = dut.reserve_valid_q[i] && dut.reserve_map_q[i][e];
          chain_expect[i].uc_map[e] = open && !ibm_arb_req[i].mc_req[e] &&
              (!dut.reserve_valid_q[i] || (here && !dut.reserve_multicast_q[i]));
          chain_expect[i].mc_map[e] = open && !ibm_arb_req[i].uc_req[e] &&
              (!dut.reserve_valid_q[i] || (here && dut.reserve_multicast_q[i]));
        end
      end
      chain_expect_valid = 1'b1;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic quiet_settings();
    p_uc = 0;
    p_mc = 0;
    p_cpu = 0;
    p_fast = 0;
    p_enable_flip = 0;
    p_idle = 100;
    p_ending = 0;
    len_min = 5;
    len_max = 20;
    contention = 1'b0;
    random_on = 1'b0;
    room_random = 1'b0;
    room_value = 1000;
  endtask

  // Stop new heads and let every transfer end
  task automatic drain();
    random_on  = 1'b0;
    contention = 1'b0;
    for (int i = 0; i < n_ports; i++) begin
      for (int e = 0; e < n_ports; e++) begin
        pend_uc[i][e] = 1'b0;
        pend_mc[i][e] = 1'b0;
      end
      fast_next[i] = '0;
    end
    for (int k = 0; k < 4000; k++) begin
      bit busy;
      step();
      busy = 1'b0;
      for (int i = 0; i < n_ports; i++)
      if (stream_free_count(i) != READ_STREAMS || !bypass_free(i)) busy = 1'b1;
      if (!busy && k > 8) break;
    end
    for (int i = 0; i < n_ports; i++) begin
      if (stream_free_count(i) != READ_STREAMS || !bypass_free(i))
        fail($sformatf("ingress %0d streams not drained", i));
    end
  endtask

  // Test bookkeeping
  int passed;
  int failed;

  task automatic begin_test(string name);
    test_errors = 0;
    $display("test %s", name);
  endtask

  task automatic end_test(string name);
    drain();
    if (test_errors == 0) passed++;
    else begin
      failed++;
      $display("FAILED %s: %0d errors", name, test_errors);
    end
  endtask

  task automatic set_speeds(int mode);
    for (int e = 0; e < n_ports; e++) begin
      case (mode)
        0: speed_want[e] = 1'b1;
        1: speed_want[e] = 1'b0;
        default: speed_want[e] = $urandom_range(1, 0);
      endcase
    end
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    n_ports = N;
    $display("tb_arbiter: seed %0d, %0d crossbar ports", seed, N);

    rst_n = 1'b0;
    cyc = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    max_rounds = 0;
    max_passes = 0;
    max_wait_cycles = 0;
    max_claims_seen = 0;
    max_cpu_wait = 0;
    c_starts = 0;
    r_starts = 0;
    seen_speed = '1;
    seen_enable = '1;
    mask_enable = '1;
    gap_max = 0;
    gap_count = 0;
    max_head_wait = 0;
    chain_open_seen = 0;
    chain_shut_seen = 0;
    normal_grants = 0;
    fast_grants = 0;
    for (int k = 0; k < 4; k++) gap_hist[k] = 0;
    quiet_settings();
    speed_want = '1;
    enable_want = '1;
    egress_fast_map = '1;
    egress_enable_map = '1;
    egress_idle_map = '1;
    cpu_room_words = '0;
    for (int i = 0; i < n_ports; i++) begin
      ibm_arb_fast_req[i] = '0;
      ibm_arb_req[i] = '0;
      ibm_arb_release[i] = '0;
      fast_next[i] = '0;
      cpu_words[i] = 0;
      for (int s = 0; s < STREAMS; s++) begin
        m_stream_busy[i][s] = 1'b0;
        m_stream_rate[i][s] = 0;
        m_stream_end[i][s]  = 0;
      end
      m_egress_busy[i] = 1'b0;
      m_egress_src[i] = 0;
      m_egress_stream[i] = 0;
      m_egress_ending[i] = 1'b0;
      m_egress_next[i] = 1'b0;
      m_next_src[i] = 0;
      m_next_stream[i] = 0;
      for (int s = 0; s < STREAMS; s++) begin
        m_stream_uc[i][s] = 1'b0;
        m_stream_noticed[i][s] = 1'b0;
        m_stream_held[i][s] = 1'b0;
      end
      m_conn_last[i] = -1;
      idle_block[i] = 1'b0;
      m_last_release[i] = -1;
      r_valid[i] = 1'b0;
      r_mc[i] = 1'b0;
      r_egress[i] = 0;
      r_pointer[i] = 0;
      r_phase[i] = 1'b0;
      r_passes[i] = 0;
      w_valid[i] = 1'b0;
      w_age[i] = 0;
      cpu_age[i] = 0;
      c_seen[i] = 0;
      cpu_since[i] = -1;
      for (int e = 0; e < n_ports; e++) begin
        r_candidate_q[i][0][e] = 1'b0;
        r_candidate_q[i][1][e] = 1'b0;
        copy_seen_q[0][i][e]   = 1'b0;
        copy_seen_q[1][i][e]   = 1'b0;
      end
      waiting_at_release[i] = 1'b0;
      for (int e = 0; e < n_ports; e++) begin
        pend_uc[i][e] = 1'b0;
        pend_mc[i][e] = 1'b0;
        copy_since[0][i][e] = -1;
        copy_since[1][i][e] = -1;
        copy_rounds[0][i][e] = 0;
        copy_rounds[1][i][e] = 0;
        pair_grants[i][e] = 0;
      end
    end
    handovers = 0;
    c_port = -1;
    c_pointer = 0;
    c_older = 1'b0;
    c_ready = 1'b0;
    for (int k = 0; k < HIST; k++) begin
      for (int e = 0; e < n_ports; e++) begin
        exp_taken[k][e] = 1'b0;
        exp_fast_valid[k][e] = 1'b0;
        exp_go[k][e] = '0;
      end
    end
    model_on = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    model_on = 1'b1;
    for (int k = 0; k < 4; k++) step();

    run_tests();

    $display("arbiter: normal grants %0d, fast grants %0d", normal_grants, fast_grants);
    $display("arbiter: watched copies %0d, most rounds of a waiting copy %0d (bound %0d)",
             r_starts, max_rounds, 2 * (N - 1));
    $display("arbiter: most grants of a reserved copy's egress to others %0d (bound %0d)",
             max_passes, N);
    $display("arbiter: longest wait of a copy to an Ethernet egress %0d cycles (%s)",
             max_wait_cycles, max_wait_copy);
    $display("arbiter: longest head wait %0d cycles (%s)", max_head_wait, max_head_pair);
    $display("arbiter: CPU egress claims %0d, most claims of others seen by an aged copy %0d (bound %0d), longest CPU copy wait %0d cycles",
             c_starts, max_claims_seen, N - 1, max_cpu_wait);
    $display("arbiter: release-to-grant gaps at a waited-for egress: %0d measured, max %0d idle",
             gap_count, gap_max);
    $display("arbiter: gaps of 0, 1, 2, 3+ idle cycles: %0d %0d %0d %0d", gap_hist[0], gap_hist[1],
             gap_hist[2], gap_hist[3]);
    $display("arbiter: chain map checked every cycle, %0d requests with it open, %0d shut",
             chain_open_seen, chain_shut_seen);
    if (chain_open_seen == 0 || chain_shut_seen == 0) begin
      fail("chain map never seen both open and shut for a requested egress");
      failed++;
    end
    $display("arbiter: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) $fatal(1, "arbiter: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $fatal(1, "arbiter: watchdog expired at cycle %0d", cyc);
  end

  function automatic int busy_streams(int i);
    return READ_STREAMS - stream_free_count(i);
  endfunction

  task automatic run_cycles(int count);
    for (int k = 0; k < count; k++) step();
  endtask

  // Every ingress asks for every other port at once, for a long time
  task automatic test_full_contention();
    int missing;
    begin_test("full_contention");
    quiet_settings();
    set_speeds(2);
    for (int i = 0; i < n_ports; i++) for (int e = 0; e < n_ports; e++) pair_grants[i][e] = 0;
    contention = 1'b1;
    random_on = 1'b1;
    len_min = 5;
    len_max = 12;
    run_cycles(8000);
    missing = 0;
    for (int i = 0; i < n_ports; i++) begin
      for (int e = 0; e < n_ports; e++) begin
        if (e != i && e != int'(CPU_PORT) && pair_grants[i][e] == 0) missing++;
      end
    end
    if (missing != 0) fail($sformatf("%0d ingress and egress pairs never granted", missing));
    end_test("full_contention");
  endtask

  // Every ingress asks for every egress, and unicast copies give their ending
  // notice in their last cycles, so egresses go to their next source while
  // busy. The model checks each held grant, the go at the release and the
  // connection after it.
  task automatic test_handover();
    begin_test("handover");
    quiet_settings();
    set_speeds(2);
    contention = 1'b1;
    random_on = 1'b1;
    p_ending = 700;
    len_min = 5;
    len_max = 12;
    handovers = 0;
    run_cycles(6000);
    $display("handover: %0d grants made behind an ending copy", handovers);
    if (handovers < 500) fail($sformatf("only %0d handovers", handovers));
    end_test("handover");
  endtask

  // Random heads of both classes, CPU heads, fast requests and enables
  task automatic test_random();
    begin_test("random_starvation");
    quiet_settings();
    set_speeds(2);
    random_on = 1'b1;
    p_uc = 3;
    p_mc = 8;
    p_cpu = 30;
    p_fast = 20;
    p_enable_flip = 1;
    p_idle = 60;
    len_min = 5;
    len_max = 40;
    room_random = 1'b1;
    run_cycles(20000);
    enable_want = '1;
    end_test("random_starvation");
  endtask

  function automatic bit granted(int i, int e, bit fast);
    return arb_ibm_grant[i].valid && arb_ibm_grant[i].fast == fast && arb_ibm_grant[i].port_map[e];
  endfunction

  // Lone requester and idle egress only
  task automatic test_fast_single();
    int hits;
    begin_test("fast_single");
    quiet_settings();
    speed_want = '1;
    speed_want[10] = 1'b0;
    len_min = 30;
    len_max = 30;
    hits = 0;

    // Occupy egress 8 through the normal path
    pend_uc[11][8] = 1'b1;
    run_cycles(6);
    idle_block[7] = 1'b1;
    enable_want[9] = 1'b0;

    fast_next[1].valid = 1'b1;
    fast_next[1].port_map = '0;
    fast_next[1].port_map[2] = 1'b1;
    fast_next[1].sof_cycle = 8'd77;
    fast_next[3].valid = 1'b1;
    fast_next[3].port_map = '0;
    fast_next[3].port_map[5] = 1'b1;
    fast_next[3].port_map[6] = 1'b1;
    fast_next[4].valid = 1'b1;
    fast_next[4].port_map = '0;
    fast_next[4].port_map[5] = 1'b1;
    for (int k = 7; k <= 10; k++) fast_next[4].port_map[k] = 1'b1;
    fast_next[4].port_map[CPU_PORT] = 1'b1;
    step();
    step();
    if (granted(
            1, 2, 1'b1
        ) && arb_egress_launch[2].valid && arb_egress_launch[2].sof_cycle == 8'd77)
      hits++;
    if (granted(3, 6, 1'b1) && !arb_ibm_grant[3].port_map[5]) hits++;
    if (!arb_ibm_grant[4].valid) hits++;
    if (hits != 3) fail($sformatf("fast path directed cases: %0d of 3 as expected", hits));
    idle_block[7] = 1'b0;
    enable_want[9] = 1'b1;

    // Bypass stream busy: the next fast request of that ingress is refused
    fast_next[12].valid = 1'b1;
    fast_next[12].port_map = '0;
    fast_next[12].port_map[13] = 1'b1;
    step();
    step();
    if (!granted(12, 13, 1'b1)) fail("fast grant on a free bypass stream missing");
    fast_next[12].valid = 1'b1;
    fast_next[12].port_map = '0;
    fast_next[12].port_map[20] = 1'b1;
    step();
    step();
    if (arb_ibm_grant[12].valid) fail("fast grant while the bypass stream is busy");

    // Every read stream busy: the fast path still has its own stream
    speed_want[15] = 1'b0;
    speed_want[16] = 1'b0;
    speed_want[17] = 1'b0;
    speed_want[14] = 1'b0;
    speed_want[18] = 1'b0;
    run_cycles(3);
    for (int e = 15; e <= 17; e++) pend_uc[14][e] = 1'b1;
    run_cycles(12);
    if (busy_streams(14) != READ_STREAMS) fail("normal grants did not fill the read streams");
    fast_next[14].valid = 1'b1;
    fast_next[14].port_map = '0;
    fast_next[14].port_map[18] = 1'b1;
    step();
    step();
    if (!granted(14, 18, 1'b1)) fail("fast grant refused with every read stream busy");
    end_test("fast_single");
  endtask

  // A fast request meets a normal decision for the same egress
  task automatic test_fast_vs_normal();
    int fast_wins;
    int normal_wins;
    begin_test("fast_vs_normal");
    quiet_settings();
    speed_want = '1;
    len_min = 10;
    len_max = 10;
    fast_wins = 0;
    normal_wins = 0;
    for (int offset = 0; offset <= 4; offset++) begin
      bit fast_seen;
      bit normal_seen;
      fast_seen = 1'b0;
      normal_seen = 1'b0;
      pend_uc[1][3] = 1'b1;
      for (int k = 0; k <= 6; k++) begin
        if (k == offset) begin
          fast_next[2].valid = 1'b1;
          fast_next[2].port_map = '0;
          fast_next[2].port_map[3] = 1'b1;
        end
        step();
        if (granted(2, 3, 1'b1)) fast_seen = 1'b1;
        if (granted(1, 3, 1'b0) && !fast_seen) normal_seen = 1'b1;
      end
      // Request applied in cycle c: the normal grant commits in c + 2
      if (offset <= 2 && !(fast_seen && !normal_seen))
        fail($sformatf("offset %0d: fast lost", offset));
      if (offset >= 3 && !(normal_seen && !fast_seen)) begin
        fail($sformatf("offset %0d: normal grant lost", offset));
      end
      if (fast_seen) fast_wins++;
      if (normal_seen) normal_wins++;
      run_cycles(40);
      if (pend_uc[1][3]) fail($sformatf("offset %0d: unicast head never granted", offset));
    end
    $display("fast_vs_normal: fast won %0d, normal won %0d", fast_wins, normal_wins);
    end_test("fast_vs_normal");
  endtask

  // Four streams and the read budget
  task automatic test_stream_budget();
    int most;
    begin_test("stream_budget");
    quiet_settings();
    len_min = 300;
    len_max = 300;

    // All 10G: three read streams fit (12 of 15)
    speed_want = '0;
    for (int e = 1; e <= 8; e++) pend_uc[0][e] = 1'b1;
    most = 0;
    for (int k = 0; k < 60; k++) begin
      step();
      if (busy_streams(0) > most) most = busy_streams(0);
    end
    if (most != 3) fail($sformatf("10G read streams: %0d, expected 3", most));

    // The fast path takes the fourth stream regardless of the budget
    fast_next[0].valid = 1'b1;
    fast_next[0].port_map = '0;
    fast_next[0].port_map[20] = 1'b1;
    step();
    step();
    if (!granted(0, 20, 1'b1)) fail("fast grant refused over the read budget");
    drain();

    // All 25G: one read stream fits
    speed_want = '1;
    for (int e = 1; e <= 8; e++) pend_uc[0][e] = 1'b1;
    most = 0;
    for (int k = 0; k < 60; k++) begin
      step();
      if (busy_streams(0) > most) most = busy_streams(0);
    end
    if (most != 1) fail($sformatf("25G read streams: %0d, expected 1", most));
    drain();

    // A CPU stream takes the 10G rate, which fits beside one 25G stream
    speed_want = '1;
    room_value = 1000;
    pend_uc[0][1] = 1'b1;
    pend_uc[0][CPU_PORT] = 1'b1;
    cpu_words[0] = 40;
    most = 0;
    for (int k = 0; k < 60; k++) begin
      step();
      if (busy_streams(0) > most) most = busy_streams(0);
    end
    if (most != 2) fail($sformatf("25G plus CPU streams: %0d, expected 2", most));
    end_test("stream_budget");
  endtask

  // The CPU egress waits for room for the whole head
  task automatic test_cpu_room();
    bit got2;
    bit got5;
    begin_test("cpu_room");
    quiet_settings();
    len_min = 20;
    len_max = 20;
    room_value = 50;
    pend_uc[2][CPU_PORT] = 1'b1;
    cpu_words[2] = 100;
    pend_uc[5][CPU_PORT] = 1'b1;
    cpu_words[5] = 300;
    run_cycles(200);
    if (!pend_uc[2][CPU_PORT] || !pend_uc[5][CPU_PORT]) fail("CPU egress granted without room");
    room_value = 150;
    run_cycles(60);
    got2 = !pend_uc[2][CPU_PORT];
    got5 = !pend_uc[5][CPU_PORT];
    if (!got2 || got5)
      fail($sformatf("room 150: granted 100 words %0d, 300 words %0d", got2, got5));
    room_value = 400;
    run_cycles(60);
    if (pend_uc[5][CPU_PORT]) fail("CPU head of 300 words not granted with room 400");
    end_test("cpu_room");
  endtask

  // Back-to-back transfers at one egress
  task automatic test_regrant_gap();
    begin_test("regrant_gap");
    quiet_settings();
    speed_want = '1;
    len_min = 5;
    len_max = 9;
    gap_max = 0;
    gap_count = 0;
    for (int k = 0; k < 4; k++) gap_hist[k] = 0;
    for (int k = 0; k < 600; k++) begin
      for (int i = 1; i <= 4; i++) begin
        if (!pend_uc[i][5]) begin
          pend_uc[i][5] = 1'b1;
          pend_since_uc[i][5] = cyc;
        end
      end
      step();
    end
    $display("regrant_gap: %0d gaps, max %0d idle cycles", gap_count, gap_max);
    if (gap_count < 20) fail("too few back-to-back transfers measured");
    if (gap_max > 1) fail($sformatf("gap of %0d idle cycles at one egress", gap_max));
    end_test("regrant_gap");
  endtask

  // Normal-path multicast to idle egresses of one speed
  task automatic test_multicast_normal();
    int ingress;
    int grants;
    int stream_count;
    int picked;
    logic [N-1:0] wanted;
    logic [N-1:0] seen_map;
    begin_test("multicast_normal");
    quiet_settings();
    enable_want = '1;
    len_min = 60;
    len_max = 60;
    for (int round = 0; round < 4; round++) begin
      bit fast_speed;
      fast_speed = round[0];
      speed_want = fast_speed ? '1 : '0;
      ingress = $urandom_range(N - 2, 0);
      wanted = '0;
      picked = 0;
      while (picked < 3 + round) begin
        int e;
        e = $urandom_range(N - 2, 0);
        if (e != ingress && !wanted[e]) begin
          wanted[e] = 1'b1;
          picked++;
        end
      end
      step();
      for (int e = 0; e < n_ports; e++) begin
        if (wanted[e]) begin
          pend_mc[ingress][e] = 1'b1;
          pend_since_mc[ingress][e] = cyc;
        end
      end

      grants = 0;
      seen_map = '0;
      stream_count = 0;
      for (int k = 0; k < 8; k++) begin
        step();
        if (arb_ibm_grant[ingress].valid) begin
          grants++;
          seen_map |= arb_ibm_grant[ingress].port_map;
          if (arb_ibm_grant[ingress].fast || !arb_ibm_grant[ingress].mc)
            fail($sformatf("round %0d: grant to %0d is not normal multicast", round, ingress));
        end
        if (busy_streams(ingress) > stream_count) stream_count = busy_streams(ingress);
      end
      if (grants != 1 || seen_map != wanted) begin
        fail($sformatf(
             "round %0d: ingress %0d got %0d grants for egresses %h, expected one for %h",
             round,
             ingress,
             grants,
             seen_map,
             wanted
             ));
      end
      if (stream_count != 1)
        fail($sformatf("round %0d: %0d streams busy, expected 1", round, stream_count));
      for (int e = 0; e < n_ports; e++) begin
        if (pend_mc[ingress][e]) fail($sformatf("round %0d: copy to %0d not granted", round, e));
      end
      drain();
    end
    end_test("multicast_normal");
  endtask

  // A head refused for want of a stream takes the next free stream, ahead
  // of the fast path and of the ingress's other heads
  task automatic test_reserve_stream();
    int first_after;
    int fast_during;
    begin_test("reserve_stream");
    quiet_settings();
    speed_want = '1;
    for (int e = 5; e <= 9; e++) speed_want[e] = 1'b0;
    speed_want[20] = 1'b0;
    speed_want[21] = 1'b0;
    cpu_words[0] = 40;
    len_min = RESERVE_AGE + 120;
    len_max = RESERVE_AGE + 120;
    run_cycles(3);

    // Two 10G reads and a CPU read fill ingress 0, ending 30 cycles apart
    pend_uc[0][20] = 1'b1;
    run_cycles(30);
    pend_uc[0][21] = 1'b1;
    run_cycles(30);
    pend_uc[0][CPU_PORT] = 1'b1;
    run_cycles(30);
    if (busy_streams(0) != READ_STREAMS) fail("normal grants did not fill ingress 0");

    // The head is refused, watched and reserved, then others queue up. Fast
    // requests keep coming and must go through on the bypass stream.
    pend_uc[0][5] = 1'b1;
    pend_since_uc[0][5] = cyc;
    run_cycles(RESERVE_AGE + 4);
    if (!r_valid[0] || r_egress[0] != 5 || r_mc[0]) fail("refused head to egress 5 not reserved");
    for (int e = 6; e <= 9; e++) pend_uc[0][e] = 1'b1;
    first_after = -1;
    fast_during = 0;
    for (int k = 0; k < 400 && first_after < 0; k++) begin
      fast_next[0].valid = 1'b1;
      fast_next[0].port_map = '0;
      fast_next[0].port_map[24+k%4] = 1'b1;
      step();
      if (arb_ibm_grant[0].valid && arb_ibm_grant[0].fast) fast_during++;
      if (arb_ibm_grant[0].valid && !arb_ibm_grant[0].fast)
        first_after = arb_ibm_grant[0].port_map[5] ? 1 : 0;
    end
    if (first_after != 1)
      fail("the first stream freed at ingress 0 did not go to the reserved head");
    if (fast_during == 0) fail("no fast grant while the read streams were busy");
    end_test("reserve_stream");
  endtask

  // A CPU copy of an ingress whose read streams its line copies keep busy,
  // while other ingresses keep the CPU egress busy. Once aged it claims the
  // CPU egress and holds the next free stream, so it is granted within the
  // bound of the interface with the transfer length as X and no wait for room.
  task automatic test_cpu_claim();
    int since;
    int waited;
    bit claimed;
    int limit;
    begin_test("cpu_claim");
    quiet_settings();
    speed_want = '0;
    len_min = 300;
    len_max = 300;
    room_value = 1000;
    limit = RESERVE_AGE + N * (2 * len_max + 24);
    since = -1;
    waited = -1;
    claimed = 1'b0;
    for (int k = 0; k < limit + 400 && waited < 0; k++) begin
      for (int e = 1; e <= 8; e++) begin
        if (!pend_uc[0][e]) begin
          pend_uc[0][e] = 1'b1;
          pend_since_uc[0][e] = cyc;
        end
      end
      for (int i = 1; i <= 4; i++) begin
        if (!pend_uc[i][CPU_PORT]) begin
          pend_uc[i][CPU_PORT] = 1'b1;
          pend_since_uc[i][CPU_PORT] = cyc;
          cpu_words[i] = 10;
        end
      end
      if (k == 100) begin
        if (busy_streams(0) != READ_STREAMS) fail("line copies did not fill ingress 0");
        pend_uc[0][CPU_PORT] = 1'b1;
        pend_since_uc[0][CPU_PORT] = cyc;
        cpu_words[0] = 40;
        since = cyc;
      end
      step();
      if (c_port == 0) claimed = 1'b1;
      if (since >= 0 && granted(0, CPU_PORT, 1'b0)) waited = cyc - since;
    end
    $display("cpu_claim: CPU copy of the loaded ingress granted after %0d cycles (bound %0d), claimed %0d",
             waited, limit, claimed);
    if (waited < 0) fail("CPU copy of the loaded ingress never granted");
    else if (waited > limit) fail($sformatf("CPU copy waited %0d cycles, bound %0d", waited, limit));
    if (!claimed) fail("CPU copy of the loaded ingress never claimed the CPU egress");
    drain();
    end_test("cpu_claim");
  endtask

  // A 25G head refused for budget by 10G streams is granted before more 10G
  // heads of its ingress, as soon as the budget allows it
  task automatic test_reserve_budget();
    int granted_at;
    int others_before;
    int releases;
    begin_test("reserve_budget");
    quiet_settings();
    speed_want = '0;
    speed_want[5] = 1'b1;
    len_min = RESERVE_AGE + 200;
    len_max = RESERVE_AGE + 200;
    for (int e = 10; e <= 12; e++) pend_uc[0][e] = 1'b1;
    run_cycles(12);
    if (busy_streams(0) != 3) fail($sformatf("10G streams: %0d, expected 3", busy_streams(0)));

    pend_uc[0][5] = 1'b1;
    pend_since_uc[0][5] = cyc;
    run_cycles(RESERVE_AGE + 4);
    if (!r_valid[0] || r_egress[0] != 5) fail("25G head not reserved");
    for (int e = 13; e <= 17; e++) pend_uc[0][e] = 1'b1;
    granted_at = -1;
    others_before = 0;
    releases = 0;
    for (int k = 0; k < 800 && granted_at < 0; k++) begin
      step();
      if (ibm_arb_release[0].valid) releases++;
      if (arb_ibm_grant[0].valid && !arb_ibm_grant[0].port_map[5]) others_before++;
      if (arb_ibm_grant[0].valid && arb_ibm_grant[0].port_map[5]) granted_at = cyc;
    end
    if (granted_at < 0) fail("reserved 25G head never granted");
    if (others_before != 0)
      fail($sformatf("%0d 10G heads granted ahead of the reserved 25G head", others_before));
    end_test("reserve_budget");
  endtask

  // One head against a steady flow of fast-path and normal grants at its
  // ingress, and other ingresses at its egress
  task automatic test_head_competes();
    int head_grants;
    int head_since;
    int head_wait_max;
    begin_test("head_competes");
    quiet_settings();
    speed_want = '0;
    speed_want[5] = 1'b1;
    for (int e = 20; e < 28; e++) speed_want[e] = 1'b1;
    len_min = 20;
    len_max = 60;
    head_grants = 0;
    head_wait_max = 0;
    head_since = cyc;
    pend_uc[0][5] = 1'b1;
    pend_since_uc[0][5] = cyc;
    for (int k = 0; k < 12000; k++) begin
      // Normal 10G heads of ingress 0 and other ingresses at egress 5
      for (int e = 10; e <= 17; e++) begin
        if (!pend_uc[0][e]) begin
          pend_uc[0][e] = 1'b1;
          pend_since_uc[0][e] = cyc;
        end
      end
      for (int i = 1; i <= 4; i++) begin
        if (!pend_uc[i][5]) begin
          pend_uc[i][5] = 1'b1;
          pend_since_uc[i][5] = cyc;
        end
      end
      if (k % 3 == 0) begin
        fast_next[0].valid = 1'b1;
        fast_next[0].port_map = '0;
        fast_next[0].port_map[20+(k/3)%8] = 1'b1;
      end
      step();
      if (arb_ibm_grant[0].valid && !arb_ibm_grant[0].fast && arb_ibm_grant[0].port_map[5]) begin
        head_grants++;
        if (cyc - head_since > head_wait_max) head_wait_max = cyc - head_since;
        head_since = cyc;
        pend_uc[0][5] = 1'b1;
        pend_since_uc[0][5] = cyc;
      end
    end
    $display("head_competes: head granted %0d times, longest wait %0d cycles", head_grants,
             head_wait_max);
    if (head_grants < 20) fail($sformatf("head granted only %0d times", head_grants));
    end_test("head_competes");
  endtask

  // Another copy of the reserving ingress is accepted in the cycles around
  // the reservation and takes the budget of a 25G head. The request model
  // checks every cycle that the head is ready only with its budget held.
  task automatic test_reserve_race_unicast();
    begin_test("reserve_race_unicast");
    for (int offset = 0; offset < 8; offset++) begin
      quiet_settings();
      speed_want = '1;
      len_min = 300;
      len_max = 300;
      pend_uc[1][5] = 1'b1;
      run_cycles(6);
      pend_uc[0][5] = 1'b1;
      pend_since_uc[0][5] = cyc;
      for (int k = 0; k < 20 && !w_valid[0]; k++) step();
      if (!w_valid[0] || r_egress[0] != 5) fail("head to egress 5 not watched");
      run_cycles(RESERVE_AGE - 5 + offset);
      pend_uc[0][6] = 1'b1;
      run_cycles(12);
      if (!r_valid[0] || r_egress[0] != 5) fail("head to egress 5 not reserved");
      drain();
    end
    end_test("reserve_race_unicast");
  endtask

  // A multicast head reserved at 10G waits for budget behind a 25G and a 10G
  // read. When the 25G read ends, a CPU copy takes the second free stream and
  // the head's set to two egresses is accepted a cycle later, while the fast
  // path of another ingress takes the reserved egress. The rest of the set
  // must not go out on the one stream left, which the reservation holds. The
  // CPU copy and the fast request are swept over the cycles around the end.
  task automatic test_reserve_race_multicast();
    int lost;
    begin_test("reserve_race_multicast");
    lost = 0;
    for (int cpu_offset = 0; cpu_offset < 6; cpu_offset++) begin
      for (int fast_offset = 0; fast_offset < 6; fast_offset++) begin
        int end_at;
        int reserved;
        quiet_settings();
        speed_want = '0;
        speed_want[10] = 1'b1;
        cpu_words[0] = 8;
        len_min = RESERVE_AGE + 40;
        len_max = RESERVE_AGE + 40;
        pend_uc[0][10] = 1'b1;
        run_cycles(4);
        len_min = RESERVE_AGE + 300;
        len_max = RESERVE_AGE + 300;
        pend_uc[0][11] = 1'b1;
        run_cycles(6);
        if (busy_streams(0) != 2 || ingress_rate(0) != 14) fail("25G and 10G reads not started");
        len_min = 20;
        len_max = 20;
        pend_mc[0][5] = 1'b1;
        pend_mc[0][7] = 1'b1;
        run_cycles(RESERVE_AGE + 8);
        if (!r_valid[0] || !r_mc[0]) fail("multicast head of ingress 0 not reserved");

        end_at = cyc + 100000;
        for (int s = 0; s < READ_STREAMS; s++) begin
          if (m_stream_busy[0][s] && m_stream_end[0][s] < end_at) end_at = m_stream_end[0][s];
        end
        while (cyc < end_at - 3 + cpu_offset) step();
        pend_uc[0][CPU_PORT] = 1'b1;
        while (cyc < end_at + fast_offset) step();
        reserved = r_egress[0];
        fast_next[2].valid = 1'b1;
        fast_next[2].port_map = '0;
        fast_next[2].port_map[reserved] = 1'b1;
        for (int k = 0; k < 3; k++) begin
          step();
          if (arb_ibm_grant[2].valid && arb_ibm_grant[2].fast &&
              arb_ibm_grant[2].port_map[reserved])
            lost++;
        end
        run_cycles(8);
        drain();
      end
    end
    if (lost == 0) fail("the fast path never took the reserved egress");
    end_test("reserve_race_multicast");
  endtask

  // Ingresses 0 and 1 reserve multicast copies to egresses 2 and 3 of one
  // set, each set to both egresses, with the egress pointers set so that the
  // grants cross: egress 2 picks ingress 1 and egress 3 picks ingress 0. With
  // spare streams each ingress takes its unreserved copy alone, and with one
  // free stream the unreserved copies do not ask. Both sets must be served.
  task automatic test_reserved_sets_crossed(int extra_streams);
    int done_at;
    logic [N-1:0] first_map[2];
    begin_test($sformatf("reserved_sets_crossed_%0d", extra_streams));
    quiet_settings();
    speed_want = '0;
    len_min = RESERVE_AGE + 400;
    len_max = RESERVE_AGE + 400;
    for (int k = 0; k < extra_streams; k++) begin
      pend_uc[0][10+k] = 1'b1;
      pend_uc[1][12+k] = 1'b1;
    end
    run_cycles(8);
    len_min = RESERVE_AGE + 100;
    len_max = RESERVE_AGE + 100;

    // Egress 2 serves ingress 0 and egress 3 serves ingress 1, which also
    // moves each ingress's watch pointer just short of its reserved copy
    pend_uc[0][2] = 1'b1;
    pend_uc[1][3] = 1'b1;
    run_cycles(8);
    if (!m_egress_busy[2] || m_egress_src[2] != 0 || !m_egress_busy[3] || m_egress_src[3] != 1)
      fail("egresses 2 and 3 not taken by ingresses 0 and 1");

    len_min = 30;
    len_max = 30;
    for (int i = 0; i < 2; i++) begin
      for (int e = 2; e <= 3; e++) begin
        pend_mc[i][e] = 1'b1;
        pend_since_mc[i][e] = cyc;
      end
    end
    run_cycles(RESERVE_AGE + 8);
    if (!r_valid[0] || !r_mc[0] || r_egress[0] != 2)
      fail("ingress 0 did not reserve its multicast copy to egress 2");
    if (!r_valid[1] || !r_mc[1] || r_egress[1] != 3)
      fail("ingress 1 did not reserve its multicast copy to egress 3");

    done_at = -1;
    first_map[0] = '0;
    first_map[1] = '0;
    for (int k = 0; k < 3000 && done_at < 0; k++) begin
      step();
      for (int i = 0; i < 2; i++) begin
        if (arb_ibm_grant[i].valid && !arb_ibm_grant[i].fast && first_map[i] == '0)
          first_map[i] = arb_ibm_grant[i].port_map;
      end
      if (!pend_mc[0][2] && !pend_mc[0][3] && !pend_mc[1][2] && !pend_mc[1][3]) done_at = k;
    end
    $display("reserved_sets_crossed_%0d: sets served %0d cycles into the wait, first grants %h %h",
             extra_streams, done_at, first_map[0], first_map[1]);
    if (done_at < 0) fail("crossed reserved multicast sets not served in 3000 cycles");

    // With spare streams the grants cross and each unreserved copy goes
    // first, alone. With one free stream only the reserved copies ask.
    if (extra_streams == 0 && (first_map[0] != (N'(1) << 3) || first_map[1] != (N'(1) << 2)))
      fail("grants did not cross, so the case was not reached");
    if (extra_streams != 0 && (first_map[0] != (N'(1) << 2) || first_map[1] != (N'(1) << 3)))
      fail("reserved copies not taken first and alone with one free stream");
    drain();
    end_test($sformatf("reserved_sets_crossed_%0d", extra_streams));
  endtask

  // Ingress 3 chains to egress 7 alone. The chain map must shut within two
  // cycles of a stop of either port and stay shut until the restart.
  task automatic test_chain_port_stop();
    int open_cycles;
    begin_test("chain_port_stop");
    quiet_settings();
    speed_want = '0;
    enable_want = '1;
    len_min = 2000;
    len_max = 2000;
    pend_uc[4][7] = 1'b1;
    run_cycles(8);
    pend_uc[3][7] = 1'b1;
    run_cycles(8);
    if (!arb_ibm_chain[3].uc_map[7]) fail("chain map from 3 to 7 not open with both ports running");
    for (int stopped = 3; stopped <= 7; stopped += 4) begin
      enable_want[stopped] = 1'b0;
      step();
      step();
      open_cycles = 0;
      for (int k = 0; k < 20; k++) begin
        step();
        if (arb_ibm_chain[3].uc_map[7] || arb_ibm_chain[3].mc_map[7]) open_cycles++;
      end
      if (open_cycles != 0)
        fail(
            $sformatf(
            "chain map from 3 to 7 open %0d cycles while port %0d was stopped", open_cycles, stopped
            ));
      enable_want[stopped] = 1'b1;
      // A connection to port 7 made before its stop keeps the map shut until it ends
      for (int k = 0; k < 2000 && dut.egress_busy_q[7]; k++) step();
      run_cycles(4);
      if (!arb_ibm_chain[3].uc_map[7])
        fail($sformatf("chain map from 3 to 7 not open again after port %0d restarted", stopped));
    end
    drain();
    end_test("chain_port_stop");
  endtask

  task automatic run_tests();
    test_fast_single();
    test_fast_vs_normal();
    test_stream_budget();
    test_cpu_room();
    test_cpu_claim();
    test_regrant_gap();
    test_full_contention();
    test_handover();
    test_random();
    test_multicast_normal();
    test_reserve_stream();
    test_reserve_budget();
    test_reserve_race_unicast();
    test_reserve_race_multicast();
    test_reserved_sets_crossed(0);
    test_reserved_sets_crossed(2);
    test_chain_port_stop();
    test_head_competes();
  endtask

endmodule
