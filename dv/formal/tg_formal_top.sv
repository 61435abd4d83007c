// Proof harness: the buffer managers of the sending ports, the arbiter, the
// crossbar and the egress FIFOs of the 4-port build. The receive streams,
// forwarding results and strobe patterns come from free inputs under
// assumptions, and every frame carries its sequence number in its data bits
// so that the checks below can follow it from ingress to egress.
module tg_formal_top
  import tg_pkg::*;
#(
    parameter int unsigned SEQ_W = `TG_FORMAL_TAG_W,
    // Only the first ports receive frames, so that the proofs reach deeper;
    // the others still take part as egresses
    parameter int unsigned ACTIVE_PORTS = 2,
    // Only the first ports are named by forwarding results and have a sink
    parameter int unsigned EGRESS_PORTS = NUM_PORTS,
    // Frames that each sending port receives, without a limit when zero
    parameter int unsigned FRAME_LIMIT = 0,
    // Settings pinned for the deeper tasks
    parameter bit ALL_25G = 1'b0,
    parameter bit ALL_STORE_AND_FORWARD = 1'b0,
    parameter bit ALL_10G = 1'b0,
    parameter bit ALL_CUT_THROUGH = 1'b0,
    parameter int unsigned MTU_LIMIT = MTU_MAX,
    // Speed committed freely after reset. Between frames the receive pattern
    // follows the committed speed at once, and the transmit pattern that of
    // TX_PATTERN_LAG + 1 cycles back.
    parameter bit FREE_SPEED = 1'b0,
    parameter int unsigned TX_PATTERN_LAG = 4,
    // Receive patterns start from phase 0
    parameter bit FIXED_RX_PHASE = 1'b0,
    // No egress is ever idle to the fast path, so that every copy is read
    // from the buffer
    parameter bit EGRESS_NEVER_IDLE = 1'b0,
    // Order checked between two marked frames of ingress 0 instead of by
    // sequence number, which holds for any number of frames
    parameter bit MARKS = 1'b0,
    // No frame starts before its buffer manager's free-list sweep has ended,
    // as in the switch, whose receive MACs take no word before init_done,
    // which waits for every sweep. The proof's steps then go to admitted
    // frames.
    parameter bit START_AFTER_SWEEP = 1'b0
) (
    input logic clk,

    // Settings, taken during reset and held
    input tg_speed_e [NUM_PORTS-1:0] any_speed,
    input logic [NUM_PORTS-1:0] any_cut_through,
    input logic [NUM_PORTS-1:0][LEN_W-1:0] any_mtu,
    input logic [WORD_CNT_W-1:0] any_cut_words,
    input logic [NUM_PORTS-1:0][5:0] any_rx_phase,
    input logic [NUM_PORTS-1:0][5:0] any_tx_phase,
    input logic [CYCLE_W-1:0] any_cycle,

    // Speed commits
    input logic [NUM_PORTS-1:0] any_commit,
    input tg_speed_e [NUM_PORTS-1:0] any_commit_speed,

    // Receive streams and decisions
    input logic [NUM_PORTS-1:0] any_start,
    input logic [NUM_PORTS-1:0] any_end,
    input logic [NUM_PORTS-1:0][NBYTES_W-1:0] any_nbytes,
    input logic [NUM_PORTS-1:0] any_err,
    input logic [NUM_PORTS-1:0][2:0] any_sof_delay,
    input logic [NUM_PORTS-1:0] any_fwd,
    input logic [NUM_PORTS-1:0] any_final,
    input logic [NUM_PORTS-1:0] any_drop,
    input logic [NUM_PORTS-1:0] any_mc_class,
    input logic [NUM_PORTS-1:0][NUM_XPORTS-1:0] any_port_map,
    input logic [NUM_PORTS-1:0] any_mark
);

  localparam int unsigned SEQS = 1 << SEQ_W;
  // No frame in a proof is longer than its depth, so counts of 32 words do
  localparam int unsigned COUNT_W = 5;

  // Reset for the first two cycles
  logic [1:0] reset_count_q = '0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd2) begin
      reset_count_q <= reset_count_q + 2'd1;
    end
  end

  assign rst_n = (reset_count_q == 2'd2);

  // The units' reset pins rise a cycle ahead of rst_n, so that their own
  // reset stages release them in the cycle that rst_n rises, as in the switch
  logic unit_pin_rst_n;

  assign unit_pin_rst_n = (reset_count_q != 2'd0);

  // Settings
  tg_port_cfg_t port_cfg[NUM_XPORTS];
  tg_port_ctl_t port_ctl;
  tg_global_cfg_t global_cfg;
  logic [NUM_XPORTS-1:0] egress_fast_map;
  logic [NUM_XPORTS-1:0] egress_enable_map;
  tg_speed_e speed_q[NUM_PORTS];
  tg_speed_e rx_speed_q[NUM_PORTS];
  tg_speed_e tx_speed_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] rx_gap;
  logic [NUM_PORTS-1:0] tx_gap;
  logic [NUM_XPORTS-1:0] egress_fast_map_q;
  logic [NUM_PORTS-1:0] cut_through_q;
  logic [LEN_W-1:0] mtu_q[NUM_PORTS];
  logic [WORD_CNT_W-1:0] cut_words_q;
  logic [5:0] rx_phase_q[NUM_PORTS];
  logic [5:0] tx_phase_q[NUM_PORTS];
  logic [CYCLE_W-1:0] cycle_q;
  // The sinks stand for the egresses and never hold a copy for a speed rise
  logic [PORT_W-1:0] no_speed_hold_port[NUM_XPORTS];

  always_comb begin
    for (int port = 0; port < NUM_XPORTS; port++) begin
      no_speed_hold_port[port] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        speed_q[port] <= any_speed[port];
        mtu_q[port] <= any_mtu[port];
        rx_phase_q[port] <= any_rx_phase[port];
        tx_phase_q[port] <= any_tx_phase[port];
      end
      cut_through_q <= any_cut_through;
      cut_words_q <= any_cut_words;
      cycle_q <= any_cycle;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (FREE_SPEED && any_commit[port]) begin
          speed_q[port] <= any_commit_speed[port];
        end
      end
    end
  end

  // PCS patterns change only between frames. The receive pattern takes the
  // committed speed at once, so that each frame arrives at the speed its
  // buffer manager takes at the header. The transmit pattern lags.
  localparam int unsigned HISTORY = (TX_PATTERN_LAG > 0) ? TX_PATTERN_LAG : 1;
  tg_speed_e speed_history_q[NUM_PORTS][HISTORY];
  tg_speed_e rx_pattern_speed[NUM_PORTS];
  tg_speed_e tx_pattern_next[NUM_PORTS];

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_pattern_speed[port] = rx_gap[port] ? speed_q[port] : rx_speed_q[port];
      tx_pattern_next[port] = (TX_PATTERN_LAG == 0) ? speed_q[port] :
          speed_history_q[port][HISTORY-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        for (int lag = 0; lag < HISTORY; lag++) begin
          speed_history_q[port][lag] <= any_speed[port];
        end
        rx_speed_q[port] <= any_speed[port];
        tx_speed_q[port] <= any_speed[port];
      end else begin
        speed_history_q[port][0] <= speed_q[port];
        for (int lag = 1; lag < HISTORY; lag++) begin
          speed_history_q[port][lag] <= speed_history_q[port][lag-1];
        end
        rx_speed_q[port] <= rx_pattern_speed[port];
        if (tx_gap[port]) begin
          tx_speed_q[port] <= tx_pattern_next[port];
        end
      end
    end
  end

  // A speed change takes a shadow write and a COMMIT, each a register write
  // of its own, and the register bus takes one write at a time, finished two
  // cycles after its write cycle. So the committed set changes at most once
  // in COMMIT_SPACING cycles, for every port together.
  localparam int unsigned COMMIT_SPACING = 6;
  logic [2:0] commit_age_q;
  logic speed_change;

  always_comb begin
    speed_change = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (any_commit[port] && any_commit_speed[port] != speed_q[port]) begin
        speed_change = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_age_q <= 3'(COMMIT_SPACING);
    end else if (FREE_SPEED && speed_change) begin
      commit_age_q <= 3'd1;
    end else if (commit_age_q != 3'(COMMIT_SPACING)) begin
      commit_age_q <= commit_age_q + 3'd1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!FREE_SPEED || !speed_change || commit_age_q == 3'(COMMIT_SPACING));
    end
  end

  always_comb begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        assume (any_mtu[port] >= LEN_W'(MTU_MIN) && any_mtu[port] <= LEN_W'(MTU_LIMIT));
        assume (any_rx_phase[port] < 6'd33 && any_tx_phase[port] < 6'd33);
        assume (!FIXED_RX_PHASE || any_rx_phase[port] == '0);
        assume (!ALL_25G || any_speed[port] == SPEED_25G);
        assume (!ALL_10G || any_speed[port] == SPEED_10G);
      end
      assume (any_cut_words != '0);
      assume (!ALL_STORE_AND_FORWARD || any_cut_through == '0);
      assume (!ALL_CUT_THROUGH || any_cut_through == '1);
    end
  end

  always_comb begin
    port_ctl = '0;
    port_ctl.enable = 1'b1;
    global_cfg = '0;
    global_cfg.cut_words = cut_words_q;
    global_cfg.cpu_page_limit = '1;
    egress_fast_map = egress_fast_map_q;
    egress_enable_map = '0;
    for (int port = 0; port < NUM_XPORTS; port++) begin
      port_cfg[port] = '0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_cfg[port].speed = speed_q[port];
      port_cfg[port].cut_through = cut_through_q[port];
      port_cfg[port].mtu = mtu_q[port];
      egress_enable_map[port] = 1'b1;
    end
  end

  // The speed map is registered once, as in the switch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_fast_map_q <= '1;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        egress_fast_map_q[port] <= (speed_q[port] == SPEED_25G);
      end
      egress_fast_map_q[CPU_PORT] <= 1'b1;
    end
  end

  // Line ports, with the CPU port tied off
  tg_fast_req_t ibm_arb_fast_req[NUM_XPORTS];
  tg_arb_req_t ibm_arb_req[NUM_XPORTS];
  tg_grant_t arb_ibm_grant[NUM_XPORTS];
  tg_chain_t arb_ibm_chain[NUM_XPORTS];
  tg_release_t ibm_arb_release[NUM_XPORTS];
  tg_xin_t ibm_xbar_beat[NUM_XPORTS];
  tg_xconn_t arb_xbar_conn[NUM_XPORTS];
  tg_launch_t arb_egress_launch[NUM_XPORTS];
  tg_xout_t xbar_egress_beat[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] egress_room_map;
  logic [NUM_XPORTS-1:0] egress_idle_map;
  logic [NUM_PORTS-1:0] underrun;

  logic [SEQ_W-1:0] frame_seq[NUM_PORTS];
  logic [NUM_PORTS-1:0] frame_last;
  logic [WORD_CNT_W-1:0] frame_words[NUM_PORTS];
  logic [NUM_PORTS-1:0] frame_decision;
  logic [NUM_PORTS-1:0] frame_mc_class;
  logic mark_first_class;
  logic mark_second_class;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // An ingress that receives nothing never requests, is never granted and
    // drives no beat, so only the sending ports get a source and a buffer
    // manager. This keeps the idle managers' state out of every proof.
    if (port < ACTIVE_PORTS) begin : g_sending
      logic rx_beat_valid;
      tg_beat_t rx_beat;
      logic [CYCLE_W-1:0] rx_sof_cycle;
      tg_fwd_t fwd;
      logic init_done;
      // Outputs that the proofs do not follow
      // verilator lint_off UNUSEDSIGNAL
      logic [PAGE_CNT_W-1:0] free_pages;
      tg_ibm_evt_t ibm_stats_event;
      logic [NUM_XPORTS-1:0] ibm_busy_map;
      // verilator lint_on UNUSEDSIGNAL

      // Outputs that only ingress 0 uses
      // verilator lint_off UNUSEDSIGNAL
      logic first_class;
      logic second_class;
      // verilator lint_on UNUSEDSIGNAL

      tg_formal_source #(
          .PORT(port),
          .SEQ_W(SEQ_W),
          .MARKS(MARKS && port == 0),
          .EGRESS_PORTS(EGRESS_PORTS),
          .FRAME_LIMIT(FRAME_LIMIT)
      ) u_source (
          .clk(clk),
          .rst_n(rst_n),
          .speed(rx_pattern_speed[port]),
          .mtu(mtu_q[port]),
          .cycle_now(cycle_q),
          .phase(rx_phase_q[port]),
          .start_allowed(!START_AFTER_SWEEP || init_done),
          .any_start(any_start[port]),
          .any_end(any_end[port]),
          .any_nbytes(any_nbytes[port]),
          .any_err(any_err[port]),
          .any_sof_delay(any_sof_delay[port]),
          .any_fwd(any_fwd[port]),
          .any_final(any_final[port]),
          .any_drop(any_drop[port]),
          .any_mc_class(any_mc_class[port]),
          .any_port_map(any_port_map[port]),
          .any_mark(any_mark[port]),
          .rx_beat_valid(rx_beat_valid),
          .rx_beat(rx_beat),
          .rx_sof_cycle(rx_sof_cycle),
          .fwd(fwd),
          .frame_seq(frame_seq[port]),
          .frame_last(frame_last[port]),
          .frame_words(frame_words[port]),
          .frame_decision(frame_decision[port]),
          .frame_mc_class(frame_mc_class[port]),
          .frame_gap(rx_gap[port]),
          .mark_first_class(first_class),
          .mark_second_class(second_class)
      );

      if (port == 0) begin : g_marks
        assign mark_first_class  = first_class;
        assign mark_second_class = second_class;
      end

      tg_ibm #(
          .PORT(port)
      ) u_ibm (
          .clk(clk),
          .rst_n(unit_pin_rst_n),
          .ctl(port_ctl),
          .cfg(port_cfg[port]),
          .global_cfg(global_cfg),
          .egress_fast_map(egress_fast_map),
          .egress_enable_map(egress_enable_map),
          .rx_beat_valid(rx_beat_valid),
          .rx_beat(rx_beat),
          .rx_sof_cycle(rx_sof_cycle),
          .cycle_now(cycle_q),
          .fwd(fwd),
          .ibm_arb_fast_req(ibm_arb_fast_req[port]),
          .ibm_arb_req(ibm_arb_req[port]),
          .arb_ibm_grant(arb_ibm_grant[port]),
          .arb_ibm_chain(arb_ibm_chain[port]),
          .ibm_arb_release(ibm_arb_release[port]),
          .ibm_xbar_beat(ibm_xbar_beat[port]),
          .egress_room_map(egress_room_map),
          .free_pages(free_pages),
          .init_done(init_done),
          .ibm_stats_event(ibm_stats_event),
          .egress_speed_hold('0),
          .egress_speed_hold_port(no_speed_hold_port),
          .ibm_busy_map(ibm_busy_map)
      );
    end else begin : g_quiet
      assign ibm_arb_fast_req[port] = '0;
      assign ibm_arb_req[port] = '0;
      assign ibm_arb_release[port] = '0;
      assign ibm_xbar_beat[port] = '0;
      assign frame_seq[port] = '0;
      assign frame_last[port] = 1'b0;
      assign frame_words[port] = '0;
      assign frame_decision[port] = 1'b0;
      assign frame_mc_class[port] = 1'b0;
      assign rx_gap[port] = 1'b1;
    end

    // An egress that no result names has no sink and takes no copy
    if (port < EGRESS_PORTS) begin : g_sink
      tg_formal_sink #(
          .NEVER_IDLE(EGRESS_NEVER_IDLE)
      ) u_sink (
          .clk(clk),
          .rst_n(rst_n),
          .speed(tx_speed_q[port]),
          .commit_speed(speed_q[port]),
          .cycle_now(cycle_q),
          .phase(tx_phase_q[port]),
          .arb_egress_launch(arb_egress_launch[port]),
          .xbar_egress_beat(xbar_egress_beat[port]),
          .egress_room(egress_room_map[port]),
          .egress_idle(egress_idle_map[port]),
          .underrun(underrun[port]),
          .frame_gap(tx_gap[port])
      );
    end else begin : g_no_sink
      assign egress_room_map[port] = 1'b0;
      assign egress_idle_map[port] = 1'b0;
      assign underrun[port] = 1'b0;
      assign tx_gap[port] = 1'b1;
    end
  end

  assign ibm_arb_fast_req[CPU_PORT] = '0;
  assign ibm_arb_req[CPU_PORT] = '0;
  assign ibm_arb_release[CPU_PORT] = '0;
  assign ibm_xbar_beat[CPU_PORT] = '0;
  assign egress_room_map[CPU_PORT] = 1'b0;
  assign egress_idle_map[CPU_PORT] = 1'b0;

  tg_arbiter u_arbiter (
      .clk(clk),
      .rst_n(unit_pin_rst_n),
      .egress_fast_map(egress_fast_map),
      .egress_enable_map(egress_enable_map),
      .egress_idle_map(egress_idle_map),
      .cpu_room_words('0),
      .ibm_arb_fast_req(ibm_arb_fast_req),
      .ibm_arb_req(ibm_arb_req),
      .arb_ibm_grant(arb_ibm_grant),
      .ibm_arb_release(ibm_arb_release),
      .arb_ibm_chain(arb_ibm_chain),
      .arb_xbar_conn(arb_xbar_conn),
      .arb_egress_stale(),
      .arb_egress_launch(arb_egress_launch)
  );

  tg_formal_arb_env u_arb_env (
      .rst_n(rst_n),
      .ibm_arb_fast_req(ibm_arb_fast_req),
      .arb_ibm_grant(arb_ibm_grant),
      .ibm_arb_release(ibm_arb_release),
      .egress_next_q(u_arbiter.egress_next_q),
      .next_src_q(u_arbiter.next_src_q),
      .next_stream_q(u_arbiter.next_stream_q)
  );

  tg_xbar u_xbar (
      .clk(clk),
      .rst_n(unit_pin_rst_n),
      .ibm_xbar_beat(ibm_xbar_beat),
      .arb_xbar_conn(arb_xbar_conn),
      .xbar_egress_beat(xbar_egress_beat)
  );

  // Frame facts per ingress, indexed by sequence number
  logic [COUNT_W-1:0] words_q[NUM_PORTS][SEQS];
  logic [SEQS-1:0] mc_class_q[NUM_PORTS];

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (frame_last[port]) begin
        words_q[port][frame_seq[port]] <= COUNT_W'(frame_words[port]);
      end
      if (frame_decision[port]) begin
        mc_class_q[port][frame_seq[port]] <= frame_mc_class[port];
      end
    end
  end

  // Whole frames and order at each egress
  logic in_transfer_q[NUM_PORTS];
  logic [PORT_W-1:0] transfer_port_q[NUM_PORTS];
  logic [SEQ_W-1:0] transfer_seq_q[NUM_PORTS];
  logic [COUNT_W-1:0] transfer_words_q[NUM_PORTS];
  logic transfer_stored_q[NUM_PORTS];
  logic [SEQ_W-1:0] last_seq_q[NUM_PORTS][NUM_PORTS][2];
  logic last_valid_q[NUM_PORTS][NUM_PORTS][2];

  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_egress_check
    tg_xout_t beat;
    logic [SEQ_W-1:0] beat_seq;
    logic [1:0] source;
    logic klass;
    logic [SEQ_W-1:0] distance;

    assign beat = xbar_egress_beat[egress];
    assign beat_seq = beat.beat.data[SEQ_W-1:0];
    assign source = beat.src_port[1:0];
    assign klass = mc_class_q[source][beat_seq];
    assign distance = beat_seq - last_seq_q[egress][source][klass];

    // Marked frames
    logic second_seen_q;
    logic beat_first;
    logic beat_second;

    assign beat_first = MARKS && beat.valid && beat.beat.hdr && (beat.src_port == '0) &&
        beat_seq[SEQ_W-1];
    assign beat_second = MARKS && beat.valid && beat.beat.hdr && (beat.src_port == '0) &&
        beat_seq[SEQ_W-2];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        second_seen_q <= 1'b0;
      end else if (beat_second) begin
        second_seen_q <= 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        marked_order :
        assert (!(beat_first && second_seen_q && mark_first_class == mark_second_class));
      end
    end

    always_comb begin
      if (rst_n && beat.valid) begin
        whole_line_source : assert (beat.src_port < PORT_W'(NUM_PORTS));
        if (beat.beat.hdr) begin
          whole_header_first : assert (!in_transfer_q[egress]);
          order_per_class :
          assert (!last_valid_q[egress][source][klass] || (distance != '0 && !distance[SEQ_W-1]));
        end else begin
          whole_data_in_transfer : assert (in_transfer_q[egress]);
          whole_one_source : assert (beat.src_port == transfer_port_q[egress]);
          whole_one_frame : assert (beat_seq == transfer_seq_q[egress]);
          if (beat.beat.eop) begin
            whole_word_count :
            assert (transfer_words_q[egress] + 1'b1 == words_q[source][beat_seq]);
          end
        end
      end
      if (rst_n) begin
        underrun_cut_through : assert (!underrun[egress]);
      end
    end

    // Reach of the checks above, at one egress. Each of these must fail in
    // its own task, which shows that the case it names can happen.
    if (egress == 0) begin : g_reach
      always_comb begin
        if (rst_n) begin
          reach_stored_copy : assert (!(beat.valid && beat.beat.hdr && !beat.cut));
          reach_stored_end :
          assert (!(beat.valid && !beat.beat.hdr && beat.beat.eop && transfer_stored_q[egress]));
          reach_second_frame :
          assert (!(beat.valid && beat.beat.hdr && last_valid_q[egress][source][klass]));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_transfer_q[egress] <= 1'b0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          last_valid_q[egress][port][0] <= 1'b0;
          last_valid_q[egress][port][1] <= 1'b0;
        end
      end else if (beat.valid) begin
        if (beat.beat.hdr) begin
          in_transfer_q[egress] <= 1'b1;
          transfer_port_q[egress] <= beat.src_port;
          transfer_seq_q[egress] <= beat_seq;
          transfer_words_q[egress] <= '0;
          transfer_stored_q[egress] <= !beat.cut;
          last_seq_q[egress][source][klass] <= beat_seq;
          last_valid_q[egress][source][klass] <= 1'b1;
        end else begin
          transfer_words_q[egress] <= transfer_words_q[egress] + 1'b1;
          if (beat.beat.eop) begin
            in_transfer_q[egress] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
