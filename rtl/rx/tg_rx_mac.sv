// Receive MAC of one port. It finds frames in the XGMII-style word stream,
// realigns lane-0 starts so frame byte 0 sits in lane 0, stamps the start of
// frame and checks length, code and FCS. Every beat leaves one cycle after
// its word except an eop beat, which waits one more cycle for its verdict.
module tg_rx_mac
  import tg_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // Per-port settings, ctl at once and cfg at SOF
    input tg_port_ctl_t ctl,
    // Only speed, MTU and RX compensation matter on the receive side
    // verilator lint_off UNUSEDSIGNAL
    input tg_port_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic init_done,

    // Current time
    input tg_time_t time_now,

    // PCS receive
    input logic pcs_rx_valid,
    input tg_xgmii_t pcs_rx_word,

    // Frame stream to the parser and buffer manager, never stalled (a header
    // beat with tg_hdr_t in data, then data beats)
    output logic rx_beat_valid,
    output tg_beat_t rx_beat,
    output logic [CYCLE_W-1:0] rx_sof_cycle,
    // Receive settings of the frame whose header or first data beat is out
    output tg_port_cfg_t rx_frame_cfg,

    output tg_rx_evt_t rx_stat_evt
);

  // Second reset synchronizer stage
  logic unit_rst_n;

  tg_reset_stage u_reset_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n)
  );

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Port number, kept for the instance name only
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned PORT_INDEX = PORT;
  // verilator lint_on UNUSEDPARAM

  // MTU registered once, and a frame uses the settings of the cycle before /S/
  logic [LEN_W-1:0] cfg_mtu_q;
  logic rx_block;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      cfg_mtu_q <= LEN_W'(MTU_MIN);
    end else begin
      if (cfg.mtu < LEN_W'(MTU_MIN)) begin
        cfg_mtu_q <= LEN_W'(MTU_MIN);
      end else if (cfg.mtu > LEN_W'(MTU_MAX)) begin
        cfg_mtu_q <= LEN_W'(MTU_MAX);
      end else begin
        cfg_mtu_q <= cfg.mtu;
      end
    end
  end

  assign rx_block = !ctl.enable || ctl.soft_reset || !init_done;

  // Decode and stamp
  logic dec_start_lane8;
  logic [DATA_W-1:0] stamp_hdr_data;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [QUEUE_INDEX_W-1:0] queue_windex;
  logic [1:0] dec_queue_write;
  tg_beat_t [1:0] dec_queue_beat;
  logic dec_end_short;
  logic dec_end_unqueued;
  logic queue_withdraw;
  logic dec_crc_valid;
  logic dec_crc_last;
  logic dec_crc_restart;
  logic dec_crc_eop_slot;
  logic [DATA_W-1:0] dec_crc_data;
  logic [NBYTES_W-1:0] dec_crc_nbytes;
  logic dec_crc_code_err;
  logic dec_crc_runt;
  logic dec_crc_oversize;
  logic [LEN_W-1:0] dec_crc_len;

  tg_rx_decode u_decode (
      .clk(clk),
      .rst_n(unit_rst_n),
      .rx_block(rx_block),
      .cfg_mtu(cfg_mtu_q),
      .pcs_rx_valid(pcs_rx_valid),
      .pcs_rx_word(pcs_rx_word),
      .dec_start_lane8(dec_start_lane8),
      .stamp_hdr_data(stamp_hdr_data),
      .dec_queue_write(dec_queue_write),
      .dec_queue_beat(dec_queue_beat),
      .dec_end_short(dec_end_short),
      .dec_end_unqueued(dec_end_unqueued),
      .dec_crc_valid(dec_crc_valid),
      .dec_crc_last(dec_crc_last),
      .dec_crc_restart(dec_crc_restart),
      .dec_crc_eop_slot(dec_crc_eop_slot),
      .dec_crc_data(dec_crc_data),
      .dec_crc_nbytes(dec_crc_nbytes),
      .dec_crc_code_err(dec_crc_code_err),
      .dec_crc_runt(dec_crc_runt),
      .dec_crc_oversize(dec_crc_oversize),
      .dec_crc_len(dec_crc_len)
  );

  tg_rx_sof_stamp u_sof_stamp (
      .clk(clk),
      .rst_n(unit_rst_n),
      .cfg_speed(cfg.speed),
      .cfg_rx_comp(cfg.rx_comp),
      .time_sec_low(time_now.sec[31:0]),
      .time_ns(time_now.ns),
      .time_frac(time_now.frac),
      .time_fr(time_now.fr),
      .stamp_lane8(dec_start_lane8),
      .stamp_hdr_data(stamp_hdr_data)
  );

  // FCS check
  logic [QUEUE_INDEX_W-1:0] dec_crc_eop_index;
  logic fcs_patch_valid;
  logic [QUEUE_INDEX_W-1:0] fcs_patch_index;
  logic fcs_patch_err;
  logic fcs_patch_drop_q;
  logic queue_patch;

  assign dec_crc_eop_index = queue_windex + QUEUE_INDEX_W'(dec_crc_eop_slot);

  // A frame with no beat in the queue, or a withdrawn one, keeps its event
  // but its verdict is dropped, so it never lands on a slot that a later
  // beat takes
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      fcs_patch_drop_q <= 1'b0;
    end else begin
      fcs_patch_drop_q <= dec_end_unqueued || queue_withdraw;
    end
  end

  assign queue_patch = fcs_patch_valid && !fcs_patch_drop_q;

  tg_rx_fcs_check #(
      .QUEUE_INDEX_W(QUEUE_INDEX_W)
  ) u_fcs_check (
      .clk(clk),
      .rst_n(unit_rst_n),
      .dec_crc_valid(dec_crc_valid),
      .dec_crc_last(dec_crc_last),
      .dec_crc_restart(dec_crc_restart),
      .dec_crc_eop_index(dec_crc_eop_index),
      .dec_crc_data(dec_crc_data),
      .dec_crc_nbytes(dec_crc_nbytes),
      .dec_crc_code_err(dec_crc_code_err),
      .dec_crc_runt(dec_crc_runt),
      .dec_crc_oversize(dec_crc_oversize),
      .dec_crc_len(dec_crc_len),
      .fcs_patch_valid(fcs_patch_valid),
      .fcs_patch_index(fcs_patch_index),
      .fcs_patch_err(fcs_patch_err),
      .rx_stat_evt(rx_stat_evt)
  );

  // Output queue
  tg_rx_out_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_out_queue (
      .clk(clk),
      .rst_n(unit_rst_n),
      .queue_write(dec_queue_write),
      .queue_wbeat(dec_queue_beat),
      .queue_wcycle(time_now.cycle),
      .queue_windex(queue_windex),
      .queue_count(queue_count),
      .queue_end_short(dec_end_short),
      .queue_withdraw(queue_withdraw),
      .queue_patch(queue_patch),
      .queue_patch_index(fcs_patch_index),
      .queue_patch_err(fcs_patch_err),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .rx_sof_cycle(rx_sof_cycle)
  );

  // Frame settings
  //
  // The decoder and the stamp use the settings of the cycle before /S/, and we
  // keep that same set for the parser and the buffer manager, which see the
  // frame a few cycles later. An entry is pushed with the header beat and
  // popped when the frame's sop beat leaves, so the head is already the
  // frame's own set when its header leaves. Every frame in the queue sends a
  // sop beat (an abort included), and a withdrawn frame, always the newest,
  // takes its entry back. Each waiting frame holds its header or its sop
  // beat in the output queue, except the one still arriving.
  localparam int unsigned FRAME_CFG_DEPTH = 4;
  localparam int unsigned FRAME_CFG_COUNT_W = $clog2(FRAME_CFG_DEPTH + 1);

  tg_port_cfg_t cfg_rx_q;
  tg_port_cfg_t frame_cfg_q[FRAME_CFG_DEPTH];
  logic [FRAME_CFG_COUNT_W-1:0] frame_cfg_count_q;
  logic frame_cfg_push;
  logic frame_cfg_pop;
  logic frame_cfg_drop;
  logic [FRAME_CFG_COUNT_W-1:0] frame_cfg_slot;

  assign frame_cfg_push = (dec_queue_write[0] && dec_queue_beat[0].hdr) ||
      (dec_queue_write[1] && dec_queue_beat[1].hdr);
  assign frame_cfg_pop = rx_beat_valid && rx_beat.sop && (frame_cfg_count_q != '0);
  assign frame_cfg_drop = queue_withdraw;
  assign frame_cfg_slot = frame_cfg_count_q - FRAME_CFG_COUNT_W'(frame_cfg_pop) -
      FRAME_CFG_COUNT_W'(frame_cfg_drop);

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      cfg_rx_q <= '0;
      frame_cfg_count_q <= '0;
      for (int entry = 0; entry < FRAME_CFG_DEPTH; entry++) begin
        frame_cfg_q[entry] <= '0;
      end
    end else begin
      cfg_rx_q <= '0;
      cfg_rx_q.speed <= cfg.speed;
      cfg_rx_q.cut_through <= cfg.cut_through;
      cfg_rx_q.mtu <= cfg.mtu;
      cfg_rx_q.learn_en <= cfg.learn_en;
      cfg_rx_q.port_vid <= cfg.port_vid;

      // The last entry stays at the head once the FIFO is empty
      if (frame_cfg_pop) begin
        for (int entry = 0; entry < FRAME_CFG_DEPTH - 1; entry++) begin
          if (FRAME_CFG_COUNT_W'(entry + 1) < frame_cfg_count_q) begin
            frame_cfg_q[entry] <= frame_cfg_q[entry+1];
          end
        end
      end
      if (frame_cfg_push) begin
        frame_cfg_q[frame_cfg_slot[FRAME_CFG_COUNT_W-2:0]] <= cfg_rx_q;
      end
      frame_cfg_count_q <= frame_cfg_slot + FRAME_CFG_COUNT_W'(frame_cfg_push);
    end
  end

  assign rx_frame_cfg = frame_cfg_q[0];

endmodule
