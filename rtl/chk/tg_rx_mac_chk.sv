// Receive MAC stream and queue invariants
module tg_rx_mac_chk
  import tg_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned FRAME_CFG_DEPTH = 4
) (
    input logic clk,
    // Reset disables the assertions and clears the checker's own flops
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input tg_port_ctl_t ctl,
    input logic init_done,
    input logic rx_beat_valid,
    // The checks read only the flags of the beat and the event
    // verilator lint_off UNUSEDSIGNAL
    input tg_beat_t rx_beat,
    input tg_rx_evt_t rx_stat_evt,
    // verilator lint_on UNUSEDSIGNAL
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic [1:0] queue_write,
    input logic queue_patch,
    input logic [$clog2(QUEUE_DEPTH)-1:0] queue_patch_index,
    input logic [QUEUE_DEPTH-1:0] queue_pending,
    input logic crc_op_valid,
    input logic crc_op_last,
    input logic crc_op_restart,
    input logic [NBYTES_W-1:0] crc_op_nbytes,
    input logic [$clog2(FRAME_CFG_DEPTH+1)-1:0] frame_cfg_count,
    input logic frame_cfg_push,
    input logic frame_cfg_pop
);

  localparam int unsigned DRAIN_CYCLES = 5;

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

  // Output queue never overflows
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(queue_count) + int'(queue_write[0]) + int'(queue_write[1])) <= int'(QUEUE_DEPTH));
  a_queue_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) queue_write[1] |-> queue_write[0]);

  // A verdict lands on a held eop beat, never on a free slot that the queue loads
  a_queue_patch_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_patch |-> queue_pending[queue_patch_index]);

  // Frame settings FIFO
  a_frame_cfg_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_cfg_push |-> (int'(frame_cfg_count) - int'(frame_cfg_pop)) < int'(FRAME_CFG_DEPTH));
  a_frame_cfg_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_beat_valid && (rx_beat.hdr || rx_beat.sop)) |-> frame_cfg_count != '0);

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
    .rx_beat_valid(rx_beat_valid),
    .rx_beat(rx_beat),
    .rx_stat_evt(rx_stat_evt),
    .queue_count(queue_count),
    .queue_write(dec_queue_write),
    .queue_patch(fcs_patch_valid),
    .queue_patch_index(fcs_patch_index),
    .queue_pending(u_out_queue.pending_q),
    .crc_op_valid(u_fcs_check.op_valid_q),
    .crc_op_last(u_fcs_check.op_last_q),
    .crc_op_restart(u_fcs_check.op_restart_q),
    .crc_op_nbytes(u_fcs_check.op_nbytes_q),
    .frame_cfg_count(frame_cfg_count_q),
    .frame_cfg_push(frame_cfg_push),
    .frame_cfg_pop(frame_cfg_pop)
);
