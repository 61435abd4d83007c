// Egress port discard, launch and transmit settings checks
module tg_egress_chk
  import tg_pkg::*;
  import tg_egress_pkg::*;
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
    input logic [FR_W-1:0] fr_ahead,
    input tg_trailer_e cfg_trailer,
    input logic start_taken,
    input logic end_edit,
    input logic offer_refresh,
    input logic offer_taken,
    input tg_trailer_e edit_trailer,
    input logic start_early_q,
    input logic [1:0] start_owed_q
);

  // Committed trailer mode of each of the last cycles, kept apart from the
  // egress's own history
  tg_trailer_e trailer_past_q[TX_SET_LEAD];

  always_ff @(posedge clk) begin
    trailer_past_q[0] <= cfg_trailer;
    for (int age = 1; age < TX_SET_LEAD; age++) begin
      trailer_past_q[age] <= trailer_past_q[age-1];
    end
  end

  // A short runt's end is edited when the strobe takes the words offered in
  // the cycle before, with the mode they were formed for
  tg_trailer_e offer_trailer_q;
  logic end_step;
  tg_trailer_e end_trailer;

  always_ff @(posedge clk) begin
    if (offer_refresh) begin
      offer_trailer_q <= edit_trailer;
    end
  end

  assign end_step = end_edit || offer_taken;
  assign end_trailer = offer_taken ? offer_trailer_q : edit_trailer;

  // Modes taken by /S/ strobes whose frame end the editor has not edited yet.
  // The count goes below zero for a frame that ends before its /S/ leaves,
  // whose mode is then checked at the strobe.
  tg_trailer_e taken_q[2];
  int taken_count_q;
  logic ended_check_q;
  tg_trailer_e ended_trailer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_check_q <= 1'b0;
    end else if (port_off) begin
      ended_check_q <= 1'b0;
    end else if (end_step && !start_taken && taken_count_q == 0) begin
      ended_check_q   <= 1'b1;
      ended_trailer_q <= end_trailer;
    end else if (start_taken && taken_count_q < 0) begin
      ended_check_q <= 1'b0;
    end
  end

  // A frame that ended before its /S/ left had the mode of four cycles before its strobe
  a_ended_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || port_off)
                   (start_taken && !end_step && taken_count_q == -1 && ended_check_q) |->
                   (ended_trailer_q == trailer_past_q[TX_SET_LEAD-1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count_q <= 0;
    end else if (port_off) begin
      taken_count_q <= 0;
    end else if (start_taken && end_step) begin
      if (taken_count_q > 0) begin
        taken_q[0] <= (taken_count_q > 1) ? taken_q[1] : trailer_past_q[TX_SET_LEAD-1];
        taken_q[1] <= trailer_past_q[TX_SET_LEAD-1];
      end
    end else if (start_taken) begin
      if (taken_count_q == 0) begin
        taken_q[0] <= trailer_past_q[TX_SET_LEAD-1];
      end else if (taken_count_q > 0) begin
        taken_q[1] <= trailer_past_q[TX_SET_LEAD-1];
      end
      taken_count_q <= taken_count_q + 1;
    end else if (end_step) begin
      taken_q[0] <= taken_q[1];
      taken_count_q <= taken_count_q - 1;
    end
  end

  // A frame ends with the trailer mode committed four cycles before its /S/ strobe
  a_end_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || port_off)
                   (end_step && taken_count_q > 0) |-> (end_trailer == taken_q[0]));

  a_end_at_start_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || port_off)
                   (end_step && start_taken && taken_count_q == 0) |->
                   (end_trailer == trailer_past_q[TX_SET_LEAD-1]));

  // At most one /S/ of a frame not yet read, and none while one is owed
  a_start_taken_count :
  assert property (@(posedge clk) disable iff (!rst_n || port_off)
                   (taken_count_q <= 2) && (taken_count_q >= -2) &&
                   !(start_early_q && start_owed_q != '0) && (start_owed_q <= 2'd2));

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
    .rst_n(unit_rst_n),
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
    .fr_ahead(time_now.fr_ahead),
    .cfg_trailer(cfg.trailer),
    .start_taken(start_taken),
    .end_edit(u_editor.step && u_editor.end_active),
    .offer_refresh(u_editor.offer_refresh),
    .offer_taken(u_editor.offer_taken),
    .edit_trailer(u_editor.trailer_mode),
    .start_early_q(u_editor.u_settings.start_early_q),
    .start_owed_q(u_editor.u_settings.start_owed_q)
);
