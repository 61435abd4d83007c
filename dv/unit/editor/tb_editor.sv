// Editor testbench: frame parse fields against a reference parse of each frame,
// and the transparent clock arithmetic against an independent model
module tb_editor;
  import tg_pkg::*;
  import tg_egress_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned FRAMES = 4000;

  logic clk;
  logic rst_n;
  int cycle;
  int unsigned seed;
  int passed;
  int failed;

  tg_egress_entry_t fifo_head;
  logic fifo_head_valid;
  logic fifo_pop;
  logic desc_valid;
  tg_frame_desc_t desc;
  logic desc_ready;
  logic payload_valid;
  tg_beat_t payload;
  logic payload_ready;
  logic editor_idle;
  logic editor_in_body;
  // Launch and lane hints only matter with the correction on
  /* verilator lint_off UNUSEDSIGNAL */
  logic editor_launch_ok;
  logic editor_lane8_ok;
  logic [WORD_CNT_W-1:0] editor_prefill_words;
  // The /S/ is taken before any end, so no word is offered
  logic payload_offer;
  /* verilator lint_on UNUSEDSIGNAL */
  // One /S/ a frame, as the framer would take it, keeps the departure queue in step
  logic start_taken;

  tg_editor u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .editor_flush(1'b0),
      .tx_history('0),
      .start_gap(1'b0),
      .start_waiting(1'b0),
      .start_taken(start_taken),
      .start_lane8(1'b0),
      .port_speed(SPEED_10G),
      .tx_comp(32'd0),
      .fr_now('0),
      .fr_ahead('0),
      .fifo_head(fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_pop(fifo_pop),
      .desc_valid(desc_valid),
      .desc(desc),
      .desc_ready(desc_ready),
      .payload_valid(payload_valid),
      .payload(payload),
      .payload_offer(payload_offer),
      .payload_ready(payload_ready),
      .editor_idle(editor_idle),
      .editor_in_body(editor_in_body),
      .editor_launch_ok(editor_launch_ok),
      .editor_lane8_ok(editor_lane8_ok),
      .editor_prefill_words(editor_prefill_words)
  );

  // Transparent clock arithmetic alone
  logic patch_frame_start;
  logic [FR_W-1:0] patch_frame_fr;
  logic patch_frame_end;
  logic patch_start_taken;
  logic patch_start_lane8;
  tg_speed_e patch_speed;
  logic [31:0] patch_tx_comp;
  logic [FR_W-1:0] patch_fr_now;
  logic [FR_W-1:0] patch_fr_ahead;
  logic patch_capture;
  logic [63:0] patch_old_correction;
  logic [15:0] patch_old_checksum;
  logic patch_ready;
  logic patch_checksum_ready;
  logic [63:0] patch_new_correction;
  logic [15:0] patch_new_checksum;

  tg_ptp_patch u_patch (
      .clk(clk),
      .rst_n(rst_n),
      .patch_flush(1'b0),
      .frame_start(patch_frame_start),
      .frame_fr(patch_frame_fr),
      .frame_end(patch_frame_end),
      .start_taken(patch_start_taken),
      .start_lane8(patch_start_lane8),
      .port_speed(patch_speed),
      .tx_comp(patch_tx_comp),
      .aged_speed(patch_speed),
      .aged_comp(patch_tx_comp),
      .fr_now(patch_fr_now),
      .fr_ahead(patch_fr_ahead),
      .capture_valid(patch_capture),
      .old_correction(patch_old_correction),
      .old_checksum(patch_old_checksum),
      .correction_ready(patch_ready),
      .checksum_ready(patch_checksum_ready),
      .new_correction(patch_new_correction),
      .new_checksum(patch_new_checksum)
  );

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference parse of the first 64 bytes
  typedef struct {
    bit vlan_present;
    bit ethertype_seen;
    int ethertype;
    bit ipv4;
    int ihl;
    bit udp;
    bit dport_seen;
    int dport;
    bit ptp_event;
    bit ptp_over_udp;
    int message;
    int correction_offset;
    int checksum_offset;
  } model_parse_t;

  function automatic model_parse_t model_parse(input byte unsigned frame_bytes[$]);
    model_parse_t result;
    int seen;
    int l3;
    int l4;
    int ptp;
    bit eth_ptp;
    bit udp_ptp;
    result = '{default: 0};
    seen = (frame_bytes.size() < 64) ? frame_bytes.size() : 64;
    result.vlan_present = (seen >= 14) && frame_bytes[12] == 8'h81 && frame_bytes[13] == 8'h00;
    l3 = result.vlan_present ? 18 : 14;
    result.ethertype_seen = (seen >= l3);
    if (result.ethertype_seen) result.ethertype = {frame_bytes[l3-2], frame_bytes[l3-1]};
    result.ihl = (seen >= l3 + 2) ? int'(frame_bytes[l3]) % 16 : 0;
    result.ipv4 = result.ethertype_seen && result.ethertype == 'h0800 && seen >= l3 + 2 &&
        frame_bytes[l3] / 16 == 4 && result.ihl >= 5;
    result.udp = result.ipv4 && seen >= l3 + 10 && frame_bytes[l3+9] == 17;
    l4 = l3 + 4 * result.ihl;
    result.dport_seen = result.udp && seen >= l4 + 4;
    if (result.dport_seen) result.dport = {frame_bytes[l4+2], frame_bytes[l4+3]};
    eth_ptp = result.ethertype_seen && result.ethertype == 'h88F7;
    udp_ptp = result.dport_seen && result.dport == 319;
    ptp = eth_ptp ? l3 : l4 + 8;
    result.ptp_event = (eth_ptp || udp_ptp) && seen >= ptp + 2 && frame_bytes[ptp+1] % 16 == 2 &&
        frame_bytes[ptp] % 16 <= 3;
    result.ptp_over_udp = !eth_ptp;
    if (result.ptp_event) result.message = frame_bytes[ptp] % 16;
    result.correction_offset = ptp + 8;
    result.checksum_offset   = l4 + 6;
    return result;
  endfunction

  // Frames of every kind the parser tells apart
  function automatic void build_frame(output byte unsigned frame_bytes[$], output string kind);
    int length;
    int pick;
    int l3;
    int l4;
    int ihl;
    bit vlan_present;
    frame_bytes = {};
    pick = $urandom_range(0, 99);
    length = ($urandom_range(0, 9) == 0) ? $urandom_range(1, 63) : $urandom_range(64, 200);
    for (int index = 0; index < length; index++) frame_bytes.push_back(8'($urandom()));
    if (length < 20) begin
      kind = "short";
      return;
    end
    vlan_present = $urandom_range(0, 1);
    if (vlan_present) begin
      frame_bytes[12] = 8'h81;
      frame_bytes[13] = 8'h00;
    end else if (frame_bytes[12] == 8'h81) begin
      frame_bytes[12] = 8'h86;
    end
    l3 = vlan_present ? 18 : 14;
    if (pick < 10) begin
      kind = "random";
      return;
    end
    if (pick < 30) begin
      kind = "ethernet ptp";
      {frame_bytes[l3-2], frame_bytes[l3-1]} = 16'h88F7;
      frame_bytes[l3] = {
        4'($urandom()), ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'($urandom_range(0, 3))
      };
      frame_bytes[l3+1] = {4'($urandom()), ($urandom_range(0, 7) == 0) ? 4'($urandom()) : 4'd2};
      return;
    end
    kind = "ipv4";
    {frame_bytes[l3-2], frame_bytes[l3-1]} = 16'h0800;
    ihl = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 15) : 5;
    frame_bytes[l3] = {($urandom_range(0, 15) == 0) ? 4'd6 : 4'd4, 4'(ihl)};
    if (frame_bytes.size() > l3 + 9) frame_bytes[l3+9] = ($urandom_range(0, 5) == 0) ? 8'd6 : 8'd17;
    l4 = l3 + 4 * ihl;
    if (pick < 50 || frame_bytes.size() < l4 + 10) return;
    kind = "udp ptp";
    {frame_bytes[l4+2], frame_bytes[l4+3]} = ($urandom_range(0, 5) == 0) ? 16'd320 : 16'd319;
    frame_bytes[l4+8] = {
      4'($urandom()), ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'($urandom_range(0, 3))
    };
    frame_bytes[l4+9] = {4'($urandom()), ($urandom_range(0, 7) == 0) ? 4'($urandom()) : 4'd2};
  endfunction

  // Beat source with random gaps
  tg_egress_entry_t beat_queue[$];
  bit popped;
  int gap_percent;

  always @(negedge clk) begin
    if (popped) void'(beat_queue.pop_front());
    popped = 1'b0;
    fifo_head_valid <= (beat_queue.size() != 0) && ($urandom_range(0, 99) >= gap_percent);
    fifo_head <= (beat_queue.size() != 0) ? beat_queue[0] : '0;
    payload_ready <= ($urandom_range(0, 99) >= gap_percent);
    desc_ready <= 1'b1;
  end

  // Results are checked in the cycle after the end beat is taken
  model_parse_t expect_queue[$];
  string kind_queue[$];
  bit check_now;
  int ptp_frames;
  int udp_ptp_frames;
  int frames_checked;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      check_now <= 1'b0;
      start_taken <= fifo_pop && fifo_head.beat.hdr;
      if (fifo_pop) begin
        popped = 1'b1;
        if (!fifo_head.beat.hdr && fifo_head.beat.eop) check_now <= 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (check_now) begin
      model_parse_t expected;
      tg_egress_parse_t got;
      string kind;
      got = u_dut.parse;
      expected = expect_queue.pop_front();
      kind = kind_queue.pop_front();
      check(got.vlan_tagged == expected.vlan_present, {kind, ": VLAN tag"});
      if (expected.ethertype_seen)
        check(int'(got.ethertype) == expected.ethertype, {kind, ": EtherType"});
      check(got.ipv4 == expected.ipv4, {kind, ": IPv4"});
      if (expected.ipv4) begin
        check(int'(got.ihl) == expected.ihl, {kind, ": IHL"});
        check(got.udp == expected.udp, {kind, ": UDP"});
      end
      if (expected.dport_seen) check(int'(got.udp_dport) == expected.dport, {kind, ": UDP port"});
      check(got.ptp_event == expected.ptp_event, {kind, ": PTP event"});
      if (expected.ptp_event) begin
        ptp_frames++;
        if (expected.ptp_over_udp) udp_ptp_frames++;
        check(got.ptp_over_udp == expected.ptp_over_udp, {kind, ": PTP transport"});
        check(int'(got.ptp_message) == expected.message, {kind, ": messageType"});
        check(int'(got.correction_offset) == expected.correction_offset, {
              kind, ": correctionField offset"});
        if (expected.ptp_over_udp) begin
          check(int'(got.checksum_offset) == expected.checksum_offset, {
                kind, ": UDP checksum offset"});
        end
      end
      frames_checked++;
    end
  end

  task automatic send_frame();
    byte unsigned frame_bytes[$];
    string kind;
    tg_egress_entry_t entry;
    int words;
    build_frame(frame_bytes, kind);
    expect_queue.push_back(model_parse(frame_bytes));
    kind_queue.push_back(kind);
    entry = '0;
    entry.beat.hdr = 1'b1;
    entry.beat.nbytes = 5'd16;
    beat_queue.push_back(entry);
    words = (frame_bytes.size() + 15) / 16;
    for (int word = 0; word < words; word++) begin
      entry.beat = '0;
      entry.beat.sop = (word == 0);
      entry.beat.eop = (word == words - 1);
      entry.beat.nbytes = entry.beat.eop ? NBYTES_W'(frame_bytes.size() - word * 16) : 5'd16;
      for (int index = 0; index < 16; index++) begin
        entry.beat.data[index*8+:8] = (word * 16 + index < frame_bytes.size()) ?
            frame_bytes[word*16+index] : 8'($urandom());
      end
      beat_queue.push_back(entry);
    end
  endtask

  // Free-running time with its hidden fraction, 2^-32 ns
  logic [63:0] patch_clock;
  localparam logic [63:0] CLOCK_STEP = {24'd0, INCR_NS_RESET, INCR_FRAC_RESET};

  function automatic logic [FR_W-1:0] fr_at(input int unsigned cycles);
    return FR_W'((patch_clock + 64'(cycles) * CLOCK_STEP) >> 16);
  endfunction

  // RFC 1624 update of the checksum over the four 16-bit words of the field
  function automatic logic [15:0] model_checksum(
      input logic [15:0] checksum, input logic [63:0] old_field, input logic [63:0] new_field);
    int unsigned sum;
    logic [15:0] word_value;
    logic [15:0] result;
    if (checksum == 16'h0000) return 16'h0000;
    word_value = ~checksum;
    sum = 32'(word_value);
    for (int word = 0; word < 4; word++) begin
      word_value = ~old_field[word*16+:16];
      sum += 32'(word_value);
      sum += 32'(new_field[word*16+:16]);
    end
    while (sum > 32'hFFFF) sum = (sum & 32'hFFFF) + (sum >> 16);
    result = ~16'(sum);
    return (result == 16'h0000) ? 16'hFFFF : result;
  endfunction

  // correctionField values around the carries of the sum
  function automatic logic [63:0] pick_correction(input int kind, input logic [FR_W-1:0] residence);
    case (kind)
      0: return 64'($urandom());
      1: return 64'hFFFF_FFFF_FFFF_FFFF - 64'(residence) + 64'($urandom_range(0, 2)) - 64'd1;
      2:
      return {
        16'($urandom()), 48'hFFFF_FFFF_FFFF - 48'(residence) + 48'($urandom_range(0, 2)) - 48'd1
      };
      3: return {$urandom(), 32'hFFFF_FFFF};
      4: return -64'({$urandom(), $urandom()} >> $urandom_range(1, 40));
      5: return {$urandom(), $urandom()};
      default: return 64'hFFFF_FFFF_FFFF_FFFF;
    endcase
  endfunction

  function automatic int max_of(input int first, input int second);
    return (first > second) ? first : second;
  endfunction

  int patch_trials;
  int patch_streamed;
  int patch_frozen;
  int patch_late;

  // One frame: header at cycle 0, old values at capture_at, /S/ at depart_at
  // (negative is before the header). The result must equal the model, and be
  // ready in the cycle after /S/ whenever /S/ comes at least two cycles after
  // the old values and four after the header. Otherwise, from the second
  // cycle after the header on, the correctionField must be ready two cycles
  // after the later of /S/ and the old values, and the checksum three after /S/
  // or two after the old values. A /S/ before that is taken from its stamp, and
  // old values that come four cycles later must still be used in two.
  task automatic patch_trial(input int capture_at, input int depart_at, input int kind);
    int first;
    int last;
    int ready_at;
    int checksum_at;
    logic [FR_W-1:0] header_fr;
    logic [FR_W-1:0] departure;
    logic [63:0] old_correction;
    logic [63:0] expected_correction;
    logic [15:0] expected_checksum;
    bit lane8;
    bit streamed;

    patch_speed = ($urandom_range(0, 1) == 1) ? SPEED_25G : SPEED_10G;
    patch_tx_comp = ($urandom_range(0, 2) == 0) ? 32'd0 : $urandom();
    lane8 = $urandom_range(0, 1);
    // Header stamps up to about 1 ms old, sometimes across the 48-bit wrap
    patch_clock = ($urandom_range(0, 3) == 0) ?
        64'hFFFF_FFFF_FF00_0000 - 64'($urandom()) : {$urandom(), $urandom()};
    header_fr = fr_at(0) - FR_W'($urandom_range(0, 1 << 30));
    departure = fr_at(32'(depart_at + 16)) + FR_W'(patch_tx_comp) +
        (!lane8 ? '0 : (patch_speed == SPEED_25G) ? FR_W'(LANE8_TIME_25G) : FR_W'(LANE8_TIME_10G));
    old_correction = pick_correction(kind, departure - header_fr);
    expected_correction = old_correction + 64'(FR_W'(departure - header_fr));
    patch_old_checksum = ($urandom_range(0, 7) == 0) ?
        16'h0000 : ($urandom_range(0, 7) == 0) ? 16'hFFFF : 16'($urandom_range(1, 16'hFFFF));
    expected_checksum = model_checksum(patch_old_checksum, old_correction, expected_correction);
    patch_old_correction = old_correction;
    streamed = (depart_at >= capture_at + 2) && (depart_at >= 4);

    // The offsets are registered from the settings, so these come first
    repeat (2) @(negedge clk);
    first = (depart_at < 0) ? depart_at : 0;
    last = (depart_at > capture_at) ? depart_at : capture_at;
    ready_at = -1;
    checksum_at = -1;
    for (int step = first - 8; step <= last + 12; step++) begin
      @(negedge clk);
      if (patch_ready && ready_at < 0 && step > depart_at && step > capture_at) ready_at = step;
      if (patch_checksum_ready && checksum_at < 0 && step > depart_at && step > capture_at) begin
        checksum_at = step;
      end
      patch_fr_now = fr_at(32'(step + 16));
      patch_fr_ahead = fr_at(32'(step + 16 + FR_AHEAD_CYCLES));
      patch_frame_start = (step == 0);
      patch_frame_fr = header_fr;
      patch_capture = (step == capture_at);
      patch_start_taken = (step == depart_at);
      patch_start_lane8 = (step == depart_at) && lane8;
      patch_frame_end = 1'b0;
    end
    @(negedge clk);
    patch_frame_start = 1'b0;
    patch_capture = 1'b0;
    patch_start_taken = 1'b0;
    check(ready_at >= 0, $sformatf("no result, capture %0d /S/ %0d", capture_at, depart_at));
    check(patch_new_correction == expected_correction, $sformatf(
          "correctionField %016h, model %016h (old %016h, capture %0d, /S/ %0d)",
          patch_new_correction,
          expected_correction,
          old_correction,
          capture_at,
          depart_at
          ));
    check(patch_new_checksum == expected_checksum, $sformatf(
          "checksum %04h, model %04h (old %04h, capture %0d, /S/ %0d)",
          patch_new_checksum,
          expected_checksum,
          patch_old_checksum,
          capture_at,
          depart_at
          ));
    if (streamed) begin
      check(ready_at == depart_at + 1 && checksum_at == depart_at + 1, $sformatf(
            "results in cycles %0d and %0d after /S/, expected the next (capture %0d, /S/ %0d)",
            ready_at - depart_at, checksum_at - depart_at, capture_at, depart_at));
      patch_streamed++;
    end else begin
      patch_frozen++;
    end
    if (!streamed && depart_at >= 2) begin
      check(ready_at == max_of(capture_at + 2, depart_at + 2) &&
            checksum_at == max_of(capture_at + 2, depart_at + 3), $sformatf(
            "results in cycles %0d and %0d (capture %0d, /S/ %0d)", ready_at, checksum_at,
            capture_at, depart_at));
      patch_late++;
    end else if (depart_at < 2 && capture_at >= depart_at + 4 && capture_at >= 3) begin
      check(ready_at == capture_at + 2 && checksum_at == capture_at + 2, $sformatf(
            "results in cycles %0d and %0d after the old values, expected the second (/S/ %0d)",
            ready_at - capture_at, checksum_at - capture_at, depart_at));
      patch_late++;
    end
    patch_frame_end = 1'b1;
    @(negedge clk);
    patch_frame_end = 1'b0;
    patch_trials++;
  endtask

  task automatic run_patch();
    patch_trials = 0;
    patch_streamed = 0;
    patch_frozen = 0;
    patch_late = 0;
    for (int round = 0; round < 3; round++) begin
      for (int kind = 0; kind < 7; kind++) begin
        for (int capture_at = 1; capture_at <= 9; capture_at++) begin
          for (int depart_at = -4; depart_at <= 12; depart_at++) begin
            patch_trial(capture_at, depart_at, kind);
          end
        end
      end
    end
    $display("editor: %0d correction trials, %0d from the streamed sum, %0d from the held residence",
             patch_trials, patch_streamed, patch_frozen);
    check(patch_streamed > 500 && patch_late > 300, $sformatf(
          "%0d streamed and %0d late trials", patch_streamed, patch_late));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    frames_checked = 0;
    ptp_frames = 0;
    udp_ptp_frames = 0;
    popped = 1'b0;
    check_now = 1'b0;
    start_taken = 1'b0;
    gap_percent = 0;
    fifo_head_valid = 1'b0;
    fifo_head = '0;
    payload_ready = 1'b1;
    desc_ready = 1'b1;
    patch_frame_start = 1'b0;
    patch_frame_fr = '0;
    patch_frame_end = 1'b0;
    patch_start_taken = 1'b0;
    patch_start_lane8 = 1'b0;
    patch_speed = SPEED_10G;
    patch_tx_comp = '0;
    patch_fr_now = '0;
    patch_fr_ahead = '0;
    patch_capture = 1'b0;
    patch_old_correction = '0;
    patch_old_checksum = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    run_patch();
    for (int frame = 0; frame < FRAMES; frame++) begin
      gap_percent = (frame < FRAMES / 2) ? 0 : 30;
      send_frame();
      while (beat_queue.size() > 40) @(posedge clk);
    end
    while (beat_queue.size() != 0 || !editor_idle) @(posedge clk);
    repeat (10) @(posedge clk);
    check(frames_checked == FRAMES, $sformatf("%0d of %0d frames checked", frames_checked, FRAMES));
    check(ptp_frames > FRAMES / 5, $sformatf("only %0d PTP event frames", ptp_frames));
    check(udp_ptp_frames > FRAMES / 20, $sformatf("only %0d PTP over UDP frames", udp_ptp_frames));
    $display("editor: %0d frames, %0d PTP event frames (%0d over UDP)", frames_checked, ptp_frames,
             udp_ptp_frames);
    $display("editor: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "editor: failures");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("editor: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "editor: watchdog expired");
  end

endmodule
