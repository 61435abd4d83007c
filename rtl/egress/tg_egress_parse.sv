// Frame parser of the egress editor. It watches the data beats the editor
// takes and keeps the VLAN, EtherType, IPv4, UDP and PTPv2 fields found in the
// first four beats, with the byte offsets of the PTP correctionField and the
// UDP checksum. A field is seen only if it lies within the frame and below
// byte 64. Every result is valid from the cycle after the beat that holds it,
// and we flag the beat after which the frame is known to be an event message
// or not, so a frame that is none can start before its fourth beat.
module tg_egress_parse
  import tg_pkg::*;
  import tg_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic parse_flush,
    input logic parse_start,
    input logic parse_beat_valid,
    // Beat flags other than the end are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input tg_beat_t parse_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    output tg_egress_parse_t parse
);

  localparam int unsigned INDEX_W = $clog2(PARSE_BEATS + 1);
  localparam int unsigned L2_BYTES = 8;
  localparam int unsigned L2_FIRST = 12;
  localparam int unsigned IPV4_PROTO_OFFSET = 9;
  localparam int unsigned UDP_DPORT_OFFSET = 2;
  localparam int unsigned UDP_HEADER_BYTES = 8;
  localparam logic [3:0] PTP_VERSION = 4'd2;
  localparam logic [3:0] PTP_EVENT_LAST = 4'd3;

  logic [INDEX_W-1:0] beat_index_q;

  // Bytes 12..19 hold the TPID, the EtherType and the start of layer 3
  logic [L2_BYTES-1:0][7:0] l2_bytes_q;
  logic [L2_BYTES/2-1:0] l2_seen_q;
  logic [7:0] proto_q;
  logic proto_seen_q;
  logic [15:0] dport_q;
  logic dport_seen_q;
  logic [15:0] ptp_word_q;
  logic ptp_word_seen_q;

  logic vlan_present;
  logic [OFFSET_W-1:0] l3_offset;
  logic [OFFSET_W-1:0] l4_offset;
  logic [OFFSET_W-1:0] proto_offset;
  logic [OFFSET_W-1:0] dport_offset;
  logic [OFFSET_W-1:0] udp_ptp_offset;
  logic [OFFSET_W-1:0] ptp_offset;
  logic [7:0] version_ihl;
  logic version_ihl_seen;
  logic l4_known;
  logic ethertype_seen;
  // Only messageType and versionPTP are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] ptp_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ptp_word_seen;
  logic eth_ptp;
  logic udp_ptp;

  // Byte and half-word pickers
  function automatic logic in_beat(input logic [OFFSET_W-1:0] offset, input int unsigned size,
                                   input logic [INDEX_W-1:0] index,
                                   input logic [NBYTES_W-1:0] nbytes);
    logic [NBYTES_W-1:0] last;
    last = NBYTES_W'(offset[3:0]) + NBYTES_W'(size - 1);
    return (INDEX_W'(offset[OFFSET_W-1:4]) == index) && (last < nbytes);
  endfunction

  function automatic logic [15:0] half_at(input logic [2:0] half, input logic [DATA_W-1:0] data);
    return {data[{half, 1'b0}*8+:8], data[{half, 1'b1}*8+:8]};
  endfunction

  // Layer 2 and 3 fields
  assign vlan_present = l2_seen_q[0] && ({l2_bytes_q[0], l2_bytes_q[1]} == ETHERTYPE_VLAN);
  assign l3_offset = vlan_present ? OFFSET_W'(L2_FIRST + 6) : OFFSET_W'(L2_FIRST + 2);
  assign ethertype_seen = vlan_present ? l2_seen_q[2] : l2_seen_q[0];
  assign version_ihl_seen = vlan_present ? l2_seen_q[3] : l2_seen_q[1];
  assign version_ihl = vlan_present ? l2_bytes_q[6] : l2_bytes_q[2];

  always_comb begin
    parse = '0;
    parse.vlan_tagged = vlan_present;
    if (ethertype_seen) begin
      parse.ethertype = vlan_present ? {l2_bytes_q[4], l2_bytes_q[5]} : {l2_bytes_q[0], l2_bytes_q[1]};
    end
    parse.ihl = version_ihl[3:0];
    parse.ipv4 = ethertype_seen && (parse.ethertype == ETHERTYPE_IPV4) && version_ihl_seen &&
        (version_ihl[7:4] == 4'd4) && (version_ihl[3:0] >= 4'd5);
    parse.ip_proto = proto_q;
    parse.udp = parse.ipv4 && proto_seen_q && (proto_q == IP_PROTO_UDP);
    parse.udp_dport = dport_q;
    parse.ptp_over_udp = !eth_ptp;
    parse.ptp_message = ptp_word[11:8];
    parse.ptp_event = (eth_ptp || udp_ptp) && ptp_word_seen && (ptp_word[3:0] == PTP_VERSION) &&
        (ptp_word[11:8] <= PTP_EVENT_LAST);
    parse.correction_offset = ptp_offset + OFFSET_W'(PTP_CORRECTION_OFFSET);
    parse.checksum_offset = l4_offset + OFFSET_W'(UDP_CHECKSUM_OFFSET);
    parse.event_known = (beat_index_q == INDEX_W'(PARSE_BEATS)) || ptp_word_seen ||
        (ethertype_seen && !eth_ptp && (parse.ethertype != ETHERTYPE_IPV4)) ||
        (ethertype_seen && (parse.ethertype == ETHERTYPE_IPV4) && version_ihl_seen &&
         !parse.ipv4) || (parse.ipv4 && proto_seen_q && !parse.udp) ||
        (parse.udp && dport_seen_q && !udp_ptp);
  end

  // The layer-4 offsets come from this frame's header length only once it has
  // been seen. Before that they hold the last frame's byte, which could place
  // the UDP port in the current beat.
  assign l4_known = version_ihl_seen;
  assign l4_offset = l3_offset + {1'b0, version_ihl[3:0], 2'b00};
  assign proto_offset = l3_offset + OFFSET_W'(IPV4_PROTO_OFFSET);
  assign dport_offset = l4_offset + OFFSET_W'(UDP_DPORT_OFFSET);
  assign udp_ptp_offset = l4_offset + OFFSET_W'(UDP_HEADER_BYTES);

  // PTP header fields
  assign eth_ptp = ethertype_seen && (parse.ethertype == ETHERTYPE_PTP);
  assign udp_ptp = parse.udp && dport_seen_q && (dport_q == UDP_PORT_PTP_EVENT);
  assign ptp_offset = eth_ptp ? l3_offset : udp_ptp_offset;
  assign ptp_word = eth_ptp ? (vlan_present ? {l2_bytes_q[6], l2_bytes_q[7]} :
      {l2_bytes_q[2], l2_bytes_q[3]}) : ptp_word_q;
  assign ptp_word_seen = eth_ptp ? version_ihl_seen : ptp_word_seen_q;

  // Field capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      l2_seen_q <= '0;
      proto_seen_q <= 1'b0;
      dport_seen_q <= 1'b0;
      ptp_word_seen_q <= 1'b0;
    end else if (parse_flush || parse_start) begin
      beat_index_q <= '0;
      l2_seen_q <= '0;
      proto_seen_q <= 1'b0;
      dport_seen_q <= 1'b0;
      ptp_word_seen_q <= 1'b0;
    end else if (parse_beat_valid && beat_index_q < INDEX_W'(PARSE_BEATS)) begin
      beat_index_q <= parse_beat.eop ? INDEX_W'(PARSE_BEATS) : beat_index_q + 1'b1;
      for (int half = 0; half < L2_BYTES / 2; half++) begin
        if (in_beat(OFFSET_W'(L2_FIRST + 2 * half), 2, beat_index_q, parse_beat.nbytes)) begin
          l2_seen_q[half] <= 1'b1;
        end
      end
      if (in_beat(proto_offset, 1, beat_index_q, parse_beat.nbytes)) begin
        proto_seen_q <= 1'b1;
      end
      if (l4_known && in_beat(dport_offset, 2, beat_index_q, parse_beat.nbytes)) begin
        dport_seen_q <= 1'b1;
      end
      if (l4_known && in_beat(udp_ptp_offset, 2, beat_index_q, parse_beat.nbytes)) begin
        ptp_word_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (parse_beat_valid && beat_index_q < INDEX_W'(PARSE_BEATS)) begin
      for (int index = 0; index < L2_BYTES; index++) begin
        if (in_beat(OFFSET_W'(L2_FIRST + index), 1, beat_index_q, parse_beat.nbytes)) begin
          l2_bytes_q[index] <= parse_beat.data[((L2_FIRST+index)%LANES)*8+:8];
        end
      end
      if (in_beat(proto_offset, 1, beat_index_q, parse_beat.nbytes)) begin
        proto_q <= parse_beat.data[proto_offset[3:0]*8+:8];
      end
      if (l4_known && in_beat(dport_offset, 2, beat_index_q, parse_beat.nbytes)) begin
        dport_q <= half_at(dport_offset[3:1], parse_beat.data);
      end
      if (l4_known && in_beat(udp_ptp_offset, 2, beat_index_q, parse_beat.nbytes)) begin
        ptp_word_q <= half_at(udp_ptp_offset[3:1], parse_beat.data);
      end
    end
  end

endmodule
