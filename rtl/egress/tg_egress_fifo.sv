// Egress FIFO of one port. While it is empty an arriving beat is offered to
// the editor in the same cycle, and kept only if the editor does not take it,
// so a cut-through frame loses no cycle here. Kept beats land in a short flop
// queue while the RAM is empty, and once the port falls behind they queue in
// the RAM and are prefetched into the flop queue in order. Room is granted
// against the full RAM depth less every beat a source may still have in flight.
module tg_egress_fifo
  import tg_pkg::*;
  import tg_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic fifo_flush,
    input logic fifo_write,
    input tg_egress_entry_t fifo_wdata,

    input logic fifo_pop,
    output tg_egress_entry_t fifo_head,
    output logic fifo_head_valid,

    output logic fifo_room,
    output logic fifo_empty,
    input logic [WORD_CNT_W-1:0] fifo_prefill_words,
    output logic fifo_eop_held,
    output logic fifo_prefilled
);

  localparam int unsigned ENTRY_W = $bits(tg_egress_entry_t);
  localparam int unsigned ADDR_W = $clog2(EGRESS_FIFO_WORDS);
  localparam int unsigned COUNT_W = $clog2(EGRESS_FIFO_WORDS + 1);
  localparam int unsigned QUEUE_W = $clog2(OUT_QUEUE_DEPTH + 1);
  localparam int unsigned OCC_W = COUNT_W + 1;

  // RAM side
  logic [ADDR_W-1:0] ram_wptr_q;
  logic [ADDR_W-1:0] ram_rptr_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic ram_read_pending_q;
  logic ram_write;
  logic ram_read;
  logic [ENTRY_W-1:0] ram_rdata;

  // Flop queue, head at 0
  tg_egress_entry_t queue_q[OUT_QUEUE_DEPTH];
  logic [QUEUE_W-1:0] queue_count_q;
  logic [QUEUE_W-1:0] queue_after_pop;
  logic [QUEUE_W-1:0] queue_count_next;
  logic queue_push;
  logic fall_through;
  logic kept_write;
  logic queue_pop;
  logic direct_write;
  tg_egress_entry_t queue_push_data;

  // Occupancy and room
  logic [OCC_W-1:0] occupancy_next;
  logic [OCC_W-1:0] occupancy_q;
  logic [ROOM_ROUND_TRIP-1:0] room_history_q;
  logic [OCC_W-1:0] room_in_flight;
  logic room_next;
  logic [COUNT_W-1:0] eop_count_q;

  // Fall-through when empty
  assign fall_through = fifo_write && (queue_count_q == '0) && (ram_count_q == '0) &&
      !ram_read_pending_q;
  assign kept_write = fifo_write && !(fall_through && fifo_pop);
  assign queue_pop = fifo_pop && (queue_count_q != '0);
  assign queue_after_pop = queue_count_q - QUEUE_W'(queue_pop);

  // Write path
  assign direct_write = kept_write && (ram_count_q == '0) && !ram_read_pending_q &&
      (queue_after_pop < QUEUE_W'(OUT_QUEUE_DEPTH));
  assign ram_write = kept_write && !direct_write;

  assign queue_push = direct_write || ram_read_pending_q;
  assign queue_push_data = ram_read_pending_q ? tg_egress_entry_t'(ram_rdata) : fifo_wdata;
  assign queue_count_next = queue_after_pop + QUEUE_W'(queue_push);

  // A read is issued only if its word will find a free queue slot
  assign ram_read = (ram_count_q != '0) && (queue_count_next < QUEUE_W'(OUT_QUEUE_DEPTH));

  tg_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(EGRESS_FIFO_WORDS)
  ) u_ram (
      .clk(clk),
      .ram_write(ram_write),
      .ram_waddr(ram_wptr_q),
      .ram_wdata(fifo_wdata),
      .ram_read(ram_read),
      .ram_raddr(ram_rptr_q),
      .ram_rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wptr_q <= '0;
      ram_rptr_q <= '0;
      ram_count_q <= '0;
      ram_read_pending_q <= 1'b0;
    end else if (fifo_flush) begin
      ram_wptr_q <= '0;
      ram_rptr_q <= '0;
      ram_count_q <= '0;
      ram_read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        ram_wptr_q <= ram_wptr_q + 1'b1;
      end
      if (ram_read) begin
        ram_rptr_q <= ram_rptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      ram_read_pending_q <= ram_read;
    end
  end

  // Queue shifts down on a pop, and a push lands behind the survivors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (fifo_flush) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < OUT_QUEUE_DEPTH; slot++) begin
      if (queue_push && (QUEUE_W'(slot) == queue_after_pop)) begin
        queue_q[slot] <= queue_push_data;
      end else if (queue_pop && (slot < OUT_QUEUE_DEPTH - 1)) begin
        queue_q[slot] <= queue_q[slot+1];
      end
    end
  end

  assign fifo_head = (queue_count_q != '0) ? queue_q[0] : fifo_wdata;
  assign fifo_head_valid = (queue_count_q != '0) || fall_through;

  // Occupancy
  assign occupancy_next = OCC_W'(ram_count_q) + OCC_W'(ram_write) - OCC_W'(ram_read) +
      OCC_W'(ram_read) + OCC_W'(queue_count_next);

  always_comb begin
    room_in_flight = '0;
    for (int slot = 0; slot < ROOM_ROUND_TRIP; slot++) begin
      room_in_flight = room_in_flight + OCC_W'(room_history_q[slot]);
    end
  end

  // The room decided now may bring one more beat, so it counts itself
  assign room_next = (occupancy_next + room_in_flight + OCC_W'(EGRESS_ROOM_WORDS) + 1'b1) <=
      OCC_W'(EGRESS_FIFO_WORDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      room_history_q <= '0;
      eop_count_q <= '0;
    end else if (fifo_flush) begin
      occupancy_q <= '0;
      room_history_q <= {room_history_q[ROOM_ROUND_TRIP-2:0], room_next};
      eop_count_q <= '0;
    end else begin
      occupancy_q <= occupancy_next;
      room_history_q <= {room_history_q[ROOM_ROUND_TRIP-2:0], room_next};
      eop_count_q <= eop_count_q + COUNT_W'(kept_write && fifo_wdata.beat.eop) -
          COUNT_W'(queue_pop && fifo_head.beat.eop);
    end
  end

  assign fifo_room = room_history_q[0];
  assign fifo_empty = (occupancy_q == '0);
  assign fifo_eop_held = (eop_count_q != '0);
  assign fifo_prefilled = (occupancy_q >= OCC_W'(fifo_prefill_words));

endmodule
