// Learning and table events waiting for a gap between frames to the CPU
module tg_cpu_event_queue
  import tg_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic port_stopped,

    input tg_event_t lookup_cpu_event,
    output logic cpu_lookup_event_ready,

    output logic event_valid,
    output tg_event_t event_head,
    input logic event_pop,

    output logic event_drop
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0] count_q;
  logic offered;
  logic push;
  logic pop;

  // Every offered event is taken. It is dropped and counted when the queue is
  // full or the port is stopped.
  assign cpu_lookup_event_ready = rst_n;
  assign offered = lookup_cpu_event.valid && cpu_lookup_event_ready;
  assign push = offered && !port_stopped && (32'(count_q) < DEPTH);
  assign pop = event_pop && event_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_drop <= 1'b0;
    end else begin
      event_drop <= offered && !push;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tg_fifo_small #(
      .WIDTH($bits(tg_event_t)),
      .DEPTH(DEPTH),
      .DATA_RESET(1'b0)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(push),
      .fifo_push_data(lookup_cpu_event),
      .fifo_pop(pop),
      .fifo_head_data(event_head),
      .fifo_count(count_q),
      .fifo_head_slot(),
      .fifo_tail_slot()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign event_valid = count_q != '0;

endmodule
