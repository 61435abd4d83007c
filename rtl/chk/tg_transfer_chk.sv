// End-to-end transfer checks of the switch: an egress is owned by one source
// from its grant to its release, every copy reaches its egress whole, and the
// copies of one ingress and class reach each egress in arrival order. A copy
// read at 10G whose egress then runs at 25G waits for the raised prefill of
// the interface specification, worked out here from the frame's own MTU.
// Each header beat is traced back to its frame's record through the read
// stream or bypass unit that sent it, since the time base may stand still and
// give every frame one stamp. The stamp must still match, and frames are
// numbered at the buffer manager's input.
// verilator lint_off SYNCASYNCNET
module tg_transfer_chk
  import tg_pkg::*;
#(
    // An admitted frame is filed under its first page, which stays off the
    // free list until the end beat of its last copy has left the buffer, and
    // a frame without pages has only fast-path copies that end within a few
    // cycles of its own end, so PAGES records and a ring of UNSTORED cover
    // every frame that can still send a copy.
    parameter int unsigned UNSTORED = 4,
    parameter int unsigned SEQ_W = 16,
    // Unstarted copies in an egress FIFO, two words each at the least
    parameter int unsigned COPIES = EGRESS_FIFO_WORDS / 2
) (
    input logic clk,
    input logic rst_n,

    // Few fields of these are read
    // verilator lint_off UNUSEDSIGNAL
    input tg_port_cfg_t port_cfg[NUM_XPORTS],
    input tg_port_cfg_t ibm_rx_cfg[NUM_XPORTS],
    input logic ibm_rx_valid[NUM_XPORTS],
    input tg_beat_t ibm_rx_beat[NUM_XPORTS],
    input tg_fwd_t ibm_fwd[NUM_XPORTS],
    input tg_grant_t arb_ibm_grant[NUM_XPORTS],
    input tg_release_t ibm_arb_release[NUM_XPORTS],
    input tg_xin_t ibm_xbar_beat[NUM_XPORTS],
    input tg_xout_t xbar_egress_beat[NUM_XPORTS]
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned SLOTS = PAGES + UNSTORED;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned UNSTORED_W = $clog2(UNSTORED);
  localparam int unsigned COPY_W = $clog2(COPIES);
  localparam int unsigned OCC_W = $clog2(EGRESS_FIFO_WORDS + 1) + 1;
  localparam logic [NUM_XPORTS-1:0] CPU_BIT = NUM_XPORTS'(1) << CPU_PORT;
  // Cycles around a grant in which a speed of the arbiter or the reader may
  // still be an older committed one
  localparam int unsigned SPEED_SKEW = 6;

  // Raised prefill of the interface specification, in words with the header
  function automatic logic [WORD_CNT_W-1:0] raised_words(input logic [WORD_CNT_W-1:0] mtu_words,
                                                         input logic ingress_fast);
    int unsigned words;
    int unsigned figure;
    words = int'(mtu_words);
    if (ingress_fast) begin
      figure = ((words * 53 + 63) >> 6) + 8;
      if (figure > EGRESS_RAISED_PREFILL_WORDS) figure = EGRESS_RAISED_PREFILL_WORDS;
    end else begin
      figure = ((words * 10 + 15) >> 4) + 8;
      if (figure > EGRESS_PREFILL_WORDS) figure = EGRESS_PREFILL_WORDS;
    end
    if (figure > words) figure = words;
    return WORD_CNT_W'(figure);
  endfunction

  // Committed speeds of the last SPEED_SKEW cycles
  logic [NUM_XPORTS-1:0] fast_now;
  logic [NUM_XPORTS-1:0] fast_past_q[SPEED_SKEW-1];
  logic [NUM_XPORTS-1:0] fast_any;
  logic [NUM_XPORTS-1:0] fast_all;

  always_comb begin
    for (int port = 0; port < NUM_XPORTS; port++) begin
      fast_now[port] = port_cfg[port].speed == SPEED_25G;
    end
    fast_any = fast_now;
    fast_all = fast_now;
    for (int age = 0; age < SPEED_SKEW - 1; age++) begin
      fast_any = fast_any | fast_past_q[age];
      fast_all = fast_all & fast_past_q[age];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 0; age < SPEED_SKEW - 1; age++) begin
        fast_past_q[age] <= '0;
      end
    end else begin
      fast_past_q[0] <= fast_now;
      for (int age = 1; age < SPEED_SKEW - 1; age++) begin
        fast_past_q[age] <= fast_past_q[age-1];
      end
    end
  end

  // Frame records of each ingress
  logic [FR_W-1:0] frame_stamp_q[NUM_XPORTS][SLOTS];
  logic [SEQ_W-1:0] frame_seq_q[NUM_XPORTS][SLOTS];
  logic [WORD_CNT_W-1:0] frame_words_q[NUM_XPORTS][SLOTS];
  logic [WORD_CNT_W-1:0] frame_mtu_words_q[NUM_XPORTS][SLOTS];
  logic [SLOTS-1:0] frame_fast_q[NUM_XPORTS];
  logic [SLOTS-1:0] frame_ended_q[NUM_XPORTS];
  logic [SLOTS-1:0] frame_empty_end_q[NUM_XPORTS];
  logic [SLOTS-1:0] frame_class_q[NUM_XPORTS];
  logic [SLOTS-1:0] frame_known_q[NUM_XPORTS];
  logic [SLOT_W-1:0] slot_q[NUM_XPORTS];
  logic [UNSTORED_W-1:0] unstored_q[NUM_XPORTS];
  logic [SEQ_W-1:0] seq_q[NUM_XPORTS];
  logic decided_q[NUM_XPORTS];
  // A frame whose next header came before its final result takes the
  // results that follow until its final one
  logic previous_owed_q[NUM_XPORTS];
  logic [SLOT_W-1:0] previous_slot_q[NUM_XPORTS];

  // Where the buffer manager files a new frame
  logic header_now[NUM_XPORTS];
  logic admitted_now[NUM_XPORTS];
  logic [PAGE_W-1:0] first_page_now[NUM_XPORTS];
  logic [SLOT_W-1:0] header_slot[NUM_XPORTS];

  for (genvar port = 0; port < NUM_XPORTS; port++) begin : g_ingress
    assign header_now[port] = ibm_rx_valid[port] && ibm_rx_beat[port].hdr;
    assign admitted_now[port] = g_ibm[port].u_ibm.u_writer.admit;
    assign first_page_now[port] = g_ibm[port].u_ibm.u_writer.free_head_page;
    assign header_slot[port] = admitted_now[port] ? SLOT_W'(first_page_now[port]) :
        SLOT_W'(PAGES) + SLOT_W'(unstored_q[port]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        slot_q[port] <= '0;
        unstored_q[port] <= '0;
        seq_q[port] <= '0;
        decided_q[port] <= 1'b1;
        previous_owed_q[port] <= 1'b0;
        previous_slot_q[port] <= '0;
        frame_known_q[port] <= '0;
        frame_ended_q[port] <= '1;
        frame_empty_end_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        if (header_now[port]) begin
          slot_q[port] <= header_slot[port];
          if (!admitted_now[port]) begin
            unstored_q[port] <= (unstored_q[port] == UNSTORED_W'(UNSTORED - 1)) ? '0 :
                unstored_q[port] + 1'b1;
          end
          seq_q[port] <= seq_q[port] + 1'b1;
          frame_stamp_q[port][header_slot[port]] <= ibm_rx_beat[port].data[DATA_W-1-:FR_W];
          frame_seq_q[port][header_slot[port]] <= seq_q[port] + 1'b1;
          frame_words_q[port][header_slot[port]] <= '0;
          frame_mtu_words_q[port][header_slot[port]] <=
              WORD_CNT_W'(((LEN_W + 1)'(ibm_rx_cfg[port].mtu) + (LEN_W + 1)'(31)) >> 4);
          frame_fast_q[port][header_slot[port]] <= ibm_rx_cfg[port].speed == SPEED_25G;
          frame_ended_q[port][header_slot[port]] <= 1'b0;
          frame_empty_end_q[port][header_slot[port]] <= 1'b0;
          frame_class_q[port][header_slot[port]] <= 1'b0;
          frame_known_q[port][header_slot[port]] <= 1'b1;
        end else if (ibm_rx_valid[port] && !frame_ended_q[port][slot_q[port]]) begin
          frame_words_q[port][slot_q[port]] <= frame_words_q[port][slot_q[port]] + 1'b1;
          frame_ended_q[port][slot_q[port]] <= ibm_rx_beat[port].eop;
          frame_empty_end_q[port][slot_q[port]] <= ibm_rx_beat[port].eop &&
              !ibm_rx_beat[port].sop && (ibm_rx_beat[port].nbytes == '0);
        end
        if (ibm_fwd[port].valid && previous_owed_q[port]) begin
          frame_class_q[port][previous_slot_q[port]] <= ibm_fwd[port].mc_class;
          if (ibm_fwd[port].final_decision) begin
            previous_owed_q[port] <= 1'b0;
          end
        end else if (ibm_fwd[port].valid && !decided_q[port]) begin
          frame_class_q[port][slot_q[port]] <= ibm_fwd[port].mc_class;
          decided_q[port] <= ibm_fwd[port].final_decision;
        end
        if (header_now[port] && !decided_q[port] &&
            !(ibm_fwd[port].valid && ibm_fwd[port].final_decision && !previous_owed_q[port])) begin
          previous_owed_q[port] <= 1'b1;
          previous_slot_q[port] <= slot_q[port];
        end
        if (header_now[port]) begin
          decided_q[port] <= 1'b0;
        end
      end
    end
  end

  // The record of each frame a bypass unit has taken
  logic [SLOT_W-1:0] bypass_slot_q[NUM_XPORTS][2];

  for (genvar port = 0; port < NUM_XPORTS; port++) begin : g_bypass_slot
    for (genvar unit = 0; unit < 2; unit++) begin : g_unit
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bypass_slot_q[port][unit] <= '0;
        end else if (g_ibm[port].u_ibm.g_bypass[unit].u_bypass.rx_start) begin
          bypass_slot_q[port][unit] <= header_slot[port];
        end
      end
    end
  end

  // Record of the frame on each crossbar input, from the read stream's frame
  // or the bypass unit that sends
  logic [SLOT_W-1:0] source_slot_now[NUM_XPORTS];

  for (genvar port = 0; port < NUM_XPORTS; port++) begin : g_source_slot
    logic [PAGE_W-1:0] stream_frame[STREAMS];

    always_comb begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        stream_frame[stream] = '0;
        if (stream < READ_STREAMS) begin
          stream_frame[stream] = g_ibm[port].u_ibm.u_reader.stream_out_frame_q[stream];
        end
      end
    end

    assign source_slot_now[port] = (ibm_xbar_beat[port].stream == BYPASS_STREAM) ?
        bypass_slot_q[port][g_ibm[port].u_ibm.unit_out_valid[1]] :
        SLOT_W'(stream_frame[ibm_xbar_beat[port].stream]);
  end

  // Read streams granted while every egress of theirs was at 10G, and whether
  // their ingress has surely been at 25G since. A chained copy takes the
  // ingress speed of its own start, so any cycle at 10G clears the mark.
  // What each ingress put on the crossbar one and two cycles ago is kept,
  // because a line egress sees it one cycle later and the CPU egress two.
  logic [STREAMS-1:0] stream_slow_q[NUM_XPORTS];
  logic [STREAMS-1:0] stream_ingress_fast_q[NUM_XPORTS];
  logic [STREAM_W-1:0] source_stream_q[NUM_XPORTS][2];
  logic [FR_W-1:0] source_stamp_q[NUM_XPORTS][2];
  logic [SLOT_W-1:0] source_slot_q[NUM_XPORTS][2];
  logic source_header_q[NUM_XPORTS][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        stream_slow_q[port] <= '0;
        stream_ingress_fast_q[port] <= '0;
        source_stream_q[port] <= '{'0, '0};
        source_stamp_q[port] <= '{'0, '0};
        source_slot_q[port] <= '{'0, '0};
        source_header_q[port] <= '{1'b0, 1'b0};
      end
    end else begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        if (arb_ibm_grant[port].valid && !arb_ibm_grant[port].fast) begin
          stream_slow_q[port][arb_ibm_grant[port].stream] <=
              ((arb_ibm_grant[port].port_map & ~CPU_BIT) != '0) &&
              ((arb_ibm_grant[port].port_map & ~CPU_BIT & fast_any) == '0);
          stream_ingress_fast_q[port][arb_ibm_grant[port].stream] <=
              (port < NUM_PORTS) && fast_all[port];
        end
        if (!fast_now[port]) begin
          stream_ingress_fast_q[port] <= '0;
        end
        source_header_q[port][0] <= ibm_xbar_beat[port].valid && ibm_xbar_beat[port].beat.hdr;
        if (ibm_xbar_beat[port].valid) begin
          source_stream_q[port][0] <= ibm_xbar_beat[port].stream;
          source_stamp_q[port][0]  <= ibm_xbar_beat[port].beat.data[DATA_W-1-:FR_W];
          source_slot_q[port][0]   <= source_slot_now[port];
        end
        source_header_q[port][1] <= source_header_q[port][0];
        source_stream_q[port][1] <= source_stream_q[port][0];
        source_stamp_q[port][1]  <= source_stamp_q[port][0];
        source_slot_q[port][1]   <= source_slot_q[port][0];
      end
    end
  end

  // Egress ownership
  logic [NUM_XPORTS-1:0] granted_twice;
  logic [NUM_XPORTS-1:0] granted;
  logic [NUM_XPORTS-1:0] grant_allowed;
  // The owner itself is checked only in the proofs
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_XPORTS-1:0] owned_q;
  logic [NUM_XPORTS-1:0] released;
  logic [NUM_XPORTS-1:0][PORT_W-1:0] owner_q;
  logic [NUM_XPORTS-1:0][STREAM_W-1:0] owner_stream_q;
  logic [NUM_XPORTS-1:0] ended_q;
  logic [NUM_XPORTS-1:0] next_owned_q;
  logic [NUM_XPORTS-1:0][PORT_W-1:0] next_owner_q;
  logic [NUM_XPORTS-1:0][STREAM_W-1:0] next_owner_stream_q;
  logic [NUM_XPORTS-1:0] grant_hold;
  logic [NUM_XPORTS-1:0][PORT_W-1:0] grant_port;
  logic [NUM_XPORTS-1:0][STREAM_W-1:0] grant_stream;
  // verilator lint_on UNUSEDSIGNAL

  tg_egress_owner u_owner (
      .clk(clk),
      .rst_n(rst_n),
      .arb_ibm_grant(arb_ibm_grant),
      .ibm_arb_release(ibm_arb_release),
      .owned_q(owned_q),
      .owner_q(owner_q),
      .owner_stream_q(owner_stream_q),
      .ended_q(ended_q),
      .next_owned_q(next_owned_q),
      .next_owner_q(next_owner_q),
      .next_owner_stream_q(next_owner_stream_q),
      .released(released),
      .granted(granted),
      .granted_twice(granted_twice),
      .grant_hold(grant_hold),
      .grant_allowed(grant_allowed),
      .grant_port(grant_port),
      .grant_stream(grant_stream)
  );

  // Records each egress reads now or will read at its end beat
  logic [NUM_XPORTS-1:0] record_busy;
  logic [PORT_W-1:0] record_busy_port[NUM_XPORTS];
  logic [SLOT_W-1:0] record_busy_slot[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] record_found;
  logic [PORT_W-1:0] record_found_port[NUM_XPORTS];
  logic [SLOT_W-1:0] record_found_slot[NUM_XPORTS];

  for (genvar egress = 0; egress < NUM_XPORTS; egress++) begin : g_copy
    localparam int unsigned LAG = (egress < NUM_PORTS) ? 0 : 1;

    // verilator lint_off UNUSEDSIGNAL
    tg_xout_t beat;
    // verilator lint_on UNUSEDSIGNAL
    logic source_ok;
    logic [PORT_W-1:0] source_index;
    logic source_seen;
    logic source_bypass;
    logic [SLOT_W-1:0] source_slot;
    logic [PORT_W-1:0] source;
    logic found;
    logic [SLOT_W-1:0] found_slot;
    logic [SEQ_W-1:0] found_seq;
    logic found_class;
    logic [SEQ_W-1:0] distance;

    logic in_transfer_q;
    logic transfer_bypass_q;
    logic [PORT_W-1:0] transfer_port_q;
    logic [WORD_CNT_W-1:0] transfer_words_q;
    logic [SLOT_W-1:0] transfer_slot_q;
    logic [SEQ_W-1:0] transfer_seq_q;
    logic transfer_known_q;
    logic [WORD_CNT_W-1:0] kept_words_q;
    logic kept_ended_q;
    logic kept_empty_end_q;
    logic expect_empty_end;
    logic record_kept;
    logic [WORD_CNT_W-1:0] expect_words;
    logic expect_known;
    logic [SEQ_W-1:0] last_seq_q[NUM_XPORTS][2];
    logic last_valid_q[NUM_XPORTS][2];

    assign beat = xbar_egress_beat[egress];
    assign source = beat.src_port;
    assign source_ok = int'(beat.src_port) < NUM_XPORTS;
    assign source_index = source_ok ? source : '0;
    assign source_seen = source_header_q[source_index][LAG] &&
        source_stamp_q[source_index][LAG] == beat.beat.data[DATA_W-1-:FR_W];
    assign source_bypass = source_stream_q[source_index][LAG] == BYPASS_STREAM;
    assign source_slot = source_slot_q[source_index][LAG];

    // The frame of a header beat, from the record its ingress sent it for
    always_comb begin
      found = 1'b0;
      found_slot = source_slot;
      found_seq = frame_seq_q[source_index][source_slot];
      found_class = frame_class_q[source_index][source_slot];
      if (beat.valid && beat.beat.hdr && source_ok && source_seen) begin
        found = frame_known_q[source][source_slot] &&
            frame_stamp_q[source][source_slot] == beat.beat.data[DATA_W-1-:FR_W];
      end
      distance = found_seq - last_seq_q[source_index][found_class];
    end

    // The ingress has ended a frame before its last beat leaves. The record
    // is read while it still holds the frame and its last figures kept after.
    assign record_kept = transfer_known_q &&
        frame_seq_q[transfer_port_q][transfer_slot_q] == transfer_seq_q;
    assign expect_words = record_kept ? frame_words_q[transfer_port_q][transfer_slot_q] :
        kept_words_q;
    assign expect_known = transfer_known_q &&
        (record_kept ? frame_ended_q[transfer_port_q][transfer_slot_q] : kept_ended_q);
    assign expect_empty_end = record_kept ?
        frame_empty_end_q[transfer_port_q][transfer_slot_q] : kept_empty_end_q;

    // A bypass copy reads no page, and its frame has ended by the next header
    // of its ingress, whose record may then take the slot while the egress
    // goes on with the figures it kept
    assign record_busy[egress] = in_transfer_q && transfer_known_q && !transfer_bypass_q;
    assign record_busy_port[egress] = transfer_port_q;
    assign record_busy_slot[egress] = transfer_slot_q;
    assign record_found[egress] = found && !source_bypass;
    assign record_found_port[egress] = source;
    assign record_found_slot[egress] = found_slot;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_transfer_q <= 1'b0;
        transfer_bypass_q <= 1'b0;
        transfer_port_q <= '0;
        transfer_words_q <= '0;
        transfer_slot_q <= '0;
        transfer_seq_q <= '0;
        transfer_known_q <= 1'b0;
        kept_words_q <= '0;
        kept_ended_q <= 1'b0;
        kept_empty_end_q <= 1'b0;
        for (int port = 0; port < NUM_XPORTS; port++) begin
          last_valid_q[port] <= '{1'b0, 1'b0};
          last_seq_q[port]   <= '{'0, '0};
        end
      end else begin
        if (record_kept) begin
          kept_words_q <= frame_words_q[transfer_port_q][transfer_slot_q];
          kept_ended_q <= frame_ended_q[transfer_port_q][transfer_slot_q];
          kept_empty_end_q <= frame_empty_end_q[transfer_port_q][transfer_slot_q];
        end
        if (beat.valid) begin
          if (beat.beat.hdr) begin
            in_transfer_q <= 1'b1;
            transfer_bypass_q <= source_bypass;
            transfer_port_q <= beat.src_port;
            transfer_words_q <= '0;
            transfer_slot_q <= found_slot;
            transfer_seq_q <= found_seq;
            transfer_known_q <= found;
            kept_words_q <= frame_words_q[source_index][found_slot];
            kept_ended_q <= frame_ended_q[source_index][found_slot];
            kept_empty_end_q <= frame_empty_end_q[source_index][found_slot];
            if (found) begin
              last_seq_q[source][found_class]   <= found_seq;
              last_valid_q[source][found_class] <= 1'b1;
            end
          end else begin
            transfer_words_q <= transfer_words_q + 1'b1;
            if (beat.beat.eop) begin
              in_transfer_q <= 1'b0;
            end
          end
        end
      end
    end

    // Exclusive egress
    a_one_grant_per_egress :
    assert property (@(posedge clk) disable iff (!rst_n) !granted_twice[egress]);
    a_grant_free_egress :
    assert property (@(posedge clk) disable iff (!rst_n) granted[egress] |-> grant_allowed[egress]);

    // The header left its ingress one cycle ago, two for the CPU egress
    a_header_stream_seen :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat.valid && beat.beat.hdr && source_ok |-> source_seen);

    // Whole frames. A copy read from the buffer may end on the word before an
    // empty end beat, which the buffer does not store.
    a_header_starts_transfer :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat.valid && beat.beat.hdr |-> !in_transfer_q && source_ok);
    a_data_in_transfer :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat.valid && !beat.beat.hdr |-> in_transfer_q && beat.src_port == transfer_port_q);
    a_transfer_word_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat.valid && !beat.beat.hdr && beat.beat.eop |->
        expect_known && ((transfer_words_q + 1'b1 == expect_words) ||
        (expect_empty_end && (transfer_words_q + WORD_CNT_W'(2) == expect_words))));
    a_transfer_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat.valid && !beat.beat.hdr && expect_known &&
        transfer_words_q + 1'b1 == expect_words |-> beat.beat.eop);

    // Order per ingress and class
    a_header_known :
    assert property (@(posedge clk) disable iff (!rst_n) beat.valid && beat.beat.hdr |-> found);
    a_order_per_class :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat.valid && beat.beat.hdr && found && last_valid_q[source][found_class] |->
        distance != '0 && !distance[SEQ_W-1]);

    // Raised prefill. Each copy written into a line egress FIFO carries the
    // threshold that a rise of its egress asks of it, or zero. A fast-path
    // /S/ can leave before its header is in, and its header then takes no
    // entry, as in the framer.
    if (egress < NUM_PORTS) begin : g_raised
      logic fifo_header;
      logic port_off;
      logic start_any;
      logic stored_start;
      logic stored_ready_seen;
      logic [OCC_W-1:0] occupancy;
      logic [STREAM_W-1:0] header_stream;
      logic [WORD_CNT_W-1:0] header_raised;
      logic [WORD_CNT_W-1:0] copy_raised_q[COPIES];
      logic [COPY_W-1:0] copy_head_q;
      logic [COPY_W-1:0] copy_tail_q;
      logic [COPY_W:0] copy_count_q;
      logic [1:0] starts_ahead_q;
      logic copy_push;
      logic copy_pop;
      logic start_ahead;
      logic header_behind;

      assign fifo_header = g_egress[egress].u_egress.fifo_write && beat.beat.hdr;
      assign port_off = g_egress[egress].u_egress.port_off;
      assign start_any = g_egress[egress].u_egress.u_framer.start_any;
      assign stored_start = start_any && !g_egress[egress].u_egress.u_framer.armed_start;
      assign stored_ready_seen = g_egress[egress].u_egress.fifo_eop_held ||
          !g_egress[egress].u_egress.editor_in_body;
      assign occupancy = g_egress[egress].u_egress.u_fifo.occupancy_q;

      assign header_stream = source_stream_q[source_index][0];
      assign header_raised = (found && stream_slow_q[source][header_stream]) ? raised_words(
          frame_mtu_words_q[source][found_slot],
          frame_fast_q[source][found_slot] || stream_ingress_fast_q[source][header_stream]
      ) : '0;

      // A start that finds no copy and a header that pairs with such a start
      // in the same cycle leave the queue alone
      assign copy_pop = start_any && (copy_count_q != '0);
      assign start_ahead = start_any && (copy_count_q == '0) &&
          !(fifo_header && (starts_ahead_q == '0));
      assign header_behind = fifo_header && (starts_ahead_q != '0);
      assign copy_push = fifo_header && (starts_ahead_q == '0) &&
          !(start_any && (copy_count_q == '0));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          copy_head_q <= '0;
          copy_tail_q <= '0;
          copy_count_q <= '0;
          starts_ahead_q <= '0;
        end else if (port_off) begin
          copy_head_q <= '0;
          copy_tail_q <= '0;
          copy_count_q <= '0;
          starts_ahead_q <= '0;
        end else begin
          if (copy_push) begin
            copy_raised_q[copy_tail_q] <= header_raised;
            copy_tail_q <= copy_tail_q + 1'b1;
          end
          if (copy_pop) begin
            copy_head_q <= copy_head_q + 1'b1;
          end
          copy_count_q   <= copy_count_q + (COPY_W + 1)'(copy_push) - (COPY_W + 1)'(copy_pop);
          starts_ahead_q <= starts_ahead_q + 2'(start_ahead) - 2'(header_behind);
        end
      end

      a_copies_tracked :
      assert property (@(posedge clk) disable iff (!rst_n || port_off)
          !(copy_push && !copy_pop && copy_count_q == (COPY_W + 1)'(COPIES)) &&
          !(start_ahead && !header_behind && starts_ahead_q == '1));

      // A copy whose read began at 10G and that starts at 25G holds its
      // raised prefill or its end
      a_stored_start_raised :
      assert property (@(posedge clk) disable iff (!rst_n || port_off)
          stored_start && (copy_count_q != '0) && (copy_raised_q[copy_head_q] != '0) &&
          fast_now[egress] |->
          stored_ready_seen || (32'(occupancy) >= 32'(copy_raised_q[copy_head_q])));
    end
  end

  // A record is written over only once no copy reads it
  for (genvar port = 0; port < NUM_XPORTS; port++) begin : g_record
    logic record_read;

    always_comb begin
      record_read = 1'b0;
      for (int egress = 0; egress < NUM_XPORTS; egress++) begin
        if ((record_busy[egress] && record_busy_port[egress] == PORT_W'(port) &&
             record_busy_slot[egress] == header_slot[port]) ||
            (record_found[egress] && record_found_port[egress] == PORT_W'(port) &&
             record_found_slot[egress] == header_slot[port])) begin
          record_read = 1'b1;
        end
      end
    end

    a_record_free :
    assert property (@(posedge clk) disable iff (!rst_n) header_now[port] |-> !record_read);
  end

endmodule

bind tg_switch tg_transfer_chk u_transfer_chk (
    .clk(clk),
    .rst_n(core_rst_n),
    .port_cfg(port_cfg),
    .ibm_rx_cfg(ibm_rx_cfg),
    .ibm_rx_valid(ibm_rx_valid),
    .ibm_rx_beat(ibm_rx_beat),
    .ibm_fwd(ibm_fwd),
    .arb_ibm_grant(arb_ibm_grant),
    .ibm_arb_release(ibm_arb_release),
    .ibm_xbar_beat(ibm_xbar_beat),
    .xbar_egress_beat(xbar_egress_beat)
);
