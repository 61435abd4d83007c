// AXI4-Lite front end of the register block, with one write and one read open
// at a time. The address and data channels of a write are taken in any order,
// and the register write happens once both are held. A read goes to the
// register side as a one-cycle request and is answered when the register side
// reports it done, which is the next cycle for plain registers and a few cycles
// later for counters.
module tg_axil_slave
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    // Register side
    output logic reg_write_valid,
    output logic [REG_ADDR_W-1:0] reg_write_addr,
    output logic [31:0] reg_write_data,
    output logic [3:0] reg_write_strb,
    input logic reg_write_mapped,
    output logic reg_read_valid,
    output logic [REG_ADDR_W-1:0] reg_read_addr,
    input logic reg_read_done,
    input logic [31:0] reg_read_data,
    input logic reg_read_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic aw_held_q;
  logic [REG_ADDR_W-1:0] aw_addr_q;
  logic w_held_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;

  logic ar_busy_q;
  logic [REG_ADDR_W-1:0] ar_addr_q;
  logic read_issue_q;
  logic r_valid_q;
  logic [31:0] r_data_q;
  logic [1:0] r_resp_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic r_done;

  // Ready is gated by the reset itself, so nothing is taken while in reset and
  // a request present in the first cycle after reset is taken at once
  assign s_axil_awready = rst_n && !aw_held_q && !b_valid_q;
  assign s_axil_wready = rst_n && !w_held_q && !b_valid_q;
  assign s_axil_arready = rst_n && !ar_busy_q;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign r_done = r_valid_q && s_axil_rready;

  // Write channel
  assign reg_write_valid = aw_held_q && w_held_q && !b_valid_q;
  assign reg_write_addr = aw_addr_q;
  assign reg_write_data = w_data_q;
  assign reg_write_strb = w_strb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (reg_write_valid) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= reg_write_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (b_valid_q && s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = b_resp_q;

  // Read channel
  assign reg_read_valid = read_issue_q;
  assign reg_read_addr  = ar_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_busy_q <= 1'b0;
      ar_addr_q <= '0;
      read_issue_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_data_q <= '0;
      r_resp_q <= RESP_OKAY;
    end else begin
      read_issue_q <= ar_take;
      if (ar_take) begin
        ar_busy_q <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end else if (r_done) begin
        ar_busy_q <= 1'b0;
      end
      if (reg_read_done) begin
        r_valid_q <= 1'b1;
        r_data_q  <= reg_read_data;
        r_resp_q  <= reg_read_error ? RESP_SLVERR : RESP_OKAY;
      end else if (r_done) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata  = r_data_q;
  assign s_axil_rresp  = r_resp_q;

endmodule
