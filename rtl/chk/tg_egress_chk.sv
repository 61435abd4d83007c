// Egress port discard and launch checks
module tg_egress_chk
  import tg_pkg::*;
(
    input logic clk,
    // Assertions sample the reset to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic port_off,
    input logic wait_header_q,
    input logic fifo_write,
    input logic beat_hdr,
    input logic launch_valid,
    input logic egress_idle,
    input logic departure_valid,
    input logic [FR_W-1:0] departure_fr,
    input logic patch_departure_valid,
    input logic [FR_W-1:0] patch_departure_fr,
    input logic [FR_W-1:0] fr_now,
    input logic [FR_W-1:0] fr_ahead
);

  // No store while off
  a_discard_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) port_off |-> !fifo_write);

  // Header first after reset
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_write && wait_header_q) |-> beat_hdr);

  // Launch only to idle port
  a_launch_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (launch_valid && !port_off) |-> egress_idle);

  // The transparent clock's departure time is the departure stamp's, three cycles early
  a_patch_departure :
  assert property (@(posedge clk) disable iff (!rst_n || port_off)
                   patch_departure_valid |-> ##3 (departure_valid &&
                                                  departure_fr == $past(
      patch_departure_fr, 3
  )));

  // The look-ahead time is the time two cycles on. Attempts start only once the
  // sampled reset is released, because the look-ahead held in reset names the
  // cycle two after the release, not two after the sample.
  a_fr_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> ##FR_AHEAD_CYCLES fr_now == $past(
      fr_ahead, FR_AHEAD_CYCLES
  ));

endmodule

bind tg_egress tg_egress_chk u_egress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_off(port_off),
    .wait_header_q(wait_header_q),
    .fifo_write(fifo_write),
    .beat_hdr(xbar_egress_beat.beat.hdr),
    .launch_valid(arb_egress_launch.valid),
    .egress_idle(egress_idle),
    .departure_valid(departure_valid),
    .departure_fr(departure.fr),
    .patch_departure_valid(u_editor.u_patch.departure_valid),
    .patch_departure_fr(u_editor.u_patch.departure_fr),
    .fr_now(time_now.fr),
    .fr_ahead(time_now.fr_ahead)
);
