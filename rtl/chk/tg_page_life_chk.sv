// Page life checks of one buffer manager: a page leaves the free list only
// while free, is read only while owned, comes back exactly once, and an
// ingress that has been quiet for QUIET_CYCLES holds no page. The quiet time covers a flush, which drops the
// queued frames one head at a time without a request.
// verilator lint_off SYNCASYNCNET
module tg_page_life_chk
  import tg_pkg::*;
#(
    parameter int unsigned QUIET_CYCLES = 4 * tg_pkg::PAGES + 16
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

    input logic [tg_ibm_pkg::REF_W-1:0] frame_refs[PAGES],
    input logic [PAGES-1:0] frame_pending_free,
    input logic queue_walk_active,
    input logic [PAGE_W-1:0] queue_walk_page,
    input logic writer_holds,
    input logic [PAGE_W-1:0] writer_frame,

    input logic read_valid,
    input logic [PAGE_W-1:0] read_page,

    input logic rx_header,
    input logic rx_end,
    input logic fwd_final,
    input logic head_request,
    input logic grant_valid,
    input logic [STREAM_W-1:0] grant_stream,
    input logic release_valid,
    input logic [STREAM_W-1:0] release_stream
);

  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  // Pages off the free list
  logic [PAGES-1:0] owned_q;
  logic [PAGE_CNT_W-1:0] owned_count;

  always_comb begin
    owned_count = '0;
    for (int page = 0; page < PAGES; page++) begin
      owned_count = owned_count + PAGE_CNT_W'(owned_q[page]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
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
    named   = '0;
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

  // Quiet ingress
  logic frame_open_q;
  logic undecided_q;
  logic [STREAMS-1:0] stream_open_q;
  logic [QUIET_W-1:0] quiet_q;
  logic quiet_now;

  assign quiet_now = !frame_open_q && !undecided_q && !rx_header && (stream_open_q == '0) &&
      !grant_valid && !head_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      undecided_q <= 1'b0;
      stream_open_q <= '0;
      quiet_q <= '0;
    end else begin
      if (rx_header) begin
        frame_open_q <= 1'b1;
        undecided_q  <= 1'b1;
      end else if (rx_end) begin
        frame_open_q <= 1'b0;
      end
      if (fwd_final) begin
        undecided_q <= 1'b0;
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (grant_valid && grant_stream == STREAM_W'(stream)) begin
          stream_open_q[stream] <= 1'b1;
        end else if (release_valid && release_stream == STREAM_W'(stream)) begin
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

  a_page_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_pop |-> free_init_done && free_count != '0 && !owned_q[free_head_page]);
  a_page_writer_push_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_writer_push |-> owned_q[free_writer_page]);
  a_page_queues_push_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_queues_push |-> owned_q[free_queues_page]);
  a_page_push_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_writer_push && free_queues_push |-> free_writer_page != free_queues_page);
  a_page_push_not_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_pop |-> !(free_writer_push && free_writer_page == free_head_page) &&
      !(free_queues_push && free_queues_page == free_head_page));
  a_page_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> owned_q[read_page]);
  a_page_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_init_done |-> free_count + owned_count == PAGE_CNT_W'(PAGES));
  a_page_free_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_init_done |-> free_tail == PAGE_W'(free_head + PAGE_W'(free_count)));
  a_page_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) free_init_done |-> free_distinct);
  a_page_free_or_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_init_done |-> in_free == ~owned_q);
  a_page_writer_frame_owned :
  assert property (@(posedge clk) disable iff (!rst_n) writer_holds |-> owned_q[writer_frame]);
  a_page_queue_walk_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_walk_active |-> owned_q[queue_walk_page]);
  a_page_referenced_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (referenced_map & ~owned_q) == '0);
  a_page_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= PAGE_CNT_W'(PAGES));
  a_page_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !free_init_done |-> owned_q == '0 && referenced_map == '0 && !writer_holds &&
      !queue_walk_active);
  a_page_none_leak :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_q == QUIET_W'(QUIET_CYCLES) |-> free_count == PAGE_CNT_W'(PAGES));

endmodule

bind tg_ibm tg_page_life_chk u_page_life_chk (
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
    .read_valid(read_valid),
    .read_page(read_addr[tg_pkg::BUF_ADDR_W-1:tg_pkg::PAGE_OFFSET_W]),
    .rx_header(rx_beat_valid && rx_beat.hdr),
    .rx_end(rx_beat_valid && rx_beat.eop),
    .fwd_final(fwd.valid && fwd.final_decision),
    .head_request((ibm_arb_req.uc_req != '0) || (ibm_arb_req.mc_req != '0)),
    .grant_valid(arb_ibm_grant.valid),
    .grant_stream(arb_ibm_grant.stream),
    .release_valid(ibm_arb_release.valid),
    .release_stream(ibm_arb_release.stream)
);
