// Time base with a time of day (48-bit seconds, nanoseconds, 32-bit fraction) and
// a free-running time that is never stepped, both advanced by one increment.
// The counters run TIME_DIST_STAGES cycles ahead, so after the distribution
// registers every port and the status view see the time of their own cycle.
module tg_time_base
  import tg_pkg::*;
  import tg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  tg_tb_ctl_t  tb_ctl,
    output tg_tb_stat_t tb_stat,

    // Asynchronous 1PPS input, 1PPS output
    input  logic pps_in,
    output logic pps_out,

    // Per-port current time
    output tg_time_t port_time[NUM_XPORTS]
);

  // Second reset synchronizer stage
  logic unit_rst_n;

  tg_reset_stage u_reset_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n)
  );

  tg_time_full_t src_time;
  logic src_second;
  tg_time_full_t stat_time;
  logic stat_second_next;
  logic pps_captured;
  logic [SEC_W-1:0] pps_sec;
  logic [NS_W-1:0] pps_ns;
  logic [FRAC_W-1:0] pps_frac;

  tg_time_counter #(
      .LEAD(TIME_DIST_STAGES)
  ) u_counter (
      .clk(clk),
      .rst_n(unit_rst_n),
      .tb_ctl(tb_ctl),
      .src_time(src_time),
      .src_second(src_second)
  );

  tg_time_dist #(
      .STAGES(TIME_DIST_STAGES)
  ) u_dist (
      .clk(clk),
      .rst_n(unit_rst_n),
      .src_time(src_time),
      .src_second(src_second),
      .port_time(port_time),
      .stat_time(stat_time),
      .stat_second_next(stat_second_next)
  );

  tg_time_pps u_pps (
      .clk(clk),
      .rst_n(unit_rst_n),
      .pps_in(pps_in),
      .pps_out_en(tb_ctl.pps_out_en),
      .pps_out_cycles(tb_ctl.pps_out_cycles),
      .stat_time(stat_time),
      .stat_second_next(stat_second_next),
      .pps_captured(pps_captured),
      .pps_sec(pps_sec),
      .pps_ns(pps_ns),
      .pps_frac(pps_frac),
      .pps_out(pps_out)
  );

  // Status view
  always_comb begin
    tb_stat.tod_sec = stat_time.sec;
    tb_stat.tod_ns = stat_time.ns;
    tb_stat.tod_frac = stat_time.frac;
    tb_stat.pps_captured = pps_captured;
    tb_stat.pps_sec = pps_sec;
    tb_stat.pps_ns = pps_ns;
    tb_stat.pps_frac = pps_frac;
  end

endmodule
