// Unit testbench of the CPU port
module tb_cpu_port;
  import tg_pkg::*;
  import tg_zlib_dpi_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned INJECT_FRAMES = 160;
  localparam int unsigned RECEIVE_FRAMES = 160;
  localparam int unsigned FIFO_WORDS = 640;
  localparam int unsigned ROOM_MARGIN = 8;
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned STALL_CYCLES = 6000;
  localparam int unsigned XBAR_STAGES = 2;

  // Inject frame kinds
  localparam int KIND_GOOD = 0;
  localparam int KIND_BAD_LEN = 1;
  localparam int KIND_HEADER_LAST = 2;
  localparam int KIND_SHORT = 3;
  localparam int KIND_LONG = 4;

  logic clk;
  logic rst_n;

  tg_port_ctl_t ctl;
  tg_global_cfg_t global_cfg;
  tg_time_t time_now;
  logic [DATA_W-1:0] s_axis_tdata;
  logic [LANES-1:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [DATA_W-1:0] m_axis_tdata;
  logic [LANES-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic cpu_ibm_beat_valid;
  tg_beat_t cpu_ibm_beat;
  logic [CYCLE_W-1:0] cpu_ibm_sof_cycle;
  tg_fwd_t cpu_ibm_fwd;
  logic [PAGE_CNT_W-1:0] ibm_cpu_free_pages;
  logic init_done;
  tg_launch_t arb_egress_launch;
  tg_xout_t xbar_egress_beat;
  logic egress_room;
  logic egress_idle;
  logic [WORD_CNT_W-1:0] cpu_room_words;
  tg_event_t lookup_cpu_event;
  logic cpu_lookup_event_ready;
  tg_tx_evt_t tx_stat_evt;
  logic event_drop;
  logic inject_drop;

  tg_cpu_port dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ctl),
      .global_cfg(global_cfg),
      .time_now(time_now),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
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
      .cpu_ibm_sof_cycle(cpu_ibm_sof_cycle),
      .cpu_ibm_fwd(cpu_ibm_fwd),
      .ibm_cpu_free_pages(ibm_cpu_free_pages),
      .init_done(init_done),
      .arb_egress_launch(arb_egress_launch),
      .xbar_egress_beat(xbar_egress_beat),
      .egress_room(egress_room),
      .egress_idle(egress_idle),
      .cpu_room_words(cpu_room_words),
      .lookup_cpu_event(lookup_cpu_event),
      .cpu_lookup_event_ready(cpu_lookup_event_ready),
      .tx_stat_evt(tx_stat_evt),
      .event_drop(event_drop),
      .inject_drop(inject_drop)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle_count;
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("cpu_port: watchdog expired");
      $fatal(1);
    end
  end

  // Random numbers and results
  logic [63:0] rng_state;
  int unsigned passed;
  int unsigned failed;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rnd_range(input int unsigned low, input int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("cpu_port: FAIL at cycle %0d: %s", cycle_count, what);
    end
  endfunction

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // Frame bytes come from a hash of the frame's seed and the byte index
  function automatic logic [7:0] frame_byte(input int unsigned seed, input int unsigned index);
    logic [31:0] mix;
    mix = seed * 32'h9E37_79B1 + index * 32'h85EB_CA6B;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'hC2B2_AE35;
    mix = mix ^ (mix >> 13);
    return mix[7:0];
  endfunction

  function automatic int unsigned fcs_of(input int unsigned seed, input int unsigned len);
    tg_zlib_buffer_t buffer;
    for (int index = 0; index < len; index++) buffer[index] = frame_byte(seed, index);
    return tg_zlib_crc32(buffer, len);
  endfunction

  // Time seen by the port
  initial begin : time_driver
    time_now = '0;
    forever begin
      next_cycle();
      time_now.sec = {16'h0001, cycle_count * 3};
      time_now.ns = cycle_count * 32'd3103 + 32'h1000;
      time_now.frac = 16'(cycle_count * 7);
      time_now.fr = 48'(cycle_count) * 48'd203_360;
      time_now.cycle = 8'(cycle_count);
    end
  end

  // Inject expectations
  typedef struct {
    int unsigned len;
    int unsigned seed;
    logic [NUM_XPORTS-1:0] port_map;
    tg_hdr_t stamp;
    logic [CYCLE_W-1:0] sof_cycle;
    bit expect_err;
    int unsigned fcs;
  } inject_expect_t;

  inject_expect_t inject_expected[$];
  // Set when a block reset cuts the traffic: every driver stops where it is
  bit traffic_abort;
  int unsigned inject_frames_out;
  int unsigned free_history[64];

  function automatic int unsigned pages_for(input int unsigned len);
    return (len + 4 + 16 + 255) / 256;
  endfunction

  task automatic inject_beat(input logic [DATA_W-1:0] data, input logic [LANES-1:0] keep,
                             input bit last, output tg_time_t taken_time);
    if (rnd() % 3 == 0) begin
      s_axis_tvalid = 1'b0;
      repeat (rnd_range(1, 3)) next_cycle();
    end
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = data;
    s_axis_tkeep  = keep;
    s_axis_tlast  = last;
    #1;
    while (!s_axis_tready) begin
      if (traffic_abort) begin
        s_axis_tvalid = 1'b0;
        return;
      end
      next_cycle();
      #1;
    end
    taken_time = time_now;
    next_cycle();
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = {rnd(), rnd(), rnd(), rnd()};
  endtask

  task automatic inject_frame(input int kind, input int unsigned len,
                              input logic [NUM_XPORTS-1:0] port_map, input int unsigned seed);
    logic [DATA_W-1:0] header;
    tg_time_t taken_time;
    tg_time_t unused_time;
    int unsigned send_len;
    inject_expect_t expected;
    header = '0;
    header[LEN_W-1:0] = LEN_W'(len);
    header[64+:NUM_XPORTS] = port_map;
    inject_beat(header, '1, kind == KIND_HEADER_LAST, taken_time);
    if (kind == KIND_HEADER_LAST || traffic_abort) return;
    case (kind)
      KIND_SHORT: send_len = len - rnd_range(1, 40);
      KIND_LONG: send_len = len + rnd_range(1, 40);
      KIND_BAD_LEN: send_len = rnd_range(1, 80);
      default: send_len = len;
    endcase
    // A frame that could never fit in the buffer is refused like a bad length
    if (kind != KIND_BAD_LEN && pages_for(len) <= PAGES) begin
      expected.len = len;
      expected.seed = seed;
      expected.port_map = port_map & ~(NUM_XPORTS'(1) << CPU_PORT);
      expected.stamp = '{
          fr_stamp: taken_time.fr,
          tod_frac: taken_time.frac,
          tod_ns: taken_time.ns,
          tod_sec: taken_time.sec[31:0]
      };
      expected.sof_cycle = taken_time.cycle;
      expected.expect_err = kind == KIND_SHORT;
      expected.fcs = fcs_of(seed, len);
      inject_expected.push_back(expected);
    end
    for (int offset = 0; offset < send_len; offset += 16) begin
      logic [DATA_W-1:0] data;
      logic [LANES-1:0] keep;
      int unsigned bytes;
      bytes = (send_len - offset > 16) ? 16 : send_len - offset;
      data  = {rnd(), rnd(), rnd(), rnd()};
      keep  = '0;
      for (int lane = 0; lane < bytes; lane++) begin
        data[lane*8+:8] = frame_byte(seed, offset + lane);
        keep[lane] = 1'b1;
      end
      inject_beat(data, keep, offset + 16 >= send_len, unused_time);
      if (traffic_abort) return;
    end
  endtask

  function automatic int pick_inject_kind();
    int unsigned draw;
    draw = rnd() % 20;
    if (draw == 0) return KIND_BAD_LEN;
    if (draw == 1) return KIND_HEADER_LAST;
    if (draw == 2) return KIND_SHORT;
    if (draw == 3) return KIND_LONG;
    return KIND_GOOD;
  endfunction

  // Inject drops: bad headers, frames cut short by tlast, and aborts
  int unsigned inject_drops_seen;
  int unsigned inject_drops_expected;

  always @(posedge clk) begin
    if (rst_n && inject_drop) inject_drops_seen++;
  end

  task automatic inject_random(input int unsigned count);
    int unsigned seen_before;
    int unsigned expected_before;
    seen_before = inject_drops_seen;
    expected_before = inject_drops_expected;
    for (int frame = 0; frame < count; frame++) begin
      int kind;
      int unsigned len;
      if (traffic_abort) break;
      kind = pick_inject_kind();
      if (kind == KIND_BAD_LEN) begin
        len = (rnd() % 2 == 0) ? rnd_range(0, 59) : rnd_range(9213, 16383);
      end else if (rnd() % 10 == 0) begin
        len = rnd_range(1500, 9212);
      end else begin
        len = rnd_range(60, 300);
      end
      if (kind == KIND_SHORT && len < 100) len = 100;
      if (kind == KIND_BAD_LEN || kind == KIND_HEADER_LAST || kind == KIND_SHORT || pages_for(
              len
          ) > PAGES) begin
        inject_drops_expected++;
      end
      inject_frame(kind, len, {1'(rnd()), rnd()}, rnd());
    end
    // The last drop pulse trails the frame's last beat by a cycle
    repeat (4) next_cycle();
    if (!traffic_abort) begin
      check(inject_drops_seen - seen_before == inject_drops_expected - expected_before, $sformatf(
            "inject drops %0d, model %0d",
            inject_drops_seen - seen_before,
            inject_drops_expected - expected_before
            ));
    end
  endtask

  // Inject monitor
  inject_expect_t inject_current;
  bit inject_open;
  int unsigned inject_byte_index;
  int unsigned inject_sop_cycle;
  bit inject_fwd_due;

  always @(negedge clk) begin
    free_history[cycle_count%64] = ibm_cpu_free_pages;
    if (rst_n && cpu_ibm_beat_valid) begin
      if (cpu_ibm_beat.hdr) begin
        check(!inject_open, "inject header inside a frame");
        check(inject_expected.size() > 0, "inject frame that was not expected");
        if (inject_expected.size() > 0) begin
          inject_current = inject_expected.pop_front();
          check(cpu_ibm_beat.data == DATA_W'(inject_current.stamp), "inject header stamp");
          check(cpu_ibm_sof_cycle == inject_current.sof_cycle, "inject SOF cycle");
          check(free_history[(cycle_count+64-3)%64] >= pages_for(inject_current.len), $sformatf(
                "frame of %0d bytes admitted with %0d free pages",
                inject_current.len,
                free_history[(cycle_count+64-3)%64]
                ));
        end
        inject_open = 1'b1;
        inject_byte_index = 0;
      end else begin
        if (cpu_ibm_beat.sop) begin
          inject_sop_cycle = cycle_count;
          inject_fwd_due   = 1'b1;
        end
        if (!inject_current.expect_err) begin
          for (int lane = 0; lane < 16; lane++) begin
            if (lane < cpu_ibm_beat.nbytes) begin
              logic [7:0] expected_byte;
              int unsigned index;
              index = inject_byte_index + lane;
              if (index < inject_current.len) begin
                expected_byte = frame_byte(inject_current.seed, index);
              end else begin
                expected_byte = 8'(inject_current.fcs >> (8 * (index - inject_current.len)));
              end
              check(cpu_ibm_beat.data[lane*8+:8] == expected_byte, $sformatf(
                    "inject byte %0d of a %0d-byte frame: 0x%02h, expected 0x%02h",
                    index,
                    inject_current.len,
                    cpu_ibm_beat.data[lane*8+:8],
                    expected_byte
                    ));
            end
          end
        end
        inject_byte_index += cpu_ibm_beat.nbytes;
        if (cpu_ibm_beat.eop) begin
          inject_open = 1'b0;
          inject_frames_out++;
          check(cpu_ibm_beat.err == inject_current.expect_err, "inject end error flag");
          if (!inject_current.expect_err) begin
            check(inject_byte_index == inject_current.len + 4, $sformatf(
                  "inject frame of %0d bytes left with %0d bytes",
                  inject_current.len,
                  inject_byte_index
                  ));
          end
        end else begin
          check(!cpu_ibm_beat.err, "inject error flag before the end");
        end
      end
    end
    if (rst_n && cpu_ibm_fwd.valid) begin
      logic [7:0] first_byte;
      first_byte = frame_byte(inject_current.seed, 0);
      check(inject_fwd_due && cycle_count == inject_sop_cycle + 2,
            "forwarding result not two cycles after sop");
      inject_fwd_due = 1'b0;
      check(
          cpu_ibm_fwd.final_decision && !cpu_ibm_fwd.drop &&
            cpu_ibm_fwd.port_map == inject_current.port_map && cpu_ibm_fwd.untag_map == '0 &&
            cpu_ibm_fwd.cpu_reason == CPU_REASON_INJECT && cpu_ibm_fwd.vid == '0 &&
            cpu_ibm_fwd.mc_class == first_byte[0],
          "forwarding result fields");
    end
  end

  // Receive side: crossbar model with two register stages
  typedef struct {
    int unsigned total;
    int unsigned seed;
    logic [PORT_W-1:0] src_port;
    logic [VID_W-1:0] vid;
    tg_cpu_reason_e reason;
    logic [79:0] stamp;
  } receive_expect_t;

  receive_expect_t receive_expected[$];
  int unsigned bad_frames_sent;
  tg_xout_t xbar_drive;
  tg_xout_t xbar_pipe[XBAR_STAGES];
  int unsigned frames_sent_words;
  bit receive_blocked;
  int unsigned receive_blocked_need;
  bit room_dropped;

  always @(posedge clk) begin
    xbar_pipe[0] <= xbar_drive;
    for (int stage = 1; stage < XBAR_STAGES; stage++) xbar_pipe[stage] <= xbar_pipe[stage-1];
  end
  assign xbar_egress_beat = xbar_pipe[XBAR_STAGES-1];

  task automatic receive_frame(input int unsigned total, input bit bad, input int unsigned seed);
    int unsigned need;
    receive_expect_t expected;
    tg_hdr_t header;
    bit empty_tail;
    empty_tail = (total % 16 == 0) && (rnd() % 2 == 0);
    need = 1 + (total + 15) / 16 + (empty_tail ? 1 : 0);
    // Grant only when the whole frame fits
    receive_blocked_need = need;
    #1;
    while (32'(cpu_room_words) < need) begin
      if (traffic_abort) return;
      receive_blocked = 1'b1;
      next_cycle();
      #1;
    end
    receive_blocked = 1'b0;
    next_cycle();
    expected.total = total;
    expected.seed = seed;
    expected.src_port = PORT_W'(rnd_range(0, NUM_PORTS - 1));
    expected.vid = VID_W'(rnd());
    expected.reason = tg_cpu_reason_e'(rnd_range(1, 6));
    header = {rnd(), rnd(), rnd(), rnd()};
    expected.stamp = header[79:0];
    xbar_drive = '0;
    xbar_drive.valid = 1'b1;
    xbar_drive.src_port = expected.src_port;
    xbar_drive.vid = expected.vid;
    xbar_drive.cpu_reason = expected.reason;
    xbar_drive.beat.hdr = 1'b1;
    xbar_drive.beat.nbytes = 5'd16;
    xbar_drive.beat.data = header;
    next_cycle();
    for (int offset = 0; offset < total; offset += 16) begin
      int unsigned bytes;
      if (rnd() % 4 == 0) begin
        xbar_drive = '0;
        repeat (rnd_range(1, 2)) next_cycle();
      end
      if (traffic_abort) begin
        xbar_drive = '0;
        return;
      end
      bytes = (total - offset > 16) ? 16 : total - offset;
      xbar_drive = '0;
      xbar_drive.valid = 1'b1;
      xbar_drive.src_port = expected.src_port;
      xbar_drive.beat.sop = offset == 0;
      xbar_drive.beat.eop = (offset + 16 >= total) && !empty_tail;
      xbar_drive.beat.err = bad && (offset + 16 >= total) && !empty_tail;
      xbar_drive.beat.nbytes = NBYTES_W'(bytes);
      xbar_drive.beat.data = {rnd(), rnd(), rnd(), rnd()};
      for (int lane = 0; lane < bytes; lane++) begin
        xbar_drive.beat.data[lane*8+:8] = frame_byte(seed, offset + lane);
      end
      next_cycle();
    end
    // A frame may also end with a beat that carries no bytes
    if (empty_tail) begin
      xbar_drive = '0;
      xbar_drive.valid = 1'b1;
      xbar_drive.src_port = expected.src_port;
      xbar_drive.beat.eop = 1'b1;
      xbar_drive.beat.err = bad;
      xbar_drive.beat.nbytes = '0;
      next_cycle();
    end
    xbar_drive = '0;
    if (bad) bad_frames_sent++;
    if (!bad) begin
      receive_expected.push_back(expected);
      frames_sent_words += 1 + (total - 4 + 15) / 16;
    end
  endtask

  task automatic receive_random(input int unsigned count, input int unsigned max_len);
    for (int frame = 0; frame < count; frame++) begin
      int unsigned total;
      if (traffic_abort) break;
      total = (rnd() % 10 == 0) ? rnd_range(301, max_len) : rnd_range(64, 300);
      if (rnd() % 8 == 0) total = total & ~32'hF;
      receive_frame(total, rnd() % 10 == 0, rnd());
    end
  endtask

  // Events
  tg_event_t event_pending;
  bit event_pending_valid;
  tg_event_t events_expected[$];
  int unsigned events_offered;
  int unsigned events_dropped;
  int unsigned events_delivered;
  bit events_on;
  int unsigned event_rate;
  int unsigned event_burst;

  initial begin : event_driver
    lookup_cpu_event = '0;
    forever begin
      next_cycle();
      lookup_cpu_event = '0;
      if (event_burst > 0 || (events_on && rnd() % event_rate == 0)) begin
        if (event_burst > 0) event_burst--;
        lookup_cpu_event.valid = 1'b1;
        lookup_cpu_event.kind = tg_event_e'(rnd_range(1, 4));
        lookup_cpu_event.vid = VID_W'(rnd());
        lookup_cpu_event.mac = {16'(rnd()), rnd()};
        lookup_cpu_event.port = PORT_W'(rnd_range(0, NUM_XPORTS - 1));
        lookup_cpu_event.old_port = PORT_W'(rnd_range(0, NUM_XPORTS - 1));
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (event_pending_valid) begin
        if (event_drop) events_dropped++;
        else events_expected.push_back(event_pending);
      end else begin
        check(!event_drop, "event drop without an event");
      end
      event_pending_valid = lookup_cpu_event.valid;
      event_pending = lookup_cpu_event;
      if (lookup_cpu_event.valid) events_offered++;
    end
  end

  // Stream sink
  int unsigned tready_percent;
  receive_expect_t sink_current;
  bit sink_open;
  int unsigned sink_beats_left;
  int unsigned sink_byte_index;
  int unsigned frames_delivered;
  int unsigned words_delivered;
  int unsigned lengths_delivered[$];
  int unsigned tx_events;
  int unsigned stop_discards;

  initial begin : ready_driver
    m_axis_tready = 1'b0;
    forever begin
      next_cycle();
      m_axis_tready = (rnd() % 100) < tready_percent;
    end
  end

  always @(negedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      words_delivered++;
      if (!sink_open) begin
        if (m_axis_tlast) begin
          tg_event_t expected;
          check(m_axis_tdata[127] && m_axis_tkeep == '1, "event message format");
          check(events_expected.size() > 0, "event that was not expected");
          if (events_expected.size() > 0) begin
            expected = events_expected.pop_front();
            check(
                m_axis_tdata[2:0] == expected.kind && m_axis_tdata[14:3] == expected.vid &&
                  m_axis_tdata[62:15] == expected.mac &&
                  m_axis_tdata[68:63] == 6'(expected.port) &&
                  m_axis_tdata[74:69] == 6'(expected.old_port) && m_axis_tdata[126:75] == '0,
                "event message fields");
          end
          events_delivered++;
        end else begin
          check(receive_expected.size() > 0, "frame to the CPU that was not expected");
          if (receive_expected.size() > 0) begin
            sink_current = receive_expected.pop_front();
            check(m_axis_tkeep == '1, "CPU header tkeep");
            check(
                m_axis_tdata[3:0] == sink_current.reason &&
                  m_axis_tdata[13:8] == 6'(sink_current.src_port) &&
                  m_axis_tdata[27:16] == sink_current.vid &&
                  32'(m_axis_tdata[45:32]) == sink_current.total - 4 &&
                  m_axis_tdata[127:48] == sink_current.stamp && m_axis_tdata[7:4] == '0 &&
                  m_axis_tdata[15:14] == '0 && m_axis_tdata[31:28] == '0 &&
                  m_axis_tdata[47:46] == '0,
                $sformatf(
                "CPU header fields 0x%032h for a %0d-byte frame from port %0d",
                m_axis_tdata,
                sink_current.total,
                sink_current.src_port
                ));
            sink_open = 1'b1;
            sink_beats_left = (sink_current.total - 4 + 15) / 16;
            sink_byte_index = 0;
          end
        end
      end else begin
        int unsigned frame_len;
        frame_len = sink_current.total - 4;
        for (int lane = 0; lane < 16; lane++) begin
          if (sink_byte_index + lane < frame_len) begin
            check(m_axis_tkeep[lane] && m_axis_tdata[lane*8+:8] == frame_byte(
                  sink_current.seed, sink_byte_index + lane), $sformatf(
                  "CPU frame byte %0d of %0d", sink_byte_index + lane, frame_len));
          end else begin
            check(!m_axis_tkeep[lane], "CPU frame tkeep past the end");
          end
        end
        sink_byte_index += 16;
        sink_beats_left--;
        check(m_axis_tlast == (sink_beats_left == 0), "CPU frame tlast");
        if (sink_beats_left == 0) begin
          sink_open = 1'b0;
          frames_delivered++;
          lengths_delivered.push_back(sink_current.total);
        end
      end
    end
    if (rst_n) begin
      stop_discards += 32'(tx_stat_evt.discarded);
    end
    if (rst_n && tx_stat_evt.valid) begin
      tx_events++;
      check(lengths_delivered.size() > 0, "transmit event without a delivered frame");
      if (lengths_delivered.size() > 0) begin
        int unsigned total;
        total = lengths_delivered.pop_front();
        check(32'(tx_stat_evt.len) == total && !tx_stat_evt.cut && !tx_stat_evt.stomped,
              "transmit event fields");
      end
    end
    if (rst_n && init_done && !ctl.soft_reset && ctl.enable) begin
      if (!egress_room) room_dropped = 1'b1;
    end
  end

  // Directed parts
  task automatic test_reset_and_init();
    bit taken;
    rst_n = 1'b0;
    init_done = 1'b0;
    s_axis_tvalid = 1'b1;
    s_axis_tdata = '0;
    s_axis_tdata[13:0] = 14'd100;
    taken = 1'b0;
    repeat (5) begin
      next_cycle();
      #1;
      if (s_axis_tready || cpu_lookup_event_ready) taken = 1'b1;
    end
    check(!taken, "CPU port ready while in reset");
    rst_n = 1'b1;
    repeat (20) begin
      next_cycle();
      #1;
      if (s_axis_tready) taken = 1'b1;
    end
    check(!taken, "inject stream ready before init_done");
    s_axis_tvalid = 1'b0;
    init_done = 1'b1;
    ctl.soft_reset = 1'b1;
    next_cycle();
    #1;
    check(!s_axis_tready, "inject stream ready in soft reset");
    ctl.soft_reset = 1'b0;
    next_cycle();
  endtask

  task automatic test_pages_short();
    int unsigned len;
    int unsigned frames_before;
    bit moved;
    len = 1000;
    // One page short of the four this frame needs
    ibm_cpu_free_pages = PAGE_CNT_W'(pages_for(len) - 1);
    frames_before = inject_frames_out;
    fork
      inject_frame(KIND_GOOD, len, 33'h0_0000_0005, rnd());
      begin
        moved = 1'b0;
        repeat (10) next_cycle();
        repeat (200) begin
          #1;
          if (s_axis_tready || cpu_ibm_beat_valid) moved = 1'b1;
          next_cycle();
        end
        check(!moved, "inject went ahead with too few pages");
        ibm_cpu_free_pages = PAGE_CNT_W'(pages_for(len));
      end
    join
    repeat (20) next_cycle();
    check(inject_frames_out == frames_before + 1, "inject frame not sent once pages were free");
    ibm_cpu_free_pages = PAGE_CNT_W'(PAGES);
  endtask

  // Let everything queued reach the CPU before a directed part
  task automatic drain_all();
    int unsigned percent;
    percent = tready_percent;
    tready_percent = 100;
    while (receive_expected.size() > 0 || events_expected.size() > 0 || sink_open) next_cycle();
    repeat (20) next_cycle();
    tready_percent = percent;
  endtask

  task automatic test_stall();
    int unsigned delivered_before;
    int unsigned offered_before;
    int unsigned dropped_before;
    drain_all();
    tready_percent = 0;
    events_on = 1'b0;
    repeat (20) next_cycle();
    offered_before = events_offered;
    dropped_before = events_dropped;
    // A burst of events into a stream that does not move
    event_burst = 20;
    while (event_burst > 0) next_cycle();
    repeat (3) next_cycle();
    check(events_offered - offered_before == 20, "event burst size");
    check(
        events_dropped - dropped_before >= 20 - (EVENT_DEPTH + 1) &&
          events_dropped - dropped_before <= 20 - EVENT_DEPTH,
        $sformatf("events dropped in a full queue: %0d of 20", events_dropped - dropped_before));
    // Frames keep coming under the room rule until the FIFO is full
    delivered_before  = words_delivered;
    frames_sent_words = 0;
    fork
      receive_random(400, 1518);
      begin
        repeat (STALL_CYCLES) next_cycle();
        check(receive_blocked, "crossbar side not blocked after a long stall");
        check(
            frames_sent_words - (words_delivered - delivered_before) + receive_blocked_need +
              ROOM_MARGIN > FIFO_WORDS,
            $sformatf(
            "room refused with %0d words held and %0d needed",
            frames_sent_words - (words_delivered - delivered_before),
            receive_blocked_need
            ));
        tready_percent = 70;
      end
    join
  endtask

  task automatic test_soft_reset();
    int unsigned frames_before;
    int unsigned delivered_before;
    int unsigned discards_before;
    // Inject frame cut by a soft reset ends bad; the rest of it is discarded
    frames_before = inject_frames_out;
    fork
      begin
        inject_frame(KIND_GOOD, 2000, 33'h0_0000_0002, rnd());
      end
      begin
        while (inject_byte_index < 200 || !inject_open) next_cycle();
        ctl.soft_reset = 1'b1;
        inject_current.expect_err = 1'b1;
        repeat (10) next_cycle();
        ctl.soft_reset = 1'b0;
      end
    join
    // The frame left as cut: drop its expectation, then check the error end
    repeat (20) next_cycle();
    check(inject_frames_out == frames_before + 1, "cut inject frame not ended");
    inject_frame(KIND_GOOD, 200, 33'h0_0000_0003, rnd());
    repeat (20) next_cycle();
    check(inject_frames_out == frames_before + 2, "inject after a soft reset");
    // A frame arriving for the CPU during soft reset is discarded
    drain_all();
    delivered_before = frames_delivered;
    discards_before = stop_discards;
    ctl.soft_reset   = 1'b1;
    begin
      receive_expect_t unused;
      receive_frame(300, 1'b0, rnd());
      unused = receive_expected.pop_back();
    end
    repeat (5) next_cycle();
    ctl.soft_reset = 1'b0;
    receive_frame(200, 1'b0, rnd());
    repeat (200) next_cycle();
    check(frames_delivered == delivered_before + 1, "frame in soft reset not discarded");
    check(stop_discards == discards_before + 1, "frame in soft reset not counted once");
  endtask

  // A stop or soft reset while a header waits for pages drops that frame and counts it once.
  // Its beats are taken and discarded up to tlast once the port runs again, even with the
  // pages free by then, and the next frame goes through whole.
  task automatic test_stop_while_waiting();
    for (int round = 0; round < 8; round++) begin
      int unsigned len;
      int unsigned frames_before;
      int unsigned drops_before;
      int unsigned queued_before;
      int unsigned wait_cycles;
      bit moved;
      drain_all();
      len = rnd_range(700, 1500);
      frames_before = inject_frames_out;
      drops_before = inject_drops_seen;
      queued_before = inject_expected.size();
      ibm_cpu_free_pages = PAGE_CNT_W'(pages_for(len) - 1);
      fork
        inject_frame(KIND_GOOD, len, 33'h0_0000_0006, rnd());
        begin
          while (inject_expected.size() == queued_before) next_cycle();
          void'(inject_expected.pop_back());
          moved = 1'b0;
          wait_cycles = rnd_range(10, 70);
          repeat (wait_cycles) begin
            #1;
            if (s_axis_tready || cpu_ibm_beat_valid) moved = 1'b1;
            next_cycle();
          end
          check(!moved, "inject went ahead while its header waited for pages");
          if (round % 2 == 0) ctl.enable = 1'b0;
          else ctl.soft_reset = 1'b1;
          // Pages come free while the port is stopped or as it restarts
          repeat ((round % 4 < 2) ? 1 : 40) next_cycle();
          ibm_cpu_free_pages = PAGE_CNT_W'(PAGES);
          repeat ((round % 4 < 2) ? 39 : 1) next_cycle();
          ctl = '{enable: 1'b1, soft_reset: 1'b0};
        end
      join
      repeat (20) next_cycle();
      check(inject_frames_out == frames_before, $sformatf(
            "round %0d: frame cut while waiting for pages was sent", round));
      check(inject_drops_seen == drops_before + 1, $sformatf(
            "round %0d: frame cut while waiting for pages counted %0d times",
            round,
            inject_drops_seen - drops_before
            ));
      inject_frame(KIND_GOOD, rnd_range(60, 400), 33'h0_0000_0004, rnd());
      repeat (20) next_cycle();
      check(inject_frames_out == frames_before + 1 && inject_drops_seen == drops_before + 1,
            $sformatf("round %0d: frame after the cut one", round));
    end
  endtask

  // Events offered while the port is disabled or in soft reset are dropped,
  // and those queued before the stop are still delivered
  task automatic test_stopped_events();
    int unsigned dropped_before;
    int unsigned delivered_before;
    drain_all();
    dropped_before = events_dropped;
    delivered_before = events_delivered;
    event_burst = 2;
    while (event_burst > 0) next_cycle();
    repeat (2) next_cycle();
    for (int stop = 0; stop < 2; stop++) begin
      if (stop == 0) ctl.enable = 1'b0;
      else ctl.soft_reset = 1'b1;
      next_cycle();
      event_burst = 3;
      while (event_burst > 0) next_cycle();
      repeat (2) next_cycle();
      ctl = '{enable: 1'b1, soft_reset: 1'b0};
    end
    drain_all();
    check(events_dropped == dropped_before + 6, $sformatf(
          "events offered to a stopped port: %0d dropped of 6", events_dropped - dropped_before));
    check(events_delivered == delivered_before + 2, "events queued before a stop not delivered");
  endtask

  // Block reset in the middle of traffic both ways; the port takes nothing in
  // reset or before init, then works from the first cycle it may
  task automatic test_reset_mid_traffic();
    bit ready_seen;
    int unsigned bad_mark;
    drain_all();
    traffic_abort = 1'b0;
    events_on = 1'b1;
    fork
      inject_random(40);
      receive_random(40, 3000);
      begin
        repeat (rnd_range(300, 1500)) next_cycle();
        traffic_abort = 1'b1;
        @(negedge clk);
        rst_n = 1'b0;
        init_done = 1'b0;
      end
    join
    events_on = 1'b0;
    repeat (4) next_cycle();
    // Forget everything that was in flight
    inject_expected.delete();
    receive_expected.delete();
    events_expected.delete();
    lengths_delivered.delete();
    inject_open = 1'b0;
    inject_fwd_due = 1'b0;
    sink_open = 1'b0;
    event_pending_valid = 1'b0;
    events_offered = 0;
    events_dropped = 0;
    events_delivered = 0;
    frames_delivered = 0;
    tx_events = 0;
    stop_discards = 0;
    traffic_abort = 1'b0;
    xbar_drive = '0;
    ready_seen = 1'b0;
    fork
      // A frame already waiting on the stream when the reset ends
      inject_frame(KIND_GOOD, 120, 33'h0_0000_0009, rnd());
      begin
        @(negedge clk);
        rst_n = 1'b1;
        repeat (30) begin
          #1;
          if (s_axis_tready) ready_seen = 1'b1;
          next_cycle();
        end
        check(!ready_seen, "inject stream ready after reset but before init_done");
        init_done = 1'b1;
      end
    join
    bad_mark = bad_frames_sent;
    receive_random(20, 3000);
    drain_all();
    repeat (20) next_cycle();
    check(inject_expected.size() == 0 && inject_frames_out > 0, "inject after a mid-traffic reset");
    check(frames_delivered == 20 - (bad_frames_sent - bad_mark), $sformatf(
          "%0d frames to the CPU after a mid-traffic reset", frames_delivered));
  endtask

  initial begin : main
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    cycle_count = 0;
    passed = 0;
    failed = 0;
    ctl = '{enable: 1'b1, soft_reset: 1'b0};
    global_cfg = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = 1'b0;
    ibm_cpu_free_pages = PAGE_CNT_W'(PAGES);
    init_done = 1'b0;
    arb_egress_launch = '0;
    xbar_drive = '0;
    inject_open = 1'b0;
    inject_fwd_due = 1'b0;
    inject_frames_out = 0;
    sink_open = 1'b0;
    frames_delivered = 0;
    words_delivered = 0;
    tx_events = 0;
    events_on = 1'b0;
    event_rate = 20;
    event_burst = 0;
    events_offered = 0;
    events_dropped = 0;
    events_delivered = 0;
    event_pending_valid = 1'b0;
    tready_percent = 70;
    receive_blocked = 1'b0;
    room_dropped = 1'b0;
    frames_sent_words = 0;
    traffic_abort = 1'b0;
    bad_frames_sent = 0;

    test_reset_and_init();

    // Random traffic both ways with events, stalls and page shortage
    events_on = 1'b1;
    fork
      inject_random(INJECT_FRAMES);
      receive_random(RECEIVE_FRAMES, 9216);
      begin
        repeat (40) begin
          repeat (rnd_range(50, 400)) next_cycle();
          ibm_cpu_free_pages = PAGE_CNT_W'(rnd_range(0, PAGES));
        end
        ibm_cpu_free_pages = PAGE_CNT_W'(PAGES);
      end
    join
    ibm_cpu_free_pages = PAGE_CNT_W'(PAGES);
    events_on = 1'b0;
    event_rate = 20;
    repeat (200) next_cycle();

    test_pages_short();
    test_stall();
    test_soft_reset();
    test_stop_while_waiting();
    test_stopped_events();
    test_reset_mid_traffic();

    // Drain and account
    tready_percent = 100;
    repeat (3000) next_cycle();
    check(inject_expected.size() == 0, "inject frames never sent");
    check(receive_expected.size() == 0, $sformatf(
          "%0d frames never reached the CPU", receive_expected.size()));
    check(events_expected.size() == 0, "events never reached the CPU");
    check(events_delivered + events_dropped == events_offered, "event accounting");
    check(tx_events == frames_delivered, "one transmit event per delivered frame");
    check(!room_dropped, "egress_room fell while the port was open");
    check(egress_idle, "egress not idle after the drain");
    check(32'(cpu_room_words) == FIFO_WORDS - ROOM_MARGIN, "room not back to full");
    $display("cpu_port: %0d inject frames, %0d frames and %0d events to the CPU, %0d dropped",
             inject_frames_out, frames_delivered, events_delivered, events_dropped);
    $display("cpu_port: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
