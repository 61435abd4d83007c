// CPU port with its inject path, egress FIFO and event queue
module tg_cpu_port
  import tg_pkg::*;
(
    input logic clk,
    // The bound checkers' disable iff samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input tg_port_ctl_t ctl,
    input tg_global_cfg_t global_cfg,
    input tg_time_t time_now,

    // Inject stream from the CPU
    input logic [DATA_W-1:0] s_axis_tdata,
    input logic [LANES-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic s_axis_tvalid,
    output logic s_axis_tready,

    // Stream to the CPU
    output logic [DATA_W-1:0] m_axis_tdata,
    output logic [LANES-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic m_axis_tvalid,
    input logic m_axis_tready,

    // CPU buffer manager
    output logic cpu_ibm_beat_valid,
    output tg_beat_t cpu_ibm_beat,
    output logic [CYCLE_W-1:0] cpu_ibm_sof_cycle,
    output tg_fwd_t cpu_ibm_fwd,
    input logic [PAGE_CNT_W-1:0] ibm_cpu_free_pages,
    input logic init_done,

    // CPU egress
    input tg_launch_t arb_egress_launch,
    input tg_xout_t xbar_egress_beat,
    output logic egress_room,
    output logic egress_idle,
    output logic [WORD_CNT_W-1:0] cpu_room_words,

    // Learning and table events
    input tg_event_t lookup_cpu_event,
    output logic cpu_lookup_event_ready,

    output tg_tx_evt_t tx_stat_evt,
    output logic event_drop,
    output logic inject_drop
);

  // Second reset synchronizer stage
  logic unit_rst_n;

  tg_reset_stage u_reset_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n)
  );

  localparam int unsigned FIFO_WORDS = 640;
  localparam int unsigned EVENT_DEPTH = 8;

  // The CPU egress is never on the fast path and takes no global setting
  /* verilator lint_off UNUSEDSIGNAL */
  tg_launch_t unused_launch;
  tg_global_cfg_t unused_global_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_launch = arb_egress_launch;
  assign unused_global_cfg = global_cfg;

  logic word_valid;
  logic [DATA_W-1:0] word_data;
  logic word_pop;
  logic stream_idle;
  logic event_valid;
  tg_event_t event_head;
  logic event_pop;
  logic port_stopped;
  // The overflow pulse has no counter and is watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic overflow_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stop_drop;
  tg_tx_evt_t stream_stat_evt;

  tg_cpu_inject u_inject (
      .clk(clk),
      .rst_n(unit_rst_n),
      .ctl(ctl),
      .time_now(time_now),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .cpu_ibm_beat_valid(cpu_ibm_beat_valid),
      .cpu_ibm_beat(cpu_ibm_beat),
      .cpu_ibm_sof_cycle(cpu_ibm_sof_cycle),
      .cpu_ibm_fwd(cpu_ibm_fwd),
      .ibm_cpu_free_pages(ibm_cpu_free_pages),
      .init_done(init_done),
      .inject_drop(inject_drop)
  );

  tg_cpu_extract #(
      .FIFO_WORDS(FIFO_WORDS)
  ) u_extract (
      .clk(clk),
      .rst_n(unit_rst_n),
      .ctl(ctl),
      .xbar_egress_beat(xbar_egress_beat),
      .egress_room(egress_room),
      .egress_idle(egress_idle),
      .cpu_room_words(cpu_room_words),
      .word_valid(word_valid),
      .word_data(word_data),
      .word_pop(word_pop),
      .stream_idle(stream_idle),
      .overflow_drop(overflow_drop),
      .stop_drop(stop_drop)
  );

  assign port_stopped = !ctl.enable || ctl.soft_reset;

  tg_cpu_event_queue #(
      .DEPTH(EVENT_DEPTH)
  ) u_event_queue (
      .clk(clk),
      .rst_n(unit_rst_n),
      .port_stopped(port_stopped),
      .lookup_cpu_event(lookup_cpu_event),
      .cpu_lookup_event_ready(cpu_lookup_event_ready),
      .event_valid(event_valid),
      .event_head(event_head),
      .event_pop(event_pop),
      .event_drop(event_drop)
  );

  tg_cpu_stream_out u_stream_out (
      .clk(clk),
      .rst_n(unit_rst_n),
      .word_valid(word_valid),
      .word_data(word_data),
      .word_pop(word_pop),
      .stream_idle(stream_idle),
      .event_valid(event_valid),
      .event_head(event_head),
      .event_pop(event_pop),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .tx_stat_evt(stream_stat_evt)
  );

  // Copies dropped by a stop count with the delivered frames' event
  always_comb begin
    tx_stat_evt = stream_stat_evt;
    tx_stat_evt.discarded = DISCARD_W'(stop_drop);
  end

endmodule
