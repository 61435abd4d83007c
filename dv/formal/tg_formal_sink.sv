// Egress of one line port for the proofs: the real egress FIFO, drained by a
// model of the editor and framer that takes one word on each strobe of the
// port's pattern. A frame launches by the same rule as the framer's, and a
// strobe inside a cut-through frame that finds the FIFO empty is an underrun.
module tg_formal_sink
  import tg_pkg::*;
  import tg_egress_pkg::*;
#(
    // The egress is never idle to the fast path, so every copy to it is read
    // from the buffer
    parameter bit NEVER_IDLE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input tg_speed_e speed,
    input tg_speed_e commit_speed,
    input logic [CYCLE_W-1:0] cycle_now,
    input logic [5:0] phase,

    input tg_launch_t arb_egress_launch,
    input tg_xout_t xbar_egress_beat,
    output logic egress_room,
    output logic egress_idle,

    output logic underrun,
    output logic frame_gap
);

  // Strobe pattern
  logic strobe;

  tg_formal_pattern u_pattern (
      .clk  (clk),
      .rst_n(rst_n),
      .speed(speed),
      .phase(phase),
      .slot (strobe)
  );

  // Egress FIFO. The prefill counts data words, and the waiting header still
  // sits in the FIFO, so it is counted on top.
  tg_egress_entry_t fifo_wdata;
  tg_egress_entry_t fifo_head;
  logic fifo_head_valid;
  logic fifo_pop;
  logic fifo_empty;
  logic fifo_eop_held;
  logic fifo_prefilled;
  logic [WORD_CNT_W-1:0] prefill_with_header;

  // Launch threshold of the egress: the larger of the header's and the newest
  // beat's prefill, or the full threshold for a held fast-path copy and
  // around a rise of the committed speed. The egress asks for more after a
  // rise and holds that until a beat past the guard, so this sink launches no
  // later than the egress, which is the harder case for an underrun.
  localparam int unsigned RISE_GUARD_CYCLES = 16;
  tg_speed_e speed_back1_q;
  tg_speed_e speed_back2_q;
  logic [4:0] rise_guard_q;
  logic [WORD_CNT_W-1:0] beat_prefill_q;
  logic speed_fast_recent;
  logic speed_rise;
  logic hold_full_q;
  logic [WORD_CNT_W-1:0] threshold;

  assign speed_fast_recent = (commit_speed == SPEED_25G) || (speed_back1_q == SPEED_25G) ||
      (speed_back2_q == SPEED_25G);
  assign speed_rise = (commit_speed == SPEED_25G) && (speed_back1_q == SPEED_10G);

  always_comb begin
    if (hold_full_q || speed_rise || (rise_guard_q != '0)) begin
      threshold = WORD_CNT_W'(EGRESS_PREFILL_WORDS);
    end else if (beat_prefill_q > fifo_head.prefill_words) begin
      threshold = beat_prefill_q;
    end else begin
      threshold = fifo_head.prefill_words;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      speed_back1_q <= SPEED_10G;
      speed_back2_q <= SPEED_10G;
      rise_guard_q <= '0;
      beat_prefill_q <= '0;
    end else begin
      speed_back1_q <= commit_speed;
      speed_back2_q <= speed_back1_q;
      if (speed_rise) begin
        rise_guard_q <= 5'(RISE_GUARD_CYCLES);
      end else if (rise_guard_q != '0) begin
        rise_guard_q <= rise_guard_q - 1'b1;
      end
      if (xbar_egress_beat.valid) begin
        beat_prefill_q <= xbar_egress_beat.prefill_words;
      end
    end
  end

  assign prefill_with_header = threshold + 1'b1;

  always_comb begin
    fifo_wdata.src_port = xbar_egress_beat.src_port;
    fifo_wdata.untag = xbar_egress_beat.untag;
    fifo_wdata.cut = xbar_egress_beat.cut;
    fifo_wdata.src_speed = xbar_egress_beat.src_speed;
    fifo_wdata.sof_cycle = xbar_egress_beat.sof_cycle;
    fifo_wdata.prefill_words = xbar_egress_beat.prefill_words;
    fifo_wdata.beat = xbar_egress_beat.beat;
  end

  tg_egress_fifo u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_flush(1'b0),
      .fifo_write(xbar_egress_beat.valid),
      .fifo_wdata(fifo_wdata),
      .fifo_pop(fifo_pop),
      .fifo_head(fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_room(egress_room),
      .fifo_empty(fifo_empty),
      .fifo_prefill_words(prefill_with_header),
      .fifo_eop_held(fifo_eop_held),
      .fifo_prefilled(fifo_prefilled)
  );

  // Launch rule
  // A fast-path copy launches by the SOF cycle of its notice. Any other copy
  // waits until its end or the prefill is in the FIFO, and a copy launched
  // before its end is a cut-through copy from then on.
  logic armed_q;
  tg_speed_e armed_speed_q;
  logic [CYCLE_W-1:0] armed_sof_q;
  logic in_frame_q;
  logic frame_cut_q;
  logic head_header;
  logic [CYCLE_W-1:0] elapsed;
  logic due;
  logic launch;
  logic launch_cut;
  logic armed_raised_q;
  logic armed_hold;

  assign head_header = fifo_head_valid && fifo_head.beat.hdr;
  assign elapsed = cycle_now - armed_sof_q;
  assign due = (armed_speed_q == SPEED_25G) ? (elapsed >= CYCLE_W'(L_LAUNCH_25G)) :
      (elapsed >= CYCLE_W'(L_LAUNCH_10G));

  // A 10G copy whose egress was committed to 25G since the cycle before its
  // grant is held to the rule of a copy from the buffer
  assign armed_hold = armed_q && due && (armed_speed_q == SPEED_10G) &&
      (armed_raised_q || speed_fast_recent);

  always_comb begin
    if (armed_q) begin
      launch = !in_frame_q && strobe && due && !armed_hold;
      launch_cut = 1'b1;
    end else begin
      launch = !in_frame_q && head_header && strobe && (fifo_eop_held || fifo_prefilled);
      launch_cut = !fifo_eop_held;
    end
  end

  // The header goes at the launch strobe, and each data word at a later strobe
  assign fifo_pop = fifo_head_valid && ((launch && head_header) || (in_frame_q && strobe));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      armed_speed_q <= SPEED_10G;
      armed_sof_q <= '0;
      in_frame_q <= 1'b0;
      frame_cut_q <= 1'b0;
      armed_raised_q <= 1'b0;
      hold_full_q <= 1'b0;
    end else begin
      if (arb_egress_launch.valid) begin
        armed_q <= 1'b1;
        armed_speed_q <= arb_egress_launch.src_speed;
        armed_sof_q <= arb_egress_launch.sof_cycle;
        armed_raised_q <= speed_fast_recent;
      end else if (launch || armed_hold) begin
        armed_q <= 1'b0;
      end else if (armed_q) begin
        armed_raised_q <= armed_raised_q || speed_fast_recent;
      end
      if (armed_hold) begin
        hold_full_q <= 1'b1;
      end
      if (launch) begin
        hold_full_q <= 1'b0;
        in_frame_q  <= 1'b1;
        frame_cut_q <= launch_cut;
      end else if (fifo_pop && fifo_head.beat.eop) begin
        in_frame_q <= 1'b0;
      end
    end
  end

  // A cut-through copy that ends, and a copy from the buffer launched before
  // its end, for the reach tasks of the proofs
  always_comb begin
    if (rst_n) begin
      reach_cut_through_end :
      assert (!(in_frame_q && frame_cut_q && strobe && fifo_head_valid && fifo_head.beat.eop));
      reach_buffered_cut : assert (!(launch && !armed_q && launch_cut));
    end
  end

  assign frame_gap = !in_frame_q && !launch;

  // The RAM models keep fewer rows than the FIFO, which is exact while the
  // FIFO's RAM holds no more words than the model has rows
  always_comb begin
    if (rst_n) begin
      underrun_rows_kept : assert (u_fifo.ram_count_q <= 10'(`TG_FORMAL_RAM_ROWS));
    end
  end

  assign underrun = (launch && !head_header) || (in_frame_q && frame_cut_q && strobe && !fifo_head_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_idle <= 1'b0;
    end else begin
      egress_idle <= fifo_empty && !xbar_egress_beat.valid && !in_frame_q && !armed_q &&
          !arb_egress_launch.valid && !NEVER_IDLE;
    end
  end

endmodule
