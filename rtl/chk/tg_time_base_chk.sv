// Time base invariants
module tg_time_base_chk
  import tg_pkg::*;
(
    input logic clk,
    // Reset disables the assertions and clears the checker's own flops
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    // The checks read only some fields of the controls and the status
    // verilator lint_off UNUSEDSIGNAL
    input tg_tb_ctl_t tb_ctl,
    input tg_tb_stat_t tb_stat,
    // verilator lint_on UNUSEDSIGNAL
    input logic pps_out,
    input logic second_next,
    input tg_time_t port_time[NUM_XPORTS],
    input logic [NS_W-1:0] counter_ns,
    input logic [SEC_W-1:0] counter_sec,
    input logic [SEC_W-1:0] counter_sec_plus,
    input logic [SEC_W-1:0] counter_sec_minus
);

  localparam logic [FR_W-1:0] FR_STEP_MAX = FR_W'(256) << STAMP_FRAC_W;

  logic [NUM_XPORTS-1:0] port_same;
  // verilator lint_off UNUSEDSIGNAL
  tg_time_t first_port;
  // verilator lint_on UNUSEDSIGNAL

  assign first_port = port_time[0];

  always_comb begin
    for (int port = 0; port < NUM_XPORTS; port++) begin
      port_same[port] = (port_time[port] == port_time[0]);
    end
  end

  // Current pulse. A second that starts while the output is enabled begins a
  // new pulse, also inside an older one, and the pulse keeps the width in
  // force in the cycle before it rose whatever is written later.
  logic pulse_start;
  logic [16:0] pulse_age_q;
  logic [16:0] pulse_width_q;

  assign pulse_start = tb_ctl.pps_out_en && second_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_age_q   <= '1;
      pulse_width_q <= '0;
    end else if (pulse_start) begin
      pulse_age_q   <= '0;
      pulse_width_q <= (tb_ctl.pps_out_cycles == '0) ? 17'd1 : 17'(tb_ctl.pps_out_cycles);
    end else if (pulse_age_q != '1) begin
      pulse_age_q <= pulse_age_q + 17'd1;
    end
  end

  // Nanoseconds below one second
  a_counter_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) counter_ns < NS_PER_SEC);
  a_stat_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) tb_stat.tod_ns < NS_PER_SEC);
  a_port_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) port_time[0].ns < NS_PER_SEC);

  // Seconds neighbours are kept exact
  a_sec_plus :
  assert property (@(posedge clk) disable iff (!rst_n) counter_sec_plus == counter_sec + 48'd1);
  a_sec_minus :
  assert property (@(posedge clk) disable iff (!rst_n) counter_sec_minus == counter_sec - 48'd1);

  // Same time at every port
  a_ports_equal :
  assert property (@(posedge clk) disable iff (!rst_n) &port_same);
  a_stat_matches_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_stat.tod_sec == port_time[0].sec && tb_stat.tod_ns == port_time[0].ns &&
      tb_stat.tod_frac[31:16] == port_time[0].frac);

  // Free-running time advances
  a_cycle_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> first_port.cycle == $past(
      first_port.cycle
  ) + 8'd1);
  a_fr_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (first_port.fr - $past(
      first_port.fr
  )) <= FR_STEP_MAX);

  // A 1PPS pulse never outlasts its width, one cycle for a width of zero
  a_pps_width :
  assert property (@(posedge clk) disable iff (!rst_n) pps_out |-> pulse_age_q < pulse_width_q);

endmodule

bind tg_time_base tg_time_base_chk u_tg_time_base_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .tb_ctl(tb_ctl),
    .tb_stat(tb_stat),
    .pps_out(pps_out),
    .second_next(stat_second_next),
    .port_time(port_time),
    .counter_ns(u_counter.ns_q),
    .counter_sec(u_counter.sec_q),
    .counter_sec_plus(u_counter.sec_plus_q),
    .counter_sec_minus(u_counter.sec_minus_q)
);
