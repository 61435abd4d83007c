// Free page FIFO with two return ports, filled by an init sweep after reset
module tg_ibm_free_list
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic pop,
    output logic [PAGE_W-1:0] head_page,

    input logic push_a,
    input logic [PAGE_W-1:0] push_a_page,
    input logic push_b,
    input logic [PAGE_W-1:0] push_b_page,

    output logic [PAGE_CNT_W-1:0] count,
    output logic init_done
);

  logic [PAGE_W-1:0] slot_page[PAGES];
  logic [PAGE_W-1:0] head_q;
  logic [PAGE_W-1:0] tail_q;
  logic [PAGE_CNT_W-1:0] count_q;
  logic [PAGE_CNT_W-1:0] init_index_q;
  logic init_done_q;

  logic [PAGE_W-1:0] tail_next;

  assign head_page = slot_page[head_q];
  assign count = count_q;
  assign init_done = init_done_q;
  assign tail_next = tail_q + PAGE_W'(1);

  // Page slots
  always_ff @(posedge clk) begin
    if (!init_done_q) begin
      slot_page[init_index_q[PAGE_W-1:0]] <= init_index_q[PAGE_W-1:0];
    end else begin
      if (push_a) begin
        slot_page[tail_q] <= push_a_page;
      end
      if (push_b) begin
        slot_page[push_a?tail_next : tail_q] <= push_b_page;
      end
    end
  end

  // Pointers and init sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      init_index_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + PAGE_CNT_W'(1);
      count_q <= init_index_q + PAGE_CNT_W'(1);
      if (init_index_q == PAGE_CNT_W'(PAGES - 1)) begin
        init_done_q <= 1'b1;
      end
    end else begin
      if (pop) begin
        head_q <= head_q + PAGE_W'(1);
      end
      tail_q  <= tail_q + PAGE_W'(push_a) + PAGE_W'(push_b);
      count_q <= count_q + PAGE_CNT_W'(push_a) + PAGE_CNT_W'(push_b) - PAGE_CNT_W'(pop);
    end
  end

endmodule
