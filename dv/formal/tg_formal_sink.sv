// Egress of one line port for the proofs: the real egress FIFO, drained by a
// model of the editor and framer that takes one word on each strobe of the
// port's pattern. A frame launches by the same rule as the framer's, and a
// strobe inside a cut-through frame that finds the FIFO empty is an underrun.
module tg_formal_sink
  import tg_pkg::*;
  import tg_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_speed_e speed,
    input logic [CYCLE_W-1:0] cycle_now,
    input logic [5:0] phase,

    input tg_launch_t arb_egress_launch,
    input tg_xout_t xbar_egress_beat,
    output logic egress_room,
    output logic egress_idle,

    output logic underrun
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

  assign prefill_with_header = fifo_head.prefill_words + 1'b1;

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

  assign head_header = fifo_head_valid && fifo_head.beat.hdr;
  assign elapsed = cycle_now - armed_sof_q;
  assign due = (armed_speed_q == SPEED_25G) ? (elapsed >= CYCLE_W'(L_LAUNCH_25G)) :
      (elapsed >= CYCLE_W'(L_LAUNCH_10G));

  always_comb begin
    if (armed_q) begin
      launch = !in_frame_q && strobe && due;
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
    end else begin
      if (arb_egress_launch.valid) begin
        armed_q <= 1'b1;
        armed_speed_q <= arb_egress_launch.src_speed;
        armed_sof_q <= arb_egress_launch.sof_cycle;
      end else if (launch) begin
        armed_q <= 1'b0;
      end
      if (launch) begin
        in_frame_q  <= 1'b1;
        frame_cut_q <= launch_cut;
      end else if (fifo_pop && fifo_head.beat.eop) begin
        in_frame_q <= 1'b0;
      end
    end
  end

  // A cut-through copy that ends, for the reach task of the proofs
  always_comb begin
    if (rst_n) begin
      reach_cut_through_end :
      assert (!(in_frame_q && frame_cut_q && strobe && fifo_head_valid && fifo_head.beat.eop));
    end
  end

  assign underrun = (launch && !head_header) || (in_frame_q && frame_cut_q && strobe && !fifo_head_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_idle <= 1'b0;
    end else begin
      egress_idle <= fifo_empty && !xbar_egress_beat.valid && !in_frame_q && !armed_q &&
          !arb_egress_launch.valid;
    end
  end

endmodule
