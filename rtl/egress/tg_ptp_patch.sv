// One-step transparent clock arithmetic of the egress editor. Until /S/ of
// the current frame leaves, a pipeline fed with the look-ahead free-running
// time works out, in every cycle, the new correctionField and UDP checksum the
// frame would need if /S/ left in that cycle, for both start lanes, and the
// strobe that takes /S/ keeps that cycle's result. The correctionField is
// also registered a cycle ahead, for the lane of the /S/ in the output
// register or else lane 0, because a lane-0 start sends its second payload word
// with that strobe. A frame whose old correctionField comes too late for
// this keeps the residence of its departure instead and finishes in one add,
// with the checksum's carry found against a threshold worked out ahead.
module tg_ptp_patch
  import tg_pkg::*;
  import tg_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic patch_flush,
    input logic frame_start,
    input logic [FR_W-1:0] frame_fr,
    input logic frame_end,

    // Start strobe, lane and time
    input logic start_taken,
    input logic start_lane8,
    input tg_speed_e port_speed,
    input logic [31:0] tx_comp,
    input tg_speed_e aged_speed,
    input logic [31:0] aged_comp,
    input logic [FR_W-1:0] fr_now,
    input logic [FR_W-1:0] fr_ahead,

    input logic capture_valid,
    input logic [63:0] old_correction,
    input logic [15:0] old_checksum,

    output logic correction_ready,
    output logic checksum_ready,
    output logic [63:0] new_correction,
    output logic [15:0] new_checksum
);

  localparam int unsigned DEPARTURE_DEPTH = 4;
  localparam int unsigned DEPARTURE_W = $clog2(DEPARTURE_DEPTH + 1);
  localparam int unsigned HALF_FR = FR_W / 2;
  localparam int unsigned SUM_W = 33;
  localparam int unsigned HIGH_W = 64 - FR_W;

  // The stages below assume the look-ahead time leads by two cycles
  if (FR_AHEAD_CYCLES != 2) begin : g_ahead_check
    $error("tg_ptp_patch needs a look-ahead of two cycles");
  end

  // Start offsets
  logic [SUM_W-1:0] offset_lane0_q;
  logic [SUM_W-1:0] offset_lane8_q;
  logic [SUM_W-1:0] aged_lane0_q;
  logic [SUM_W-1:0] aged_lane8_q;
  logic [SUM_W-1:0] stamp_lane0_q;
  logic [SUM_W-1:0] stamp_lane8_q;
  logic [SUM_W-1:0] start_offset;

  always_ff @(posedge clk) begin
    offset_lane0_q <= SUM_W'(tx_comp);
    offset_lane8_q <= SUM_W'(tx_comp) +
        ((port_speed == SPEED_25G) ? SUM_W'(LANE8_TIME_25G) : SUM_W'(LANE8_TIME_10G));
  end

  // Offsets of the set a strobe takes. The aged set comes two cycles late, so
  // these registers hold it three cycles old and the stamp's four.
  always_ff @(posedge clk) begin
    aged_lane0_q <= SUM_W'(aged_comp);
    aged_lane8_q  <= SUM_W'(aged_comp) +
        ((aged_speed == SPEED_25G) ? SUM_W'(LANE8_TIME_25G) : SUM_W'(LANE8_TIME_10G));
    stamp_lane0_q <= aged_lane0_q;
    stamp_lane8_q <= aged_lane8_q;
  end

  assign start_offset = start_lane8 ? stamp_lane8_q : stamp_lane0_q;

  // Departure stamp of each /S/, ready in the cycle after it
  logic stamp_half_q;
  logic stamp_carry_q;
  logic [HALF_FR-1:0] stamp_low_q;
  logic [HALF_FR-1:0] stamp_high_q;
  logic departure_valid;
  logic [FR_W-1:0] departure_fr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_half_q <= 1'b0;
    end else begin
      stamp_half_q <= start_taken && !patch_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (start_taken) begin
      {stamp_carry_q, stamp_low_q} <= {1'b0, fr_now[HALF_FR-1:0]} +
          {1'b0, start_offset[HALF_FR-1:0]};
      stamp_high_q <= fr_now[FR_W-1:HALF_FR] + HALF_FR'(start_offset[SUM_W-1:HALF_FR]);
    end
  end

  assign departure_valid = stamp_half_q;
  assign departure_fr = {stamp_high_q + HALF_FR'(stamp_carry_q), stamp_low_q};

  // Departure stamps of frames the editor has not finished. A stamp of a frame
  // it has already left is owed and dropped on arrival.
  logic [FR_W-1:0] departure_q[DEPARTURE_DEPTH];
  logic [DEPARTURE_W-1:0] departure_count_q;
  logic [DEPARTURE_W-1:0] owed_q;
  logic departure_push;
  logic departure_pop;
  logic [DEPARTURE_W-1:0] count_after_push;

  always_comb begin
    departure_push = departure_valid && (owed_q == '0);
    count_after_push = departure_count_q + DEPARTURE_W'(departure_push);
    departure_pop = frame_end && (count_after_push != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      departure_count_q <= '0;
      owed_q <= '0;
    end else if (patch_flush) begin
      departure_count_q <= '0;
      owed_q <= '0;
    end else begin
      departure_count_q <= count_after_push - DEPARTURE_W'(departure_pop);
      owed_q <= owed_q - DEPARTURE_W'(departure_valid && owed_q != '0) +
          DEPARTURE_W'(frame_end && !departure_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPARTURE_DEPTH; slot++) begin
      if (departure_push && DEPARTURE_W'(slot) == departure_count_q - DEPARTURE_W'(departure_pop))
      begin
        departure_q[slot] <= departure_fr;
      end else if (departure_pop && slot < DEPARTURE_DEPTH - 1) begin
        departure_q[slot] <= departure_q[slot+1];
      end
    end
  end

  // Frame state
  logic frame_active_q;
  logic base_valid_q;
  logic departed_q;
  logic lane8_q;
  logic old_valid_q;
  logic [FR_W-1:0] frame_fr_q;
  logic [FR_W-1:0] base_lane0_q;
  logic [FR_W-1:0] base_lane8_q;
  logic [FR_W-1:0] start_base_lane0_q;
  logic [FR_W-1:0] start_base_lane8_q;
  logic [63:0] old_correction_q;
  logic [15:0] old_checksum_q;
  logic [15:0] old_inverted;
  logic [HIGH_W-1:0] old_high_next;

  // Residence of the departure cycle, held once /S/ leaves
  logic held_valid_q;
  logic [FR_W-1:0] held_lane0_q;
  logic [FR_W-1:0] held_lane8_q;

  // A stream cycle is one in which the current frame's /S/ has not left
  logic stream;
  logic own_start;
  logic stamp_freeze;

  assign stream = frame_active_q && !departed_q && (departure_count_q == '0) && !departure_valid;
  // A start that finds the pipeline empty takes its residence from the time of
  // its own cycle. Before the frame's base is known it is taken up from the
  // stamp instead.
  assign own_start = start_taken && stream && (owed_q == '0) && base_valid_q;
  assign stamp_freeze = frame_active_q && !departed_q && (departure_count_q != '0);
  assign old_inverted = ~old_checksum_q;
  assign old_high_next = old_correction_q[63:FR_W] + 1'b1;

  // A 48-bit sum as two halves, the upper one formed for both carries. A
  // plain 48-bit add maps to a ripple chain that takes most of the cycle.
  function automatic logic [FR_W:0] add_split(input logic [FR_W-1:0] left,
                                              input logic [FR_W-1:0] right, input logic carry_in);
    logic [HALF_FR:0] low;
    logic [HALF_FR:0] high_plain;
    logic [HALF_FR:0] high_carried;
    low = {1'b0, left[HALF_FR-1:0]} + {1'b0, right[HALF_FR-1:0]} + (HALF_FR + 1)'(carry_in);
    high_plain = {1'b0, left[FR_W-1:HALF_FR]} + {1'b0, right[FR_W-1:HALF_FR]};
    high_carried = {1'b0, left[FR_W-1:HALF_FR]} + {1'b0, right[FR_W-1:HALF_FR]} + 1'b1;
    return {low[HALF_FR] ? high_carried : high_plain, low[HALF_FR-1:0]};
  endfunction

  function automatic logic [15:0] fold_residence(input logic [FR_W-1:0] residence);
    logic [17:0] words;
    logic [16:0] once;
    words = 18'(residence[47:32]) + 18'(residence[31:16]) + 18'(residence[15:0]);
    once  = {1'b0, words[15:0]} + 17'(words[17:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  // The field's ones' complement sum grows by the residence modulo 0xFFFF,
  // less one when the correction wraps past 2^64. A zero checksum means none
  // and stays zero.
  function automatic logic [15:0] new_checksum_of(
      input logic [15:0] checksum, input logic [15:0] inverted, input logic [15:0] residence_mod,
      input logic wrapped);
    logic [17:0] sum;
    logic [16:0] once;
    logic [15:0] folded;
    sum = 18'(inverted) + 18'(residence_mod) + (wrapped ? 18'h0_FFFE : 18'h0_0000);
    once = {1'b0, sum[15:0]} + 17'(sum[17:16]);
    folded = once[15:0] + 16'(once[16]);
    if (checksum == 16'h0000) begin
      return 16'h0000;
    end else if (folded == 16'hFFFF) begin
      return 16'hFFFF;
    end
    return ~folded;
  endfunction

  // Stage A: residence for the cycle two ahead, both lanes
  logic a_valid_q;
  logic [FR_W-1:0] a_lane0_q;
  logic [FR_W-1:0] a_lane8_q;

  // Stage B: low sum and residence folds
  logic b_stream_q;
  logic b_carry_lane0_q;
  logic b_carry_lane8_q;
  logic [FR_W-1:0] b_low_lane0_q;
  logic [FR_W-1:0] b_low_lane8_q;
  logic [15:0] b_mod_lane0_q;
  logic [15:0] b_mod_lane8_q;

  // Stage C: lane, high half and checksum
  logic c_carry;
  logic [63:0] c_correction;
  logic [15:0] c_checksum;

  assign c_carry = start_lane8 ? b_carry_lane8_q : b_carry_lane0_q;
  assign c_correction = {
    c_carry ? old_high_next : old_correction_q[63:FR_W], start_lane8 ? b_low_lane8_q : b_low_lane0_q
  };
  assign c_checksum = new_checksum_of(
      old_checksum_q,
      old_inverted,
      start_lane8 ? b_mod_lane8_q : b_mod_lane0_q,
      c_carry && (old_correction_q[63:FR_W] == '1)
  );

  // Threshold and fold of the held residence
  logic late_valid_q;
  logic [FR_W-1:0] late_threshold_q;
  logic [15:0] late_mod_q;

  // Late sum. The add carries out of 48 bits exactly when the old low bits
  // reach 2^48 less the residence, so the checksum does not wait for the add.
  logic [FR_W-1:0] held_residence;
  logic late_carry;
  logic late_wrapped;
  logic [FR_W:0] late_low;
  logic [63:0] late_correction;
  logic [15:0] late_checksum_kept;
  logic [15:0] late_checksum_wrapped;
  logic [15:0] late_checksum;

  assign held_residence = lane8_q ? held_lane8_q : held_lane0_q;
  assign late_low = add_split(old_correction_q[FR_W-1:0], held_residence, 1'b0);
  assign late_correction = {
    late_low[FR_W] ? old_high_next : old_correction_q[63:FR_W], late_low[FR_W-1:0]
  };
  assign late_carry = (late_threshold_q != '0) && (old_correction_q[FR_W-1:0] >= late_threshold_q);
  assign late_wrapped = late_carry && (old_correction_q[63:FR_W] == '1);
  assign late_checksum_kept = new_checksum_of(old_checksum_q, old_inverted, late_mod_q, 1'b0);
  assign late_checksum_wrapped = new_checksum_of(old_checksum_q, old_inverted, late_mod_q, 1'b1);
  assign late_checksum = late_wrapped ? late_checksum_wrapped : late_checksum_kept;

  // Result
  logic correction_valid_q;
  logic checksum_valid_q;
  logic [63:0] final_correction_q;
  logic [15:0] final_checksum_q;
  logic stream_take;
  logic early_take;
  logic early_lane8_q;
  logic [FR_W:0] early_low_lane0;
  logic [FR_W:0] early_low_lane8;
  logic [FR_W:0] early_low;
  logic late_correction_take;
  logic late_checksum_take;

  assign stream_take = own_start && b_stream_q;
  assign early_take = stream_take && (early_lane8_q == start_lane8);
  assign late_correction_take = departed_q && held_valid_q && old_valid_q && !correction_valid_q;
  assign late_checksum_take = late_valid_q && old_valid_q && !checksum_valid_q;

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active_q <= 1'b0;
      base_valid_q <= 1'b0;
      departed_q <= 1'b0;
      lane8_q <= 1'b0;
      old_valid_q <= 1'b0;
      a_valid_q <= 1'b0;
      held_valid_q <= 1'b0;
      late_valid_q <= 1'b0;
      b_stream_q <= 1'b0;
      correction_valid_q <= 1'b0;
      checksum_valid_q <= 1'b0;
    end else if (patch_flush || frame_start || frame_end) begin
      frame_active_q <= frame_start && !patch_flush;
      base_valid_q <= 1'b0;
      departed_q <= 1'b0;
      lane8_q <= 1'b0;
      old_valid_q <= 1'b0;
      a_valid_q <= 1'b0;
      held_valid_q <= 1'b0;
      late_valid_q <= 1'b0;
      b_stream_q <= 1'b0;
      correction_valid_q <= 1'b0;
      checksum_valid_q <= 1'b0;
    end else begin
      base_valid_q <= frame_active_q;
      if (capture_valid) begin
        old_valid_q <= 1'b1;
      end

      a_valid_q <= stream && base_valid_q;
      if (own_start) begin
        departed_q <= 1'b1;
        lane8_q <= start_lane8;
        held_valid_q <= 1'b1;
      end else if (stamp_freeze) begin
        departed_q   <= 1'b1;
        held_valid_q <= 1'b1;
      end else if (!departed_q) begin
        held_valid_q <= a_valid_q;
      end
      late_valid_q <= departed_q && held_valid_q;

      b_stream_q   <= !departed_q && a_valid_q && old_valid_q;
      if (stream_take || late_correction_take) begin
        correction_valid_q <= 1'b1;
      end
      if (stream_take || late_checksum_take) begin
        checksum_valid_q <= 1'b1;
      end
    end
  end

  // Lane of the sum held ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_lane8_q <= 1'b0;
    end else if (!stream_take && !late_correction_take && !departed_q) begin
      early_lane8_q <= start_lane8;
    end
  end

  // Data path
  always_ff @(posedge clk) begin
    if (frame_start) begin
      frame_fr_q <= frame_fr;
    end
    base_lane0_q <= FR_W'(add_split(FR_W'(offset_lane0_q), ~frame_fr_q, 1'b1));
    base_lane8_q <= FR_W'(add_split(FR_W'(offset_lane8_q), ~frame_fr_q, 1'b1));
    start_base_lane0_q <= FR_W'(add_split(FR_W'(aged_lane0_q), ~frame_fr_q, 1'b1));
    start_base_lane8_q <= FR_W'(add_split(FR_W'(aged_lane8_q), ~frame_fr_q, 1'b1));

    if (capture_valid) begin
      old_correction_q <= old_correction;
      old_checksum_q   <= old_checksum;
    end

    a_lane0_q <= FR_W'(add_split(fr_ahead, base_lane0_q, 1'b0));
    a_lane8_q <= FR_W'(add_split(fr_ahead, base_lane8_q, 1'b0));

    {b_carry_lane0_q, b_low_lane0_q} <= early_low_lane0;
    {b_carry_lane8_q, b_low_lane8_q} <= early_low_lane8;
    b_mod_lane0_q <= fold_residence(a_lane0_q);
    b_mod_lane8_q <= fold_residence(a_lane8_q);

    // The stamp already holds the lane offset, so both lanes take it
    if (stamp_freeze) begin
      held_lane0_q <= FR_W'(add_split(departure_q[0], ~frame_fr_q, 1'b1));
      held_lane8_q <= FR_W'(add_split(departure_q[0], ~frame_fr_q, 1'b1));
    end else if (own_start && !held_valid_q) begin
      held_lane0_q <= FR_W'(add_split(fr_now, start_base_lane0_q, 1'b0));
      held_lane8_q <= FR_W'(add_split(fr_now, start_base_lane8_q, 1'b0));
    end else if (!departed_q && !own_start) begin
      held_lane0_q <= a_lane0_q;
      held_lane8_q <= a_lane8_q;
    end
    late_threshold_q <= FR_W'(add_split(~held_residence, '0, 1'b1));
    late_mod_q <= fold_residence(held_residence);

    // Before /S/ leaves, the register holds the sum of the cycle
    if (stream_take) begin
      final_correction_q <= c_correction;
    end else if (late_correction_take) begin
      final_correction_q <= late_correction;
    end else if (!departed_q) begin
      final_correction_q <= {
        early_low[FR_W] ? old_high_next : old_correction_q[63:FR_W], early_low[FR_W-1:0]
      };
    end
    if (stream_take) begin
      final_checksum_q <= c_checksum;
    end else if (late_checksum_take) begin
      final_checksum_q <= late_checksum;
    end
  end

  // The word after /S/ may go with the strobe that takes /S/ when the held sum
  // is of that lane. A /S/ loaded in the cycle before finds the lane-0 sum.
  assign early_low_lane0 = add_split(old_correction_q[FR_W-1:0], a_lane0_q, 1'b0);
  assign early_low_lane8 = add_split(old_correction_q[FR_W-1:0], a_lane8_q, 1'b0);
  assign early_low = start_lane8 ? early_low_lane8 : early_low_lane0;
  assign correction_ready = correction_valid_q || early_take;
  assign checksum_ready = checksum_valid_q;
  assign new_correction = final_correction_q;
  assign new_checksum = final_checksum_q;

endmodule
