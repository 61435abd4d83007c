// Bound checker of the parser and lookup
// The assertions sample the reset that also clears the checker's own
// counters asynchronously, which the linter reports against the top port
/* verilator lint_off SYNCASYNCNET */
module tg_lookup_chk
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic rx_beat_valid[NUM_PORTS],
    input tg_beat_t rx_beat[NUM_PORTS],
    input tg_fwd_t lookup_ibm_fwd[NUM_PORTS],
    input logic lookup_ctrl_done,
    input logic lookup_ctrl_busy,
    input tg_event_t lookup_cpu_event,
    input logic cpu_lookup_event_ready,
    input logic engine_copy_post,
    input logic [NUM_COPIES-1:0][COPY_WRITE_DEPTH-1:0] copy_fill
);

  // Frames waiting for their final result, per port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [1:0] open_frames_q;
    logic last_closed_q;
    logic frame_sop;
    logic frame_final;

    assign frame_sop = init_done && rx_beat_valid[port] && !rx_beat[port].hdr && rx_beat[port].sop;
    assign frame_final = lookup_ibm_fwd[port].valid && lookup_ibm_fwd[port].final_decision;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_frames_q <= '0;
        last_closed_q <= 1'b0;
      end else begin
        open_frames_q <= open_frames_q + 2'(frame_sop) - 2'(frame_final);
        last_closed_q <= frame_final && (open_frames_q == 2'd1) && !frame_sop;
      end
    end

    no_result_during_init :
    assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !lookup_ibm_fwd[port].valid);

    final_has_frame :
    assert property (@(posedge clk) disable iff (!rst_n) frame_final |-> open_frames_q != '0);

    early_has_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_ibm_fwd[port].valid && !lookup_ibm_fwd[port].final_decision |-> open_frames_q != '0);

    at_most_two_open :
    assert property (@(posedge clk) disable iff (!rst_n) open_frames_q != 2'd3);

    one_final_per_frame :
    assert property (@(posedge clk) disable iff (!rst_n) last_closed_q |-> !frame_final);

    never_to_ingress :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_ibm_fwd[port].valid |-> !lookup_ibm_fwd[port].port_map[port]);

    drop_has_no_map :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_ibm_fwd[port].valid && lookup_ibm_fwd[port].drop |->
        lookup_ibm_fwd[port].port_map == '0);
  end

  // Last cycle's handshake state
  logic busy_q;
  logic event_stalled_q;
  tg_event_t event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      event_stalled_q <= 1'b0;
      event_q <= '0;
    end else begin
      busy_q <= lookup_ctrl_busy;
      event_stalled_q <= lookup_cpu_event.valid && !cpu_lookup_event_ready;
      event_q <= lookup_cpu_event;
    end
  end

  // Table commands
  busy_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> lookup_ctrl_busy);

  done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_ctrl_done |-> busy_q);

  // Row writes: never one into a full copy queue
  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_copy
    post_into_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_copy_post |-> !copy_fill[copy][COPY_WRITE_DEPTH-1]);

    fill_is_thermometer :
    assert property (@(posedge clk) disable iff (!rst_n)
        (copy_fill[copy] & ~(copy_fill[copy] >> 1)) == (copy_fill[copy] ^ (copy_fill[copy] >> 1)));
  end

  // Event handshake
  event_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_stalled_q |-> lookup_cpu_event.valid && (lookup_cpu_event == event_q));

endmodule

bind tg_lookup tg_lookup_chk u_lookup_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .init_done(init_done),
    .rx_beat_valid(rx_beat_valid),
    .rx_beat(rx_beat),
    .lookup_ibm_fwd(lookup_ibm_fwd),
    .lookup_ctrl_done(lookup_ctrl_rsp.done),
    .lookup_ctrl_busy(lookup_ctrl_busy),
    .lookup_cpu_event(lookup_cpu_event),
    .cpu_lookup_event_ready(cpu_lookup_event_ready),
    .engine_copy_post(engine_copy_post),
    .copy_fill(copy_fill)
);
