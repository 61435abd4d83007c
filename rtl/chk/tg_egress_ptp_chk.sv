// Assertions on the editor's one-step correction
module tg_egress_ptp_chk (
    input logic clk,
    // Assertions sample the reset to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic editor_flush,
    input logic payload_valid,
    input logic emit_overlap,
    input logic patch_ready,
    input logic [2:0] departure_count_q,
    input logic [2:0] owed_q,
    input logic departure_push,
    input logic departure_pop,
    input logic captured_q,
    input logic residence_valid_q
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
                   patch_ready |-> (captured_q && residence_valid_q));

endmodule

bind tg_editor tg_egress_ptp_chk u_egress_ptp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .editor_flush(editor_flush),
    .payload_valid(payload_valid),
    .emit_overlap(emit_overlap),
    .patch_ready(patch_ready),
    .departure_count_q(u_patch.departure_count_q),
    .owed_q(u_patch.owed_q),
    .departure_push(u_patch.departure_push),
    .departure_pop(u_patch.departure_pop),
    .captured_q(u_patch.captured_q),
    .residence_valid_q(u_patch.residence_valid_q)
);
