// Small first-word-fall-through FIFO in flops
module tg_ibm_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic flush,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic pop,
    output logic [WIDTH-1:0] head_data,
    output logic [CNT_W-1:0] count,
    output logic empty,
    output logic full
);

  logic [WIDTH-1:0] slot_data[DEPTH];
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [CNT_W-1:0] count_q;

  assign head_data = slot_data[read_ptr_q];
  assign count = count_q;
  assign empty = (count_q == '0);
  assign full = (count_q == CNT_W'(DEPTH));

  // A push in a flush cycle starts the refilled FIFO
  always_ff @(posedge clk) begin
    if (push) begin
      slot_data[flush?'0 : write_ptr_q] <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else if (flush) begin
      read_ptr_q <= '0;
      write_ptr_q <= PTR_W'(push);
      count_q <= CNT_W'(push);
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + PTR_W'(1);
      end
      if (push != pop) begin
        count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
      end
    end
  end

endmodule
