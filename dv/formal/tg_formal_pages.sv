// Page ownership of one buffer manager for the proofs, bound into tg_ibm.
// A page is owned from the pop that takes it off the free list until the
// push that returns it, and an ingress that has been quiet for QUIET_CYCLES
// must hold no page at all.
module tg_formal_pages
  import tg_pkg::*;
#(
    parameter int unsigned QUIET_CYCLES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic free_init_done,
    input logic [PAGE_CNT_W-1:0] free_count,
    input logic free_pop,
    input logic [PAGE_W-1:0] free_head_page,
    input logic free_writer_push,
    input logic [PAGE_W-1:0] free_writer_page,
    input logic free_queues_push,
    input logic [PAGE_W-1:0] free_queues_page,
    input logic [PAGE_W-1:0] free_slot_page[PAGES],
    input logic [PAGE_W-1:0] free_head,
    input logic [PAGE_W-1:0] free_tail,

    // Holders of pages, for the strengthening
    input logic [tg_ibm_pkg::REF_W-1:0] frame_refs[PAGES],
    input logic [PAGES-1:0] frame_pending_free,
    input logic queue_walk_active,
    input logic [PAGE_W-1:0] queue_walk_page,
    input logic writer_holds,
    input logic [PAGE_W-1:0] writer_frame,
    input logic writer_admit,

    input logic rx_beat_valid,
    input tg_beat_t rx_beat,
    input tg_fwd_t fwd,
    input tg_arb_req_t ibm_arb_req,
    input tg_grant_t arb_ibm_grant,
    input tg_release_t ibm_arb_release
);

  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  logic [PAGES-1:0] owned_q;
  logic [PAGE_CNT_W-1:0] owned_count;

  always_comb begin
    owned_count = '0;
    for (int page = 0; page < PAGES; page++) begin
      owned_count = owned_count + PAGE_CNT_W'(owned_q[page]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      for (int page = 0; page < PAGES; page++) begin
        if ((free_writer_push && free_writer_page == PAGE_W'(page)) ||
            (free_queues_push && free_queues_page == PAGE_W'(page))) begin
          owned_q[page] <= 1'b0;
        end else if (free_pop && free_head_page == PAGE_W'(page)) begin
          owned_q[page] <= 1'b1;
        end
      end
    end
  end

  // Free list contents
  logic [PAGES-1:0] in_free;
  logic free_distinct;
  logic [PAGES-1:0] referenced_map;

  // The slots from the head name count pages, and they are distinct exactly
  // when count different pages are named
  always_comb begin
    logic [PAGE_CNT_W-1:0] named;
    in_free = '0;
    named = '0;
    for (int slot = 0; slot < PAGES; slot++) begin
      if (PAGE_CNT_W'(slot) < free_count) begin
        in_free[free_slot_page[PAGE_W'(free_head+PAGE_W'(slot))]] = 1'b1;
      end
    end
    for (int page = 0; page < PAGES; page++) begin
      named = named + PAGE_CNT_W'(in_free[page]);
    end
    free_distinct = (named == free_count);
    for (int frame = 0; frame < PAGES; frame++) begin
      referenced_map[frame] = (frame_refs[frame] != '0) || frame_pending_free[frame];
    end
  end


  // Quiet ingress: no frame open or undecided, no stream, no request
  logic frame_open_q;
  logic undecided_q;
  logic [STREAMS-1:0] stream_open_q;
  logic [QUIET_W-1:0] quiet_q;
  logic quiet_now;
  logic used_q;

  assign quiet_now = !frame_open_q && !undecided_q && !rx_beat_valid && (stream_open_q == '0) &&
      !arb_ibm_grant.valid && (ibm_arb_req.uc_req == '0) && (ibm_arb_req.mc_req == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      undecided_q <= 1'b0;
      stream_open_q <= '0;
      quiet_q <= '0;
      used_q <= 1'b0;
    end else begin
      if (free_pop) begin
        used_q <= 1'b1;
      end
      if (rx_beat_valid && rx_beat.hdr) begin
        frame_open_q <= 1'b1;
        undecided_q  <= 1'b1;
      end else if (rx_beat_valid && rx_beat.eop) begin
        frame_open_q <= 1'b0;
      end
      if (fwd.valid && fwd.final_decision) begin
        undecided_q <= 1'b0;
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (arb_ibm_grant.valid && arb_ibm_grant.stream == STREAM_W'(stream)) begin
          stream_open_q[stream] <= 1'b1;
        end else if (ibm_arb_release.valid && ibm_arb_release.stream == STREAM_W'(stream)) begin
          stream_open_q[stream] <= 1'b0;
        end
      end
      if (!quiet_now || !free_init_done) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_W'(QUIET_CYCLES)) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      pages_pop_free :
      assert (!free_pop || (free_init_done && free_count != '0 && !owned_q[free_head_page]));
      pages_writer_push_owned : assert (!free_writer_push || owned_q[free_writer_page]);
      pages_queues_push_owned : assert (!free_queues_push || owned_q[free_queues_page]);
      pages_push_once :
      assert (!(free_writer_push && free_queues_push && free_writer_page == free_queues_page));
      pages_counted : assert (!free_init_done || free_count + owned_count == PAGE_CNT_W'(PAGES));
      pages_none_leak :
      assert (quiet_q != QUIET_W'(QUIET_CYCLES) || free_count == PAGE_CNT_W'(PAGES));
      // Strengthening for induction
      pages_free_window :
      assert (!free_init_done || free_tail == PAGE_W'(free_head + PAGE_W'(free_count)));
      pages_free_once : assert (!free_init_done || free_distinct);
      pages_free_or_owned : assert (!free_init_done || (in_free == ~owned_q));
      pages_writer_frame_owned : assert (!writer_holds || owned_q[writer_frame]);
      pages_queue_walk_owned : assert (!queue_walk_active || owned_q[queue_walk_page]);
      pages_referenced_owned : assert ((referenced_map & ~owned_q) == '0);
      pages_count_range : assert (free_count <= PAGE_CNT_W'(PAGES));
      pages_before_init :
      assert (free_init_done || (owned_q == '0 && referenced_map == '0 && !writer_holds &&
                                 !queue_walk_active));
      // An ingress that went quiet after using pages, and a frame refused
      // because earlier frames hold the pages it needs, for the reach tasks
      reach_quiet_after_use : assert (!(used_q && quiet_q == QUIET_W'(QUIET_CYCLES)));
      reach_buffer_full :
      assert (!(rx_beat_valid && rx_beat.hdr && free_init_done && !writer_admit &&
                owned_count != '0));
    end
  end

endmodule

bind tg_ibm tg_formal_pages u_formal_pages (
    .clk(clk),
    .rst_n(unit_rst_n),
    .free_init_done(init_done),
    .free_count(free_pages),
    .free_pop(u_free_list.pop),
    .free_head_page(u_free_list.head_page),
    .free_writer_push(u_free_list.writer_push),
    .free_writer_page(u_free_list.writer_page),
    .free_queues_push(u_free_list.queues_push),
    .free_queues_page(u_free_list.queues_page),
    .free_slot_page(u_free_list.slot_page),
    .free_head(u_free_list.head_q),
    .free_tail(u_free_list.tail_q),
    .frame_refs(u_queues.refs_q),
    .frame_pending_free(u_queues.pending_free_q),
    .queue_walk_active(u_queues.walk_active_q),
    .queue_walk_page(u_queues.walk_page_q),
    .writer_holds(u_writer.current_active_q && u_writer.current_admitted_q &&
        !u_writer.current_released_q),
    .writer_frame(u_writer.current_frame_q),
    .writer_admit(u_writer.admit),
    .rx_beat_valid(rx_beat_valid),
    .rx_beat(rx_beat),
    .fwd(fwd),
    .ibm_arb_req(ibm_arb_req),
    .arb_ibm_grant(arb_ibm_grant),
    .ibm_arb_release(ibm_arb_release)
);
