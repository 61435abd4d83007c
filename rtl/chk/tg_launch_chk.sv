// Launch of a copy against the speed it leaves at
module tg_launch_chk
  import tg_pkg::*;
  import tg_egress_pkg::*;
#(
    parameter int unsigned OCC_W = 10
) (
    input logic clk,
    // Assertions sample the reset to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic port_off,
    input tg_speed_e cfg_speed,
    input logic fifo_write,
    input logic [WORD_CNT_W-1:0] beat_prefill_words,
    input logic [WORD_CNT_W-1:0] header_prefill_words,
    input logic [OCC_W-1:0] occupancy,
    input logic fifo_eop_held,
    input logic editor_in_body,
    input logic launch_valid,
    input tg_speed_e launch_speed,
    input logic start_any,
    input logic armed_start,
    input logic hold_full
);

  // Committed speed of the last cycles, kept apart from the egress's history
  localparam int unsigned SPEED_AGES = 2;
  logic [SPEED_AGES-1:0] fast_past_q;
  logic [WORD_CNT_W-1:0] newest_prefill_q;
  logic armed_raised_q;
  tg_speed_e armed_speed_q;
  logic fast_recent;
  logic stored_start;
  logic stored_ready_seen;

  assign fast_recent = (cfg_speed == SPEED_25G) || (fast_past_q != '0);
  assign stored_start = start_any && !armed_start;
  assign stored_ready_seen = fifo_eop_held || !editor_in_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_past_q <= '0;
      newest_prefill_q <= '0;
      armed_raised_q <= 1'b0;
      armed_speed_q <= SPEED_10G;
    end else begin
      fast_past_q <= {fast_past_q[0], cfg_speed == SPEED_25G};
      if (port_off) begin
        newest_prefill_q <= '0;
      end else if (fifo_write) begin
        newest_prefill_q <= beat_prefill_words;
      end
      if (launch_valid) begin
        armed_raised_q <= fast_recent;
        armed_speed_q  <= launch_speed;
      end else begin
        armed_raised_q <= armed_raised_q || fast_recent;
      end
    end
  end

  // A fast-path copy fed at 10G never starts once its egress ran at 25G
  a_bypass_start_speed :
  assert property (@(posedge clk) disable iff (!rst_n || port_off)
      armed_start && (armed_speed_q == SPEED_10G) |-> !armed_raised_q && !fast_recent);

  // A copy from the FIFO starts with its end or its prefill there, the larger
  // of its header's and its newest beat's
  a_stored_start_prefill :
  assert property (@(posedge clk) disable iff (!rst_n || port_off)
      stored_start |-> stored_ready_seen ||
      ((32'(occupancy) >= 32'(header_prefill_words)) &&
       (32'(occupancy) >= 32'(newest_prefill_q))));

  // A held copy waits for the full threshold
  a_stored_start_full :
  assert property (@(posedge clk) disable iff (!rst_n || port_off)
      stored_start && hold_full |-> stored_ready_seen ||
      (32'(occupancy) >= EGRESS_PREFILL_WORDS));

endmodule

bind tg_egress tg_launch_chk #(
    .OCC_W($clog2(tg_pkg::EGRESS_FIFO_WORDS + 1) + 1)
) u_launch_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .port_off(port_off),
    .cfg_speed(cfg.speed),
    .fifo_write(fifo_write),
    .beat_prefill_words(fifo_wdata.prefill_words),
    .header_prefill_words(editor_prefill_words),
    .occupancy(u_fifo.occupancy_q),
    .fifo_eop_held(fifo_eop_held),
    .editor_in_body(editor_in_body),
    .launch_valid(launch.valid),
    .launch_speed(launch.src_speed),
    .start_any(u_framer.start_any),
    .armed_start(u_framer.armed_start),
    .hold_full(hold_full)
);
