// Register block and 64-bit per-port counters behind AXI4-Lite
module tg_ctrl
  import tg_pkg::*;
(
    input logic clk,
    // The bound checkers' disable iff samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // AXI4-Lite slave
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

    // Committed, immediate and global settings
    output tg_port_cfg_t   port_cfg  [NUM_XPORTS],
    output tg_port_ctl_t   port_ctl  [NUM_XPORTS],
    output tg_global_cfg_t global_cfg,

    output tg_tb_ctl_t  tb_ctl,
    input  tg_tb_stat_t tb_stat,

    output tg_tbl_cmd_t ctrl_lookup_cmd,
    input tg_tbl_rsp_t lookup_ctrl_rsp,
    input logic lookup_ctrl_busy,

    input logic init_done,

    // Statistics events
    input tg_rx_evt_t rx_stat_evt[NUM_PORTS],
    input tg_ibm_evt_t ibm_stats_event[NUM_XPORTS],
    input tg_tx_evt_t tx_stat_evt[NUM_XPORTS],
    input tg_global_evt_t global_stat_evt,

    // Ports with copies left from before their last stop
    input logic [NUM_XPORTS-1:0] port_busy_map
);

  // Second reset synchronizer stage
  logic unit_rst_n;

  tg_reset_stage u_reset_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n)
  );

  localparam int unsigned EVENT_ACC_W = 12;
  localparam int unsigned BYTE_ACC_W = 26;

  logic reg_write_valid;
  logic [REG_ADDR_W-1:0] reg_write_addr;
  logic [31:0] reg_write_data;
  logic [3:0] reg_write_strb;
  logic reg_write_mapped;
  logic reg_read_valid;
  logic [REG_ADDR_W-1:0] reg_read_addr;
  logic reg_read_done;
  logic [31:0] reg_read_data;
  logic reg_read_error;

  logic file_write_mapped;
  logic [31:0] file_read_data;
  logic file_read_mapped;
  logic shadow_write_mapped;
  logic [31:0] shadow_read_data;
  logic shadow_read_mapped;
  logic commit;

  logic counter_read_valid;
  logic counter_read_done;
  logic [31:0] counter_read_data;
  logic plain_read_done_q;
  logic [31:0] plain_read_data_q;
  logic plain_read_error_q;

  logic snap_valid;
  logic [PORT_W-1:0] snap_port;
  logic [4:0] snap_counter;
  logic snap_clear;
  logic [BYTE_ACC_W-1:0] snap_value_q;

  // Counters sit at REG_CNT_BASE + port * 0x100 + counter * 8, LO then HI.
  // Bit 2 picks the half and plays no part in the decode.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic counter_maps(input logic [REG_ADDR_W-1:0] addr);
    return (addr[15:14] == 2'b01) && (32'(addr[13:8]) < NUM_XPORTS) &&
        (32'(addr[7:3]) < NUM_COUNTERS) && (addr[1:0] == 2'b00);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  tg_axil_slave u_axil_slave (
      .clk(clk),
      .rst_n(unit_rst_n),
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
      .reg_write_valid(reg_write_valid),
      .reg_write_addr(reg_write_addr),
      .reg_write_data(reg_write_data),
      .reg_write_strb(reg_write_strb),
      .reg_write_mapped(reg_write_mapped),
      .reg_read_valid(reg_read_valid),
      .reg_read_addr(reg_read_addr),
      .reg_read_done(reg_read_done),
      .reg_read_data(reg_read_data),
      .reg_read_error(reg_read_error)
  );

  tg_reg_file u_reg_file (
      .clk(clk),
      .rst_n(unit_rst_n),
      .reg_write_valid(reg_write_valid),
      .reg_write_addr(reg_write_addr),
      .reg_write_data(reg_write_data),
      .reg_write_strb(reg_write_strb),
      .reg_write_mapped(file_write_mapped),
      .reg_read_addr(reg_read_addr),
      .reg_read_data(file_read_data),
      .reg_read_mapped(file_read_mapped),
      .global_cfg(global_cfg),
      .commit(commit),
      .tb_ctl(tb_ctl),
      .tb_stat(tb_stat),
      .ctrl_lookup_cmd(ctrl_lookup_cmd),
      .lookup_ctrl_rsp(lookup_ctrl_rsp),
      .lookup_ctrl_busy(lookup_ctrl_busy),
      .init_done(init_done),
      .global_stat_evt(global_stat_evt)
  );

  tg_shadow u_shadow (
      .clk(clk),
      .rst_n(unit_rst_n),
      .reg_write_valid(reg_write_valid),
      .reg_write_addr(reg_write_addr),
      .reg_write_data(reg_write_data),
      .reg_write_strb(reg_write_strb),
      .reg_write_mapped(shadow_write_mapped),
      .reg_read_addr(reg_read_addr),
      .reg_read_data(shadow_read_data),
      .reg_read_mapped(shadow_read_mapped),
      .commit(commit),
      .port_cfg(port_cfg),
      .port_ctl(port_ctl),
      .port_busy_map(port_busy_map)
  );

  tg_stats #(
      .EVENT_ACC_W(EVENT_ACC_W),
      .BYTE_ACC_W (BYTE_ACC_W)
  ) u_stats (
      .clk(clk),
      .rst_n(unit_rst_n),
      .rx_stat_evt(rx_stat_evt),
      .ibm_stats_event(ibm_stats_event),
      .tx_stat_evt(tx_stat_evt),
      .snap_valid(snap_valid),
      .snap_port(snap_port),
      .snap_counter(snap_counter),
      .snap_clear(snap_clear),
      .snap_value_q(snap_value_q)
  );

  tg_counter_bank #(
      .ACC_W(BYTE_ACC_W)
  ) u_counter_bank (
      .clk(clk),
      .rst_n(unit_rst_n),
      .read_valid(counter_read_valid),
      .read_port(reg_read_addr[8+:PORT_W]),
      .read_counter(reg_read_addr[7:3]),
      .read_hi(reg_read_addr[2]),
      .read_done(counter_read_done),
      .read_data(counter_read_data),
      .snap_valid(snap_valid),
      .snap_port(snap_port),
      .snap_counter(snap_counter),
      .snap_clear(snap_clear),
      .snap_value_q(snap_value_q)
  );

  // Write response
  assign reg_write_mapped = file_write_mapped || shadow_write_mapped || counter_maps(
      reg_write_addr
  );

  // Read response
  assign counter_read_valid = reg_read_valid && counter_maps(reg_read_addr);

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      plain_read_done_q  <= 1'b0;
      plain_read_data_q  <= '0;
      plain_read_error_q <= 1'b0;
    end else begin
      plain_read_done_q <= reg_read_valid && !counter_maps(reg_read_addr);
      if (reg_read_valid) begin
        plain_read_data_q <= file_read_mapped ? file_read_data :
            (shadow_read_mapped ? shadow_read_data : '0);
        plain_read_error_q <= !file_read_mapped && !shadow_read_mapped;
      end
    end
  end

  assign reg_read_done  = plain_read_done_q || counter_read_done;
  assign reg_read_data  = plain_read_done_q ? plain_read_data_q : counter_read_data;
  assign reg_read_error = plain_read_done_q && plain_read_error_q;

endmodule
