// Egress path of one line port, made of the egress FIFO, editor and framer.
// A port that is disabled or in soft reset keeps taking beats from the
// crossbar and drops them, so every source finishes its transfer, and so do
// connections granted before the stop that still run after the restart.
// After it comes back it drops beats until the next header. Every copy that
// is dropped before its /S/ leaves is counted here.
module tg_egress
  import tg_pkg::*;
  import tg_egress_pkg::*;
#(
    // Every port runs the same logic, and PORT only tells the instances apart
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned PORT = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // Shared structs, of which the egress reads a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input tg_port_ctl_t ctl,
    input tg_port_cfg_t cfg,
    input tg_global_cfg_t global_cfg,
    input tg_time_t time_now,

    input tg_launch_t arb_egress_launch,
    input logic arb_egress_stale,
    input tg_xout_t xbar_egress_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic egress_room,
    output logic egress_idle,

    // PCS transmit
    input logic pcs_tx_strobe,
    output tg_xgmii_t pcs_tx_word,

    output tg_tx_evt_t tx_stat_evt,
    output logic speed_hold_valid,
    output logic [PORT_W-1:0] speed_hold_port
);

  // Second reset synchronizer stage
  logic unit_rst_n;

  tg_reset_stage u_reset_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n)
  );

  // Cycles after a rise of the committed speed in which the prefill on the
  // newest beat may still be the reader's old one
  localparam int unsigned RISE_GUARD_CYCLES = 16;
  localparam int unsigned RISE_GUARD_W = $clog2(RISE_GUARD_CYCLES + 1);

  logic port_off;
  logic port_off_q;
  logic wait_header_q;
  logic stale_beat_q;
  logic beat_drop;
  logic fifo_write;
  tg_egress_entry_t fifo_wdata;
  tg_launch_t launch;

  logic fifo_pop;
  tg_egress_entry_t fifo_head;
  logic fifo_head_valid;
  logic fifo_empty;
  logic fifo_eop_held;
  logic fifo_prefilled;

  logic desc_valid;
  tg_frame_desc_t desc;
  logic desc_ready;
  logic payload_valid;
  tg_beat_t payload;
  logic payload_offer;
  logic payload_ready;
  logic editor_idle;
  logic editor_in_body;
  logic editor_launch_ok;
  logic editor_lane0_ok;
  logic editor_lane8_ok;
  logic [WORD_CNT_W-1:0] editor_prefill_words;

  logic framer_idle;
  tg_tx_evt_t framer_stat_evt;

  // Copies whose header is in but whose /S/ has not left. A bypass /S/ may
  // leave before its header arrives, so the count can dip below zero.
  localparam int unsigned UNSENT_W = DISCARD_W + 1;
  logic signed [UNSENT_W-1:0] unsent_q;
  logic signed [UNSENT_W-1:0] unsent_now;
  logic signed [UNSENT_W-1:0] unsent_left;
  logic header_in;
  logic header_drop;
  logic stop_start;
  logic [DISCARD_W-1:0] discard_count;
  logic [DISCARD_W-1:0] discard_q;

  // Launch threshold
  logic [WORD_CNT_W-1:0] beat_prefill_q;
  logic [WORD_CNT_W-1:0] launch_prefill_words;
  logic [RISE_GUARD_W-1:0] rise_guard_q;
  logic rise_beat_wait_q;
  logic speed_fast_recent;
  logic speed_rise;
  logic hold_full;

  // Committed transmit set, indexed by its age in cycles
  tg_tx_set_t [TX_SET_LEAD:0] tx_history;
  tg_tx_set_t [TX_SET_LEAD:1] tx_history_q;

  logic start_waiting;
  logic start_taken;
  logic start_lane8;
  logic start_gap;
  logic term_before_start;
  // The departure stamp has no consumer in the egress. The transparent
  // clock forms the same free-running sum three cycles sooner, and the checker
  // compares the two.
  /* verilator lint_off UNUSEDSIGNAL */
  logic departure_valid;
  tg_departure_t departure;
  /* verilator lint_on UNUSEDSIGNAL */

  // Discard state. The arbiter marks a connection granted before a stop, and
  // its beats reach us a cycle after the connection selects them.
  assign port_off = ctl.soft_reset || !ctl.enable;
  assign beat_drop = port_off || stale_beat_q;
  assign fifo_write = xbar_egress_beat.valid && !beat_drop &&
      (!wait_header_q || xbar_egress_beat.beat.hdr);

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      wait_header_q <= 1'b1;
      stale_beat_q  <= 1'b0;
      port_off_q    <= 1'b0;
    end else begin
      stale_beat_q <= arb_egress_stale;
      port_off_q   <= port_off;
      if (port_off) begin
        wait_header_q <= 1'b1;
      end else if (fifo_write && xbar_egress_beat.beat.hdr) begin
        wait_header_q <= 1'b0;
      end
    end
  end

  // Discard count. The stop drops every copy not yet started at once, and a
  // header dropped later first settles a bypass copy that started without it.
  assign header_in   = fifo_write && xbar_egress_beat.beat.hdr;
  assign header_drop = xbar_egress_beat.valid && xbar_egress_beat.beat.hdr && beat_drop;
  assign stop_start  = port_off && !port_off_q;
  assign unsent_now  = unsent_q + UNSENT_W'(header_in) - UNSENT_W'(start_taken);

  always_comb begin
    unsent_left   = unsent_now;
    discard_count = '0;
    if (stop_start && unsent_now > 0) begin
      discard_count = DISCARD_W'(unsent_now);
      unsent_left   = '0;
    end
    if (header_drop) begin
      if (unsent_left < 0) begin
        unsent_left = unsent_left + UNSENT_W'(1);
      end else begin
        discard_count = discard_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      unsent_q  <= '0;
      discard_q <= '0;
    end else begin
      unsent_q  <= unsent_left;
      discard_q <= discard_count;
    end
  end

  always_comb begin
    tx_stat_evt = framer_stat_evt;
    tx_stat_evt.discarded = discard_q;
  end

  assign fifo_wdata.src_port = xbar_egress_beat.src_port;
  assign fifo_wdata.untag = xbar_egress_beat.untag;
  assign fifo_wdata.cut = xbar_egress_beat.cut;
  assign fifo_wdata.src_speed = xbar_egress_beat.src_speed;
  assign fifo_wdata.sof_cycle = xbar_egress_beat.sof_cycle;
  assign fifo_wdata.prefill_words = xbar_egress_beat.prefill_words;
  assign fifo_wdata.beat = xbar_egress_beat.beat;

  // Transmit set history
  always_comb begin
    tx_history[0].trailer = cfg.trailer;
    tx_history[0].ptp_corr = cfg.ptp_corr;
    tx_history[0].speed = cfg.speed;
    tx_history[0].tx_comp = cfg.tx_comp;
    tx_history[0].device_id = global_cfg.device_id;
    tx_history[TX_SET_LEAD:1] = tx_history_q;
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      tx_history_q <= '0;
    end else begin
      tx_history_q <= tx_history[TX_SET_LEAD-1:0];
    end
  end

  // Launch threshold. The reader raises the prefill of a stream whose egress
  // went to 25G after its grant, on every beat from then on, so the newest
  // beat's figure counts besides the header's. After a rise we ask for the
  // largest raised figure or the frame's end until a beat written after the
  // guard has brought the reader's new figure, because a slow stream may send
  // nothing for longer than the guard. A fast-path copy held back by a rise
  // then waits for the full threshold.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      beat_prefill_q   <= '0;
      rise_guard_q     <= '0;
      rise_beat_wait_q <= 1'b0;
    end else begin
      if (port_off) begin
        beat_prefill_q <= '0;
      end else if (fifo_write) begin
        beat_prefill_q <= fifo_wdata.prefill_words;
      end
      if (speed_rise) begin
        rise_guard_q     <= RISE_GUARD_W'(RISE_GUARD_CYCLES);
        rise_beat_wait_q <= 1'b1;
      end else begin
        if (rise_guard_q != '0) begin
          rise_guard_q <= rise_guard_q - 1'b1;
        end
        if ((rise_guard_q == '0) && fifo_write) begin
          rise_beat_wait_q <= 1'b0;
        end
      end
    end
  end

  assign speed_fast_recent = (tx_history[0].speed == SPEED_25G) ||
      (tx_history[1].speed == SPEED_25G) || (tx_history[2].speed == SPEED_25G);

  assign speed_rise = (tx_history[0].speed == SPEED_25G) && (tx_history[1].speed == SPEED_10G);

  always_comb begin
    if (speed_rise || rise_beat_wait_q) begin
      launch_prefill_words = WORD_CNT_W'(EGRESS_RAISED_PREFILL_WORDS);
    end else if (hold_full) begin
      launch_prefill_words = WORD_CNT_W'(EGRESS_PREFILL_WORDS);
    end else if (beat_prefill_q > editor_prefill_words) begin
      launch_prefill_words = beat_prefill_q;
    end else begin
      launch_prefill_words = editor_prefill_words;
    end
  end

  always_comb begin
    launch = arb_egress_launch;
    launch.valid = arb_egress_launch.valid && !port_off;
  end

  tg_egress_fifo u_fifo (
      .clk(clk),
      .rst_n(unit_rst_n),
      .fifo_flush(port_off),
      .fifo_write(fifo_write),
      .fifo_wdata(fifo_wdata),
      .fifo_pop(fifo_pop),
      .fifo_head(fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_room(egress_room),
      .fifo_empty(fifo_empty),
      .fifo_prefill_words(launch_prefill_words),
      .fifo_eop_held(fifo_eop_held),
      .fifo_prefilled(fifo_prefilled)
  );

  tg_editor u_editor (
      .clk(clk),
      .rst_n(unit_rst_n),
      .editor_flush(port_off),
      .tx_history(tx_history),
      .start_waiting(start_waiting),
      .start_gap(start_gap),
      .start_taken(start_taken),
      .start_lane8(start_lane8),
      .port_speed(cfg.speed),
      .tx_comp(cfg.tx_comp),
      .fr_now(time_now.fr),
      .fr_ahead(time_now.fr_ahead),
      .fifo_head(fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_pop(fifo_pop),
      .desc_valid(desc_valid),
      .desc(desc),
      .desc_ready(desc_ready),
      .payload_valid(payload_valid),
      .payload(payload),
      .payload_offer(payload_offer),
      .payload_ready(payload_ready),
      .editor_idle(editor_idle),
      .editor_in_body(editor_in_body),
      .editor_launch_ok(editor_launch_ok),
      .editor_lane0_ok(editor_lane0_ok),
      .editor_lane8_ok(editor_lane8_ok),
      .editor_prefill_words(editor_prefill_words)
  );

  tg_framer u_framer (
      .clk(clk),
      .rst_n(unit_rst_n),
      .framer_flush(port_off),
      .cycle_now(time_now.cycle),
      .launch(launch),
      .desc_valid(desc_valid),
      .desc(desc),
      .desc_ready(desc_ready),
      .payload_valid(payload_valid),
      .payload(payload),
      .payload_offer(payload_offer),
      .payload_ready(payload_ready),
      .stored_ready((fifo_eop_held || fifo_prefilled || !editor_in_body) && editor_launch_ok &&
                    editor_lane0_ok),
      .stored_lane8_ready((fifo_eop_held || fifo_prefilled || !editor_in_body) && editor_lane8_ok),
      .speed_fast_recent(speed_fast_recent),
      .hold_full(hold_full),
      .speed_hold_valid(speed_hold_valid),
      .speed_hold_port(speed_hold_port),
      .pcs_tx_strobe(pcs_tx_strobe),
      .pcs_tx_word(pcs_tx_word),
      .tx_stat_evt(framer_stat_evt),
      .framer_idle(framer_idle)
  );

  // Departure stamp
  assign start_lane8 = pcs_tx_word.ctrl[LANES/2] &&
      (pcs_tx_word.data[(LANES/2)*8+:8] == XGMII_START);
  assign start_waiting = start_lane8 ||
      (pcs_tx_word.ctrl[0] && pcs_tx_word.data[7:0] == XGMII_START);
  assign start_taken = pcs_tx_strobe && start_waiting;

  // A lane-8 /S/ in the word of the previous /T/ leaves no gap, where the
  // PCS model could still change its pattern
  always_comb begin
    term_before_start = 1'b0;
    for (int lane = 0; lane < LANES / 2; lane++) begin
      if (pcs_tx_word.ctrl[lane] && (pcs_tx_word.data[lane*8+:8] == XGMII_TERM)) begin
        term_before_start = 1'b1;
      end
    end
  end

  assign start_gap = start_waiting && !(start_lane8 && term_before_start);

  tg_departure_stamp u_stamp (
      .clk(clk),
      .rst_n(unit_rst_n),
      .stamp_flush(port_off),
      .stamp_start(start_taken),
      .stamp_lane8(start_lane8),
      .stamp_speed(tx_history[TX_SET_LEAD].speed),
      .tx_comp(tx_history[TX_SET_LEAD].tx_comp),
      .time_now(time_now),
      .departure_valid(departure_valid),
      .departure(departure)
  );

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      egress_idle <= 1'b0;
    end else begin
      egress_idle <= fifo_empty && !xbar_egress_beat.valid && editor_idle && framer_idle &&
          !arb_egress_launch.valid;
    end
  end

endmodule
