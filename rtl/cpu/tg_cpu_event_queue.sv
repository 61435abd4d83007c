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

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  tg_event_t slots_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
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
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      event_drop <= 1'b0;
    end else begin
      event_drop <= offered && !push;
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Event slots, data only
  always_ff @(posedge clk) begin
    if (push) begin
      slots_q[write_ptr_q] <= lookup_cpu_event;
    end
  end

  assign event_valid = count_q != '0;
  assign event_head  = slots_q[read_ptr_q];

endmodule
