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
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  tg_event_t head_event;
  logic [COUNT_W-1:0] count_q;
  logic full;
  logic pop;
  logic push;

  assign full = (count_q == COUNT_W'(DEPTH));
  assign pop  = (count_q != '0) && cpu_lookup_event_ready;
  assign push = queue_push && (!full || pop);

  always_comb begin
    lookup_cpu_event = head_event;
    lookup_cpu_event.valid = (count_q != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_drop <= 1'b0;
    end else begin
      queue_drop <= queue_push && !push;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tg_fifo_small #(
      .WIDTH($bits(tg_event_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(push),
      .fifo_push_data(queue_push_event),
      .fifo_pop(pop),
      .fifo_head_data(head_event),
      .fifo_count(count_q),
      .fifo_head_slot(),
      .fifo_tail_slot()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
