`timescale 1ps / 1ps

// Reset of the synthesized switch from an unknown state. Every flop and RAM
// word starts at X; the inputs are idle and known. From a few cycles into
// reset until the end of the run, every control output must be known.
module tg_gate_reset_tb;
  import tg_pkg::*;

  localparam int unsigned HALF_PERIOD_PS = 1552;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned RUN_CYCLES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NUM_PORTS-1:0][DATA_W-1:0] tx_data;
  logic [NUM_PORTS-1:0][LANES-1:0] tx_ctrl;
  logic s_tready;
  logic [DATA_W-1:0] m_tdata;
  logic [LANES-1:0] m_tkeep;
  logic m_tlast;
  logic m_tvalid;
  logic awready;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic pps_out;

  always #(HALF_PERIOD_PS) clk = ~clk;

  tg_switch dut (
      .clk(clk),
      .rst_n(rst_n),
      .xgmii_rx_valid('0),
      .xgmii_rx_data('0),
      .xgmii_rx_ctrl('0),
      .xgmii_tx_strobe('1),
      .xgmii_tx_data(tx_data),
      .xgmii_tx_ctrl(tx_ctrl),
      .s_axis_tdata('0),
      .s_axis_tkeep('0),
      .s_axis_tlast(1'b0),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_tready),
      .m_axis_tdata(m_tdata),
      .m_axis_tkeep(m_tkeep),
      .m_axis_tlast(m_tlast),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(1'b1),
      .s_axil_awaddr('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(awready),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(1'b1),
      .pps_in(1'b0),
      .pps_out(pps_out)
  );

  // Valid, ready and XGMII control flags always; what a valid qualifies
  // only while that valid is asserted
  function automatic bit control_unknown();
    bit unknown;
    unknown = $isunknown(tx_ctrl) || $isunknown(s_tready) || $isunknown(m_tvalid) ||
        $isunknown(awready) || $isunknown(wready) || $isunknown(bvalid) || $isunknown(arready) ||
        $isunknown(rvalid) || $isunknown(pps_out);
    if (m_tvalid === 1'b1) begin
      unknown |= $isunknown(m_tkeep) || $isunknown(m_tlast);
    end
    if (bvalid === 1'b1) begin
      unknown |= $isunknown(bresp);
    end
    if (rvalid === 1'b1) begin
      unknown |= $isunknown(rresp);
    end
    return unknown;
  endfunction

  int unsigned cycle = 0;
  int unsigned control_failures = 0;
  int unsigned data_unknown_cycles = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == RESET_CYCLES) begin
      rst_n <= 1'b1;
    end

    if (cycle >= SETTLE_CYCLES) begin
      if (control_unknown()) begin
        control_failures <= control_failures + 1;
        if (control_failures < 10) begin
          $display(
              "cycle %0d (reset %s): unknown control output: tx_ctrl %b s_tready %b m_tvalid %b awready %b wready %b bvalid %b arready %b rvalid %b pps_out %b",
              cycle, rst_n ? "released" : "asserted", tx_ctrl, s_tready, m_tvalid, awready, wready,
              bvalid, arready, rvalid, pps_out);
        end
      end
      if (rst_n && $isunknown(tx_data)) begin
        data_unknown_cycles <= data_unknown_cycles + 1;
      end
    end

    if (cycle == RESET_CYCLES + RUN_CYCLES) begin
      $display("gate-reset: %0d cycles after release with XGMII transmit data unknown",
               data_unknown_cycles);
      if (control_failures == 0) begin
        $display("gate-reset: 1 passed, 0 failed");
      end else begin
        $error("gate-reset: %0d cycles with an unknown control output", control_failures);
        $display("gate-reset: 0 passed, 1 failed");
      end
      $finish;
    end
  end

endmodule
