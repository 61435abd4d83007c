// Switching subsystem top, with 32 Ethernet ports and the CPU port around a
// 33 x 33 crossbar. Each port has its own RX MAC, buffer manager and egress
// path, while the lookup, arbiter, time base and register block are shared.
module tg_switch
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PCS receive
    input logic [NUM_PORTS-1:0] xgmii_rx_valid,
    input logic [NUM_PORTS-1:0][DATA_W-1:0] xgmii_rx_data,
    input logic [NUM_PORTS-1:0][LANES-1:0] xgmii_rx_ctrl,

    // PCS transmit
    input logic [NUM_PORTS-1:0] xgmii_tx_strobe,
    output logic [NUM_PORTS-1:0][DATA_W-1:0] xgmii_tx_data,
    output logic [NUM_PORTS-1:0][LANES-1:0] xgmii_tx_ctrl,

    // CPU inject stream
    input logic [DATA_W-1:0] s_axis_tdata,
    input logic [LANES-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic s_axis_tvalid,
    output logic s_axis_tready,

    // CPU receive stream
    output logic [DATA_W-1:0] m_axis_tdata,
    output logic [LANES-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic m_axis_tvalid,
    input logic m_axis_tready,

    // Register bus
    input logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [REG_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,

    // Time base
    input  logic pps_in,
    output logic pps_out
);

  logic sync_unit_rst_n;
  logic core_rst_n;

  // Settings and controls
  tg_port_cfg_t port_cfg[NUM_XPORTS];
  tg_port_ctl_t port_ctl[NUM_XPORTS];
  tg_global_cfg_t global_cfg;
  logic [NUM_XPORTS-1:0] egress_fast_map;
  logic [NUM_XPORTS-1:0] egress_enable_map;

  // Time
  tg_tb_ctl_t tb_ctl;
  tg_tb_stat_t tb_stat;
  tg_time_t port_time[NUM_XPORTS];

  // Ingress
  logic rx_beat_valid[NUM_PORTS];
  tg_beat_t rx_beat[NUM_PORTS];
  logic [CYCLE_W-1:0] rx_sof_cycle[NUM_PORTS];
  tg_rx_evt_t rx_stat_evt[NUM_PORTS];
  tg_fwd_t lookup_ibm_fwd[NUM_PORTS];

  // Table access and events
  tg_tbl_cmd_t ctrl_lookup_cmd;
  tg_tbl_rsp_t lookup_ctrl_rsp;
  logic lookup_ctrl_busy;
  tg_event_t lookup_cpu_event;
  logic cpu_lookup_event_ready;
  tg_global_evt_t lookup_stat_evt;
  tg_global_evt_t global_stat_evt;
  logic lookup_init_done;
  logic cpu_event_drop;
  logic cpu_inject_drop;

  // Buffer managers
  tg_port_cfg_t rx_frame_cfg[NUM_PORTS];
  tg_port_cfg_t ibm_rx_cfg[NUM_XPORTS];
  logic ibm_rx_valid[NUM_XPORTS];
  tg_beat_t ibm_rx_beat[NUM_XPORTS];
  logic [CYCLE_W-1:0] ibm_rx_sof_cycle[NUM_XPORTS];
  tg_fwd_t ibm_fwd[NUM_XPORTS];
  tg_fast_req_t ibm_arb_fast_req[NUM_XPORTS];
  tg_arb_req_t ibm_arb_req[NUM_XPORTS];
  tg_grant_t arb_ibm_grant[NUM_XPORTS];
  tg_chain_t arb_ibm_chain[NUM_XPORTS];
  tg_release_t ibm_arb_release[NUM_XPORTS];
  tg_xin_t ibm_xbar_beat[NUM_XPORTS];
  logic [PAGE_CNT_W-1:0] ibm_free_pages[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] ibm_init_done;
  tg_ibm_evt_t ibm_stats_event[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] ibm_busy_map[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] port_busy_map;
  logic init_done;

  // Crossbar and egress
  tg_xconn_t arb_xbar_conn[NUM_XPORTS];
  tg_launch_t arb_egress_launch[NUM_XPORTS];
  // The CPU egress keeps what it holds through a stop, so it has no use for the mark
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_XPORTS-1:0] arb_egress_stale;
  /* verilator lint_on UNUSEDSIGNAL */
  tg_xout_t xbar_egress_beat[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] egress_room_map;
  logic [NUM_XPORTS-1:0] egress_idle_map;
  logic [WORD_CNT_W-1:0] cpu_room_words;
  tg_tx_evt_t tx_stat_evt[NUM_XPORTS];
  // Fast-path copies held by an egress for a speed rise, with their source
  logic [NUM_XPORTS-1:0] egress_speed_hold;
  logic [PORT_W-1:0] egress_speed_hold_port[NUM_XPORTS];

  // CPU inject to buffer manager
  logic cpu_ibm_beat_valid;
  tg_beat_t cpu_ibm_beat;
  logic [CYCLE_W-1:0] cpu_ibm_sof_cycle;
  tg_fwd_t cpu_ibm_fwd;

  // The reset synchronizer's second register sits in each unit, so every
  // unit's reset tree starts inside its own layout. The registers of this
  // level take their own second stage.
  tg_reset_stage u_reset_sync (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(sync_unit_rst_n)
  );

  tg_reset_stage u_reset_core (
      .clk(clk),
      .rst_in_n(sync_unit_rst_n),
      .rst_out_n(core_rst_n)
  );

  // Control and statistics
  tg_ctrl u_ctrl (
      .clk(clk),
      .rst_n(sync_unit_rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .port_cfg(port_cfg),
      .port_ctl(port_ctl),
      .global_cfg(global_cfg),
      .tb_ctl(tb_ctl),
      .tb_stat(tb_stat),
      .ctrl_lookup_cmd(ctrl_lookup_cmd),
      .lookup_ctrl_rsp(lookup_ctrl_rsp),
      .lookup_ctrl_busy(lookup_ctrl_busy),
      .init_done(init_done),
      .rx_stat_evt(rx_stat_evt),
      .ibm_stats_event(ibm_stats_event),
      .tx_stat_evt(tx_stat_evt),
      .global_stat_evt(global_stat_evt),
      .port_busy_map(port_busy_map)
  );

  // Speed and enable maps are registered once here, because every buffer
  // manager and the arbiter fan out from them and the settings are static
  // on the scale of a cycle
  logic [NUM_XPORTS-1:0] egress_fast_map_d;
  logic [NUM_XPORTS-1:0] egress_enable_map_d;

  always_comb begin
    for (int port = 0; port < NUM_XPORTS; port++) begin
      egress_fast_map_d[port]   = (port_cfg[port].speed == SPEED_25G);
      egress_enable_map_d[port] = port_ctl[port].enable && !port_ctl[port].soft_reset;
    end
    // The CPU egress is served apart from the line-rate classes
    egress_fast_map_d[CPU_PORT] = 1'b1;
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      egress_fast_map   <= '1;
      egress_enable_map <= '0;
    end else begin
      egress_fast_map   <= egress_fast_map_d;
      egress_enable_map <= egress_enable_map_d;
    end
  end

  assign init_done = lookup_init_done && (&ibm_init_done);

  always_comb begin
    global_stat_evt = lookup_stat_evt;
    global_stat_evt.event_drop = lookup_stat_evt.event_drop || cpu_event_drop;
    global_stat_evt.inject_drop = cpu_inject_drop;
  end

  // Time base
  tg_time_base u_time_base (
      .clk(clk),
      .rst_n(sync_unit_rst_n),
      .tb_ctl(tb_ctl),
      .tb_stat(tb_stat),
      .pps_in(pps_in),
      .pps_out(pps_out),
      .port_time(port_time)
  );

  // Receive MACs
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rx
    tg_rx_mac #(
        .PORT(port)
    ) u_rx_mac (
        .clk(clk),
        .rst_n(sync_unit_rst_n),
        .ctl(port_ctl[port]),
        .cfg(port_cfg[port]),
        .init_done(init_done),
        .time_now(port_time[port]),
        .pcs_rx_valid(xgmii_rx_valid[port]),
        .pcs_rx_word('{data: xgmii_rx_data[port], ctrl: xgmii_rx_ctrl[port]}),
        .rx_beat_valid(rx_beat_valid[port]),
        .rx_beat(rx_beat[port]),
        .rx_sof_cycle(rx_sof_cycle[port]),
        .rx_frame_cfg(rx_frame_cfg[port]),
        .rx_stat_evt(rx_stat_evt[port])
    );

    assign ibm_rx_valid[port] = rx_beat_valid[port];
    assign ibm_rx_cfg[port] = rx_frame_cfg[port];
    assign ibm_rx_beat[port] = rx_beat[port];
    assign ibm_rx_sof_cycle[port] = rx_sof_cycle[port];
    assign ibm_fwd[port] = lookup_ibm_fwd[port];
  end

  assign ibm_rx_valid[CPU_PORT] = cpu_ibm_beat_valid;
  assign ibm_rx_cfg[CPU_PORT] = port_cfg[CPU_PORT];
  assign ibm_rx_beat[CPU_PORT] = cpu_ibm_beat;
  assign ibm_rx_sof_cycle[CPU_PORT] = cpu_ibm_sof_cycle;
  assign ibm_fwd[CPU_PORT] = cpu_ibm_fwd;

  // Lookup
  tg_lookup u_lookup (
      .clk(clk),
      .rst_n(sync_unit_rst_n),
      .port_cfg(rx_frame_cfg),
      .port_ctl(port_ctl[0:NUM_PORTS-1]),
      .global_cfg(global_cfg),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .lookup_ibm_fwd(lookup_ibm_fwd),
      .ctrl_lookup_cmd(ctrl_lookup_cmd),
      .lookup_ctrl_rsp(lookup_ctrl_rsp),
      .lookup_ctrl_busy(lookup_ctrl_busy),
      .lookup_cpu_event(lookup_cpu_event),
      .cpu_lookup_event_ready(cpu_lookup_event_ready),
      .lookup_stat_evt(lookup_stat_evt),
      .init_done(lookup_init_done)
  );

  // Buffer managers, the CPU's last
  for (genvar port = 0; port < NUM_XPORTS; port++) begin : g_ibm
    tg_ibm #(
        .PORT(port)
    ) u_ibm (
        .clk(clk),
        .rst_n(sync_unit_rst_n),
        .ctl(port_ctl[port]),
        .cfg(ibm_rx_cfg[port]),
        .global_cfg(global_cfg),
        .egress_fast_map(egress_fast_map),
        .egress_enable_map(egress_enable_map),
        .rx_beat_valid(ibm_rx_valid[port]),
        .rx_beat(ibm_rx_beat[port]),
        .rx_sof_cycle(ibm_rx_sof_cycle[port]),
        .cycle_now(port_time[port].cycle),
        .fwd(ibm_fwd[port]),
        .ibm_arb_fast_req(ibm_arb_fast_req[port]),
        .ibm_arb_req(ibm_arb_req[port]),
        .arb_ibm_grant(arb_ibm_grant[port]),
        .arb_ibm_chain(arb_ibm_chain[port]),
        .ibm_arb_release(ibm_arb_release[port]),
        .ibm_xbar_beat(ibm_xbar_beat[port]),
        .egress_room_map(egress_room_map),
        .free_pages(ibm_free_pages[port]),
        .init_done(ibm_init_done[port]),
        .ibm_stats_event(ibm_stats_event[port]),
        .egress_speed_hold(egress_speed_hold),
        .egress_speed_hold_port(egress_speed_hold_port),
        .ibm_busy_map(ibm_busy_map[port])
    );
  end

  // A port is busy while any buffer holds copies for it from before its stop
  logic [NUM_XPORTS-1:0] port_busy_map_d;

  always_comb begin
    port_busy_map_d = '0;
    for (int port = 0; port < NUM_XPORTS; port++) begin
      port_busy_map_d = port_busy_map_d | ibm_busy_map[port];
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      port_busy_map <= '0;
    end else begin
      port_busy_map <= port_busy_map_d;
    end
  end

  // Arbiter and crossbar
  tg_arbiter u_arbiter (
      .clk(clk),
      .rst_n(sync_unit_rst_n),
      .egress_fast_map(egress_fast_map),
      .egress_enable_map(egress_enable_map),
      .egress_idle_map(egress_idle_map),
      .cpu_room_words(cpu_room_words),
      .ibm_arb_fast_req(ibm_arb_fast_req),
      .ibm_arb_req(ibm_arb_req),
      .arb_ibm_grant(arb_ibm_grant),
      .ibm_arb_release(ibm_arb_release),
      .arb_ibm_chain(arb_ibm_chain),
      .arb_xbar_conn(arb_xbar_conn),
      .arb_egress_stale(arb_egress_stale),
      .arb_egress_launch(arb_egress_launch)
  );

  // Each line port's egress holds the last crossbar register, after its FIFO
  tg_xbar #(
      .LINE_OUT_REGISTER(1'b0)
  ) u_xbar (
      .clk(clk),
      .rst_n(sync_unit_rst_n),
      .ibm_xbar_beat(ibm_xbar_beat),
      .arb_xbar_conn(arb_xbar_conn),
      .xbar_egress_beat(xbar_egress_beat)
  );

  // Egress paths
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress
    tg_xgmii_t pcs_tx_word;

    tg_egress #(
        .PORT(port)
    ) u_egress (
        .clk(clk),
        .rst_n(sync_unit_rst_n),
        .ctl(port_ctl[port]),
        .cfg(port_cfg[port]),
        .global_cfg(global_cfg),
        .time_now(port_time[port]),
        .arb_egress_launch(arb_egress_launch[port]),
        .arb_egress_stale(arb_egress_stale[port]),
        .xbar_egress_beat(xbar_egress_beat[port]),
        .egress_room(egress_room_map[port]),
        .egress_idle(egress_idle_map[port]),
        .pcs_tx_strobe(xgmii_tx_strobe[port]),
        .pcs_tx_word(pcs_tx_word),
        .tx_stat_evt(tx_stat_evt[port]),
        .speed_hold_valid(egress_speed_hold[port]),
        .speed_hold_port(egress_speed_hold_port[port])
    );

    assign xgmii_tx_data[port] = pcs_tx_word.data;
    assign xgmii_tx_ctrl[port] = pcs_tx_word.ctrl;
  end

  // The CPU egress has no speed
  assign egress_speed_hold[CPU_PORT] = 1'b0;
  assign egress_speed_hold_port[CPU_PORT] = '0;

  // CPU port
  tg_cpu_port u_cpu_port (
      .clk(clk),
      .rst_n(sync_unit_rst_n),
      .ctl(port_ctl[CPU_PORT]),
      .global_cfg(global_cfg),
      .time_now(port_time[CPU_PORT]),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .cpu_ibm_beat_valid(cpu_ibm_beat_valid),
      .cpu_ibm_beat(cpu_ibm_beat),
      .cpu_ibm_sof_cycle(cpu_ibm_sof_cycle),
      .cpu_ibm_fwd(cpu_ibm_fwd),
      .ibm_cpu_free_pages(ibm_free_pages[CPU_PORT]),
      .init_done(init_done),
      .arb_egress_launch(arb_egress_launch[CPU_PORT]),
      .xbar_egress_beat(xbar_egress_beat[CPU_PORT]),
      .egress_room(egress_room_map[CPU_PORT]),
      .egress_idle(egress_idle_map[CPU_PORT]),
      .cpu_room_words(cpu_room_words),
      .lookup_cpu_event(lookup_cpu_event),
      .cpu_lookup_event_ready(cpu_lookup_event_ready),
      .tx_stat_evt(tx_stat_evt[CPU_PORT]),
      .event_drop(cpu_event_drop),
      .inject_drop(cpu_inject_drop)
  );

endmodule
