// Framer output protocol, queue bound and underrun checks
module tg_framer_chk
  import tg_pkg::*;
  import tg_egress_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned QUEUE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic framer_flush,
    input logic pcs_tx_strobe,
    input tg_xgmii_t pcs_tx_word,
    input logic out_full_q,
    input logic abort_now,
    input logic [QUEUE_W-1:0] queue_count_q,
    input logic payload_valid,
    input logic payload_ready,
    input logic payload_offer,
    input logic payload_take,
    input logic queue_push,
    input logic out_start_q,
    input logic launch_valid,
    input logic armed_q,
    input logic in_frame_q
);

  logic [LANES-1:0] start_lanes;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      start_lanes[lane] = pcs_tx_word.ctrl[lane] && (pcs_tx_word.data[lane*8+:8] == XGMII_START);
    end
  end

  // Start in lane 0 or 8
  a_start_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pcs_tx_strobe |-> ((start_lanes & ~16'h0101) == '0));

  // Loaded word held until strobe
  a_hold_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (out_full_q && !pcs_tx_strobe && !framer_flush) |=> $stable(
      pcs_tx_word
  ));

  // No underrun in open frame
  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) !abort_now);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= QUEUE_W'(QUEUE_DEPTH));

  a_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (payload_valid && payload_ready) |-> (queue_count_q < QUEUE_W'(QUEUE_DEPTH)));

  // An offered word is never queued, and the strobe that takes /S/ takes it,
  // which the editor counts on without asking
  a_offer_unqueued :
  assert property (@(posedge clk) disable iff (!rst_n) (payload_offer |-> !queue_push));

  a_offer_taken :
  assert property (@(posedge clk) disable iff (!rst_n || framer_flush)
                   (payload_valid && payload_offer && out_start_q && pcs_tx_strobe && in_frame_q)
                   |-> payload_take);

  // Launch finds framer idle
  a_launch_alone :
  assert property (@(posedge clk) disable iff (!rst_n || framer_flush)
                   launch_valid |-> (!armed_q && !in_frame_q));

endmodule

bind tg_framer tg_framer_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QUEUE_W(QUEUE_W)
) u_framer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .framer_flush(framer_flush),
    .pcs_tx_strobe(pcs_tx_strobe),
    .pcs_tx_word(pcs_tx_word),
    .out_full_q(out_full_q),
    .abort_now(abort_now),
    .queue_count_q(queue_count_q),
    .payload_valid(payload_valid),
    .payload_ready(payload_ready),
    .payload_offer(payload_offer),
    .payload_take(payload_take),
    .queue_push(queue_push),
    .out_start_q(out_start_q),
    .launch_valid(launch.valid),
    .armed_q(armed_q),
    .in_frame_q(in_frame_q)
);
