// Transmit MAC framer of one port. Payload words from the editor run through
// the CRC and wait in a short queue, or go straight to the output register
// when the queue is empty in mid-frame. A frame starts in lane 0 or lane 8 at
// a gap set by the deficit idle count, and cut frames start in lane 8 at their
// launch cycle, before their data is here. While a frame is open an empty
// output register holds an /E/ /T/ word, so a late word ends the frame as bad
// instead of sending idles inside it. A frame is counted once the strobe takes
// its /T/, so a stop that cuts it short counts it as stomped instead.
module tg_framer
  import tg_pkg::*;
  import tg_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic framer_flush,
    input logic [CYCLE_W-1:0] cycle_now,
    // The source port comes with the header, so the notice's copy is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input tg_launch_t launch,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic desc_valid,
    input tg_frame_desc_t desc,
    output logic desc_ready,

    input logic payload_valid,
    input tg_beat_t payload,
    // A word offered only for the strobe that takes /S/, never queued
    input logic payload_offer,
    output logic payload_ready,

    input logic stored_ready,
    input logic stored_lane8_ready,
    // Some committed speed of the last three cycles is 25G
    input logic speed_fast_recent,
    output logic hold_full,
    output logic speed_hold_valid,
    output logic [PORT_W-1:0] speed_hold_port,

    input logic pcs_tx_strobe,
    output tg_xgmii_t pcs_tx_word,

    output tg_tx_evt_t tx_stat_evt,
    output logic framer_idle
);

  // Deep enough for the editor to bring the next frame's first word before
  // the current frame ends, so the deficit idle count can start it early
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned HALF = LANES / 2;
  localparam int unsigned SPAN = 2 * LANES;
  // A launch notice or header can precede its launch cycle by this much
  localparam int unsigned EARLY_WINDOW = 32;
  localparam logic [GAP_W-1:0] GAP_SATURATE = '1;
  localparam int unsigned MIN_GAP_BASE = GAP_TARGET - DIC_MAX;

  typedef logic [8:0] tg_lane_t;
  localparam tg_lane_t LANE_IDLE = {1'b1, XGMII_IDLE};
  localparam tg_lane_t LANE_TERM = {1'b1, XGMII_TERM};
  localparam tg_lane_t LANE_ERROR = {1'b1, XGMII_ERROR};

  typedef struct packed {
    tg_beat_t beat;
    logic [31:0] fcs;
  } tg_framer_entry_t;

  // Payload queue and CRC
  tg_framer_entry_t queue_q[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] queue_count_q;
  logic [31:0] crc_q;
  logic [31:0] crc_start;
  logic [31:0] crc_next;
  logic queue_push;
  logic payload_offered;
  logic payload_take;
  logic bypass;
  logic consume_data;
  // Header and start flags are not needed once a frame is open
  /* verilator lint_off UNUSEDSIGNAL */
  tg_beat_t data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] data_fcs;
  logic queue_pop;
  logic [QUEUE_W-1:0] queue_after_pop;
  tg_framer_entry_t head;
  logic head_valid;
  logic second_sop;

  // Frame and gap state
  logic in_frame_q;
  logic aborting_q;
  logic phase8_q;
  logic [HALF-1:0][7:0] hold_q;
  logic tail_valid_q;
  logic [LANES-1:0] tail_ctrl_q;
  logic [LANES-1:0][7:0] tail_data_q;
  logic [3:0] tail_term_q;
  logic [GAP_W-1:0] gap_q;
  logic [DIC_W-1:0] dic_q;
  logic [LEN_W-1:0] frame_length_q;
  logic frame_cut_q;

  // Launch state
  logic armed_q;
  logic [CYCLE_W-1:0] armed_sof_q;
  tg_speed_e armed_speed_q;
  logic [PORT_W-1:0] armed_port_q;
  logic armed_raised_q;
  logic hold_full_q;
  logic desc_valid_q;
  // A frame read from the buffer launches on the prefill rule, so its SOF
  // cycle and ingress speed are not read here
  // verilator lint_off UNUSEDSIGNAL
  tg_frame_desc_t desc_q;
  // verilator lint_on UNUSEDSIGNAL
  logic skip_desc_q;

  // Output register
  tg_xgmii_t out_word_q;
  logic out_full_q;
  logic out_open_q;
  logic wire_open_q;
  logic wire_open_next;
  logic out_term_q;
  logic out_start_q;

  // Frame counts wait for the strobe that takes /T/
  tg_tx_evt_t stat_pending_q;
  tg_tx_evt_t stop_cut_q;
  logic flush_q;
  logic term_taken;
  logic stop_cut;

  logic load_ok;
  logic idle_taken;
  logic abort_now;
  logic [GAP_W-1:0] gap_now;
  logic [GAP_W+1:0] min_gap;

  function automatic logic launch_due(input logic [CYCLE_W-1:0] sof_cycle, input tg_speed_e speed,
                                      input logic [CYCLE_W-1:0] cycle);
    logic [CYCLE_W-1:0] wait_cycles;
    // Load one cycle ahead so the first strobe at or after the launch cycle takes /S/
    wait_cycles = sof_cycle + CYCLE_W'((speed == SPEED_25G) ? L_LAUNCH_25G - 1 : L_LAUNCH_10G - 1) -
        cycle;
    return !((wait_cycles != '0) && (wait_cycles <= CYCLE_W'(EARLY_WINDOW)));
  endfunction

  // Queue
  assign head = queue_q[0];
  assign head_valid = (queue_count_q != '0);
  assign second_sop = (queue_count_q >= QUEUE_W'(2)) && queue_q[1].beat.sop;
  assign payload_ready = (queue_count_q < QUEUE_W'(QUEUE_DEPTH));
  assign payload_offered = payload_valid && payload_ready;
  assign payload_take = payload_offered && (!payload_offer || (bypass && consume_data));
  assign queue_push = payload_take && !(bypass && consume_data);
  assign queue_after_pop = queue_count_q - QUEUE_W'(queue_pop);

  assign crc_start = payload.sop ? 32'hFFFF_FFFF : crc_q;

  tg_crc32_16 u_crc (
      .crc_in(crc_start),
      .crc_data(payload.data),
      .crc_nbytes(payload.nbytes),
      .crc_out(crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      crc_q <= '1;
    end else if (framer_flush) begin
      queue_count_q <= '0;
      crc_q <= '1;
    end else begin
      queue_count_q <= queue_after_pop + QUEUE_W'(queue_push);
      if (payload_take) begin
        crc_q <= crc_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (queue_push && (QUEUE_W'(slot) == queue_after_pop)) begin
        queue_q[slot].beat <= payload;
        queue_q[slot].fcs  <= ~crc_next;
      end else if (queue_pop && (slot < QUEUE_DEPTH - 1)) begin
        queue_q[slot] <= queue_q[slot+1];
      end
    end
  end

  // Launch requests
  logic armed_due;
  logic start_lane0_request;
  logic start_request_now;
  logic start_request_after;

  // A 10G copy whose egress was committed to 25G since the cycle before its
  // grant would be drained faster than the bypass feeds it. It is held to the
  // buffered rule instead, with a threshold that covers any frame.
  logic armed_hold;
  logic armed_start;

  assign armed_due = armed_q && launch_due(armed_sof_q, armed_speed_q, cycle_now);
  assign armed_hold = armed_due && (armed_speed_q == SPEED_10G) &&
      (armed_raised_q || speed_fast_recent);
  assign armed_start = armed_due && !armed_hold;

  // Lane 0 needs the first eight payload bytes, so only frames from the buffer
  // use it
  assign start_lane0_request = desc_valid_q && !armed_q && stored_ready &&
      head_valid && head.beat.sop;

  // Lane 8 requests
  always_comb begin
    start_request_now   = 1'b0;
    start_request_after = 1'b0;
    if (!aborting_q) begin
      if (armed_start) begin
        start_request_now   = 1'b1;
        start_request_after = 1'b1;
      end else if (desc_valid_q && !armed_q) begin
        // Only the bypass is sure to keep up with the line. A frame read from
        // the buffer, cut-through or not, can be slowed by the bypass and the
        // other streams of its ingress, so it waits for the prefill or its end.
        // A lane-8 start needs its first word only at the next load, so the
        // word may still be on its way in from the editor.
        start_request_now = stored_lane8_ready &&
            (head_valid ? head.beat.sop : (payload_offered && payload.sop));
        start_request_after = stored_lane8_ready &&
            (second_sop || (queue_count_q == QUEUE_W'(1) && payload_offered && payload.sop));
      end
    end
  end

  // Gap before lane 0
  assign load_ok = !out_full_q || pcs_tx_strobe;
  assign idle_taken = pcs_tx_strobe && !out_full_q;
  assign abort_now = idle_taken && in_frame_q;
  assign gap_now = (idle_taken && gap_q < GAP_SATURATE - GAP_W'(LANES)) ? gap_q + GAP_W'(LANES) :
      idle_taken ? GAP_SATURATE : gap_q;
  assign min_gap = (GAP_W + 2)'(MIN_GAP_BASE) + (GAP_W + 2)'(dic_q);

  // Two-word span
  logic build_phase8;
  tg_lane_t [HALF-1:0] build_hold;
  tg_lane_t [SPAN-1:0] span;
  logic [5:0] payload_offset;
  logic [5:0] term_position;
  logic [3:0][7:0] fcs_bytes;

  assign build_phase8 = in_frame_q ? phase8_q : 1'b1;
  // A word that finds the queue empty in mid-frame goes straight to the output
  // register, one cycle earlier. Cut-through frames at 10G need this for the
  // first word after /S/ and for the end word, whose error flag comes late.
  assign bypass = !head_valid && payload_valid && in_frame_q && (!payload_offer || out_start_q);
  assign data = bypass ? payload : head.beat;
  assign data_fcs = bypass ? ~crc_next : head.fcs;

  assign fcs_bytes = data.err ? ~data_fcs : data_fcs;
  assign payload_offset = build_phase8 ? 6'(HALF) : 6'd0;
  assign term_position = payload_offset + 6'(data.nbytes) + 6'(FCS_BYTES) + 6'(data.err);

  always_comb begin
    for (int lane = 0; lane < HALF; lane++) begin
      if (in_frame_q) begin
        build_hold[lane] = {1'b0, hold_q[lane]};
      end else if (lane == 0) begin
        build_hold[lane] = {1'b1, XGMII_START};
      end else if (lane == HALF - 1) begin
        build_hold[lane] = {1'b0, XGMII_SFD};
      end else begin
        build_hold[lane] = {1'b0, XGMII_PREAMBLE};
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < SPAN; lane++) begin
      logic [5:0] byte_index;
      logic [5:0] end_index;
      byte_index = 6'(lane) - payload_offset;
      end_index  = byte_index - 6'(data.nbytes);
      span[lane] = LANE_IDLE;
      if (build_phase8 && lane < HALF) begin
        span[lane] = build_hold[lane%HALF];
      end else if (byte_index < 6'(data.nbytes)) begin
        span[lane] = {1'b0, data.data[byte_index[3:0]*8+:8]};
      end else if (data.eop) begin
        if (end_index < 6'(FCS_BYTES)) begin
          span[lane] = {1'b0, fcs_bytes[end_index[1:0]]};
        end else if (end_index == 6'(FCS_BYTES) && data.err) begin
          span[lane] = LANE_ERROR;
        end else if (end_index == 6'(FCS_BYTES) + 6'(data.err)) begin
          span[lane] = LANE_TERM;
        end
      end
    end
  end

  // Next output word
  tg_lane_t [LANES-1:0] next_lanes;
  logic load_real;
  logic next_open;
  logic next_start;
  logic overlay;
  logic start_lane0;
  logic frame_ends;
  logic tail_set;
  logic tail_take;
  logic [5:0] word_term;
  logic word_has_term;
  logic [GAP_W+3:0] start_gap;
  logic [GAP_W+3:0] dic_sum;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      next_lanes[lane] = LANE_IDLE;
    end
    load_real = 1'b0;
    next_open = 1'b0;
    next_start = 1'b0;
    overlay = 1'b0;
    start_lane0 = 1'b0;
    consume_data = 1'b0;
    frame_ends = 1'b0;
    tail_set = 1'b0;
    tail_take = 1'b0;
    word_term = '0;
    word_has_term = 1'b0;
    start_gap = '0;

    if (load_ok && !abort_now) begin
      if (tail_valid_q) begin
        tail_take = 1'b1;
        load_real = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          next_lanes[lane] = {tail_ctrl_q[lane], tail_data_q[lane]};
        end
        word_has_term = 1'b1;
        word_term = 6'(tail_term_q);
        overlay = start_request_now;
      end else if (in_frame_q) begin
        if (head_valid || bypass) begin
          consume_data = 1'b1;
          load_real = 1'b1;
          next_lanes = span[LANES-1:0];
          next_open = 1'b1;
          if (data.eop) begin
            frame_ends = 1'b1;
            if (term_position < 6'(LANES)) begin
              word_has_term = 1'b1;
              word_term = term_position;
              next_open = 1'b0;
              overlay = start_request_after;
            end else begin
              tail_set = 1'b1;
            end
          end
        end
      end else if (!aborting_q) begin
        if (start_lane0_request && ({2'b00, gap_now} >= min_gap)) begin
          start_lane0 = 1'b1;
          consume_data = 1'b1;
          load_real = 1'b1;
          next_lanes = span[LANES-1:0];
          next_open = 1'b1;
          next_start = 1'b1;
          start_gap = (GAP_W + 4)'(gap_now);
          if (data.eop) begin
            frame_ends = 1'b1;
            if (term_position < 6'(LANES)) begin
              word_has_term = 1'b1;
              word_term = term_position;
              next_open = 1'b0;
            end else begin
              tail_set = 1'b1;
            end
          end
        end else if (start_request_now &&
                     ((GAP_W + 2)'(gap_now) + (GAP_W + 2)'(HALF) >= min_gap)) begin
          load_real  = 1'b1;
          next_open  = 1'b1;
          next_start = 1'b1;
          start_gap  = (GAP_W + 4)'(gap_now) + (GAP_W + 4)'(HALF);
          for (int lane = HALF; lane < LANES; lane++) begin
            next_lanes[lane] = build_hold_preamble(lane - HALF);
          end
        end
      end

      // A frame may start in lane 8 of the word that ends the one before
      if (overlay) begin
        if (word_term < 6'(HALF) && ((GAP_W + 2)'(6'(HALF) - word_term) >= min_gap)) begin
          start_gap  = (GAP_W + 4)'(6'(HALF) - word_term);
          next_open  = 1'b1;
          next_start = 1'b1;
          for (int lane = HALF; lane < LANES; lane++) begin
            next_lanes[lane] = build_hold_preamble(lane - HALF);
          end
        end else begin
          overlay = 1'b0;
        end
      end
    end
  end

  function automatic tg_lane_t build_hold_preamble(input int lane);
    if (lane == 0) begin
      return {1'b1, XGMII_START};
    end else if (lane == HALF - 1) begin
      return {1'b0, XGMII_SFD};
    end
    return {1'b0, XGMII_PREAMBLE};
  endfunction

  assign dic_sum   = (GAP_W + 4)'(dic_q) + (GAP_W + 4)'(GAP_TARGET);
  assign queue_pop = (consume_data && !bypass) || (aborting_q && head_valid);

  logic start_any;
  logic desc_take;
  assign start_any  = next_start;
  assign desc_ready = !desc_valid_q || skip_desc_q;
  assign desc_take  = desc_valid && desc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      aborting_q <= 1'b0;
      phase8_q <= 1'b0;
      tail_valid_q <= 1'b0;
      tail_term_q <= '0;
      gap_q <= GAP_SATURATE;
      dic_q <= '0;
      frame_length_q <= '0;
      frame_cut_q <= 1'b0;
      armed_q <= 1'b0;
      armed_sof_q <= '0;
      armed_speed_q <= SPEED_10G;
      armed_port_q <= '0;
      armed_raised_q <= 1'b0;
      hold_full_q <= 1'b0;
      speed_hold_valid <= 1'b0;
      desc_valid_q <= 1'b0;
      desc_q <= '0;
      skip_desc_q <= 1'b0;
      tx_stat_evt <= '0;
      stat_pending_q <= '0;
      stop_cut_q <= '0;
    end else if (framer_flush) begin
      in_frame_q <= 1'b0;
      aborting_q <= 1'b0;
      phase8_q <= 1'b0;
      tail_valid_q <= 1'b0;
      gap_q <= GAP_SATURATE;
      dic_q <= '0;
      frame_length_q <= '0;
      armed_q <= 1'b0;
      armed_raised_q <= 1'b0;
      hold_full_q <= 1'b0;
      speed_hold_valid <= 1'b0;
      desc_valid_q <= 1'b0;
      skip_desc_q <= 1'b0;

      // A frame whose /T/ leaves now is whole, and the one still open on the
      // wire is counted stomped in the next cycle
      tx_stat_evt <= (term_taken && stat_pending_q.valid) ? stat_pending_q :
          stop_cut_q.valid ? stop_cut_q : '0;
      stat_pending_q <= '0;
      stop_cut_q <= '0;
      if (stop_cut) begin
        stop_cut_q.valid <= 1'b1;
        stop_cut_q.cut <= (stat_pending_q.valid && !term_taken) ? stat_pending_q.cut : frame_cut_q;
        stop_cut_q.stomped <= 1'b1;
      end
    end else begin
      tx_stat_evt <= '0;
      speed_hold_valid <= 1'b0;
      stop_cut_q <= '0;

      // Launch notice and frame notice. The notice comes the cycle after the
      // grant, which took the speed map of the cycle before it, so the last
      // three committed speeds cover the egress from then on.
      if (launch.valid) begin
        armed_q <= 1'b1;
        armed_sof_q <= launch.sof_cycle;
        armed_speed_q <= launch.src_speed;
        armed_port_q <= launch.src_port;
        armed_raised_q <= speed_fast_recent;
      end else if (armed_q) begin
        armed_raised_q <= armed_raised_q || speed_fast_recent;
      end

      // Held copy: its header and words come as for a frame from the buffer
      if (armed_hold) begin
        armed_q <= 1'b0;
        hold_full_q <= 1'b1;
        speed_hold_valid <= 1'b1;
      end
      if (desc_take) begin
        if (skip_desc_q) begin
          skip_desc_q <= 1'b0;
        end else begin
          desc_valid_q <= 1'b1;
          desc_q <= desc;
        end
      end

      // Start of a frame
      if (start_any) begin
        hold_full_q <= 1'b0;
        in_frame_q <= !(start_lane0 && frame_ends);
        phase8_q <= start_lane0;
        frame_length_q <= '0;
        if (armed_start) begin
          armed_q <= 1'b0;
          frame_cut_q <= 1'b1;
          // The frame's own header may already be here, or arrive now or later
          if (desc_valid_q || (desc_take && !skip_desc_q)) begin
            desc_valid_q <= 1'b0;
          end else begin
            skip_desc_q <= 1'b1;
          end
        end else begin
          desc_valid_q <= 1'b0;
          frame_cut_q  <= desc_q.cut;
        end
        if (start_gap >= dic_sum) begin
          dic_q <= '0;
        end else begin
          dic_q <= DIC_W'(dic_sum - start_gap);
        end
      end else if (frame_ends) begin
        in_frame_q <= 1'b0;
      end

      if (consume_data && !frame_ends) begin
        frame_length_q <= (start_lane0 ? '0 : frame_length_q) + LEN_W'(data.nbytes);
      end

      if (term_taken) begin
        tx_stat_evt <= stat_pending_q;
        stat_pending_q.valid <= 1'b0;
      end
      if (frame_ends) begin
        stat_pending_q.valid <= 1'b1;
        stat_pending_q.len <= (start_lane0 ? '0 : frame_length_q) + LEN_W'(data.nbytes) +
            LEN_W'(FCS_BYTES);
        stat_pending_q.cut <= start_lane0 ? desc_q.cut : frame_cut_q;
        stat_pending_q.stomped <= data.err;
      end
      if (stop_cut_q.valid) begin
        tx_stat_evt <= stop_cut_q;
      end

      // Spill words
      if (tail_set) begin
        tail_valid_q <= 1'b1;
        tail_term_q  <= 4'(term_position - 6'(LANES));
      end else if (tail_take) begin
        tail_valid_q <= 1'b0;
      end

      // Gap since the last /T/, which may follow the /S/ of a short frame
      if (word_has_term && !overlay) begin
        gap_q <= GAP_W'(6'(LANES) - word_term);
      end else if (next_start) begin
        gap_q <= '0;
      end else if (idle_taken && !in_frame_q) begin
        gap_q <= gap_now;
      end

      // A strobe took the /E/ /T/ word of a frame whose data was late
      if (abort_now) begin
        in_frame_q <= 1'b0;
        aborting_q <= 1'b1;
        gap_q <= GAP_W'(LANES - 1);
        tx_stat_evt.valid <= 1'b1;
        tx_stat_evt.len <= frame_length_q;
        tx_stat_evt.cut <= frame_cut_q;
        tx_stat_evt.stomped <= 1'b1;
      end else if (aborting_q && head_valid && head.beat.eop) begin
        aborting_q <= 1'b0;
      end
    end
  end

  // Held bytes and the spilled word
  always_ff @(posedge clk) begin
    if (consume_data && !frame_ends) begin
      hold_q <= data.data[DATA_W-1-:HALF*8];
    end
    if (tail_set) begin
      for (int lane = 0; lane < LANES; lane++) begin
        tail_ctrl_q[lane] <= span[LANES+lane][8];
        tail_data_q[lane] <= span[LANES+lane][7:0];
      end
    end
  end

  // Output register
  assign wire_open_next = pcs_tx_strobe ? (out_full_q && out_open_q) : wire_open_q;
  assign term_taken = pcs_tx_strobe && out_full_q && out_term_q;
  assign stop_cut = framer_flush && !flush_q && wire_open_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_word_q  <= {DATA_W'({LANES{XGMII_IDLE}}), {LANES{1'b1}}};
      out_full_q  <= 1'b0;
      out_open_q  <= 1'b0;
      out_term_q  <= 1'b0;
      out_start_q <= 1'b0;
      wire_open_q <= 1'b0;
      flush_q     <= 1'b0;
    end else if (framer_flush) begin
      // Close a frame already on the wire with an error
      out_full_q  <= wire_open_next;
      out_open_q  <= 1'b0;
      out_term_q  <= 1'b0;
      out_start_q <= 1'b0;
      wire_open_q <= wire_open_next;
      flush_q     <= 1'b1;
      out_word_q  <= wire_open_next ? error_word() : {DATA_W'({LANES{XGMII_IDLE}}), {LANES{1'b1}}};
    end else begin
      wire_open_q <= wire_open_next;
      flush_q     <= 1'b0;
      if (load_ok) begin
        out_full_q  <= load_real;
        out_open_q  <= next_open;
        out_term_q  <= load_real && word_has_term;
        out_start_q <= load_real && next_start;
        if (load_real) begin
          for (int lane = 0; lane < LANES; lane++) begin
            out_word_q.data[lane*8+:8] <= next_lanes[lane][7:0];
            out_word_q.ctrl[lane] <= next_lanes[lane][8];
          end
        end else if (in_frame_q && !abort_now) begin
          out_word_q <= error_word();
        end else begin
          out_word_q <= {DATA_W'({LANES{XGMII_IDLE}}), {LANES{1'b1}}};
        end
      end
    end
  end

  function automatic tg_xgmii_t error_word();
    tg_xgmii_t word;
    word.data = {LANES{XGMII_IDLE}};
    word.ctrl = '1;
    word.data[7:0] = XGMII_ERROR;
    word.data[15:8] = XGMII_TERM;
    return word;
  endfunction

  assign pcs_tx_word = out_word_q;
  assign hold_full = hold_full_q;
  assign speed_hold_port = armed_port_q;
  assign framer_idle = !in_frame_q && !aborting_q && !tail_valid_q && !armed_q && !desc_valid_q &&
      !skip_desc_q && (queue_count_q == '0) && !out_full_q && (gap_q >= GAP_W'(HALF / 2));

endmodule
