// Stream to the CPU, carrying stored frames and event messages onto m_axis.
// Between frames we alternate between the event queue and the FIFO when both
// have something. A frame's header word gives the length, from which the beat
// count, tlast and the last beat's tkeep follow.
module tg_cpu_stream_out
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic word_valid,
    input logic [DATA_W-1:0] word_data,
    output logic word_pop,
    output logic stream_idle,

    input logic event_valid,
    // The head's own valid bit is replaced by event_valid
    /* verilator lint_off UNUSEDSIGNAL */
    input tg_event_t event_head,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic event_pop,

    output logic [DATA_W-1:0] m_axis_tdata,
    output logic [LANES-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic m_axis_tvalid,
    input logic m_axis_tready,

    output tg_tx_evt_t tx_stat_evt
);

  localparam int unsigned HDR_LEN_LSB = 32;
  localparam int unsigned BEAT_COUNT_W = LEN_W - LANE_W + 1;
  localparam int unsigned EVT_FLAG_BIT = 127;
  localparam int unsigned EVT_VID_LSB = 3;
  localparam int unsigned EVT_MAC_LSB = 15;
  localparam int unsigned EVT_PORT_LSB = 63;
  localparam int unsigned EVT_OLD_PORT_LSB = 69;
  localparam int unsigned EVT_PORT_FIELD_W = 6;

  logic out_valid_q;
  logic [DATA_W-1:0] out_data_q;
  logic [LANES-1:0] out_keep_q;
  logic out_last_q;
  logic out_frame_end_q;
  logic [LEN_W-1:0] out_len_q;

  logic [BEAT_COUNT_W-1:0] beats_left_q;
  logic [LANE_W-1:0] last_bytes_q;
  logic [LEN_W-1:0] frame_len_q;
  logic prefer_event_q;

  logic load;
  logic at_boundary;
  logic send_event;
  logic send_header;
  logic send_data;
  logic [LEN_W-1:0] header_len;
  logic [DATA_W-1:0] event_word;
  logic [LANES-1:0] last_keep;

  assign load = !out_valid_q || m_axis_tready;
  assign at_boundary = beats_left_q == '0;
  assign header_len = word_data[HDR_LEN_LSB+:LEN_W];

  // Source choice
  always_comb begin
    send_event  = 1'b0;
    send_header = 1'b0;
    send_data   = 1'b0;
    if (load) begin
      if (!at_boundary) begin
        send_data = word_valid;
      end else if (event_valid && (prefer_event_q || !word_valid)) begin
        send_event = 1'b1;
      end else begin
        send_header = word_valid;
      end
    end
  end

  assign word_pop  = send_header || send_data;
  assign event_pop = send_event;

  always_comb begin
    event_word = '0;
    event_word[EVT_FLAG_BIT] = 1'b1;
    event_word[2:0] = event_head.kind;
    event_word[EVT_VID_LSB+:VID_W] = event_head.vid;
    event_word[EVT_MAC_LSB+:MAC_W] = event_head.mac;
    event_word[EVT_PORT_LSB+:EVT_PORT_FIELD_W] = EVT_PORT_FIELD_W'(event_head.port);
    event_word[EVT_OLD_PORT_LSB+:EVT_PORT_FIELD_W] = EVT_PORT_FIELD_W'(event_head.old_port);
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      last_keep[lane] = (last_bytes_q == '0) || (lane < 32'(last_bytes_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_data_q <= '0;
      out_keep_q <= '0;
      out_last_q <= 1'b0;
      out_frame_end_q <= 1'b0;
      out_len_q <= '0;
      beats_left_q <= '0;
      last_bytes_q <= '0;
      frame_len_q <= '0;
      prefer_event_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= send_event || send_header || send_data;
        out_frame_end_q <= 1'b0;
      end
      if (send_event) begin
        out_data_q <= event_word;
        out_keep_q <= '1;
        out_last_q <= 1'b1;
        prefer_event_q <= 1'b0;
      end else if (send_header) begin
        out_data_q <= word_data;
        out_keep_q <= '1;
        out_last_q <= 1'b0;
        beats_left_q <= BEAT_COUNT_W'((32'(header_len) + LANES - 1) >> LANE_W);
        last_bytes_q <= header_len[LANE_W-1:0];
        frame_len_q <= header_len;
        prefer_event_q <= 1'b1;
      end else if (send_data) begin
        out_data_q   <= word_data;
        beats_left_q <= beats_left_q - 1'b1;
        if (beats_left_q == BEAT_COUNT_W'(1)) begin
          out_keep_q <= last_keep;
          out_last_q <= 1'b1;
          out_frame_end_q <= 1'b1;
          out_len_q <= frame_len_q;
        end else begin
          out_keep_q <= '1;
          out_last_q <= 1'b0;
        end
      end
    end
  end

  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata  = out_data_q;
  assign m_axis_tkeep  = out_keep_q;
  assign m_axis_tlast  = out_last_q;

  // Delivered frames, counted with their FCS as on every other port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_stat_evt <= '0;
    end else begin
      tx_stat_evt <= '0;
      if (out_valid_q && m_axis_tready && out_frame_end_q) begin
        tx_stat_evt.valid <= 1'b1;
        tx_stat_evt.len   <= out_len_q + LEN_W'(FCS_BYTES);
      end
    end
  end

  assign stream_idle = !out_valid_q && at_boundary;

endmodule
