// Parser and lookup, with a parser and decision per port, a table copy per
// port pair, the learn queue and the update engine with the master copy
module tg_lookup
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Receive settings of the frame each port is sending us, as the receive
    // MAC took them at /S/
    input tg_port_cfg_t   port_cfg  [NUM_PORTS],
    // Port enable and soft reset act in the receive MAC, which then sends
    // nothing, so the lookup needs no copy of them
    /* verilator lint_off UNUSEDSIGNAL */
    input tg_port_ctl_t   port_ctl  [NUM_PORTS],
    /* verilator lint_on UNUSEDSIGNAL */
    input tg_global_cfg_t global_cfg,

    // Receive streams of every port
    input logic rx_beat_valid[NUM_PORTS],
    input tg_beat_t rx_beat[NUM_PORTS],

    // At 10G an early result (final_decision clear) may come first, and every
    // frame gets one final result
    output tg_fwd_t lookup_ibm_fwd[NUM_PORTS],

    // Table commands from the register block
    input tg_tbl_cmd_t ctrl_lookup_cmd,
    output tg_tbl_rsp_t lookup_ctrl_rsp,
    output logic lookup_ctrl_busy,

    // Learning and table events for the CPU
    output tg_event_t lookup_cpu_event,
    input logic cpu_lookup_event_ready,

    output tg_global_evt_t lookup_stat_evt,
    output logic init_done
);

  // Second reset synchronizer stage
  logic unit_rst_n;

  tg_reset_stage u_reset_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n)
  );

  // Port side
  tg_lkp_req_t port_da_req[NUM_PORTS];
  tg_lkp_req_t port_sa_req[NUM_PORTS];
  tg_da_result_t port_da_result[NUM_PORTS];
  tg_sa_result_t port_sa_result[NUM_PORTS];
  tg_learn_req_t port_learn_req[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic key_valid;
    logic [VID_W-1:0] key_vid;
    logic [MAC_W-1:0] key_da;
    logic [MAC_W-1:0] key_sa;
    logic key_learn;
    tg_speed_e frame_speed;
    logic frame_learn_en;
    logic parse_done;
    tg_parse_t parse_result;
    logic eop_valid;
    logic eop_err;

    tg_parser u_parser (
        .clk(clk),
        .rst_n(unit_rst_n),
        .init_done(init_done),
        .port_speed(port_cfg[port].speed),
        .port_learn_en(port_cfg[port].learn_en),
        .port_vid(port_cfg[port].port_vid),
        .rx_beat_valid(rx_beat_valid[port]),
        .rx_beat(rx_beat[port]),
        .parser_key_valid(key_valid),
        .parser_key_vid(key_vid),
        .parser_key_da(key_da),
        .parser_key_sa(key_sa),
        .parser_key_learn(key_learn),
        .parser_speed(frame_speed),
        .parser_learn_en(frame_learn_en),
        .parser_done(parse_done),
        .parser_result(parse_result),
        .parser_eop_valid(eop_valid),
        .parser_eop_err(eop_err)
    );

    tg_fwd_decide #(
        .PORT(port)
    ) u_decide (
        .clk(clk),
        .rst_n(unit_rst_n),
        .global_cfg(global_cfg),
        .parser_key_valid(key_valid),
        .parser_key_vid(key_vid),
        .parser_key_da(key_da),
        .parser_key_sa(key_sa),
        .parser_key_learn(key_learn),
        .parser_speed(frame_speed),
        .parser_learn_en(frame_learn_en),
        .parser_done(parse_done),
        .parser_result(parse_result),
        .parser_eop_valid(eop_valid),
        .parser_eop_err(eop_err),
        .decide_da_req(port_da_req[port]),
        .decide_sa_req(port_sa_req[port]),
        .copy_da_result(port_da_result[port]),
        .copy_sa_result(port_sa_result[port]),
        .decide_fwd(lookup_ibm_fwd[port]),
        .decide_learn_req(port_learn_req[port])
    );
  end

  // Update engine and master copy
  logic init_active;
  logic [TBL_ADDR_W-1:0] init_addr;
  logic engine_copy_post;
  tg_tbl_write_t engine_copy_write;
  logic [NUM_COPIES-1:0][COPY_WRITE_DEPTH-1:0] copy_fill;
  logic [COPY_WRITE_DEPTH-1:0] copies_fill;
  tg_learn_req_t queue_engine_learn;
  logic engine_queue_pop;
  logic engine_event_drop;
  logic [NUM_PORTS-1:0] queue_learn_drop;
  logic [NUM_PORTS-1:0] copy_sa_drop;

  tg_update_engine u_engine (
      .clk(clk),
      .rst_n(unit_rst_n),
      .global_aging_period(global_cfg.aging_period),
      .ctrl_lookup_cmd(ctrl_lookup_cmd),
      .lookup_ctrl_rsp(lookup_ctrl_rsp),
      .lookup_ctrl_busy(lookup_ctrl_busy),
      .queue_engine_learn(queue_engine_learn),
      .engine_queue_pop(engine_queue_pop),
      .init_active(init_active),
      .init_addr(init_addr),
      .init_done(init_done),
      .engine_copy_post(engine_copy_post),
      .engine_copy_write(engine_copy_write),
      .copies_fill(copies_fill),
      .lookup_cpu_event(lookup_cpu_event),
      .cpu_lookup_event_ready(cpu_lookup_event_ready),
      .engine_event_drop(engine_event_drop)
  );

  // Table copies
  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_copy
    tg_lkp_req_t da_req[2];
    tg_lkp_req_t sa_req[2];
    tg_da_result_t da_result[2];
    tg_sa_result_t sa_result[2];

    for (genvar side = 0; side < 2; side++) begin : g_side
      assign da_req[side] = port_da_req[2*copy+side];
      assign sa_req[side] = port_sa_req[2*copy+side];
      assign port_da_result[2*copy+side] = da_result[side];
      assign port_sa_result[2*copy+side] = sa_result[side];
    end

    tg_lookup_copy u_copy (
        .clk(clk),
        .rst_n(unit_rst_n),
        .init_active(init_active),
        .init_addr(init_addr),
        .port_copy_da_req(da_req),
        .port_copy_sa_req(sa_req),
        .engine_copy_post(engine_copy_post),
        .engine_copy_write(engine_copy_write),
        .copy_engine_fill(copy_fill[copy]),
        .copy_port_da_result(da_result),
        .copy_port_sa_result(sa_result),
        .copy_sa_drop(copy_sa_drop[2*copy+:2])
    );
  end

  // Deepest write queue of any copy
  always_comb begin
    copies_fill = '0;
    for (int copy = 0; copy < NUM_COPIES; copy++) begin
      copies_fill |= copy_fill[copy];
    end
  end

  // Learn requests
  tg_learn_queue u_learn_queue (
      .clk(clk),
      .rst_n(unit_rst_n),
      .port_queue_learn(port_learn_req),
      .queue_engine_learn(queue_engine_learn),
      .engine_queue_pop(engine_queue_pop),
      .queue_learn_drop(queue_learn_drop)
  );

  // Drop counts
  tg_pulse_merge #(
      .INPUTS(NUM_PORTS)
  ) u_sa_drop_merge (
      .clk(clk),
      .rst_n(unit_rst_n),
      .merge_in(copy_sa_drop),
      .merge_out(lookup_stat_evt.sa_lookup_drop)
  );

  tg_pulse_merge #(
      .INPUTS(NUM_PORTS)
  ) u_learn_drop_merge (
      .clk(clk),
      .rst_n(unit_rst_n),
      .merge_in(queue_learn_drop),
      .merge_out(lookup_stat_evt.learn_drop)
  );

  // The CPU port takes every event it is offered and counts its own drops,
  // so this one only counts if the port ever holds events back
  assign lookup_stat_evt.event_drop  = engine_event_drop;
  assign lookup_stat_evt.inject_drop = 1'b0;

endmodule
