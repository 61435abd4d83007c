// Read streams and crossbar input of one ingress. Each granted stream reads
// its frame word by word, never past the last committed word, into a small
// prefetch FIFO. One RAM read is issued a cycle, round-robin, skipping the
// bank the writer holds. The crossbar input takes the bypass beat first, then
// the streams whose egresses all show room, round-robin. A stream that has
// issued its last word can be handed the next head of its queue, and then
// keeps its egresses and goes on reading without a release. A unicast stream
// that will not chain tells the arbiter early that it is ending, and a stream
// granted behind such a copy reads ahead but sends nothing until its go.
// A stream that alone reads its frame returns each page but the first once it
// has issued the first read of the next one.
module tg_ibm_reader
  import tg_pkg::*;
  import tg_ibm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_ibm_start_t stream_start,
    // The class and egresses of a chained copy are already the stream's own
    // verilator lint_off UNUSEDSIGNAL
    input tg_ibm_chain_t stream_chain,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_XPORTS-1:0] egress_fast_map,
    input logic ingress_fast,
    // The reader takes only the hold of a grant, and the go and unicast chain
    // map of the arbiter's notice
    // verilator lint_off UNUSEDSIGNAL
    input tg_grant_t arb_ibm_grant,
    input tg_chain_t arb_ibm_chain,
    // verilator lint_on UNUSEDSIGNAL
    input logic [PAGE_W-1:0] page_link[PAGES],
    input tg_ibm_frame_state_t frame_state[PAGES],

    // Frame facts, one cycle after the read
    output logic info_read,
    output logic [PAGE_W-1:0] info_read_frame,
    input tg_ibm_frame_info_t info_read_data,

    // Buffer
    input logic bank_write_valid,
    input logic [BANK_W-1:0] bank_write_bank,
    output logic read_valid,
    output logic [BUF_ADDR_W-1:0] read_addr,
    input logic [DATA_W-1:0] read_data,

    // Bypass
    input logic bypass_out_valid,
    input tg_xin_t bypass_out,
    input logic bypass_active,

    input logic [NUM_XPORTS-1:0] egress_room_map,
    output tg_xin_t ibm_xbar_beat,
    output tg_release_t ibm_arb_release,

    output logic stream_free,
    output tg_ibm_frame_event_t stream_end_event,

    // Sole readers and the pages they have passed
    input logic stream_sole_valid,
    input logic [STREAM_W-1:0] stream_sole_stream,
    output logic read_free_valid,
    output logic [PAGE_W-1:0] read_free_page,

    // Streams ready for a chained copy, and their egress
    output logic [READ_STREAMS-1:0] chain_want,
    output logic [PORT_W-1:0] chain_port[READ_STREAMS],
    output logic [READ_STREAMS-1:0] chain_mc,
    output logic [NUM_XPORTS-1:0] chain_map[READ_STREAMS],

    // Read issue, for the checker
    output logic [PAGE_W-1:0] read_frame,
    output logic [WORD_CNT_W-1:0] read_word
);

  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned CHAIN_COUNT_W = $clog2(CHAIN_WORDS + 1);

  // Read stream numbers wrap below the bypass stream
  function automatic logic [STREAM_W-1:0] stream_after(input logic [STREAM_W-1:0] stream,
                                                       input int unsigned step);
    int unsigned sum;
    sum = int'(stream) + step;
    if (sum >= READ_STREAMS) begin
      sum = sum - READ_STREAMS;
    end
    return STREAM_W'(sum);
  endfunction

  logic [READ_STREAMS-1:0] stream_active_q;
  logic [READ_STREAMS-1:0] stream_empty_q;
  logic [READ_STREAMS-1:0] stream_issued_last_q;
  logic [READ_STREAMS-1:0] stream_cpu_q;
  logic [PAGE_W-1:0] stream_frame_q[READ_STREAMS];
  logic [NUM_XPORTS-1:0] stream_map_q[READ_STREAMS];
  tg_meta_t stream_meta_q[READ_STREAMS];
  logic [WORD_CNT_W-1:0] stream_word_q[READ_STREAMS];
  logic [PAGE_W-1:0] stream_page_q[READ_STREAMS];
  logic [STREAM_W-1:0] issue_pointer_q;
  logic [STREAM_W-1:0] out_pointer_q;

  // Chaining. The issue side moves to the chained frame while the last beats
  // of the previous one still wait in the prefetch FIFO, so the frame and
  // header facts of the beats leaving are kept apart until its end beat.
  logic [READ_STREAMS-1:0] stream_voq_q;
  logic [PORT_W-1:0] stream_port_q[READ_STREAMS];
  logic [READ_STREAMS-1:0] stream_chained_q;
  logic [READ_STREAMS-1:0] stream_fast_q;
  logic [CHAIN_COUNT_W-1:0] stream_read_words_q[READ_STREAMS];
  logic [PAGE_W-1:0] stream_out_frame_q[READ_STREAMS];
  tg_meta_t stream_next_meta_q[READ_STREAMS];

  // Raised prefill of each stream's current and chained frame, sent instead
  // of the header's once the stream's egress runs faster than at its grant
  logic [WORD_CNT_W-1:0] stream_raised_words_q[READ_STREAMS];
  logic [WORD_CNT_W-1:0] stream_next_raised_words_q[READ_STREAMS];
  logic [READ_STREAMS-1:0] stream_raised_q;
  logic [READ_STREAMS-1:0] stream_raise_now;

  // Handover
  logic [READ_STREAMS-1:0] stream_hold_q;
  logic [READ_STREAMS-1:0] stream_held;
  logic [READ_STREAMS-1:0] stream_ending_q;
  logic [READ_STREAMS-1:0] ending_ready;
  logic [STREAM_W-1:0] ending_pick;

  // Meta load, a cycle after the start
  logic load_valid_q;
  logic [STREAM_W-1:0] load_stream_q;
  logic load_fast_q;
  logic load_cpu_q;
  logic load_cut_q;
  logic load_next;

  // Read in flight
  logic issue_valid_q;
  logic [STREAM_W-1:0] issue_stream_q;
  tg_beat_t issue_beat_q;

  logic [READ_STREAMS-1:0] fifo_push;
  logic [READ_STREAMS-1:0] fifo_pop;
  tg_beat_t fifo_head[READ_STREAMS];
  logic [PREFETCH_COUNT_W-1:0] fifo_count[READ_STREAMS];
  logic [READ_STREAMS-1:0] fifo_empty;
  // The issue credit keeps the prefetch FIFOs from filling up
  // verilator lint_off UNUSEDSIGNAL
  logic [READ_STREAMS-1:0] fifo_full;
  // verilator lint_on UNUSEDSIGNAL
  tg_beat_t fifo_push_beat;

  always_comb begin
    fifo_push_beat = issue_beat_q;
    fifo_push_beat.data = read_data;
  end

  for (genvar stream = 0; stream < READ_STREAMS; stream++) begin : g_prefetch
    assign fifo_push[stream] = issue_valid_q && (issue_stream_q == STREAM_W'(stream));

    tg_ibm_fifo #(
        .WIDTH($bits(tg_beat_t)),
        .DEPTH(PREFETCH_DEPTH)
    ) u_prefetch (
        .clk(clk),
        .rst_n(rst_n),
        .flush(1'b0),
        .push(fifo_push[stream]),
        .push_data(fifo_push_beat),
        .pop(fifo_pop[stream]),
        .head_data(fifo_head[stream]),
        .count(fifo_count[stream]),
        .empty(fifo_empty[stream]),
        .full(fifo_full[stream])
    );
  end

  // Read issue
  logic [READ_STREAMS-1:0] issue_ready;
  logic [READ_STREAMS-1:0] reads_fit;
  logic issue_any;
  logic [STREAM_W-1:0] issue_pick;
  logic [PAGE_W-1:0] issue_frame;
  logic [WORD_CNT_W-1:0] issue_word;
  logic [PAGE_W-1:0] issue_page;
  // An issued word needs only the end flags and the word count of its frame
  // verilator lint_off UNUSEDSIGNAL
  tg_ibm_frame_state_t issue_state;
  // verilator lint_on UNUSEDSIGNAL
  tg_beat_t issue_beat;
  logic issue_blank;

  // The issue test reads only the word count of each stream's frame
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      tg_ibm_frame_state_t state;
      logic [WORD_CNT_W-1:0] word;
      logic [WORD_CNT_W-1:0] left;
      logic [PREFETCH_COUNT_W:0] used;
      state = frame_state[stream_frame_q[stream]];
      word = stream_word_q[stream];
      used = (PREFETCH_COUNT_W + 1)'(fifo_count[stream]) +
          (PREFETCH_COUNT_W + 1)'(fifo_push[stream]);
      // A complete frame whose last word went out before its end was known
      // still owes the empty end beat
      left = (word == state.words) ? WORD_CNT_W'(1) : state.words - word;
      issue_ready[stream] = stream_active_q[stream] && !stream_empty_q[stream] &&
          !stream_issued_last_q[stream] && ((word < state.words) || state.complete) &&
          (used < (PREFETCH_COUNT_W + 1)'(PREFETCH_DEPTH)) &&
          !(bank_write_valid && (word[BANK_W-1:0] == bank_write_bank));
      // Every word left to read of a whole frame has room in the prefetch FIFO
      reads_fit[stream] = state.complete && (word <= state.words) &&
          (left <= WORD_CNT_W'(PREFETCH_DEPTH)) &&
          (WORD_CNT_W'(used) + left <= WORD_CNT_W'(PREFETCH_DEPTH));
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  assign issue_any = issue_ready != '0;
  always_comb begin
    issue_pick = issue_pointer_q;
    for (int step = READ_STREAMS - 1; step >= 0; step--) begin
      logic [STREAM_W-1:0] candidate;
      candidate = stream_after(issue_pointer_q, step);
      if (issue_ready[candidate]) begin
        issue_pick = candidate;
      end
    end
  end

  assign issue_frame = stream_frame_q[issue_pick];
  assign issue_word  = stream_word_q[issue_pick];
  assign issue_state = frame_state[issue_frame];
  always_comb begin
    if (issue_word == '0) begin
      issue_page = issue_frame;
    end else if (issue_word[PAGE_OFFSET_W-1:0] == '0) begin
      issue_page = page_link[stream_page_q[issue_pick]];
    end else begin
      issue_page = stream_page_q[issue_pick];
    end
  end

  // The empty end beat reads nothing, because the page after the last may
  // already belong to another frame
  assign issue_blank = issue_word == issue_state.words;

  always_comb begin
    issue_beat = '0;
    issue_beat.hdr = issue_word == '0;
    issue_beat.sop = issue_word == WORD_CNT_W'(1);
    issue_beat.eop = issue_blank ||
        (issue_state.complete && (issue_word == issue_state.words - WORD_CNT_W'(1)));
    issue_beat.err = issue_beat.eop && issue_state.bad;
    issue_beat.nbytes = issue_blank ? '0 : issue_beat.eop ? issue_state.nbytes : NBYTES_W'(LANES);
  end

  assign read_valid = issue_any && !issue_blank;
  assign read_addr  = {issue_page, issue_word[PAGE_OFFSET_W-1:0]};
  assign read_frame = issue_frame;
  assign read_word  = issue_word;

  // Pages passed by a sole stream, returned a cycle after the read that
  // leaves them. The first page names the frame and the last one is left to
  // the page walk, so the read that moves past the first page and an empty
  // end beat free nothing.
  logic [READ_STREAMS-1:0] stream_sole_q;
  logic issue_free;
  logic read_free_q;
  logic [PAGE_W-1:0] read_free_page_q;

  assign issue_free = issue_any && stream_sole_q[issue_pick] && !issue_blank &&
      (issue_word[PAGE_OFFSET_W-1:0] == '0) &&
      (issue_word[WORD_CNT_W-1:PAGE_OFFSET_W] > (WORD_CNT_W - PAGE_OFFSET_W)'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_sole_q <= '0;
      read_free_q <= 1'b0;
      read_free_page_q <= '0;
    end else begin
      read_free_q <= issue_free;
      if (issue_free) begin
        read_free_page_q <= stream_page_q[issue_pick];
      end
      if (stream_start.valid) begin
        stream_sole_q[stream_start.stream] <= 1'b0;
      end
      if (stream_chain.valid) begin
        stream_sole_q[stream_chain.stream] <= 1'b0;
      end
      if (stream_sole_valid) begin
        stream_sole_q[stream_sole_stream] <= 1'b1;
      end
    end
  end

  assign read_free_valid = read_free_q;
  assign read_free_page  = read_free_page_q;

  // Crossbar input
  logic [READ_STREAMS-1:0] out_ready;
  logic out_any;
  logic [STREAM_W-1:0] out_pick;
  logic out_last;
  logic [READ_STREAMS-1:0] empty_pending;
  logic empty_release;
  logic [STREAM_W-1:0] empty_pick;
  logic out_chain_now;
  logic out_keep;

  always_comb begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      out_ready[stream] = stream_active_q[stream] && !fifo_empty[stream] && !stream_held[stream] &&
          ((stream_map_q[stream] & ~egress_room_map) == '0);
    end
  end

  // A stream to the CPU takes its turn like the others. The arbiter charges it
  // the 10G read rate, so the prefill rule still holds.
  assign out_any = !bypass_out_valid && (out_ready != '0);
  always_comb begin
    out_pick = out_pointer_q;
    for (int step = READ_STREAMS - 1; step >= 0; step--) begin
      logic [STREAM_W-1:0] candidate;
      candidate = stream_after(out_pointer_q, step);
      if (out_ready[candidate]) begin
        out_pick = candidate;
      end
    end
  end
  assign out_last = out_any && fifo_head[out_pick].eop;

  // A stream whose end beat leaves stays open when a chained frame follows
  assign out_chain_now = stream_chain.valid && (stream_chain.stream == out_pick);
  assign out_keep = stream_chained_q[out_pick] || out_chain_now;

  always_comb begin
    fifo_pop = '0;
    if (out_any) begin
      fifo_pop[out_pick] = 1'b1;
    end
  end

  // An empty stream is released no sooner than two cycles after its grant, so
  // the arbiter's request register no longer holds the dropped head.
  logic [READ_STREAMS-1:0] load_new;

  always_comb begin
    load_new = '0;
    if (load_valid_q) begin
      load_new[load_stream_q] = 1'b1;
    end
  end

  assign empty_pending = stream_active_q & stream_empty_q & ~stream_held & ~load_new;
  always_comb begin
    empty_pick = '0;
    for (int stream = READ_STREAMS - 1; stream >= 0; stream--) begin
      if (empty_pending[stream]) begin
        empty_pick = STREAM_W'(stream);
      end
    end
  end
  assign empty_release = (empty_pending != '0) && !out_last &&
      !(bypass_out_valid && bypass_out.beat.eop);

  always_comb begin
    ibm_xbar_beat   = '0;
    ibm_arb_release = '0;
    if (bypass_out_valid) begin
      ibm_xbar_beat = bypass_out;
      if (bypass_out.beat.eop) begin
        ibm_arb_release.valid  = 1'b1;
        ibm_arb_release.stream = BYPASS_STREAM;
      end
    end else if (out_any) begin
      ibm_xbar_beat.valid  = 1'b1;
      ibm_xbar_beat.stream = out_pick;
      ibm_xbar_beat.meta   = stream_meta_q[out_pick];
      if (stream_raised_q[out_pick]) begin
        ibm_xbar_beat.meta.prefill_words = stream_raised_words_q[out_pick];
      end
      ibm_xbar_beat.beat = fifo_head[out_pick];
      if (out_last && !out_keep) begin
        ibm_arb_release.valid  = 1'b1;
        ibm_arb_release.stream = out_pick;
      end
    end
    if (empty_release) begin
      ibm_arb_release.valid  = 1'b1;
      ibm_arb_release.stream = empty_pick;
    end
    ibm_arb_release.ending = ending_ready != '0;
    ibm_arb_release.ending_stream = ending_pick;
  end

  // Held streams. The go may come in the cycle of the grant, and it lets the
  // stream send in its own cycle, so the header follows the end beat of the
  // previous copy at once.
  always_comb begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      logic hold_set;
      hold_set = arb_ibm_grant.valid && arb_ibm_grant.hold &&
          (arb_ibm_grant.stream == STREAM_W'(stream));
      stream_held[stream] = (stream_hold_q[stream] || hold_set) && !arb_ibm_chain.go[stream];
    end
  end

  // Ending notice, once per copy, from the cycle in which every word left to
  // read fits the prefetch FIFO. Those words are then read within a few
  // cycles whatever the egress does, before the next stream of the ingress can
  // have read its prefill, so the read budget can come back. The notice is
  // given only while the arbiter keeps the egress closed to chaining, which
  // the queues also read, so a stream that has given it can no longer chain.
  always_comb begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      ending_ready[stream] = stream_active_q[stream] && !stream_empty_q[stream] &&
          !stream_cpu_q[stream] && stream_voq_q[stream] &&
          (stream_issued_last_q[stream] || reads_fit[stream]) &&
          !stream_chained_q[stream] && !stream_held[stream] && !stream_ending_q[stream] &&
          (stream_port_q[stream] != PORT_W'(CPU_PORT)) &&
          !arb_ibm_chain.uc_map[stream_port_q[stream]];
    end
    ending_pick = '0;
    for (int stream = READ_STREAMS - 1; stream >= 0; stream--) begin
      if (ending_ready[stream]) begin
        ending_pick = STREAM_W'(stream);
      end
    end
  end

  assign stream_end_event.valid = out_last;
  assign stream_end_event.frame = stream_out_frame_q[out_pick];

  // A stream's budget and prefill were taken at its grant. An egress raised to
  // 25G since then drains the copy faster than that budget guarantees, so the
  // stream sends the raised prefill from the next cycle on, and keeps doing so
  // until it starts again.
  always_comb begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      stream_raise_now[stream] = stream_active_q[stream] && !stream_cpu_q[stream] &&
          !stream_fast_q[stream] && ((stream_map_q[stream] & egress_fast_map) != '0);
    end
  end

  // Chain offer, once the last word is issued and until the end beat leaves.
  // The read budget was taken at the grant for the egress speed of that time,
  // so a stream whose egresses have changed speed since then is not chained.
  always_comb begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      logic fast_now;
      fast_now = (stream_map_q[stream] & egress_fast_map) != '0;
      chain_want[stream] = stream_active_q[stream] && !stream_empty_q[stream] &&
          !stream_cpu_q[stream] && stream_issued_last_q[stream] && !stream_chained_q[stream] &&
          !stream_ending_q[stream] &&
          (stream_read_words_q[stream] < CHAIN_COUNT_W'(CHAIN_WORDS)) &&
          (fast_now == stream_fast_q[stream]);
      chain_port[stream] = stream_port_q[stream];
      chain_mc[stream] = !stream_voq_q[stream];
      chain_map[stream] = stream_map_q[stream];
    end
  end

  // The bypass stream frees when the draining frame ends
  assign stream_free = !bypass_active;

  // Prefill of a read stream. The egress launches the copy once it holds this
  // many words or the end. A frame of the ingress MTU then cannot underrun at
  // the read rate left to the stream behind the bypass and the other streams.
  function automatic logic [WORD_CNT_W-1:0] prefill_words(
      input logic source_fast, input logic egress_fast, input logic egress_cpu, input logic raised,
      input logic [WORD_CNT_W-1:0] mtu_words);
    localparam int unsigned SCALED_W = WORD_CNT_W + 7;
    logic [SCALED_W-1:0] words;
    logic [SCALED_W-1:0] scaled;
    logic [SCALED_W-1:0] prefill;
    logic [SCALED_W-1:0] limit;
    words = SCALED_W'(mtu_words);
    limit = SCALED_W'(EGRESS_PREFILL_WORDS);
    unique casez ({
      raised, source_fast, egress_fast
    })
      3'b11?:  scaled = words * SCALED_W'(PREFILL_FAST_RAISED);
      3'b10?:  scaled = words * SCALED_W'(PREFILL_SLOW_RAISED);
      3'b011:  scaled = words * SCALED_W'(PREFILL_FAST_TO_FAST);
      3'b010:  scaled = words * SCALED_W'(PREFILL_FAST_TO_SLOW);
      3'b001:  scaled = words * SCALED_W'(PREFILL_SLOW_TO_FAST);
      default: scaled = words * SCALED_W'(PREFILL_SLOW_TO_SLOW);
    endcase
    if (raised && source_fast) begin
      prefill = ((scaled + SCALED_W'(63)) >> 6) + SCALED_W'(PREFILL_SLACK_WORDS);
      limit   = SCALED_W'(EGRESS_RAISED_PREFILL_WORDS);
    end else begin
      prefill = ((scaled + SCALED_W'(15)) >> 4) + SCALED_W'(PREFILL_SLACK_WORDS);
    end
    if (egress_cpu || (prefill > words)) begin
      prefill = words;
    end
    if (prefill > limit) begin
      prefill = limit;
    end
    return WORD_CNT_W'(prefill);
  endfunction

  // The queues never chain in a grant cycle, so the two share the read port
  assign info_read = stream_start.valid || stream_chain.valid;
  assign info_read_frame = stream_chain.valid ? stream_chain.frame : stream_start.frame;

  // Facts of a chained frame wait while the previous frame still leaves
  assign load_next = stream_chained_q[load_stream_q] && !(out_last && (out_pick == load_stream_q));

  // Header facts of a started or chained frame. The bypass share follows the
  // speed the port runs at now, which a COMMIT since the frame's SOF may have
  // raised, so the prefill takes the faster of the two ingress speeds.
  tg_meta_t load_meta;
  logic load_ingress_fast;
  logic [WORD_CNT_W-1:0] load_raised_words;

  assign load_ingress_fast = (info_read_data.speed == SPEED_25G) || ingress_fast;

  always_comb begin
    load_meta = '0;
    load_meta.cut = load_cut_q;
    load_meta.src_speed = info_read_data.speed;
    load_meta.sof_cycle = info_read_data.sof_cycle;
    load_meta.prefill_words =
        prefill_words(load_ingress_fast, load_fast_q, load_cpu_q, 1'b0, info_read_data.mtu_words);
    load_meta.untag_map = info_read_data.untag_map;
    load_meta.cpu_reason = info_read_data.cpu_reason;
    load_meta.vid = info_read_data.vid;
  end

  // A stream granted at 25G is never raised, and a CPU stream waits for its end
  assign load_raised_words = (load_fast_q || load_cpu_q) ? load_meta.prefill_words : prefill_words(
      load_ingress_fast, 1'b1, 1'b0, 1'b1, info_read_data.mtu_words
  );

  // Stream state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active_q <= '0;
      stream_empty_q <= '0;
      stream_issued_last_q <= '0;
      stream_cpu_q <= '0;
      stream_voq_q <= '0;
      stream_chained_q <= '0;
      stream_fast_q <= '0;
      stream_hold_q <= '0;
      stream_ending_q <= '0;
      for (int stream = 0; stream < READ_STREAMS; stream++) begin
        stream_frame_q[stream] <= '0;
        stream_map_q[stream] <= '0;
        stream_meta_q[stream] <= '0;
        stream_word_q[stream] <= '0;
        stream_page_q[stream] <= '0;
        stream_port_q[stream] <= '0;
        stream_read_words_q[stream] <= '0;
        stream_out_frame_q[stream] <= '0;
        stream_next_meta_q[stream] <= '0;
        stream_raised_words_q[stream] <= '0;
        stream_next_raised_words_q[stream] <= '0;
      end
      stream_raised_q <= '0;
      issue_pointer_q <= '0;
      out_pointer_q <= '0;
      issue_valid_q <= 1'b0;
      issue_stream_q <= '0;
      issue_beat_q <= '0;
      load_valid_q <= 1'b0;
      load_stream_q <= '0;
      load_fast_q <= 1'b0;
      load_cpu_q <= 1'b0;
      load_cut_q <= 1'b0;
    end else begin
      stream_hold_q   <= stream_held;
      stream_raised_q <= stream_raised_q | stream_raise_now;
      if (ending_ready != '0) begin
        stream_ending_q[ending_pick] <= 1'b1;
      end

      issue_valid_q <= issue_any;
      if (issue_any) begin
        issue_stream_q <= issue_pick;
        issue_beat_q <= issue_beat;
        issue_pointer_q <= stream_after(issue_pick, 1);
        stream_word_q[issue_pick] <= issue_word + WORD_CNT_W'(1);
        stream_page_q[issue_pick] <= issue_page;
        if (stream_read_words_q[issue_pick] != CHAIN_COUNT_W'(CHAIN_WORDS)) begin
          stream_read_words_q[issue_pick] <= stream_read_words_q[issue_pick] + 1'b1;
        end
        if (issue_beat.eop) begin
          stream_issued_last_q[issue_pick] <= 1'b1;
        end
      end

      if (out_any) begin
        out_pointer_q <= stream_after(out_pick, 1);
        if (out_last && !out_keep) begin
          stream_active_q[out_pick] <= 1'b0;
        end
        if (out_last) begin
          stream_chained_q[out_pick] <= 1'b0;
          stream_out_frame_q[out_pick] <= out_chain_now ? stream_chain.frame :
              stream_frame_q[out_pick];
          if (stream_chained_q[out_pick] && !(load_valid_q && (load_stream_q == out_pick))) begin
            stream_meta_q[out_pick] <= stream_next_meta_q[out_pick];
            stream_raised_words_q[out_pick] <= stream_next_raised_words_q[out_pick];
          end
        end
      end
      if (empty_release) begin
        stream_active_q[empty_pick] <= 1'b0;
      end

      if (stream_start.valid) begin
        stream_active_q[stream_start.stream] <= 1'b1;
        stream_empty_q[stream_start.stream] <= stream_start.empty;
        stream_issued_last_q[stream_start.stream] <= 1'b0;
        stream_cpu_q[stream_start.stream] <= stream_start.port_map[CPU_PORT];
        stream_frame_q[stream_start.stream] <= stream_start.frame;
        stream_map_q[stream_start.stream] <= stream_start.port_map;
        stream_word_q[stream_start.stream] <= '0;
        stream_page_q[stream_start.stream] <= stream_start.frame;
        stream_voq_q[stream_start.stream] <= stream_start.voq;
        stream_port_q[stream_start.stream] <= stream_start.port;
        stream_read_words_q[stream_start.stream] <= '0;
        stream_out_frame_q[stream_start.stream] <= stream_start.frame;
        stream_chained_q[stream_start.stream] <= 1'b0;
        stream_fast_q[stream_start.stream] <= stream_start.rate_fast;
        stream_ending_q[stream_start.stream] <= 1'b0;
        stream_raised_q[stream_start.stream] <= 1'b0;
      end

      // Chained frame on the issue side
      if (stream_chain.valid) begin
        stream_issued_last_q[stream_chain.stream] <= 1'b0;
        stream_frame_q[stream_chain.stream] <= stream_chain.frame;
        stream_word_q[stream_chain.stream] <= '0;
        stream_page_q[stream_chain.stream] <= stream_chain.frame;
        stream_chained_q[stream_chain.stream] <= !(out_last && out_chain_now);
      end

      // The header beat leaves two cycles after the load at the earliest
      load_valid_q <= stream_start.valid || stream_chain.valid;
      if (stream_start.valid) begin
        load_stream_q <= stream_start.stream;
        load_fast_q <= stream_start.rate_fast;
        load_cpu_q <= stream_start.port_map[CPU_PORT];
        load_cut_q <= stream_start.cut;
      end else if (stream_chain.valid) begin
        load_stream_q <= stream_chain.stream;
        load_fast_q <= stream_fast_q[stream_chain.stream];
        load_cpu_q <= 1'b0;
        load_cut_q <= stream_chain.cut;
      end
      if (load_valid_q) begin
        if (load_next) begin
          stream_next_meta_q[load_stream_q] <= load_meta;
          stream_next_raised_words_q[load_stream_q] <= load_raised_words;
        end else begin
          stream_meta_q[load_stream_q] <= load_meta;
          stream_raised_words_q[load_stream_q] <= load_raised_words;
        end
      end
    end
  end

endmodule
