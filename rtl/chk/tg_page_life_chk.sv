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

    input logic fl_init_done,
    input logic [PAGE_CNT_W-1:0] fl_count,
    input logic fl_pop,
    input logic [PAGE_W-1:0] fl_head_page,
    input logic fl_push_a,
    input logic [PAGE_W-1:0] fl_push_a_page,
    input logic fl_push_b,
    input logic [PAGE_W-1:0] fl_push_b_page,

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
        if ((fl_push_a && fl_push_a_page == PAGE_W'(page)) ||
            (fl_push_b && fl_push_b_page == PAGE_W'(page))) begin
          owned_q[page] <= 1'b0;
        end else if (fl_pop && fl_head_page == PAGE_W'(page)) begin
          owned_q[page] <= 1'b1;
        end
      end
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
      if (!quiet_now || !fl_init_done) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_W'(QUIET_CYCLES)) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  a_page_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_pop |-> fl_init_done && fl_count != '0 && !owned_q[fl_head_page]);
  a_page_push_a_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fl_push_a |-> owned_q[fl_push_a_page]);
  a_page_push_b_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fl_push_b |-> owned_q[fl_push_b_page]);
  a_page_push_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_push_a && fl_push_b |-> fl_push_a_page != fl_push_b_page);
  a_page_push_not_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_pop |-> !(fl_push_a && fl_push_a_page == fl_head_page) &&
      !(fl_push_b && fl_push_b_page == fl_head_page));
  a_page_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> owned_q[read_page]);
  a_page_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_init_done |-> fl_count + owned_count == PAGE_CNT_W'(PAGES));
  a_page_none_leak :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_q == QUIET_W'(QUIET_CYCLES) |-> fl_count == PAGE_CNT_W'(PAGES));

endmodule

bind tg_ibm tg_page_life_chk u_page_life_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fl_init_done(init_done),
    .fl_count(free_pages),
    .fl_pop(u_free_list.pop),
    .fl_head_page(u_free_list.head_page),
    .fl_push_a(u_free_list.push_a),
    .fl_push_a_page(u_free_list.push_a_page),
    .fl_push_b(u_free_list.push_b),
    .fl_push_b_page(u_free_list.push_b_page),
    .read_valid(read_valid),
    .read_page(read_addr[tg_pkg::BUF_ADDR_W-1:tg_pkg::PAGE_OFFSET_W]),
    .rx_header(rx_beat_valid && rx_beat.hdr),
    .rx_end(rx_beat_valid && rx_beat.eop),
    .fwd_final(fwd.valid && fwd.final_dec),
    .head_request((ibm_arb_req.uc_req != '0) || (ibm_arb_req.mc_req != '0)),
    .grant_valid(arb_ibm_grant.valid),
    .grant_stream(arb_ibm_grant.stream),
    .release_valid(ibm_arb_release.valid),
    .release_stream(ibm_arb_release.stream)
);
