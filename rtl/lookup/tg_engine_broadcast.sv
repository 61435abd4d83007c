// Row writes of the update engine to the master and every lookup copy. After
// reset we clear every row of the master and the copies together. Later each
// row write is posted for one cycle and held until no copy has it pending, and
// only then do we report it done to the step that asked for it.
module tg_engine_broadcast
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_row_write_req_t front_write_req,
    input tg_row_write_req_t walk_write_req,
    input tg_row_write_req_t sweep_write_req,
    output logic write_done,

    output logic init_active,
    output logic [TBL_ADDR_W-1:0] init_addr,
    output logic init_done,

    output logic engine_copy_post,
    output tg_tbl_write_t engine_copy_write,
    input logic copies_pending
);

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

  // Only one engine step owns the broadcast at a time
  assign write_req = front_write_req | walk_write_req | sweep_write_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BROADCAST_INIT;
      write_q <= '0;
      init_addr_q <= '0;
      init_done_q <= 1'b0;
    end else begin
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
          state_q <= BROADCAST_WAIT;
        end

        BROADCAST_WAIT: begin
          if (!copies_pending) begin
            state_q <= BROADCAST_IDLE;
          end
        end

        default: begin
          state_q <= BROADCAST_IDLE;
        end
      endcase
    end
  end

  assign write_done = (state_q == BROADCAST_WAIT) && !copies_pending;

  assign init_active = (state_q == BROADCAST_INIT);
  assign init_addr = init_addr_q;
  assign init_done = init_done_q;

  assign engine_copy_post = (state_q == BROADCAST_POST);
  assign engine_copy_write = write_q;

endmodule
