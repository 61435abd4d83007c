// One cut-through bypass unit of an ingress. From a header beat that it is
// given we collect the frame's beats in a short holding FIFO until the
// fast-path answer is known. Once granted, held beats drain ahead of
// everything else and later beats pass straight through. The end beat waits
// for the final decision so that it can carry the stomp map.
module tg_ibm_bypass
  import tg_pkg::*;
  import tg_ibm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic rx_beat_valid,
    input tg_beat_t rx_beat,
    // Take the header beat on rx_beat as the start of a new frame
    input logic rx_header_take,
    input logic collect_enable,

    // Fast-path request
    input logic bypass_req,
    input logic bypass_abandon,
    input tg_meta_t bypass_meta,
    input logic fast_grant_valid,

    // Final decision
    input logic bypass_decide,
    input logic [NUM_XPORTS-1:0] bypass_stomp,

    output logic bypass_free,
    output logic bypass_collecting,
    output logic bypass_active,
    output logic bypass_ending,

    output logic bypass_out_valid,
    output tg_xin_t bypass_out
);

  typedef enum logic [1:0] {
    BYPASS_IDLE,
    BYPASS_COLLECT,
    BYPASS_WAIT_GRANT,
    BYPASS_ACTIVE
  } tg_bypass_state_e;

  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);

  tg_bypass_state_e state_q;
  tg_meta_t meta_q;
  logic decided_q;
  logic [NUM_XPORTS-1:0] stomp_q;
  logic eop_in_q;
  logic overflow_q;

  logic hold_flush;
  logic hold_push;
  logic hold_pop;
  tg_beat_t hold_head;
  logic [HOLD_COUNT_W-1:0] hold_count;
  logic hold_empty;
  logic hold_full;

  logic rx_frame_beat;
  logic rx_start;
  logic grant_wait;
  logic direct;
  logic source_valid;
  tg_beat_t source_beat;
  logic end_held;

  // A unit can take the next header while it is idle or collecting, and also
  // in the cycle in which its decided end beat drains from the holding FIFO
  assign bypass_free = (state_q == BYPASS_IDLE) || (state_q == BYPASS_COLLECT) || bypass_ending;
  assign rx_start = rx_header_take && collect_enable && bypass_free;
  assign grant_wait = (state_q == BYPASS_WAIT_GRANT);
  assign rx_frame_beat = rx_beat_valid && !rx_beat.hdr && !eop_in_q && (state_q != BYPASS_IDLE);

  // Output source
  assign direct = (state_q == BYPASS_ACTIVE) && hold_empty && rx_frame_beat;
  assign source_valid = (state_q == BYPASS_ACTIVE) && (!hold_empty || rx_frame_beat);
  assign source_beat = hold_empty ? rx_beat : hold_head;
  assign end_held = source_beat.eop && !decided_q && !bypass_decide;

  assign bypass_out_valid = source_valid && !end_held;
  always_comb begin
    bypass_out = '0;
    bypass_out.valid = bypass_out_valid;
    bypass_out.stream = BYPASS_STREAM;
    bypass_out.meta = meta_q;
    bypass_out.beat = source_beat;
    if (source_beat.eop) begin
      bypass_out.stomp_map = decided_q ? stomp_q : bypass_stomp;
    end
  end

  // Holding FIFO
  assign hold_flush = rx_start || ((state_q == BYPASS_COLLECT) && bypass_abandon) ||
      (grant_wait && !fast_grant_valid);
  assign hold_push = rx_start ||
      (rx_frame_beat && !(direct && bypass_out_valid) && (!hold_full || hold_pop));
  assign hold_pop = (state_q == BYPASS_ACTIVE) && !hold_empty && bypass_out_valid;

  tg_ibm_fifo #(
      .WIDTH($bits(tg_beat_t)),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .flush(hold_flush),
      .push(hold_push && (rx_start || !hold_flush)),
      .push_data(rx_beat),
      .pop(hold_pop),
      .head_data(hold_head),
      .count(hold_count),
      .empty(hold_empty),
      .full(hold_full)
  );

  // One more beat can arrive while the grant is awaited
  assign bypass_collecting = (state_q == BYPASS_COLLECT) && !overflow_q &&
      (hold_count < HOLD_COUNT_W'(HOLD_DEPTH - 1));
  assign bypass_active = (state_q == BYPASS_ACTIVE);
  // Only an end beat drained from the holding FIFO counts as ending. One that
  // passes straight from the receive beat comes too late in the cycle for the
  // fast request that it would let through.
  assign bypass_ending = (state_q == BYPASS_ACTIVE) && !hold_empty && hold_head.eop && decided_q;

  // Bypass state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BYPASS_IDLE;
      meta_q <= '0;
      decided_q <= 1'b0;
      stomp_q <= '0;
      eop_in_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      if (rx_frame_beat && rx_beat.eop) begin
        eop_in_q <= 1'b1;
      end
      if (rx_frame_beat && hold_full && !hold_pop) begin
        overflow_q <= 1'b1;
      end

      unique case (state_q)
        BYPASS_IDLE: ;
        BYPASS_COLLECT: begin
          if (bypass_req) begin
            state_q <= BYPASS_WAIT_GRANT;
            meta_q  <= bypass_meta;
          end else if (bypass_abandon) begin
            state_q <= BYPASS_IDLE;
          end
        end
        BYPASS_WAIT_GRANT: begin
          if (fast_grant_valid) begin
            state_q <= BYPASS_ACTIVE;
          end else begin
            state_q <= BYPASS_IDLE;
          end
        end
        BYPASS_ACTIVE: begin
          if (bypass_out_valid && source_beat.eop) begin
            state_q <= BYPASS_IDLE;
          end
        end
        default: state_q <= BYPASS_IDLE;
      endcase

      if (bypass_decide && (state_q != BYPASS_IDLE)) begin
        decided_q <= 1'b1;
        stomp_q   <= bypass_stomp;
      end

      if (rx_start) begin
        state_q <= BYPASS_COLLECT;
        decided_q <= 1'b0;
        stomp_q <= '0;
        eop_in_q <= 1'b0;
        overflow_q <= 1'b0;
      end
    end
  end

endmodule
