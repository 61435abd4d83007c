// Receive MAC unit testbench: PCS word driver, frame model and monitor
`timescale 1ns / 1ps

module tb_rx_mac;

  import tg_pkg::*;
  import tg_zlib_dpi_pkg::*;

  localparam time PERIOD = 10ns;
  localparam int unsigned PATTERN_CYCLES = 33;
  localparam int unsigned VALID_10G = 8;
  localparam int unsigned VALID_25G = 20;
  localparam longint unsigned NS_SECOND = 64'd1_000_000_000;
  localparam longint unsigned FRAC_SECOND = NS_SECOND << 16;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;

  typedef enum int {
    FAULT_NONE,
    FAULT_FCS,
    FAULT_ERROR_CHAR,
    FAULT_BAD_CONTROL,
    FAULT_START_INSIDE
  } fault_e;

  // One frame as sent, and what was seen of it
  class tb_frame;
    int id;
    byte unsigned bytes[];
    fault_e fault;
    int fault_pos;
    bit lane8;
    int gap;
    // /S/ shares its word with the previous frame's end
    bit shared_start;
    // Frame whose /S/ takes the place of byte fault_pos (FAULT_START_INSIDE)
    tb_frame next_frame;
    // Frame that this one's /S/ ends, and whether the MAC starts nothing here
    int cuts = -1;
    bit ignored;
    // Lane of /S/ when it follows a gap
    int start_lane = 0;
    // Filled by the driver
    bit sent;
    bit dropped;
    bit aborted;
    longint unsigned start_cycle;
    longint unsigned pos_cycle[];
    tg_port_cfg_t cfg;
    tg_time_t start_time;
  endclass

  // A frame as it left the receive MAC
  class tb_seen;
    tg_hdr_t hdr;
    logic [CYCLE_W-1:0] sof_cycle;
    longint unsigned hdr_cycle;
    byte unsigned bytes[$];
    int beat_nbytes[$];
    bit beat_sop[$];
    bit beat_err[$];
    longint unsigned beat_cycle[$];
  endclass

  logic clk;
  logic rst_n;
  tg_port_ctl_t ctl;
  tg_port_cfg_t cfg;
  logic init_done;
  tg_time_t time_now;
  logic pcs_rx_valid;
  tg_xgmii_t pcs_rx_word;
  logic rx_beat_valid;
  tg_beat_t rx_beat;
  logic [CYCLE_W-1:0] rx_sof_cycle;
  tg_rx_evt_t rx_stat_evt;

  tg_rx_mac #(
      .PORT(0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ctl),
      .cfg(cfg),
      .init_done(init_done),
      .time_now(time_now),
      .pcs_rx_valid(pcs_rx_valid),
      .pcs_rx_word(pcs_rx_word),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .rx_sof_cycle(rx_sof_cycle),
      .rx_stat_evt(rx_stat_evt)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Outcomes checked, to show that every case was reached
  int unsigned count_good;
  int unsigned count_fcs;
  int unsigned count_runt;
  int unsigned count_oversize;
  int unsigned count_code;
  int unsigned count_aborted;
  int unsigned count_dropped;
  int unsigned count_shared;
  int unsigned count_empty_eop;
  int unsigned count_lane8;
  int unsigned count_lane0;
  int unsigned count_rollover;
  int unsigned count_rollover_lane8;
  int unsigned count_release_start;
  int unsigned count_inside[2];
  int unsigned count_ignored;
  int unsigned count_unqueued;
  int unsigned count_withdrawn;
  bit release_at_start;

  int unsigned passed;
  int unsigned failed;
  int unsigned phase_failed;
  int unsigned fail_limit;
  int unsigned seed;
  longint unsigned cycle;

  task automatic fail(string what);
    failed++;
    if (failed <= fail_limit) begin
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic report_phase(string name);
    $display("rx_mac: phase %s, %0d failed", name, failed - phase_failed);
    phase_failed = failed;
  endtask

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      fail(what);
    end
  endtask

  // Time of day and free-running time seen by the port
  longint unsigned clock_sec;
  longint unsigned clock_ns;
  longint unsigned clock_frac32;
  longint unsigned clock_fr32;
  longint unsigned clock_incr32;

  function automatic tg_time_t clock_view();
    tg_time_t view;
    view.sec = SEC_W'(clock_sec);
    view.ns = NS_W'(clock_ns);
    view.frac = STAMP_FRAC_W'(clock_frac32 >> 16);
    view.fr = FR_W'(clock_fr32 >> 16);
    view.cycle = CYCLE_W'(cycle);
    return view;
  endfunction

  task automatic clock_set(longint unsigned sec, longint unsigned ns);
    clock_sec = sec;
    clock_ns  = ns;
  endtask

  task automatic clock_advance();
    longint unsigned total;
    total = (clock_ns << 32) + clock_frac32 + clock_incr32;
    clock_fr32 = clock_fr32 + clock_incr32;
    clock_ns = total >> 32;
    clock_frac32 = total & 64'hFFFF_FFFF;
    if (clock_ns >= NS_SECOND) begin
      clock_ns = clock_ns - NS_SECOND;
      clock_sec++;
    end
  endtask

  // Lane stream waiting to be sent
  byte unsigned lane_data[$];
  bit lane_ctrl[$];
  int lane_frame[$];
  int lane_pos[$];
  tb_frame frames[$];
  int unsigned valid_num;
  int unsigned pattern_phase;
  bit rx_block_now;
  longint unsigned block_since;
  bit blocked_recently;

  function automatic bit pattern_valid(longint unsigned at_cycle);
    longint unsigned step;
    step = (at_cycle + pattern_phase) % PATTERN_CYCLES;
    return ((step + 1) * valid_num / PATTERN_CYCLES) != (step * valid_num / PATTERN_CYCLES);
  endfunction

  task automatic push_lane(byte unsigned data, bit is_ctrl, int frame_id, int pos);
    lane_data.push_back(data);
    lane_ctrl.push_back(is_ctrl);
    lane_frame.push_back(frame_id);
    lane_pos.push_back(pos);
  endtask

  // Append one frame to the lane stream, preceded by its gap
  task automatic queue_frame(tb_frame frame);
    for (int index = 0; index < frame.gap; index++) begin
      push_lane(8'h07, 1'b1, -1, -1);
    end
    while ((lane_data.size() % 8) != 0) begin
      push_lane(8'h07, 1'b1, -1, -1);
    end
    add_frame(frame, -1);
  endtask

  // A frame from its /S/ on. A /S/ in lane 0 or 8 inside a frame starts the
  // next one, except a lane-0 /S/ whose frame would have no byte before a
  // lane-8 /S/, or, inside a frame, whose word ends within lanes 8 to 15.
  task automatic add_frame(tb_frame frame, int cut_frame);
    int length;
    int end_pos;
    length = frame.bytes.size();
    end_pos = (frame.fault == FAULT_START_INSIDE) ? frame.fault_pos : length;
    frame.lane8 = ((lane_data.size() % 16) == 8);
    frame.cuts = cut_frame;
    frame.ignored = !frame.lane8 && ((frame.fault == FAULT_START_INSIDE && frame.fault_pos == 0) ||
                                     (cut_frame >= 0 && end_pos < 8));
    frame.id = frames.size();
    frames.push_back(frame);
    frame.pos_cycle = new[length + 1];
    push_lane(XGMII_START, 1'b1, frame.id, -2);
    for (int index = 0; index < 6; index++) begin
      push_lane(XGMII_PREAMBLE, 1'b0, frame.id, -3);
    end
    push_lane(XGMII_SFD, 1'b0, frame.id, -3);
    for (int index = 0; index <= length; index++) begin
      if (frame.fault == FAULT_START_INSIDE && index == frame.fault_pos &&
          (lane_data.size() % 8) == 0) begin
        add_frame(inside_frame(frame), frame.id);
        return;
      end
      if (index == length) begin
        break;
      end
      if (frame.fault == FAULT_ERROR_CHAR && index == frame.fault_pos) begin
        push_lane(XGMII_ERROR, 1'b1, frame.id, index);
      end else if (frame.fault == FAULT_BAD_CONTROL && index == frame.fault_pos) begin
        push_lane(8'h9C, 1'b1, frame.id, index);
      end else if (frame.fault == FAULT_START_INSIDE && index == frame.fault_pos) begin
        push_lane(XGMII_START, 1'b1, frame.id, index);
        for (int pre = 0; pre < 7; pre++) begin
          push_lane(XGMII_PREAMBLE, 1'b0, -1, -1);
        end
      end else begin
        push_lane(frame.bytes[index], 1'b0, frame.id, index);
      end
    end
    push_lane(XGMII_TERM, 1'b1, frame.id, length);
  endtask

  // The frame that a /S/ in lane 0 or 8 starts: the one given, or else the
  // rest of the cut frame's bytes
  function automatic tb_frame inside_frame(tb_frame frame);
    tb_frame inner;
    int rest;
    if (frame.next_frame != null) begin
      return frame.next_frame;
    end
    rest = frame.bytes.size() - frame.fault_pos - 1;
    inner = new();
    inner.bytes = new[rest > 0 ? rest : 0];
    for (int index = 0; index < rest; index++) begin
      inner.bytes[index] = frame.bytes[frame.fault_pos+1+index];
    end
    inner.fault = FAULT_NONE;
    return inner;
  endfunction

  task automatic pad_stream();
    while ((lane_data.size() % 16) != 0) begin
      push_lane(8'h07, 1'b1, -1, -1);
    end
  endtask

  // Words at the pins, one per valid cycle
  task automatic drive_word();
    tg_xgmii_t word;
    bit valid;
    valid = pattern_valid(cycle);
    word.data = {$urandom, $urandom, $urandom, $urandom};
    word.ctrl = 16'($urandom);
    if (valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_data.size() != 0) begin
          int frame_id;
          int pos;
          word.data[lane*8+:8] = lane_data.pop_front();
          word.ctrl[lane] = lane_ctrl.pop_front();
          frame_id = lane_frame.pop_front();
          pos = lane_pos.pop_front();
          if (frame_id >= 0) begin
            if (pos == -2) begin
              if (frames[frame_id].cuts >= 0) begin
                frames[frames[frame_id].cuts].pos_cycle[frames[frames[frame_id].cuts].fault_pos] =
                    cycle;
              end
              frames[frame_id].sent = 1'b1;
              frames[frame_id].start_cycle = cycle;
              frames[frame_id].start_time = clock_view();
              frames[frame_id].cfg = cfg_previous;
              frames[frame_id].dropped = rx_block_now;
            end else if (pos >= 0) begin
              frames[frame_id].pos_cycle[pos] = cycle;
            end
          end
        end else begin
          word.data[lane*8+:8] = 8'h07;
          word.ctrl[lane] = 1'b1;
        end
      end
    end
    pcs_rx_valid = valid;
    pcs_rx_word  = word;
  endtask

  // Monitor state
  tb_seen seen_frames[$];
  // Last beat seen of the frames checked so far
  longint unsigned last_beat_cycle;
  tb_seen current;
  bit in_seen;
  tg_rx_evt_t seen_events[$];
  tg_port_cfg_t cfg_previous;

  task automatic monitor();
    if (rx_stat_evt.valid) begin
      seen_events.push_back(rx_stat_evt);
    end
    if (!rx_beat_valid) begin
      return;
    end
    if (blocked_recently) begin
      fail("beat while the port was blocked");
    end
    if (rx_beat.hdr) begin
      if (in_seen) begin
        fail("header beat inside a frame");
      end
      current = new();
      current.hdr = rx_beat.data;
      current.sof_cycle = rx_sof_cycle;
      current.hdr_cycle = cycle;
      in_seen = 1'b1;
      return;
    end
    if (!in_seen) begin
      fail("data beat outside a frame");
      return;
    end
    if (rx_beat.sop != (current.beat_nbytes.size() == 0)) begin
      fail("sop flag misplaced");
    end
    if (!rx_beat.eop && (rx_beat.nbytes != 5'd16 || rx_beat.err)) begin
      fail($sformatf("middle beat with %0d bytes, err %b", rx_beat.nbytes, rx_beat.err));
    end
    if (rx_beat.nbytes > 5'd16) begin
      fail("beat longer than 16 bytes");
    end
    for (int index = 0; index < int'(rx_beat.nbytes) && index < 16; index++) begin
      current.bytes.push_back(rx_beat.data[index*8+:8]);
    end
    current.beat_nbytes.push_back(rx_beat.nbytes);
    current.beat_sop.push_back(rx_beat.sop);
    current.beat_err.push_back(rx_beat.err);
    current.beat_cycle.push_back(cycle);
    if (rx_beat.eop) begin
      seen_frames.push_back(current);
      in_seen = 1'b0;
    end
  endtask

  // Expected stamp of a frame
  function automatic tg_hdr_t model_stamp(tb_frame frame);
    tg_hdr_t stamp;
    longint unsigned offset;
    longint unsigned total;
    longint unsigned sec;
    offset = frame.cfg.rx_comp;
    if (frame.lane8) begin
      if (frame.cfg.speed == SPEED_25G) begin
        offset = offset + longint'(2.56 * 65536.0);
      end else begin
        offset = offset + longint'(6.4 * 65536.0);
      end
    end
    total = (longint'(frame.start_time.ns) << 16) + frame.start_time.frac + offset;
    sec   = frame.start_time.sec;
    if (total >= FRAC_SECOND) begin
      total = total - FRAC_SECOND;
      sec++;
    end
    stamp.tod_sec  = sec[31:0];
    stamp.tod_ns   = NS_W'(total >> 16);
    stamp.tod_frac = total[15:0];
    stamp.fr_stamp = FR_W'(longint'(frame.start_time.fr) + offset);
    return stamp;
  endfunction

  function automatic bit model_fcs_good(tb_frame frame);
    tg_zlib_buffer_t buffer;
    int unsigned length;
    int unsigned crc;
    length = frame.bytes.size();
    if (length < 4) begin
      return 1'b0;
    end
    for (int index = 0; index < int'(length) - 4; index++) begin
      buffer[index] = frame.bytes[index];
    end
    crc = tg_zlib_crc32(buffer, length - 4);
    return crc == {frame.bytes[length-1], frame.bytes[length-2], frame.bytes[length-3],
                   frame.bytes[length-4]};
  endfunction

  // What the model expects of one frame
  typedef struct {
    int end_pos;
    int kept;
    bit code;
    bit oversize;
    bit runt;
    bit fcs_bad;
    bit err;
    int beats;
    bit empty_eop;
  } tb_outcome_t;

  function automatic tb_outcome_t model_outcome(tb_frame frame);
    tb_outcome_t outcome;
    int mtu;
    mtu = frame.cfg.mtu;
    outcome.end_pos = (frame.fault == FAULT_BAD_CONTROL || frame.fault == FAULT_START_INSIDE) ?
        frame.fault_pos : frame.bytes.size();
    outcome.kept = (outcome.end_pos > mtu) ? mtu : outcome.end_pos;
    outcome.code = (frame.fault == FAULT_ERROR_CHAR && frame.fault_pos < outcome.kept) ||
        ((frame.fault == FAULT_BAD_CONTROL || frame.fault == FAULT_START_INSIDE) &&
         outcome.end_pos <= mtu);
    outcome.oversize = !outcome.code && outcome.end_pos > mtu;
    outcome.runt = !outcome.code && !outcome.oversize && outcome.kept < FRAME_MIN;
    outcome.fcs_bad = !outcome.code && !outcome.oversize && !outcome.runt && !model_fcs_good(frame);
    if (frame.aborted) begin
      outcome.code = 1'b1;
      outcome.oversize = 1'b0;
      outcome.runt = 1'b0;
      outcome.fcs_bad = 1'b0;
    end
    outcome.err = outcome.code || outcome.oversize || outcome.runt || outcome.fcs_bad;
    outcome.empty_eop = frame.lane8 ? ((outcome.kept % 16) == 0) : (outcome.kept == 0);
    outcome.beats = (outcome.kept + 15) / 16 + (outcome.empty_eop ? 1 : 0);
    return outcome;
  endfunction

  // A lane-0 frame whose end falls in lanes 8 to 15 of its start word never
  // enters the queue, and a bad frame of at most two data beats may be
  // withdrawn from it while its header waits
  function automatic bit model_unqueued(tb_frame frame, tb_outcome_t outcome);
    return !frame.lane8 && !frame.aborted && outcome.end_pos < 8;
  endfunction

  function automatic bit model_withdrawable(tb_frame frame, tb_outcome_t outcome);
    return outcome.err && !frame.aborted && outcome.beats <= 2;
  endfunction

  function automatic string frame_name(tb_frame frame);
    return $sformatf(
        "frame %0d (len %0d, lane %0d, fault %0d)",
        frame.id,
        frame.bytes.size(),
        frame.lane8 ? 8 : 0,
        frame.fault
    );
  endfunction

  // Compare a frame's event with the model
  task automatic check_event(tb_frame frame, tb_outcome_t outcome, tg_rx_evt_t event_seen);
    string name;
    name = frame_name(frame);
    count_aborted += frame.aborted;
    count_code += outcome.code && !frame.aborted;
    count_oversize += outcome.oversize;
    count_runt += outcome.runt;
    count_fcs += outcome.fcs_bad;
    count_good += !outcome.err;
    check(
        event_seen.valid && event_seen.code_err == outcome.code &&
          event_seen.oversize == outcome.oversize && event_seen.runt == outcome.runt &&
          event_seen.fcs_err == outcome.fcs_bad &&
          (frame.aborted || event_seen.len == LEN_W'(outcome.kept)),
        $sformatf(
        "%s event %p, model code %b over %b runt %b fcs %b len %0d",
        name,
        event_seen,
        outcome.code,
        outcome.oversize,
        outcome.runt,
        outcome.fcs_bad,
        outcome.kept
        ));
  endtask

  // Header waits in the runs of short frames
  longint header_extra_worst;
  longint unsigned header_wait_worst;
  bit header_strict;

  // Compare the header and beats of one frame with the model
  task automatic check_frame(tb_frame frame, tb_outcome_t outcome, tb_seen seen,
                             longint unsigned previous_end);
    int kept;
    tg_hdr_t stamp;
    int beats;
    longint unsigned header_bound;
    string name;

    name = frame_name(frame);
    kept = outcome.kept;
    count_shared += frame.shared_start;
    count_lane8 += frame.lane8;
    count_lane0 += !frame.lane8;

    // Header
    stamp = model_stamp(frame);
    check(seen.hdr == stamp, $sformatf("%s stamp %h, model %h", name, seen.hdr, stamp));
    if (stamp.tod_sec != frame.start_time.sec[31:0]) begin
      count_rollover++;
      count_rollover_lane8 += frame.lane8 && frame.cfg.rx_comp != 0;
    end
    check(seen.sof_cycle == CYCLE_W'(frame.start_cycle), $sformatf("%s sof cycle", name));
    check(
        seen.hdr_cycle >= frame.start_cycle + 1 &&
          (seen.hdr_cycle <= frame.start_cycle + 2 + frame.shared_start ||
           seen.hdr_cycle == last_beat_cycle + 1),
        $sformatf("%s header %0d cycles after /S/", name, seen.hdr_cycle - frame.start_cycle));

    // A header leaves one cycle after /S/, or three after the end word of the
    // frame before, as behind an end beat with its verdict
    header_bound = frame.start_cycle + 1;
    if (previous_end + 3 > header_bound) begin
      header_bound = previous_end + 3;
    end
    if (header_strict) begin
      if (longint'(seen.hdr_cycle) - longint'(header_bound) > header_extra_worst) begin
        header_extra_worst = longint'(seen.hdr_cycle) - longint'(header_bound);
      end
      if (seen.hdr_cycle - frame.start_cycle > header_wait_worst) begin
        header_wait_worst = seen.hdr_cycle - frame.start_cycle;
      end
      check(seen.hdr_cycle <= header_bound, $sformatf(
            "%s header %0d cycles after /S/, %0d after the end word before",
            name,
            seen.hdr_cycle - frame.start_cycle,
            longint'(seen.hdr_cycle) - longint'(previous_end)
            ));
    end

    // Bytes and beats
    beats = seen.beat_nbytes.size();
    check(beats > 0 && seen.beat_err[beats-1] == outcome.err, $sformatf("%s eop err", name));
    if (frame.aborted) begin
      check(
          seen.beat_nbytes[beats-1] == 0 && seen.bytes.size() <= kept &&
            (seen.bytes.size() % 16) == 0,
          $sformatf("%s aborted shape", name));
      kept = seen.bytes.size();
    end else begin
      count_empty_eop += outcome.empty_eop;
      check(beats == outcome.beats && seen.bytes.size() == kept, $sformatf(
            "%s has %0d beats, %0d bytes", name, beats, seen.bytes.size()));
    end
    for (int index = 0; index < kept && index < seen.bytes.size(); index++) begin
      byte unsigned expected;
      expected = frame.bytes[index];
      if (frame.fault == FAULT_ERROR_CHAR && index == frame.fault_pos) begin
        expected = XGMII_ERROR;
      end
      if (seen.bytes[index] != expected) begin
        fail($sformatf("%s byte %0d is %h, model %h", name, index, seen.bytes[index], expected));
        break;
      end
    end

    // Beat timing: one cycle after the word that completes it, the eop
    // beat one more for its verdict, and at most one cycle of queueing. A
    // beat held behind the one ahead of it leaves right after that one,
    // which covers the verdict waits that back-to-back frames add up.
    if (!frame.aborted) begin
      for (int beat = 0; beat < beats; beat++) begin
        int last_pos;
        longint unsigned ready;
        longint unsigned latest;
        longint unsigned previous;
        previous = (beat == 0) ? seen.hdr_cycle : seen.beat_cycle[beat-1];
        if (beat == beats - 1) begin
          last_pos = outcome.kept;
          ready = frame.pos_cycle[last_pos];
          latest = ready + 3 + frame.shared_start;
        end else begin
          last_pos = beat * 16 + 15;
          ready = frame.pos_cycle[last_pos];
          latest = ready + 2 + frame.shared_start;
        end
        if (seen.beat_cycle[beat] <= ready ||
            (seen.beat_cycle[beat] > latest && seen.beat_cycle[beat] != previous + 1)) begin
          fail($sformatf(
               "%s beat %0d at %0d cycles after its word",
               name,
               beat,
               longint'(seen.beat_cycle[beat]) - longint'(ready)
               ));
          break;
        end
      end
    end
  endtask

  // Settings and blocks during a run
  int unsigned block_at;
  int unsigned block_len;
  int unsigned block_kind;
  int unsigned cfg_change_every;

  task automatic random_cfg_change();
    cfg.rx_comp = $urandom;
    cfg.mtu = LEN_W'(MTU_MIN + $urandom % (MTU_MAX - MTU_MIN + 1));
  endtask

  // Block window of the current stream, in absolute cycles
  longint unsigned block_start;
  longint unsigned block_end;

  // Controls of this cycle
  task automatic apply_controls();
    if (block_end != 0 && cycle == block_start) begin
      rx_block_now = 1'b1;
      block_since  = cycle;
      case (block_kind % 3)
        0: ctl.soft_reset = 1'b1;
        1: ctl.enable = 1'b0;
        default: init_done = 1'b0;
      endcase
      block_kind++;
      foreach (frames[index]) begin
        if (frames[index].sent && !frames[index].dropped && frames[index].pos_cycle[frame_end_pos(
                frames[index]
            )] == 0) begin
          frames[index].aborted = 1'b1;
        end
      end
    end
    // Release in the cycle whose word carries a start, to try a frame in the
    // first cycle after the block
    if (release_at_start && rx_block_now && block_end != 0 && cycle > block_start + 8 &&
        pattern_valid(
            cycle
        )) begin
      for (int lane = 0; lane < LANES && lane < lane_pos.size(); lane++) begin
        if (lane_pos[lane] == -2) begin
          block_end = cycle;
          count_release_start++;
        end
      end
    end
    if (block_end != 0 && cycle == block_end) begin
      rx_block_now = 1'b0;
      ctl = '{enable: 1'b1, soft_reset: 1'b0};
      init_done = 1'b1;
      block_end = 0;
    end
  endtask

  // Send everything queued and wait for the pipeline to drain
  task automatic run_stream(int unsigned block_cycle, int unsigned block_cycles);
    if (block_cycles != 0) begin
      block_start = cycle + block_cycle;
      block_end   = block_start + block_cycles;
    end
    pad_stream();
    repeat (40) begin
      push_lane(8'h07, 1'b1, -1, -1);
    end
    pad_stream();
    while (lane_data.size() != 0) begin
      step_cycle();
    end
    block_end = 0;
    if (rx_block_now) begin
      rx_block_now = 1'b0;
      ctl = '{enable: 1'b1, soft_reset: 1'b0};
      init_done = 1'b1;
    end
    repeat (20) step_cycle();
  endtask

  function automatic int frame_end_pos(tb_frame frame);
    int end_pos;
    end_pos = (frame.fault == FAULT_BAD_CONTROL || frame.fault == FAULT_START_INSIDE) ?
        frame.fault_pos : frame.bytes.size();
    return (end_pos > int'(frame.cfg.mtu)) ? int'(frame.cfg.mtu) : end_pos;
  endfunction

  // One clock cycle: at the falling edge, sample this cycle's outputs and
  // drive this cycle's inputs, which the rising edge ending it takes
  task automatic step_cycle();
    @(negedge clk);
    blocked_recently = rx_block_now && (cycle >= block_since + 5);
    monitor();
    apply_controls();
    time_now = clock_view();
    cfg_previous = cfg;
    if (cfg_change_every != 0 && ($urandom % cfg_change_every) == 0) begin
      random_cfg_change();
    end
    drive_word();
    cycle++;
    clock_advance();
    if (cycle > WATCHDOG_CYCLES) begin
      $display("rx_mac: watchdog expired");
      $fatal(1);
    end
  endtask

  // End lane and start lane of every good frame seen
  bit [1:0][LANES-1:0] end_lane_seen;


  // Match sent frames with what came out. Every received frame gives one
  // event in order, and its beats unless the model lets it stay out of the
  // queue, in which case the next frame's header must not be mistaken for its
  // own (their /S/ cycles differ).
  task automatic check_all();
    int seen_index;
    int event_index;
    longint unsigned previous_end;
    seen_index   = 0;
    event_index  = 0;
    previous_end = 0;
    foreach (frames[index]) begin
      tb_outcome_t outcome;
      if (index > 0 && frames[index].sent && frames[index-1].sent) begin
        frames[index].shared_start = frames[index].start_cycle ==
            frames[index-1].pos_cycle[frame_end_pos(frames[index-1])];
      end
      if (frames[index].sent && frames[index].fault == FAULT_NONE) begin
        end_lane_seen[frames[index].lane8][(frames[index].bytes.size() +
                                            (frames[index].lane8 ? 0 : 8)) % 16] = 1'b1;
      end
      if (!frames[index].sent) begin
        fail($sformatf("frame %0d never sent", index));
        continue;
      end else if (frames[index].ignored) begin
        count_ignored++;
        passed++;
        continue;
      end else if (frames[index].dropped) begin
        count_dropped++;
        passed++;
        continue;
      end
      outcome = model_outcome(frames[index]);
      if (event_index >= seen_events.size()) begin
        fail($sformatf("frame %0d has no event", index));
      end else begin
        check_event(frames[index], outcome, seen_events[event_index]);
      end
      event_index++;
      if (seen_index < seen_frames.size() &&
          seen_frames[seen_index].sof_cycle == CYCLE_W'(frames[index].start_cycle)) begin
        check(!model_unqueued(frames[index], outcome), $sformatf(
              "%s ends in its start word but was queued", frame_name(frames[index])));
        check_frame(frames[index], outcome, seen_frames[seen_index], previous_end);
        last_beat_cycle = seen_frames[seen_index].beat_cycle[$];
        seen_index++;
        if (frames[index].cuts >= 0) begin
          count_inside[frames[index].lane8]++;
        end
      end else if (model_unqueued(frames[index], outcome)) begin
        count_unqueued++;
        passed++;
      end else if (model_withdrawable(frames[index], outcome)) begin
        count_withdrawn++;
        passed++;
      end else begin
        fail($sformatf("%s missing at the output", frame_name(frames[index])));
      end
      if (!frames[index].aborted) begin
        previous_end = frames[index].pos_cycle[frame_end_pos(frames[index])];
      end
    end
    if (seen_index != seen_frames.size() || event_index != seen_events.size()) begin
      fail($sformatf(
           "%0d frames and %0d events seen, %0d and %0d expected",
           seen_frames.size(),
           seen_events.size(),
           seen_index,
           event_index
           ));
    end
    frames.delete();
    seen_frames.delete();
    seen_events.delete();
  endtask

  // Frame builders
  function automatic tb_frame make_frame(int length, fault_e fault, int gap);
    tb_frame frame;
    tg_zlib_buffer_t buffer;
    int unsigned crc;
    frame = new();
    frame.bytes = new[length];
    for (int index = 0; index < length; index++) begin
      frame.bytes[index] = 8'($urandom);
      buffer[index] = frame.bytes[index];
    end
    if (length >= 4) begin
      crc = tg_zlib_crc32(buffer, length - 4);
      for (int index = 0; index < 4; index++) begin
        frame.bytes[length-4+index] = crc[index*8+:8];
      end
    end
    frame.fault = fault;
    frame.fault_pos = (length > 0) ? int'($urandom % length) : 0;
    if (fault == FAULT_FCS) begin
      frame.bytes[frame.fault_pos] ^= 8'(1 + $urandom % 255);
    end
    frame.gap = gap;
    return frame;
  endfunction

  task automatic set_speed(tg_speed_e speed);
    cfg.speed = speed;
    valid_num = (speed == SPEED_25G) ? VALID_25G : VALID_10G;
    pattern_phase = $urandom % PATTERN_CYCLES;
  endtask

  // Every end lane with both start lanes: lengths 64..95 cover all 16 /T/
  // lanes, and gaps of 0 to 15 bytes make starts fall in both lanes
  task automatic test_end_lanes(tg_speed_e speed);
    set_speed(speed);
    end_lane_seen = '0;
    cfg.mtu = LEN_W'(MTU_MAX);
    for (int length = 64; length < 96; length++) begin
      for (int gap = 0; gap < 16; gap += 3) begin
        queue_frame(make_frame(length, FAULT_NONE, gap));
      end
    end
    run_stream(0, 0);
    check_all();
    check(&end_lane_seen, $sformatf("end lanes covered %b", end_lane_seen));
  endtask

  // Every error kind, at random lengths and positions
  task automatic test_errors(tg_speed_e speed);
    set_speed(speed);
    cfg.mtu = LEN_W'(1518);
    for (int index = 0; index < 120; index++) begin
      fault_e fault;
      int length;
      fault  = fault_e'(index % 5);
      length = 64 + $urandom % 200;
      queue_frame(make_frame(length, fault, 4 + $urandom % 20));
    end
    for (int length = 1; length < 64; length++) begin
      queue_frame(make_frame(length, FAULT_NONE, $urandom % 16));
    end
    run_stream(0, 0);
    check_all();
  endtask

  // Oversize frames at several MTUs, cut exactly at the MTU
  task automatic test_oversize(tg_speed_e speed);
    int mtus[6] = '{64, 65, 100, 1518, 2000, 9216};
    set_speed(speed);
    foreach (mtus[index]) begin
      cfg.mtu = LEN_W'(mtus[index]);
      repeat (30) step_cycle();
      for (int extra = -2; extra < 20; extra++) begin
        int length;
        length = mtus[index] + extra;
        if (length > 9300) begin
          length = 9300;
        end
        queue_frame(make_frame(length, FAULT_NONE, 8 + $urandom % 8));
      end
      run_stream(0, 0);
      check_all();
    end
    cfg.mtu = LEN_W'(MTU_MAX);
  endtask

  // Random lengths up to the largest MTU, minimum gaps, settings changing
  task automatic test_random(tg_speed_e speed, int count, int max_length, bit cfg_changes);
    set_speed(speed);
    cfg.mtu = LEN_W'(MTU_MAX);
    cfg_change_every = cfg_changes ? 50 : 0;
    for (int index = 0; index < count; index++) begin
      int length;
      length = 64 + $urandom % (max_length - 63);
      queue_frame(make_frame(length, (($urandom % 8) == 0) ? FAULT_FCS : FAULT_NONE, $urandom % 16
                  ));
    end
    run_stream(0, 0);
    cfg_change_every = 0;
    check_all();
  endtask

  // A block (soft reset, disable, init not done) in the middle of traffic
  task automatic test_block(tg_speed_e speed);
    set_speed(speed);
    cfg.mtu = LEN_W'(MTU_MAX);
    for (int round = 0; round < 16; round++) begin
      release_at_start = (round >= 12);
      for (int index = 0; index < 12; index++) begin
        queue_frame(make_frame(64 + $urandom % 400, FAULT_NONE, $urandom % 16));
      end
      run_stream(100 + $urandom % 400, (round >= 12) ? 2000 : 10 + $urandom % 60);
      check_all();
    end
    release_at_start = 1'b0;
  endtask

  // Stamps across a seconds rollover, with compensation, both lanes
  task automatic test_stamp_rollover(tg_speed_e speed);
    set_speed(speed);
    cfg.mtu = LEN_W'(MTU_MAX);
    for (int round = 0; round < 40; round++) begin
      cfg.rx_comp = (round % 2 == 0) ? 32'h0003_8000 + $urandom % 65536 : $urandom % 4096;
      repeat (3) step_cycle();
      clock_set(64'h0000_0001_FFFF_FFFF + round, NS_SECOND - 1 - ($urandom % 12));
      queue_frame(make_frame(64 + $urandom % 64, FAULT_NONE, round % 16));
      run_stream(0, 0);
      check_all();
    end
  endtask

  // Frames cut by the /S/ of the next one in lane 0 or 8, after any number
  // of words, and nested with a frame that has no byte of its own
  task automatic test_start_inside(tg_speed_e speed, int mtu);
    set_speed(speed);
    cfg.mtu = LEN_W'(mtu);
    repeat (30) step_cycle();
    for (int trial = 0; trial < 160; trial++) begin
      tb_frame outer;
      tb_frame inner;
      int inner_length;
      int cut;
      case ($urandom % 4)
        0: inner_length = $urandom % 8;
        1: inner_length = 8 + $urandom % 56;
        default: inner_length = 64 + $urandom % 240;
      endcase
      inner = make_frame(inner_length,
                         (inner_length >= 64 && ($urandom % 6) == 0) ? FAULT_FCS : FAULT_NONE, 0);
      if ((trial % 5) == 0) begin
        tb_frame empty;
        empty = make_frame(0, FAULT_START_INSIDE, 0);
        empty.fault_pos = 0;
        empty.next_frame = inner;
        inner = empty;
      end
      cut = 8 * ($urandom % 24);
      outer = make_frame(cut, FAULT_START_INSIDE, 4 + $urandom % 16);
      outer.fault_pos = cut;
      outer.next_frame = inner;
      queue_frame(outer);
    end
    run_stream(0, 0);
    check_all();
    cfg.mtu = LEN_W'(MTU_MAX);
  endtask

  // Runs of frames that last one or two receive words
  //
  // Each run puts a /S/ in nearly every valid word: lane-0 runts closed in
  // their start word, frames closed by /T/ in the next word, and frames cut
  // by the /S/ of the next in lane 0 or 8. A good frame follows every run.
  task automatic pad_to_lane(int lane);
    while ((lane_data.size() % 16) != lane) begin
      push_lane(8'h07, 1'b1, -1, -1);
    end
  endtask

  // Frames linked by next_frame are sent by the cut of the one before, and
  // any other frame starts at its own start_lane
  task automatic queue_chain(tb_frame chain[$]);
    int index;
    index = 0;
    while (index < chain.size()) begin
      pad_to_lane(chain[index].start_lane);
      add_frame(chain[index], -1);
      while (index < chain.size() && chain[index].next_frame != null) begin
        index++;
      end
      index++;
    end
  endtask

  function automatic tb_frame make_cut(int lane, int cut_lane);
    tb_frame frame;
    frame = make_frame(64, FAULT_START_INSIDE, 0);
    frame.start_lane = lane;
    // Byte k of a lane-0 frame sits in lane k + 8 of the word stream
    frame.fault_pos = (lane == 0) ? 8 + cut_lane : cut_lane;
    return frame;
  endfunction

  function automatic tb_frame make_closed(int lane, int length);
    tb_frame frame;
    frame = make_frame(length, FAULT_NONE, 0);
    frame.start_lane = lane;
    return frame;
  endfunction

  // Link each cut frame to the frame after it
  function automatic void link_chain(tb_frame chain[$]);
    for (int index = 0; index + 1 < chain.size(); index++) begin
      if (chain[index].fault == FAULT_START_INSIDE) begin
        chain[index].next_frame = chain[index+1];
      end
    end
  endfunction

  // The patterns of a lost start: lane-0 runts of four bytes, one in every
  // valid word, then a good frame in lane 8; and 64-byte frames cut after 0
  // to 8 bytes by the /S/ of the next, one in every valid word, then a good
  // frame whose lane-0 /S/ ends the last of them
  task automatic test_start_runs(tg_speed_e speed);
    set_speed(speed);
    cfg.mtu = LEN_W'(200);
    repeat (30) step_cycle();
    header_strict = 1'b1;
    for (int round = 0; round < 20; round++) begin
      tb_frame chain[$];
      int runts;
      runts = (round == 0) ? 10 : 6 + $urandom % 10;
      for (int index = 0; index < runts; index++) begin
        chain.push_back(make_closed(0, 4));
      end
      chain.push_back(make_closed(8, 74));
      queue_chain(chain);
      repeat (16 + $urandom % 32) push_lane(8'h07, 1'b1, -1, -1);
    end
    for (int round = 0; round < 40; round++) begin
      tb_frame chain[$];
      int lane;
      lane = ($urandom % 2) ? 8 : 0;
      for (int index = 0; index < 14; index++) begin
        int cut_lane;
        cut_lane = 0;
        if (lane == 8 && index < 13 && ($urandom % 2) != 0) begin
          cut_lane = 8;
        end
        chain.push_back(make_cut(lane, cut_lane));
        lane = cut_lane;
      end
      chain.push_back(make_closed(0, (round % 2 == 0) ? 85 : 72));
      link_chain(chain);
      queue_chain(chain);
      repeat (16 + $urandom % 32) push_lane(8'h07, 1'b1, -1, -1);
    end
    run_stream(0, 0);
    check_all();
    header_strict = 1'b0;
    cfg.mtu = LEN_W'(MTU_MAX);
  endtask

  // Random runs of 6 to 30 such frames, each run closed by a good frame
  task automatic test_short_runs(tg_speed_e speed, int runs);
    set_speed(speed);
    cfg.mtu = LEN_W'(200);
    repeat (30) step_cycle();
    header_strict = 1'b1;
    for (int round = 0; round < runs; round++) begin
      tb_frame chain[$];
      int lane;
      bit cut_in;
      int count;
      lane   = ($urandom % 2) ? 8 : 0;
      cut_in = 1'b0;
      count  = 6 + $urandom % 25;
      for (int index = 0; index < count; index++) begin
        int pick;
        pick = $urandom % 100;
        if (lane == 0) begin
          if (pick < (cut_in ? 5 : 30)) begin
            // Closed in lanes 8 to 15 of its start word
            chain.push_back(make_closed(0, $urandom % 8));
            lane   = ($urandom % 2) ? 8 : 0;
            cut_in = 1'b0;
          end else if (pick < 45) begin
            // Closed in lanes 0 to 7 of the next word, next /S/ in lane 8
            chain.push_back(make_closed(0, 8 + $urandom % 8));
            lane   = 8;
            cut_in = 1'b0;
          end else if (pick < 70) begin
            chain.push_back(make_cut(0, 0));
            lane   = 0;
            cut_in = 1'b1;
          end else if (pick < 90) begin
            chain.push_back(make_cut(0, 8));
            lane   = 8;
            cut_in = 1'b1;
          end else begin
            // Closed in lanes 8 to 15 of the next word
            chain.push_back(make_closed(0, 16 + $urandom % 8));
            lane   = ($urandom % 2) ? 8 : 0;
            cut_in = 1'b0;
          end
        end else begin
          if (pick < 30) begin
            chain.push_back(make_closed(8, $urandom % 8));
            lane   = 8;
            cut_in = 1'b0;
          end else if (pick < 60) begin
            chain.push_back(make_cut(8, 0));
            lane   = 0;
            cut_in = 1'b1;
          end else if (pick < 90) begin
            chain.push_back(make_cut(8, 8));
            lane   = 8;
            cut_in = 1'b1;
          end else begin
            chain.push_back(make_closed(8, 8 + $urandom % 8));
            lane   = ($urandom % 2) ? 8 : 0;
            cut_in = 1'b0;
          end
        end
      end
      chain.push_back(make_closed(lane, 64 + $urandom % 64));
      link_chain(chain);
      queue_chain(chain);
      repeat ($urandom % 40) push_lane(8'h07, 1'b1, -1, -1);
    end
    run_stream(0, 0);
    check_all();
    header_strict = 1'b0;
    cfg.mtu = LEN_W'(MTU_MAX);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("fail_limit=%d", fail_limit)) begin
      fail_limit = 30;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    phase_failed = 0;
    cycle = 0;
    in_seen = 1'b0;
    rx_block_now = 1'b0;
    blocked_recently = 1'b0;
    block_since = 0;
    block_kind = 0;
    block_start = 0;
    block_end = 0;
    count_good = 0;
    count_fcs = 0;
    count_runt = 0;
    count_oversize = 0;
    count_code = 0;
    count_aborted = 0;
    count_dropped = 0;
    count_shared = 0;
    count_empty_eop = 0;
    count_lane8 = 0;
    count_lane0 = 0;
    count_rollover = 0;
    count_rollover_lane8 = 0;
    count_release_start = 0;
    count_inside = '{0, 0};
    count_ignored = 0;
    count_unqueued = 0;
    count_withdrawn = 0;
    header_extra_worst = -100;
    header_wait_worst = 0;
    header_strict = 1'b0;
    last_beat_cycle = 0;
    release_at_start = 1'b0;
    cfg_change_every = 0;
    clock_sec = 64'd1000;
    clock_ns = 0;
    clock_frac32 = 0;
    clock_fr32 = 0;
    clock_incr32 = (64'd3 << 32) + 64'h1A60_31A6;
    cfg = '0;
    cfg.speed = SPEED_25G;
    cfg.mtu = LEN_W'(1518);
    cfg.rx_comp = 32'h0001_2345;
    cfg_previous = cfg;
    ctl = '{enable: 1'b1, soft_reset: 1'b0};
    init_done = 1'b0;
    valid_num = VALID_25G;
    pattern_phase = 0;
    pcs_rx_valid = 1'b0;
    pcs_rx_word = '0;
    time_now = clock_view();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Frames before init is done are dropped whole
    rx_block_now = 1'b1;
    block_since = 0;
    for (int index = 0; index < 4; index++) begin
      queue_frame(make_frame(64 + $urandom % 64, FAULT_NONE, 12));
    end
    run_stream(0, 0);
    rx_block_now = 1'b0;
    foreach (frames[index]) begin
      check(frames[index].dropped, "frame before init done not dropped");
    end
    check_all();
    report_phase("before init done");

    test_end_lanes(SPEED_25G);
    report_phase("end lanes 25G");
    test_end_lanes(SPEED_10G);
    report_phase("end lanes 10G");
    test_errors(SPEED_25G);
    report_phase("errors 25G");
    test_errors(SPEED_10G);
    report_phase("errors 10G");
    test_start_inside(SPEED_25G, MTU_MAX);
    report_phase("start inside 25G");
    test_start_inside(SPEED_10G, MTU_MAX);
    report_phase("start inside 10G");
    test_start_inside(SPEED_25G, 100);
    report_phase("start inside 25G MTU 100");
    test_start_runs(SPEED_25G);
    report_phase("start runs 25G");
    test_start_runs(SPEED_10G);
    report_phase("start runs 10G");
    test_short_runs(SPEED_25G, 80);
    report_phase("short runs 25G");
    test_short_runs(SPEED_10G, 40);
    report_phase("short runs 10G");
    test_oversize(SPEED_25G);
    report_phase("oversize 25G");
    test_oversize(SPEED_10G);
    report_phase("oversize 10G");
    test_stamp_rollover(SPEED_25G);
    report_phase("stamp rollover 25G");
    test_stamp_rollover(SPEED_10G);
    report_phase("stamp rollover 10G");
    test_block(SPEED_25G);
    report_phase("block 25G");
    test_block(SPEED_10G);
    report_phase("block 10G");
    test_random(SPEED_25G, 300, 400, 1'b1);
    report_phase("random 25G");
    test_random(SPEED_10G, 200, 400, 1'b1);
    report_phase("random 10G");
    test_random(SPEED_25G, 40, 9216, 1'b0);
    report_phase("jumbo 25G");
    test_random(SPEED_10G, 20, 9216, 1'b0);
    report_phase("jumbo 10G");

    $display("rx_mac: good %0d, fcs %0d, runt %0d, oversize %0d, code %0d, aborted %0d",
             count_good, count_fcs, count_runt, count_oversize, count_code, count_aborted);
    $display("rx_mac: dropped %0d, shared start word %0d, empty eop %0d, lane 8 %0d, lane 0 %0d",
             count_dropped, count_shared, count_empty_eop, count_lane8, count_lane0);
    $display("rx_mac: stamps across a second %0d, of them lane 8 with compensation %0d",
             count_rollover, count_rollover_lane8);
    $display("rx_mac: started by a /S/ inside a frame in lane 0 %0d, lane 8 %0d, none %0d",
             count_inside[0], count_inside[1], count_ignored);
    $display("rx_mac: kept out of the queue %0d, withdrawn %0d", count_unqueued, count_withdrawn);
    $display(
        "rx_mac: in runs of short frames a header left at most %0d cycles after /S/, %0d past its bound at worst",
        header_wait_worst, header_extra_worst);
    check(
        count_good > 0 && count_fcs > 0 && count_runt > 0 && count_oversize > 0 &&
          count_code > 0 && count_aborted > 0 && count_dropped > 0 && count_shared > 0 &&
          count_empty_eop > 0 && count_lane8 > 0 && count_lane0 > 0 && count_rollover_lane8 > 0 && count_release_start > 0 &&
          count_inside[0] > 0 && count_inside[1] > 0 && count_ignored > 0 &&
          count_unqueued > 0 && count_withdrawn > 0,
        "some outcome was never reached");
    $display("rx_mac: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
