// Egress editor, which turns the FIFO's header and data beats into the bytes
// the framer sends. We append every beat to a byte residue that keeps the last
// four bytes back, so the original FCS can be dropped at the end beat without
// looking ahead. A word leaves as soon as sixteen bytes are known to be frame
// bytes. After the end beat, pad bytes and the trailer are appended from the
// same residue until it is empty. Words wait one cycle in an output register,
// where the new correctionField and checksum bytes are laid over the old ones,
// so that the framer's CRC starts from a register.
module tg_editor
  import tg_pkg::*;
  import tg_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic editor_flush,
    input tg_tx_set_t [TX_SET_LEAD:0] tx_history,
    input logic start_waiting,
    input logic start_gap,
    input logic start_taken,
    input logic start_lane8,
    input tg_speed_e port_speed,
    input logic [31:0] tx_comp,
    input logic [FR_W-1:0] fr_now,
    input logic [FR_W-1:0] fr_ahead,

    input tg_egress_entry_t fifo_head,
    input logic fifo_head_valid,
    output logic fifo_pop,

    output logic desc_valid,
    output tg_frame_desc_t desc,
    input logic desc_ready,

    output logic payload_valid,
    output tg_beat_t payload,
    output logic payload_offer,
    input logic payload_ready,

    output logic editor_idle,
    output logic editor_in_body,
    output logic editor_launch_ok,
    output logic editor_lane0_ok,
    output logic editor_lane8_ok,
    output logic [WORD_CNT_W-1:0] editor_prefill_words
);

  localparam int unsigned RESIDUE_BYTES = LANES + FCS_BYTES;
  localparam int unsigned MERGE_BYTES = RESIDUE_BYTES + LANES;
  localparam int unsigned COUNT_W = $clog2(MERGE_BYTES + 1);
  localparam int unsigned TAIL_W = 7;
  localparam logic [15:0] TPID_VLAN = 16'h8100;
  localparam int unsigned VLAN_TAG_OFFSET = 12;
  localparam int unsigned DEVICE_ID_BYTE = 10;

  typedef enum logic [1:0] {
    EDIT_IDLE,
    EDIT_BODY,
    EDIT_END,
    EDIT_TAIL
  } tg_edit_state_e;

  tg_edit_state_e state_q;
  tg_edit_state_e state_next;

  // Unsent byte residue
  logic [RESIDUE_BYTES-1:0][7:0] residue_q;
  logic [COUNT_W-1:0] residue_count_q;
  logic [RESIDUE_BYTES-1:0][7:0] residue_next;
  logic [COUNT_W-1:0] residue_count_next;

  // Frame context
  logic first_beat_q;
  logic sop_pending_q;
  logic untag_q;
  logic untagged_q;
  logic err_q;
  logic [TRAILER_BYTES-1:0][7:0] trailer_bytes_q;
  logic [TRAILER_BYTES-1:0][7:0] trailer_end;
  logic [LEN_W-1:0] sent_q;
  logic [TAIL_W-1:0] tail_length_q;
  logic [TAIL_W-1:0] tail_offset_q;
  logic [TAIL_W-1:0] pad_length_q;
  logic [WORD_CNT_W-1:0] prefill_words_q;

  // Chunk appended this cycle
  logic [LANES-1:0][7:0] chunk;
  logic [COUNT_W-1:0] chunk_count;
  logic [MERGE_BYTES-1:0][7:0] merged;
  logic [COUNT_W-1:0] merged_count;

  logic head_is_header;
  logic head_is_data;
  logic strip_tag;
  logic [COUNT_W-1:0] strip_count;
  logic [COUNT_W-1:0] end_count;
  logic [LEN_W-1:0] body_length;
  logic [TAIL_W-1:0] trailer_length;
  logic [TAIL_W-1:0] pad_length;
  logic [TAIL_W-1:0] tail_length;
  logic [TAIL_W-1:0] tail_remaining;
  logic tail_last;

  // Frame end
  logic end_active;
  logic end_word;
  logic end_release;
  logic end_in_word;
  logic end_fill;
  logic [COUNT_W-1:0] end_residue_next;
  logic set_known_early;
  logic end_word_late;

  // Transmit set of the frame, fixed at the strobe that takes its /S/
  logic start_seen;
  logic start_own;
  logic start_open;
  logic pattern_unsure;
  tg_trailer_e trailer_mode;
  logic [7:0] frame_device_id;
  logic frame_ptp_on;
  logic lead_ptp_on;
  logic ptp_may;
  logic ptp_off_early;
  logic ptp_on_early;

  logic emit;
  logic tail_header;
  logic frame_open;
  logic [TAIL_W-1:0] end_tail_taken;
  logic emit_eop;
  logic [NBYTES_W-1:0] emit_nbytes;
  logic step;
  tg_hdr_t head_hdr;
  logic [TRAILER_BYTES-1:0][7:0] head_trailer;
  // The editor reads only the PTP results and offsets of the parse
  /* verilator lint_off UNUSEDSIGNAL */
  tg_egress_parse_t parse;
  /* verilator lint_on UNUSEDSIGNAL */

  // One-step correction
  logic [2:0] beat_count_q;
  logic captured_q;
  logic capture;
  logic cancel_q;
  logic short_after;
  logic patch_live;
  logic patch_frame;
  logic correction_ready;
  logic checksum_ready;
  logic patch_ready;
  logic emit_overlap;
  logic stage_ptp_known;
  logic stage_ptp_on;
  logic overlap_correction;
  logic overlap_checksum;

  // Where a word takes the new correctionField and checksum bytes
  typedef struct packed {
    logic overlap_correction;
    logic overlap_checksum;
    logic [LANES-1:0] correction_hit;
    logic [LANES-1:0][2:0] correction_byte;
    logic [LANES-1:0] checksum_hit;
    logic [LANES-1:0] checksum_byte;
  } tg_patch_lanes_t;

  tg_patch_lanes_t front_patch;

  // First words of a short runt, offered for the next strobe
  logic offer_mode;
  logic offer_refresh;
  logic offer_taken;
  logic [TAIL_W:0] offer_total;
  tg_beat_t offer_second;
  tg_edit_state_e offer_state;
  logic stage_offer_q;
  // The frame of the end word in the output register has already been closed
  logic stage_closed_q;
  tg_beat_t stage_next_q;
  logic stage_next_valid_q;
  tg_edit_state_e offer_state_q;
  logic [TAIL_W-1:0] offer_tail_length_q;
  logic [TAIL_W-1:0] offer_pad_length_q;
  logic [TAIL_W-1:0] offer_tail_offset_q;
  logic [7:0] offer_device_id_q;

  // Output register
  logic stage_valid_q;
  tg_beat_t stage_beat_q;
  tg_patch_lanes_t stage_patch_q;
  logic stage_live;
  logic stage_take;
  logic stage_ready;
  tg_beat_t front_beat;
  logic [OFFSET_W-1:0] correction_last;
  logic [LEN_W-1:0] correction_out;
  logic [LEN_W-1:0] checksum_out;
  logic [63:0] old_correction;
  logic [15:0] old_checksum;
  logic [63:0] new_correction;
  logic [15:0] new_checksum;

  assign head_is_header = fifo_head_valid && fifo_head.beat.hdr;
  assign head_is_data = fifo_head_valid && !fifo_head.beat.hdr;
  assign head_hdr = tg_hdr_t'(fifo_head.beat.data);

  // Tag removal on first beat
  assign strip_tag = first_beat_q && untag_q && !fifo_head.beat.eop &&
      ({fifo_head.beat.data[VLAN_TAG_OFFSET*8+:8], fifo_head.beat.data[VLAN_TAG_OFFSET*8+8+:8]}
       == TPID_VLAN);

  // Trailer bytes, most significant first
  always_comb begin
    for (int index = 0; index < 4; index++) begin
      head_trailer[index]   = head_hdr.tod_sec[31-index*8-:8];
      head_trailer[4+index] = head_hdr.tod_ns[31-index*8-:8];
    end
    head_trailer[8] = head_hdr.tod_frac[15:8];
    head_trailer[9] = head_hdr.tod_frac[7:0];
    head_trailer[DEVICE_ID_BYTE] = 8'h00;
    head_trailer[11] = 8'(fifo_head.src_port);
  end

  assign trailer_length = (trailer_mode == TRAILER_OFF) ? '0 : TAIL_W'(TRAILER_BYTES);
  assign tail_remaining = tail_length_q - tail_offset_q;
  assign tail_last = (tail_remaining <= TAIL_W'(LANES));

  // Pad and trailer bytes
  function automatic logic [7:0] tail_byte(input logic [TAIL_W-1:0] position,
                                           input logic [TAIL_W-1:0] pad,
                                           input logic [TRAILER_BYTES-1:0][7:0] trailer);
    logic [TAIL_W-1:0] trailer_index;
    logic [LANES-1:0][7:0] trailer_padded;
    trailer_index  = position - pad;
    trailer_padded = {{(LANES - TRAILER_BYTES) {8'h00}}, trailer};
    if (position < pad || trailer_index >= TAIL_W'(TRAILER_BYTES)) begin
      return 8'h00;
    end
    return trailer_padded[trailer_index[3:0]];
  endfunction

  // DEVICE_ID goes in at the frame's end with the rest of its transmit set
  always_comb begin
    trailer_end = trailer_bytes_q;
    trailer_end[DEVICE_ID_BYTE] = frame_device_id;
  end

  // Chunk of body or tail bytes
  always_comb begin
    chunk = fifo_head.beat.data;
    chunk_count = COUNT_W'(fifo_head.beat.nbytes);
    if (state_q == EDIT_TAIL) begin
      for (int index = 0; index < LANES; index++) begin
        chunk[index] = tail_byte(tail_offset_q + TAIL_W'(index), pad_length_q, trailer_bytes_q);
      end
      chunk_count = tail_last ? COUNT_W'(tail_remaining) : COUNT_W'(LANES);
    end else if (state_q == EDIT_END) begin
      chunk_count = '0;
    end else if (strip_tag) begin
      chunk_count = COUNT_W'(VLAN_TAG_OFFSET);
    end
  end

  // Append chunk to residue
  always_comb begin
    for (int index = 0; index < MERGE_BYTES; index++) begin
      logic [COUNT_W-1:0] chunk_index;
      chunk_index = COUNT_W'(index) - residue_count_q;
      if (COUNT_W'(index) < residue_count_q) begin
        merged[index] = (index < RESIDUE_BYTES) ? residue_q[index] : 8'h00;
      end else if (chunk_index < COUNT_W'(LANES)) begin
        merged[index] = chunk[chunk_index[3:0]];
      end else begin
        merged[index] = 8'h00;
      end
    end
  end

  assign merged_count = residue_count_q + chunk_count;

  // FCS drop and pad size
  assign strip_count = (trailer_mode == TRAILER_APPEND) ? '0 :
      (merged_count < COUNT_W'(FCS_BYTES)) ? merged_count : COUNT_W'(FCS_BYTES);
  assign end_count = merged_count - strip_count;
  assign body_length = sent_q + LEN_W'(end_count);
  always_comb begin
    pad_length = '0;
    if (untagged_q && (body_length + LEN_W'(trailer_length) < LEN_W'(PAD_LENGTH))) begin
      pad_length = TAIL_W'(LEN_W'(PAD_LENGTH) - body_length - LEN_W'(trailer_length));
    end
  end
  assign tail_length = pad_length + trailer_length;

  // End word and what stays for the tail
  always_comb begin
    end_in_word = (COUNT_W'(tail_length) + end_count <= COUNT_W'(LANES));
    end_fill = !end_in_word && (end_count < COUNT_W'(LANES));
    if (end_in_word || end_fill) begin
      end_residue_next = '0;
    end else begin
      end_residue_next = end_count - COUNT_W'(LANES);
    end
  end

  // A frame whose /S/ waits to leave ends as soon as its set is sure, at the
  // latest in the cycle of its /S/ strobe, which is in time for the framer
  // once a word of it has gone ahead. A runt with no word gone ahead offers
  // its first words instead (see below).
  assign end_release = start_seen || ((sent_q != '0) && (set_known_early || start_own));
  assign end_active = ((state_q == EDIT_BODY) && head_is_data && fifo_head.beat.eop &&
                       (start_seen || set_known_early)) ||
      ((state_q == EDIT_END) && end_release);
  assign end_word = ((state_q == EDIT_BODY) && head_is_data && fifo_head.beat.eop &&
                     (start_seen || set_known_early)) || (state_q == EDIT_END);

  // Step decision
  always_comb begin
    emit = 1'b0;
    emit_eop = 1'b0;
    emit_nbytes = NBYTES_W'(LANES);
    residue_count_next = residue_count_q;
    state_next = state_q;
    step = 1'b0;
    fifo_pop = 1'b0;
    desc_valid = 1'b0;
    tail_header = 1'b0;

    unique case (state_q)
      EDIT_IDLE: begin
        // The next frame waits until the last word of this one has left,
        // because that word is patched from this frame's state
        if (head_is_header && stage_ready) begin
          desc_valid = 1'b1;
          step = desc_ready;
          fifo_pop = desc_ready;
          state_next = EDIT_BODY;
        end else if (head_is_data) begin
          // Stray beat after soft reset
          step = 1'b1;
          fifo_pop = 1'b1;
        end
      end

      EDIT_BODY: begin
        if (head_is_data) begin
          if (fifo_head.beat.eop && !start_seen && !set_known_early) begin
            // The end waits for the frame's transmit set. A word of frame
            // bytes goes ahead, but never the last one, so the end word is
            // not left empty.
            emit = (merged_count > COUNT_W'(RESIDUE_BYTES));
            residue_count_next = emit ? merged_count - COUNT_W'(LANES) : merged_count;
            state_next = EDIT_END;
          end else if (fifo_head.beat.eop) begin
            // The first tail bytes fill the end word, so a padded frame ends
            // in the cycle of its end beat
            emit = 1'b1;
            emit_eop = end_in_word;
            if (end_in_word) begin
              emit_nbytes = NBYTES_W'(COUNT_W'(tail_length) + end_count);
            end
            residue_count_next = end_residue_next;
            state_next = end_in_word ? EDIT_IDLE : EDIT_TAIL;
          end else begin
            // Four bytes stay back in case they turn out to be the FCS
            emit = (merged_count >= COUNT_W'(RESIDUE_BYTES));
            residue_count_next = emit ? merged_count - COUNT_W'(LANES) : merged_count;
          end
          step = !emit || stage_ready;
          fifo_pop = step;
        end
      end

      EDIT_END: begin
        // The end word is formed in every cycle, for an offer too
        emit_eop = end_in_word;
        if (end_in_word) begin
          emit_nbytes = NBYTES_W'(COUNT_W'(tail_length) + end_count);
        end
        if (end_release) begin
          emit = 1'b1;
          residue_count_next = end_residue_next;
          state_next = end_in_word ? EDIT_IDLE : EDIT_TAIL;
          step = stage_ready;
        end
      end

      EDIT_TAIL: begin
        emit = 1'b1;
        if (tail_last && merged_count <= COUNT_W'(LANES)) begin
          emit_eop = 1'b1;
          emit_nbytes = NBYTES_W'(merged_count);
          state_next = EDIT_IDLE;
          // The next header goes with the last tail word, which never holds
          // PTP fields, so a message behind a frame with a tail reaches its
          // old values a cycle sooner
          if (head_is_header && stage_ready) begin
            desc_valid = 1'b1;
            tail_header = desc_ready;
            fifo_pop = desc_ready;
            state_next = desc_ready ? EDIT_BODY : EDIT_IDLE;
          end
        end
        residue_count_next = emit_eop ? '0 : merged_count - COUNT_W'(LANES);
        step = stage_ready;
      end

      default: begin
        state_next = EDIT_IDLE;
      end
    endcase

    if (!step) begin
      state_next = state_q;
      residue_count_next = residue_count_q;
    end
  end

  assign frame_open = step && head_is_header && ((state_q == EDIT_IDLE) || tail_header);

  always_comb begin
    for (int index = 0; index < RESIDUE_BYTES; index++) begin
      residue_next[index] = emit ? merged[index+LANES] : merged[index];
    end
  end

  always_comb begin
    front_beat = '0;
    front_beat.sop = sop_pending_q;
    front_beat.eop = emit_eop;
    front_beat.err = emit_eop && ((state_q == EDIT_BODY) ? fifo_head.beat.err : err_q);
    front_beat.nbytes = emit_nbytes;
    front_beat.data = merged[LANES-1:0];
    if (end_word) begin
      for (int index = 0; index < LANES; index++) begin
        if (COUNT_W'(index) >= end_count) begin
          front_beat.data[index*8+:8] =
              tail_byte(TAIL_W'(COUNT_W'(index) - end_count), pad_length, trailer_end);
        end
      end
    end
  end

  // Lanes that take a new correctionField or checksum byte
  always_comb begin
    logic [LEN_W-1:0] word_end;
    word_end = sent_q + LEN_W'(LANES);
    // A frame that ends before its correctionField is complete is left alone,
    // so its end word cannot wait for a sum that never starts
    front_patch.overlap_correction = patch_frame && (patch_live || capture) &&
        correction_out < word_end && correction_out + LEN_W'(8) > sent_q;
    front_patch.overlap_checksum = patch_frame && (patch_live || capture) && parse.ptp_over_udp &&
        checksum_out < word_end && checksum_out + LEN_W'(2) > sent_q;
    for (int index = 0; index < LANES; index++) begin
      logic [LEN_W-1:0] correction_index;
      logic [LEN_W-1:0] checksum_index;
      correction_index = sent_q + LEN_W'(index) - correction_out;
      checksum_index = sent_q + LEN_W'(index) - checksum_out;
      front_patch.correction_hit[index] = patch_frame && (patch_live || capture) &&
          correction_index < LEN_W'(8);
      front_patch.correction_byte[index] = correction_index[2:0];
      front_patch.checksum_hit[index] = patch_frame && (patch_live || capture) &&
          parse.ptp_over_udp && checksum_index < LEN_W'(2);
      front_patch.checksum_byte[index] = checksum_index[0];
    end
  end

  // Short runt offer. A runt whose end reaches us before any word of it has
  // gone ahead and before its /S/ strobe needs its first word in the framer
  // at that strobe, and the word depends on the set the strobe selects. So
  // in every cycle we offer the first word for the set of the next cycle's
  // strobe, and keep the second word of that set behind it. The framer takes
  // the offer only at the strobe that takes /S/, and we then move on by both
  // words at once.
  assign offer_mode = (state_q == EDIT_END) && (sent_q == '0) && start_open;
  assign offer_taken = offer_mode && stage_valid_q && stage_offer_q && start_own;
  assign offer_refresh = offer_mode && !start_own;
  assign offer_total = (TAIL_W + 1)'(tail_length) + (TAIL_W + 1)'(end_count);

  always_comb begin
    offer_second = '0;
    offer_second.eop = (offer_total <= (TAIL_W + 1)'(2 * LANES));
    offer_second.err = offer_second.eop && err_q;
    offer_second.nbytes = offer_second.eop ? NBYTES_W'(offer_total - (TAIL_W + 1)'(LANES)) :
        NBYTES_W'(LANES);
    for (int index = 0; index < LANES; index++) begin
      if (COUNT_W'(LANES + index) < end_count) begin
        offer_second.data[index*8+:8] = merged[LANES+index];
      end else begin
        offer_second.data[index*8+:8] =
            tail_byte(TAIL_W'(COUNT_W'(LANES + index) - end_count), pad_length, trailer_end);
      end
    end
    if (end_in_word || offer_second.eop) begin
      offer_state = EDIT_IDLE;
    end else begin
      offer_state = EDIT_TAIL;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_refresh) begin
      stage_next_q <= offer_second;
      offer_state_q <= offer_state;
      offer_tail_length_q <= tail_length;
      offer_pad_length_q <= pad_length;
      offer_tail_offset_q <= TAIL_W'(COUNT_W'(2 * LANES) - end_count);
      offer_device_id_q <= frame_device_id;
    end
  end

  // Output register. An offer that was not taken is replaced.
  assign stage_ready = !stage_valid_q || stage_take || stage_offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_offer_q <= 1'b0;
      stage_next_valid_q <= 1'b0;
      stage_closed_q <= 1'b0;
    end else if (editor_flush) begin
      stage_valid_q <= 1'b0;
      stage_offer_q <= 1'b0;
      stage_next_valid_q <= 1'b0;
      stage_closed_q <= 1'b0;
    end else if (offer_taken) begin
      stage_valid_q  <= stage_next_valid_q;
      stage_offer_q  <= 1'b0;
      stage_closed_q <= 1'b0;
    end else if (offer_refresh) begin
      stage_valid_q <= 1'b1;
      stage_offer_q <= 1'b1;
      stage_next_valid_q <= !end_in_word;
      stage_closed_q <= 1'b0;
    end else if (stage_ready) begin
      stage_valid_q  <= emit;
      stage_offer_q  <= 1'b0;
      stage_closed_q <= tail_header;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_taken) begin
      stage_beat_q  <= stage_next_q;
      stage_patch_q <= '0;
    end else if (offer_refresh || (stage_ready && emit)) begin
      stage_beat_q  <= front_beat;
      stage_patch_q <= front_patch;
    end
  end

  // A frame found too short after its word was taken leaves that word as it
  // was, as it would have if the word had come later
  assign stage_live = captured_q && !cancel_q;
  assign overlap_correction = stage_patch_q.overlap_correction && stage_live;
  assign overlap_checksum = stage_patch_q.overlap_checksum && stage_live;
  assign emit_overlap = overlap_correction || overlap_checksum;

  // A word that holds the fields waits until the frame's set is known, and
  // then for the fields only if the set has PTP correction on. The strobe
  // that takes /S/ takes the lead set, and the word must go in that very
  // cycle for a lane-0 start at 25G, so the strobe itself makes the set known.
  // At 25G a /S/ already loaded leaves in this cycle or the next, so the set
  // is known sooner once the two sets it may take agree, and either way the
  // lead set then gives the word its fields.
  assign stage_ptp_known = start_seen || start_own || ptp_off_early || ptp_on_early ||
      (set_known_early && !lead_ptp_on);
  assign stage_ptp_on = start_seen ? frame_ptp_on : lead_ptp_on;
  assign patch_ready = !emit_overlap || (stage_ptp_known && (!stage_ptp_on ||
      ((!overlap_correction || correction_ready) && (!overlap_checksum || checksum_ready))));

  assign payload_valid = stage_valid_q && patch_ready;
  assign payload_offer = stage_offer_q;
  assign stage_take = payload_valid && payload_ready && !stage_offer_q;

  always_comb begin
    payload = stage_beat_q;
    for (int index = 0; index < LANES; index++) begin
      if (stage_ptp_on && stage_live && stage_patch_q.correction_hit[index]) begin
        payload.data[index*8+:8] = new_correction[63-stage_patch_q.correction_byte[index]*8-:8];
      end
      if (stage_ptp_on && stage_live && stage_patch_q.checksum_hit[index]) begin
        payload.data[index*8+:8] =
            stage_patch_q.checksum_byte[index] ? new_checksum[7:0] : new_checksum[15:8];
      end
    end
  end

  assign end_tail_taken = end_fill ? TAIL_W'(COUNT_W'(LANES) - end_count) : '0;

  assign desc.cut = fifo_head.cut;
  assign desc.src_speed = fifo_head.src_speed;
  assign desc.sof_cycle = fifo_head.sof_cycle;

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EDIT_IDLE;
      residue_count_q <= '0;
      first_beat_q <= 1'b0;
      sop_pending_q <= 1'b0;
      beat_count_q <= '0;
      captured_q <= 1'b0;
      cancel_q <= 1'b0;
      untag_q <= 1'b0;
      untagged_q <= 1'b0;
      err_q <= 1'b0;
      prefill_words_q <= WORD_CNT_W'(EGRESS_PREFILL_WORDS);
      sent_q <= '0;
      tail_length_q <= '0;
      tail_offset_q <= '0;
      pad_length_q <= '0;
    end else if (editor_flush) begin
      state_q <= EDIT_IDLE;
      residue_count_q <= '0;
      first_beat_q <= 1'b0;
      beat_count_q <= '0;
      captured_q <= 1'b0;
      cancel_q <= 1'b0;
      sop_pending_q <= 1'b0;
      untagged_q <= 1'b0;
      err_q <= 1'b0;
      sent_q <= '0;
      tail_length_q <= '0;
      tail_offset_q <= '0;
      pad_length_q <= '0;
    end else begin
      if (capture) begin
        captured_q <= 1'b1;
      end
      if (short_after) begin
        cancel_q <= 1'b1;
      end
      if (offer_taken) begin
        state_q <= offer_state_q;
        residue_count_q <= '0;
        sop_pending_q <= 1'b0;
        sent_q <= LEN_W'(stage_next_valid_q ? 2 * LANES : LANES);
        tail_length_q <= offer_tail_length_q;
        pad_length_q <= offer_pad_length_q;
        tail_offset_q <= offer_tail_offset_q;
      end
      if (step) begin
        state_q <= state_next;
        residue_count_q <= residue_count_next;
        if (emit) begin
          sop_pending_q <= 1'b0;
          sent_q <= sent_q + LEN_W'(LANES);
        end

        if (end_active) begin
          tail_length_q <= tail_length;
          pad_length_q  <= pad_length;
          tail_offset_q <= end_tail_taken;
        end

        unique case (state_q)
          EDIT_BODY: begin
            first_beat_q <= 1'b0;
            if (beat_count_q < 3'(PARSE_BEATS)) begin
              beat_count_q <= beat_count_q + 1'b1;
            end
            if (strip_tag) begin
              untagged_q <= 1'b1;
            end
            if (fifo_head.beat.eop) begin
              err_q <= fifo_head.beat.err;
            end
          end
          EDIT_TAIL: begin
            tail_offset_q <= tail_offset_q + TAIL_W'(chunk_count);
          end
          default: begin
          end
        endcase

        // Per-frame settings taken here
        if (frame_open) begin
          first_beat_q <= 1'b1;
          sop_pending_q <= 1'b1;
          untag_q <= fifo_head.untag;
          beat_count_q <= '0;
          captured_q <= 1'b0;
          cancel_q <= 1'b0;
          untagged_q <= 1'b0;
          prefill_words_q <= fifo_head.prefill_words;
          sent_q <= '0;
        end
      end
    end
  end

  // Residue and trailer bytes carry no control meaning
  always_ff @(posedge clk) begin
    if (step) begin
      residue_q <= residue_next;
    end
    if (frame_open) begin
      trailer_bytes_q <= head_trailer;
    end
    if (step && end_active) begin
      trailer_bytes_q[DEVICE_ID_BYTE] <= frame_device_id;
    end
    if (offer_taken) begin
      trailer_bytes_q[DEVICE_ID_BYTE] <= offer_device_id_q;
    end
  end

  // Frame parse
  tg_egress_parse u_parse (
      .clk(clk),
      .rst_n(rst_n),
      .parse_flush(editor_flush),
      .parse_start(frame_open),
      .parse_beat_valid(step && state_q == EDIT_BODY && head_is_data),
      .parse_beat(fifo_head.beat),
      .parse(parse)
  );

  // We correct an event message whose correctionField ends by byte 63, if the
  // frame's set has PTP correction on. Its old values are captured and its
  // fields are held in the output register whatever the setting. Over
  // UDP the checksum must still be in the residue when the last correctionField
  // byte arrives. Every IPv4 header length that fits allows this, and the check
  // keeps an odd frame from waiting on itself.
  assign correction_last = parse.correction_offset + OFFSET_W'(7);
  assign patch_frame = parse.ptp_event && !correction_last[OFFSET_W-1] &&
      (!parse.ptp_over_udp || correction_last[3:0] >= 4'd5);
  assign correction_out = LEN_W'(parse.correction_offset) - (untagged_q ? LEN_W'(4) : '0);
  assign checksum_out = LEN_W'(parse.checksum_offset) - (untagged_q ? LEN_W'(4) : '0);

  // Old field values
  assign capture = patch_frame && !captured_q && state_q == EDIT_BODY && head_is_data &&
      (beat_count_q == correction_last[6:4]) && (!fifo_head.beat.eop ||
      (NBYTES_W'(correction_last[3:0]) + NBYTES_W'(FCS_BYTES) < fifo_head.beat.nbytes));

  function automatic logic [7:0] merged_byte(input logic [5:0] position,
                                             input logic [MERGE_BYTES-1:0][7:0] bytes);
    return (position < 6'(MERGE_BYTES)) ? bytes[position] : 8'h00;
  endfunction

  // The FCS may start in the next beat, which then shows whether the field was
  // whole. A frame that ends too soon is a runt and is left unchanged.
  assign short_after = patch_frame && captured_q && state_q == EDIT_BODY && head_is_data &&
      fifo_head.beat.eop && (beat_count_q == correction_last[6:4] + 3'd1) &&
      (correction_last[3:0] >= 4'd12) &&
      (fifo_head.beat.nbytes < NBYTES_W'(correction_last[3:0]) - NBYTES_W'(11));
  assign patch_live = captured_q && !cancel_q && !short_after;

  always_comb begin
    for (int index = 0; index < 8; index++) begin
      old_correction[63-index*8-:8] = merged_byte(
        6'(residue_count_q) + 6'(parse.correction_offset) + 6'(index) - {beat_count_q[1:0], 4'd0},
        merged
      );
    end
    for (int index = 0; index < 2; index++) begin
      old_checksum[15-index*8-:8] = merged_byte(
        6'(residue_count_q) + 6'(parse.checksum_offset) + 6'(index) - {beat_count_q[1:0], 4'd0},
        merged
      );
    end
  end

  tg_ptp_patch u_patch (
      .clk(clk),
      .rst_n(rst_n),
      .patch_flush(editor_flush),
      .frame_start(frame_open),
      .frame_fr(head_hdr.fr_stamp),
      .frame_end(((stage_take || offer_taken) && stage_beat_q.eop && !stage_closed_q) ||
                 (step && tail_header)),
      .start_taken(start_taken),
      .start_lane8(start_lane8),
      .port_speed(port_speed),
      .tx_comp(tx_comp),
      .aged_speed(tx_history[2].speed),
      .aged_comp(tx_history[2].tx_comp),
      .fr_now(fr_now),
      .fr_ahead(fr_ahead),
      .capture_valid(capture),
      .old_correction(old_correction),
      .old_checksum(old_checksum),
      .correction_ready(correction_ready),
      .checksum_ready(checksum_ready),
      .new_correction(new_correction),
      .new_checksum(new_checksum)
  );

  assign editor_idle = (state_q == EDIT_IDLE) && !fifo_head_valid && !stage_valid_q;
  assign editor_in_body = (state_q == EDIT_BODY);
  assign editor_prefill_words = prefill_words_q;

  // A frame that may need correction waits to start until its old values are
  // held, so the sum for its departure cycle is ready when its /S/ leaves.
  // Fast-path copies launch on their own cycle and are not held.
  assign editor_launch_ok = !ptp_may || (state_q != EDIT_BODY) || captured_q ||
      (parse.event_known && !patch_frame);

  // A message over UDP may start in lane 8 in the cycle its old values are
  // due. After a lane-8 /S/ its checksum and correctionField words are not
  // due before the late sum over the held residence has them.
  assign editor_lane8_ok = editor_launch_ok || (patch_frame && parse.ptp_over_udp &&
      !captured_q && (state_q == EDIT_BODY) && (beat_count_q == correction_last[6:4]));

  // A runt whose end still waits for its set starts in lane 8, because its
  // third word would come too late for a lane-0 start. So does every frame
  // while the strobe pattern may change. No set is known early then, so PTP
  // fields and frame ends go no sooner than the /S/ strobe, and lane 8 keeps
  // a word of margin behind it.
  assign editor_lane0_ok = !end_word_late && !pattern_unsure;

  // Frame's transmit set
  tg_editor_settings u_settings (
      .clk(clk),
      .rst_n(rst_n),
      .settings_flush(editor_flush),
      .tx_history(tx_history),
      .start_waiting(start_waiting),
      .start_gap(start_gap),
      .start_taken(start_taken),
      .frame_start(frame_open),
      .frame_end(step && end_active),
      .settings_ahead(offer_mode),
      .start_seen(start_seen),
      .start_own(start_own),
      .start_open(start_open),
      .pattern_unsure(pattern_unsure),
      .set_known_early(set_known_early),
      .trailer_mode(trailer_mode),
      .frame_device_id(frame_device_id),
      .frame_ptp_on(frame_ptp_on),
      .lead_ptp_on(lead_ptp_on),
      .ptp_may(ptp_may),
      .ptp_off_early(ptp_off_early),
      .ptp_on_early(ptp_on_early)
  );

  // A runt's end words after /S/ must reach a lane-0 start in time
  always_comb begin
    end_word_late = 1'b0;
    if (!start_seen && state_q == EDIT_END) begin
      end_word_late = (sent_q < LEN_W'(3 * LANES));
    end else if (!start_seen && state_q == EDIT_BODY && head_is_data && fifo_head.beat.eop) begin
      end_word_late = (sent_q < LEN_W'(2 * LANES)) ||
          ((sent_q < LEN_W'(3 * LANES)) && (merged_count <= COUNT_W'(RESIDUE_BYTES)));
    end
  end

endmodule
