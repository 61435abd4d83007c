// Cover points of the test plan, taken at the switch's pins and register bus
//
// We decode every PCS frame on both sides, pair each egress copy with the
// received frame it came from and follow the registers that the testbench
// writes and the counters it reads. Nothing inside the switch is looked at.
module tg_tb_cover
  import tg_pkg::*;
#(
    parameter int unsigned PORTS = NUM_PORTS
) (
    input logic clk,
    input logic rst_n,
    input logic [PORTS-1:0] rx_valid,
    input logic [PORTS-1:0][DATA_W-1:0] rx_data,
    input logic [PORTS-1:0][LANES-1:0] rx_ctrl,
    input logic [PORTS-1:0] tx_strobe,
    input logic [PORTS-1:0][DATA_W-1:0] tx_data,
    input logic [PORTS-1:0][LANES-1:0] tx_ctrl,
    input logic [REG_ADDR_W-1:0] awaddr,
    input logic awvalid,
    input logic awready,
    input logic [31:0] wdata,
    input logic wvalid,
    input logic wready,
    input logic [REG_ADDR_W-1:0] araddr,
    input logic arvalid,
    input logic arready,
    input logic [31:0] rdata,
    input logic rvalid,
    input logic rready
);

  localparam int HEAD_BYTES = 64;
  localparam int KEY_TAIL_BYTES = 10;
  localparam int PREAMBLE_BYTES = 8;
  localparam int PATTERN_CYCLES = 33;
  localparam int LATENCY_BOUND = 16;
  localparam int MAX_RECORDS = 4096;

  // Register map of the interface specification
  localparam int REG_COMMIT = 'h0018;
  localparam int REG_PORT_BASE = 'h1000;
  localparam int REG_PORT_STRIDE = 'h40;
  localparam int REG_PORT_CTRL = 'h00;
  localparam int REG_PORT_CFG = 'h04;
  localparam int REG_PORT_MTU = 'h08;
  localparam int REG_COUNTER_BASE = 'h4000;
  localparam int REG_COUNTER_STRIDE = 'h100;
  localparam int PORT_CFG_RESET = 'h23;
  localparam int MTU_RESET = 1518;

  typedef enum int {
    VERDICT_PENDING,
    VERDICT_GOOD,
    VERDICT_FCS,
    VERDICT_RUNT,
    VERDICT_OVERSIZE,
    VERDICT_CODE
  } verdict_e;

  typedef struct {
    longint unsigned key;
    int ingress;
    longint unsigned sof_cycle;
    verdict_e verdict;
    bit multicast;
    bit [63:0] egress_seen;
    int within_bound;
    int later;
    bit [63:0] stomped;
  } record_t;

  // Per-port decoder state, index 0 receive and 1 transmit
  bit in_frame[2][PORTS];
  int position[2][PORTS];
  int length[2][PORTS];
  int start_lane[2][PORTS];
  bit saw_error[2][PORTS];
  bit saw_code[2][PORTS];
  longint unsigned sof_cycle[2][PORTS];
  byte unsigned head[2][PORTS][HEAD_BYTES];
  bit [31:0] crc[PORTS];
  int record_of[PORTS];
  bit [PATTERN_CYCLES-1:0] pattern[2][PORTS];

  // Frames received, looked up by their bytes
  record_t records[MAX_RECORDS];
  int next_record;
  int by_key[longint unsigned][$];

  // Registers as written
  int shadow_cfg[PORTS];
  int active_cfg[PORTS];
  int shadow_mtu[PORTS];
  int active_mtu[PORTS];
  bit write_address_held;
  bit write_data_held;
  int write_address;
  int write_value;
  int read_address;
  bit reset_seen;
  longint unsigned cycle;

  bit [31:0] crc_table[256];

  // Cover groups

  covergroup tg_cg_frame_size with function sample (int size, bit egress);
    size_cp: coverpoint size {
      bins runt = {[1 : 63]};
      bins min_64 = {64};
      bins to_127 = {[65 : 127]};
      bins to_255 = {[128 : 255]};
      bins to_511 = {[256 : 511]};
      bins to_1023 = {[512 : 1023]};
      bins to_1518 = {[1024 : 1518]};
      bins to_2047 = {[1519 : 2047]};
      bins to_9215 = {[2048 : 9215]};
      bins max_9216 = {9216};
      bins over_9216 = {[9217 : 20000]};
    }
    side_cp: coverpoint egress {bins ingress = {0}; bins egress = {1};}
    size_side: cross size_cp, side_cp;
  endgroup

  covergroup tg_cg_lane with function sample (int lane, bit egress, bit fast, int end_lane);
    start_cp: coverpoint lane {bins lane_0 = {0}; bins lane_8 = {8};}
    side_cp: coverpoint egress {bins ingress = {0}; bins egress = {1};}
    speed_cp: coverpoint fast {bins speed_10g = {0}; bins speed_25g = {1};}
    end_cp: coverpoint end_lane {bins end_lane[] = {[0 : 15]};}
    start_side_speed: cross start_cp, side_cp, speed_cp;
  endgroup

  covergroup tg_cg_speed_pair with function sample (bit ingress_fast, bit egress_fast);
    ingress_cp: coverpoint ingress_fast {bins in_10g = {0}; bins in_25g = {1};}
    egress_cp: coverpoint egress_fast {bins out_10g = {0}; bins out_25g = {1};}
    pair: cross ingress_cp, egress_cp;
  endgroup

  covergroup tg_cg_trailer with function sample (int mode, bit fast);
    mode_cp: coverpoint mode {bins off = {0}; bins append = {1}; bins replace = {2};}
    speed_cp: coverpoint fast {bins speed_10g = {0}; bins speed_25g = {1};}
    mode_speed: cross mode_cp, speed_cp;
  endgroup

  covergroup tg_cg_ptp with function sample (int kind, bit udp, bit vlan_tagged, bit correction);
    kind_cp: coverpoint kind {
      bins sync = {0};
      bins delay_req = {1};
      bins pdelay_req = {2};
      bins pdelay_resp = {3};
      bins general = {[8 : 13]};
    }
    transport_cp: coverpoint udp {bins ethernet = {0}; bins udp_ipv4 = {1};}
    tag_cp: coverpoint vlan_tagged {bins untagged = {0}; bins vlan_tagged = {1};}
    correction_cp: coverpoint correction {bins off = {0}; bins on = {1};}
    event_transport: cross kind_cp, transport_cp;
    transport_tag_correction: cross transport_cp, tag_cp, correction_cp;
  endgroup

  covergroup tg_cg_multicast with function sample (int within_bound, int later, bit fast);
    split_cp: coverpoint (within_bound != 0) && (later != 0) {bins split = {1};}
    idle_cp: coverpoint within_bound {bins two_or_more = {[2 : 64]};}
    busy_cp: coverpoint later {bins two_or_more = {[2 : 64]};}
    speed_cp: coverpoint fast {bins speed_10g = {0}; bins speed_25g = {1};}
  endgroup

  covergroup tg_cg_stomp with function sample (int cause, bit fast);
    cause_cp: coverpoint cause {
      bins fcs = {VERDICT_FCS};
      bins runt = {VERDICT_RUNT};
      bins oversize = {VERDICT_OVERSIZE};
      bins code = {VERDICT_CODE};
      bins good_frame = {VERDICT_GOOD};
    }
    speed_cp: coverpoint fast {bins speed_10g = {0}; bins speed_25g = {1};}
    cause_speed: cross cause_cp, speed_cp;
  endgroup

  covergroup tg_cg_drop with function sample (int counter);
    reason_cp: coverpoint counter {
      bins fcs = {11};
      bins runt = {12};
      bins oversize = {13};
      bins code = {14};
      bins vlan = {15};
      bins admission = {16};
      bins cpu_limit = {17};
      bins disabled = {18};
      bins sent_cut = {19};
      bins sent_stored = {20};
      bins sent_stomped = {21};
      bins decision_stomp = {22};
      bins speed = {23};
    }
  endgroup

  // Sampled only for a side that is inside a frame when the reset starts
  covergroup tg_cg_reset with function sample (int kind, bit egress);
    kind_cp: coverpoint kind {bins block = {0}; bins port_soft = {1}; bins port_disable = {2};}
    side_cp: coverpoint egress {bins rx_in_frame = {0}; bins tx_in_frame = {1};}
    kind_side: cross kind_cp, side_cp;
  endgroup

  covergroup tg_cg_access with function sample (bit write);
    access_cp: coverpoint write {bins read_first_cycle = {0}; bins write_first_cycle = {1};}
  endgroup

  tg_cg_frame_size cover_size = new;
  tg_cg_lane cover_lane = new;
  tg_cg_speed_pair cover_speed_pair = new;
  tg_cg_trailer cover_trailer = new;
  tg_cg_ptp cover_ptp = new;
  tg_cg_multicast cover_multicast = new;
  tg_cg_stomp cover_stomp = new;
  tg_cg_drop cover_drop = new;
  tg_cg_reset cover_reset = new;
  tg_cg_access cover_access = new;

  // Helpers

  function automatic bit [31:0] crc_byte(bit [31:0] value, byte unsigned data);
    return (value >> 8) ^ crc_table[(value^data)&32'hFF];
  endfunction

  function automatic bit port_fast(int side, int port);
    return $countones(pattern[side][port]) > (PATTERN_CYCLES / 2 - 2);
  endfunction

  function automatic bit any_in_frame(int side);
    for (int port = 0; port < PORTS; port++) begin
      if (in_frame[side][port]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Offset of the EtherType after any VLAN tag
  function automatic int type_offset(int side, int port);
    return {head[side][port][12], head[side][port][13]} == 16'h8100 ? 16 : 12;
  endfunction

  function automatic longint unsigned frame_key(int side, int port);
    longint unsigned hash = 64'hCBF2_9CE4_8422_2325;
    int offset = type_offset(side, port);
    for (int i = 0; i < 12; i++) hash = (hash ^ head[side][port][i]) * 64'h0000_0100_0000_01B3;
    for (int i = 0; i < KEY_TAIL_BYTES; i++) begin
      hash = (hash ^ head[side][port][offset+i]) * 64'h0000_0100_0000_01B3;
    end
    return hash;
  endfunction

  function automatic void add_record(int port);
    longint unsigned key = frame_key(0, port);
    record_t record;
    record.key = key;
    record.ingress = port;
    record.sof_cycle = sof_cycle[0][port];
    record.verdict = VERDICT_PENDING;
    record.multicast = head[0][port][0][0] && !(head[0][port][0] == 8'hFF
        && head[0][port][1] == 8'hFF);
    record.egress_seen = '0;
    record.within_bound = 0;
    record.later = 0;
    record.stomped = '0;
    if (by_key.exists(key) && by_key[key].size() >= 16) void'(by_key[key].pop_front());
    records[next_record] = record;
    by_key[key].push_back(next_record);
    record_of[port] = next_record;
    next_record = (next_record + 1) % MAX_RECORDS;
  endfunction

  // Oldest received frame with these bytes that has no copy at this egress yet
  function automatic int find_record(int port);
    longint unsigned key = frame_key(1, port);
    if (!by_key.exists(key)) return -1;
    for (int i = 0; i < by_key[key].size(); i++) begin
      int index = by_key[key][i];
      if (records[index].key == key && !records[index].egress_seen[port]) return index;
    end
    return -1;
  endfunction

  function automatic void sample_ptp(int port);
    int offset = type_offset(1, port);
    int kind = -1;
    bit udp = 1'b0;
    int ip_start = offset + 2;
    int ip_length = (head[1][port][ip_start] & 8'h0F) * 4;
    int udp_port;
    if ({head[1][port][offset], head[1][port][offset+1]} == 16'h88F7) begin
      kind = head[1][port][offset+2] & 8'h0F;
    end else if ({head[1][port][offset], head[1][port][offset+1]} == 16'h0800
                 && head[1][port][ip_start+9] == 8'd17 && ip_start + ip_length + 8 < HEAD_BYTES) begin
      udp_port = {head[1][port][ip_start+ip_length+2], head[1][port][ip_start+ip_length+3]};
      if (udp_port == 319 || udp_port == 320) begin
        kind = head[1][port][ip_start+ip_length+8] & 8'h0F;
        udp  = 1'b1;
      end
    end
    if (kind >= 0) cover_ptp.sample(kind, udp, offset == 16, active_cfg[port][4]);
  endfunction

  // Frame ends

  function automatic void receive_end(int port);
    int index = record_of[port];
    verdict_e verdict;
    if (saw_code[0][port]) verdict = VERDICT_CODE;
    else if (length[0][port] > active_mtu[port]) verdict = VERDICT_OVERSIZE;
    else if (length[0][port] < 64) verdict = VERDICT_RUNT;
    else if (crc[port] != 32'hDEBB_20E3) verdict = VERDICT_FCS;
    else verdict = VERDICT_GOOD;
    if (index < 0) begin
      add_record(port);
      index = record_of[port];
    end
    records[index].verdict = verdict;
    record_of[port] = -1;
    for (int egress = 0; egress < PORTS; egress++) begin
      if (records[index].stomped[egress]) cover_stomp.sample(verdict, port_fast(1, egress));
    end
    cover_size.sample(length[0][port], 1'b0);
  endfunction

  function automatic void transmit_end(int port, int end_lane);
    int index = find_record(port);
    bit fast = port_fast(1, port);
    bit in_bound;
    cover_size.sample(length[1][port], 1'b1);
    cover_lane.sample(start_lane[1][port], 1'b1, fast, end_lane);
    // A copy stomped before its frame has fully arrived takes its cause at the frame's end
    if (saw_error[1][port] && index >= 0 && records[index].verdict == VERDICT_PENDING) begin
      records[index].stomped[port] = 1'b1;
    end else if (saw_error[1][port]) begin
      cover_stomp.sample(index >= 0 ? int'(records[index].verdict) : -1, fast);
    end else begin
      cover_trailer.sample(active_cfg[port][3:2], fast);
      sample_ptp(port);
    end
    if (index < 0) return;
    records[index].egress_seen[port] = 1'b1;
    in_bound = sof_cycle[1][port] - records[index].sof_cycle <= LATENCY_BOUND;
    if (in_bound) records[index].within_bound++;
    else records[index].later++;
    cover_speed_pair.sample(port_fast(0, records[index].ingress), fast);
    if (records[index].multicast) begin
      cover_multicast.sample(records[index].within_bound, records[index].later, port_fast(
                             0, records[index].ingress));
    end
  endfunction

  // One lane of one side: the same framing rules as the PCS models
  function automatic void lane_step(int side, int port, int lane, byte unsigned value, bit control);
    if (!in_frame[side][port]) begin
      if (control && value == XGMII_START) begin
        in_frame[side][port] = 1'b1;
        position[side][port] = 1;
        length[side][port] = 0;
        start_lane[side][port] = lane;
        saw_error[side][port] = 1'b0;
        saw_code[side][port] = 1'b0;
        sof_cycle[side][port] = cycle;
        if (side == 0) begin
          crc[port] = 32'hFFFF_FFFF;
          record_of[port] = -1;
          cover_lane.sample(lane, 1'b0, port_fast(0, port), -1);
        end
      end
      return;
    end
    if (position[side][port] < PREAMBLE_BYTES) begin
      position[side][port]++;
      return;
    end
    if (!control) begin
      if (length[side][port] < HEAD_BYTES) head[side][port][length[side][port]] = value;
      length[side][port]++;
      if (side == 0) begin
        crc[port] = crc_byte(crc[port], value);
        if (length[0][port] == 16 + KEY_TAIL_BYTES) add_record(port);
      end
      return;
    end
    if (value == XGMII_TERM || value == XGMII_IDLE) begin
      in_frame[side][port] = 1'b0;
      if (side == 0) begin
        cover_lane.sample(-1, 1'b0, port_fast(0, port), lane);
        receive_end(port);
      end else begin
        transmit_end(port, lane);
      end
      return;
    end
    saw_error[side][port] = 1'b1;
    saw_code[side][port]  = 1'b1;
  endfunction

  // Register bus

  function automatic bit port_register(int address, int offset, output int port);
    port = (address - REG_PORT_BASE) / REG_PORT_STRIDE;
    return address >= REG_PORT_BASE && port < PORTS
        && (address - REG_PORT_BASE) % REG_PORT_STRIDE == offset;
  endfunction

  function automatic void register_write(int address, int value);
    int port;
    if (address == REG_COMMIT && value[0]) begin
      active_cfg = shadow_cfg;
      active_mtu = shadow_mtu;
    end
    if (port_register(address, REG_PORT_CFG, port)) shadow_cfg[port] = value;
    if (port_register(address, REG_PORT_MTU, port)) begin
      shadow_mtu[port] = value[13:0] < 64 ? 64 : (value[13:0] > 9216 ? 9216 : int'(value[13:0]));
    end
    if (port_register(address, REG_PORT_CTRL, port) && (value[1] || !value[0])) begin
      if (in_frame[0][port]) cover_reset.sample(value[1] ? 1 : 2, 1'b0);
      if (in_frame[1][port]) cover_reset.sample(value[1] ? 1 : 2, 1'b1);
    end
  endfunction

  function automatic void register_read(int address, int value);
    int offset = address - REG_COUNTER_BASE;
    if (offset >= 0 && offset / REG_COUNTER_STRIDE <= PORTS && offset % 8 == 0 && value != 0) begin
      cover_drop.sample((offset % REG_COUNTER_STRIDE) / 8);
    end
  endfunction

  function automatic void defaults();
    foreach (shadow_cfg[port]) begin
      shadow_cfg[port] = PORT_CFG_RESET;
      active_cfg[port] = PORT_CFG_RESET;
      shadow_mtu[port] = MTU_RESET;
      active_mtu[port] = MTU_RESET;
    end
    write_address_held = 1'b0;
    write_data_held = 1'b0;
  endfunction

  initial begin
    for (int i = 0; i < 256; i++) begin
      bit [31:0] value;
      value = i;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
      end
      crc_table[i] = value;
    end
    for (int port = 0; port < PORTS; port++) record_of[port] = -1;
    next_record = 0;
    cycle = 0;
    reset_seen = 1'b0;
    defaults();
  end

  // Sampled at the same edge as the testbench models sample
  always @(posedge clk) begin
    cycle++;

    if (!rst_n && !reset_seen) begin
      if (any_in_frame(0)) cover_reset.sample(0, 1'b0);
      if (any_in_frame(1)) cover_reset.sample(0, 1'b1);
      defaults();
    end
    if (rst_n && reset_seen && awvalid) cover_access.sample(1'b1);
    if (rst_n && reset_seen && arvalid) cover_access.sample(1'b0);
    reset_seen = !rst_n;

    for (int port = 0; port < PORTS; port++) begin
      pattern[0][port] = {pattern[0][port][PATTERN_CYCLES-2:0], rx_valid[port]};
      pattern[1][port] = {pattern[1][port][PATTERN_CYCLES-2:0], tx_strobe[port]};
      if (rx_valid[port] && (in_frame[0][port] || rx_ctrl[port] != '1
                             || rx_data[port] != {LANES{XGMII_IDLE}})) begin
        for (int lane = 0; lane < LANES; lane++)
        lane_step(0, port, lane, rx_data[port][8*lane+:8], rx_ctrl[port][lane]);
      end
      if (!rst_n) in_frame[1][port] = 1'b0;
      else if (tx_strobe[port] && (in_frame[1][port] || tx_ctrl[port] != '1
                                   || tx_data[port] != {LANES{XGMII_IDLE}})) begin
        for (int lane = 0; lane < LANES; lane++)
        lane_step(1, port, lane, tx_data[port][8*lane+:8], tx_ctrl[port][lane]);
      end
    end

    if (awvalid && awready) begin
      write_address = int'(awaddr);
      write_address_held = 1'b1;
    end
    if (wvalid && wready) begin
      write_value = wdata;
      write_data_held = 1'b1;
    end
    if (write_address_held && write_data_held) begin
      register_write(write_address, write_value);
      write_address_held = 1'b0;
      write_data_held = 1'b0;
    end
    if (arvalid && arready) read_address = int'(araddr);
    if (rvalid && rready) register_read(read_address, rdata);
  end

endmodule
