// Shared build parameters, formats and unit-to-unit structs of the switch

`ifndef TG_NUM_PORTS
`define TG_NUM_PORTS 32
`endif
`ifndef TG_PAGES_PER_PORT
`define TG_PAGES_PER_PORT 64
`endif

package tg_pkg;

  // Build
  localparam int unsigned NUM_PORTS = `TG_NUM_PORTS;
  localparam int unsigned NUM_XPORTS = NUM_PORTS + 1;
  localparam int unsigned CPU_PORT = NUM_PORTS;
  localparam int unsigned PORT_W = $clog2(NUM_XPORTS);
  localparam int unsigned NUM_COPIES = NUM_PORTS / 2;

  // Word and lanes
  localparam int unsigned DATA_W = 128;
  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_W = 4;
  localparam int unsigned NBYTES_W = 5;

  // XGMII control characters
  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERM = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam logic [7:0] XGMII_PREAMBLE = 8'h55;
  localparam logic [7:0] XGMII_SFD = 8'hD5;

  // Frame lengths, FCS included
  localparam int unsigned LEN_W = 14;
  localparam int unsigned MTU_MIN = 64;
  localparam int unsigned MTU_MAX = 9216;
  localparam int unsigned FRAME_MIN = 64;
  localparam int unsigned FCS_BYTES = 4;

  // Packet buffer
  localparam int unsigned PAGES = `TG_PAGES_PER_PORT;
  localparam int unsigned PAGE_W = $clog2(PAGES);
  localparam int unsigned PAGE_WORDS = 16;
  localparam int unsigned PAGE_OFFSET_W = 4;
  localparam int unsigned BUF_WORDS = PAGES * PAGE_WORDS;
  localparam int unsigned BUF_ADDR_W = PAGE_W + PAGE_OFFSET_W;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANK_ROWS = BUF_WORDS / BANKS;
  localparam int unsigned PAGE_CNT_W = PAGE_W + 1;
  // Words a frame of MTU_MAX bytes occupies, header beat included
  localparam int unsigned FRAME_WORDS_MAX = (MTU_MAX + 15) / 16 + 1;
  localparam int unsigned WORD_CNT_W = $clog2(FRAME_WORDS_MAX + 1);

  // Crossbar streams per ingress. The last stream number is kept for the
  // bypass, so a fast-path grant never waits for a read to end.
  localparam int unsigned STREAMS = 4;
  localparam int unsigned STREAM_W = 2;
  localparam int unsigned READ_STREAMS = STREAMS - 1;
  localparam logic [STREAM_W-1:0] BYPASS_STREAM = STREAM_W'(STREAMS - 1);

  // Read budget of an ingress, in units of 2.5 Gb/s
  localparam int unsigned RATE_W = 4;
  localparam logic [RATE_W-1:0] READ_BUDGET = 4'd15;
  localparam logic [RATE_W-1:0] RATE_10G = 4'd4;
  localparam logic [RATE_W-1:0] RATE_25G = 4'd10;
  // Cycles a watched queue head waits before the arbiter reserves for it,
  // shorter in the 4-port build to keep the proofs of the bound short
  localparam int unsigned RESERVE_AGE = (NUM_PORTS > 4) ? 128 : 8;

  // Tables
  localparam int unsigned VID_W = 12;
  localparam int unsigned VLANS = 4096;
  localparam int unsigned MAC_W = 48;
  localparam int unsigned IP_W = 32;
  localparam int unsigned MC_GROUP_HASH_W = 23;
  localparam int unsigned WAYS = 2;
  localparam int unsigned BUCKET_ENTRIES = 4;
  localparam int unsigned STASH_ENTRIES = 8;
  localparam int unsigned UC_BUCKETS = 1280;
  localparam int unsigned MC_BUCKETS = 640;
  localparam int unsigned UC_BUCKET_W = $clog2(UC_BUCKETS);
  localparam int unsigned MC_BUCKET_W = $clog2(MC_BUCKETS);
  // Entry index space seen by software: way, bucket, slot, then the stash
  localparam int unsigned TBL_INDEX_W = 14;

  // Time
  localparam int unsigned SEC_W = 48;
  localparam int unsigned NS_W = 32;
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned STAMP_FRAC_W = 16;
  localparam int unsigned FR_W = 48;
  localparam int unsigned CYCLE_W = 8;
  localparam logic [NS_W-1:0] NS_PER_SEC = 32'd1_000_000_000;
  // 3.103030303 ns: 3 ns plus 0.103030303 * 2^32
  localparam logic [7:0] INCR_NS_RESET = 8'd3;
  localparam logic [FRAC_W-1:0] INCR_FRAC_RESET = 32'h1A60_31A6;
  // Register stages between the time base and every port
  localparam int unsigned TIME_DIST_STAGES = 3;
  // Cycles by which a port's look-ahead free-running time leads its own
  localparam int unsigned FR_AHEAD_CYCLES = TIME_DIST_STAGES - 1;

  // Launch rule for bypass and cut-through frames, in cycles after ingress SOF
  localparam int unsigned L_LAUNCH_10G = 12;
  localparam int unsigned L_LAUNCH_25G = 15;

  // Egress FIFO: room is asserted while this many words are free beyond
  // all that may be in flight towards it
  localparam int unsigned EGRESS_ROOM_WORDS = 8;
  // A frame read from the buffer launches once its prefill_words (set by the
  // reader per frame, at most this many) or its end are in the egress FIFO
  localparam int unsigned EGRESS_FIFO_WORDS = 512;
  localparam int unsigned EGRESS_PREFILL_WORDS = 448;
  // A copy whose egress went to 25G after its grant at 10G may need more, up to
  // 486 words at a 25G ingress and MTU 9,216. The FIFO still reaches this
  // figure, since room holds while 497 words or fewer are in it.
  localparam int unsigned EGRESS_RAISED_PREFILL_WORDS = 488;

  // Port speed
  typedef enum logic {
    SPEED_10G = 1'b0,
    SPEED_25G = 1'b1
  } tg_speed_e;

  // Timestamp trailer
  typedef enum logic [1:0] {
    TRAILER_OFF = 2'd0,
    TRAILER_APPEND = 2'd1,
    TRAILER_REPLACE = 2'd2
  } tg_trailer_e;

  // PTP event handling at lookup
  typedef enum logic [1:0] {
    PTP_FORWARD = 2'd0,
    PTP_COPY = 2'd1,
    PTP_REDIRECT = 2'd2
  } tg_ptp_mode_e;

  // Why a frame copy goes to the CPU
  typedef enum logic [3:0] {
    CPU_REASON_NONE = 4'd0,
    CPU_REASON_UC_MISS = 4'd1,
    CPU_REASON_MC_MISS = 4'd2,
    CPU_REASON_BCAST = 4'd3,
    CPU_REASON_IGMP = 4'd4,
    CPU_REASON_PTP = 4'd5,
    CPU_REASON_TABLE = 4'd6,
    CPU_REASON_INJECT = 4'd7
  } tg_cpu_reason_e;

  // One XGMII-style word on a PCS interface
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [LANES-1:0]  ctrl;
  } tg_xgmii_t;

  // Internal beat: frame byte 0 in lane 0 (data[7:0])
  typedef struct packed {
    logic hdr;
    logic sop;
    logic eop;
    logic err;
    logic [NBYTES_W-1:0] nbytes;
    logic [DATA_W-1:0] data;
  } tg_beat_t;

  // Frame header beat: what is known at SOF
  typedef struct packed {
    logic [FR_W-1:0] fr_stamp;
    logic [STAMP_FRAC_W-1:0] tod_frac;
    logic [NS_W-1:0] tod_ns;
    logic [31:0] tod_sec;
  } tg_hdr_t;

  // Per-frame facts that ride the sideband of a header beat
  typedef struct packed {
    logic cut;
    tg_speed_e src_speed;
    logic [CYCLE_W-1:0] sof_cycle;
    logic [WORD_CNT_W-1:0] prefill_words;
    logic [NUM_XPORTS-1:0] untag_map;
    tg_cpu_reason_e cpu_reason;
    logic [VID_W-1:0] vid;
  } tg_meta_t;

  // Crossbar input beat; stomp_map marks, on an end beat, the copies
  // that must end with the error flag although the frame is good
  typedef struct packed {
    logic valid;
    logic [STREAM_W-1:0] stream;
    tg_meta_t meta;
    logic [NUM_XPORTS-1:0] stomp_map;
    tg_beat_t beat;
  } tg_xin_t;

  // Crossbar output beat, seen by one egress
  typedef struct packed {
    logic valid;
    logic [PORT_W-1:0] src_port;
    logic untag;
    logic cut;
    tg_speed_e src_speed;
    logic [CYCLE_W-1:0] sof_cycle;
    logic [WORD_CNT_W-1:0] prefill_words;
    tg_cpu_reason_e cpu_reason;
    logic [VID_W-1:0] vid;
    tg_beat_t beat;
  } tg_xout_t;

  // Time as seen by a port in its current cycle
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0] ns;
    logic [STAMP_FRAC_W-1:0] frac;
    logic [FR_W-1:0] fr;
    logic [CYCLE_W-1:0] cycle;
    // Free-running time of the cycle FR_AHEAD_CYCLES later
    logic [FR_W-1:0] fr_ahead;
  } tg_time_t;

  // Parse results of one frame
  typedef struct packed {
    logic vlan_tagged;
    logic [VID_W-1:0] vid;
    logic [2:0] pcp;
    logic [15:0] ethertype;
    logic ipv4;
    logic [7:0] ip_proto;
    logic [IP_W-1:0] ip_dst;
    logic udp;
    logic [15:0] udp_dport;
    logic igmp;
    logic ptp_event;
  } tg_parse_t;

  // Lookup request from a port to its table copy
  typedef struct packed {
    logic valid;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] mac;
  } tg_key_t;

  // Forwarding result of one frame
  typedef struct packed {
    logic valid;
    logic final_decision;
    logic drop;
    logic mc_class;
    logic [NUM_XPORTS-1:0] port_map;
    logic [NUM_XPORTS-1:0] untag_map;
    tg_cpu_reason_e cpu_reason;
    logic [VID_W-1:0] vid;
  } tg_fwd_t;

  // Fast-path request: the copies an ingress may send through the bypass now.
  // stream_ending asks behind the bypass end beat that leaves in this cycle.
  typedef struct packed {
    logic valid;
    logic mc_class;
    logic [NUM_XPORTS-1:0] port_map;
    logic [CYCLE_W-1:0] sof_cycle;
    logic stream_ending;
  } tg_fast_req_t;

  // Launch notice to an egress granted on the fast path
  typedef struct packed {
    logic valid;
    logic [PORT_W-1:0] src_port;
    tg_speed_e src_speed;
    logic [CYCLE_W-1:0] sof_cycle;
  } tg_launch_t;

  // Normal-path request: eligible queue heads of one ingress
  typedef struct packed {
    logic [NUM_XPORTS-1:0] uc_req;
    logic [NUM_XPORTS-1:0] mc_req;
    logic mc_head_class;
    logic [WORD_CNT_W-1:0] cpu_head_words;
  } tg_arb_req_t;

  // Grant to one ingress
  typedef struct packed {
    logic valid;
    logic fast;
    logic mc;
    // The egress still ends another copy, so the stream waits for its go
    logic hold;
    // The read budget was taken for a 25G egress
    logic rate_fast;
    logic [STREAM_W-1:0] stream;
    logic [NUM_XPORTS-1:0] port_map;
  } tg_grant_t;

  // Stream release from one ingress, and the early notice of a unicast copy
  // that has read its last word and will not chain
  typedef struct packed {
    logic valid;
    logic [STREAM_W-1:0] stream;
    logic ending;
    logic [STREAM_W-1:0] ending_stream;
  } tg_release_t;

  // Egresses where an ingress may chain the next head of a queue onto the
  // stream that serves it, by class of queue, and the held streams whose
  // egress is handed over to them this cycle
  typedef struct packed {
    logic [NUM_XPORTS-1:0] uc_map;
    logic [NUM_XPORTS-1:0] mc_map;
    logic [STREAMS-1:0] go;
  } tg_chain_t;

  // Crossbar connection of one egress
  typedef struct packed {
    logic valid;
    logic [PORT_W-1:0] src_port;
    logic [STREAM_W-1:0] stream;
  } tg_xconn_t;

  // Per-port settings, taken at frame boundaries once committed
  typedef struct packed {
    tg_speed_e speed;
    logic cut_through;
    logic [LEN_W-1:0] mtu;
    tg_trailer_e trailer;
    logic ptp_corr;
    logic learn_en;
    logic [VID_W-1:0] port_vid;
    logic [31:0] rx_comp;
    logic [31:0] tx_comp;
  } tg_port_cfg_t;

  // Per-port controls that act at once
  typedef struct packed {
    logic enable;
    logic soft_reset;
  } tg_port_ctl_t;

  // Global settings
  typedef struct packed {
    logic [7:0] device_id;
    logic uc_miss_flood;
    logic uc_miss_cpu;
    logic mc_miss_flood;
    logic mc_miss_cpu;
    logic bcast_cpu;
    logic igmp_trap;
    tg_ptp_mode_e ptp_mode;
    logic [PAGE_CNT_W-1:0] cpu_page_limit;
    logic [WORD_CNT_W-1:0] cut_words;
    logic [31:0] aging_period;
  } tg_global_cfg_t;

  // Time base controls, each request a one-cycle pulse
  typedef struct packed {
    logic step;
    logic [SEC_W-1:0] step_sec;
    logic [NS_W-1:0] step_ns;
    logic adjust;
    logic [NS_W-1:0] adjust_ns;
    logic [7:0] incr_ns;
    logic [FRAC_W-1:0] incr_frac;
    logic pps_out_en;
    logic [15:0] pps_out_cycles;
  } tg_tb_ctl_t;

  typedef struct packed {
    logic [SEC_W-1:0] tod_sec;
    logic [NS_W-1:0] tod_ns;
    logic [FRAC_W-1:0] tod_frac;
    logic pps_captured;
    logic [SEC_W-1:0] pps_sec;
    logic [NS_W-1:0] pps_ns;
    logic [FRAC_W-1:0] pps_frac;
  } tg_tb_stat_t;

  // Table commands
  typedef enum logic [3:0] {
    TBL_OP_NOP = 4'd0,
    TBL_OP_INSERT = 4'd1,
    TBL_OP_DELETE = 4'd2,
    TBL_OP_LOOKUP = 4'd3,
    TBL_OP_READ_INDEX = 4'd4,
    TBL_OP_VLAN_WRITE = 4'd5,
    TBL_OP_VLAN_READ = 4'd6,
    TBL_OP_FLUSH_DYNAMIC = 4'd7
  } tg_tbl_op_e;

  typedef enum logic [1:0] {
    TBL_UC   = 2'd0,
    TBL_MC   = 2'd1,
    TBL_VLAN = 2'd2
  } tg_tbl_sel_e;

  typedef enum logic [2:0] {
    TBL_OK = 3'd0,
    TBL_NOT_FOUND = 3'd1,
    TBL_FULL = 3'd2,
    TBL_EXISTS = 3'd3,
    TBL_BAD_ARG = 3'd4,
    TBL_EMPTY = 3'd5
  } tg_tbl_status_e;

  typedef struct packed {
    logic valid;
    tg_tbl_op_e op;
    tg_tbl_sel_e table_sel;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] key;
    logic [NUM_XPORTS-1:0] map;
    logic [NUM_XPORTS-1:0] untag_map;
    logic [PORT_W-1:0] port;
    logic is_static;
    logic [TBL_INDEX_W-1:0] index;
  } tg_tbl_cmd_t;

  typedef struct packed {
    logic done;
    tg_tbl_status_e status;
    logic valid_entry;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] key;
    logic [NUM_XPORTS-1:0] map;
    logic [NUM_XPORTS-1:0] untag_map;
    logic [PORT_W-1:0] port;
    logic is_static;
    logic hit;
    logic [TBL_INDEX_W-1:0] index;
  } tg_tbl_rsp_t;

  // Events for the CPU
  typedef enum logic [2:0] {
    EVT_LEARNED = 3'd1,
    EVT_MOVED = 3'd2,
    EVT_AGED = 3'd3,
    EVT_TABLE_FULL = 3'd4
  } tg_event_e;

  typedef struct packed {
    logic valid;
    tg_event_e kind;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] mac;
    logic [PORT_W-1:0] port;
    logic [PORT_W-1:0] old_port;
  } tg_event_t;

  // Statistics events, one set per port and cycle
  typedef struct packed {
    logic valid;
    logic [LEN_W-1:0] len;
    logic fcs_err;
    logic runt;
    logic oversize;
    logic code_err;
  } tg_rx_evt_t;

  typedef struct packed {
    logic drop_vlan;
    logic drop_admission;
    logic drop_cpu_limit;
    logic drop_disabled;
    // Copies stomped by the final decision, one count per frame
    logic [PORT_W-1:0] decision_stomp;
    // Fast-path copies held for a speed rise of their egress
    logic [PORT_W-1:0] speed_hold;
  } tg_ibm_evt_t;

  // Copies an egress can discard at once, every header its FIFO can hold and
  // a few more
  localparam int unsigned DISCARD_W = $clog2(EGRESS_FIFO_WORDS) + 1;

  typedef struct packed {
    logic valid;
    logic [LEN_W-1:0] len;
    logic cut;
    logic stomped;
    // Copies discarded before their /S/ by a stop, counted apart from valid
    logic [DISCARD_W-1:0] discarded;
  } tg_tx_evt_t;

  typedef struct packed {
    logic sa_lookup_drop;
    logic learn_drop;
    logic event_drop;
    logic inject_drop;
  } tg_global_evt_t;

  // Counter numbers within a port's counter block
  typedef enum logic [4:0] {
    CNT_RX_FRAMES = 5'd0,
    CNT_RX_BYTES = 5'd1,
    CNT_TX_FRAMES = 5'd2,
    CNT_TX_BYTES = 5'd3,
    CNT_RX_64 = 5'd4,
    CNT_RX_65_127 = 5'd5,
    CNT_RX_128_255 = 5'd6,
    CNT_RX_256_511 = 5'd7,
    CNT_RX_512_1023 = 5'd8,
    CNT_RX_1024_1518 = 5'd9,
    CNT_RX_1519_MAX = 5'd10,
    CNT_DROP_FCS = 5'd11,
    CNT_DROP_RUNT = 5'd12,
    CNT_DROP_OVERSIZE = 5'd13,
    CNT_DROP_CODE = 5'd14,
    CNT_DROP_VLAN = 5'd15,
    CNT_DROP_ADMISSION = 5'd16,
    CNT_DROP_CPU_LIMIT = 5'd17,
    CNT_DROP_DISABLED = 5'd18,
    CNT_TX_CUT = 5'd19,
    CNT_TX_STORED = 5'd20,
    CNT_TX_STOMPED = 5'd21,
    CNT_DECISION_STOMP = 5'd22,
    CNT_SPEED_HOLD = 5'd23,
    CNT_DROP_STOPPED = 5'd24
  } tg_counter_e;
  localparam int unsigned NUM_COUNTERS = 25;
  localparam int unsigned COUNTER_W = 64;

  // Register map (byte addresses on the register bus)
  localparam int unsigned REG_ADDR_W = 16;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_DEVICE_ID = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_FORWARD_CTRL = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_CPU_PAGE_LIMIT = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_AGING_PERIOD = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_COMMIT = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] REG_CUT_WORDS = 16'h001C;
  localparam logic [REG_ADDR_W-1:0] REG_SA_DROPS = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_LEARN_DROPS = 16'h0024;
  localparam logic [REG_ADDR_W-1:0] REG_EVENT_DROPS = 16'h0028;
  localparam logic [REG_ADDR_W-1:0] REG_INJECT_DROPS = 16'h002C;

  localparam logic [REG_ADDR_W-1:0] REG_TB_BASE = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] REG_TB_CTRL = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] REG_TB_SEC_LO = 16'h0104;
  localparam logic [REG_ADDR_W-1:0] REG_TB_SEC_HI = 16'h0108;
  localparam logic [REG_ADDR_W-1:0] REG_TB_NS = 16'h010C;
  localparam logic [REG_ADDR_W-1:0] REG_TB_FRAC = 16'h0110;
  localparam logic [REG_ADDR_W-1:0] REG_TB_ADJUST_NS = 16'h0114;
  localparam logic [REG_ADDR_W-1:0] REG_TB_INCR_NS = 16'h0118;
  localparam logic [REG_ADDR_W-1:0] REG_TB_INCR_FRAC = 16'h011C;
  localparam logic [REG_ADDR_W-1:0] REG_TB_PPS_CTRL = 16'h0120;
  localparam logic [REG_ADDR_W-1:0] REG_TB_PPS_SEC_LO = 16'h0124;
  localparam logic [REG_ADDR_W-1:0] REG_TB_PPS_SEC_HI = 16'h0128;
  localparam logic [REG_ADDR_W-1:0] REG_TB_PPS_NS = 16'h012C;
  localparam logic [REG_ADDR_W-1:0] REG_TB_PPS_FRAC = 16'h0130;

  localparam logic [REG_ADDR_W-1:0] REG_TBL_BASE = 16'h0200;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_CMD = 16'h0200;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_STATUS = 16'h0204;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_VID = 16'h0208;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_KEY_LO = 16'h020C;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_KEY_HI = 16'h0210;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_MAP_LO = 16'h0214;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_MAP_HI = 16'h0218;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_UNTAG_LO = 16'h021C;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_UNTAG_HI = 16'h0220;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_PORT = 16'h0224;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_INDEX = 16'h0228;

  localparam logic [REG_ADDR_W-1:0] REG_PORT_BASE = 16'h1000;
  localparam int unsigned REG_PORT_STRIDE = 'h40;
  localparam logic [REG_ADDR_W-1:0] REG_PORT_CTRL = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_PORT_CFG = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_PORT_MTU = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_PORT_RX_COMP = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_PORT_TX_COMP = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_PORT_VID = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_PORT_STATUS = 16'h0018;

  localparam logic [REG_ADDR_W-1:0] REG_CNT_BASE = 16'h4000;
  localparam int unsigned REG_CNT_STRIDE = 'h100;

  localparam logic [31:0] VERSION_ID = 32'h5447_0100;

endpackage
