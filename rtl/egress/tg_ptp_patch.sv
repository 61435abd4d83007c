// One-step transparent clock arithmetic of the egress editor. The free-running
// departure stamp of each /S/ is formed here and queued in frame order. Once
// the current frame's stamp and its old correctionField and UDP checksum are
// known, the residence time (departure stamp less the header's stamp) is added
// to correctionField in two halves, and the checksum takes the same change
// modulo 0xFFFF. No add is wider than 33 bits.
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
    input logic [FR_W-1:0] fr_now,

    input logic capture_valid,
    input logic [63:0] old_correction,
    input logic [15:0] old_checksum,

    output logic patch_ready,
    output logic [63:0] new_correction,
    output logic [15:0] new_checksum
);

  localparam int unsigned DEPARTURE_DEPTH = 4;
  localparam int unsigned DEPARTURE_W = $clog2(DEPARTURE_DEPTH + 1);
  localparam int unsigned HALF_FR = FR_W / 2;

  // Departure free-running stamp, the same sum as in the departure stamp. The
  // offsets are registered ahead so it is ready in the cycle after /S/.
  logic [32:0] offset_lane0_q;
  logic [32:0] offset_lane8_q;
  logic [32:0] start_offset;
  logic stamp_half_q;
  logic stamp_carry_q;
  logic [HALF_FR-1:0] stamp_low_q;
  logic [HALF_FR-1:0] stamp_high_q;
  logic departure_valid;
  logic [FR_W-1:0] departure_fr;

  assign start_offset = start_lane8 ? offset_lane8_q : offset_lane0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_half_q <= 1'b0;
    end else begin
      stamp_half_q <= start_taken && !patch_flush;
    end
  end

  always_ff @(posedge clk) begin
    offset_lane0_q <= 33'(tx_comp);
    offset_lane8_q <= 33'(tx_comp) +
        ((port_speed == SPEED_25G) ? 33'(LANE8_TIME_25G) : 33'(LANE8_TIME_10G));
    if (start_taken) begin
      {stamp_carry_q, stamp_low_q} <= {1'b0, fr_now[HALF_FR-1:0]} +
          {1'b0, start_offset[HALF_FR-1:0]};
      stamp_high_q <= fr_now[FR_W-1:HALF_FR] + HALF_FR'(start_offset[32:HALF_FR]);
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
  logic [FR_W-1:0] frame_fr_q;
  logic captured_q;
  logic [63:0] old_correction_q;
  logic [15:0] old_checksum_q;

  // Residence halves
  logic residence_start;
  logic residence_half_q;
  logic residence_valid_q;
  logic residence_borrow_q;
  logic [HALF_FR-1:0] residence_low_q;
  logic [HALF_FR-1:0] residence_high_q;
  logic [FR_W-1:0] residence;

  assign residence_start = frame_active_q && (departure_count_q != '0) && !residence_half_q &&
      !residence_valid_q;
  assign residence = {residence_high_q, residence_low_q};

  // Correction and checksum stages
  logic sum_start;
  logic [2:0] sum_stage_q;
  logic low_carry_q;
  logic [31:0] sum_low_q;
  logic [32:0] sum_high_q;
  logic [17:0] fold_q;
  logic wrapped_q;
  logic [15:0] residence_mod_q;
  logic [15:0] checksum_q;
  logic [63:0] correction_q;
  logic patch_ready_q;

  logic [16:0] fold_once;
  logic [15:0] residence_mod;
  logic [15:0] checksum_inverted;
  logic [17:0] checksum_sum;
  logic [16:0] checksum_once;
  logic [15:0] checksum_folded;
  logic [32:0] high_with_carry;

  assign sum_start = residence_valid_q && captured_q && (sum_stage_q == '0) && !patch_ready_q;
  assign patch_ready = patch_ready_q || sum_stage_q[2];

  // Ones' complement folds
  assign fold_once = {1'b0, fold_q[15:0]} + 17'(fold_q[17:16]);
  assign residence_mod = fold_once[15:0] + 16'(fold_once[16]);
  assign high_with_carry = sum_high_q + 33'(low_carry_q);
  assign checksum_inverted = ~old_checksum_q;
  assign checksum_sum = 18'(checksum_inverted) + 18'(residence_mod_q) +
      (wrapped_q ? 18'h0_FFFE : 18'h0_0000);
  assign checksum_once = {1'b0, checksum_sum[15:0]} + 17'(checksum_sum[17:16]);
  assign checksum_folded = checksum_once[15:0] + 16'(checksum_once[16]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active_q <= 1'b0;
      captured_q <= 1'b0;
      residence_half_q <= 1'b0;
      residence_valid_q <= 1'b0;
      sum_stage_q <= '0;
      patch_ready_q <= 1'b0;
    end else if (patch_flush || frame_start || frame_end) begin
      frame_active_q <= frame_start && !patch_flush;
      captured_q <= 1'b0;
      residence_half_q <= 1'b0;
      residence_valid_q <= 1'b0;
      sum_stage_q <= '0;
      patch_ready_q <= 1'b0;
    end else begin
      if (capture_valid) begin
        captured_q <= 1'b1;
      end
      residence_half_q <= residence_start;
      if (residence_half_q) begin
        residence_valid_q <= 1'b1;
      end
      sum_stage_q <= {sum_stage_q[1:0], sum_start};
      if (sum_stage_q[2]) begin
        patch_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) begin
      frame_fr_q <= frame_fr;
    end
    if (capture_valid) begin
      old_correction_q <= old_correction;
      old_checksum_q   <= old_checksum;
    end

    // Residence
    if (residence_start) begin
      {residence_borrow_q, residence_low_q} <= {1'b0, departure_q[0][HALF_FR-1:0]} -
          {1'b0, frame_fr_q[HALF_FR-1:0]};
      residence_high_q <= departure_q[0][FR_W-1:HALF_FR] - frame_fr_q[FR_W-1:HALF_FR];
    end
    if (residence_half_q) begin
      residence_high_q <= residence_high_q - HALF_FR'(residence_borrow_q);
    end

    // Stage 1 low half
    if (sum_start) begin
      {low_carry_q, sum_low_q} <= {1'b0, old_correction_q[31:0]} + {1'b0, residence[31:0]};
      sum_high_q <= {1'b0, old_correction_q[63:32]} + 33'(residence[FR_W-1:32]);
      fold_q <= 18'(residence[47:32]) + 18'(residence[31:16]) + 18'(residence[15:0]);
    end

    // Stage 2 high half and wrap
    if (sum_stage_q[0]) begin
      correction_q <= {high_with_carry[31:0], sum_low_q};
      wrapped_q <= high_with_carry[32];
      residence_mod_q <= residence_mod;
    end

    // Stage 3 checksum. A zero checksum means none and stays zero.
    if (sum_stage_q[1]) begin
      if (old_checksum_q == 16'h0000) begin
        checksum_q <= 16'h0000;
      end else if (checksum_folded == 16'hFFFF) begin
        checksum_q <= 16'hFFFF;
      end else begin
        checksum_q <= ~checksum_folded;
      end
    end
  end

  assign new_correction = correction_q;
  assign new_checksum   = checksum_q;

endmodule
