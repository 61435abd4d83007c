// Start-of-frame stamp, the time of the /S/ cycle plus the lane offset and the
// port's RX compensation, for both the time of day and the free-running time.
// The offsets and their wrap variants are registered from the settings, so
// each stamp is a 16-bit add, carry-selected 32-bit adds and muxes.
module tg_rx_sof_stamp
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_speed_e cfg_speed,
    input logic [31:0] cfg_rx_comp,

    input logic [31:0] time_sec_low,
    input logic [NS_W-1:0] time_ns,
    input logic [STAMP_FRAC_W-1:0] time_frac,
    input logic [FR_W-1:0] time_fr,
    input logic stamp_lane8,
    output logic [DATA_W-1:0] stamp_hdr_data
);

  localparam int unsigned OFFSET_W = 33;
  localparam int unsigned SUM_W = NS_W + 2;

  // Eight byte times in 2^-16 ns, rounded to nearest (6.4 ns and 2.56 ns)
  localparam logic [OFFSET_W-1:0] EIGHT_BYTES_10G = 33'd419430;
  localparam logic [OFFSET_W-1:0] EIGHT_BYTES_25G = 33'd167772;

  typedef struct packed {
    logic [STAMP_FRAC_W-1:0] frac;
    logic [OFFSET_W-1:0] fr;
    logic signed [SUM_W-1:0] ns;
    logic signed [SUM_W-1:0] ns_carry;
    logic signed [SUM_W-1:0] ns_wrap;
    logic signed [SUM_W-1:0] ns_carry_wrap;
  } tg_stamp_offset_t;

  tg_stamp_offset_t offset_lane0_q;
  tg_stamp_offset_t offset_lane8_q;

  function automatic tg_stamp_offset_t offset_split(logic [OFFSET_W-1:0] offset);
    tg_stamp_offset_t split;
    logic signed [SUM_W-1:0] offset_ns;
    offset_ns = SUM_W'(offset[OFFSET_W-1:STAMP_FRAC_W]);
    split.frac = offset[STAMP_FRAC_W-1:0];
    split.fr = offset;
    split.ns = offset_ns;
    split.ns_carry = offset_ns + SUM_W'(1);
    split.ns_wrap = offset_ns - SUM_W'(NS_PER_SEC);
    split.ns_carry_wrap = offset_ns + SUM_W'(1) - SUM_W'(NS_PER_SEC);
    return split;
  endfunction

  // Lane-0 and lane-8 offsets
  logic [OFFSET_W-1:0] eight_bytes;
  logic [OFFSET_W-1:0] comp_lane0;
  logic [OFFSET_W-1:0] comp_lane8;

  assign eight_bytes = (cfg_speed == SPEED_25G) ? EIGHT_BYTES_25G : EIGHT_BYTES_10G;
  assign comp_lane0  = OFFSET_W'(cfg_rx_comp);
  assign comp_lane8  = OFFSET_W'(cfg_rx_comp) + eight_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_lane0_q <= offset_split('0);
      offset_lane8_q <= offset_split(EIGHT_BYTES_25G);
    end else begin
      offset_lane0_q <= offset_split(comp_lane0);
      offset_lane8_q <= offset_split(comp_lane8);
    end
  end

  // Stamp of one lane offset
  //
  // The lane of /S/ comes straight from the port pins late in the cycle, so we
  // build the stamps of both offsets from the time alone and let the lane pick
  // one at the end, which keeps the adders off the path from the pins.
  function automatic tg_hdr_t stamp_at(tg_stamp_offset_t offset, logic [31:0] sec_low,
                                       logic [NS_W-1:0] ns, logic [STAMP_FRAC_W-1:0] frac,
                                       logic [FR_W-1:0] fr);
    tg_hdr_t stamp;
    logic [STAMP_FRAC_W:0] frac_sum;
    logic signed [SUM_W-1:0] ns_plain;
    logic signed [SUM_W-1:0] ns_carry;
    logic signed [SUM_W-1:0] ns_wrap;
    logic signed [SUM_W-1:0] ns_carry_wrap;
    // Only the low 32 bits of the sum without wrap are ever used
    // verilator lint_off UNUSEDSIGNAL
    logic signed [SUM_W-1:0] ns_sum;
    // verilator lint_on UNUSEDSIGNAL
    logic signed [SUM_W-1:0] ns_sum_wrap;
    logic second_carry;
    logic [32:0] fr_low_sum;
    logic [FR_W-33:0] fr_high;
    logic [FR_W-33:0] fr_high_carry;

    // Time of day
    frac_sum = {1'b0, frac} + {1'b0, offset.frac};
    ns_plain = SUM_W'(ns) + offset.ns;
    ns_carry = SUM_W'(ns) + offset.ns_carry;
    ns_wrap = SUM_W'(ns) + offset.ns_wrap;
    ns_carry_wrap = SUM_W'(ns) + offset.ns_carry_wrap;
    ns_sum = frac_sum[STAMP_FRAC_W] ? ns_carry : ns_plain;
    ns_sum_wrap = frac_sum[STAMP_FRAC_W] ? ns_carry_wrap : ns_wrap;
    second_carry = (ns_sum_wrap >= 0);

    // Free-running time, upper 16 bits carry-selected
    fr_low_sum = {1'b0, fr[31:0]} + {1'b0, offset.fr[31:0]};
    fr_high = fr[FR_W-1:32] + (FR_W - 32)'(offset.fr[32]);
    fr_high_carry = fr[FR_W-1:32] + (FR_W - 32)'(offset.fr[32]) + (FR_W - 32)'(1);

    stamp.tod_sec = second_carry ? sec_low + 32'd1 : sec_low;
    stamp.tod_ns = second_carry ? NS_W'(ns_sum_wrap) : NS_W'(ns_sum);
    stamp.tod_frac = frac_sum[STAMP_FRAC_W-1:0];
    stamp.fr_stamp = {fr_low_sum[32] ? fr_high_carry : fr_high, fr_low_sum[31:0]};
    return stamp;
  endfunction

  // Both stamps are kept whole, because synthesis otherwise shares one set of
  // adders behind a choice of offsets and puts them back on the pin path.
  (* keep *)tg_hdr_t lane0_stamp;
  (* keep *)tg_hdr_t lane8_stamp;

  assign lane0_stamp = stamp_at(offset_lane0_q, time_sec_low, time_ns, time_frac, time_fr);
  assign lane8_stamp = stamp_at(offset_lane8_q, time_sec_low, time_ns, time_frac, time_fr);
  assign stamp_hdr_data = stamp_lane8 ? lane8_stamp : lane0_stamp;

endmodule
