// Receive MAC stream and queue invariants
module tg_rx_mac_chk
  import tg_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned FRAME_CFG_DEPTH = 4,
    localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE_DEPTH)
) (
    input logic clk,
    // Reset disables the assertions and clears the checker's own flops
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input tg_port_ctl_t ctl,
    input logic init_done,
    input logic pcs_rx_valid,
    input tg_xgmii_t pcs_rx_word,
    input logic decode_busy,
    input logic rx_beat_valid,
    // The checks read only the flags of the beats and the event
    // verilator lint_off UNUSEDSIGNAL
    input tg_beat_t rx_beat,
    input tg_rx_evt_t rx_stat_evt,
    input tg_beat_t [1:0] queue_wbeat,
    // verilator lint_on UNUSEDSIGNAL
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic [1:0] queue_write,
    input logic [QUEUE_INDEX_W-1:0] queue_windex,
    input logic [QUEUE_INDEX_W-1:0] queue_rindex,
    input logic [QUEUE_DEPTH-1:0] queue_void,
    input logic queue_withdraw,
    input logic end_unqueued,
    input logic queue_patch,
    input logic [QUEUE_INDEX_W-1:0] queue_patch_index,
    input logic [QUEUE_DEPTH-1:0] queue_pending,
    input logic dec_crc_valid,
    input logic dec_crc_last,
    input logic dec_crc_runt,
    input logic dec_crc_code_err,
    input logic dec_crc_oversize,
    input logic crc_op_valid,
    input logic crc_op_last,
    input logic crc_op_restart,
    input logic [NBYTES_W-1:0] crc_op_nbytes,
    input logic [$clog2(FRAME_CFG_DEPTH+1)-1:0] frame_cfg_count,
    input logic frame_cfg_push,
    input logic frame_cfg_pop,
    input logic frame_cfg_drop
);

  localparam int unsigned DRAIN_CYCLES = 5;
  // Cycles from the write of a header to its read, at most. That is the wait
  // behind an end beat written in the same cycle and its verdict, and a short
  // frame that would leave more ahead of the next header is withdrawn.
  localparam int unsigned HEADER_WAIT_MAX = 3;
  localparam int unsigned HALF_LANES = LANES / 2;

  logic in_frame_q;
  logic expect_sop_q;
  logic [3:0] blocked_cycles_q;
  logic blocked;

  assign blocked = !ctl.enable || ctl.soft_reset || !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      expect_sop_q <= 1'b0;
      blocked_cycles_q <= '0;
    end else begin
      if (rx_beat_valid) begin
        in_frame_q   <= rx_beat.hdr || (in_frame_q && !rx_beat.eop);
        expect_sop_q <= rx_beat.hdr;
      end
      if (!blocked) begin
        blocked_cycles_q <= '0;
      end else if (blocked_cycles_q != '1) begin
        blocked_cycles_q <= blocked_cycles_q + 4'd1;
      end
    end
  end

  // Header, then data beats up to eop
  a_header_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_beat_valid && rx_beat.hdr) |-> !in_frame_q);
  a_data_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_beat_valid && !rx_beat.hdr) |-> in_frame_q);
  a_sop_after_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_beat_valid && expect_sop_q) |-> (!rx_beat.hdr && rx_beat.sop));
  a_sop_only_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_beat_valid && !expect_sop_q) |-> !rx_beat.sop);
  a_header_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_beat_valid && rx_beat.hdr) |-> !rx_beat.sop && !rx_beat.eop && !rx_beat.err);
  a_middle_beat_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_beat_valid && !rx_beat.hdr && !rx_beat.eop) |-> rx_beat.nbytes == 5'd16 && !rx_beat.err);
  a_eop_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_beat_valid && rx_beat.eop) |-> rx_beat.nbytes <= 5'd16);

  // Blocked port quiet after drain
  a_silent_when_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (blocked_cycles_q >= 4'(DRAIN_CYCLES)) |-> !rx_beat_valid);

  // Starts at the pins
  //
  // We decode /S/ from the word again here. A start in lane 8, or in lane 0
  // outside a frame or with no end in lanes 8 to 15, must give a header, or
  // for a lane-0 frame that ends in its own word a last CRC operation with
  // nothing queued.
  logic word_in;
  logic start_lane0;
  logic start_lane8;
  logic upper_end;
  logic start_valid;
  logic start_one_word;
  logic header_written;

  assign word_in = pcs_rx_valid && !blocked;
  assign start_lane0 = pcs_rx_word.ctrl[0] && (pcs_rx_word.data[7:0] == XGMII_START) &&
      (pcs_rx_word.ctrl[HALF_LANES-1:1] == '0);
  assign start_lane8 = pcs_rx_word.ctrl[HALF_LANES] &&
      (pcs_rx_word.data[HALF_LANES*8+:8] == XGMII_START) &&
      (pcs_rx_word.ctrl[LANES-1:HALF_LANES+1] == '0);

  always_comb begin
    upper_end = 1'b0;
    for (int lane = HALF_LANES; lane < LANES; lane++) begin
      if (pcs_rx_word.ctrl[lane] && (pcs_rx_word.data[lane*8+:8] != XGMII_ERROR)) begin
        upper_end = 1'b1;
      end
    end
  end

  assign start_valid = word_in && (start_lane8 || (start_lane0 && !(decode_busy && upper_end)));
  assign start_one_word = start_lane0 && !start_lane8 && upper_end;
  assign header_written = (queue_write[0] && queue_wbeat[0].hdr) ||
      (queue_write[1] && queue_wbeat[1].hdr);

  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_valid && !start_one_word) |-> header_written);
  a_start_one_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_valid && start_one_word) |->
      (dec_crc_valid && dec_crc_last && end_unqueued && !header_written));
  a_header_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) header_written |-> start_valid);

  // Output queue never overflows, and its head is a real beat
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(queue_count) + int'(queue_write[0]) + int'(queue_write[1])) <= int'(QUEUE_DEPTH));
  a_queue_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) queue_write[1] |-> queue_write[0]);
  a_queue_head_real :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_count != '0) |-> !queue_void[queue_rindex]);
  a_queue_empty_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_count == '0) |-> (queue_rindex == queue_windex));
  a_withdraw_with_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_withdraw |-> (queue_write[0] && !queue_wbeat[0].hdr && dec_crc_valid && dec_crc_last));

  // Only a bad frame may stay out of the queue or leave it
  a_withdraw_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_withdraw || end_unqueued) |-> (dec_crc_runt || dec_crc_code_err || dec_crc_oversize));

  // A verdict lands on a held eop beat, never on a free slot that the queue loads
  a_queue_patch_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_patch |-> queue_pending[queue_patch_index] && !queue_void[queue_patch_index]);

  // Header wait
  //
  // Each slot that holds a header counts the cycles since its write, and
  // stops at the read of that slot or when the header turns void.
  logic [QUEUE_DEPTH-1:0] header_live_q;
  logic [QUEUE_DEPTH-1:0][2:0] header_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_live_q <= '0;
      header_wait_q <= '0;
    end else begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if ((queue_write[0] && queue_wbeat[0].hdr && (queue_windex == QUEUE_INDEX_W'(slot))) ||
            (queue_write[1] && queue_wbeat[1].hdr &&
             ((queue_windex + QUEUE_INDEX_W'(1)) == QUEUE_INDEX_W'(slot)))) begin
          header_live_q[slot] <= 1'b1;
          header_wait_q[slot] <= 3'd1;
        end else if (queue_void[slot] ||
                     (rx_beat_valid && (queue_rindex == QUEUE_INDEX_W'(slot)))) begin
          header_live_q[slot] <= 1'b0;
        end else if (header_live_q[slot] && (header_wait_q[slot] != '1)) begin
          header_wait_q[slot] <= header_wait_q[slot] + 3'd1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_header_wait
    a_header_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        header_live_q[slot] |-> (int'(header_wait_q[slot]) <= int'(HEADER_WAIT_MAX)));
  end

  // Frame settings FIFO
  a_frame_cfg_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_cfg_push |->
      (int'(frame_cfg_count) - int'(frame_cfg_pop) - int'(frame_cfg_drop)) < int'(FRAME_CFG_DEPTH));
  a_frame_cfg_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_beat_valid && (rx_beat.hdr || rx_beat.sop)) |-> frame_cfg_count != '0);
  a_frame_cfg_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_cfg_drop |-> (int'(frame_cfg_count) - int'(frame_cfg_pop)) >= 1);

  // Running CRC word sizes
  a_crc_middle_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (crc_op_valid && !crc_op_last) |-> (crc_op_nbytes == 5'd16 || crc_op_nbytes == 5'd8));

  // A CRC restart comes only with the end of the frame before
  a_crc_restart_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (crc_op_valid && crc_op_restart) |-> crc_op_last);

  // One reason per frame event
  a_event_one_reason :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rx_stat_evt.fcs_err, rx_stat_evt.runt, rx_stat_evt.oversize, rx_stat_evt.code_err}
  ));
  a_event_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_stat_evt.fcs_err || rx_stat_evt.runt || rx_stat_evt.oversize || rx_stat_evt.code_err)
      |-> rx_stat_evt.valid);

endmodule

bind tg_rx_mac tg_rx_mac_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .FRAME_CFG_DEPTH(FRAME_CFG_DEPTH)
) u_tg_rx_mac_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .ctl(ctl),
    .init_done(init_done),
    .pcs_rx_valid(pcs_rx_valid),
    .pcs_rx_word(pcs_rx_word),
    .decode_busy(u_decode.busy),
    .rx_beat_valid(rx_beat_valid),
    .rx_beat(rx_beat),
    .rx_stat_evt(rx_stat_evt),
    .queue_wbeat(dec_queue_beat),
    .queue_count(queue_count),
    .queue_write(dec_queue_write),
    .queue_windex(queue_windex),
    .queue_rindex(u_out_queue.read_q),
    .queue_void(u_out_queue.void_q),
    .queue_withdraw(queue_withdraw),
    .end_unqueued(dec_end_unqueued),
    .queue_patch(queue_patch),
    .queue_patch_index(fcs_patch_index),
    .queue_pending(u_out_queue.pending_q),
    .dec_crc_valid(dec_crc_valid),
    .dec_crc_last(dec_crc_last),
    .dec_crc_runt(dec_crc_runt),
    .dec_crc_code_err(dec_crc_code_err),
    .dec_crc_oversize(dec_crc_oversize),
    .crc_op_valid(u_fcs_check.op_valid_q),
    .crc_op_last(u_fcs_check.op_last_q),
    .crc_op_restart(u_fcs_check.op_restart_q),
    .crc_op_nbytes(u_fcs_check.op_nbytes_q),
    .frame_cfg_count(frame_cfg_count_q),
    .frame_cfg_push(frame_cfg_push),
    .frame_cfg_pop(frame_cfg_pop),
    .frame_cfg_drop(frame_cfg_drop)
);
