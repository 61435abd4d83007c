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

    input logic fl_init_done,
    input logic [PAGE_CNT_W-1:0] fl_count,
    input logic fl_pop,
    input logic [PAGE_W-1:0] fl_head_page,
    input logic fl_push_a,
    input logic [PAGE_W-1:0] fl_push_a_page,
    input logic fl_push_b,
    input logic [PAGE_W-1:0] fl_push_b_page,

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
        if ((fl_push_a && fl_push_a_page == PAGE_W'(page)) ||
            (fl_push_b && fl_push_b_page == PAGE_W'(page))) begin
          owned_q[page] <= 1'b0;
        end else if (fl_pop && fl_head_page == PAGE_W'(page)) begin
          owned_q[page] <= 1'b1;
        end
      end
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
      if (fl_pop) begin
        used_q <= 1'b1;
      end
      if (rx_beat_valid && rx_beat.hdr) begin
        frame_open_q <= 1'b1;
        undecided_q  <= 1'b1;
      end else if (rx_beat_valid && rx_beat.eop) begin
        frame_open_q <= 1'b0;
      end
      if (fwd.valid && fwd.final_dec) begin
        undecided_q <= 1'b0;
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (arb_ibm_grant.valid && arb_ibm_grant.stream == STREAM_W'(stream)) begin
          stream_open_q[stream] <= 1'b1;
        end else if (ibm_arb_release.valid && ibm_arb_release.stream == STREAM_W'(stream)) begin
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

  always_comb begin
    if (rst_n) begin
      pages_pop_free :
      assert (!fl_pop || (fl_init_done && fl_count != '0 && !owned_q[fl_head_page]));
      pages_push_a_owned : assert (!fl_push_a || owned_q[fl_push_a_page]);
      pages_push_b_owned : assert (!fl_push_b || owned_q[fl_push_b_page]);
      pages_push_once : assert (!(fl_push_a && fl_push_b && fl_push_a_page == fl_push_b_page));
      pages_counted : assert (!fl_init_done || fl_count + owned_count == PAGE_CNT_W'(PAGES));
      pages_none_leak :
      assert (quiet_q != QUIET_W'(QUIET_CYCLES) || fl_count == PAGE_CNT_W'(PAGES));
      // An ingress that went quiet after using pages, for the reach task
      reach_quiet_after_use : assert (!(used_q && quiet_q == QUIET_W'(QUIET_CYCLES)));
    end
  end

endmodule

bind tg_ibm tg_formal_pages u_formal_pages (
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
    .rx_beat_valid(rx_beat_valid),
    .rx_beat(rx_beat),
    .fwd(fwd),
    .ibm_arb_req(ibm_arb_req),
    .arb_ibm_grant(arb_ibm_grant),
    .ibm_arb_release(ibm_arb_release)
);
