// Departure stamp of a transmitted frame, which is the time of the cycle whose
// strobe takes /S/ plus eight byte times for a lane-8 start and the port's
// transmit compensation, for both the time of day and the free-running time.
// The sum runs over four register stages so no add is wider than 33 bits.
module tg_departure_stamp
  import tg_pkg::*;
  import tg_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic stamp_flush,
    input logic stamp_start,
    input logic stamp_lane8,
    input tg_speed_e stamp_speed,
    input logic [31:0] tx_comp,
    // The cycle count is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input tg_time_t time_now,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic departure_valid,
    output tg_departure_t departure
);

  localparam int unsigned SUM_W = 33;
  localparam int unsigned SEC_LO_W = 32;
  localparam int unsigned SEC_HI_W = SEC_W - SEC_LO_W;
  localparam int unsigned FR_LO_W = 32;
  localparam int unsigned FR_HI_W = FR_W - FR_LO_W;

  logic [3:0] valid_q;

  // Stage 1 capture
  logic [SUM_W-1:0] offset_s1;
  logic [SEC_W-1:0] sec_s1;
  logic [NS_W-1:0] ns_s1;
  logic [STAMP_FRAC_W-1:0] frac_s1;
  logic [FR_W-1:0] fr_s1;
  logic [31:0] lane_time;

  // Stage 2 fraction and nanosecond adds
  logic [SEC_W-1:0] sec_s2;
  logic [NS_W-1:0] ns_s2;
  logic frac_carry_s2;
  logic [STAMP_FRAC_W-1:0] frac_s2;
  logic fr_carry_s2;
  logic [FR_LO_W-1:0] fr_lo_s2;
  logic [FR_HI_W-1:0] fr_hi_s2;

  // Stage 3 wrap candidates
  logic [SEC_W-1:0] sec_s3;
  logic sec_carry_s3;
  logic [SEC_LO_W-1:0] sec_lo_next_s3;
  logic [NS_W-1:0] ns_kept_s3;
  logic [NS_W:0] ns_wrapped_s3;
  logic [STAMP_FRAC_W-1:0] frac_s3;
  logic [FR_W-1:0] fr_s3;

  logic wrap;

  assign lane_time = !stamp_lane8 ? '0 :
      (stamp_speed == SPEED_25G) ? LANE8_TIME_25G : LANE8_TIME_10G;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (stamp_flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], stamp_start};
    end
  end

  always_ff @(posedge clk) begin
    if (stamp_start) begin
      offset_s1 <= SUM_W'(tx_comp) + SUM_W'(lane_time);
      sec_s1 <= time_now.sec;
      ns_s1 <= time_now.ns;
      frac_s1 <= time_now.frac;
      fr_s1 <= time_now.fr;
    end

    if (valid_q[0]) begin
      sec_s2 <= sec_s1;
      {frac_carry_s2, frac_s2} <= {1'b0, frac_s1} + {1'b0, offset_s1[STAMP_FRAC_W-1:0]};
      ns_s2 <= ns_s1 + NS_W'(offset_s1[SUM_W-1:STAMP_FRAC_W]);
      {fr_carry_s2, fr_lo_s2} <= {1'b0, fr_s1[FR_LO_W-1:0]} + {1'b0, offset_s1[FR_LO_W-1:0]};
      fr_hi_s2 <= fr_s1[FR_W-1:FR_LO_W] + FR_HI_W'(offset_s1[SUM_W-1]);
    end

    if (valid_q[1]) begin
      sec_s3 <= sec_s2;
      {sec_carry_s3, sec_lo_next_s3} <= {1'b0, sec_s2[SEC_LO_W-1:0]} + 1'b1;
      ns_kept_s3 <= ns_s2 + NS_W'(frac_carry_s2);
      ns_wrapped_s3 <= {1'b0, ns_s2} + (NS_W + 1)'(frac_carry_s2) - {1'b0, NS_PER_SEC};
      frac_s3 <= frac_s2;
      fr_s3 <= {fr_hi_s2 + FR_HI_W'(fr_carry_s2), fr_lo_s2};
    end

    // Stage 4 wrap select
    if (valid_q[2]) begin
      departure.ns <= wrap ? ns_wrapped_s3[NS_W-1:0] : ns_kept_s3;
      departure.sec <= wrap ?
          {sec_s3[SEC_W-1:SEC_LO_W] + SEC_HI_W'(sec_carry_s3), sec_lo_next_s3} : sec_s3;
      departure.frac <= frac_s3;
      departure.fr <= fr_s3;
    end
  end

  assign wrap = !ns_wrapped_s3[NS_W];
  assign departure_valid = valid_q[3];

endmodule
