// Free page FIFO with two return ports, filled by an init sweep after reset
module tg_ibm_free_list
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic pop,
    output logic [PAGE_W-1:0] head_page,

    input logic writer_push,
    input logic [PAGE_W-1:0] writer_page,
    input logic queues_push,
    input logic [PAGE_W-1:0] queues_page,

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
      if (writer_push) begin
        slot_page[tail_q] <= writer_page;
      end
      if (queues_push) begin
        slot_page[writer_push?tail_next : tail_q] <= queues_page;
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
      if (writer_push || queues_push) begin
        tail_q <= tail_q + PAGE_W'(writer_push) + PAGE_W'(queues_push);
      end
      if (writer_push || queues_push || pop) begin
        count_q <= count_q + PAGE_CNT_W'(writer_push) + PAGE_CNT_W'(queues_push) - PAGE_CNT_W'(pop);
      end
    end
  end

endmodule
