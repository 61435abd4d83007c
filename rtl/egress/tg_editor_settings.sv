// Transmit settings of the frame in the editor. Each /S/ strobe takes the
// committed set of four cycles before it, and we keep that set for the frame
// whose /S/ it is, which may be the one after the editor's when a fast-path
// /S/ leaves before its header is read. Until the strobe comes we tell the
// editor which settings the copy may still take, and when they all agree.
module tg_editor_settings
  import tg_pkg::*;
  import tg_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic settings_flush,
    input tg_tx_set_t [TX_SET_LEAD:0] tx_history,
    input logic start_waiting,
    input logic start_gap,
    input logic start_taken,
    input logic frame_start,
    input logic frame_end,
    input logic settings_ahead,

    output logic start_seen,
    output logic start_own,
    output logic start_open,
    output logic pattern_unsure,
    output logic set_known_early,
    output tg_trailer_e trailer_mode,
    output logic [7:0] frame_device_id,
    output logic frame_ptp_on,
    output logic lead_ptp_on,
    output logic ptp_may,
    output logic ptp_off_early,
    output logic ptp_on_early
);

  logic start_seen_q;
  logic start_early_q;
  logic [1:0] start_owed_q;
  logic [1:0] owed_left;
  logic end_unseen;
  // The speed and compensation of these sets are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  tg_tx_set_t frame_set_q;
  tg_tx_set_t early_set_q;
  tg_tx_set_t lead_set;
  tg_tx_set_t ahead_set;
  tg_tx_set_t open_set;
  /* verilator lint_on UNUSEDSIGNAL */

  // A word offered for the strobe of the next cycle takes the set that
  // strobe would select
  assign lead_set = tx_history[TX_SET_LEAD];
  assign ahead_set = tx_history[TX_SET_LEAD-1];
  assign open_set = settings_ahead ? ahead_set : lead_set;
  assign start_own = start_taken && (start_owed_q == '0);
  assign owed_left = start_owed_q - 2'(start_taken && (start_owed_q != '0));
  assign end_unseen = frame_end && !start_seen_q;
  assign trailer_mode = start_seen_q ? frame_set_q.trailer : open_set.trailer;
  assign frame_device_id = start_seen_q ? frame_set_q.device_id : open_set.device_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q  <= 1'b1;
      start_early_q <= 1'b0;
      start_owed_q  <= '0;
      frame_set_q   <= '0;
      early_set_q   <= '0;
    end else if (settings_flush) begin
      start_seen_q  <= 1'b1;
      start_early_q <= 1'b0;
      start_owed_q  <= '0;
    end else if (frame_start) begin
      // The /S/ of a fast-path copy may leave before its header is read
      start_seen_q  <= start_early_q || start_own;
      start_early_q <= 1'b0;
      start_owed_q  <= owed_left;
      frame_set_q   <= start_early_q ? early_set_q : lead_set;
    end else begin
      // A frame that ends before its /S/ leaves has that /S/ skipped, and a
      // later one belongs to the next frame
      start_owed_q <= owed_left + 2'(end_unseen && !start_own);
      if (start_own && !start_seen_q) begin
        start_seen_q <= 1'b1;
        frame_set_q  <= lead_set;
      end else if (start_own) begin
        start_early_q <= 1'b1;
        early_set_q   <= lead_set;
      end else if (end_unseen) begin
        start_seen_q <= 1'b1;
        frame_set_q  <= lead_set;
      end
    end
  end

  // Sets a copy may still take. Each flag is formed a cycle ahead from the
  // history one place younger, so that only the newest set is compared late.
  logic ptp_may_q;
  logic sets_off_25g_q;
  logic sets_on_25g_q;
  logic sets_same_25g_q;
  logic sets_same_q;

  // The flags below name the ages of a lead of four cycles
  if (TX_SET_LEAD != 4) begin : g_lead_check
    $error("tg_editor needs a transmit set lead of four cycles");
  end

  // Fields that change what the editor sends
  localparam int unsigned FIELDS_W = $bits(tg_trailer_e) + 1 + 8;
  logic [TX_SET_LEAD-1:0][FIELDS_W-1:0] history_fields;

  always_comb begin
    for (int age = 0; age < TX_SET_LEAD; age++) begin
      history_fields[age] = {
        tx_history[age].trailer, tx_history[age].ptp_corr, tx_history[age].device_id
      };
    end
  end

  // Strobe pattern of the port. After a speed change the PCS may switch
  // pattern at any cycle of the first gap that ends five or more cycles after
  // the new speed is committed, and a strobe then comes up to six cycles after
  // the one before. Until an /S/ strobe after such a gap has passed we cannot
  // bound the strobe that takes a waiting /S/, so no set is known early.
  localparam int unsigned SWITCH_WAIT = 4;
  logic pattern_unsure_q;
  logic [2:0] switch_wait_q;
  logic speed_change;

  assign speed_change = (tx_history[0].speed != tx_history[1].speed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_unsure_q <= 1'b0;
      switch_wait_q <= '0;
    end else if (speed_change) begin
      pattern_unsure_q <= 1'b1;
      switch_wait_q <= 3'(SWITCH_WAIT);
    end else if (switch_wait_q != '0) begin
      switch_wait_q <= switch_wait_q - 1'b1;
    end else if (start_taken && start_gap) begin
      pattern_unsure_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptp_may_q <= 1'b0;
      sets_off_25g_q <= 1'b0;
      sets_on_25g_q <= 1'b0;
      sets_same_25g_q <= 1'b0;
      sets_same_q <= 1'b0;
    end else begin
      ptp_may_q <= tx_history[0].ptp_corr || tx_history[1].ptp_corr ||
          tx_history[2].ptp_corr || tx_history[3].ptp_corr;
      sets_same_q <= (history_fields[1] == history_fields[0]) &&
          (history_fields[2] == history_fields[0]) && (history_fields[3] == history_fields[0]);
      sets_off_25g_q <= !tx_history[2].ptp_corr && !tx_history[3].ptp_corr &&
          (tx_history[2].speed == SPEED_25G) && (tx_history[3].speed == SPEED_25G);
      sets_on_25g_q <= tx_history[2].ptp_corr && tx_history[3].ptp_corr &&
          (tx_history[2].speed == SPEED_25G) && (tx_history[3].speed == SPEED_25G);
      sets_same_25g_q <= (history_fields[2] == history_fields[3]) &&
          (tx_history[2].speed == SPEED_25G) && (tx_history[3].speed == SPEED_25G);
    end
  end

  assign ptp_may = ptp_may_q || tx_history[0].ptp_corr;

  // Once /S/ waits in the transmit register, the strobe that takes it comes
  // within one cycle at 25G and four at 10G. The frame's set is then known
  // if every set it may take has the same trailer and PTP fields.
  always_comb begin
    logic frame_unseen;
    frame_unseen = !start_seen_q && (start_owed_q == '0) && start_waiting && !pattern_unsure_q;
    ptp_off_early = frame_unseen && sets_off_25g_q;
    ptp_on_early = frame_unseen && sets_on_25g_q;
    set_known_early = frame_unseen && (sets_same_25g_q ||
        (sets_same_q && (history_fields[0] == history_fields[1])));
  end

  assign start_seen = start_seen_q;
  assign start_open = !start_seen_q && (start_owed_q == '0);
  assign pattern_unsure = pattern_unsure_q;
  assign frame_ptp_on = frame_set_q.ptp_corr;
  assign lead_ptp_on = lead_set.ptp_corr;

endmodule
