// 1PPS input capture and output pulse. The captured time is that of the cycle
// in which the input edge reached the synchronizer's first flop, two cycles
// before the edge is seen.
module tg_time_pps
  import tg_pkg::*;
  import tg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic pps_in,
    input logic pps_out_en,
    input logic [15:0] pps_out_cycles,

    // Only the time of day is captured
    // verilator lint_off UNUSEDSIGNAL
    input tg_time_full_t stat_time,
    // verilator lint_on UNUSEDSIGNAL
    input logic stat_second_next,

    output logic pps_captured,
    output logic [SEC_W-1:0] pps_sec,
    output logic [NS_W-1:0] pps_ns,
    output logic [FRAC_W-1:0] pps_frac,
    output logic pps_out
);

  // Input edge. The synchronizer resets high so that a level already high at
  // reset is not taken for an edge.
  logic pps_sync;
  logic pps_sync_prev_q;
  logic pps_rise;

  tg_sync_2ff #(
      .RESET_VALUE(1'b1)
  ) u_pps_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(pps_in),
      .sync_out(pps_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_sync_prev_q <= 1'b1;
    end else begin
      pps_sync_prev_q <= pps_sync;
    end
  end

  assign pps_rise = pps_sync && !pps_sync_prev_q;

  // Recent time of day
  localparam int unsigned TOD_W = SEC_W + NS_W + FRAC_W;

  logic [TOD_W-1:0] history_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q[0] <= '0;
      history_q[1] <= '0;
    end else begin
      history_q[0] <= {stat_time.sec, stat_time.ns, stat_time.frac};
      history_q[1] <= history_q[0];
    end
  end

  // Capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_captured <= 1'b0;
      {pps_sec, pps_ns, pps_frac} <= '0;
    end else begin
      pps_captured <= pps_rise;
      if (pps_rise) begin
        {pps_sec, pps_ns, pps_frac} <= history_q[1];
      end
    end
  end

  // Output pulse
  logic [15:0] pulse_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_out <= 1'b0;
      pulse_left_q <= '0;
    end else if (!pps_out_en) begin
      pps_out <= 1'b0;
      pulse_left_q <= '0;
    end else if (stat_second_next) begin
      pps_out <= 1'b1;
      pulse_left_q <= (pps_out_cycles == '0) ? '0 : pps_out_cycles - 16'd1;
    end else if (pulse_left_q != '0) begin
      pulse_left_q <= pulse_left_q - 16'd1;
    end else begin
      pps_out <= 1'b0;
    end
  end

endmodule
