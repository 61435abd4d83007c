// Egress testbench: stored and cut-through frames through FIFO, editor and framer
module tb_egress;
  import tg_pkg::*;
  import tg_egress_pkg::*;
  import tg_zlib_dpi_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned ROOM_DELAY = 2;
  // The egress holds the crossbar's last register, so beats reach it one cycle
  // after the crossbar's first stage
  localparam int unsigned BEAT_DELAY = 3;

  logic clk;
  logic rst_n;
  // The unit leaves reset through its own reset stage, a cycle after rst_n
  logic unit_rst_n;
  int cycle;
  int unsigned seed;
  int passed;
  int failed;

  tg_port_ctl_t ctl;
  tg_port_cfg_t cfg;
  tg_trailer_e trailer_mode;
  tg_global_cfg_t global_cfg;
  tg_time_t time_now;
  tg_launch_t arb_egress_launch;
  tg_xout_t xbar_egress_beat;
  logic egress_room;
  logic egress_idle;
  logic pcs_tx_strobe;
  tg_xgmii_t pcs_tx_word;
  tg_tx_evt_t tx_stat_evt;
  /* verilator lint_off UNUSEDSIGNAL */
  logic speed_hold_valid;
  logic [PORT_W-1:0] speed_hold_port;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_egress #(
      .PORT(0)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ctl),
      .cfg(cfg),
      .global_cfg(global_cfg),
      .time_now(time_now),
      .arb_egress_launch(arb_egress_launch),
      .arb_egress_stale(1'b0),
      .xbar_egress_beat(xbar_egress_beat),
      .egress_room(egress_room),
      .egress_idle(egress_idle),
      .pcs_tx_strobe(pcs_tx_strobe),
      .pcs_tx_word(pcs_tx_word),
      .tx_stat_evt(tx_stat_evt),
      .speed_hold_valid(speed_hold_valid),
      .speed_hold_port(speed_hold_port)
  );

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  // Strobe patterns of the transmit and receive PCS models
  int strobes_per_33;
  int tx_phase;
  int rx_phase;

  function automatic bit pattern_at(int at_cycle, int phase);
    return (((at_cycle + phase + 1) * strobes_per_33) / 33) !=
        (((at_cycle + phase) * strobes_per_33) / 33);
  endfunction

  function automatic int next_tx_strobe(int at_cycle);
    int probe;
    probe = at_cycle;
    while (!pattern_at(probe, tx_phase)) probe++;
    return probe;
  endfunction

  function automatic int next_rx_valid(int at_cycle);
    int probe;
    probe = at_cycle;
    while (!pattern_at(probe, rx_phase)) probe++;
    return probe;
  endfunction

  // Source: paced beats see room two cycles late and reach the egress three
  // cycles after they are sent; timed beats appear in their given cycle
  tg_xout_t paced_queue[$];
  tg_xout_t timed_queue[$];
  int timed_cycle[$];
  tg_launch_t launch_queue[$];
  int launch_at[$];
  tg_xout_t beat_pipe[BEAT_DELAY];
  logic [ROOM_DELAY-1:0] room_pipe;
  int source_stall_percent;
  bit source_hold;

  // Expected frames in wire order
  typedef struct {
    bit ptp;
    bit over_udp;
    int correction_at;
    int checksum_at;
    int udp_at;
    logic [63:0] old_correction;
    logic [FR_W-1:0] header_fr;
    bit checksum_zero;
  } ptp_expect_t;

  typedef struct {
    int length;
    bit err;
    bit cut;
    int start_cycle;
    ptp_expect_t ptp;
    bit message;
  } expect_t;

  // PTP frames: kind 0 none, 1 over Ethernet, 2 over UDP/IPv4
  int ptp_kind;
  bit ptp_truncate;
  ptp_expect_t pending_ptp;
  logic [FR_W-1:0] frame_departure_fr;
  int ptp_checked;
  int ptp_udp_checked;
  int ptp_lane0[2];
  int ptp_lane8[2];
  // 25G lane-0 messages over Ethernet by the cycles a loaded /S/ word waited
  // for its strobe, so both departure cycles after a load are seen
  int ptp_ethernet_lane0_wait[2];
  // PTP correction of the committed set by cycle. With ptp_by_start a copy is
  // corrected when the set of four cycles before its /S/ strobe has it on.
  localparam int unsigned PTP_HISTORY = 64;
  bit ptp_corr_at[PTP_HISTORY];
  bit ptp_by_start;
  bit commit_toggle;
  // 25G lane-0 starts whose two candidate sets differ, by the set taken
  int ptp_commit_edge[2];
  // Committed speed by cycle, which the departure stamp takes four cycles
  // before the /S/ strobe. A commit down to 10G in cycle speed_drop_cycle
  // moves the transmit pattern at the first gap from five cycles after it.
  bit fast_at[PTP_HISTORY];
  bit speed_drop_armed;
  bit speed_drop_pending;
  int speed_drop_cycle;
  int speed_drop_starts;
  expect_t expect_queue[$];
  byte unsigned expect_bytes[$];
  tg_tx_evt_t stat_queue[$];
  // Events the frames seen so far call for, with the cycle of their /T/. The
  // framer counts a frame once the strobe has taken its /T/, a cycle later.
  tg_tx_evt_t stat_due[$];
  int stat_due_cycle[$];
  int ignore_before;
  // A stop in cycle stop_cycle counts the copy queued from victim_from: whole
  // when its /T/ was taken by then, stomped with no bytes when only its /S/
  // was, and not at all when neither was
  int stop_cycle;
  int victim_from;
  int victim_length;
  bit victim_cut;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Time base model: 3.103030303 ns a cycle with a 32-bit fraction, the time
  // of day brought close to a seconds boundary every few thousand cycles
  logic [SEC_W-1:0] tod_sec;
  logic [NS_W-1:0] tod_ns;
  logic [31:0] tod_frac;
  logic [63:0] fr_full;
  logic [31:0] tx_comp;
  int rollover_every;

  task automatic advance_time();
    logic [32:0] frac_sum;
    frac_sum = {1'b0, tod_frac} + {1'b0, INCR_FRAC_RESET};
    tod_frac = frac_sum[31:0];
    tod_ns   = tod_ns + NS_W'(INCR_NS_RESET) + NS_W'(frac_sum[32]);
    if (tod_ns >= NS_PER_SEC) begin
      tod_ns  = tod_ns - NS_PER_SEC;
      tod_sec = tod_sec + 1'b1;
    end
    fr_full = fr_full + {24'd0, INCR_NS_RESET, INCR_FRAC_RESET};
    if (cycle % rollover_every == 0) tod_ns = NS_PER_SEC - NS_W'($urandom_range(1, 9_000));
  endtask

  // Departure stamps, expected at each /S/ the strobe takes
  tg_departure_t stamp_queue[$];
  int stamps_checked;
  int stamps_rolled;
  int stamps_lane8;
  int stamps_lane0;

  function automatic tg_departure_t model_stamp(input tg_time_t now, input bit lane8,
                                                input bit fast, input logic [31:0] comp);
    tg_departure_t   stamp;
    longint unsigned offset;
    longint unsigned tod_total;
    longint unsigned ns_total;
    offset = longint'(comp) + (!lane8 ? 0 : fast ? 167772 : 419430);
    tod_total = longint'(now.ns) * 65536 + longint'(now.frac) + offset;
    ns_total = tod_total / 65536;
    stamp.frac = STAMP_FRAC_W'(tod_total % 65536);
    stamp.sec = now.sec;
    if (ns_total >= 1_000_000_000) begin
      ns_total  = ns_total - 1_000_000_000;
      stamp.sec = now.sec + 1;
    end
    stamp.ns = NS_W'(ns_total);
    stamp.fr = FR_W'(longint'(now.fr) + offset);
    return stamp;
  endfunction

  always @(negedge clk) begin
    tg_xout_t send;
    bit room_seen;
    if (speed_drop_pending && cycle >= speed_drop_cycle + 5 && !in_frame) begin
      strobes_per_33 = 8;
      speed_drop_pending = 1'b0;
    end
    pcs_tx_strobe <= pattern_at(cycle, tx_phase);
    cfg.trailer <= trailer_mode;
    time_now.sec <= tod_sec;
    time_now.ns <= tod_ns;
    time_now.frac <= tod_frac[31:16];
    time_now.fr <= fr_full[63:16];
    time_now.fr_ahead <= 48'((fr_full + 64'(FR_AHEAD_CYCLES) * {24'd0, INCR_NS_RESET, INCR_FRAC_RESET}) >> 16);
    time_now.cycle <= CYCLE_W'(cycle);
    cfg.tx_comp <= tx_comp;
    advance_time();
    room_seen = room_pipe[ROOM_DELAY-1];
    send = '0;
    if (paced_queue.size() != 0 && room_seen && !source_hold && $urandom_range(
            0, 99
        ) >= source_stall_percent) begin
      send = paced_queue.pop_front();
    end
    for (int stage = BEAT_DELAY - 1; stage > 0; stage--) beat_pipe[stage] <= beat_pipe[stage-1];
    beat_pipe[0] <= send;
    if (timed_queue.size() != 0 && timed_cycle[0] == cycle) begin
      xbar_egress_beat <= timed_queue.pop_front();
      void'(timed_cycle.pop_front());
    end else begin
      xbar_egress_beat <= beat_pipe[BEAT_DELAY-1];
    end
    if (launch_queue.size() != 0 && launch_at[0] == cycle) begin
      arb_egress_launch <= launch_queue.pop_front();
      void'(launch_at.pop_front());
    end else begin
      arb_egress_launch <= '0;
    end
  end

  always @(posedge clk) begin
    room_pipe <= {room_pipe[ROOM_DELAY-2:0], egress_room};
  end

  // Frame building
  function automatic void build_frame(output byte unsigned frame_bytes[$], input int length,
                                      input bit with_tag);
    tg_zlib_buffer_t buffer;
    int unsigned crc;
    frame_bytes = {};
    if (ptp_kind != 0) begin
      build_ptp_frame(frame_bytes, with_tag);
      return;
    end
    if (length <= 4) begin
      for (int index = 0; index < length; index++) frame_bytes.push_back(8'($urandom()));
      return;
    end
    for (int index = 0; index < length - 4; index++) frame_bytes.push_back(8'($urandom()));
    frame_bytes[0] = frame_bytes[0] & 8'hFE;
    if (length < 18) begin
    end else if (with_tag) begin
      frame_bytes[12] = 8'h81;
      frame_bytes[13] = 8'h00;
    end else if (frame_bytes[12] == 8'h81) begin
      frame_bytes[12] = 8'h08;
    end
    foreach (frame_bytes[index]) buffer[index] = frame_bytes[index];
    crc = tg_zlib_crc32(buffer, length - 4);
    for (int index = 0; index < 4; index++) frame_bytes.push_back(crc[index*8+:8]);
  endfunction

  // Ones' complement sum of big-endian 16-bit words
  function automatic logic [15:0] ones_sum(input byte unsigned bytes[$], input int first,
                                           input int count, input logic [15:0] start);
    int unsigned sum;
    sum = start;
    for (int index = 0; index < count; index += 2) begin
      sum += {bytes[first+index], (index + 1 < count) ? bytes[first+index+1] : 8'h00};
      sum = (sum & 'hFFFF) + (sum >> 16);
    end
    return 16'(sum);
  endfunction

  function automatic logic [15:0] udp_sum(input byte unsigned bytes[$], input int udp_at);
    logic [15:0] sum;
    int length;
    byte unsigned protocol[$];
    protocol = {8'h00, 8'd17};
    length = {bytes[udp_at+4], bytes[udp_at+5]};
    sum = ones_sum(bytes, udp_at - 8, 8, 16'h0000);
    sum = ones_sum(protocol, 0, 2, sum);
    sum = ones_sum(bytes, udp_at + 4, 2, sum);
    return ones_sum(bytes, udp_at, length, sum);
  endfunction

  // PTPv2 event message (Sync, Delay_Req, Pdelay_Req or Pdelay_Resp)
  function automatic void build_ptp_frame(output byte unsigned frame_bytes[$], input bit with_tag);
    tg_zlib_buffer_t buffer;
    int unsigned crc;
    int message_type;
    int message_length;
    int ptp_at;
    int udp_at;
    logic [63:0] correction;
    logic [15:0] checksum;
    frame_bytes = {};
    for (int index = 0; index < 12; index++) frame_bytes.push_back(8'($urandom()));
    frame_bytes[0] = frame_bytes[0] & 8'hFE;
    if (with_tag) begin
      frame_bytes.push_back(8'h81);
      frame_bytes.push_back(8'h00);
      frame_bytes.push_back(8'($urandom_range(0, 15)));
      frame_bytes.push_back(8'($urandom()));
    end
    message_type   = $urandom_range(0, 3);
    message_length = (message_type >= 2) ? 54 : 44;
    if (ptp_kind == 1) begin
      frame_bytes.push_back(8'h88);
      frame_bytes.push_back(8'hF7);
      ptp_at = frame_bytes.size();
      udp_at = 0;
    end else begin
      frame_bytes.push_back(8'h08);
      frame_bytes.push_back(8'h00);
      frame_bytes.push_back(8'h45);
      frame_bytes.push_back(8'h00);
      frame_bytes.push_back(8'((20 + 8 + message_length) >> 8));
      frame_bytes.push_back(8'(20 + 8 + message_length));
      for (int index = 0; index < 5; index++) frame_bytes.push_back(8'($urandom()));
      frame_bytes.push_back(8'd17);
      for (int index = 0; index < 10; index++) frame_bytes.push_back(8'($urandom()));
      udp_at = frame_bytes.size();
      frame_bytes.push_back(8'($urandom()));
      frame_bytes.push_back(8'($urandom()));
      frame_bytes.push_back(8'h01);
      frame_bytes.push_back(8'h3F);
      frame_bytes.push_back(8'((8 + message_length) >> 8));
      frame_bytes.push_back(8'(8 + message_length));
      frame_bytes.push_back(8'h00);
      frame_bytes.push_back(8'h00);
      ptp_at = frame_bytes.size();
    end
    for (int index = 0; index < message_length; index++) frame_bytes.push_back(8'($urandom()));
    frame_bytes[ptp_at]   = {4'($urandom()), 4'(message_type)};
    frame_bytes[ptp_at+1] = {4'($urandom()), 4'd2};
    // correctionField: small, negative, close to the 64-bit wrap or with low
    // words all ones, so the sum carries
    case ($urandom_range(
        0, 6
    ))
      0: correction = {32'd0, $urandom()};
      1: correction = {$urandom(), $urandom()};
      2: correction = 64'hFFFF_FFFF_FFFF_FFFF - 64'($urandom_range(0, 1 << 20));
      3: correction = {16'($urandom()), 48'hFFFF_FFFF_FFFF - 48'($urandom_range(0, 1 << 22))};
      4: correction = {$urandom(), 32'hFFFF_FFFF};
      5: correction = -64'($urandom_range(1, 1 << 30));
      default: correction = 64'd0;
    endcase
    for (int index = 0; index < 8; index++) begin
      frame_bytes[ptp_at+8+index] = correction[63-index*8-:8];
    end
    if (ptp_kind == 2 && $urandom_range(0, 7) != 0) begin
      checksum = ~udp_sum(frame_bytes, udp_at);
      if (checksum == 16'h0000) checksum = 16'hFFFF;
      frame_bytes[udp_at+6] = checksum[15:8];
      frame_bytes[udp_at+7] = checksum[7:0];
    end
    while (frame_bytes.size() < 60) frame_bytes.push_back(8'h00);
    foreach (frame_bytes[index]) buffer[index] = frame_bytes[index];
    crc = tg_zlib_crc32(buffer, frame_bytes.size());
    for (int index = 0; index < 4; index++) frame_bytes.push_back(crc[index*8+:8]);

    // A bad frame cut before the end of correctionField leaves unchanged
    if (ptp_truncate) begin
      int keep;
      // With +ptp_fcs_overlap the cut may also fall in the four bytes after the
      // field, which then hold the FCS; that case fails, as listed
      keep = $urandom_range(20, ptp_at + 8 + 7 + ($test$plusargs("ptp_fcs_overlap") ? 4 : 0));
      while (frame_bytes.size() > keep) void'(frame_bytes.pop_back());
      pending_ptp = '{default: 0};
      return;
    end
    pending_ptp.ptp = 1'b1;
    pending_ptp.over_udp = (ptp_kind == 2);
    pending_ptp.correction_at = ptp_at + 8;
    pending_ptp.checksum_at = udp_at + 6;
    pending_ptp.udp_at = udp_at;
    pending_ptp.old_correction = correction;
    pending_ptp.checksum_zero = (ptp_kind == 2) &&
        frame_bytes[udp_at+6] == 8'h00 && frame_bytes[udp_at+7] == 8'h00;
  endfunction

  // Reference edit: untag, FCS, pad and trailer
  function automatic void edit_frame(input byte unsigned frame_bytes[$], input bit untag,
                                     input tg_trailer_e trailer, input tg_hdr_t header,
                                     input int src_port, output byte unsigned out_bytes[$]);
    byte unsigned trailer_bytes[$];
    bit untagged;
    int pad;
    out_bytes = frame_bytes;
    untagged = untag && frame_bytes.size() > 16 && frame_bytes[12] == 8'h81 &&
        frame_bytes[13] == 8'h00;
    if (untagged) begin
      for (int index = 0; index < 4; index++) out_bytes.delete(12);
    end
    if (trailer != TRAILER_APPEND) begin
      for (int index = 0; index < 4 && out_bytes.size() != 0; index++) void'(out_bytes.pop_back());
    end
    trailer_bytes = {};
    if (trailer != TRAILER_OFF) begin
      for (int index = 3; index >= 0; index--) trailer_bytes.push_back(header.tod_sec[index*8+:8]);
      for (int index = 3; index >= 0; index--) trailer_bytes.push_back(header.tod_ns[index*8+:8]);
      trailer_bytes.push_back(header.tod_frac[15:8]);
      trailer_bytes.push_back(header.tod_frac[7:0]);
      trailer_bytes.push_back(global_cfg.device_id);
      trailer_bytes.push_back(8'(src_port));
    end
    pad = 0;
    if (untagged && out_bytes.size() + trailer_bytes.size() < 60) begin
      pad = 60 - out_bytes.size() - trailer_bytes.size();
    end
    repeat (pad) out_bytes.push_back(8'h00);
    foreach (trailer_bytes[index]) out_bytes.push_back(trailer_bytes[index]);
  endfunction

  // Crossbar beats of one frame
  function automatic void frame_beats(input byte unsigned frame_bytes[$], input tg_hdr_t header,
                                      input bit untag, input bit cut, input bit err,
                                      input int src_port, input int sof, output tg_xout_t beats[$]);
    tg_xout_t beat;
    int words;
    beats = {};
    beat = '0;
    beat.valid = 1'b1;
    beat.src_port = PORT_W'(src_port);
    beat.untag = untag;
    beat.cut = cut;
    beat.src_speed = (strobes_per_33 == 20) ? SPEED_25G : SPEED_10G;
    beat.sof_cycle = CYCLE_W'(sof);
    // The buffer reader's largest threshold; the bypass ignores it
    beat.prefill_words = WORD_CNT_W'(EGRESS_PREFILL_WORDS);
    beat.beat.hdr = 1'b1;
    beat.beat.nbytes = 5'd16;
    beat.beat.data = DATA_W'(header);
    beats.push_back(beat);
    words = (frame_bytes.size() + 15) / 16;
    for (int word = 0; word < words; word++) begin
      beat.beat = '0;
      beat.beat.sop = (word == 0);
      beat.beat.eop = (word == words - 1);
      beat.beat.err = beat.beat.eop && err;
      beat.beat.nbytes = beat.beat.eop ? NBYTES_W'(frame_bytes.size() - word * 16) : 5'd16;
      for (int index = 0; index < 16; index++) begin
        beat.beat.data[index*8+:8] = (word * 16 + index < frame_bytes.size()) ?
            frame_bytes[word*16+index] : 8'($urandom());
      end
      beats.push_back(beat);
    end
  endfunction

  // Expected result of one frame
  task automatic expect_frame(input byte unsigned frame_bytes[$], input tg_hdr_t header,
                              input bit untag, input bit cut, input bit err, input int src_port,
                              input int start_cycle);
    byte unsigned out_bytes[$];
    expect_t entry;
    tg_tx_evt_t stat;
    edit_frame(frame_bytes, untag, trailer_mode, header, src_port, out_bytes);
    foreach (out_bytes[index]) expect_bytes.push_back(out_bytes[index]);
    entry.length = out_bytes.size();
    entry.err = err;
    entry.cut = cut;
    entry.start_cycle = start_cycle;
    entry.ptp = pending_ptp;
    entry.ptp.header_fr = header.fr_stamp;
    if (entry.ptp.ptp && untag && frame_bytes[12] == 8'h81 && frame_bytes[13] == 8'h00) begin
      entry.ptp.correction_at -= 4;
      entry.ptp.checksum_at -= 4;
      entry.ptp.udp_at -= 4;
    end
    entry.message = entry.ptp.ptp;
    entry.ptp.ptp = entry.ptp.ptp && cfg.ptp_corr;
    pending_ptp   = '{default: 0};
    expect_queue.push_back(entry);
  endtask

  function automatic tg_hdr_t random_header();
    tg_hdr_t header;
    header.fr_stamp = {$urandom(), $urandom()};
    header.tod_frac = 16'($urandom());
    header.tod_ns   = $urandom_range(0, 999_999_999);
    header.tod_sec  = $urandom();
    return header;
  endfunction

  function automatic int pick_length(input bit jumbo = 1'b1);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 40) return $urandom_range(64, 80);
    if (pick < 85) return $urandom_range(81, 600);
    if (pick < 98 || !jumbo) return $urandom_range(601, 1518);
    return $urandom_range(4000, 9216);
  endfunction

  // Stored frame: beats paced by room
  task automatic send_stored(input int length, input bit with_tag, input bit untag, input bit err);
    byte unsigned frame_bytes[$];
    tg_xout_t beats[$];
    tg_hdr_t header;
    int src_port;
    build_frame(frame_bytes, length, with_tag);
    header = random_header();
    if (ptp_kind != 0) header.fr_stamp = fr_full[63:16] - FR_W'($urandom_range(0, 1 << 20));
    src_port = $urandom_range(0, NUM_PORTS - 1);
    frame_beats(frame_bytes, header, untag, 1'b0, err, src_port, cycle, beats);
    expect_frame(frame_bytes, header, untag, 1'b0, err, src_port, -1);
    foreach (beats[index]) paced_queue.push_back(beats[index]);
  endtask

  // Cut-through frame with bypass timing: /S/ at the receive pins in cycle
  // sof with the frame in lane 8, one word per receive valid cycle
  task automatic send_cut(input int sof, input int length, input bit with_tag, input bit untag,
                          input bit err);
    byte unsigned frame_bytes[$];
    tg_xout_t beats[$];
    tg_hdr_t header;
    tg_launch_t launch;
    int src_port;
    int header_at;
    int last_at;
    int pins_at;
    bit fast;
    build_frame(frame_bytes, length, with_tag);
    header = random_header();
    if (ptp_kind != 0) header.fr_stamp = fr_full[63:16] - FR_W'($urandom_range(0, 1 << 20));
    src_port = $urandom_range(0, NUM_PORTS - 1);
    frame_beats(frame_bytes, header, untag, 1'b1, err, src_port, sof, beats);
    fast = (strobes_per_33 == 20) ? 1'b1 : 1'b1;
    header_at = sof + ((strobes_per_33 == 20) ? 8 : 11);
    launch = '0;
    launch.valid = 1'b1;
    launch.src_port = PORT_W'(src_port);
    launch.src_speed = beats[0].src_speed;
    launch.sof_cycle = CYCLE_W'(sof);
    launch_queue.push_back(launch);
    launch_at.push_back(header_at - 1);
    timed_queue.push_back(beats[0]);
    timed_cycle.push_back(header_at);
    last_at = header_at;
    pins_at = sof;
    for (int word = 1; word < beats.size(); word++) begin
      int arrive;
      pins_at = next_rx_valid(pins_at + 1);
      arrive  = pins_at + 3 + (beats[word].beat.eop ? 2 : 0);
      if (arrive <= last_at) arrive = last_at + 1;
      timed_queue.push_back(beats[word]);
      timed_cycle.push_back(arrive);
      last_at = arrive;
    end
    if ($test$plusargs("debug")) begin
      $display("cut frame sof %0d length %0d tag %0d untag %0d trailer %0d header at %0d", sof,
               length, with_tag, untag, trailer_mode, header_at);
      for (int word = 1; word < beats.size(); word++)
      $display("  word %0d at %0d", word - 1, timed_cycle[timed_cycle.size()-beats.size()+word]);
    end
    expect_frame(frame_bytes, header, untag, 1'b1, err, src_port, next_tx_strobe(
                 sof + ((strobes_per_33 == 20) ? L_LAUNCH_25G : L_LAUNCH_10G)));
  endtask

  // Reference deficit idle count, exact while the source keeps the FIFO full
  bit dic_exact;
  int model_deficit;
  longint word_count;
  longint last_term_position;
  bit have_term;
  int dic_misses;
  int dic_gaps;
  // While the FIFO holds two of the longest paced frames, the next frame is
  // whole in it, so every gap is the deficit idle count's
  localparam int unsigned FILLED_WORDS = 192;
  bit fifo_filled;

  // PCS monitor
  bit in_frame;
  int preamble_left;
  bit saw_error;
  bit expect_term;
  byte unsigned got_bytes[$];
  int frame_start_cycle;
  int frame_start_lane;
  int frame_start_wait;
  bit start_shown;
  int start_shown_cycle;
  int frames_checked;
  bit underrun_seen;

  // correctionField against the model, then the checksum recomputed over the
  // frame as sent; the expected bytes take the checked values
  task automatic check_ptp(input ptp_expect_t ptp, input int length);
    logic [63:0] expected;
    logic [63:0] got;
    byte unsigned frame[$];
    expected = ptp.old_correction + 64'(FR_W'(frame_departure_fr - ptp.header_fr));
    for (int index = 0; index < 8; index++) begin
      got[63-index*8-:8] = got_bytes[ptp.correction_at+index];
      expect_bytes[ptp.correction_at+index] = expected[63-index*8-:8];
    end
    check(got == expected, $sformatf(
          "correctionField %016h, expected %016h (old %016h)", got, expected, ptp.old_correction));
    ptp_checked++;
    if (frame_start_lane == 8) ptp_lane8[cfg.speed]++;
    else ptp_lane0[cfg.speed]++;
    if (!ptp.over_udp && frame_start_lane == 0 && cfg.speed == SPEED_25G) begin
      check(frame_start_wait < 2, $sformatf("lane-0 /S/ waited %0d cycles", frame_start_wait));
      if (frame_start_wait < 2) ptp_ethernet_lane0_wait[frame_start_wait]++;
    end
    if (!ptp.over_udp) return;
    ptp_udp_checked++;
    for (int index = 0; index < length; index++) frame.push_back(got_bytes[index]);
    if (ptp.checksum_zero) begin
      check(frame[ptp.checksum_at] == 0 && frame[ptp.checksum_at+1] == 0,
            "a zero UDP checksum changed");
    end else begin
      check(udp_sum(frame, ptp.udp_at
            ) == 16'hFFFF && {frame[ptp.checksum_at], frame[ptp.checksum_at+1]} != 16'h0000,
            $sformatf(
            "UDP checksum %02x%02x wrong, sum %04h, UDP at %0d",
            frame[ptp.checksum_at],
            frame[ptp.checksum_at+1],
            udp_sum(
                frame, ptp.udp_at
            ),
            ptp.udp_at
            ));
      expect_bytes[ptp.checksum_at]   = frame[ptp.checksum_at];
      expect_bytes[ptp.checksum_at+1] = frame[ptp.checksum_at+1];
    end
  endtask

  task automatic close_frame();
    expect_t entry;
    tg_zlib_buffer_t buffer;
    int unsigned crc;
    int payload_length;
    bit bytes_match;
    tg_tx_evt_t stat;
    if (frame_start_cycle < ignore_before) return;
    if (expect_queue.size() == 0) begin
      check(1'b0, $sformatf(
            "frame of %0d bytes started in cycle %0d was never sent",
            got_bytes.size(),
            frame_start_cycle
            ));
      return;
    end
    entry = expect_queue.pop_front();
    if (ptp_by_start) begin
      entry.ptp.ptp = entry.message && ptp_corr_at[(frame_start_cycle-4)%PTP_HISTORY];
    end
    payload_length = got_bytes.size() - 4;
    check(payload_length == entry.length, $sformatf(
          "length %0d, expected %0d", payload_length, entry.length));
    bytes_match = 1'b1;
    if (entry.ptp.ptp && payload_length == entry.length) begin
      check_ptp(entry.ptp, entry.length);
    end
    for (int index = 0; index < entry.length; index++) begin
      byte unsigned expected;
      expected = expect_bytes.pop_front();
      buffer[index] = expected;
      if (index < payload_length && got_bytes[index] != expected) bytes_match = 1'b0;
    end
    check(bytes_match, "frame bytes differ");
    if (!bytes_match && $test$plusargs("debug")) begin
      for (int index = 0; index < entry.length && index < payload_length + 4; index++) begin
        if (index >= payload_length || got_bytes[index] != buffer[index]) begin
          $display("  byte %0d got %02x expected %02x", index, got_bytes[index], buffer[index]);
        end
      end
    end
    crc = tg_zlib_crc32(buffer, entry.length);
    if (entry.err) crc = ~crc;
    if (payload_length >= 0) begin
      check(
          {got_bytes[payload_length+3], got_bytes[payload_length+2], got_bytes[payload_length+1],
             got_bytes[payload_length]} == crc,
          "FCS wrong");
    end
    check(saw_error == entry.err, "/E/ does not match the error flag");
    if (entry.start_cycle >= 0) begin
      check(frame_start_cycle == entry.start_cycle, $sformatf(
            "/S/ taken in cycle %0d, expected %0d", frame_start_cycle, entry.start_cycle));
      check(frame_start_lane == 8, "cut frame did not start in lane 8");
    end
    stat = '0;
    stat.valid = 1'b1;
    stat.len = LEN_W'(entry.length + 4);
    stat.stomped = entry.err;
    stat.cut = entry.cut;
    stat_due.push_back(stat);
    stat_due_cycle.push_back(cycle);
    frames_checked++;
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unit_rst_n <= 1'b0;
    else unit_rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (unit_rst_n) begin
      if (tx_stat_evt.valid) stat_queue.push_back(tx_stat_evt);
      while (stat_due.size() != 0 && stat_queue.size() != 0) begin
        tg_tx_evt_t got;
        tg_tx_evt_t want;
        got  = stat_queue.pop_front();
        want = stat_due.pop_front();
        void'(stat_due_cycle.pop_front());
        check(got.len == want.len && got.stomped == want.stomped && got.cut == want.cut,
              $sformatf(
              "transmit statistics event of %0d bytes, stomped %0d, cut %0d, expected %0d, %0d, %0d",
              got.len,
              got.stomped,
              got.cut,
              want.len,
              want.stomped,
              want.cut
              ));
      end
      if (stat_due.size() != 0 && cycle > stat_due_cycle[0] + 2) begin
        check(1'b0, "no transmit statistics event");
        void'(stat_due.pop_front());
        void'(stat_due_cycle.pop_front());
      end
      fifo_filled = (u_dut.u_fifo.occupancy_q >= FILLED_WORDS);
      ptp_corr_at[cycle%PTP_HISTORY] = cfg.ptp_corr;
      fast_at[cycle%PTP_HISTORY] = (cfg.speed == SPEED_25G);
      if (speed_drop_armed && cfg.speed == SPEED_10G) begin
        speed_drop_armed   = 1'b0;
        speed_drop_pending = 1'b1;
        speed_drop_cycle   = cycle;
      end
      if (u_dut.u_framer.abort_now) underrun_seen = 1'b1;
      if (pcs_tx_word.ctrl[0] && pcs_tx_word.data[7:0] == XGMII_START) begin
        if (!start_shown) start_shown_cycle = cycle;
        start_shown = 1'b1;
      end else begin
        start_shown = 1'b0;
      end
      if (pcs_tx_strobe) begin
        for (int lane = 0; lane < 16; lane++) begin
          logic [7:0] value;
          logic control;
          value   = pcs_tx_word.data[lane*8+:8];
          control = pcs_tx_word.ctrl[lane];
          if (!in_frame) begin
            if (control && value == XGMII_START) begin
              longint position;
              longint gap;
              position = word_count * 16 + lane;
              if (have_term) begin
                gap = position - last_term_position;
                if (gap < 5 + model_deficit) check(1'b0, $sformatf("gap %0d below the bound", gap));
                // A frame longer than the prefill threshold waits for it
                if (dic_exact && fifo_filled && expect_queue.size() != 0 &&
                    expect_queue[0].length + 16 < 16 * EGRESS_PREFILL_WORDS) begin
                  dic_gaps++;
                  if (position != ((last_term_position + 5 + model_deficit + 7) / 8) * 8) begin
                    dic_misses++;
                  end
                end
                model_deficit = (model_deficit + 12 - int'(gap) < 0) ? 0 :
                    model_deficit + 12 - int'(gap);
              end
              stamp_queue.push_back(
                  model_stamp(time_now, lane == 8, fast_at[(cycle-4)%PTP_HISTORY], cfg.tx_comp));
              if (lane == 0 && cycle > speed_drop_cycle && cycle <= speed_drop_cycle + 2) begin
                speed_drop_starts++;
              end
              if (stamp_queue[$].sec != time_now.sec) stamps_rolled++;
              frame_departure_fr = stamp_queue[$].fr;
              if (lane == 8) stamps_lane8++;
              else stamps_lane0++;
              in_frame = 1'b1;
              preamble_left = 7;
              saw_error = 1'b0;
              expect_term = 1'b0;
              got_bytes = {};
              frame_start_cycle = cycle;
              frame_start_lane = lane;
              frame_start_wait = cycle - start_shown_cycle;
              if (ptp_by_start && lane == 0 && cfg.speed == SPEED_25G &&
                  ptp_corr_at[(cycle-4)%PTP_HISTORY] != ptp_corr_at[(cycle-3)%PTP_HISTORY]) begin
                ptp_commit_edge[ptp_corr_at[(cycle-4)%PTP_HISTORY]]++;
              end
            end else if (!control || value != XGMII_IDLE) begin
              check(1'b0, $sformatf("lane %0d outside a frame is %02x/%0d", lane, value, control));
            end
          end else if (control && value == XGMII_TERM) begin
            in_frame = 1'b0;
            have_term = 1'b1;
            last_term_position = word_count * 16 + lane;
            if (preamble_left != 0 || expect_term == 1'b0 && saw_error) begin
              if (frame_start_cycle >= ignore_before) check(1'b0, "frame ended early");
            end else begin
              close_frame();
            end
          end else if (preamble_left > 0) begin
            if (control || value != ((preamble_left == 1) ? XGMII_SFD : XGMII_PREAMBLE)) begin
              check(1'b0, "bad preamble");
            end
            preamble_left--;
          end else if (!control) begin
            if (expect_term) check(1'b0, "data after /E/");
            got_bytes.push_back(value);
          end else if (value == XGMII_ERROR && !saw_error) begin
            saw_error   = 1'b1;
            expect_term = 1'b1;
          end else begin
            check(1'b0, $sformatf("control %02x inside a frame", value));
          end
        end
        word_count++;
      end
      if (cycle == stop_cycle) begin
        tg_tx_evt_t stat;
        stat = '0;
        stat.valid = 1'b1;
        stat.cut = victim_cut;
        if (in_frame) begin
          stat.stomped = 1'b1;
        end else begin
          stat.len = LEN_W'(victim_length + 4);
        end
        if (in_frame || frame_start_cycle >= victim_from) begin
          stat_due.push_back(stat);
          stat_due_cycle.push_back(cycle);
        end
      end
      if (u_dut.departure_valid) begin
        if (stamp_queue.size() == 0) begin
          check(1'b0, "departure stamp without a start");
        end else begin
          tg_departure_t expected;
          expected = stamp_queue.pop_front();
          check(u_dut.departure == expected, $sformatf(
                "departure stamp %0d.%09d+%0d fr %0h, expected %0d.%09d+%0d fr %0h",
                u_dut.departure.sec,
                u_dut.departure.ns,
                u_dut.departure.frac,
                u_dut.departure.fr,
                expected.sec,
                expected.ns,
                expected.frac,
                expected.fr
                ));
          stamps_checked++;
        end
      end
      cycle <= cycle + 1;
    end
    // A port that goes off drops the stamps in flight
    if (!unit_rst_n || u_dut.port_off) stamp_queue = {};
  end

  task automatic drain();
    int waited;
    waited = 0;
    while ((expect_queue.size() != 0 || paced_queue.size() != 0 || timed_queue.size() != 0 ||
            !egress_idle) && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    check(expect_queue.size() == 0, $sformatf(
          "%0d frames left over after draining", expect_queue.size()));
    repeat (20) @(posedge clk);
  endtask

  task automatic set_speed(input int strobes, input int phase_tx, input int phase_rx);
    strobes_per_33 = strobes;
    tx_phase = phase_tx;
    rx_phase = phase_rx;
    cfg.speed <= (strobes == 20) ? SPEED_25G : SPEED_10G;
    tx_comp = ($urandom_range(0, 3) == 0) ? 32'd0 : $urandom();
    if ($test$plusargs("debug"))
      $display("speed %0d/33 phases %0d %0d", strobes, phase_tx, phase_rx);
    @(posedge clk);
  endtask

  task automatic run_stored(input int frames, input tg_trailer_e trailer, input int stall);
    trailer_mode = trailer;
    source_stall_percent = stall;
    dic_gaps = 0;
    dic_misses = 0;
    for (int frame = 0; frame < frames; frame++) begin
      bit err;
      err = ($urandom_range(0, 9) == 0);
      // Jumbo frames wait for the prefill, so they join only the paced runs
      send_stored(pick_length(stall != 0), $urandom_range(0, 1), $urandom_range(0, 1), err);
      if (frame == 0) dic_exact = (stall == 0);
      while (paced_queue.size() > 600) @(posedge clk);
    end
    while (paced_queue.size() != 0) @(posedge clk);
    drain();
    dic_exact = 1'b0;
    if (stall == 0) begin
      check(dic_gaps > frames / 2, $sformatf(
            "too few back-to-back gaps: %0d of %0d frames", dic_gaps, frames));
      check(dic_misses == 0, $sformatf(
            "%0d of %0d gaps longer than the deficit idle count allows", dic_misses, dic_gaps));
    end
  endtask

  task automatic run_cut(input int frames, input tg_trailer_e trailer);
    trailer_mode = trailer;
    for (int frame = 0; frame < frames; frame++) begin
      int sof;
      int length;
      length = ($urandom_range(0, 3) == 0) ? $urandom_range(64, 70) : pick_length();
      if (length > 3000) length = 1518;
      sof = next_rx_valid(cycle + 2);
      send_cut(sof, length, $urandom_range(0, 1), $urandom_range(0, 1), ($urandom_range(0, 7
               ) == 0));
      drain();
    end
  endtask

  // A 64-byte with_tag frame leaves an untagging port as 64 bytes
  task automatic run_untag_pad();
    byte unsigned frame_bytes[$];
    byte unsigned out_bytes[$];
    tg_hdr_t header;
    trailer_mode = TRAILER_OFF;
    build_frame(frame_bytes, 64, 1'b1);
    header = random_header();
    edit_frame(frame_bytes, 1'b1, TRAILER_OFF, header, 0, out_bytes);
    check(out_bytes.size() == 60, "reference model does not pad to 60");
    send_stored(64, 1'b1, 1'b1, 1'b0);
    drain();
    send_cut(next_rx_valid(cycle + 2), 64, 1'b1, 1'b1, 1'b0);
    drain();
  endtask

  // Soft reset, disable or block reset in mid-frame, then clean frames; the
  // first may arrive in the first cycle after the release
  task automatic run_reset(input int kind, input bit first_cycle);
    tg_xout_t beats[$];
    byte unsigned frame_bytes[$];
    byte unsigned out_bytes[$];
    tg_hdr_t header;
    int cut_point;
    int remaining;
    trailer_mode = tg_trailer_e'($urandom_range(0, 2));
    source_stall_percent = 0;
    build_frame(frame_bytes, $urandom_range(300, 1518), 1'b0);
    header = random_header();
    frame_beats(frame_bytes, header, 1'b0, 1'b0, 1'b0, 1, cycle, beats);
    cut_point = $urandom_range(2, beats.size() - 2);
    ignore_before = 32'h7FFF_FFFF;
    victim_from = cycle;
    edit_frame(frame_bytes, 1'b0, trailer_mode, header, 1, out_bytes);
    victim_length = out_bytes.size();
    victim_cut = 1'b0;
    for (int index = 0; index < beats.size(); index++) paced_queue.push_back(beats[index]);

    // Let the frame start on the wire, then stop it part way
    while (beats.size() - paced_queue.size() < cut_point) @(posedge clk);
    repeat ($urandom_range(0, 40)) @(posedge clk);
    if (kind == 0) ctl.soft_reset <= 1'b1;
    else if (kind == 1) ctl.enable <= 1'b0;
    else rst_n <= 1'b0;
    if (kind != 2) stop_cycle = cycle + 1;
    remaining = paced_queue.size() / 2;
    if (kind == 2) repeat (remaining) @(posedge clk);
    else while (paced_queue.size() > remaining) @(posedge clk);
    source_hold = 1'b1;
    if (first_cycle) begin
      paced_queue = {};
      repeat (BEAT_DELAY + 2) @(posedge clk);
    end
    repeat ($urandom_range(5, 30)) @(posedge clk);
    ctl.enable <= 1'b1;
    ctl.soft_reset <= 1'b0;
    rst_n <= 1'b1;
    if (kind == 2) @(posedge clk);
    in_frame = 1'b0;
    have_term = 1'b0;
    model_deficit = 0;
    ignore_before = cycle + 1;
    expect_queue = {};
    expect_bytes = {};
    // The event of the stopped copy may come in this very cycle, so the
    // queues are kept over a stop and cleared only after a block reset
    if (kind == 2) begin
      stat_queue = {};
      stat_due = {};
      stat_due_cycle = {};
    end

    if (first_cycle) begin
      // A short frame whose header comes in the first cycle after the release
      build_frame(frame_bytes, $urandom_range(64, 200), 1'b1);
      header = random_header();
      frame_beats(frame_bytes, header, 1'b1, 1'b0, 1'b0, 2, cycle, beats);
      expect_frame(frame_bytes, header, 1'b1, 1'b0, 1'b0, 2, -1);
      for (int index = 0; index < beats.size(); index++) begin
        timed_queue.push_back(beats[index]);
        timed_cycle.push_back(cycle + ((kind == 2) ? 0 : 1) + index);
      end
      while (timed_queue.size() != 0) @(posedge clk);
      source_hold = 1'b0;
    end else begin
      // The rest of the cut frame arrives after the release and is dropped
      source_hold = 1'b0;
      while (paced_queue.size() != 0) @(posedge clk);
      repeat (BEAT_DELAY + 2) @(posedge clk);
    end
    for (int frame = 0; frame < 4; frame++) begin
      send_stored(pick_length(), $urandom_range(0, 1), $urandom_range(0, 1), 1'b0);
    end
    drain();
  endtask

  // Soft reset while a cut-through frame is on the wire; its last beats
  // arrive after the release and are dropped
  task automatic run_reset_cut();
    int sof;
    int hold;
    trailer_mode = TRAILER_OFF;
    ignore_before = 32'h7FFF_FFFF;
    victim_from = cycle;
    sof = next_rx_valid(cycle + 2);
    send_cut(sof, $urandom_range(300, 1518), $urandom_range(0, 1), $urandom_range(0, 1), 1'b0);
    victim_length = expect_queue[0].length;
    victim_cut = 1'b1;
    hold = $urandom_range(20, 60);
    while (cycle < sof + hold) @(posedge clk);
    ctl.soft_reset <= 1'b1;
    stop_cycle = cycle + 1;
    repeat ($urandom_range(3, 20)) @(posedge clk);
    ctl.soft_reset <= 1'b0;
    ignore_before = cycle + 1;
    expect_queue = {};
    expect_bytes = {};
    while (timed_queue.size() != 0) @(posedge clk);
    repeat (BEAT_DELAY + 2) @(posedge clk);
    for (int frame = 0; frame < 3; frame++) begin
      send_stored(pick_length(), $urandom_range(0, 1), $urandom_range(0, 1), 1'b0);
    end
    drain();
    sof = next_rx_valid(cycle + 2);
    send_cut(sof, $urandom_range(64, 1518), $urandom_range(0, 1), $urandom_range(0, 1), 1'b0);
    drain();
  endtask

  // PTP event messages with the correction on; every frame is checked for
  // its correctionField and UDP checksum
  task automatic run_ptp(input string label, input int frames, input int kind, input bit cut);
    int failed_before;
    int checked_before;
    bit underrun_before;
    // Each case starts clean, so one that fails does not spill into the next
    expect_queue = {};
    expect_bytes = {};
    stat_queue = {};
    stat_due = {};
    stat_due_cycle = {};
    failed_before = failed;
    checked_before = ptp_checked;
    underrun_before = underrun_seen;
    underrun_seen = 1'b0;
    source_stall_percent = 0;
    cfg.ptp_corr <= 1'b1;
    @(posedge clk);
    check(cfg.ptp_corr, "PTP correction setting not taken");
    // The editor takes the trailer mode at each header, so stored frames keep one
    trailer_mode = tg_trailer_e'($urandom_range(0, 2));
    for (int frame = 0; frame < frames; frame++) begin
      int length;
      if (cut) trailer_mode = tg_trailer_e'($urandom_range(0, 2));
      // Kind 3 mixes in short frames that are not PTP
      ptp_kind = (kind == 0) ? $urandom_range(1, 2) : (kind == 3) ? $urandom_range(0, 2) : kind;
      length   = $urandom_range(64, 200);
      if (cut) begin
        send_cut(next_rx_valid(cycle + 2), length, $urandom_range(0, 1), $urandom_range(0, 1),
                 ptp_truncate);
        drain();
      end else begin
        send_stored(length, $urandom_range(0, 1), $urandom_range(0, 1), ptp_truncate);
        if ($urandom_range(0, 3) == 0) drain();
      end
    end
    ptp_kind = 0;
    drain();
    cfg.ptp_corr <= 1'b0;
    if ($test$plusargs("debug")) $display("frames checked so far %0d", frames_checked);
    $display("egress: PTP %s: %0d frames checked, %0d failures%s", label,
             ptp_checked - checked_before, failed - failed_before,
             underrun_seen ? ", ran out of data" : "");
    underrun_seen = underrun_seen || underrun_before;
  endtask

  // Stored messages queue while commits toggle the correction every few
  // cycles, so a lane-0 /S/ often meets a strobe whose set differs from that
  // of the cycle after. Its second word, with correctionField, must still go
  // with that strobe.
  task automatic run_ptp_commit(input string label, input int frames, input int kind);
    int failed_before;
    int checked_before;
    bit underrun_before;
    expect_queue = {};
    expect_bytes = {};
    stat_queue = {};
    stat_due = {};
    stat_due_cycle = {};
    failed_before = failed;
    checked_before = ptp_checked;
    underrun_before = underrun_seen;
    underrun_seen = 1'b0;
    source_stall_percent = 0;
    trailer_mode = TRAILER_OFF;
    ptp_by_start = 1'b1;
    commit_toggle = 1'b1;
    fork
      while (commit_toggle) begin
        repeat ($urandom_range(3, 12)) @(posedge clk);
        cfg.ptp_corr <= !cfg.ptp_corr;
      end
    join_none
    for (int frame = 0; frame < frames; frame++) begin
      ptp_kind = (kind == 0) ? $urandom_range(1, 2) : kind;
      send_stored($urandom_range(64, 200), $urandom_range(0, 1), $urandom_range(0, 1), 1'b0);
      while (paced_queue.size() > 200) @(posedge clk);
    end
    ptp_kind = 0;
    drain();
    commit_toggle = 1'b0;
    repeat (16) @(posedge clk);
    cfg.ptp_corr <= 1'b0;
    repeat (8) @(posedge clk);
    ptp_by_start = 1'b0;
    $display("egress: PTP %s: %0d frames checked, %0d failures%s", label,
             ptp_checked - checked_before, failed - failed_before,
             underrun_seen ? ", ran out of data" : "");
    underrun_seen = underrun_seen || underrun_before;
  endtask

  // Commits that lower the speed to 10G while stored messages queue at 25G.
  // A lane-0 /S/ loaded just before the commit leaves on the 25G pattern
  // while no set is known early.
  task automatic run_ptp_speed_drop(input int rounds);
    int failed_before;
    int checked_before;
    bit underrun_before;
    failed_before = failed;
    checked_before = ptp_checked;
    underrun_before = underrun_seen;
    underrun_seen = 1'b0;
    source_stall_percent = 0;
    trailer_mode = TRAILER_OFF;
    for (int round = 0; round < rounds; round++) begin
      set_speed(20, $urandom_range(0, 32), 0);
      cfg.ptp_corr <= 1'b1;
      repeat (8) @(posedge clk);
      for (int frame = 0; frame < 8; frame++) begin
        ptp_kind = $urandom_range(1, 2);
        send_stored($urandom_range(64, 120), $urandom_range(0, 1), $urandom_range(0, 1), 1'b0);
      end
      ptp_kind = 0;
      repeat ($urandom_range(30, 80)) @(posedge clk);
      speed_drop_armed = 1'b1;
      cfg.speed <= SPEED_10G;
      drain();
      check(!speed_drop_pending, "transmit pattern never moved to 10G");
    end
    cfg.ptp_corr <= 1'b0;
    $display("egress: PTP 25G to 10G commits: %0d frames checked, %0d failures%s",
             ptp_checked - checked_before, failed - failed_before,
             underrun_seen ? ", ran out of data" : "");
    underrun_seen = underrun_seen || underrun_before;
  endtask

  task automatic run_commit_cases();
    ptp_commit_edge = '{0, 0};
    set_speed(20, 0, 0);
    run_ptp_commit("25G commits, Ethernet", 300, 1);
    set_speed(20, 9, 20);
    run_ptp_commit("25G commits, mixed", 200, 0);
    set_speed(8, 0, 5);
    run_ptp_commit("10G commits, mixed", 100, 0);
    speed_drop_starts = 0;
    run_ptp_speed_drop(80);
    // Lane-0 starts taken one or two cycles after the commit reached the egress
    check(speed_drop_starts > 3, $sformatf(
          "only %0d lane-0 starts just after a commit down to 10G", speed_drop_starts));
    $display("egress: lane-0 starts just after a commit down to 10G: %0d", speed_drop_starts);
    // Both ways of the toggle at the strobe that takes a lane-0 /S/
    check(ptp_commit_edge[0] > 5 && ptp_commit_edge[1] > 5, $sformatf(
          "25G lane-0 starts between differing sets, taking off/on: %0d/%0d",
          ptp_commit_edge[0],
          ptp_commit_edge[1]
          ));
    $display("egress: 25G lane-0 starts between differing sets, taking off/on: %0d/%0d",
             ptp_commit_edge[0], ptp_commit_edge[1]);
  endtask

  // Runts, marked bad by the receive side, with and without a tag
  task automatic run_runts(input int frames);
    source_stall_percent = 0;
    for (int frame = 0; frame < frames; frame++) begin
      trailer_mode = tg_trailer_e'($urandom_range(0, 2));
      send_stored($urandom_range(1, 63), $urandom_range(0, 1), $urandom_range(0, 1), 1'b1);
      drain();
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    ctl.enable = 1'b1;
    ctl.soft_reset = 1'b0;
    cfg = '0;
    cfg.speed = SPEED_25G;
    cfg.trailer = TRAILER_OFF;
    trailer_mode = TRAILER_OFF;
    tod_sec = {16'($urandom()), $urandom()};
    tod_ns = $urandom_range(0, 999_999_999);
    tod_frac = $urandom();
    fr_full = {16'hFFFF, $urandom(), $urandom()};
    tx_comp = $urandom();
    rollover_every = 3000;
    stamps_checked = 0;
    ptp_kind = 0;
    ptp_truncate = 1'b0;
    ptp_by_start = 1'b0;
    commit_toggle = 1'b0;
    ptp_commit_edge = '{0, 0};
    speed_drop_armed = 1'b0;
    speed_drop_pending = 1'b0;
    speed_drop_cycle = -100;
    speed_drop_starts = 0;
    pending_ptp = '{default: 0};
    ptp_checked = 0;
    ptp_udp_checked = 0;
    ptp_lane0 = '{0, 0};
    ptp_lane8 = '{0, 0};
    ptp_ethernet_lane0_wait = '{0, 0};
    stamps_rolled = 0;
    stamps_lane0 = 0;
    stamps_lane8 = 0;
    global_cfg = '0;
    global_cfg.device_id = 8'($urandom());
    ignore_before = 0;
    stop_cycle = -1;
    victim_from = 0;
    victim_length = 0;
    victim_cut = 1'b0;
    dic_exact = 1'b0;
    model_deficit = 0;
    word_count = 0;
    have_term = 1'b0;
    in_frame = 1'b0;
    frames_checked = 0;
    underrun_seen = 1'b0;
    source_hold = 1'b0;
    source_stall_percent = 0;
    room_pipe = '0;
    for (int stage = 0; stage < BEAT_DELAY; stage++) beat_pipe[stage] = '0;
    xbar_egress_beat  = '0;
    arb_egress_launch = '0;
    set_speed(20, 0, 0);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    if (!$test$plusargs("commit_only")) begin
      if (!$test$plusargs("ptp_only")) run_regression();
      run_ptp_cases();
    end
    run_commit_cases();

    check(!underrun_seen, "a frame ran out of data on the wire");
    $display("egress: %0d departure stamps checked, %0d across a second", stamps_checked,
             stamps_rolled);
    $display("egress: %0d frames checked", frames_checked);
    $display("egress: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "egress: failures");
    $finish;
  end

  task automatic run_regression();
    set_speed(20, 0, 0);
    run_untag_pad();
    run_stored(150, TRAILER_OFF, 0);
    run_stored(100, TRAILER_APPEND, 30);
    run_stored(100, TRAILER_REPLACE, 0);
    run_cut(80, TRAILER_OFF);
    run_cut(40, TRAILER_APPEND);
    run_cut(40, TRAILER_REPLACE);
    set_speed(8, 0, 5);
    run_untag_pad();
    run_stored(100, TRAILER_OFF, 50);
    run_stored(60, TRAILER_REPLACE, 0);
    run_cut(80, TRAILER_OFF);
    run_cut(40, TRAILER_REPLACE);
    set_speed(8, 17, 3);
    run_cut(40, TRAILER_APPEND);
    set_speed(20, 9, 20);
    run_cut(40, TRAILER_OFF);
    run_runts(60);
    // Every phase of the receive pattern against the transmit pattern
    for (int phase = 0; phase < 33; phase++) begin
      set_speed(8, 0, phase);
      run_cut(6, tg_trailer_e'(phase % 3));
      set_speed(20, 0, phase);
      run_cut(6, tg_trailer_e'(phase % 3));
    end
    set_speed(20, 9, 20);
    for (int round = 0; round < 12; round++) run_reset(round % 3, round >= 6);
    for (int round = 0; round < 6; round++) run_reset_cut();
    set_speed(8, 0, 0);
    for (int round = 0; round < 6; round++) run_reset_cut();

    check(stamps_checked > 1000 && stamps_rolled > 10 && stamps_lane0 > 100 && stamps_lane8 > 100,
          $sformatf(
          "departure stamps: %0d checked, %0d across a second, lanes 0/8: %0d/%0d",
          stamps_checked,
          stamps_rolled,
          stamps_lane0,
          stamps_lane8
          ));
  endtask

  task automatic run_ptp_cases();
    set_speed(20, 0, 0);
    run_ptp("25G stored Ethernet", 60, 1, 1'b0);
    run_ptp("25G stored UDP", 60, 2, 1'b0);
    run_ptp("25G cut Ethernet", 40, 1, 1'b1);
    run_ptp("25G cut UDP", 40, 2, 1'b1);
    set_speed(20, 9, 20);
    run_ptp("25G mixed, other phases", 80, 0, 1'b0);
    run_ptp("25G cut mixed, other phases", 60, 0, 1'b1);
    run_ptp("25G stored, other frames between", 120, 3, 1'b0);
    // Every phase of the transmit pattern, so /S/ meets each strobe spacing
    // after the framer is ready
    for (int phase = 0; phase < 33; phase++) begin
      set_speed(20, phase, (phase * 7) % 33);
      run_ptp($sformatf("25G phase %0d", phase), 8, 0, phase % 2 == 1);
      set_speed(8, phase, (phase * 5) % 33);
      run_ptp($sformatf("10G phase %0d", phase), 8, 0, phase % 2 == 1);
    end
    set_speed(8, 0, 5);
    run_ptp("10G stored Ethernet", 60, 1, 1'b0);
    run_ptp("10G stored UDP", 60, 2, 1'b0);
    run_ptp("10G cut Ethernet", 40, 1, 1'b1);
    run_ptp("10G cut UDP", 40, 2, 1'b1);
    set_speed(8, 17, 3);
    run_ptp("10G mixed, other phases", 80, 0, 1'b0);
    run_ptp("10G cut mixed, other phases", 60, 0, 1'b1);
    run_ptp("10G stored, other frames between", 120, 3, 1'b0);
    run_ptp("10G cut, other frames between", 60, 3, 1'b1);
    ptp_truncate = 1'b1;
    run_ptp("10G stored, cut short and bad", 60, 0, 1'b0);
    run_ptp("10G cut, cut short and bad", 40, 0, 1'b1);
    ptp_truncate = 1'b0;
    check(ptp_checked > 300 && ptp_udp_checked > 100, $sformatf(
          "only %0d PTP frames checked, %0d over UDP", ptp_checked, ptp_udp_checked));
    // Both start lanes at both speeds with the correction on
    check(
        ptp_lane0[SPEED_10G] > 50 && ptp_lane8[SPEED_10G] > 50 && ptp_lane0[SPEED_25G] > 50 &&
          ptp_lane8[SPEED_25G] > 50,
        $sformatf(
        "PTP frames in lanes 0/8: %0d/%0d at 10G, %0d/%0d at 25G",
        ptp_lane0[SPEED_10G],
        ptp_lane8[SPEED_10G],
        ptp_lane0[SPEED_25G],
        ptp_lane8[SPEED_25G]
        ));
    $display("egress: PTP frames in lanes 0/8: %0d/%0d at 10G, %0d/%0d at 25G",
             ptp_lane0[SPEED_10G], ptp_lane8[SPEED_10G], ptp_lane0[SPEED_25G],
             ptp_lane8[SPEED_25G]);
    // Messages over Ethernet at 25G in lane 0, at both strobes that can follow the load
    check(ptp_ethernet_lane0_wait[0] > 10 && ptp_ethernet_lane0_wait[1] > 10, $sformatf(
          "25G lane-0 messages over Ethernet by wait: %0d/%0d",
          ptp_ethernet_lane0_wait[0],
          ptp_ethernet_lane0_wait[1]
          ));
    $display("egress: 25G lane-0 Ethernet messages, /S/ one or two cycles after its load: %0d/%0d",
             ptp_ethernet_lane0_wait[0], ptp_ethernet_lane0_wait[1]);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("egress: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "egress: watchdog expired");
  end

endmodule
