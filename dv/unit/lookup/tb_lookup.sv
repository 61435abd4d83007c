// Self-checking testbench of the parser and lookup against a table model

module tb_lookup;

  import tg_pkg::*;
  import tg_zlib_dpi_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam logic [NUM_XPORTS-1:0] ALL_PORTS = '1;
  localparam logic [NUM_XPORTS-1:0] CPU_BIT = NUM_XPORTS'(1) << CPU_PORT;
  localparam int unsigned UC_FILL = 8192;
  localparam int unsigned MC_FILL = 4096;
  localparam int unsigned FILL_VIDS = 8;
  localparam logic [11:0] TAGGED_VID = 12'd50;

  // Frame kinds
  localparam int unsigned K_RAW = 0;
  localparam int unsigned K_UDP = 1;
  localparam int unsigned K_IGMP = 2;
  localparam int unsigned K_IP_OTHER = 3;
  localparam int unsigned K_PTP_ETH = 4;

  typedef struct {
    logic [47:0] da;
    logic [47:0] sa;
    bit is_tagged;
    logic [11:0] tag_vid;
    int unsigned kind;
    int unsigned ihl;
    logic [31:0] ip_dst;
    logic [15:0] udp_dport;
    logic [7:0] ptp_byte;
    logic [15:0] raw_ethertype;
    int unsigned len;
    bit err;
  } frame_t;

  // Expectation of one frame, filled by the driver
  typedef struct {
    frame_t frame;
    longint sop_cycle;
    longint w3_cycle;
    bit w3_known;
    bit pair_wait;
    tg_fwd_t exp_early;
    tg_fwd_t exp_final;
    bit check_early;
    bit early_seen;
  } expect_t;

  // Clock, reset, cycle count
  logic   clk;
  logic   rst_n;
  longint cycle_q;

  initial begin
    clk = 1'b0;
    forever #2 clk = !clk;
  end

  always @(posedge clk) cycle_q <= cycle_q + 1;

  // DUT
  tg_port_cfg_t port_cfg[NUM_PORTS];
  tg_port_ctl_t port_ctl[NUM_PORTS];
  tg_global_cfg_t global_cfg;
  logic rx_beat_valid[NUM_PORTS];
  tg_beat_t rx_beat[NUM_PORTS];
  tg_fwd_t lookup_ibm_fwd[NUM_PORTS];
  tg_tbl_cmd_t ctrl_lookup_cmd;
  tg_tbl_rsp_t lookup_ctrl_rsp;
  logic lookup_ctrl_busy;
  tg_event_t lookup_cpu_event;
  logic cpu_lookup_event_ready;
  tg_global_evt_t lookup_stat_evt;
  logic init_done;

  tg_lookup u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .port_cfg(port_cfg),
      .port_ctl(port_ctl),
      .global_cfg(global_cfg),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .lookup_ibm_fwd(lookup_ibm_fwd),
      .ctrl_lookup_cmd(ctrl_lookup_cmd),
      .lookup_ctrl_rsp(lookup_ctrl_rsp),
      .lookup_ctrl_busy(lookup_ctrl_busy),
      .lookup_cpu_event(lookup_cpu_event),
      .cpu_lookup_event_ready(cpu_lookup_event_ready),
      .lookup_stat_evt(lookup_stat_evt),
      .init_done(init_done)
  );

  // Results
  int passed;
  int failed;
  int errors_in_test;

  function automatic void fail(string message);
    errors_in_test++;
    if (errors_in_test <= 10) begin
      $display("ERROR @%0d: %s", cycle_q, message);
    end
  endfunction

  task automatic close_test(string name);
    if (errors_in_test == 0) begin
      passed++;
      $display("PASS %s (cycle %0d)", name, cycle_q);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, errors_in_test);
    end
    errors_in_test = 0;
  endtask

  // Random numbers of our own, identical in every simulator
  int unsigned rand_state;

  function automatic int unsigned rand32();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic logic [47:0] rand_unicast_mac();
    logic [47:0] mac;
    mac = {rand32() [15:0], rand32()};
    mac[40] = 1'b0;
    return mac;
  endfunction

  // Table model
  typedef struct {
    int unsigned port;
    bit is_static;
  } uc_value_t;

  uc_value_t uc_model[logic [59:0]];
  logic [NUM_XPORTS-1:0] mc_model[logic [43:0]];
  logic [NUM_XPORTS-1:0] vlan_member[VLANS];
  logic [NUM_XPORTS-1:0] vlan_untag[VLANS];
  logic [11:0] port_vid[NUM_PORTS];

  // Union of the maps of every group sharing one VID and low 23 bits
  function automatic logic [NUM_XPORTS-1:0] mc_alias_union(logic [11:0] vid, logic [22:0] low,
                                                           output bit any);
    logic [NUM_XPORTS-1:0] map;
    map = '0;
    any = 0;
    for (int unsigned upper = 0; upper < 512; upper++) begin
      logic [43:0] key;
      key = {vid, upper[8:0], low};
      if (mc_model.exists(key)) begin
        any = 1;
        map |= mc_model[key];
      end
    end
    return map;
  endfunction

  // Forwarding as the specification orders it
  function automatic tg_fwd_t model_fwd(int unsigned port, frame_t frame, bit final_decision);
    tg_fwd_t fwd;
    logic [11:0] vid;
    logic [NUM_XPORTS-1:0] member;
    logic [NUM_XPORTS-1:0] map;
    tg_cpu_reason_e reason;
    bit is_group;
    bit is_bcast;
    bit is_ipmc;
    bit ipv4;
    bit igmp;
    bit ptp;
    int unsigned l3;
    bit any;
    logic [NUM_XPORTS-1:0] alias_map;

    vid = (frame.is_tagged && frame.tag_vid != 0) ? frame.tag_vid : port_vid[port];
    member = vlan_member[vid];
    is_group = frame.da[40];
    is_bcast = (frame.da == '1);
    is_ipmc = (frame.da[47:24] == 24'h01005E) && !frame.da[23];
    l3 = frame.is_tagged ? 18 : 14;
    ipv4 = (frame.kind == K_UDP) || (frame.kind == K_IGMP) || (frame.kind == K_IP_OTHER);
    igmp = (frame.kind == K_IGMP);
    ptp = 0;
    if ((frame.kind == K_UDP) && (frame.udp_dport == 16'd319) && (l3 + frame.ihl * 4 + 8 < 48)) begin
      ptp = (frame.ptp_byte[3:0] <= 3);
    end
    if (frame.kind == K_PTP_ETH) begin
      ptp = (frame.ptp_byte[3:0] <= 3);
    end

    fwd = '0;
    fwd.valid = 1'b1;
    fwd.final_decision = final_decision;
    fwd.mc_class = is_group;
    fwd.untag_map = vlan_untag[vid];
    fwd.vid = vid;
    if (!member[port]) begin
      fwd.drop = 1'b1;
      return fwd;
    end

    reason = CPU_REASON_NONE;
    if (!is_group) begin
      if (uc_model.exists({vid, frame.da})) begin
        map = NUM_XPORTS'(1) << uc_model[{vid, frame.da}].port;
        reason = CPU_REASON_TABLE;
      end else begin
        map = (global_cfg.uc_miss_flood ? member : '0) | (global_cfg.uc_miss_cpu ? CPU_BIT : '0);
        reason = CPU_REASON_UC_MISS;
      end
    end else if (is_bcast) begin
      map = member | (global_cfg.bcast_cpu ? CPU_BIT : '0);
      reason = CPU_REASON_BCAST;
    end else begin
      any = 0;
      alias_map = '0;
      if (is_ipmc && !final_decision) begin
        alias_map = mc_alias_union(vid, frame.da[22:0], any);
      end else if (is_ipmc && ipv4 && (frame.ip_dst[22:0] == frame.da[22:0]) && mc_model.exists(
              {vid, frame.ip_dst}
          )) begin
        any = 1;
        alias_map = mc_model[{vid, frame.ip_dst}];
      end
      if (any) begin
        map = alias_map;
        reason = CPU_REASON_TABLE;
      end else begin
        map = (global_cfg.mc_miss_flood ? member : '0) | (global_cfg.mc_miss_cpu ? CPU_BIT : '0);
        reason = CPU_REASON_MC_MISS;
      end
    end
    map &= member;
    map[port] = 1'b0;
    if (final_decision && igmp && global_cfg.igmp_trap) begin
      map = CPU_BIT;
      reason = CPU_REASON_IGMP;
    end
    if (final_decision && ptp && global_cfg.ptp_mode == PTP_COPY) begin
      map |= CPU_BIT;
      reason = CPU_REASON_PTP;
    end
    if (final_decision && ptp && global_cfg.ptp_mode == PTP_REDIRECT) begin
      map = CPU_BIT;
      reason = CPU_REASON_PTP;
    end
    fwd.port_map   = map;
    fwd.cpu_reason = map[CPU_PORT] ? reason : CPU_REASON_NONE;
    return fwd;
  endfunction

  // Frame bytes, FCS from zlib
  function automatic void build_bytes(frame_t frame, ref byte unsigned bytes[$]);
    int unsigned position;
    tg_zlib_buffer_t buffer;
    int unsigned crc;
    bytes = {};
    for (int index = 5; index >= 0; index--) bytes.push_back(frame.da[index*8+:8]);
    for (int index = 5; index >= 0; index--) bytes.push_back(frame.sa[index*8+:8]);
    if (frame.is_tagged) begin
      bytes.push_back(8'h81);
      bytes.push_back(8'h00);
      bytes.push_back({4'h0, frame.tag_vid[11:8]});
      bytes.push_back(frame.tag_vid[7:0]);
    end
    case (frame.kind)
      K_UDP, K_IGMP, K_IP_OTHER: begin
        bytes.push_back(8'h08);
        bytes.push_back(8'h00);
        bytes.push_back({4'h4, 4'(frame.ihl)});
        bytes.push_back(8'h00);
        bytes.push_back(8'h00);
        bytes.push_back(8'd46);
        repeat (4) bytes.push_back(8'h00);
        bytes.push_back(8'd64);
        bytes.push_back((frame.kind == K_UDP) ? 8'd17 : (frame.kind == K_IGMP) ? 8'd2 : 8'd6);
        bytes.push_back(8'h00);
        bytes.push_back(8'h00);
        bytes.push_back(8'd10);
        bytes.push_back(8'd0);
        bytes.push_back(8'd0);
        bytes.push_back(8'd1);
        for (int index = 3; index >= 0; index--) bytes.push_back(frame.ip_dst[index*8+:8]);
        repeat ((frame.ihl - 5) * 4) bytes.push_back(8'h01);
        if (frame.kind == K_UDP) begin
          bytes.push_back(8'h04);
          bytes.push_back(8'hD2);
          bytes.push_back(frame.udp_dport[15:8]);
          bytes.push_back(frame.udp_dport[7:0]);
          bytes.push_back(8'h00);
          bytes.push_back(8'd26);
          bytes.push_back(8'h00);
          bytes.push_back(8'h00);
          bytes.push_back(frame.ptp_byte);
        end
      end
      K_PTP_ETH: begin
        bytes.push_back(8'h88);
        bytes.push_back(8'hF7);
        bytes.push_back(frame.ptp_byte);
      end
      default: begin
        bytes.push_back(frame.raw_ethertype[15:8]);
        bytes.push_back(frame.raw_ethertype[7:0]);
      end
    endcase
    position = bytes.size();
    for (int unsigned index = position; index < frame.len - 4; index++) begin
      bytes.push_back(8'(rand32()));
    end
    foreach (bytes[index]) buffer[index] = bytes[index];
    crc = tg_zlib_crc32(buffer, bytes.size());
    for (int index = 0; index < 4; index++) bytes.push_back(crc[index*8+:8]);
    // A runt is cut short, as a receive MAC passes it on
    while (bytes.size() > frame.len) void'(bytes.pop_back());
  endfunction

  // Transmit queues and expectations
  frame_t tx_q[NUM_PORTS][$];
  bit driver_busy[NUM_PORTS];
  bit driver_no_gaps;
  expect_t expect_q[NUM_PORTS][$];
  bit sop_at[NUM_PORTS][longint];
  bit model_checks_early;
  int unsigned frames_checked;
  int unsigned early_checked;
  int unsigned pair_waits;
  int unsigned speed_25g_mask;

  function automatic bit port_is_25g(int unsigned port);
    return port_cfg[port].speed == SPEED_25G;
  endfunction

  // Line-rate gaps: a 25G port is valid on about 61% of cycles, a 10G port
  // on about 24%
  function automatic bit idle_cycle(int unsigned port);
    if (driver_no_gaps) return 0;
    return rand_below(100) >= (port_is_25g(port) ? 61 : 24);
  endfunction

  // One beat at the next negative edge
  task automatic drive_beat(int unsigned port, bit valid, tg_beat_t beat);
    @(negedge clk);
    rx_beat_valid[port] = valid;
    rx_beat[port] = beat;
  endtask

  task automatic port_driver(int unsigned port);
    frame_t frame;
    byte unsigned bytes[$];
    expect_t record;
    tg_beat_t beat;
    int unsigned words;
    forever begin
      @(negedge clk);
      rx_beat_valid[port] = 1'b0;
      driver_busy[port]   = 0;
      if (tx_q[port].size() == 0) continue;
      driver_busy[port] = 1;
      frame = tx_q[port].pop_front();
      build_bytes(frame, bytes);
      words = (bytes.size() + 15) / 16;

      // Header beat
      beat = '0;
      beat.hdr = 1'b1;
      rx_beat_valid[port] = 1'b1;
      rx_beat[port] = beat;

      for (int unsigned word = 0; word < words; word++) begin
        do begin
          @(negedge clk);
          rx_beat_valid[port] = 1'b0;
        end while (idle_cycle(
            port
        ));
        beat = '0;
        beat.sop = (word == 0);
        beat.eop = (word == words - 1);
        beat.nbytes = 5'd16;
        for (int unsigned lane = 0; lane < 16; lane++) begin
          if (word * 16 + lane < bytes.size()) begin
            beat.data[lane*8+:8] = bytes[word*16+lane];
          end
        end
        if (beat.eop) begin
          beat.nbytes = 5'(bytes.size() - word * 16);
          beat.err = frame.err;
        end
        rx_beat_valid[port] = 1'b1;
        rx_beat[port] = beat;
        if (word == 0) begin
          record.frame = frame;
          record.w3_cycle = 0;
          record.w3_known = 0;
          record.pair_wait = 0;
          record.early_seen = 0;
          record.sop_cycle = cycle_q;
          record.exp_early = model_fwd(port, frame, 1'b0);
          record.exp_final = model_fwd(port, frame, 1'b1);
          record.check_early = model_checks_early;
          sop_at[port][cycle_q] = 1;
          expect_q[port].push_back(record);
        end
        if ((word == 2) || ((word < 2) && beat.eop)) begin
          expect_q[port][expect_q[port].size()-1].w3_cycle = cycle_q;
          expect_q[port][expect_q[port].size()-1].w3_known = 1;
        end
      end
    end
  endtask

  function automatic bit fwd_equal(tg_fwd_t got, tg_fwd_t want);
    return (got.valid == want.valid) && (got.final_decision == want.final_decision) &&
        (got.drop == want.drop) && (got.mc_class == want.mc_class) &&
        (got.port_map == want.port_map) && (got.untag_map == want.untag_map) &&
        (got.cpu_reason == want.cpu_reason) && (got.vid == want.vid);
  endfunction

  function automatic string fwd_text(tg_fwd_t fwd);
    return $sformatf(
        "final %0d drop %0d mc %0d map %h untag %h reason %0d vid %0d",
        fwd.final_decision,
        fwd.drop,
        fwd.mc_class,
        fwd.port_map,
        fwd.untag_map,
        fwd.cpu_reason,
        fwd.vid
    );
  endfunction

  // Result monitor: contents and cycle of every result
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        tg_fwd_t fwd;
        fwd = lookup_ibm_fwd[port];
        if (fwd.valid && !init_done) begin
          fail($sformatf("port %0d result during init", port));
        end
        if (fwd.valid) begin
          if (expect_q[port].size() == 0) begin
            fail($sformatf("port %0d result without a frame", port));
          end else begin
            expect_t record;
            longint  first_cycle;
            longint  final_cycle;
            record = expect_q[port][0];
            record.pair_wait = (port % 2 == 1) && sop_at[port-1].exists(record.sop_cycle);
            first_cycle = record.sop_cycle + 2 + (record.pair_wait ? 1 : 0);
            final_cycle = first_cycle;
            if (record.w3_known && record.w3_cycle + 2 > final_cycle) begin
              final_cycle = record.w3_cycle + 2;
            end
            if (!fwd.final_decision) begin
              if (port_is_25g(port)) fail($sformatf("port %0d early result at 25G", port));
              if (record.early_seen) fail($sformatf("port %0d second early result", port));
              if (cycle_q != first_cycle) begin
                fail($sformatf(
                     "port %0d early at %0d, sop %0d wait %0d",
                     port,
                     cycle_q,
                     record.sop_cycle,
                     record.pair_wait
                     ));
              end
              if (record.check_early && !fwd_equal(fwd, record.exp_early)) begin
                fail($sformatf(
                     "port %0d early: got %s want %s",
                     port,
                     fwd_text(
                         fwd
                     ),
                     fwd_text(
                         record.exp_early
                     )
                     ));
              end
              early_checked++;
              expect_q[port][0].early_seen = 1;
            end else begin
              if (!record.w3_known) fail($sformatf("port %0d final before the third word", port));
              if (cycle_q != final_cycle) begin
                fail($sformatf(
                     "port %0d final at %0d, sop %0d w3 %0d wait %0d",
                     port,
                     cycle_q,
                     record.sop_cycle,
                     record.w3_cycle,
                     record.pair_wait
                     ));
              end
              if (!port_is_25g(port) && (final_cycle > first_cycle) && !record.early_seen) begin
                fail($sformatf("port %0d 10G frame without an early result", port));
              end
              if (!fwd_equal(fwd, record.exp_final)) begin
                fail($sformatf(
                     "port %0d final: got %s want %s (da %h vid %0d kind %0d)",
                     port,
                     fwd_text(
                         fwd
                     ),
                     fwd_text(
                         record.exp_final
                     ),
                     record.frame.da,
                     record.frame.tag_vid,
                     record.frame.kind
                     ));
              end
              if (record.pair_wait) pair_waits++;
              frames_checked++;
              void'(expect_q[port].pop_front());
            end
          end
        end
      end
    end
  end

  // Events towards the CPU, taken with random backpressure
  tg_event_t event_log[$];

  bit events_held;

  always @(negedge clk) begin
    if (rst_n) cpu_lookup_event_ready = !events_held && (rand_below(4) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && lookup_cpu_event.valid && cpu_lookup_event_ready) begin
      event_log.push_back(lookup_cpu_event);
    end
  end

  int unsigned sa_drops;
  int unsigned learn_drops;
  int unsigned event_drops;
  always @(posedge clk) begin
    if (rst_n && lookup_stat_evt.sa_lookup_drop) sa_drops++;
    if (rst_n && lookup_stat_evt.learn_drop) learn_drops++;
    if (rst_n && lookup_stat_evt.event_drop) event_drops++;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle_q > longint'(WATCHDOG_CYCLES)) begin
      $display("lookup: %0d passed, %0d failed (watchdog at cycle %0d)", passed, failed + 1,
               cycle_q);
      $fatal(1, "watchdog");
    end
  end

  // Table commands
  task automatic tbl_cmd(tg_tbl_op_e op, tg_tbl_sel_e table_sel, logic [11:0] vid, logic [47:0] key,
                         logic [NUM_XPORTS-1:0] map, logic [NUM_XPORTS-1:0] untag,
                         int unsigned port, bit is_static, int unsigned index,
                         output tg_tbl_rsp_t rsp);
    while (lookup_ctrl_busy) @(negedge clk);
    @(negedge clk);
    ctrl_lookup_cmd = '0;
    ctrl_lookup_cmd.valid = 1'b1;
    ctrl_lookup_cmd.op = op;
    ctrl_lookup_cmd.table_sel = table_sel;
    ctrl_lookup_cmd.vid = vid;
    ctrl_lookup_cmd.key = key;
    ctrl_lookup_cmd.map = map;
    ctrl_lookup_cmd.untag_map = untag;
    ctrl_lookup_cmd.port = PORT_W'(port);
    ctrl_lookup_cmd.is_static = is_static;
    ctrl_lookup_cmd.index = TBL_INDEX_W'(index);
    @(negedge clk);
    ctrl_lookup_cmd.valid = 1'b0;
    do @(posedge clk); while (!lookup_ctrl_rsp.done);
    rsp = lookup_ctrl_rsp;
    @(negedge clk);
    if (lookup_ctrl_busy) fail("busy after done");
  endtask

  task automatic uc_insert(logic [11:0] vid, logic [47:0] mac, int unsigned port, bit is_static,
                           output tg_tbl_status_e status);
    tg_tbl_rsp_t rsp;
    tbl_cmd(TBL_OP_INSERT, TBL_UC, vid, mac, '0, '0, port, is_static, 0, rsp);
    status = rsp.status;
    if (rsp.status == TBL_OK || rsp.status == TBL_EXISTS) begin
      uc_model[{vid, mac}] = '{port: port, is_static: is_static};
    end
  endtask

  task automatic mc_insert(logic [11:0] vid, logic [31:0] group, logic [NUM_XPORTS-1:0] map,
                           output tg_tbl_status_e status);
    tg_tbl_rsp_t rsp;
    tbl_cmd(TBL_OP_INSERT, TBL_MC, vid, {16'h0, group}, map, '0, 0, 1, 0, rsp);
    status = rsp.status;
    if (rsp.status == TBL_OK || rsp.status == TBL_EXISTS) begin
      mc_model[{vid, group}] = map;
    end
  endtask

  task automatic vlan_write(logic [11:0] vid, logic [NUM_XPORTS-1:0] member,
                            logic [NUM_XPORTS-1:0] untag);
    tg_tbl_rsp_t rsp;
    tbl_cmd(TBL_OP_VLAN_WRITE, TBL_VLAN, vid, '0, member, untag, 0, 0, 0, rsp);
    if (rsp.status != TBL_OK) fail("VLAN write refused");
    vlan_member[vid] = member;
    vlan_untag[vid]  = untag;
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    forever begin
      bit busy;
      busy = 0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (tx_q[port].size() != 0 || expect_q[port].size() != 0 || driver_busy[port]) busy = 1;
      end
      if (!busy) break;
      @(posedge clk);
      guard++;
      if (guard > 200000) begin
        fail("traffic did not drain");
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          tx_q[port].delete();
          expect_q[port].delete();
        end
        break;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  // Frame makers
  function automatic frame_t base_frame(logic [47:0] da, logic [11:0] vid, int unsigned port);
    frame_t frame;
    frame.da = da;
    frame.ip_dst = '0;
    frame.udp_dport = '0;
    frame.ptp_byte = '0;
    frame.err = 0;
    frame.sa = rand_unicast_mac();
    frame.sa[47:44] = 4'hA;
    frame.is_tagged = (vid != port_vid[port]) || rand_below(2) == 1;
    frame.tag_vid = vid;
    frame.kind = K_RAW;
    frame.ihl = 5;
    frame.raw_ethertype = 16'h88B5;
    frame.len = 64 + rand_below(64);
    return frame;
  endfunction

  function automatic frame_t mc_frame(logic [31:0] group, logic [11:0] vid, int unsigned port);
    frame_t frame;
    frame = base_frame({24'h01005E, 1'b0, group[22:0]}, vid, port);
    frame.kind = K_UDP;
    frame.ip_dst = group;
    frame.udp_dport = 16'd5000 + 16'(rand_below(100));
    return frame;
  endfunction

  // Random frame of any kind for the forwarding checks
  logic [59:0] uc_keys[$];
  logic [43:0] mc_keys[$];
  logic [11:0] mixed_vids[5] = '{12'd0, 12'd1, 12'd10, 12'd20, 12'd30};

  function automatic frame_t mixed_frame(int unsigned port);
    frame_t frame;
    logic [11:0] vid;
    int unsigned choice;
    vid = mixed_vids[rand_below(5)];
    frame = base_frame(rand_unicast_mac(), vid, port);
    frame.is_tagged = (vid != 0) ? (vid != port_vid[port] || rand_below(2) == 1) : 1;
    choice = rand_below(11);
    case (choice)
      0: begin
        logic [59:0] key;
        key = uc_keys[rand_below(uc_keys.size())];
        frame.da = key[47:0];
        frame.tag_vid = key[59:48];
        frame.is_tagged = (frame.tag_vid != port_vid[port]) || rand_below(2) == 1;
      end
      1: begin
        frame.da = '1;
      end
      2, 3: begin
        logic [43:0] key;
        key = mc_keys[rand_below(mc_keys.size())];
        frame = mc_frame(key[31:0], key[43:32], port);
        frame.is_tagged = (key[43:32] != port_vid[port]) || rand_below(2) == 1;
        if (rand_below(4) == 0) frame.ip_dst[31:23] = 9'(rand32());
      end
      4: begin
        frame = mc_frame({4'hE, 28'(rand32())}, vid, port);
        frame.is_tagged = (vid != port_vid[port]) || rand_below(2) == 1;
        if (vid == 0) frame.is_tagged = 1;
      end
      5: begin
        logic [31:0] group;
        group = (rand_below(2) == 0) ? 32'hE000_0016 : mc_keys[rand_below(mc_keys.size())][31:0];
        frame = mc_frame(group, vid, port);
        frame.is_tagged = (vid != port_vid[port]) || (vid == 0) || rand_below(2) == 1;
        frame.kind = K_IGMP;
      end
      6, 7: begin
        frame = mc_frame((rand_below(2) == 0) ? 32'hE000_0181 : 32'hE000_006B, vid, port);
        frame.is_tagged = (vid != port_vid[port]) || (vid == 0) || rand_below(2) == 1;
        frame.udp_dport = (rand_below(4) == 0) ? 16'd320 : 16'd319;
        frame.ptp_byte = 8'(rand_below(16));
        frame.ihl = 5 + rand_below(2);
      end
      8: begin
        frame.da = 48'h011B_1900_0000;
        frame.kind = K_PTP_ETH;
        frame.ptp_byte = 8'(rand_below(16));
      end
      9: begin
        frame.da = 48'h0180_C200_000E;
      end
      default: begin
        frame.kind   = K_IP_OTHER;
        frame.ip_dst = rand32();
      end
    endcase
    return frame;
  endfunction

  // Tests
  task automatic test_init();
    tg_tbl_rsp_t rsp;
    int unsigned waited;
    waited = 0;
    while (!init_done) begin
      if (!lookup_ctrl_busy) fail("command not busy during init");
      // A command during init is ignored
      if (waited == 100) begin
        @(negedge clk);
        ctrl_lookup_cmd = '0;
        ctrl_lookup_cmd.valid = 1'b1;
        ctrl_lookup_cmd.op = TBL_OP_NOP;
        @(negedge clk);
        ctrl_lookup_cmd.valid = 1'b0;
      end
      if (lookup_ctrl_rsp.done) fail("response during init");
      @(posedge clk);
      waited++;
    end
    repeat (20) begin
      @(posedge clk);
      if (lookup_ctrl_rsp.done) fail("response to a command given during init");
    end
    if (lookup_ctrl_busy) fail("busy after init");
    tbl_cmd(TBL_OP_VLAN_READ, TBL_VLAN, 12'd1, '0, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_OK || rsp.map != ALL_PORTS || rsp.untag_map != ALL_PORTS) begin
      fail($sformatf(
           "VLAN 1 after init: status %0d map %h untag %h", rsp.status, rsp.map, rsp.untag_map));
    end
    tbl_cmd(TBL_OP_VLAN_READ, TBL_VLAN, 12'd2, '0, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_OK || rsp.map != '0 || rsp.valid_entry) fail("VLAN 2 not empty");
    tbl_cmd(TBL_OP_LOOKUP, TBL_UC, 12'd1, 48'h0000_0000_0001, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_NOT_FOUND) fail("unicast table not empty after init");
    tbl_cmd(TBL_OP_READ_INDEX, TBL_MC, 12'd0, '0, '0, '0, 0, 0, 700, rsp);
    if (rsp.status != TBL_EMPTY) fail("multicast slot not empty after init");
    tbl_cmd(TBL_OP_INSERT, TBL_UC, 12'd1, 48'h0100_0000_0001, '0, '0, 1, 0, 0, rsp);
    if (rsp.status != TBL_BAD_ARG) fail("group MAC accepted into the unicast table");
    tbl_cmd(TBL_OP_INSERT, TBL_MC, 12'd1, 48'h0000_0A00_0001, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_BAD_ARG) fail("non-multicast group accepted");
    tbl_cmd(TBL_OP_READ_INDEX, TBL_UC, 12'd0, '0, '0, '0, 0, 0, 16000, rsp);
    if (rsp.status != TBL_BAD_ARG) fail("index out of range accepted");
    close_test("init");
  endtask

  task automatic test_forwarding();
    tg_tbl_status_e status;
    tg_tbl_rsp_t rsp;
    logic [NUM_XPORTS-1:0] members10;

    // VLANs: 1 default, 10 and 20 partial, 30 empty
    members10 = ALL_PORTS;
    for (int unsigned port = 0; port < NUM_PORTS; port += 3) members10[port] = 1'b0;
    vlan_write(12'd10, members10, NUM_XPORTS'(rand32()));
    vlan_write(12'd20, CPU_BIT | NUM_XPORTS'(32'h3C), NUM_XPORTS'(32'h0C));
    for (int unsigned port = 0; port < NUM_PORTS; port += 4) port_vid[port] = 12'd10;
    for (int unsigned port = 0; port < NUM_PORTS; port++) port_cfg[port].port_vid = port_vid[port];

    // A few entries, one of them towards the CPU and an aliased group pair
    for (int unsigned index = 0; index < 24; index++) begin
      logic [11:0] vid;
      logic [47:0] mac;
      int unsigned port;
      vid  = mixed_vids[1+rand_below(3)];
      mac  = rand_unicast_mac();
      port = (index == 0) ? CPU_PORT : rand_below(NUM_XPORTS);
      uc_insert(vid, mac, port, 1'(rand_below(2)), status);
      if (status != TBL_OK) fail("insert failed");
      uc_keys.push_back({vid, mac});
    end
    for (int unsigned index = 0; index < 16; index++) begin
      logic [11:0] vid;
      logic [31:0] group;
      vid   = mixed_vids[1+rand_below(2)];
      group = {4'hE, 28'(rand32())};
      mc_insert(vid, group, NUM_XPORTS'({rand32(), rand32()}), status);
      if (status != TBL_OK) fail("group insert failed");
      mc_keys.push_back({vid, group});
    end
    mc_insert(12'd1, 32'hE101_0203, NUM_XPORTS'(32'h0000_00F0), status);
    mc_insert(12'd1, 32'hE901_0203, CPU_BIT | NUM_XPORTS'(32'h0000_0F00), status);
    mc_insert(12'd1, 32'hE000_006B, NUM_XPORTS'(32'h0F0F_0000), status);
    mc_keys.push_back({12'd1, 32'hE101_0203});
    mc_keys.push_back({12'd1, 32'hE901_0203});
    mc_keys.push_back({12'd1, 32'hE000_006B});

    // The insert of an existing group replaces its map
    mc_insert(12'd1, 32'hE000_006B, NUM_XPORTS'(32'h0F0F_00F0), status);
    if (status != TBL_EXISTS) fail("second insert of a group not reported as existing");
    tbl_cmd(TBL_OP_LOOKUP, TBL_MC, 12'd1, 48'hE000_006B, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_OK || rsp.map != NUM_XPORTS'(32'h0F0F_00F0)) fail("group not replaced");
    tbl_cmd(TBL_OP_READ_INDEX, TBL_MC, 12'd0, '0, '0, '0, 0, 0, int'(rsp.index), rsp);
    if (rsp.status != TBL_OK || rsp.key[31:0] != 32'hE000_006B) fail("read by index mismatch");

    // Batches of random frames under random forwarding settings
    model_checks_early = 1;
    for (int unsigned batch = 0; batch < 12; batch++) begin
      global_cfg.uc_miss_flood = 1'(rand_below(2));
      global_cfg.uc_miss_cpu = 1'(rand_below(2));
      global_cfg.mc_miss_flood = 1'(rand_below(2));
      global_cfg.mc_miss_cpu = 1'(rand_below(2));
      global_cfg.bcast_cpu = 1'(rand_below(2));
      global_cfg.igmp_trap = 1'(rand_below(2));
      global_cfg.ptp_mode = tg_ptp_mode_e'(rand_below(3));
      for (int unsigned count = 0; count < 400; count++) begin
        int unsigned port;
        port = rand_below(NUM_PORTS);
        tx_q[port].push_back(mixed_frame(port));
      end
      wait_idle();
    end

    // Directed: IGMP to an installed group goes to the CPU alone
    global_cfg.igmp_trap = 1'b1;
    global_cfg.ptp_mode  = PTP_REDIRECT;
    begin
      frame_t frame;
      frame = mc_frame(32'hE101_0203, 12'd1, 1);
      frame.kind = K_IGMP;
      frame.is_tagged = 1;
      tx_q[1].push_back(frame);
      frame = mc_frame(32'hE000_006B, 12'd1, 3);
      frame.udp_dport = 16'd319;
      frame.ptp_byte = 8'h00;
      frame.is_tagged = 1;
      tx_q[3].push_back(frame);
      wait_idle();
    end
    global_cfg.uc_miss_flood = 1'b1;
    global_cfg.uc_miss_cpu = 1'b0;
    global_cfg.mc_miss_flood = 1'b1;
    global_cfg.mc_miss_cpu = 1'b0;
    global_cfg.bcast_cpu = 1'b0;
    global_cfg.ptp_mode = PTP_FORWARD;
    $display("  forwarding: %0d frames, %0d early results, %0d pair waits", frames_checked,
             early_checked, pair_waits);
    close_test("forwarding");
  endtask

  // Fill one table while frames to installed keys run on every port
  task automatic test_uc_fill();
    tg_tbl_status_e status;
    logic [59:0] installed[$];
    int unsigned walk_writes;
    int unsigned fill_frames;
    bit done;
    done = 0;
    walk_writes = 0;
    fill_frames = frames_checked;
    model_checks_early = 1;
    for (int unsigned vid = 2; vid < 2 + FILL_VIDS; vid++) begin
      vlan_write(12'(vid), ALL_PORTS, '0);
    end
    fork
      begin
        for (int unsigned index = 0; index < UC_FILL - 24; index++) begin
          logic [11:0] vid;
          logic [47:0] mac;
          do begin
            vid = 12'(2 + rand_below(FILL_VIDS));
            mac = rand_unicast_mac();
          end while (uc_model.exists(
              {vid, mac}
          ));
          uc_insert(vid, mac, rand_below(NUM_XPORTS), 1'(rand_below(2)), status);
          if (status != TBL_OK) fail($sformatf("unicast insert %0d: status %0d", index, status));
          else installed.push_back({vid, mac});
        end
        done = 1;
      end
      begin
        while (!done) begin
          @(negedge clk);
          if (installed.size() == 0) continue;
          for (int unsigned port = 0; port < NUM_PORTS; port++) begin
            if (tx_q[port].size() == 0) begin
              logic [59:0] key;
              key = installed[rand_below(installed.size())];
              tx_q[port].push_back(base_frame(key[47:0], key[59:48], port));
            end
          end
        end
      end
      begin
        while (!done) begin
          @(posedge clk);
          if (u_dut.u_engine.u_walk.state_q == 3'd3) walk_writes++;
        end
      end
    join
    wait_idle();
    foreach (installed[index]) begin
      int unsigned port;
      port = index % NUM_PORTS;
      tx_q[port].push_back(base_frame(installed[index][47:0], installed[index][59:48], port));
    end
    foreach (installed[index]) uc_keys.push_back(installed[index]);
    wait_idle();
    $display("  unicast fill: %0d entries in the model, %0d frames checked, %0d cuckoo row writes",
             uc_model.size(), frames_checked - fill_frames, walk_writes);
    close_test("uc_fill");
  endtask

  task automatic test_mc_fill();
    tg_tbl_status_e status;
    logic [43:0] installed[$];
    int unsigned fill_frames;
    bit done;
    done = 0;
    fill_frames = frames_checked;
    fork
      begin
        for (int unsigned index = 0; index < MC_FILL - 19; index++) begin
          logic [11:0] vid;
          logic [31:0] group;
          do begin
            vid   = 12'(2 + rand_below(FILL_VIDS));
            group = {4'hE, 28'(rand32())};
          end while (mc_model.exists(
              {vid, group}
          ));
          mc_insert(vid, group, NUM_XPORTS'({rand32(), rand32()}), status);
          if (status != TBL_OK) fail($sformatf("group insert %0d: status %0d", index, status));
          else installed.push_back({vid, group});
        end
        done = 1;
      end
      begin
        // Only the final decision is checked here: an alias inserted
        // during the frame may or may not be in its early union
        model_checks_early = 0;
        while (!done) begin
          @(negedge clk);
          if (installed.size() == 0) continue;
          for (int unsigned port = 0; port < NUM_PORTS; port++) begin
            if (tx_q[port].size() == 0) begin
              logic [43:0] key;
              key = installed[rand_below(installed.size())];
              tx_q[port].push_back(mc_frame(key[31:0], key[43:32], port));
            end
          end
        end
      end
    join
    wait_idle();
    model_checks_early = 1;
    foreach (installed[index]) begin
      int unsigned port;
      port = index % NUM_PORTS;
      tx_q[port].push_back(mc_frame(installed[index][31:0], installed[index][43:32], port));
    end
    foreach (installed[index]) mc_keys.push_back(installed[index]);
    wait_idle();
    $display("  multicast fill: %0d groups in the model, %0d frames checked", mc_model.size(),
             frames_checked - fill_frames);
    close_test("mc_fill");
  endtask

  // Past the capacity an insert ends in TBL_FULL and loses nothing
  task automatic test_mc_full();
    tg_tbl_status_e status;
    tg_tbl_rsp_t rsp;
    logic [43:0] extras[$];
    logic [43:0] refused;
    bit full_seen;
    full_seen = 0;
    refused   = '0;
    for (int unsigned attempt = 0; attempt < 2000 && !full_seen; attempt++) begin
      logic [11:0] vid;
      logic [31:0] group;
      do begin
        vid   = 12'(2 + rand_below(FILL_VIDS));
        group = {4'hE, 28'(rand32())};
      end while (mc_model.exists(
          {vid, group}
      ));
      mc_insert(vid, group, NUM_XPORTS'({rand32(), rand32()}), status);
      if (status == TBL_FULL) begin
        full_seen = 1;
        refused   = {vid, group};
      end else if (status == TBL_OK) begin
        extras.push_back({vid, group});
      end else begin
        fail($sformatf("insert past the fill: status %0d", status));
      end
    end
    if (!full_seen) fail("no TBL_FULL within 2,000 inserts past the fill");
    if (mc_model.size() > WAYS * MC_BUCKETS * BUCKET_ENTRIES + STASH_ENTRIES) begin
      fail("more groups than slots");
    end
    tbl_cmd(TBL_OP_LOOKUP, TBL_MC, refused[43:32], {16'h0, refused[31:0]}, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_NOT_FOUND) fail("refused group found");
    foreach (mc_keys[index]) begin
      int unsigned port;
      port = index % NUM_PORTS;
      tx_q[port].push_back(mc_frame(mc_keys[index][31:0], mc_keys[index][43:32], port));
    end
    foreach (extras[index]) begin
      int unsigned port;
      port = index % NUM_PORTS;
      tx_q[port].push_back(mc_frame(extras[index][31:0], extras[index][43:32], port));
    end
    begin
      int unsigned port;
      port = 1;
      tx_q[port].push_back(mc_frame(refused[31:0], refused[43:32], port));
    end
    wait_idle();
    $display("  multicast full after %0d groups", mc_model.size());
    foreach (extras[index]) begin
      tbl_cmd(TBL_OP_DELETE, TBL_MC, extras[index][43:32], {16'h0, extras[index][31:0]}, '0, '0, 0,
              0, 0, rsp);
      if (rsp.status != TBL_OK) fail("delete of an extra group failed");
      mc_model.delete(extras[index]);
    end
    close_test("mc_full");
  endtask

  task automatic test_delete_reinsert();
    tg_tbl_rsp_t rsp;
    tg_tbl_status_e status;
    logic [59:0] removed[$];
    logic [43:0] removed_groups[$];
    uc_value_t values[$];
    logic [NUM_XPORTS-1:0] maps[$];

    for (int unsigned index = 0; index < 2048; index++) begin
      logic [59:0] key;
      key = uc_keys[rand_below(uc_keys.size())];
      if (!uc_model.exists(key)) continue;
      tbl_cmd(TBL_OP_DELETE, TBL_UC, key[59:48], key[47:0], '0, '0, 0, 0, 0, rsp);
      if (rsp.status != TBL_OK) fail("delete failed");
      removed.push_back(key);
      values.push_back(uc_model[key]);
      uc_model.delete(key);
    end
    for (int unsigned index = 0; index < 1024; index++) begin
      logic [43:0] key;
      key = mc_keys[rand_below(mc_keys.size())];
      if (!mc_model.exists(key)) continue;
      tbl_cmd(TBL_OP_DELETE, TBL_MC, key[43:32], {16'h0, key[31:0]}, '0, '0, 0, 0, 0, rsp);
      if (rsp.status != TBL_OK) fail("group delete failed");
      removed_groups.push_back(key);
      maps.push_back(mc_model[key]);
      mc_model.delete(key);
    end
    foreach (removed[index]) begin
      tbl_cmd(TBL_OP_LOOKUP, TBL_UC, removed[index][59:48], removed[index][47:0], '0, '0, 0, 0, 0,
              rsp);
      if (rsp.status != TBL_NOT_FOUND) fail("deleted entry still found");
      tbl_cmd(TBL_OP_DELETE, TBL_UC, removed[index][59:48], removed[index][47:0], '0, '0, 0, 0, 0,
              rsp);
      if (rsp.status != TBL_NOT_FOUND) fail("second delete not refused");
      if (index >= 200) break;
    end
    foreach (uc_keys[index]) begin
      int unsigned port;
      if (index >= 6000) break;
      port = index % NUM_PORTS;
      tx_q[port].push_back(base_frame(uc_keys[index][47:0], uc_keys[index][59:48], port));
    end
    foreach (removed_groups[index]) begin
      int unsigned port;
      port = index % NUM_PORTS;
      tx_q[port].push_back(mc_frame(removed_groups[index][31:0], removed_groups[index][43:32], port
                           ));
    end
    wait_idle();

    foreach (removed[index]) begin
      uc_insert(removed[index][59:48], removed[index][47:0], values[index].port,
                values[index].is_static, status);
      if (status != TBL_OK) fail($sformatf("reinsert failed: %0d", status));
    end
    foreach (removed_groups[index]) begin
      mc_insert(removed_groups[index][43:32], removed_groups[index][31:0], maps[index], status);
      if (status != TBL_OK) fail("group reinsert failed");
    end
    foreach (removed[index]) begin
      int unsigned port;
      port = index % NUM_PORTS;
      tx_q[port].push_back(base_frame(removed[index][47:0], removed[index][59:48], port));
      tbl_cmd(TBL_OP_LOOKUP, TBL_UC, removed[index][59:48], removed[index][47:0], '0, '0, 0, 0, 0,
              rsp);
      if (rsp.status != TBL_OK || rsp.port != PORT_W'(values[index].port) ||
          rsp.is_static != values[index].is_static) begin
        fail("reinserted entry differs");
      end
    end
    foreach (removed_groups[index]) begin
      int unsigned port;
      port = index % NUM_PORTS;
      tx_q[port].push_back(mc_frame(removed_groups[index][31:0], removed_groups[index][43:32], port
                           ));
    end
    wait_idle();
    $display("  deleted and reinserted %0d entries and %0d groups", removed.size(),
             removed_groups.size());
    close_test("delete_reinsert");
  endtask

  // Learn requests must wait for a good end of frame
  logic [47:0] learned_macs[$];
  int unsigned learned_ports[$];

  function automatic bit event_seen(tg_event_e kind, logic [47:0] mac, int unsigned port,
                                    int unsigned old_port);
    foreach (event_log[index]) begin
      if (event_log[index].kind == kind && event_log[index].mac == mac &&
          event_log[index].port == PORT_W'(port) &&
          (kind != EVT_MOVED || event_log[index].old_port == PORT_W'(old_port))) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic test_learning();
    tg_tbl_rsp_t rsp;
    logic [47:0] bad_macs[$];
    int unsigned dynamic_before;

    // Flush dynamic entries first, so learning has room
    tbl_cmd(TBL_OP_FLUSH_DYNAMIC, TBL_UC, '0, '0, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_OK) fail("flush refused");
    dynamic_before = 0;
    foreach (uc_model[key]) begin
      if (!uc_model[key].is_static) begin
        dynamic_before++;
        uc_model.delete(key);
      end
    end
    for (int unsigned index = 0; index < 300; index++) begin
      logic [59:0] key;
      key = uc_keys[rand_below(uc_keys.size())];
      tbl_cmd(TBL_OP_LOOKUP, TBL_UC, key[59:48], key[47:0], '0, '0, 0, 0, 0, rsp);
      if (uc_model.exists(key) != (rsp.status == TBL_OK)) fail("flush result differs");
    end

    for (int unsigned port = 0; port < NUM_PORTS; port++) port_cfg[port].learn_en = 1'b1;
    event_log.delete();
    model_checks_early = 1;

    // Good frames learn, bad ones do not
    for (int unsigned index = 0; index < 64; index++) begin
      int unsigned port;
      frame_t frame;
      do port = rand_below(NUM_PORTS); while (!vlan_member[port_vid[port]][port]);
      frame = base_frame(48'hFFFF_FFFF_FFFF, port_vid[port], port);
      frame.is_tagged = 0;
      frame.err = (index % 4 == 3);
      if (frame.err) begin
        bad_macs.push_back(frame.sa);
      end else begin
        learned_macs.push_back(frame.sa);
        learned_ports.push_back(port);
      end
      tx_q[port].push_back(frame);
      repeat (20) @(posedge clk);
    end
    wait_idle();
    repeat (200) @(posedge clk);
    foreach (learned_macs[index]) begin
      logic [11:0] vid;
      vid = port_vid[learned_ports[index]];
      tbl_cmd(TBL_OP_LOOKUP, TBL_UC, vid, learned_macs[index], '0, '0, 0, 0, 0, rsp);
      if (rsp.status != TBL_OK || rsp.port != PORT_W'(learned_ports[index]) || rsp.is_static ||
          !rsp.hit) begin
        fail($sformatf(
             "address %h not learned on port %0d", learned_macs[index], learned_ports[index]));
      end
      if (!event_seen(EVT_LEARNED, learned_macs[index], learned_ports[index], 0)) begin
        fail("no learned event");
      end
      uc_model[{vid, learned_macs[index]}] = '{port: learned_ports[index], is_static: 0};
    end
    foreach (bad_macs[index]) begin
      foreach (mixed_vids[vid_index]) begin
        tbl_cmd(TBL_OP_LOOKUP, TBL_UC, mixed_vids[vid_index], bad_macs[index], '0, '0, 0, 0, 0,
                rsp);
        if (rsp.status != TBL_NOT_FOUND) fail("address of a bad frame learned");
      end
    end
    if (event_log.size() != learned_macs.size()) begin
      fail($sformatf("%0d events for %0d learned addresses", event_log.size(), learned_macs.size()
           ));
    end

    // A move to another port, then frames to the moved address
    begin
      frame_t frame;
      int unsigned old_port;
      int unsigned new_port;
      logic [11:0] vid;
      int unsigned move_index;
      // Moved within VLAN 1, which every port joins
      move_index = 0;
      while (port_vid[learned_ports[move_index]] != 12'd1) move_index++;
      old_port = learned_ports[move_index];
      vid = port_vid[old_port];
      new_port = old_port;
      do begin
        new_port = (new_port + 1) % NUM_PORTS;
      end while (port_vid[new_port] != vid || !vlan_member[vid][new_port]);
      frame = base_frame(48'hFFFF_FFFF_FFFF, vid, new_port);
      frame.sa = learned_macs[move_index];
      frame.is_tagged = 0;
      tx_q[new_port].push_back(frame);
      wait_idle();
      repeat (100) @(posedge clk);
      if (!event_seen(EVT_MOVED, learned_macs[move_index], new_port, old_port)) begin
        fail($sformatf(
             "no move event for %h from port %0d to %0d",
             learned_macs[move_index],
             old_port,
             new_port
             ));
        foreach (event_log[index]) begin
          $display("  event %0d: kind %0d mac %h port %0d old %0d", index, event_log[index].kind,
                   event_log[index].mac, event_log[index].port, event_log[index].old_port);
        end
      end
      uc_model[{vid, learned_macs[move_index]}] = '{port: new_port, is_static: 0};
      learned_ports[move_index] = new_port;
      // Learning is off on the sender, so its random SA stays unknown
      frame = base_frame(learned_macs[move_index], vid, old_port);
      port_cfg[old_port].learn_en = 1'b0;
      tx_q[old_port].push_back(frame);
      wait_idle();
      port_cfg[old_port].learn_en = 1'b1;
    end

    // A static address never moves
    begin
      logic [59:0] key;
      frame_t frame;
      int unsigned port;
      key = '0;
      foreach (uc_model[candidate]) begin
        if (uc_model[candidate].is_static && candidate[59:48] == 12'd2) begin
          key = candidate;
          break;
        end
      end
      port = (uc_model[key].port + 1) % NUM_PORTS;
      frame = base_frame(48'hFFFF_FFFF_FFFF, 12'd2, port);
      frame.sa = key[47:0];
      event_log.delete();
      tx_q[port].push_back(frame);
      wait_idle();
      repeat (100) @(posedge clk);
      if (event_log.size() != 0) begin
        fail($sformatf(
             "static address moved: event %0d mac %h port %0d old %0d (key %h port %0d)",
             event_log[0].kind,
             event_log[0].mac,
             event_log[0].port,
             event_log[0].old_port,
             key,
             uc_model[key].port
             ));
      end
      tbl_cmd(TBL_OP_LOOKUP, TBL_UC, key[59:48], key[47:0], '0, '0, 0, 0, 0, rsp);
      if (rsp.port != PORT_W'(uc_model[key].port)) fail("static entry changed");
    end
    $display("  learning: %0d learned, %0d bad frames not learned, %0d flushed",
             learned_macs.size(), bad_macs.size(), dynamic_before);
    close_test("learning");
  endtask

  task automatic test_aging();
    tg_tbl_rsp_t rsp;
    logic [47:0] kept;
    int unsigned kept_port;
    logic [11:0] kept_vid;
    longint start;

    kept = learned_macs[1];
    kept_port = learned_ports[1];
    kept_vid = port_vid[kept_port];
    event_log.delete();
    global_cfg.aging_period = 32'd1;
    start = cycle_q;

    // One address keeps sending; every other learned address must age out
    while (cycle_q < start + 3 * 65536 + 20000) begin
      frame_t frame;
      frame = base_frame(48'hFFFF_FFFF_FFFF, kept_vid, kept_port);
      frame.sa = kept;
      frame.is_tagged = 0;
      tx_q[kept_port].push_back(frame);
      repeat (4000) @(posedge clk);
    end
    wait_idle();
    global_cfg.aging_period = 32'd0;
    tbl_cmd(TBL_OP_LOOKUP, TBL_UC, kept_vid, kept, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_OK) fail("refreshed address aged out");
    foreach (learned_macs[index]) begin
      logic [11:0] vid;
      if (index == 1) continue;
      vid = port_vid[learned_ports[index]];
      tbl_cmd(TBL_OP_LOOKUP, TBL_UC, vid, learned_macs[index], '0, '0, 0, 0, 0, rsp);
      if (rsp.status != TBL_NOT_FOUND)
        fail($sformatf("address %h did not age", learned_macs[index]));
      if (!event_seen(EVT_AGED, learned_macs[index], learned_ports[index], 0)) begin
        fail("no aged event");
      end
      uc_model.delete({vid, learned_macs[index]});
    end
    if (event_log.size() != learned_macs.size() - 1) begin
      fail($sformatf("%0d aged events for %0d addresses", event_log.size(), learned_macs.size() - 1
           ));
    end
    for (int unsigned index = 0; index < 200; index++) begin
      logic [59:0] key;
      key = uc_keys[rand_below(uc_keys.size())];
      tbl_cmd(TBL_OP_LOOKUP, TBL_UC, key[59:48], key[47:0], '0, '0, 0, 0, 0, rsp);
      if (uc_model.exists(key) != (rsp.status == TBL_OK)) fail("static entry aged");
    end
    close_test("aging");
  endtask

  // Aging must only be delayed by a long command. AGING_PERIOD 1 ticks every
  // 16 cycles, and aging has been off since reset, so the sweep starts at slot
  // 0. A flush started at slot 100 keeps the engine busy for several hundred
  // ticks, of which 15 are kept, so the sweep must go on from slot 115. An
  // entry inserted after the flush at slot s is then deleted at its second
  // visit, a pass plus (s - 115) x 16 cycles after the flush ends. At one
  // moment the entries of slots 300 to 600 must be gone and those of slots
  // 850 to 1,200, visited only once, must remain.
  task automatic test_aging_busy();
    localparam longint PASS_CYCLES = 65536;
    localparam longint TICK_CYCLES = 16;
    localparam longint STASH_INDEX = 2 * 1280 * 4;
    localparam longint STASH_SLOT = 2 * 1280;
    localparam longint FLUSH_SLOT = 100;
    localparam longint RESUME_SLOT = FLUSH_SLOT + 15;
    localparam longint GONE_FIRST = 300;
    localparam longint GONE_LAST = 600;
    localparam longint KEPT_FIRST = 850;
    localparam longint KEPT_LAST = 1200;
    localparam longint MARGIN_SLOTS = 50;
    localparam int unsigned ENTRIES = 160;
    tg_tbl_rsp_t rsp;
    longint start;
    longint flush_done;
    longint check_at;
    logic [47:0] macs[$];
    longint slots[$];
    longint index_found;
    longint inserted[$];
    int unsigned gone_count;
    int unsigned kept_count;

    @(negedge clk);
    global_cfg.aging_period = 32'd1;
    start = cycle_q;
    while (cycle_q < start + FLUSH_SLOT * TICK_CYCLES) @(posedge clk);
    tbl_cmd(TBL_OP_FLUSH_DYNAMIC, TBL_UC, '0, '0, '0, '0, 0, 0, 0, rsp);
    flush_done = cycle_q;
    if (rsp.status != TBL_OK) fail("flush refused");
    if (flush_done - start < (RESUME_SLOT + 100) * TICK_CYCLES) begin
      fail($sformatf("flush took %0d cycles, too few to drop ticks", flush_done - start));
    end

    // Keys from a fixed sequence, which leaves the random stream of the
    // later tests as it was
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      logic [47:0] mac;
      mac = {16'h02A6, 32'(index * 32'h9E37_79B1)};
      tbl_cmd(TBL_OP_INSERT, TBL_UC, 12'd1, mac, '0, '0, index % NUM_PORTS, 0, 0, rsp);
      if (rsp.status != TBL_OK) fail($sformatf("insert of %h: %s", mac, rsp.status.name()));
      macs.push_back(mac);
      index_found = longint'(rsp.index);
      slots.push_back(
          (index_found >= STASH_INDEX) ? STASH_SLOT + index_found - STASH_INDEX : index_found / 4);
      inserted.push_back(cycle_q);
    end

    // Entries visited once first, as the lookups take time
    check_at = flush_done + PASS_CYCLES + (GONE_LAST + MARGIN_SLOTS - RESUME_SLOT) * TICK_CYCLES;
    while (cycle_q < check_at) @(posedge clk);
    gone_count = 0;
    kept_count = 0;
    foreach (macs[index]) begin
      if (slots[index] >= KEPT_FIRST && slots[index] <= KEPT_LAST) begin
        tbl_cmd(TBL_OP_LOOKUP, TBL_UC, 12'd1, macs[index], '0, '0, 0, 0, 0, rsp);
        if (rsp.status != TBL_OK) begin
          fail($sformatf("entry of slot %0d aged after one visit", slots[index]));
        end
        kept_count++;
      end
    end
    foreach (macs[index]) begin
      longint first_visit;
      first_visit = flush_done + (slots[index] - RESUME_SLOT) * TICK_CYCLES;
      if (slots[index] >= GONE_FIRST && slots[index] <= GONE_LAST &&
          inserted[index] + MARGIN_SLOTS * TICK_CYCLES < first_visit) begin
        tbl_cmd(TBL_OP_LOOKUP, TBL_UC, 12'd1, macs[index], '0, '0, 0, 0, 0, rsp);
        if (rsp.status != TBL_NOT_FOUND) begin
          fail($sformatf("entry of slot %0d not aged after two visits", slots[index]));
        end
        gone_count++;
      end
    end
    $display("  aging behind a flush: %0d entries checked gone, %0d kept", gone_count, kept_count);
    if (gone_count < 4 || kept_count < 4) fail("too few entries in the checked slots");

    global_cfg.aging_period = 32'd0;
    tbl_cmd(TBL_OP_FLUSH_DYNAMIC, TBL_UC, '0, '0, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_OK) fail("flush refused");
    close_test("aging behind a flush");
  endtask

  // An idle address must still age out while every other port keeps the
  // learn queue full of new addresses
  task automatic test_aging_under_learning();
    tg_tbl_rsp_t rsp;
    logic [47:0] idle_mac;
    logic [11:0] idle_vid;
    longint start;
    frame_t frame;
    int unsigned drops_before;
    int unsigned idle_port;

    idle_port = 0;
    while (!vlan_member[port_vid[idle_port]][idle_port]) idle_port++;
    frame = base_frame(48'hFFFF_FFFF_FFFF, port_vid[idle_port], idle_port);
    frame.is_tagged = 0;
    idle_mac = frame.sa;
    idle_vid = port_vid[idle_port];
    tx_q[idle_port].push_back(frame);
    wait_idle();
    repeat (200) @(posedge clk);
    tbl_cmd(TBL_OP_LOOKUP, TBL_UC, idle_vid, idle_mac, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_OK)
      fail($sformatf("idle address not learned on port %0d: %s", idle_port, rsp.status.name()));

    event_log.delete();
    drops_before = learn_drops;
    global_cfg.aging_period = 32'd1;
    start = cycle_q;
    while (cycle_q < start + 3 * 65536 + 20000) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (port != idle_port && tx_q[port].size() < 2 && vlan_member[port_vid[port]][port]) begin
          frame = base_frame(48'hFFFF_FFFF_FFFF, port_vid[port], port);
          frame.is_tagged = 0;
          frame.len = 64;
          tx_q[port].push_back(frame);
        end
      end
      @(posedge clk);
    end
    wait_idle();
    global_cfg.aging_period = 32'd0;
    repeat (200) @(posedge clk);

    tbl_cmd(TBL_OP_LOOKUP, TBL_UC, idle_vid, idle_mac, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_NOT_FOUND) fail("idle address kept while learning was busy");
    if (!event_seen(EVT_AGED, idle_mac, idle_port, 0)) fail("no aged event for the idle address");
    if (learn_drops == drops_before) fail("learn queue never overflowed, so the load was light");

    tbl_cmd(TBL_OP_FLUSH_DYNAMIC, TBL_UC, '0, '0, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_OK) fail("flush refused");
    foreach (uc_model[key]) begin
      if (!uc_model[key].is_static) uc_model.delete(key);
    end
    close_test("aging under learning");
  endtask

  // Way-0 bucket of a unicast key. It only picks keys that collide, and no
  // expected value comes from it
  function automatic int unsigned uc_bucket0(logic [11:0] vid, logic [47:0] mac);
    logic [15:0] crc;
    logic [59:0] key;
    key = {vid, mac};
    crc = tg_lookup_pkg::HASH_SEED_WAY0;
    for (int index = 59; index >= 0; index--) begin
      if (crc[15] ^ key[index]) crc = {crc[14:0], 1'b0} ^ tg_lookup_pkg::HASH_POLY_WAY0;
      else crc = {crc[14:0], 1'b0};
    end
    return (32'(crc) * UC_BUCKETS) >> 16;
  endfunction

  // Learns in flight together: new addresses that share one way-0 bucket,
  // sent back to back from every port, and one address that moves while the
  // others are still in the pipeline. Each must end up once in the table, on
  // its last port, with one learned event (and one moved event for the move).
  task automatic test_learn_hazards();
    localparam int unsigned KEYS = 12;
    tg_tbl_rsp_t rsp;
    logic [47:0] macs[$];
    int unsigned ports[$];
    int unsigned target;
    int unsigned learned_count;
    int unsigned moved_count;
    int unsigned first_port;
    int unsigned second_port;
    int unsigned drops_before;
    int unsigned sa_drops_before;
    frame_t frame;

    tbl_cmd(TBL_OP_FLUSH_DYNAMIC, TBL_UC, '0, '0, '0, '0, 0, 0, 0, rsp);
    if (rsp.status != TBL_OK) fail("flush refused");
    foreach (uc_model[key]) begin
      if (!uc_model[key].is_static) uc_model.delete(key);
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) port_cfg[port].learn_en = 1'b1;
    event_log.delete();

    target = rand_below(UC_BUCKETS);
    while (macs.size() < KEYS) begin
      logic [47:0] mac;
      mac = rand_unicast_mac();
      mac[47:44] = 4'hA;
      if (uc_bucket0(12'd1, mac) == target && !uc_model.exists({12'd1, mac})) macs.push_back(mac);
    end

    // One address from every port at once, which the learn queue's port
    // slots absorb, then the rest with the first address again from the
    // next port while the first burst is still in the pipeline
    drops_before = learn_drops;
    sa_drops_before = sa_drops;
    driver_no_gaps = 1;
    foreach (macs[index]) begin
      if (index == NUM_PORTS) repeat (20) @(posedge clk);
      frame = base_frame(48'hFFFF_FFFF_FFFF, 12'd1, index % NUM_PORTS);
      frame.sa = macs[index];
      frame.len = 64;
      tx_q[index%NUM_PORTS].push_back(frame);
      ports.push_back(index % NUM_PORTS);
    end
    first_port = ports[0];
    second_port = (first_port + NUM_PORTS - 1) % NUM_PORTS;
    frame = base_frame(48'hFFFF_FFFF_FFFF, 12'd1, second_port);
    frame.sa = macs[0];
    frame.len = 64;
    tx_q[second_port].push_back(frame);
    ports[0] = second_port;
    wait_idle();
    driver_no_gaps = 0;
    repeat (200) @(posedge clk);
    if (learn_drops != drops_before || sa_drops != sa_drops_before) begin
      fail($sformatf(
           "%0d learn and %0d SA requests lost",
           learn_drops - drops_before,
           sa_drops - sa_drops_before
           ));
    end

    foreach (macs[index]) begin
      tbl_cmd(TBL_OP_LOOKUP, TBL_UC, 12'd1, macs[index], '0, '0, 0, 0, 0, rsp);
      if (rsp.status != TBL_OK || rsp.port != PORT_W'(ports[index])) begin
        fail($sformatf(
             "address %h not on port %0d: %s port %0d",
             macs[index],
             ports[index],
             rsp.status.name(),
             rsp.port
             ));
      end
      learned_count = 0;
      moved_count   = 0;
      foreach (event_log[event_index]) begin
        if (event_log[event_index].mac == macs[index]) begin
          learned_count += (event_log[event_index].kind == EVT_LEARNED);
          moved_count += (event_log[event_index].kind == EVT_MOVED);
        end
      end
      if (learned_count != 1)
        fail($sformatf("%0d learned events for %h", learned_count, macs[index]));
      if (moved_count != (index == 0 ? 1 : 0)) begin
        fail($sformatf("%0d moved events for %h", moved_count, macs[index]));
      end
      if (index == 0 && !event_seen(EVT_MOVED, macs[0], second_port, first_port)) begin
        fail("the move names the wrong ports");
      end
    end

    // A second copy of any address would still be found after one delete
    foreach (macs[index]) begin
      tbl_cmd(TBL_OP_DELETE, TBL_UC, 12'd1, macs[index], '0, '0, 0, 0, 0, rsp);
      if (rsp.status != TBL_OK) fail($sformatf("delete of %h: %s", macs[index], rsp.status.name()));
      tbl_cmd(TBL_OP_LOOKUP, TBL_UC, 12'd1, macs[index], '0, '0, 0, 0, 0, rsp);
      if (rsp.status != TBL_NOT_FOUND) fail($sformatf("address %h held twice", macs[index]));
    end
    close_test("learn hazards");
  endtask

  // Keys that differ only in their low bits, as a vendor's MAC block or a
  // run of market-data groups does, must fill both tables to capacity
  task automatic test_structured_fill();
    tg_tbl_rsp_t rsp;
    tg_tbl_status_e status;
    int unsigned refused;

    wait_idle();
    foreach (uc_model[key]) begin
      tbl_cmd(TBL_OP_DELETE, TBL_UC, key[59:48], key[47:0], '0, '0, 0, 0, 0, rsp);
      if (rsp.status != TBL_OK) fail("unicast delete before the structured fill");
    end
    uc_model.delete();
    foreach (mc_model[key]) begin
      tbl_cmd(TBL_OP_DELETE, TBL_MC, key[43:32], {16'h0, key[31:0]}, '0, '0, 0, 0, 0, rsp);
      if (rsp.status != TBL_OK) fail("group delete before the structured fill");
    end
    mc_model.delete();

    refused = 0;
    for (int unsigned index = 0; index < UC_FILL; index++) begin
      uc_insert(12'(100 + index % 8), 48'h0016_3E00_0000 + 48'(index / 8), index % NUM_PORTS, 1,
                status);
      if (status != TBL_OK) refused++;
    end
    if (refused != 0)
      fail($sformatf("%0d of %0d sequential unicast keys refused", refused, UC_FILL));

    refused = 0;
    for (int unsigned index = 0; index < MC_FILL; index++) begin
      mc_insert(12'(100 + index % 2), 32'hEF01_0000 + 32'(index / 2), ALL_PORTS, status);
      if (status != TBL_OK) refused++;
    end
    if (refused != 0) fail($sformatf("%0d of %0d sequential groups refused", refused, MC_FILL));
    close_test("structured fill");
  endtask

  // Events that meet a full queue while the CPU side holds back are dropped
  // and counted as event drops, never as learn drops
  task automatic test_event_drop();
    int unsigned port;
    int unsigned learn_before;
    int unsigned event_before;
    frame_t frame;

    port = 0;
    while (!vlan_member[port_vid[port]][port]) port++;
    port_cfg[port].learn_en = 1'b1;
    events_held = 1;
    repeat (4) @(posedge clk);
    event_log.delete();
    learn_before = learn_drops;
    event_before = event_drops;
    for (int unsigned index = 0; index < 8; index++) begin
      frame = base_frame(48'hFFFF_FFFF_FFFF, port_vid[port], port);
      frame.is_tagged = 0;
      tx_q[port].push_back(frame);
      repeat (60) @(posedge clk);
    end
    wait_idle();
    repeat (400) @(posedge clk);
    events_held = 0;
    repeat (100) @(posedge clk);
    if (event_drops - event_before != 4) begin
      fail($sformatf(
           "%0d events dropped with the CPU side held, expected 4", event_drops - event_before));
    end
    if (event_log.size() != 4)
      fail($sformatf("%0d events delivered, expected 4", event_log.size()));
    if (learn_drops != learn_before) fail("event drops counted as learn drops");
    port_cfg[port].learn_en = 1'b0;
    close_test("event_drop");
  endtask

  // Back-to-back one-word runts on both ports of a pair leave no cycle for
  // SA lookups, which must then be dropped and counted
  task automatic test_sa_drop();
    int unsigned drops_before;
    int unsigned frames_before;
    drops_before   = sa_drops;
    frames_before  = frames_checked;
    driver_no_gaps = 1;
    for (int unsigned count = 0; count < 200; count++) begin
      for (int unsigned port = 0; port < 2; port++) begin
        frame_t frame;
        frame = base_frame(rand_unicast_mac(), port_vid[port], port);
        frame.is_tagged = 0;
        frame.len = 16;
        frame.err = 1;
        tx_q[port].push_back(frame);
      end
    end
    wait_idle();
    driver_no_gaps = 0;
    repeat (50) @(posedge clk);
    if (sa_drops == drops_before) fail("no SA lookup dropped under back-to-back runts");
    $display("  SA drops: %0d SA lookups dropped, %0d runts checked", sa_drops - drops_before,
             frames_checked - frames_before);
    close_test("sa_drop");
  endtask

  // Tagged 10G frames whose DA sits in the tag VID only, so a tag missed in
  // the first word would show in the early map, VID and untag map
  task automatic test_tagged_early();
    tg_tbl_status_e status;
    logic [NUM_XPORTS-1:0] members;
    logic [47:0] macs[$];
    int unsigned sent;
    int unsigned sent_long;
    int unsigned frames_before;
    int unsigned early_before;

    members = ALL_PORTS;
    members[1] = 1'b0;
    members[5] = 1'b0;
    vlan_write(TAGGED_VID, members, NUM_XPORTS'(32'h5555_5555));
    for (int unsigned port = 0; port < NUM_PORTS; port++) port_cfg[port].learn_en = 1'b0;

    // Entries in the tag VID only
    while (macs.size() < 16) begin
      logic [47:0] mac;
      int unsigned port;
      mac  = rand_unicast_mac();
      port = rand_below(NUM_XPORTS);
      if (uc_model.exists({TAGGED_VID, mac})) continue;
      uc_insert(TAGGED_VID, mac, port, 1'b1, status);
      if (status != TBL_OK) begin
        fail($sformatf("insert into VID %0d: status %0d", TAGGED_VID, status));
        continue;
      end
      macs.push_back(mac);
    end

    // Unicast to the entries and broadcast. The 16-byte runts end exactly at
    // the tag, the one length where the parser sees the tag in its last bytes.
    frames_before = frames_checked;
    early_before = early_checked;
    sent = 0;
    sent_long = 0;
    model_checks_early = 1;
    for (int unsigned round = 0; round < 8; round++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        frame_t frame;
        int unsigned pick;
        if (port_is_25g(port) || !members[port]) continue;
        pick = rand_below(macs.size());
        if (uc_model.exists({port_vid[port], macs[pick]})) begin
          fail("tagged test DA also installed in the port VID");
        end
        frame = base_frame(macs[pick], TAGGED_VID, port);
        if (round == 7) frame.da = '1;
        frame.is_tagged = 1;
        if (round % 4 == 3 && round != 7) begin
          frame.len = 16;
          frame.err = 1;
        end else begin
          sent_long++;
        end
        tx_q[port].push_back(frame);
        sent++;
      end
      wait_idle();
    end

    if (frames_checked - frames_before != sent) begin
      fail($sformatf(
           "%0d tagged frames sent, %0d results checked", sent, frames_checked - frames_before));
    end
    if (early_checked - early_before < sent_long) begin
      fail($sformatf(
           "%0d early results for %0d tagged 10G frames", early_checked - early_before, sent_long));
    end
    $display("  tagged early: %0d frames on 10G ports, %0d early results", sent,
             early_checked - early_before);
    close_test("tagged_early");
  endtask

  // Top
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rand_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101 + 1);
    void'(rand32());
    passed = 0;
    failed = 0;
    errors_in_test = 0;
    cycle_q = 0;
    rst_n = 1'b0;
    ctrl_lookup_cmd = '0;
    cpu_lookup_event_ready = 1'b1;
    events_held = 0;
    model_checks_early = 1;
    driver_no_gaps = 0;
    global_cfg = '0;
    global_cfg.uc_miss_flood = 1'b1;
    global_cfg.mc_miss_flood = 1'b1;
    global_cfg.igmp_trap = 1'b1;
    global_cfg.ptp_mode = PTP_FORWARD;
    global_cfg.aging_period = 32'd0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_cfg[port] = '0;
      port_cfg[port].speed = (port % 4 < 2) ? SPEED_25G : SPEED_10G;
      port_cfg[port].port_vid = 12'd1;
      port_cfg[port].mtu = 14'd1518;
      port_vid[port] = 12'd1;
      port_ctl[port] = '{enable: 1'b1, soft_reset: 1'b0};
      rx_beat_valid[port] = 1'b0;
      rx_beat[port] = '0;
    end
    for (int unsigned vid = 0; vid < VLANS; vid++) begin
      vlan_member[vid] = '0;
      vlan_untag[vid]  = '0;
    end
    vlan_member[1] = ALL_PORTS;
    vlan_untag[1]  = ALL_PORTS;
    $display("tb_lookup: seed %0d, %0d ports", seed, NUM_PORTS);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      fork
        automatic int unsigned driver_port = port;
        port_driver(driver_port);
      join_none
    end

    test_init();
    test_aging_busy();
    test_forwarding();
    test_uc_fill();
    test_mc_fill();
    test_mc_full();
    test_delete_reinsert();
    test_learning();
    test_aging();
    test_aging_under_learning();
    test_learn_hazards();
    test_sa_drop();
    test_tagged_early();
    test_structured_fill();
    test_event_drop();

    $display("  SA lookups dropped %0d, learn requests dropped %0d", sa_drops, learn_drops);
    if (pair_waits == 0) begin
      failed++;
      $display("FAIL latency: no lookup met its pair partner in the same cycle");
    end else begin
      passed++;
      $display("PASS latency: %0d frames checked at s+2, %0d at s+3", frames_checked - pair_waits,
               pair_waits);
    end
    $display("lookup: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lookup failed");
    $finish;
  end

endmodule
