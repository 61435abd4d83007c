// Learn requests of every port, one slot each, round-robin into a FIFO
module tg_learn_queue
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_learn_req_t port_queue_learn[NUM_PORTS],
    output tg_learn_req_t queue_engine_learn,
    input logic engine_queue_pop,
    output logic [NUM_PORTS-1:0] queue_learn_drop
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SEL_W = $clog2(NUM_PORTS);

  // Per-port slots
  tg_learn_req_t slot_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] slot_valid;
  logic [NUM_PORTS-1:0] slot_take;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slot
    assign slot_valid[port] = slot_q[port].valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        slot_q[port] <= '0;
      end
      queue_learn_drop <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        queue_learn_drop[port] <= port_queue_learn[port].valid && slot_valid[port] &&
            !slot_take[port];
        if (port_queue_learn[port].valid && (!slot_valid[port] || slot_take[port])) begin
          slot_q[port] <= port_queue_learn[port];
        end else if (slot_take[port]) begin
          slot_q[port].valid <= 1'b0;
        end
      end
    end
  end

  // Round-robin pick, registered
  logic [SEL_W-1:0] pointer_q;
  logic [NUM_PORTS-1:0] above_pointer;
  logic pick_any;
  logic [SEL_W-1:0] pick_port;
  tg_learn_req_t pick_q;
  logic [FIFO_COUNT_W-1:0] fifo_count_q;
  logic pick_allowed;

  assign pick_allowed = (fifo_count_q + FIFO_COUNT_W'(pick_q.valid)) < FIFO_COUNT_W'(FIFO_DEPTH);

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      above_pointer[port] = slot_valid[port] && (SEL_W'(port) >= pointer_q);
    end
    pick_any  = (|slot_valid) && pick_allowed;
    pick_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (slot_valid[port]) begin
        pick_port = SEL_W'(port);
      end
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (above_pointer[port]) begin
        pick_port = SEL_W'(port);
      end
    end
    slot_take = '0;
    slot_take[pick_port] = pick_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
      pick_q <= '0;
    end else begin
      pick_q <= '0;
      if (pick_any) begin
        pick_q <= slot_q[pick_port];
        pointer_q <= pick_port + SEL_W'(1);
      end
    end
  end

  // FIFO towards the update engine
  tg_learn_req_t fifo_head;
  logic fifo_pop;

  assign fifo_pop = engine_queue_pop && (fifo_count_q != '0);
  always_comb begin
    queue_engine_learn = fifo_head;
    queue_engine_learn.valid = (fifo_count_q != '0);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tg_fifo_small #(
      .WIDTH($bits(tg_learn_req_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(pick_q.valid),
      .fifo_push_data(pick_q),
      .fifo_pop(fifo_pop),
      .fifo_head_data(fifo_head),
      .fifo_count(fifo_count_q),
      .fifo_head_slot(),
      .fifo_tail_slot()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
