// Formats shared by the egress FIFO, editor and framer
package tg_egress_pkg;
  import tg_pkg::*;

  // FIFO beat with frame facts
  typedef struct packed {
    logic [PORT_W-1:0] src_port;
    logic untag;
    logic cut;
    tg_speed_e src_speed;
    logic [CYCLE_W-1:0] sof_cycle;
    logic [WORD_CNT_W-1:0] prefill_words;
    tg_beat_t beat;
  } tg_egress_entry_t;

  // Editor to framer notice
  typedef struct packed {
    logic cut;
    tg_speed_e src_speed;
    logic [CYCLE_W-1:0] sof_cycle;
  } tg_frame_desc_t;

  // FIFO flop queue
  localparam int unsigned OUT_QUEUE_DEPTH = 4;
  // Cycles from egress_room to the beat it allows reaching the FIFO
  localparam int unsigned ROOM_ROUND_TRIP = 6;

  localparam int unsigned TRAILER_BYTES = 12;
  // Untagged frames are padded to this length before the FCS
  localparam int unsigned PAD_LENGTH = 60;

  // Deficit idle count with starts on 8-byte boundaries
  localparam int unsigned GAP_TARGET = 12;
  localparam int unsigned DIC_MAX = 7;
  localparam int unsigned GAP_W = 5;
  localparam int unsigned DIC_W = 3;

  // Parsed frame fields
  localparam int unsigned PARSE_BEATS = 4;
  localparam int unsigned OFFSET_W = 7;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [15:0] UDP_PORT_PTP_EVENT = 16'd319;
  localparam int unsigned PTP_CORRECTION_OFFSET = 8;
  localparam int unsigned UDP_CHECKSUM_OFFSET = 6;

  typedef struct packed {
    logic vlan_tagged;
    logic [15:0] ethertype;
    logic ipv4;
    logic [3:0] ihl;
    logic [7:0] ip_proto;
    logic udp;
    logic [15:0] udp_dport;
    logic ptp_event;
    logic ptp_over_udp;
    logic [3:0] ptp_message;
    logic [OFFSET_W-1:0] correction_offset;
    logic [OFFSET_W-1:0] checksum_offset;
    // No later beat can change whether the frame is an event message
    logic event_known;
  } tg_egress_parse_t;

  // Lane-8 start offsets (8 byte times in 2^-16 ns, rounded)
  localparam logic [31:0] LANE8_TIME_10G = 32'd419430;
  localparam logic [31:0] LANE8_TIME_25G = 32'd167772;

  // Departure stamp
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0] ns;
    logic [STAMP_FRAC_W-1:0] frac;
    logic [FR_W-1:0] fr;
  } tg_departure_t;

  // Transmit half of the committed set, with the DEVICE_ID that trailers
  // carry. A copy leaves with the set as it stood TX_SET_LEAD cycles before
  // the strobe that takes its /S/.
  typedef struct packed {
    tg_trailer_e trailer;
    logic ptp_corr;
    tg_speed_e speed;
    logic [31:0] tx_comp;
    logic [7:0] device_id;
  } tg_tx_set_t;

  localparam int unsigned TX_SET_LEAD = 4;

endpackage
