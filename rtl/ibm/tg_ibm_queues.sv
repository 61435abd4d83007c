// Queues and frame references of one ingress. Frames are linked into 33
// VOQs and one multicast queue, and the CPU VOQ has its own link so that a frame
// can also sit on one other queue. Heads are offered to the arbiter, grants
// start read streams, and heads that are bad, disabled or flushed are
// dropped one copy a cycle. A stream that has read its frame may take the
// next head of its queue without a grant, where the arbiter allows it.
// A frame whose last reference goes away is handed to a page walk that
// returns its pages to the free list. A stream that takes a frame nobody else
// still needs returns the pages it has read itself, and the walk then frees
// only the first and the last page.
module tg_ibm_queues
  import tg_pkg::*;
  import tg_ibm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_port_ctl_t ctl,
    // Only the CPU page limit and the cut-through threshold apply here
    // verilator lint_off UNUSEDSIGNAL
    input tg_global_cfg_t global_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_XPORTS-1:0] egress_fast_map,
    input logic [NUM_XPORTS-1:0] egress_enable_map,

    // Frame table
    input logic [PAGE_W-1:0] page_link[PAGES],
    input tg_ibm_frame_state_t frame_state[PAGES],
    input tg_ibm_frame_meta_t frame_meta[PAGES],

    input tg_ibm_enqueue_t enqueue,
    input tg_ibm_frame_event_t sof_event,
    input tg_ibm_frame_event_t alloc_event,
    input tg_ibm_frame_event_t release_event,
    input tg_ibm_frame_event_t stream_end_event,
    input logic [PAGE_W-1:0] current_frame,
    output logic current_refs_one,

    // Arbiter
    output tg_arb_req_t ibm_arb_req,
    // A held grant and the go that ends its wait are the reader's
    // verilator lint_off UNUSEDSIGNAL
    input tg_grant_t arb_ibm_grant,
    // verilator lint_on UNUSEDSIGNAL
    output tg_ibm_start_t stream_start,

    // Chained reads
    // verilator lint_off UNUSEDSIGNAL
    input tg_chain_t arb_ibm_chain,
    // verilator lint_on UNUSEDSIGNAL
    input logic [READ_STREAMS-1:0] chain_want,
    input logic [PORT_W-1:0] chain_port[READ_STREAMS],
    input logic [READ_STREAMS-1:0] chain_mc,
    input logic [NUM_XPORTS-1:0] chain_map[READ_STREAMS],
    output tg_ibm_chain_t stream_chain,

    // Streams that alone read their frame, and the pages they have passed
    output logic stream_sole_valid,
    output logic [STREAM_W-1:0] stream_sole_stream,
    input logic read_free_valid,
    input logic [PAGE_W-1:0] read_free_page,

    // Queue state
    output logic [NUM_XPORTS-1:0] voq_busy_map,
    output logic [NUM_XPORTS-1:0] mc_queue_uc_map,
    output logic [NUM_XPORTS-1:0] mc_queue_mc_map,
    output logic cpu_over,

    // Ports with copies queued here before their last stop ended
    output logic [NUM_XPORTS-1:0] stale_map,
    output logic own_stale,

    // Pages of released frames
    output logic free_push,
    output logic [PAGE_W-1:0] free_push_page,

    output logic drop_disabled
);

  // Queue state
  logic [PAGE_W-1:0] queue_head_q[NUM_QUEUES];
  logic [PAGE_W-1:0] queue_tail_q[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] queue_valid_q;
  logic [PAGE_W-1:0] next_frame_q[PAGES];
  logic [PAGE_W-1:0] next_cpu_q[PAGES];
  logic [NUM_XPORTS-1:0] mc_residual_q[PAGES];
  logic [PAGES-1:0] mc_class_q;
  logic [PAGES-1:0] in_cpu_queue_q;
  logic [PAGE_CNT_W-1:0] mc_queue_uc_count_q[NUM_XPORTS];
  logic [PAGE_CNT_W-1:0] mc_queue_mc_count_q[NUM_XPORTS];
  logic [PAGE_CNT_W-1:0] voq_count_q[NUM_XPORTS];
  logic [PAGE_CNT_W-1:0] stale_voq_count_q[NUM_XPORTS];
  logic [PAGE_CNT_W-1:0] stale_mc_count_q[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] stale_voq_map;
  logic [NUM_XPORTS-1:0] stale_mc_map;
  logic [PAGE_CNT_W-1:0] cpu_pages_q;
  logic [REF_W-1:0] refs_q[PAGES];
  logic [PAGES-1:0] pending_free_q;

  // On a port reset or disable every frame queued before it is dropped, even
  // after the port comes back, while later frames queue normally. We mark
  // every frame while the port is held, and a frame's mark clears when it is
  // next queued, which cannot happen while the port is held.
  logic flush;
  logic [PAGES-1:0] flush_mark_q;
  assign flush = ctl.soft_reset || !ctl.enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_mark_q <= '0;
    end else if (flush) begin
      flush_mark_q <= '1;
    end else if (enqueue.valid) begin
      flush_mark_q[enqueue.frame] <= 1'b0;
    end
  end

  // Facts of every page that a head check reads
  logic [PAGES-1:0] page_whole;
  logic [PAGES-1:0] page_bad;
  logic [PAGES-1:0] page_open;
  logic [PAGES-1:0] page_fast;

  always_comb begin
    for (int page = 0; page < PAGES; page++) begin
      page_whole[page] = frame_state[page].complete && !frame_state[page].bad;
      page_bad[page]   = frame_state[page].complete && frame_state[page].bad;
      page_open[page]  = !frame_state[page].complete && frame_meta[page].cut_ok;
      page_fast[page]  = frame_meta[page].speed == SPEED_25G;
    end
  end

  logic [NUM_XPORTS-1:0] head_eligible[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] head_bad;
  logic [NUM_QUEUES-1:0] head_flush;
  logic [NUM_XPORTS-1:0] voq_valid_map;
  logic [PAGE_W-1:0] mc_head;
  logic [NUM_XPORTS-1:0] mc_head_residual;
  logic mc_head_class;
  logic [NUM_XPORTS-1:0] mc_head_ready;

  // Each head is also kept decoded, as one-hot halves of its page number, and
  // the head checks pick the page facts with it. The chained copy, and through
  // it the stream release to the arbiter, hangs on these checks, which a mux
  // on the binary head and its decode make too slow for the cycle.
  localparam int unsigned LOW_W = PAGE_W / 2;
  localparam int unsigned LOW_PAGES = 1 << LOW_W;
  localparam int unsigned HIGH_PAGES = 1 << (PAGE_W - LOW_W);

  logic [LOW_PAGES-1:0] head_low_q[NUM_QUEUES];
  logic [HIGH_PAGES-1:0] head_high_q[NUM_QUEUES];
  logic [PAGES-1:0] head_select[NUM_QUEUES];

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      for (int page = 0; page < PAGES; page++) begin
        head_select[queue][page] = head_high_q[queue][page/LOW_PAGES] &&
            head_low_q[queue][page%LOW_PAGES];
      end
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_head
    logic head_whole;
    logic head_open;
    logic head_fast;
    logic [WORD_CNT_W-1:0] head_words;
    logic head_cut;
    logic [NUM_XPORTS-1:0] cut_map;

    assign head_whole = (head_select[queue] & page_whole) != '0;
    assign head_open  = (head_select[queue] & page_open) != '0;
    assign head_fast  = (head_select[queue] & page_fast) != '0;
    always_comb begin
      head_words = '0;
      for (int page = 0; page < PAGES; page++) begin
        if (head_select[queue][page]) begin
          head_words = head_words | frame_state[page].words;
        end
      end
    end
    assign head_cut = head_open && (head_words >= global_cfg.cut_words);

    // Egresses a frame may start to, whole or cut through
    always_comb begin
      cut_map = head_fast ? '1 : ~egress_fast_map;
      cut_map[CPU_PORT] = 1'b0;
      if (head_whole) begin
        head_eligible[queue] = '1;
      end else if (head_cut) begin
        head_eligible[queue] = cut_map;
      end else begin
        head_eligible[queue] = '0;
      end
    end

    assign head_bad[queue] = queue_valid_q[queue] && ((head_select[queue] & page_bad) != '0);
    assign head_flush[queue] = queue_valid_q[queue] &&
        (flush || ((head_select[queue] & flush_mark_q) != '0));
  end

  assign voq_valid_map = queue_valid_q[NUM_XPORTS-1:0];
  assign mc_head = queue_head_q[MC_QUEUE];
  assign mc_head_class = (head_select[MC_QUEUE] & mc_class_q) != '0;
  always_comb begin
    mc_head_residual = '0;
    for (int page = 0; page < PAGES; page++) begin
      if (head_select[MC_QUEUE][page]) begin
        mc_head_residual = mc_head_residual | mc_residual_q[page];
      end
    end
  end
  // A unicast-class copy in the multicast queue waits for the VOQ to its egress
  assign mc_head_ready = mc_head_residual & head_eligible[MC_QUEUE] & egress_enable_map &
      ~stale_mc_map & (mc_head_class ? '1 : ~voq_valid_map);

  // Requests
  tg_arb_req_t request_next;
  always_comb begin
    request_next = '0;
    for (int port = 0; port < NUM_XPORTS; port++) begin
      request_next.uc_req[port] = queue_valid_q[port] && head_eligible[port][port] &&
          egress_enable_map[port] && !stale_voq_map[port] && !head_flush[port];
    end
    request_next.mc_req = (queue_valid_q[MC_QUEUE] && !head_flush[MC_QUEUE]) ? mc_head_ready : '0;
    request_next.mc_head_class = mc_head_class;
    request_next.cpu_head_words = frame_state[queue_head_q[CPU_PORT]].words;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ibm_arb_req <= '0;
    end else begin
      ibm_arb_req <= request_next;
    end
  end

  // Normal grants and chained copies
  logic grant_normal;
  logic [PORT_W-1:0] grant_port;
  logic [QUEUE_W-1:0] grant_queue;
  logic [PAGE_W-1:0] grant_frame;
  logic grant_ok;
  logic take_ok;
  logic take_mc;
  logic [NUM_XPORTS-1:0] take_map;
  logic [QUEUE_W-1:0] take_queue;
  logic [NUM_XPORTS-1:0] take_residual_next;
  logic take_pop;
  logic take_mc_keep;

  assign grant_normal = arb_ibm_grant.valid && !arb_ibm_grant.fast;
  always_comb begin
    grant_port = '0;
    for (int port = NUM_XPORTS - 1; port >= 0; port--) begin
      if (arb_ibm_grant.port_map[port]) begin
        grant_port = PORT_W'(port);
      end
    end
  end
  assign grant_queue = arb_ibm_grant.mc ? QUEUE_W'(MC_QUEUE) : QUEUE_W'(grant_port);
  assign grant_frame = queue_head_q[grant_queue];

  // A grant that no longer matches the head (dropped since the request)
  // gets an empty stream, which is released without a beat
  always_comb begin
    if (arb_ibm_grant.mc) begin
      grant_ok = queue_valid_q[MC_QUEUE] && (arb_ibm_grant.port_map != '0) &&
          ((arb_ibm_grant.port_map & ~(mc_head_residual & head_eligible[MC_QUEUE])) == '0);
    end else begin
      grant_ok = queue_valid_q[grant_queue] && head_eligible[grant_queue][grant_port];
    end
    grant_ok = grant_ok && grant_normal && !head_flush[grant_queue];
  end

  always_comb begin
    stream_start = '0;
    stream_start.valid = grant_normal;
    stream_start.stream = arb_ibm_grant.stream;
    stream_start.frame = grant_frame;
    stream_start.port_map = arb_ibm_grant.port_map;
    stream_start.cut = !frame_state[grant_frame].complete;
    stream_start.empty = !grant_ok;
    stream_start.voq = !arb_ibm_grant.mc;
    stream_start.port = grant_port;
    stream_start.rate_fast = arb_ibm_grant.rate_fast;
  end

  // Chained copies, one a cycle and never beside a grant, which owns the
  // frame info read that cycle. The head must be eligible now, as it would be
  // for a request, because the registered request lags a pop by a cycle. A
  // multicast stream takes the head only when it has a copy ready for every
  // egress of the stream.
  logic [NUM_QUEUES-1:0] drop_candidate;
  logic [READ_STREAMS-1:0] chain_ready;
  logic [STREAM_W-1:0] chain_pick;
  logic [QUEUE_W-1:0] chain_queue;

  localparam logic [NUM_XPORTS-1:0] CPU_BIT = NUM_XPORTS'(1) << CPU_PORT;

  always_comb begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      logic [NUM_XPORTS-1:0] map;
      logic [NUM_XPORTS-1:0] ready_map;
      map = chain_map[stream];
      if (chain_mc[stream]) begin
        ready_map = request_next.mc_req & arb_ibm_chain.mc_map;
      end else begin
        // A unicast stream's map is its one egress
        ready_map = request_next.uc_req & arb_ibm_chain.uc_map & ~CPU_BIT;
      end
      chain_ready[stream] = chain_want[stream] && (map != '0) && ((map & ~ready_map) == '0) &&
          !(chain_mc[stream] && drop_candidate[MC_QUEUE]);
    end
    chain_pick = '0;
    for (int stream = READ_STREAMS - 1; stream >= 0; stream--) begin
      if (chain_ready[stream]) begin
        chain_pick = STREAM_W'(stream);
      end
    end
  end

  assign chain_queue = chain_mc[chain_pick] ? QUEUE_W'(MC_QUEUE) : QUEUE_W'(chain_port[chain_pick]);

  always_comb begin
    stream_chain = '0;
    stream_chain.valid = (chain_ready != '0) && !arb_ibm_grant.valid;
    stream_chain.stream = chain_pick;
    stream_chain.frame = queue_head_q[chain_queue];
    stream_chain.cut = !frame_state[queue_head_q[chain_queue]].complete;
    stream_chain.mc = chain_mc[chain_pick];
    stream_chain.port_map = chain_map[chain_pick];
  end

  // What a grant or a chained copy takes from its queue
  assign take_ok = grant_ok || stream_chain.valid;
  assign take_mc = stream_chain.valid ? stream_chain.mc : arb_ibm_grant.mc;
  assign take_map = stream_chain.valid ? stream_chain.port_map : arb_ibm_grant.port_map;
  assign take_queue = stream_chain.valid ? chain_queue : grant_queue;
  assign take_residual_next = mc_head_residual & ~take_map;
  assign take_pop = take_ok && (!take_mc || (take_residual_next == '0));
  assign take_mc_keep = take_ok && take_mc && (take_residual_next != '0);

  // A copy that leaves the queue for good, with no other reference but the
  // writer, is read by its stream alone. Copies never gain a reference after
  // that, so the check can wait a cycle, and the stream frees no page before
  // its second page is read.
  logic take_valid_q;
  logic [PAGE_W-1:0] take_frame_q;
  logic [STREAM_W-1:0] take_stream_q;
  logic writer_holds_q;
  logic [PAGE_W-1:0] writer_frame_q;
  logic [PAGES-1:0] read_freed_q;
  logic [REF_W-1:0] take_sole_refs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q   <= 1'b0;
      take_frame_q   <= '0;
      take_stream_q  <= '0;
      writer_holds_q <= 1'b0;
      writer_frame_q <= '0;
    end else begin
      take_valid_q <= take_pop;
      if (take_pop) begin
        take_frame_q  <= queue_head_q[take_queue];
        take_stream_q <= stream_chain.valid ? stream_chain.stream : arb_ibm_grant.stream;
      end
      if (sof_event.valid) begin
        writer_holds_q <= 1'b1;
        writer_frame_q <= sof_event.frame;
      end else if (release_event.valid) begin
        writer_holds_q <= 1'b0;
      end
    end
  end

  assign take_sole_refs = (writer_holds_q && (writer_frame_q == take_frame_q)) ? REF_W'(2) :
      REF_W'(1);
  assign stream_sole_valid = take_valid_q && (refs_q[take_frame_q] == take_sole_refs);
  assign stream_sole_stream = take_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_freed_q <= '0;
    end else begin
      if (sof_event.valid) begin
        read_freed_q[sof_event.frame] <= 1'b0;
      end
      if (stream_sole_valid) begin
        read_freed_q[take_frame_q] <= 1'b1;
      end
    end
  end

  // Head drops, one copy a cycle
  logic drop_any;
  logic [QUEUE_W-1:0] drop_queue;
  logic [PAGE_W-1:0] drop_frame;
  logic [NUM_XPORTS-1:0] drop_pick_source;
  logic [NUM_XPORTS-1:0] drop_bits;
  logic [NUM_XPORTS-1:0] drop_residual_next;
  logic drop_pop;

  always_comb begin
    for (int port = 0; port < NUM_XPORTS; port++) begin
      drop_candidate[port] = queue_valid_q[port] &&
          (head_flush[port] || !egress_enable_map[port] || stale_voq_map[port] || head_bad[port]) &&
          !(grant_normal && !arb_ibm_grant.mc && (grant_queue == QUEUE_W'(port)));
    end
    drop_candidate[MC_QUEUE] = queue_valid_q[MC_QUEUE] &&
        (head_flush[MC_QUEUE] || head_bad[MC_QUEUE] ||
         ((mc_head_residual & (~egress_enable_map | stale_mc_map)) != '0)) &&
        !(grant_normal && arb_ibm_grant.mc);
  end

  assign drop_any = drop_candidate != '0;
  always_comb begin
    drop_queue = '0;
    for (int queue = NUM_QUEUES - 1; queue >= 0; queue--) begin
      if (drop_candidate[queue]) begin
        drop_queue = QUEUE_W'(queue);
      end
    end
  end
  assign drop_frame = queue_head_q[drop_queue];

  // A bad multicast head goes whole, otherwise one copy at a time. A flushed
  // head that is also bad goes a copy at a time, because a frame queued before
  // its port stopped and then cut by the stop counts each copy as disabled.
  assign drop_pick_source = head_flush[MC_QUEUE] ? mc_head_residual :
      (mc_head_residual & (~egress_enable_map | stale_mc_map));
  always_comb begin
    drop_bits = '0;
    if (head_bad[MC_QUEUE] && !head_flush[MC_QUEUE]) begin
      drop_bits = mc_head_residual;
    end else begin
      for (int port = NUM_XPORTS - 1; port >= 0; port--) begin
        if (drop_pick_source[port]) begin
          drop_bits = NUM_XPORTS'(1) << port;
        end
      end
    end
  end
  assign drop_residual_next = mc_head_residual & ~drop_bits;
  assign drop_pop = drop_any && ((drop_queue != QUEUE_W'(MC_QUEUE)) || (drop_residual_next == '0));
  assign drop_disabled = drop_any && (head_flush[drop_queue] || !head_bad[drop_queue]);

  // Queue links
  logic [NUM_QUEUES-1:0] queue_pop;
  logic [NUM_QUEUES-1:0] queue_push;

  always_comb begin
    queue_pop  = '0;
    queue_push = '0;
    if (take_pop) begin
      queue_pop[take_queue] = 1'b1;
    end
    if (drop_pop) begin
      queue_pop[drop_queue] = 1'b1;
    end
    if (enqueue.valid && enqueue.cpu) begin
      queue_push[CPU_PORT] = 1'b1;
    end
    if (enqueue.valid && enqueue.voq) begin
      queue_push[enqueue.voq_port] = 1'b1;
    end
    if (enqueue.valid && enqueue.mc) begin
      queue_push[MC_QUEUE] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        queue_head_q[queue] <= '0;
        head_low_q[queue]   <= LOW_PAGES'(1);
        head_high_q[queue]  <= HIGH_PAGES'(1);
        queue_tail_q[queue] <= '0;
      end
      queue_valid_q <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        logic single;
        logic [PAGE_W-1:0] head_next;
        single = queue_head_q[queue] == queue_tail_q[queue];
        head_next = (queue == CPU_PORT) ? next_cpu_q[queue_head_q[queue]] :
            next_frame_q[queue_head_q[queue]];
        if (queue_pop[queue]) begin
          if (single) begin
            queue_valid_q[queue] <= queue_push[queue];
            queue_head_q[queue] <= enqueue.frame;
            head_low_q[queue] <= LOW_PAGES'(1) << enqueue.frame[LOW_W-1:0];
            head_high_q[queue] <= HIGH_PAGES'(1) << enqueue.frame[PAGE_W-1:LOW_W];
          end else begin
            queue_head_q[queue] <= head_next;
            head_low_q[queue]   <= LOW_PAGES'(1) << head_next[LOW_W-1:0];
            head_high_q[queue]  <= HIGH_PAGES'(1) << head_next[PAGE_W-1:LOW_W];
          end
        end else if (queue_push[queue] && !queue_valid_q[queue]) begin
          queue_valid_q[queue] <= 1'b1;
          queue_head_q[queue] <= enqueue.frame;
          head_low_q[queue] <= LOW_PAGES'(1) << enqueue.frame[LOW_W-1:0];
          head_high_q[queue] <= HIGH_PAGES'(1) << enqueue.frame[PAGE_W-1:LOW_W];
        end
        if (queue_push[queue]) begin
          queue_tail_q[queue] <= enqueue.frame;
        end
      end
    end
  end

  // Each queue takes at most one push a cycle, so one link write each
  logic link_other;
  logic [QUEUE_W-1:0] link_other_queue;
  assign link_other_queue = enqueue.mc ? QUEUE_W'(MC_QUEUE) : QUEUE_W'(enqueue.voq_port);
  assign link_other = enqueue.valid && (enqueue.mc || enqueue.voq) &&
      queue_valid_q[link_other_queue] &&
      !(queue_pop[link_other_queue] &&
        (queue_head_q[link_other_queue] == queue_tail_q[link_other_queue]));

  always_ff @(posedge clk) begin
    if (link_other) begin
      next_frame_q[queue_tail_q[link_other_queue]] <= enqueue.frame;
    end
    if (enqueue.valid && enqueue.cpu && queue_valid_q[CPU_PORT] &&
        !(queue_pop[CPU_PORT] && (queue_head_q[CPU_PORT] == queue_tail_q[CPU_PORT]))) begin
      next_cpu_q[queue_tail_q[CPU_PORT]] <= enqueue.frame;
    end
  end

  // Multicast residual maps and class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_class_q <= '0;
      for (int frame = 0; frame < PAGES; frame++) begin
        mc_residual_q[frame] <= '0;
      end
    end else begin
      if (enqueue.valid) begin
        mc_class_q[enqueue.frame] <= enqueue.mc_class;
        mc_residual_q[enqueue.frame] <= enqueue.mc ? enqueue.mc_map : '0;
      end
      if (take_ok && take_mc) begin
        mc_residual_q[mc_head] <= take_residual_next;
      end else if (drop_any && (drop_queue == QUEUE_W'(MC_QUEUE))) begin
        mc_residual_q[mc_head] <= drop_residual_next;
      end
    end
  end

  // Multicast queue copy counts
  logic [NUM_XPORTS-1:0] mc_leave_map;
  assign mc_leave_map = (take_ok && take_mc) ? take_map :
      (drop_any && (drop_queue == QUEUE_W'(MC_QUEUE))) ? drop_bits : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        mc_queue_uc_count_q[port] <= '0;
        mc_queue_mc_count_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        logic add;
        logic sub;
        add = enqueue.valid && enqueue.mc && enqueue.mc_map[port];
        sub = mc_leave_map[port];
        if (add || sub) begin
          mc_queue_uc_count_q[port] <= mc_queue_uc_count_q[port] +
              PAGE_CNT_W'(add && !enqueue.mc_class) - PAGE_CNT_W'(sub && !mc_head_class);
          mc_queue_mc_count_q[port] <= mc_queue_mc_count_q[port] +
              PAGE_CNT_W'(add && enqueue.mc_class) - PAGE_CNT_W'(sub && mc_head_class);
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_XPORTS; port++) begin
      mc_queue_uc_map[port] = mc_queue_uc_count_q[port] != '0;
      mc_queue_mc_map[port] = mc_queue_mc_count_q[port] != '0;
    end
  end
  assign voq_busy_map = voq_valid_map;

  // Copies queued for a port before it restarts are dropped at the head, also
  // after the restart. While the port is stopped every copy for it counts as
  // stale, and once it runs the stale counts fall as those copies leave. Both
  // queues are FIFOs, so the stale copies are always the oldest ones.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        voq_count_q[port] <= '0;
        stale_voq_count_q[port] <= '0;
        stale_mc_count_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        logic [PAGE_CNT_W-1:0] voq_count_next;
        logic [PAGE_CNT_W-1:0] mc_count_next;
        logic mc_add;
        logic mc_sub;
        voq_count_next = voq_count_q[port] + PAGE_CNT_W'(queue_push[port]) -
            PAGE_CNT_W'(queue_pop[port]);
        mc_add = enqueue.valid && enqueue.mc && enqueue.mc_map[port];
        mc_sub = mc_leave_map[port];
        mc_count_next = mc_queue_uc_count_q[port] + mc_queue_mc_count_q[port] +
            PAGE_CNT_W'(mc_add) - PAGE_CNT_W'(mc_sub);
        voq_count_q[port] <= voq_count_next;
        if (!egress_enable_map[port]) begin
          stale_voq_count_q[port] <= voq_count_next;
          stale_mc_count_q[port]  <= mc_count_next;
        end else begin
          if (queue_pop[port] && stale_voq_map[port]) begin
            stale_voq_count_q[port] <= stale_voq_count_q[port] - PAGE_CNT_W'(1);
          end
          if (mc_sub && stale_mc_map[port]) begin
            stale_mc_count_q[port] <= stale_mc_count_q[port] - PAGE_CNT_W'(1);
          end
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_XPORTS; port++) begin
      stale_voq_map[port] = stale_voq_count_q[port] != '0;
      stale_mc_map[port]  = stale_mc_count_q[port] != '0;
    end
  end

  // Marked frames sit at the front of every queue, so looking at the heads
  // is enough to see whether any frame from before the stop is left
  assign stale_map = stale_voq_map | stale_mc_map;
  assign own_stale = head_flush != '0;

  // Pages held by the CPU VOQ. A frame still being written adds its pages
  // as they are taken
  logic cpu_pop;
  logic [PAGE_W-1:0] cpu_pop_frame;
  logic [PAGE_CNT_W-1:0] cpu_add;
  logic [PAGE_CNT_W-1:0] cpu_sub;
  logic cpu_change;

  assign cpu_pop = queue_pop[CPU_PORT];
  assign cpu_pop_frame = queue_head_q[CPU_PORT];
  always_comb begin
    cpu_add = '0;
    if (enqueue.valid && enqueue.cpu) begin
      cpu_add = frame_state[enqueue.frame].pages +
          PAGE_CNT_W'(alloc_event.valid && (alloc_event.frame == enqueue.frame));
    end
    if (alloc_event.valid && in_cpu_queue_q[alloc_event.frame]) begin
      cpu_add = cpu_add + PAGE_CNT_W'(1);
    end
    cpu_sub = cpu_pop ? frame_state[cpu_pop_frame].pages : '0;
    cpu_change = (enqueue.valid && enqueue.cpu) ||
        (alloc_event.valid && in_cpu_queue_q[alloc_event.frame]) || cpu_pop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpu_pages_q <= '0;
      in_cpu_queue_q <= '0;
    end else begin
      if (cpu_change) begin
        cpu_pages_q <= cpu_pages_q + cpu_add - cpu_sub;
      end
      if (cpu_pop) begin
        in_cpu_queue_q[cpu_pop_frame] <= 1'b0;
      end
      if (enqueue.valid && enqueue.cpu) begin
        in_cpu_queue_q[enqueue.frame] <= 1'b1;
      end
    end
  end

  assign cpu_over = cpu_pages_q >= global_cfg.cpu_page_limit;

  // Frame references
  logic [PAGES-1:0] refs_zero_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int frame = 0; frame < PAGES; frame++) begin
        refs_q[frame] <= '0;
      end
      refs_zero_next <= '0;
    end else begin
      for (int frame = 0; frame < PAGES; frame++) begin
        logic [REF_W-1:0] refs_add;
        logic [REF_W-1:0] refs_sub;
        logic [REF_W-1:0] refs_next;
        refs_add = '0;
        refs_sub = '0;
        if (enqueue.valid && (enqueue.frame == PAGE_W'(frame))) begin
          refs_add = REF_W'(enqueue.cpu) + REF_W'(enqueue.voq || enqueue.mc);
        end
        // A copy that leaves others behind is always of the multicast head
        if (take_mc_keep && (mc_head == PAGE_W'(frame))) begin
          refs_add = refs_add + REF_W'(1);
        end
        if (stream_end_event.valid && (stream_end_event.frame == PAGE_W'(frame))) begin
          refs_sub = refs_sub + REF_W'(1);
        end
        if (drop_pop && (drop_frame == PAGE_W'(frame))) begin
          refs_sub = refs_sub + REF_W'(1);
        end
        if (release_event.valid && (release_event.frame == PAGE_W'(frame))) begin
          refs_sub = refs_sub + REF_W'(1);
        end
        refs_next = refs_q[frame] + refs_add - refs_sub;
        if (sof_event.valid && (sof_event.frame == PAGE_W'(frame))) begin
          refs_q[frame] <= REF_W'(1);
          refs_zero_next[frame] <= 1'b0;
        end else begin
          refs_q[frame] <= refs_next;
          refs_zero_next[frame] <= (refs_q[frame] != '0) && (refs_next == '0);
        end
      end
    end
  end

  assign current_refs_one = refs_q[current_frame] == REF_W'(1);

  // Page walk of released frames
  logic walk_active_q;
  logic [PAGE_W-1:0] walk_page_q;
  logic [PAGE_W-1:0] walk_last_q;
  logic walk_pick_any;
  logic [PAGE_W-1:0] walk_pick;
  // The walk needs only the last page and the restart point of a frame
  // verilator lint_off UNUSEDSIGNAL
  tg_ibm_frame_state_t walk_pick_state;
  // verilator lint_on UNUSEDSIGNAL

  assign walk_pick_any = pending_free_q != '0;
  always_comb begin
    walk_pick = '0;
    for (int frame = PAGES - 1; frame >= 0; frame--) begin
      if (pending_free_q[frame]) begin
        walk_pick = PAGE_W'(frame);
      end
    end
  end
  assign walk_pick_state = frame_state[walk_pick];

  // A page passed by a sole stream goes first, and the walk waits a cycle
  logic walk_go;

  assign walk_go = !read_free_valid;
  assign free_push = read_free_valid || walk_active_q || walk_pick_any;
  assign free_push_page = read_free_valid ? read_free_page : walk_active_q ? walk_page_q : walk_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_free_q <= '0;
      walk_active_q <= 1'b0;
      walk_page_q <= '0;
      walk_last_q <= '0;
    end else begin
      if (walk_go && walk_active_q) begin
        if (walk_page_q == walk_last_q) begin
          walk_active_q <= 1'b0;
        end else begin
          walk_page_q <= page_link[walk_page_q];
        end
      end else if (walk_go && walk_pick_any) begin
        if (walk_pick != walk_pick_state.last) begin
          walk_active_q <= 1'b1;
          if (read_freed_q[walk_pick]) begin
            walk_page_q <= walk_pick_state.last;
          end else begin
            walk_page_q <= walk_pick_state.partial ? walk_pick_state.free_start :
                page_link[walk_pick];
          end
          walk_last_q <= walk_pick_state.last;
        end
      end
      pending_free_q <= (pending_free_q | refs_zero_next) &
          ~((walk_go && !walk_active_q && walk_pick_any) ? (PAGES'(1) << walk_pick) : '0);
    end
  end

endmodule
