// Receive stream and forwarding result of one ingress, built from free inputs.
// A frame is a header beat and its data beats, one data beat on each cycle of
// the port's valid pattern, and its result comes as an optional early decision
// at 10G and one final decision before the next header. Every beat carries
// the frame's sequence number in its low data bits, so that the harness can
// follow each frame to its egresses.
module tg_formal_source
  import tg_pkg::*;
#(
    parameter int unsigned PORT  = 0,
    parameter int unsigned SEQ_W = 4,
    // Mark one frame and one later frame in the two top sequence bits
    parameter bit MARKS = 1'b0,
    // Results name only line ports below this one
    parameter int unsigned EGRESS_PORTS = NUM_PORTS,
    // Frames sent after reset, without a limit when zero
    parameter int unsigned FRAME_LIMIT = 0
) (
    input logic clk,
    input logic rst_n,

    input tg_speed_e speed,
    input logic [LEN_W-1:0] mtu,
    input logic [CYCLE_W-1:0] cycle_now,
    input logic [5:0] phase,
    // Whether a frame may start in this cycle
    input logic start_allowed,

    // Free choices
    input logic any_start,
    input logic any_end,
    input logic [NBYTES_W-1:0] any_nbytes,
    input logic any_err,
    input logic [2:0] any_sof_delay,
    input logic any_fwd,
    input logic any_final,
    input logic any_drop,
    input logic any_mc_class,
    input logic [NUM_XPORTS-1:0] any_port_map,
    input logic any_mark,

    output logic rx_beat_valid,
    output tg_beat_t rx_beat,
    output logic [CYCLE_W-1:0] rx_sof_cycle,
    output tg_fwd_t fwd,

    // Frame facts for the harness
    output logic [SEQ_W-1:0] frame_seq,
    output logic frame_last,
    output logic [WORD_CNT_W-1:0] frame_words,
    output logic frame_decision,
    output logic frame_mc_class,
    output logic frame_gap,
    output logic mark_first_class,
    output logic mark_second_class
);

  // The receive MAC hands over a header one to three cycles after its /S/
  // cycle and the first data word (DA and SA) by cycle 5. The first
  // forwarding result comes seven or eight cycles after /S/, the second when
  // the table copy serves the paired port first. At 25G it is final. At 10G
  // it is the early decision unless the frame is parsed, and the final one
  // comes two or three cycles after the third data word or the end, which
  // is when the parser is done.
  localparam int unsigned SOF_DELAY_MIN = 1;
  localparam int unsigned SOF_DELAY_MAX = 3;
  localparam int unsigned FIRST_DATA_MAX = 5;
  localparam int unsigned FIRST_RESULT_MIN = 7;
  localparam int unsigned FIRST_RESULT_MAX = 8;
  localparam int unsigned PARSED_RESULT_MIN = 2;
  localparam int unsigned PARSED_RESULT_MAX = 3;
  localparam int unsigned PARSE_WORDS = 3;

  localparam logic [NUM_XPORTS-1:0] LINE_PORTS = ~(NUM_XPORTS'(1) << CPU_PORT);
  localparam logic [NUM_XPORTS-1:0] SELF = NUM_XPORTS'(1) << PORT;
  localparam logic [NUM_XPORTS-1:0] NAMED = (NUM_XPORTS'(1) << EGRESS_PORTS) - 1'b1;

  // Valid pattern
  logic slot;

  tg_formal_pattern u_pattern (
      .clk  (clk),
      .rst_n(rst_n),
      .speed(speed),
      .phase(phase),
      .slot (slot)
  );

  // Frame count
  localparam int unsigned FRAME_COUNT_W = (FRAME_LIMIT > 1) ? $clog2(FRAME_LIMIT + 1) : 1;
  logic [FRAME_COUNT_W-1:0] frame_count_q;
  logic limit_reached;

  assign limit_reached = (FRAME_LIMIT != 0) && (frame_count_q == FRAME_COUNT_W'(FRAME_LIMIT));

  // Frame state
  logic body_q;
  logic decided_q;
  logic early_q;
  logic [SEQ_W-1:0] seq_q;
  logic [SEQ_W-1:0] next_seq_q;
  logic class_q;
  logic first_q;
  logic gap_q;
  logic parsed_q;
  logic [CYCLE_W-1:0] parsed_cycle_q;
  logic [CYCLE_W-1:0] sof_q;
  logic [WORD_CNT_W-1:0] beats_q;
  logic [WORD_CNT_W-1:0] mtu_words;
  tg_speed_e frame_speed_q;
  logic header;
  logic data;
  logic last;
  logic short_frame;

  assign mtu_words = WORD_CNT_W'((mtu + LEN_W'(15)) >> 4);
  // The gap and preamble before a frame take at least one cycle of the
  // pattern, and the header itself comes on any cycle
  assign header = rst_n && !body_q && decided_q && !gap_q && any_start && start_allowed &&
      !limit_reached;
  assign data = body_q && slot;
  assign last = data && (any_end || (beats_q + 1'b1 == mtu_words));
  assign short_frame = (LEN_W'(beats_q) << 4) + LEN_W'(any_nbytes) < LEN_W'(FRAME_MIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '0;
    end else if (header && FRAME_LIMIT != 0) begin
      frame_count_q <= frame_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_q <= 1'b0;
      decided_q <= 1'b1;
      early_q <= 1'b0;
      seq_q <= '0;
      next_seq_q <= '0;
      class_q <= 1'b0;
      first_q <= 1'b0;
      gap_q <= 1'b0;
      parsed_q <= 1'b0;
      parsed_cycle_q <= '0;
      sof_q <= '0;
      beats_q <= '0;
      frame_speed_q <= SPEED_10G;
    end else begin
      if (header) begin
        body_q <= 1'b1;
        decided_q <= 1'b0;
        early_q <= 1'b0;
        beats_q <= '0;
        seq_q <= next_seq_q;
        next_seq_q <= next_seq_q + 1'b1;
        first_q <= 1'b1;
        parsed_q <= 1'b0;
        sof_q <= rx_sof_cycle;
        frame_speed_q <= speed;
      end else if (data) begin
        beats_q <= beats_q + 1'b1;
        if (!parsed_q && (last || beats_q == WORD_CNT_W'(PARSE_WORDS - 1))) begin
          parsed_q <= 1'b1;
          parsed_cycle_q <= cycle_now;
        end
        if (last) begin
          body_q <= 1'b0;
        end
      end
      if (data && last) begin
        gap_q <= 1'b1;
      end else if (slot) begin
        gap_q <= 1'b0;
      end
      if (fwd.valid) begin
        first_q <= 1'b0;
      end
      if (fwd.valid && fwd.final_decision) begin
        decided_q <= 1'b1;
      end
      if (fwd.valid && !fwd.final_decision) begin
        early_q <= 1'b1;
        class_q <= any_mc_class;
      end
    end
  end

  // Marked frames. The first mark falls on any frame, the second on any later
  // one, and each frame's class comes with its first decision.
  logic first_chosen_q;
  logic second_chosen_q;
  logic frame_first_q;
  logic frame_second_q;
  logic first_class_q;
  logic second_class_q;
  logic mark_first_now;
  logic mark_second_now;

  assign mark_first_now = MARKS && !first_chosen_q && any_mark;
  assign mark_second_now = MARKS && first_chosen_q && !second_chosen_q && any_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_chosen_q <= 1'b0;
      second_chosen_q <= 1'b0;
      frame_first_q <= 1'b0;
      frame_second_q <= 1'b0;
      first_class_q <= 1'b0;
      second_class_q <= 1'b0;
    end else begin
      if (header) begin
        first_chosen_q <= first_chosen_q || mark_first_now;
        second_chosen_q <= second_chosen_q || mark_second_now;
        frame_first_q <= mark_first_now;
        frame_second_q <= mark_second_now;
      end
      if (fwd.valid && first_q && frame_first_q) begin
        first_class_q <= any_mc_class;
      end
      if (fwd.valid && first_q && frame_second_q) begin
        second_class_q <= any_mc_class;
      end
    end
  end

  assign mark_first_class = first_class_q;
  assign mark_second_class = second_class_q;

  // Beats
  always_comb begin
    rx_beat = '0;
    rx_beat.hdr = header;
    rx_beat.sop = data && (beats_q == '0);
    rx_beat.eop = last;
    rx_beat.err = last && (any_err || short_frame);
    rx_beat.nbytes = last ? any_nbytes : NBYTES_W'(LANES);
    rx_beat.data[SEQ_W-1:0] = header ? next_seq_q : seq_q;
    if (MARKS) begin
      rx_beat.data[SEQ_W-1] = header ? mark_first_now : frame_first_q;
      rx_beat.data[SEQ_W-2] = header ? mark_second_now : frame_second_q;
    end
  end

  assign rx_beat_valid = header || data;
  assign rx_sof_cycle  = cycle_now - CYCLE_W'(any_sof_delay);

  // Forwarding result, never in the header cycle and never for a second
  // frame, with an early decision at 10G only
  logic fwd_open;
  logic [CYCLE_W-1:0] since_sof;
  logic [CYCLE_W-1:0] since_parsed;
  logic final_ok;
  logic final_due;
  assign since_sof = cycle_now - sof_q;
  assign since_parsed = cycle_now - parsed_cycle_q;
  assign final_ok = (frame_speed_q == SPEED_25G) ? first_q :
      (parsed_q && since_parsed >= CYCLE_W'(PARSED_RESULT_MIN));
  assign final_due = (frame_speed_q == SPEED_10G) && !decided_q && parsed_q &&
      since_parsed >= CYCLE_W'(PARSED_RESULT_MAX) && since_sof >= CYCLE_W'(FIRST_RESULT_MAX);
  assign fwd_open = !decided_q && (beats_q != '0) &&
      (!first_q || since_sof >= CYCLE_W'(FIRST_RESULT_MIN));

  always_comb begin
    fwd = '0;
    fwd.valid = any_fwd && fwd_open &&
        (any_final ? final_ok : (frame_speed_q == SPEED_10G && first_q));
    fwd.final_decision = any_final;
    fwd.drop = any_drop;
    fwd.mc_class = any_mc_class;
    fwd.port_map = any_drop ? '0 : (any_port_map & LINE_PORTS & NAMED & ~SELF);
  end

  // Free choices that the stream depends on
  always_comb begin
    if (rst_n) begin
      assume (any_nbytes >= NBYTES_W'(1) && any_nbytes <= NBYTES_W'(LANES));
      assume (any_sof_delay >= 3'(SOF_DELAY_MIN) && any_sof_delay <= 3'(SOF_DELAY_MAX));
      assume (!first_q || fwd.valid || since_sof < CYCLE_W'(FIRST_RESULT_MAX));
      assume (!final_due || (fwd.valid && fwd.final_decision));
      assume (!(body_q && beats_q == '0) || data || since_sof < CYCLE_W'(FIRST_DATA_MAX));
      // The class is the DA's, so the early and final decisions agree on it
      assume (!(early_q && any_fwd) || any_mc_class == class_q);
    end
  end

  assign frame_seq = seq_q;
  assign frame_last = last;
  assign frame_words = beats_q + 1'b1;
  assign frame_decision = fwd.valid;
  assign frame_mc_class = any_mc_class;
  assign frame_gap = !body_q;

endmodule
