// Event queue towards the CPU port, dropping a push into a full queue
module tg_event_queue
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic queue_push,
    input tg_event_t queue_push_event,
    output tg_event_t lookup_cpu_event,
    input logic cpu_lookup_event_ready,
    output logic queue_drop
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  tg_event_t fifo_q[DEPTH];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W:0] count_q;
  logic full;
  logic pop;
  logic push;

  assign full = (count_q == (PTR_W + 1)'(DEPTH));
  assign pop  = (count_q != '0) && cpu_lookup_event_ready;
  assign push = queue_push && (!full || pop);

  always_comb begin
    lookup_cpu_event = fifo_q[head_q];
    lookup_cpu_event.valid = (count_q != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < DEPTH; index++) begin
        fifo_q[index] <= '0;
      end
      head_q <= '0;
      count_q <= '0;
      queue_drop <= 1'b0;
    end else begin
      queue_drop <= queue_push && !push;
      if (push) begin
        fifo_q[head_q+PTR_W'(count_q)] <= queue_push_event;
      end
      if (pop) begin
        head_q <= head_q + PTR_W'(1);
      end
      count_q <= count_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

endmodule
