// Framer testbench: byte stream, FCS, stomp, deficit idle count and launch cycles
module tb_framer;
  import tg_pkg::*;
  import tg_egress_pkg::*;
  import tg_zlib_dpi_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned STREAM_FRAMES = 1500;
  localparam int unsigned LAUNCH_FRAMES = 80;
  localparam int unsigned SHORT_FRAMES = 400;

  logic clk;
  logic rst_n;
  int cycle;
  int unsigned seed;
  int passed;
  int failed;

  // Stimulus and DUT ports
  logic framer_flush;
  tg_launch_t launch;
  logic desc_valid;
  tg_frame_desc_t desc;
  logic desc_ready;
  logic payload_valid;
  tg_beat_t payload;
  logic payload_ready;
  logic stored_ready;
  logic pcs_tx_strobe;
  tg_xgmii_t pcs_tx_word;
  tg_tx_evt_t tx_stat_evt;
  logic framer_idle;
  // The speed-change hold is run at the top level, where the egress speed moves
  /* verilator lint_off UNUSEDSIGNAL */
  logic hold_full;
  logic speed_hold_valid;
  logic [PORT_W-1:0] speed_hold_port;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_framer u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .framer_flush(framer_flush),
      .cycle_now(CYCLE_W'(cycle)),
      .launch(launch),
      .desc_valid(desc_valid),
      .desc(desc),
      .desc_ready(desc_ready),
      .payload_valid(payload_valid),
      .payload(payload),
      .payload_offer(1'b0),
      .payload_ready(payload_ready),
      .stored_ready(stored_ready),
      .stored_lane8_ready(stored_ready),
      .speed_fast_recent(1'b0),
      .hold_full(hold_full),
      .speed_hold_valid(speed_hold_valid),
      .speed_hold_port(speed_hold_port),
      .pcs_tx_strobe(pcs_tx_strobe),
      .pcs_tx_word(pcs_tx_word),
      .tx_stat_evt(tx_stat_evt),
      .framer_idle(framer_idle)
  );

  // Strobe pattern: strobes_per_33 of every 33 cycles, spread evenly
  int strobes_per_33;
  int strobe_phase;

  function automatic bit strobe_at(int at_cycle);
    return (((at_cycle + strobe_phase + 1) * strobes_per_33) / 33) !=
        (((at_cycle + strobe_phase) * strobes_per_33) / 33);
  endfunction

  function automatic int first_strobe_from(int at_cycle);
    int probe;
    probe = at_cycle;
    while (!strobe_at(probe)) probe++;
    return probe;
  endfunction

  // Queued stimulus, each item with the first cycle it may be offered
  tg_frame_desc_t desc_queue[$];
  int desc_release[$];
  tg_beat_t word_queue[$];
  int word_release[$];
  int launch_cycle;
  tg_launch_t launch_pending;
  int stored_release;

  // Expected frames
  typedef struct {
    int length;
    bit err;
    int start_cycle;
    int start_lane;
  } expect_t;
  expect_t expect_queue[$];
  byte unsigned expect_bytes[$];

  // Reference deficit idle count
  bit dic_exact;
  int model_deficit;
  longint last_term_position;
  bit have_term;
  longint gap_sum;
  int gap_count;
  int frames_seen;

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  // Payload words of one frame from its bytes
  task automatic queue_frame(input byte unsigned frame_bytes[$], input bit err,
                             input tg_frame_desc_t frame_desc, input int desc_at,
                             input int words_at, input int word_spacing, input int start_cycle,
                             input int start_lane);
    expect_t entry;
    int words;
    desc_queue.push_back(frame_desc);
    desc_release.push_back(desc_at);
    words = (frame_bytes.size() == 0) ? 1 : (frame_bytes.size() + 15) / 16;
    for (int word = 0; word < words; word++) begin
      tg_beat_t beat;
      beat = '0;
      beat.sop = (word == 0);
      beat.eop = (word == words - 1);
      beat.nbytes = (word == words - 1) ? NBYTES_W'(frame_bytes.size() - word * 16) : 5'd16;
      beat.err = beat.eop && err;
      for (int index = 0; index < 16; index++) begin
        if (word * 16 + index < frame_bytes.size()) begin
          beat.data[index*8+:8] = frame_bytes[word*16+index];
        end else begin
          beat.data[index*8+:8] = 8'($urandom());
        end
      end
      word_queue.push_back(beat);
      word_release.push_back(words_at + word * word_spacing);
    end
    foreach (frame_bytes[index]) expect_bytes.push_back(frame_bytes[index]);
    entry.length = frame_bytes.size();
    entry.err = err;
    entry.start_cycle = start_cycle;
    entry.start_lane = start_lane;
    expect_queue.push_back(entry);
  endtask

  function automatic void random_frame(output byte unsigned frame_bytes[$], input int length);
    frame_bytes = {};
    for (int index = 0; index < length; index++) frame_bytes.push_back(8'($urandom()));
  endfunction

  // Clock and drive on the falling edge
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(negedge clk) begin
    pcs_tx_strobe <= strobe_at(cycle);
    desc_valid <= (desc_queue.size() != 0) && (desc_release[0] <= cycle);
    desc <= (desc_queue.size() != 0) ? desc_queue[0] : '0;
    payload_valid <= (word_queue.size() != 0) && (word_release[0] <= cycle);
    payload <= (word_queue.size() != 0) ? word_queue[0] : '0;
    launch <= (launch_cycle == cycle) ? launch_pending : '0;
    stored_ready <= (cycle >= stored_release);
  end

  // Monitor state
  bit in_frame;
  int preamble_left;
  bit saw_error;
  bit expect_term;
  byte unsigned got_bytes[$];
  longint word_count;
  int frame_start_cycle;
  int frame_start_lane;

  task automatic close_frame();
    expect_t entry;
    tg_zlib_buffer_t buffer;
    int unsigned crc;
    int payload_length;
    bit bytes_match;
    if (expect_queue.size() == 0) begin
      check(1'b0, "frame on the wire that was never sent");
      return;
    end
    entry = expect_queue.pop_front();
    payload_length = got_bytes.size() - 4;
    check(payload_length == entry.length, $sformatf(
          "length %0d, expected %0d", payload_length, entry.length));
    bytes_match = 1'b1;
    for (int index = 0; index < entry.length; index++) begin
      byte unsigned expected;
      expected = expect_bytes.pop_front();
      buffer[index] = expected;
      if (index < payload_length && got_bytes[index] != expected) bytes_match = 1'b0;
    end
    check(bytes_match, "payload bytes differ");
    crc = tg_zlib_crc32(buffer, entry.length);
    if (entry.err) crc = ~crc;
    check(
        {got_bytes[payload_length+3], got_bytes[payload_length+2], got_bytes[payload_length+1],
           got_bytes[payload_length]} == crc,
        $sformatf("FCS %s wrong", entry.err ? "(inverted)" : ""));
    check(saw_error == entry.err, "/E/ after the FCS does not match the error flag");
    if (entry.start_cycle >= 0) begin
      check(frame_start_cycle == entry.start_cycle, $sformatf(
            "/S/ taken in cycle %0d, expected %0d", frame_start_cycle, entry.start_cycle));
    end
    if (entry.start_lane >= 0) begin
      check(frame_start_lane == entry.start_lane, $sformatf(
            "/S/ in lane %0d, expected %0d", frame_start_lane, entry.start_lane));
    end
    frames_seen++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_valid && desc_ready) begin
        void'(desc_queue.pop_front());
        void'(desc_release.pop_front());
      end
      if (payload_valid && payload_ready) begin
        void'(word_queue.pop_front());
        void'(word_release.pop_front());
      end
      if (u_dut.abort_now) check(1'b0, "underrun");
      if (pcs_tx_strobe) begin
        for (int lane = 0; lane < 16; lane++) begin
          logic [7:0] value;
          logic control;
          longint position;
          value = pcs_tx_word.data[lane*8+:8];
          control = pcs_tx_word.ctrl[lane];
          position = word_count * 16 + lane;
          if (!in_frame) begin
            if (control && value == XGMII_START) begin
              longint gap;
              if (lane != 0 && lane != 8) check(1'b0, $sformatf("/S/ in lane %0d", lane));
              in_frame = 1'b1;
              preamble_left = 7;
              saw_error = 1'b0;
              expect_term = 1'b0;
              got_bytes = {};
              frame_start_cycle = cycle;
              frame_start_lane = lane;
              if (have_term) begin
                gap = position - last_term_position;
                if (gap < 5 + model_deficit) begin
                  check(1'b0, $sformatf(
                        "gap %0d below the deficit bound %0d", gap, 5 + model_deficit));
                end
                if (dic_exact) begin
                  longint expected_start;
                  expected_start = last_term_position + 5 + model_deficit;
                  expected_start = ((expected_start + 7) / 8) * 8;
                  check(position == expected_start, $sformatf(
                        "start at %0d, DIC model says %0d", position, expected_start));
                  gap_sum += gap;
                  gap_count++;
                end
                model_deficit = (model_deficit + 12 - int'(gap) < 0) ? 0 :
                    model_deficit + 12 - int'(gap);
              end
            end else begin
              if (!control || value != XGMII_IDLE) begin
                check(1'b0, $sformatf("lane %0d outside a frame is %02x/%0d", lane, value, control
                      ));
              end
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
          end else if (value == XGMII_TERM) begin
            in_frame = 1'b0;
            have_term = 1'b1;
            last_term_position = position;
            close_frame();
          end else begin
            check(1'b0, $sformatf("control %02x inside a frame", value));
            in_frame = 1'b0;
          end
        end
        word_count++;
      end
      cycle <= cycle + 1;
    end
  end

  // Wait until the framer and the stimulus are empty
  task automatic drain();
    int waited;
    waited = 0;
    while ((expect_queue.size() != 0 || !framer_idle) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    check(expect_queue.size() == 0, "frames left over after draining");
    repeat (40) @(posedge clk);
  endtask

  // Back-to-back stored frames: exact DIC and average gap
  task automatic run_stream(input int strobes, input int phase);
    byte unsigned   frame_bytes[$];
    tg_frame_desc_t frame_desc;
    strobes_per_33 = strobes;
    strobe_phase = phase;
    stored_release = 0;
    have_term = 1'b0;
    model_deficit = 0;
    gap_sum = 0;
    gap_count = 0;
    dic_exact = 1'b1;
    for (int frame = 0; frame < STREAM_FRAMES; frame++) begin
      int length;
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 50) length = $urandom_range(60, 130);
      else if (pick < 90) length = $urandom_range(131, 600);
      else length = $urandom_range(1000, 1514);
      random_frame(frame_bytes, length);
      frame_desc = '0;
      queue_frame(frame_bytes, ($urandom_range(0, 9) == 0), frame_desc, 0, 0, 0, -1, -1);
    end
    drain();
    dic_exact = 1'b0;
    check(gap_count > STREAM_FRAMES / 2, "too few back-to-back gaps measured");
    check(gap_sum >= 12 * gap_count - 7 && gap_sum <= 12 * gap_count + 7, $sformatf(
          "average gap %0d/%0d is not 12", gap_sum, gap_count));
    $display("stream %0d/33 phase %0d: %0d gaps, average %f bytes", strobes, phase, gap_count,
             real'(gap_sum) / real'(gap_count));
  endtask

  // Short and empty frames, good and bad, against the deficit bound only
  task automatic run_short(input int strobes, input int phase);
    byte unsigned   frame_bytes[$];
    tg_frame_desc_t frame_desc;
    strobes_per_33 = strobes;
    strobe_phase = phase;
    stored_release = 0;
    dic_exact = 1'b0;
    for (int frame = 0; frame < SHORT_FRAMES; frame++) begin
      random_frame(frame_bytes, $urandom_range(0, 40));
      frame_desc = '0;
      queue_frame(frame_bytes, ($urandom_range(0, 2) == 0), frame_desc, 0, 0, 0, -1, -1);
    end
    drain();
  endtask

  // Launch cycles of cut frames (launch notice or header) and stored frames
  task automatic run_launch(input int strobes, input int phase);
    byte unsigned frame_bytes[$];
    tg_frame_desc_t frame_desc;
    tg_speed_e speed;
    int launch_after;
    strobes_per_33 = strobes;
    strobe_phase = phase;
    speed = (strobes == 20) ? SPEED_25G : SPEED_10G;
    launch_after = (speed == SPEED_25G) ? L_LAUNCH_25G : L_LAUNCH_10G;
    for (int frame = 0; frame < LAUNCH_FRAMES; frame++) begin
      int sof;
      int kind;
      int length;
      drain();
      repeat ($urandom_range(0, 40)) @(posedge clk);
      sof  = cycle + 2;
      kind = $urandom_range(0, 3);
      if ($test$plusargs("debug")) $display("frame %0d kind %0d sof %0d", frame, kind, sof);
      length = $urandom_range(60, 400);
      random_frame(frame_bytes, length);
      frame_desc.cut = (kind != 3);
      frame_desc.src_speed = speed;
      frame_desc.sof_cycle = CYCLE_W'(sof);
      if (kind == 0) begin
        // Fast path: notice first, header and data around the launch cycle
        launch_pending.valid = 1'b1;
        launch_pending.src_port = '0;
        launch_pending.src_speed = speed;
        launch_pending.sof_cycle = CYCLE_W'(sof);
        launch_cycle = sof + launch_after - 4;
        queue_frame(frame_bytes, 1'b0, frame_desc, sof + launch_after - 1, sof + launch_after - 2,
                    1, first_strobe_from(sof + launch_after), 8);
      end else if (kind == 1) begin
        // Cut-through from the buffer without a launch notice: like a stored
        // frame, it waits for the prefill or its end
        stored_release = sof + 20;
        queue_frame(frame_bytes, 1'b0, frame_desc, sof + 4, sof + 5, 1, first_strobe_from(sof + 21),
                    0);
      end else if (kind == 2) begin
        // The same with its header after what would have been its launch cycle
        stored_release = sof + launch_after + 10;
        queue_frame(frame_bytes, 1'b0, frame_desc, sof + launch_after + 5, sof + launch_after + 5,
                    1, first_strobe_from(sof + launch_after + 11), 0);
      end else begin
        // Stored frame, released by the prefill condition
        stored_release = sof + 20;
        queue_frame(frame_bytes, 1'b0, frame_desc, sof, sof, 1, first_strobe_from(sof + 21), 0);
      end
    end
    drain();
    stored_release = 0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    framer_flush = 1'b0;
    launch_cycle = -1;
    launch_pending = '0;
    stored_release = 0;
    strobes_per_33 = 20;
    strobe_phase = 0;
    in_frame = 1'b0;
    word_count = 0;
    frames_seen = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    run_stream(20, 0);
    run_stream(8, 0);
    run_stream(20, 7);
    run_stream(8, 13);
    run_short(20, 3);
    run_short(8, 21);
    run_launch(8, 0);
    run_launch(20, 0);
    run_launch(8, 5);
    run_launch(20, 11);

    check(frames_seen == 4 * STREAM_FRAMES + 2 * SHORT_FRAMES + 4 * LAUNCH_FRAMES, $sformatf(
          "%0d frames seen", frames_seen));
    $display("framer: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "framer: failures");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("framer: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "framer: watchdog expired");
  end

endmodule
