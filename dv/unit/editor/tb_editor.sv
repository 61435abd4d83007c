// Editor testbench: frame parse fields against a reference parse of each frame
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
  // The prefill threshold only matters to the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_CNT_W-1:0] editor_prefill_words;
  /* verilator lint_on UNUSEDSIGNAL */
  // One /S/ a frame, as the framer would take it, keeps the departure queue in step
  logic start_taken;

  tg_editor u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .editor_flush(1'b0),
      .trailer_mode(TRAILER_OFF),
      .device_id(8'h00),
      .ptp_enable(1'b0),
      .start_taken(start_taken),
      .start_lane8(1'b0),
      .port_speed(SPEED_10G),
      .tx_comp(32'd0),
      .fr_now('0),
      .fifo_head(fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_pop(fifo_pop),
      .desc_valid(desc_valid),
      .desc(desc),
      .desc_ready(desc_ready),
      .payload_valid(payload_valid),
      .payload(payload),
      .payload_ready(payload_ready),
      .editor_idle(editor_idle),
      .editor_in_body(editor_in_body),
      .editor_prefill_words(editor_prefill_words)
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
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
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
