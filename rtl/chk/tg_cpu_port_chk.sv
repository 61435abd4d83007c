// Stream handshakes and inject admission rules of tg_cpu_port
module tg_cpu_port_chk
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the fields named in the rules below are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input tg_port_ctl_t ctl,
    input logic s_axis_tlast,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic [DATA_W-1:0] m_axis_tdata,
    input logic [LANES-1:0] m_axis_tkeep,
    input logic m_axis_tlast,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic cpu_ibm_beat_valid,
    input tg_beat_t cpu_ibm_beat,
    input logic init_done,
    input tg_event_t lookup_cpu_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cpu_lookup_event_ready,
    input logic inject_drop
);

  // No transfer while held
  always_comb begin
    if (!rst_n) begin
      assert (!s_axis_tready && !cpu_lookup_event_ready)
      else $error("CPU port ready while in reset");
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done || !ctl.enable || ctl.soft_reset |-> !s_axis_tready)
  else $error("inject stream ready before init or while stopped");

  // CPU stream holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ))
  else $error("CPU stream beat changed before it was taken");

  // Contiguous tkeep, full unless last
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tkeep != '0 && ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0))
  else $error("CPU stream tkeep not contiguous");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == '1)
  else $error("CPU stream beat short before tlast");

  // Frame order to buffer manager
  logic in_frame_q;
  logic expect_sop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      expect_sop_q <= 1'b0;
    end else if (cpu_ibm_beat_valid) begin
      if (cpu_ibm_beat.hdr) begin
        in_frame_q   <= 1'b1;
        expect_sop_q <= 1'b1;
      end else begin
        expect_sop_q <= 1'b0;
        if (cpu_ibm_beat.eop) begin
          in_frame_q <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      cpu_ibm_beat_valid && cpu_ibm_beat.hdr |-> !in_frame_q)
  else $error("inject header beat inside a frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      cpu_ibm_beat_valid && !cpu_ibm_beat.hdr |-> in_frame_q &&
      (cpu_ibm_beat.sop == expect_sop_q))
  else $error("inject data beat outside a frame or with a wrong sop");

  assert property (@(posedge clk) disable iff (!rst_n)
      cpu_ibm_beat_valid && !cpu_ibm_beat.hdr |-> cpu_ibm_beat.nbytes >= 1 &&
      cpu_ibm_beat.nbytes <= 16 && (cpu_ibm_beat.eop || cpu_ibm_beat.nbytes == 16))
  else $error("inject beat byte count");

  // Stop while a header waits for room
  logic port_open;
  logic stream_take;
  logic stream_header;
  logic stream_in_packet_q;
  logic header_wait_q;
  logic header_cut_q;

  assign port_open = init_done && ctl.enable && !ctl.soft_reset;
  assign stream_take = s_axis_tvalid && s_axis_tready;
  assign stream_header = stream_take && !stream_in_packet_q && !s_axis_tlast;

  // A bad header is dropped in the cycle after it is taken, so that drop ends the wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_in_packet_q <= 1'b0;
      header_wait_q <= 1'b0;
      header_cut_q <= 1'b0;
    end else begin
      if (stream_take) begin
        stream_in_packet_q <= !s_axis_tlast;
      end
      if (stream_header) begin
        header_wait_q <= 1'b1;
      end else if (stream_take || inject_drop) begin
        header_wait_q <= 1'b0;
      end
      if (stream_header) begin
        header_cut_q <= 1'b0;
      end else if (header_wait_q && !port_open && !inject_drop) begin
        header_cut_q <= 1'b1;
      end
    end
  end

  // The header beat leaves three cycles after admission
  assert property (@(posedge clk) disable iff (!rst_n)
      cpu_ibm_beat_valid && cpu_ibm_beat.hdr |-> $past(
      port_open && !header_cut_q, 3
  ))
  else $error("inject frame admitted after a stop cut it");

  assert property (@(posedge clk) disable iff (!rst_n)
      header_wait_q && !header_cut_q && !port_open && !inject_drop |=> inject_drop)
  else $error("inject frame cut by a stop and not counted");

  assert property (@(posedge clk) disable iff (!rst_n) header_cut_q && $past(
      header_cut_q
  ) |-> !inject_drop)
  else $error("inject frame cut by a stop counted twice");

  // Every offered event taken
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_cpu_event.valid |-> cpu_lookup_event_ready)
  else $error("event not taken");

endmodule

bind tg_cpu_port tg_cpu_port_chk u_cpu_port_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .ctl(ctl),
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
    .init_done(init_done),
    .lookup_cpu_event(lookup_cpu_event),
    .cpu_lookup_event_ready(cpu_lookup_event_ready),
    .inject_drop(inject_drop)
);
