// Row writes of the update engine to the master and every lookup copy. After
// reset we clear every row of the master and the copies together. Later the
// learn pipeline posts its writes straight away, having reserved room in the
// copy queues beforehand. A write of the slow path is posted once the copies
// have room, and reported done when no copy holds any write.
module tg_engine_broadcast
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_row_write_req_t learn_write_req,
    input tg_row_write_req_t front_write_req,
    input tg_row_write_req_t walk_write_req,
    input tg_row_write_req_t sweep_write_req,
    output logic write_done,

    output logic init_active,
    output logic [TBL_ADDR_W-1:0] init_addr,
    output logic init_done,

    output logic engine_copy_post,
    output tg_tbl_write_t engine_copy_write,
    input logic [COPY_WRITE_DEPTH-1:0] copies_fill
);

  localparam int unsigned FILL_W = $clog2(COPY_WRITE_DEPTH + 1);

  typedef enum logic [1:0] {
    BROADCAST_INIT,
    BROADCAST_IDLE,
    BROADCAST_POST,
    BROADCAST_WAIT
  } tg_broadcast_state_e;

  tg_broadcast_state_e state_q;
  tg_row_write_req_t write_req;
  tg_tbl_write_t write_q;
  logic [TBL_ADDR_W-1:0] init_addr_q;
  logic init_done_q;
  logic slow_post;
  logic post_q;
  logic [FILL_W-1:0] fill_q;

  // Only one step of the slow path owns the broadcast at a time
  assign write_req = front_write_req | walk_write_req | sweep_write_req;

  // The copies' fill is a cycle old, so the write posted in that cycle is
  // counted on top of it
  assign slow_post = (state_q == BROADCAST_POST) &&
      ((FILL_W + 1)'(fill_q) + (FILL_W + 1)'(post_q) < (FILL_W + 1)'(COPY_WRITE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BROADCAST_INIT;
      write_q <= '0;
      init_addr_q <= '0;
      init_done_q <= 1'b0;
      post_q <= 1'b0;
      fill_q <= '0;
    end else begin
      post_q <= engine_copy_post;
      fill_q <= '0;
      for (int level = 0; level < COPY_WRITE_DEPTH; level++) begin
        if (copies_fill[level]) begin
          fill_q <= FILL_W'(level + 1);
        end
      end

      unique case (state_q)
        BROADCAST_INIT: begin
          init_addr_q <= init_addr_q + TBL_ADDR_W'(1);
          if (init_addr_q == TBL_ADDR_W'(VLANS - 1)) begin
            init_done_q <= 1'b1;
            state_q <= BROADCAST_IDLE;
          end
        end

        BROADCAST_IDLE: begin
          if (write_req.valid) begin
            write_q <= write_req.write;
            state_q <= BROADCAST_POST;
          end
        end

        BROADCAST_POST: begin
          if (slow_post) begin
            state_q <= BROADCAST_WAIT;
          end
        end

        BROADCAST_WAIT: begin
          if (copies_fill == '0) begin
            state_q <= BROADCAST_IDLE;
          end
        end

        default: begin
          state_q <= BROADCAST_IDLE;
        end
      endcase
    end
  end

  // The copies count a write from the cycle after its post, so the first
  // cycle of the wait already sees it
  assign write_done = (state_q == BROADCAST_WAIT) && (copies_fill == '0);

  assign init_active = (state_q == BROADCAST_INIT);
  assign init_addr = init_addr_q;
  assign init_done = init_done_q;

  assign engine_copy_post = learn_write_req.valid || slow_post;
  assign engine_copy_write = learn_write_req.valid ? learn_write_req.write : write_q;

endmodule
