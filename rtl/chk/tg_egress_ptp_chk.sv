// Assertions on the editor's one-step correction
module tg_egress_ptp_chk
  import tg_pkg::*;
(
    input logic clk,
    // Assertions sample the reset to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic editor_flush,
    input logic payload_valid,
    input logic emit_overlap,
    input logic patch_ready,
    input logic patch_done,
    input logic [2:0] departure_count_q,
    input logic [2:0] owed_q,
    input logic departure_push,
    input logic departure_pop,
    input logic old_valid_q,
    input logic departed_q,
    input logic own_start,
    input logic early_take,
    input logic [63:0] c_correction,
    input logic lane8_q,
    input logic [FR_W-1:0] departure_fr,
    input logic [FR_W-1:0] frame_fr_q,
    input logic [FR_W-1:0] held_lane0_q,
    input logic [FR_W-1:0] held_lane8_q,
    input logic correction_valid_q,
    input logic checksum_valid_q,
    input logic late_valid_q,
    input logic [63:0] late_correction,
    input logic [15:0] late_checksum,
    input logic [63:0] final_correction_q,
    input logic [15:0] final_checksum_q
);

  localparam int unsigned DEPARTURE_DEPTH = 4;

  // Patched bytes leave updated
  a_patched_before_leaving :
  assert property (@(posedge clk) disable iff (!rst_n || editor_flush)
                   (payload_valid && emit_overlap) |-> patch_ready);

  // Departure queue bounds
  a_departure_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   departure_count_q <= 3'(DEPARTURE_DEPTH) && owed_q <= 3'(DEPARTURE_DEPTH));

  a_departure_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || editor_flush)
                   (departure_push && !departure_pop) |-> departure_count_q < 3'(DEPARTURE_DEPTH));

  // Stamp owed or queued
  a_owed_or_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !(owed_q != '0 && departure_count_q != '0));

  a_ready_has_inputs :
  assert property (@(posedge clk) disable iff (!rst_n || editor_flush)
                   patch_done |-> (old_valid_q && departed_q));

  // A start of the lane held a cycle ahead sends that sum, which must be the
  // one the strobe picks
  a_early_matches_stream :
  assert property (@(posedge clk) disable iff (!rst_n || editor_flush)
                   early_take |-> (final_correction_q == c_correction))
  else $error("held correctionField %h, stream sum %h", final_correction_q, c_correction);

  // The residence picked by the strobe matches the departure stamp
  a_stream_matches_stamp :
  assert property (@(posedge clk) disable iff (!rst_n || editor_flush)
                   (own_start ##1 departure_push && departed_q) |->
                   ((lane8_q ? held_lane8_q : held_lane0_q) == departure_fr - frame_fr_q))
  else
    $error(
        "held residence %h (lane 8 %b), stamp %h less frame %h",
        lane8_q ? held_lane8_q : held_lane0_q,
        lane8_q,
        departure_fr,
        frame_fr_q
    );

  // The late sum over the held residence gives the kept result
  a_final_stable :
  assert property (@(posedge clk) disable iff (!rst_n || editor_flush)
                   (correction_valid_q && checksum_valid_q && late_valid_q && old_valid_q) |->
                   (late_correction == final_correction_q && late_checksum == final_checksum_q));

endmodule

bind tg_editor tg_egress_ptp_chk u_egress_ptp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .editor_flush(editor_flush),
    .payload_valid(payload_valid),
    .emit_overlap(emit_overlap),
    .patch_ready(patch_ready),
    .patch_done(u_patch.correction_valid_q || u_patch.checksum_valid_q),
    .departure_count_q(u_patch.departure_count_q),
    .owed_q(u_patch.owed_q),
    .departure_push(u_patch.departure_push),
    .departure_pop(u_patch.departure_pop),
    .old_valid_q(u_patch.old_valid_q),
    .departed_q(u_patch.departed_q),
    .own_start(u_patch.own_start),
    .early_take(u_patch.early_take),
    .c_correction(u_patch.c_correction),
    .lane8_q(u_patch.lane8_q),
    .departure_fr(u_patch.departure_fr),
    .frame_fr_q(u_patch.frame_fr_q),
    .held_lane0_q(u_patch.held_lane0_q),
    .held_lane8_q(u_patch.held_lane8_q),
    .correction_valid_q(u_patch.correction_valid_q),
    .checksum_valid_q(u_patch.checksum_valid_q),
    .late_valid_q(u_patch.late_valid_q),
    .late_correction(u_patch.late_correction),
    .late_checksum(u_patch.late_checksum),
    .final_correction_q(u_patch.final_correction_q),
    .final_checksum_q(u_patch.final_checksum_q)
);
