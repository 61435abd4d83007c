// Egress path of one line port, made of the egress FIFO, editor and framer.
// A port that is disabled or in soft reset keeps taking beats from the
// crossbar and drops them, so every source finishes its transfer. After it
// comes back it drops beats until the next header.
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
    input tg_xout_t xbar_egress_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic egress_room,
    output logic egress_idle,

    // PCS transmit
    input logic pcs_tx_strobe,
    output tg_xgmii_t pcs_tx_word,

    output tg_tx_evt_t tx_stat_evt
);

  logic port_off;
  logic wait_header_q;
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
  logic payload_ready;
  logic editor_idle;
  logic editor_in_body;
  logic editor_launch_ok;
  logic editor_lane0_ok;
  logic editor_lane8_ok;
  logic [WORD_CNT_W-1:0] editor_prefill_words;

  logic framer_idle;

  // Committed transmit set, indexed by its age in cycles
  tg_tx_set_t [TX_SET_LEAD:0] tx_history;
  tg_tx_set_t [TX_SET_LEAD:1] tx_history_q;

  logic start_waiting;
  logic start_taken;
  logic start_lane8;
  // The departure stamp has no consumer in the egress. The transparent
  // clock forms the same free-running sum three cycles sooner, and the checker
  // compares the two.
  /* verilator lint_off UNUSEDSIGNAL */
  logic departure_valid;
  tg_departure_t departure;
  /* verilator lint_on UNUSEDSIGNAL */

  // Discard state
  assign port_off = ctl.soft_reset || !ctl.enable;
  assign fifo_write = xbar_egress_beat.valid && !port_off &&
      (!wait_header_q || xbar_egress_beat.beat.hdr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_header_q <= 1'b1;
    end else if (port_off) begin
      wait_header_q <= 1'b1;
    end else if (xbar_egress_beat.valid && xbar_egress_beat.beat.hdr) begin
      wait_header_q <= 1'b0;
    end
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
    tx_history[TX_SET_LEAD:1] = tx_history_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_history_q <= '0;
    end else begin
      tx_history_q <= tx_history[TX_SET_LEAD-1:0];
    end
  end

  always_comb begin
    launch = arb_egress_launch;
    launch.valid = arb_egress_launch.valid && !port_off;
  end

  tg_egress_fifo u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_flush(port_off),
      .fifo_write(fifo_write),
      .fifo_wdata(fifo_wdata),
      .fifo_pop(fifo_pop),
      .fifo_head(fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_room(egress_room),
      .fifo_empty(fifo_empty),
      .fifo_prefill_words(editor_prefill_words),
      .fifo_eop_held(fifo_eop_held),
      .fifo_prefilled(fifo_prefilled)
  );

  tg_editor u_editor (
      .clk(clk),
      .rst_n(rst_n),
      .editor_flush(port_off),
      .tx_history(tx_history),
      .device_id(global_cfg.device_id),
      .start_waiting(start_waiting),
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
      .rst_n(rst_n),
      .framer_flush(port_off),
      .cycle_now(time_now.cycle),
      .launch(launch),
      .desc_valid(desc_valid),
      .desc(desc),
      .desc_ready(desc_ready),
      .payload_valid(payload_valid),
      .payload(payload),
      .payload_ready(payload_ready),
      .stored_ready((fifo_eop_held || fifo_prefilled || !editor_in_body) && editor_launch_ok &&
                    editor_lane0_ok),
      .stored_lane8_ready((fifo_eop_held || fifo_prefilled || !editor_in_body) && editor_lane8_ok),
      .pcs_tx_strobe(pcs_tx_strobe),
      .pcs_tx_word(pcs_tx_word),
      .tx_stat_evt(tx_stat_evt),
      .framer_idle(framer_idle)
  );

  // Departure stamp
  assign start_lane8 = pcs_tx_word.ctrl[LANES/2] &&
      (pcs_tx_word.data[(LANES/2)*8+:8] == XGMII_START);
  assign start_waiting = start_lane8 ||
      (pcs_tx_word.ctrl[0] && pcs_tx_word.data[7:0] == XGMII_START);
  assign start_taken = pcs_tx_strobe && start_waiting;

  tg_departure_stamp u_stamp (
      .clk(clk),
      .rst_n(rst_n),
      .stamp_flush(port_off),
      .stamp_start(start_taken),
      .stamp_lane8(start_lane8),
      .stamp_speed(tx_history[TX_SET_LEAD].speed),
      .tx_comp(tx_history[TX_SET_LEAD].tx_comp),
      .time_now(time_now),
      .departure_valid(departure_valid),
      .departure(departure)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_idle <= 1'b0;
    end else begin
      egress_idle <= fifo_empty && !xbar_egress_beat.valid && editor_idle && framer_idle &&
          !arb_egress_launch.valid;
    end
  end

endmodule
