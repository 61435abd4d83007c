// Frame parser of one port. We hand the DA, SA and VID of the first word to
// the lookup in the sop cycle, keep the first two words and classify the
// frame when the third word (or an earlier end) arrives. The classification
// is registered, so it is ready one cycle after that word and stays until
// the next sop.
module tg_parser
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic init_done,
    input tg_speed_e port_speed,
    input logic port_learn_en,
    input logic [VID_W-1:0] port_vid,
    input logic rx_beat_valid,
    input tg_beat_t rx_beat,

    output logic parser_key_valid,
    output logic [VID_W-1:0] parser_key_vid,
    output logic [MAC_W-1:0] parser_key_da,
    output logic [MAC_W-1:0] parser_key_sa,
    output logic parser_key_learn,

    output tg_speed_e parser_speed,
    output logic parser_learn_en,

    output logic parser_done,
    output tg_parse_t parser_result,
    output logic parser_eop_valid,
    output logic parser_eop_err
);

  localparam int unsigned HDR_BYTES = 3 * LANES;
  localparam int unsigned HDR_W = HDR_BYTES * 8;
  localparam int unsigned OFFSET_W = 8;
  localparam logic [15:0] TPID_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam logic [7:0] IP_PROTO_IGMP = 8'd2;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [15:0] UDP_PORT_PTP_EVENT = 16'd319;

  function automatic logic [7:0] hdr_byte(logic [HDR_W-1:0] hdr, logic [OFFSET_W-1:0] offset);
    logic [7:0] value;
    value = '0;
    for (int index = 0; index < HDR_BYTES; index++) begin
      if (offset == OFFSET_W'(index)) begin
        value = hdr[index*8+:8];
      end
    end
    return value;
  endfunction

  function automatic logic [15:0] hdr_half(logic [HDR_W-1:0] hdr, logic [OFFSET_W-1:0] offset);
    return {hdr_byte(hdr, offset), hdr_byte(hdr, offset + OFFSET_W'(1))};
  endfunction

  // Classify the first bytes_seen bytes and nothing past them
  function automatic tg_parse_t classify(logic [HDR_W-1:0] hdr, logic [OFFSET_W-1:0] bytes_seen,
                                         logic [VID_W-1:0] vid);
    tg_parse_t parse;
    logic [OFFSET_W-1:0] l3_offset;
    logic [OFFSET_W-1:0] l4_offset;
    logic [3:0] ihl;
    logic [3:0] ptp_type;

    parse = '0;
    parse.vid = vid;
    parse.vlan_tagged = (bytes_seen >= 16) && (hdr_half(hdr, 12) == TPID_VLAN);
    parse.pcp = parse.vlan_tagged ? hdr_byte(hdr, 14) [7:5] : 3'd0;
    l3_offset = parse.vlan_tagged ? OFFSET_W'(18) : OFFSET_W'(14);
    if (bytes_seen >= l3_offset) begin
      parse.ethertype = hdr_half(hdr, l3_offset - OFFSET_W'(2));
    end

    // IPv4
    ihl = hdr_byte(hdr, l3_offset) [3:0];
    parse.ipv4 = (parse.ethertype == ETHERTYPE_IPV4) && (bytes_seen >= l3_offset + 20) &&
        (hdr_byte(hdr, l3_offset) [7:4] == 4'd4) && (ihl >= 4'd5);
    if (parse.ipv4) begin
      parse.ip_proto = hdr_byte(hdr, l3_offset + OFFSET_W'(9));
      parse.ip_dst = {
        hdr_half(hdr, l3_offset + OFFSET_W'(16)), hdr_half(hdr, l3_offset + OFFSET_W'(18))
      };
    end
    parse.igmp = parse.ipv4 && (parse.ip_proto == IP_PROTO_IGMP);

    // UDP
    l4_offset  = l3_offset + {2'b00, ihl, 2'b00};
    parse.udp  = parse.ipv4 && (parse.ip_proto == IP_PROTO_UDP) && (bytes_seen >= l4_offset + 4);
    if (parse.udp) begin
      parse.udp_dport = hdr_half(hdr, l4_offset + OFFSET_W'(2));
    end

    // PTP event messages over UDP and over Ethernet
    ptp_type = '0;
    if (parse.udp && (parse.udp_dport == UDP_PORT_PTP_EVENT) && (bytes_seen > l4_offset + 8)) begin
      ptp_type = hdr_byte(hdr, l4_offset + OFFSET_W'(8)) [3:0];
      parse.ptp_event = (ptp_type <= 4'd3);
    end else if ((parse.ethertype == ETHERTYPE_PTP) && (bytes_seen > l3_offset)) begin
      ptp_type = hdr_byte(hdr, l3_offset) [3:0];
      parse.ptp_event = (ptp_type <= 4'd3);
    end
    return parse;
  endfunction

  // Frame state
  logic frame_open_q;
  logic [1:0] frame_words_q;
  logic [DATA_W-1:0] frame_word0_q;
  logic [DATA_W-1:0] frame_word1_q;
  logic [VID_W-1:0] frame_vid_q;

  logic beat_data;
  logic beat_sop;
  logic beat_next;
  logic [1:0] beat_word;
  logic beat_classify;
  logic [VID_W-1:0] sop_vid;
  logic sop_tagged;
  logic [VID_W-1:0] tag_vid;
  logic [HDR_W-1:0] classify_hdr;
  logic [OFFSET_W-1:0] classify_bytes;
  logic [VID_W-1:0] classify_vid;

  assign beat_data = rx_beat_valid && !rx_beat.hdr && init_done;
  assign beat_sop = beat_data && rx_beat.sop;
  assign beat_next = beat_data && !rx_beat.sop && frame_open_q;
  assign beat_word = beat_sop ? 2'd0 : frame_words_q;
  assign beat_classify = beat_sop || (beat_next && (frame_words_q <= 2'd2));

  // Key of the first word
  assign tag_vid = {rx_beat.data[14*8+:4], rx_beat.data[15*8+:8]};
  assign sop_tagged = {rx_beat.data[12*8+:8], rx_beat.data[13*8+:8]} == TPID_VLAN;
  assign sop_vid = (sop_tagged && (tag_vid != '0)) ? tag_vid : port_vid;

  assign parser_key_valid = beat_sop;
  assign parser_key_vid = sop_vid;
  assign parser_key_learn = port_learn_en;
  for (genvar index = 0; index < 6; index++) begin : g_mac
    assign parser_key_da[(5-index)*8+:8] = rx_beat.data[index*8+:8];
    assign parser_key_sa[(5-index)*8+:8] = rx_beat.data[(index+6)*8+:8];
  end

  // Header seen so far
  always_comb begin
    classify_hdr = '0;
    classify_hdr[0+:DATA_W] = (beat_word == 2'd0) ? rx_beat.data : frame_word0_q;
    if (beat_word >= 2'd1) begin
      classify_hdr[DATA_W+:DATA_W] = (beat_word == 2'd1) ? rx_beat.data : frame_word1_q;
    end
    if (beat_word == 2'd2) begin
      classify_hdr[2*DATA_W+:DATA_W] = rx_beat.data;
    end
    classify_bytes = OFFSET_W'({beat_word, 4'd0});
    if (rx_beat.eop) begin
      classify_bytes = classify_bytes + OFFSET_W'(rx_beat.nbytes);
    end else begin
      classify_bytes = classify_bytes + OFFSET_W'(LANES);
    end
    classify_vid = beat_sop ? sop_vid : frame_vid_q;
  end

  // Frame tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      frame_words_q <= '0;
      frame_word0_q <= '0;
      frame_word1_q <= '0;
      frame_vid_q <= '0;
      parser_speed <= SPEED_10G;
      parser_learn_en <= 1'b0;
    end else begin
      if (beat_sop) begin
        frame_open_q <= !rx_beat.eop;
        frame_words_q <= 2'd1;
        frame_word0_q <= rx_beat.data;
        frame_vid_q <= sop_vid;
        parser_speed <= port_speed;
        parser_learn_en <= port_learn_en;
      end else if (beat_next) begin
        frame_open_q <= !rx_beat.eop;
        if (frame_words_q != 2'd3) begin
          frame_words_q <= frame_words_q + 2'd1;
        end
        if (frame_words_q == 2'd1) begin
          frame_word1_q <= rx_beat.data;
        end
      end
    end
  end

  // Classification, held until the next sop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_done   <= 1'b0;
      parser_result <= '0;
    end else begin
      if (beat_classify && (rx_beat.eop || (beat_word == 2'd2))) begin
        parser_done   <= 1'b1;
        parser_result <= classify(classify_hdr, classify_bytes, classify_vid);
      end else if (beat_sop) begin
        parser_done <= 1'b0;
      end
    end
  end

  // End of frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_eop_valid <= 1'b0;
      parser_eop_err   <= 1'b0;
    end else begin
      parser_eop_valid <= (beat_sop || beat_next) && rx_beat.eop;
      parser_eop_err   <= rx_beat.err;
    end
  end

endmodule
