// Register bus handshake rules of tg_ctrl
module tg_ctrl_chk
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    // Only the command's valid bit is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input tg_tbl_cmd_t ctrl_lookup_cmd
    /* verilator lint_on UNUSEDSIGNAL */
);

  // No transfer in reset
  always_comb begin
    if (!rst_n) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready)
      else $error("register bus ready while in reset");
    end
  end

  // Responses hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read response changed before it was taken");

  // One response per request
  logic read_open_q;
  logic aw_seen_q;
  logic w_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seen_q <= 1'b0;
      w_seen_q <= 1'b0;
      read_open_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_seen_q <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_seen_q <= 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        aw_seen_q <= 1'b0;
        w_seen_q  <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        read_open_q <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        read_open_q <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axil_bvalid
  ) |-> aw_seen_q && w_seen_q)
  else $error("write response without address and data");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(s_axil_rvalid) |-> read_open_q)
  else $error("read response without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready |-> !read_open_q)
  else $error("second read taken while one is open");

  // Table commands are single-cycle pulses
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_lookup_cmd.valid |=> !ctrl_lookup_cmd.valid)
  else $error("table command valid for more than one cycle");

endmodule

bind tg_ctrl tg_ctrl_chk u_ctrl_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .ctrl_lookup_cmd(ctrl_lookup_cmd)
);
