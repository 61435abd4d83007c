// Receive decode. We find frames in the PCS words, realign lane-0 starts and
// count length. Each valid word gives at most two beats for the output queue
// and one CRC operation. A frame ends at /T/, at any other control character
// except /E/, at the MTU cut, or when the port is disabled or held in reset.
module tg_rx_decode
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic rx_block,
    input logic [LEN_W-1:0] cfg_mtu,

    input logic pcs_rx_valid,
    input tg_xgmii_t pcs_rx_word,

    // Start header data
    output logic dec_start_lane8,
    input logic [DATA_W-1:0] stamp_hdr_data,

    // Output queue
    output logic [1:0] dec_queue_write,
    output tg_beat_t [1:0] dec_queue_beat,
    output logic dec_end_short,
    output logic dec_end_unqueued,

    // CRC operation of this word
    output logic dec_crc_valid,
    output logic dec_crc_last,
    output logic dec_crc_restart,
    output logic dec_crc_eop_slot,
    output logic [DATA_W-1:0] dec_crc_data,
    output logic [NBYTES_W-1:0] dec_crc_nbytes,
    output logic dec_crc_code_err,
    output logic dec_crc_runt,
    output logic dec_crc_oversize,
    output logic [LEN_W-1:0] dec_crc_len
);

  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned HALF_LANES = LANES / 2;
  localparam int unsigned POS_W = LANE_W + 1;

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_FRAME,
    RX_DISCARD
  } tg_rx_state_e;

  tg_rx_state_e state_q;
  logic lane8_q;
  logic sop_pending_q;
  logic code_seen_q;
  logic [HALF_W-1:0] held_q;
  logic [LEN_W-1:0] count_q;
  logic [LEN_W-1:0] remaining_q;
  // Data beats of the open frame, two meaning two or more
  logic [1:0] beats_q;

  logic [DATA_W-1:0] word_data;
  logic [LANES-1:0] word_ctrl;
  logic [LANES-1:0] lane_error;
  logic [LANES-1:0] lane_end;
  logic [LANES-1:0] lane_term;

  logic [POS_W-1:0] end_pos;
  logic end_any;
  logic end_to_half;
  logic end_high;
  logic [POS_W-1:0] end_pos_high;
  logic error_below_end_high;

  logic start0_ok;
  logic start8_ok;

  // Lane classes
  assign word_data = pcs_rx_word.data;
  assign word_ctrl = pcs_rx_word.ctrl;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_error[lane] = word_ctrl[lane] && (word_data[lane*8+:8] == XGMII_ERROR);
      lane_term[lane]  = word_ctrl[lane] && (word_data[lane*8+:8] == XGMII_TERM);
      lane_end[lane]   = word_ctrl[lane] && !lane_error[lane];
    end
  end

  // First end lane from lane 0 and from lane 8, with /E/ before it
  always_comb begin
    end_pos = POS_W'(LANES);
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_end[lane]) begin
        end_pos = POS_W'(lane);
      end
    end
    end_pos_high = POS_W'(LANES);
    for (int lane = LANES - 1; lane >= HALF_LANES; lane--) begin
      if (lane_end[lane]) begin
        end_pos_high = POS_W'(lane);
      end
    end
    error_below_end_high = 1'b0;
    for (int lane = HALF_LANES; lane < LANES; lane++) begin
      if (lane_error[lane] && (POS_W'(lane) < end_pos_high)) begin
        error_below_end_high = 1'b1;
      end
    end
  end

  // The same facts of end_pos straight from the lanes, which keeps the
  // priority encoder and a compare off the paths from the port pins
  assign end_any = |lane_end;
  assign end_to_half = |lane_end[HALF_LANES:0];
  assign end_high = |lane_end[LANES-1:HALF_LANES];

  // Start characters, with no control character in the preamble lanes
  assign start0_ok = word_ctrl[0] && (word_data[7:0] == XGMII_START) &&
      (word_ctrl[HALF_LANES-1:1] == '0);
  assign start8_ok = word_ctrl[HALF_LANES] &&
      (word_data[HALF_W+:8] == XGMII_START) && (word_ctrl[LANES-1:HALF_LANES+1] == '0);

  // Frame in progress
  logic word_in;
  logic frame_active;
  logic [POS_W-1:0] bytes_in;
  logic over;
  logic [POS_W-1:0] bytes_taken;
  logic frame_end;
  logic end_code;
  logic [LEN_W-1:0] count_next;
  logic remaining_near;
  logic taken_to_half;

  // The MTU cut and the code errors are tested on lane masks, so the end lane
  // reaches them without the priority encoder and a compare. The masks of the
  // cut come from the remaining count alone, straight from its register.
  logic remaining_short;
  logic [LANES-1:0] lane_below_cut;
  logic [LANES-1:0] lane_to_cut;
  logic [LANES-1:0] lane_from_end;
  logic [LANES-1:0] lane_first_end;
  logic error_taken;

  assign word_in = pcs_rx_valid && !rx_block;
  assign frame_active = (state_q == RX_FRAME);
  assign bytes_in = end_pos;
  assign remaining_near = (remaining_q[LEN_W-1:POS_W] == '0);
  assign remaining_short = remaining_near && (remaining_q[POS_W-1:0] < POS_W'(LANES));

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_below_cut[lane] = (POS_W'(lane) < remaining_q[POS_W-1:0]);
      lane_to_cut[lane] = (POS_W'(lane) <= remaining_q[POS_W-1:0]);
      lane_from_end[lane] = |(lane_end & LANES'((32'd1 << (lane + 1)) - 32'd1));
    end
  end

  assign lane_first_end = lane_end & ~{lane_from_end[LANES-2:0], 1'b0};
  assign over = remaining_short && !(|(lane_end & lane_to_cut));
  assign bytes_taken = over ? remaining_q[POS_W-1:0] : bytes_in;
  assign taken_to_half = over ? (remaining_q[POS_W-1:0] <= POS_W'(HALF_LANES)) : end_to_half;
  assign frame_end = end_any || over;

  // Only characters before the end and the MTU cut count as code errors
  assign error_taken = |(lane_error & ~lane_from_end & (remaining_short ? lane_below_cut : '1));
  assign end_code = error_taken || (!over && |(lane_first_end & ~lane_term));
  assign count_next = count_q + LEN_W'(bytes_taken);

  // Start of a new frame
  logic busy;
  logic start_now;
  logic start_is_lane8;

  // A /S/ inside a frame ends that frame as a code error and starts a new one.
  // A lane-8 start wins over a lane-0 start in the same word, whose frame
  // would have no byte. Inside a frame a lane-0 start needs lanes 8 to 15
  // free of ends, because a word has room for one end and one start only.
  assign busy = (state_q != RX_IDLE);
  assign start_is_lane8 = !(start0_ok && !start8_ok);
  assign start_now = word_in && (start8_ok || (start0_ok && !(busy && end_high)));
  assign dec_start_lane8 = start_is_lane8;

  // A lane-0 start carries its first frame bytes in lanes 8 to 15
  logic [POS_W-1:0] first_bytes;
  logic first_end;
  logic first_code;

  assign first_bytes = end_pos_high - POS_W'(HALF_LANES);
  assign first_end   = end_high;
  assign first_code  = error_below_end_high || (first_end && !lane_term[end_pos_high[LANE_W-1:0]]);

  // Beats and CRC operation
  tg_beat_t old_beat_first;
  tg_beat_t old_beat_second;
  logic old_second;
  logic [LEN_W-1:0] start_count;

  always_comb begin
    old_beat_first = '0;
    old_beat_second = '0;
    old_second = 1'b0;
    old_beat_first.sop = sop_pending_q;
    // A lane-8 frame whose /T/ falls in lane 0 ends with an empty eop beat,
    // because its last full word has already left by then.
    if (lane8_q) begin
      old_beat_first.data = word_data;
      old_beat_first.eop = frame_end;
      old_beat_first.nbytes = frame_end ? NBYTES_W'(bytes_taken) : NBYTES_W'(LANES);
    end else begin
      old_beat_first.data = {word_data[HALF_W-1:0], held_q};
      if (!frame_end) begin
        old_beat_first.nbytes = NBYTES_W'(LANES);
      end else if (taken_to_half) begin
        old_beat_first.eop = 1'b1;
        old_beat_first.nbytes = NBYTES_W'(HALF_LANES) + NBYTES_W'(bytes_taken);
      end else begin
        old_beat_first.nbytes = NBYTES_W'(LANES);
        old_second = 1'b1;
        old_beat_second.eop = 1'b1;
        old_beat_second.data = {{HALF_W{1'b0}}, word_data[DATA_W-1:HALF_W]};
        old_beat_second.nbytes = NBYTES_W'(bytes_taken) - NBYTES_W'(HALF_LANES);
      end
    end
  end

  tg_beat_t header_beat;
  tg_beat_t abort_beat;

  always_comb begin
    header_beat = '0;
    header_beat.hdr = 1'b1;
    header_beat.nbytes = NBYTES_W'(LANES);
    header_beat.data = stamp_hdr_data;

    // An aborted frame ends with an empty eop beat
    abort_beat = '0;
    abort_beat.sop = sop_pending_q;
    abort_beat.eop = 1'b1;
    abort_beat.nbytes = '0;
  end

  assign start_count = start_is_lane8 ? '0 : LEN_W'(first_bytes);

  // A frame that ends with at most two data beats has 32 bytes or fewer, so
  // it is a runt or a code error whatever its bytes
  logic short_end;

  assign short_end = (beats_q == 2'd0) || ((beats_q == 2'd1) && !old_second);

  always_comb begin
    dec_queue_write = '0;
    dec_queue_beat = '0;
    dec_end_short = 1'b0;
    dec_end_unqueued = 1'b0;
    dec_crc_valid = 1'b0;
    dec_crc_last = 1'b0;
    dec_crc_restart = 1'b0;
    dec_crc_eop_slot = 1'b0;
    dec_crc_data = word_data;
    dec_crc_nbytes = NBYTES_W'(bytes_taken);
    dec_crc_code_err = 1'b0;
    dec_crc_runt = 1'b0;
    dec_crc_oversize = 1'b0;
    dec_crc_len = count_next;

    if (rx_block && frame_active) begin
      dec_queue_write = 2'b01;
      dec_queue_beat[0] = abort_beat;
      dec_crc_valid = 1'b1;
      dec_crc_last = 1'b1;
      dec_crc_nbytes = '0;
      dec_crc_code_err = 1'b1;
      dec_crc_len = count_q;
    end else if (word_in) begin
      if (frame_active) begin
        dec_queue_write[0] = 1'b1;
        dec_queue_beat[0]  = old_beat_first;
        if (old_second) begin
          dec_queue_write[1] = 1'b1;
          dec_queue_beat[1]  = old_beat_second;
        end
        dec_end_short = frame_end && short_end;
        dec_crc_valid = 1'b1;
        dec_crc_last = frame_end;
        dec_crc_eop_slot = old_second;
        dec_crc_code_err = end_code || code_seen_q;
        dec_crc_oversize = over && !end_code && !code_seen_q;
        dec_crc_runt = frame_end && !over && !end_code && !code_seen_q &&
            (count_next < LEN_W'(FRAME_MIN));
        // A lane-0 start here ends the frame at lane 0, and the same CRC
        // operation restarts the CRC on the new frame's first eight bytes
        if (start_now) begin
          dec_queue_write[1] = 1'b1;
          dec_queue_beat[1] = header_beat;
          dec_crc_restart = !start_is_lane8;
        end
      end else if (start_now) begin
        // A lane-0 frame that ends in its start word has eight bytes at most,
        // so only its CRC operation and its event are kept, and it puts no
        // beat into the queue
        dec_queue_write[0] = start_is_lane8 || !first_end;
        dec_queue_beat[0]  = header_beat;
        if (!start_is_lane8) begin
          dec_crc_valid = 1'b1;
          dec_crc_data = {{HALF_W{1'b0}}, word_data[DATA_W-1:HALF_W]};
          dec_crc_nbytes = NBYTES_W'(first_bytes);
          dec_crc_len = LEN_W'(first_bytes);
          if (first_end) begin
            dec_end_unqueued = 1'b1;
            dec_crc_last = 1'b1;
            dec_crc_code_err = first_code;
            dec_crc_runt = !first_code;
          end
        end
      end
    end
  end

  // Frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RX_IDLE;
      lane8_q <= 1'b0;
      sop_pending_q <= 1'b0;
      code_seen_q <= 1'b0;
      count_q <= '0;
      remaining_q <= '0;
      beats_q <= '0;
    end else if (rx_block) begin
      state_q <= RX_IDLE;
      sop_pending_q <= 1'b0;
    end else if (word_in) begin
      if (start_now) begin
        lane8_q <= start_is_lane8;
        code_seen_q <= !start_is_lane8 && error_below_end_high;
        count_q <= start_count;
        remaining_q <= cfg_mtu - start_count;
        beats_q <= '0;
        if (!start_is_lane8 && first_end) begin
          state_q <= RX_IDLE;
          sop_pending_q <= 1'b0;
        end else begin
          state_q <= RX_FRAME;
          sop_pending_q <= 1'b1;
        end
      end else if (frame_active) begin
        sop_pending_q <= 1'b0;
        code_seen_q <= code_seen_q || error_taken;
        count_q <= count_next;
        remaining_q <= remaining_q - LEN_W'(bytes_taken);
        if (beats_q != 2'd2) begin
          beats_q <= beats_q + 2'd1;
        end
        if (over && !end_any) begin
          state_q <= RX_DISCARD;
        end else if (frame_end) begin
          state_q <= RX_IDLE;
        end
      end else if ((state_q == RX_DISCARD) && end_any) begin
        state_q <= RX_IDLE;
      end
    end
  end

  // Held upper half of a lane-0 frame, data only
  always_ff @(posedge clk) begin
    if (word_in && (start_now || frame_active)) begin
      held_q <= word_data[DATA_W-1:HALF_W];
    end
  end

endmodule
