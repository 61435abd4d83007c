// Small FIFO in flops, with the head word readable while it is valid
module tg_fifo_small #(
    parameter  int unsigned WIDTH      = 8,
    // A power of two, so the slot pointers simply wrap
    parameter  int unsigned DEPTH      = 4,
    parameter  bit          DATA_RESET = 1'b1,
    localparam int unsigned SLOT_W     = $clog2(DEPTH),
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // A push into a full FIFO must come with a pop, and takes the slot it frees
    input logic fifo_push,
    input logic [WIDTH-1:0] fifo_push_data,
    input logic fifo_pop,

    output logic [  WIDTH-1:0] fifo_head_data,
    output logic [COUNT_W-1:0] fifo_count,
    // For state that the user keeps beside each entry
    output logic [ SLOT_W-1:0] fifo_head_slot,
    output logic [ SLOT_W-1:0] fifo_tail_slot
);

  logic [  WIDTH-1:0] slot_data_q[DEPTH];
  logic [ SLOT_W-1:0] head_q;
  logic [ SLOT_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (fifo_push) begin
        tail_q <= tail_q + SLOT_W'(1);
      end
      if (fifo_pop) begin
        head_q <= head_q + SLOT_W'(1);
      end
      if (fifo_push != fifo_pop) begin
        count_q <= fifo_push ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
      end
    end
  end

  // Slots. Their reset can be left off where nothing reads the head of an
  // empty FIFO.
  if (DATA_RESET) begin : g_slot_reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int slot = 0; slot < DEPTH; slot++) begin
          slot_data_q[slot] <= '0;
        end
      end else if (fifo_push) begin
        slot_data_q[tail_q] <= fifo_push_data;
      end
    end
  end else begin : g_slot
    always_ff @(posedge clk) begin
      if (fifo_push) begin
        slot_data_q[tail_q] <= fifo_push_data;
      end
    end
  end

  assign fifo_head_data = slot_data_q[head_q];
  assign fifo_count = count_q;
  assign fifo_head_slot = head_q;
  assign fifo_tail_slot = tail_q;

endmodule
