// One buffer manager under test: plays the receive side, the lookup, the
// arbiter and the egress room, and checks every copy on the crossbar input
// against its own model of the frames
`timescale 1ns / 1ps

module tb_ibm_port #(
    parameter int unsigned DUT_PORT = 0
);
  import tg_pkg::*;

  localparam bit CPU_INSTANCE = (DUT_PORT == CPU_PORT);
  localparam logic [NUM_XPORTS-1:0] CPU_BIT = NUM_XPORTS'(1) << CPU_PORT;
  localparam int unsigned MAX_CYCLES = 3_000_000;
  localparam int unsigned NEED_JUMBO = (MTU_MAX + 16 + 255) / 256;

  logic clk;
  logic rst_n;

  tg_port_ctl_t ctl;
  tg_port_cfg_t cfg;
  tg_global_cfg_t global_cfg;
  logic [NUM_XPORTS-1:0] egress_fast_map;
  logic [NUM_XPORTS-1:0] egress_enable_map;
  logic rx_beat_valid;
  tg_beat_t rx_beat;
  logic [CYCLE_W-1:0] rx_sof_cycle;
  logic [CYCLE_W-1:0] cycle_now;
  logic [NUM_XPORTS-1:0] egress_speed_hold;
  logic [PORT_W-1:0] egress_speed_hold_port[NUM_XPORTS];
  tg_fwd_t fwd;
  tg_fast_req_t ibm_arb_fast_req;
  tg_arb_req_t ibm_arb_req;
  tg_grant_t arb_ibm_grant;
  tg_chain_t arb_ibm_chain;
  tg_release_t ibm_arb_release;
  tg_xin_t ibm_xbar_beat;
  logic [NUM_XPORTS-1:0] egress_room_map;
  logic [PAGE_CNT_W-1:0] free_pages;
  logic init_done;
  tg_ibm_evt_t ibm_stats_event;
  logic [NUM_XPORTS-1:0] ibm_busy_map;

  tg_ibm #(
      .PORT(DUT_PORT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ctl),
      .cfg(cfg),
      .global_cfg(global_cfg),
      .egress_fast_map(egress_fast_map),
      .egress_enable_map(egress_enable_map),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .rx_sof_cycle(rx_sof_cycle),
      .cycle_now(cycle_now),
      .fwd(fwd),
      .ibm_arb_fast_req(ibm_arb_fast_req),
      .ibm_arb_req(ibm_arb_req),
      .arb_ibm_grant(arb_ibm_grant),
      .arb_ibm_chain(arb_ibm_chain),
      .ibm_arb_release(ibm_arb_release),
      .ibm_xbar_beat(ibm_xbar_beat),
      .egress_room_map(egress_room_map),
      .free_pages(free_pages),
      .init_done(init_done),
      .ibm_stats_event(ibm_stats_event),
      .egress_speed_hold(egress_speed_hold),
      .egress_speed_hold_port(egress_speed_hold_port),
      .ibm_busy_map(ibm_busy_map)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Results
  int passed;
  int failed;
  bit done;
  string phase_name;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL [port %0d %s] cycle %0d: %s", DUT_PORT, phase_name, cycle, what);
      end
    end
  endfunction

  // Random numbers (xorshift, same in every simulator)
  int unsigned rng_state;
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction
  function automatic int rnd_range(input int low, input int high);
    return low + int'(rnd() % unsigned'(high - low + 1));
  endfunction
  function automatic bit chance(input int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  // Traffic settings of the running phase
  int cycle;
  // The header of each frame is sent in the cycle of its SOF
  int sof_offset;
  assign cycle_now = CYCLE_W'(cycle + sof_offset);
  // Fast path off for this many cycles from the first 25G SOF after a 10G one
  localparam int RISE_HOLD = 4096;
  bit last_speed25;
  bit rise_seen;
  int rise_cycle;
  // Holds of fast-path copies reported by the egresses, and those for this port
  int count_speed_hold;
  int expect_speed_hold;
  bit pace_line_rate;
  bit late_result;
  int percent_room;
  int percent_grant;
  int percent_fast_keep;
  bit fast_refuse;
  // A multicast grant takes every egress that is ready
  bit mc_grant_whole;
  // The port's own speed bit as the last clock edge took it
  bit own_fast_seen;
  logic [NUM_XPORTS-1:0] paused_map;
  bit cpu_limit_phase;
  int cpu_queue_pages;
  bit check_drain;
  int drain_checked;
  int drain_underruns;

  // Frames
  tb_ibm_frame frames[$];
  tb_ibm_frame tx_queue[$];
  tb_ibm_frame tx_frame;
  tb_ibm_frame decision_frame;
  int tx_index;
  int tx_beats;
  int tx_credit;
  int tx_gap;
  int fwd_first_cycle;
  int fwd_final_cycle;
  bit final_pending;
  // Share of frames of a whole number of words that end with an empty beat
  int percent_empty_end;
  // Stored copies of such frames that ended on the word before, or with the
  // empty beat because that word had been read before the end arrived
  int count_folded_ends;
  int count_empty_ends;

  // Port reset and egress disables
  int reset_until;
  bit in_reset;
  // Stops timed against a frame: from this many cycles after its first
  // result, or from the cycle of its good end beat
  int stop_after_first;
  bit stop_at_end;
  int stop_length;
  int stream_grant_cycle[STREAMS];
  int disable_until[NUM_XPORTS];
  int disable_last_end[NUM_XPORTS];
  int disable_ends[NUM_XPORTS][$];

  // Arbiter view
  logic [STREAMS-1:0] stream_busy;
  logic [STREAMS-1:0] stream_bypass;
  logic [NUM_XPORTS-1:0] stream_map[STREAMS];
  int stream_rate[STREAMS];
  logic [NUM_XPORTS-1:0] egress_busy;
  tg_grant_t grant_next;
  tg_beat_t stream_beats[STREAMS][$];
  int stream_cycles[STREAMS][$];
  tg_meta_t stream_meta[STREAMS];
  logic [NUM_XPORTS-1:0] stream_stomp[STREAMS];
  int last_id[NUM_XPORTS][2];
  // Prefill on every beat of a read stream, the egress speeds at its grant,
  // and the first cycle in which one of its egresses ran faster than that
  logic [WORD_CNT_W-1:0] stream_prefills[STREAMS][$];
  logic [NUM_XPORTS-1:0] stream_grant_fast[STREAMS];
  int stream_rise_cycle[STREAMS];
  int raised_streams;
  // An egress to raise once a read stream to it has sent this many beats
  int raise_port;
  int raise_after_beats;
  int raise_cycle;

  // Event counts
  int count_drop_vlan;
  int count_drop_admission;
  int count_drop_cpu_limit;
  int count_drop_disabled;
  int count_decision_stomp;
  int count_bypass_held;

  function automatic int max_int(input int first, input int second);
    return first > second ? first : second;
  endfunction

  function automatic bit disabled_since(input int port, input int since);
    return (disable_until[port] > cycle) || (disable_last_end[port] >= since);
  endfunction

  // The egress speed is the one of the copy's grant
  function automatic bit cut_allowed(input tb_ibm_frame frame, input int port,
                                     input logic [NUM_XPORTS-1:0] fast_map);
    return !CPU_INSTANCE && frame.cut_through && (port != CPU_PORT) && !(fast_map[port] && !frame.speed25);
  endfunction

  // Prefill of a copy read from the buffer, from the rule in the design notes:
  // a frame of the ingress MTU in words times a fraction set by the two
  // speeds, plus eight words, never above the frame or the egress limit. The
  // ingress counts as fast if it was at SOF or its own speed bit is set now.
  function automatic int model_prefill(input tb_ibm_frame frame, input int port,
                                       input logic [NUM_XPORTS-1:0] map,
                                       input logic [NUM_XPORTS-1:0] fast_map);
    bit  egress_fast;
    bit  ingress_fast;
    int  words;
    real fraction;
    int  prefill;
    words = (frame.mtu + 15) / 16 + 1;
    // The arbiter never mixes speeds in one stream, but this testbench does,
    // and the stream then counts as fast
    egress_fast = (map & fast_map) != '0;
    ingress_fast = frame.speed25 || (!CPU_INSTANCE && egress_fast_map[DUT_PORT]);
    if (ingress_fast) begin
      fraction = egress_fast ? 0.75 : 0.625;
    end else begin
      fraction = egress_fast ? 0.4375 : 0.0625;
    end
    prefill = int'($ceil(words * fraction)) + 8;
    if (prefill > words || port == CPU_PORT) begin
      prefill = words;
    end
    if (prefill > EGRESS_PREFILL_WORDS) begin
      prefill = EGRESS_PREFILL_WORDS;
    end
    return prefill;
  endfunction

  // Raised prefill of a copy whose egress went from 10G to 25G after its read
  // began, from the raised rows of the interface specification
  function automatic int model_raised_prefill(input int mtu, input bit ingress_fast);
    int words;
    int prefill;
    words = (mtu + 31) >> 4;
    if (ingress_fast) begin
      prefill = ((words * 53 + 63) >> 6) + 8;
      if (prefill > EGRESS_RAISED_PREFILL_WORDS) prefill = EGRESS_RAISED_PREFILL_WORDS;
    end else begin
      prefill = ((words * 10 + 15) >> 4) + 8;
      if (prefill > EGRESS_PREFILL_WORDS) prefill = EGRESS_PREFILL_WORDS;
    end
    if (prefill > words) prefill = words;
    return prefill;
  endfunction

  // Every beat of a read stream carries the prefill of its grant until one of
  // its egresses runs faster than at the grant, and the raised figure from
  // the cycle after. The beat of that cycle may carry either.
  function automatic void check_stream_prefill(input tb_ibm_frame frame, input int port,
                                               input int stream);
    int normal;
    int raised;
    int rise;
    bit ingress_fast;
    bit after_rise;
    normal = model_prefill(frame, port, stream_map[stream], stream_grant_fast[stream]);
    ingress_fast = frame.speed25 || (!CPU_INSTANCE && egress_fast_map[DUT_PORT]);
    raised = model_raised_prefill(frame.mtu, ingress_fast);
    rise = stream_rise_cycle[stream];
    after_rise = 1'b0;
    for (int index = 0; index < stream_prefills[stream].size(); index++) begin
      int seen;
      int at;
      seen = int'(stream_prefills[stream][index]);
      at = stream_cycles[stream][index];
      if (rise >= 0 && at > rise) begin
        after_rise = 1'b1;
        if (seen != raised) begin
          check(1'b0, $sformatf(
                "frame %0d copy to %0d beat %0d at %0d prefill %0d, expected the raised %0d (egress raised at %0d, MTU %0d, ingress %0dG)",
                frame.id, port, index, at, seen, raised, rise, frame.mtu, ingress_fast ? 25 : 10));
          return;
        end
      end else if (!(rise >= 0 && at == rise && seen == raised) && seen != normal) begin
        check(1'b0, $sformatf("frame %0d copy to %0d beat %0d at %0d prefill %0d, expected %0d",
                              frame.id, port, index, at, seen, normal));
        return;
      end
    end
    passed++;
    if (after_rise) begin
      raised_streams++;
    end
  endfunction

  // The egress of a copy read from the buffer starts it once the prefill or
  // the end has arrived and then takes a word every 16 byte times of its line,
  // after the 8-byte preamble. No word may be needed before it arrives.
  function automatic void check_drain_copy(input tb_ibm_frame frame, input int port,
                                           input int stream);
    real bytes_per_cycle;
    int  words;
    int  launch_index;
    int  launch_cycle;
    int  needed;
    bytes_per_cycle = egress_fast_map[port] ? 25.0e9 / 8 / 322.265625e6 : 10.0e9 / 8 / 322.265625e6;
    words = stream_cycles[stream].size();
    launch_index = int'(stream_meta[stream].prefill_words);
    if (launch_index > words) begin
      launch_index = words;
    end
    launch_cycle = stream_cycles[stream][launch_index-1];
    for (int index = launch_index; index < words; index++) begin
      needed = launch_cycle + int'($floor((8 + 16 * (index - 1)) / bytes_per_cycle));
      if (stream_cycles[stream][index] > needed) begin
        drain_underruns++;
        check(1'b0, $sformatf(
              "frame %0d copy to %0d underruns: word %0d of %0d at %0d, needed at %0d (prefill %0d)",
              frame.id,
              port,
              index,
              words,
              stream_cycles[stream][index],
              needed,
              launch_index
              ));
        return;
      end
    end
    drain_checked++;
    passed++;
  endfunction

  // A delivered copy: contents, flags, meta, timing and order
  function automatic void check_copy(input tb_ibm_frame frame, input int port, input int stream);
    bit bypass;
    logic [NUM_XPORTS-1:0] queued;
    logic [NUM_XPORTS-1:0] stomped;
    bit err_seen;
    bit expect_err;
    tg_beat_t beat;
    tg_beat_t expect_beats[$];
    tg_beat_t end_beat;
    int klass;
    bypass  = stream_bypass[stream];
    // A stored copy of a frame with an empty end beat may end on the word
    // before it instead
    expect_beats = frame.beats;
    if (!bypass && frame.empty_end && stream_beats[stream].size() == frame.beats.size() - 1) begin
      end_beat = expect_beats.pop_back();
      expect_beats[expect_beats.size()-1].eop = 1'b1;
      expect_beats[expect_beats.size()-1].err = end_beat.err;
      count_folded_ends++;
    end else if (!bypass && frame.empty_end) begin
      count_empty_ends++;
    end
    queued  = frame.queued_map();
    stomped = frame.stomp_map();
    check(!frame.delivered[port], $sformatf("frame %0d copy to %0d twice", frame.id, port));
    frame.delivered[port] = 1'b1;
    if (bypass) begin
      check(frame.launched[port], $sformatf(
            "frame %0d bypass copy to %0d not launched", frame.id, port));
    end else begin
      check(queued[port] && frame.admitted && !(port == CPU_PORT && frame.cpu_limit_drop),
            $sformatf("frame %0d copy to %0d not expected from the buffer", frame.id, port));
    end
    check(stream_beats[stream].size() == expect_beats.size(), $sformatf(
          "frame %0d copy to %0d has %0d beats, sent %0d",
          frame.id,
          port,
          stream_beats[stream].size(),
          frame.beats.size()
          ));
    err_seen = 1'b0;
    for (
        int index = 0; index < stream_beats[stream].size() && index < expect_beats.size(); index++
    ) begin
      beat = stream_beats[stream][index];
      // An empty end beat carries no data
      check(
          beat.hdr == expect_beats[index].hdr && beat.sop == expect_beats[index].sop &&
            beat.eop == expect_beats[index].eop &&
            (beat.data == expect_beats[index].data ||
             (beat.eop && expect_beats[index].nbytes == '0)) &&
            (!beat.eop || beat.nbytes == expect_beats[index].nbytes),
          $sformatf("frame %0d copy to %0d beat %0d differs", frame.id, port, index));
      if (!beat.eop) begin
        check(!beat.err, $sformatf("frame %0d err before the end", frame.id));
      end else begin
        err_seen = beat.err || stream_stomp[stream][port];
      end
      // Bypass beats go first: once the held beats have drained they follow
      // the receive stream closely, and only the end beat may wait for the
      // final decision
      if (bypass && !beat.eop) begin
        check(stream_cycles[stream][index] - max_int(frame.beat_cycle[index], frame.launch_cycle
              ) <= 10, $sformatf(
              "frame %0d bypass beat %0d late by %0d cycles",
              frame.id,
              index,
              stream_cycles[stream][index] - frame.beat_cycle[index]
              ));
      end
      if (!bypass) begin
        check(stream_cycles[stream][index] > frame.beat_cycle[index], $sformatf(
              "frame %0d beat %0d read before it was written", frame.id, index));
      end
    end
    expect_err = frame.beats[frame.beats.size()-1].err || (bypass && stomped[port]);
    check(err_seen == expect_err, $sformatf(
          "frame %0d copy to %0d err %0d, expected %0d", frame.id, port, err_seen, expect_err));
    if (!bypass) begin
      check(!stream_stomp[stream][port], $sformatf("frame %0d stomp on a read", frame.id));

      // A bad frame leaves the buffer only on a stream granted before its
      // end was written, and a flushed frame only on one granted before
      // the port reset
      if (frame.beats[frame.beats.size()-1].err) begin
        check(stream_grant_cycle[stream] <= frame.eop_cycle + 1, $sformatf(
              "frame %0d is bad but its copy to %0d was granted at %0d after the end at %0d",
              frame.id,
              port,
              stream_grant_cycle[stream],
              frame.eop_cycle
              ));
      end
      // A copy queued before its egress restarted is dropped, also after the
      // restart. Decisions within two cycles of the restart may go either way.
      foreach (disable_ends[port][index]) begin
        check(
            !(stream_grant_cycle[stream] >= disable_ends[port][index] &&
                frame.final_cycle + 2 < disable_ends[port][index]),
            $sformatf(
            "frame %0d decided at %0d sent to %0d after its restart at %0d",
            frame.id,
            frame.final_cycle,
            port,
            disable_ends[port][index]
            ));
      end
      if (frame.flush_cycle >= 0) begin
        check(stream_grant_cycle[stream] < frame.flush_cycle, $sformatf(
              "frame %0d copy to %0d granted at %0d after the port reset at %0d",
              frame.id,
              port,
              stream_grant_cycle[stream],
              frame.flush_cycle
              ));
      end
    end

    if (!bypass && check_drain && port != CPU_PORT) begin
      check_drain_copy(frame, port, stream);
    end

    // Header meta
    check(
        stream_meta[stream].src_speed == (frame.speed25 ? SPEED_25G : SPEED_10G) &&
          stream_meta[stream].sof_cycle == frame.sof_cycle,
        $sformatf("frame %0d meta speed or sof cycle", frame.id));
    if (bypass) begin
      check(
          stream_meta[stream].cut && stream_meta[stream].vid == frame.early_fwd.vid &&
            stream_meta[stream].untag_map == frame.early_fwd.untag_map &&
            stream_meta[stream].cpu_reason == frame.early_fwd.cpu_reason,
          $sformatf("frame %0d bypass meta", frame.id));
    end else begin
      check(
          stream_meta[stream].vid == frame.final_fwd.vid &&
            stream_meta[stream].untag_map == frame.final_fwd.untag_map &&
            stream_meta[stream].cpu_reason == frame.final_fwd.cpu_reason,
          $sformatf("frame %0d read meta", frame.id));
      check_stream_prefill(frame, port, stream);
      if (!cut_allowed(frame, port, stream_grant_fast[stream])) begin
        check(!stream_meta[stream].cut && stream_cycles[stream][0] > frame.eop_cycle, $sformatf(
              "frame %0d to %0d left before it was stored", frame.id, port));
      end
    end

    // Order per egress and class
    klass = frame.mc_class ? 1 : 0;
    check(frame.id > last_id[port][klass], $sformatf(
          "frame %0d to %0d class %0d after frame %0d", frame.id, port, klass, last_id[port][klass]
          ));
    if (frame.id > last_id[port][klass]) begin
      last_id[port][klass] = frame.id;
    end
  endfunction

  function automatic void finish_stream(input int stream);
    int frame_id;
    if (stream_beats[stream].size() == 0) begin
      check(!stream_bypass[stream], "bypass stream released without beats");
    end else begin
      frame_id = int'(stream_beats[stream][0].data[31:0]);
      check(stream_beats[stream][0].hdr && frame_id < frames.size(),
            "stream does not start with a known header");
      if (stream_beats[stream][0].hdr && frame_id < frames.size()) begin
        for (int port = 0; port < NUM_XPORTS; port++) begin
          if (stream_map[stream][port]) begin
            check_copy(frames[frame_id], port, stream);
          end
        end
      end
    end
    stream_beats[stream].delete();
    stream_cycles[stream].delete();
    stream_prefills[stream].delete();
    stream_busy[stream] = 1'b0;
    egress_busy = egress_busy & ~stream_map[stream];
  endfunction

  // Frame construction
  function automatic tb_ibm_frame new_frame(input int len, input logic [NUM_XPORTS-1:0] final_map,
                                            input bit mc_class, input bit bad, input bit drop);
    tb_ibm_frame frame;
    frame = new(frames.size());
    frame.len = len;
    frame.final_map = final_map;
    frame.early_map = final_map;
    frame.mc_class = mc_class;
    frame.bad = bad;
    frame.drop = drop;
    frame.final_fwd = '0;
    frame.final_fwd.valid = 1'b1;
    frame.final_fwd.final_decision = 1'b1;
    frame.final_fwd.drop = drop;
    frame.final_fwd.mc_class = mc_class;
    frame.final_fwd.port_map = final_map;
    frame.final_fwd.untag_map = {rnd(), rnd()};
    frame.final_fwd.cpu_reason = tg_cpu_reason_e'(rnd_range(0, 7));
    frame.final_fwd.vid = VID_W'(rnd());
    frame.early_fwd = frame.final_fwd;
    frames.push_back(frame);
    return frame;
  endfunction

  function automatic logic [NUM_XPORTS-1:0] random_map(input int low, input int high,
                                                       input int count);
    logic [NUM_XPORTS-1:0] map;
    map = '0;
    for (int index = 0; index < count; index++) begin
      map[rnd_range(low, high)] = 1'b1;
    end
    return map;
  endfunction

  // Random traffic of one phase
  task automatic queue_random(input int count, input int percent_bad, input int percent_drop,
                              input int percent_multi, input int percent_differ, input int max_len);
    tb_ibm_frame frame;
    logic [NUM_XPORTS-1:0] map;
    bit mc_class;
    int len;
    for (int index = 0; index < count; index++) begin
      len = chance(70) ? rnd_range(64, 300) : rnd_range(64, max_len);
      mc_class = 1'b0;
      if (chance(percent_multi)) begin
        mc_class = chance(50);
        map = random_map(1, 8, rnd_range(2, 4));
        if (chance(20) && !CPU_INSTANCE) begin
          map |= CPU_BIT;
        end
      end else if (chance(8) && !CPU_INSTANCE) begin
        map = CPU_BIT;
      end else begin
        map = random_map(CPU_INSTANCE ? 0 : 1, 8, 1);
      end
      frame = new_frame(len, map, mc_class, chance(percent_bad), chance(percent_drop));
      if (!cfg.speed && chance(percent_differ)) begin
        frame.early_map = map ^ random_map(1, 8, 1);
        frame.early_fwd.port_map = frame.early_map;
      end
      // At 10G a frame may be dropped only by its final result
      if (!cfg.speed && frame.drop && chance(50)) begin
        frame.early_fwd.drop = 1'b0;
      end
      tx_queue.push_back(frame);
    end
  endtask

  always @(posedge clk) own_fast_seen <= egress_fast_map[DUT_PORT];

  // Stimulus and checks, one pass a cycle: drive at the falling edge, let the
  // design settle, then sample
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      drive_cycle();
      #1;
      sample_cycle();
    end
  end

  task automatic drive_cycle();
    tg_beat_t beat;
    arb_ibm_grant = grant_next;
    grant_next = '0;

    // Egress raised under a read
    if (raise_port >= 0) begin
      for (int index = 0; index < READ_STREAMS; index++) begin
        if (raise_port >= 0 && stream_busy[index] && stream_map[index][raise_port] &&
            cycle > stream_grant_cycle[index] && stream_beats[index].size() >= raise_after_beats) begin
          egress_fast_map[raise_port] = 1'b1;
          raise_port = -1;
          raise_cycle = cycle;
        end
      end
    end

    // Holds reported by the egresses while traffic runs, to this port or others
    for (int egress = 0; egress < NUM_XPORTS; egress++) begin
      egress_speed_hold[egress] = (tx_frame != null) && chance(3);
      egress_speed_hold_port[egress] = chance(40) ? PORT_W'(DUT_PORT) : PORT_W'(rnd_range(
          0, NUM_XPORTS - 1));
      if (egress_speed_hold[egress] && (egress_speed_hold_port[egress] == PORT_W'(DUT_PORT))) begin
        expect_speed_hold++;
      end
    end

    // Stop timed against the first result of the frame still arriving
    if (stop_after_first >= 0 && tx_frame != null && tx_frame == decision_frame &&
        fwd_first_cycle >= 0 && cycle == fwd_first_cycle + stop_after_first && !in_reset) begin
      reset_until = cycle + stop_length;
      mark_reset_hit();
    end

    // Port reset and egress enables
    update_reset();
    for (int port = 0; port < NUM_XPORTS; port++) begin
      egress_enable_map[port] = !(disable_until[port] > cycle);
      egress_room_map[port]   = chance(percent_room);
    end

    // Forwarding results
    fwd = '0;
    if (scripted) begin
      drive_script_result();
    end else if (decision_frame != null) begin
      if (cycle == fwd_first_cycle) begin
        fwd = decision_frame.has_early ? decision_frame.early_fwd : decision_frame.final_fwd;
      end else if (cycle == fwd_final_cycle) begin
        fwd = decision_frame.final_fwd;
      end
      if (fwd.valid && fwd.final_decision) begin
        final_pending = 1'b0;
        decision_frame.final_cycle = cycle;
        // Copies queued during a stop are flushed from the start
        if (in_reset && decision_frame.flush_cycle < 0) begin
          decision_frame.flush_cycle = cycle;
        end
        model_decide(decision_frame);
      end
    end

    // Receive beats
    rx_beat_valid = 1'b0;
    rx_beat = '0;
    if (scripted) begin
      drive_script_beat();
    end else if (tx_frame != null) begin
      tx_credit += pace_line_rate ? (cfg.speed ? 2500 : 1000) : (chance(
          cfg.speed ? 61 : 25
      ) ? 4125 : 0);
      if (in_reset) begin
        // The receive side ends a frame in progress as bad at once
        beat = '0;
        beat.sop = (tx_index == 1);
        beat.eop = 1'b1;
        beat.err = 1'b1;
        beat.nbytes = NBYTES_W'(LANES);
        beat.data = {rnd(), rnd(), rnd(), rnd()};
        send_beat(beat);
        tx_frame.bad = 1'b1;
        tx_frame.empty_end = 1'b0;
        end_frame();
      end else if (tx_credit >= 4125) begin
        tx_credit -= 4125;
        beat = '0;
        beat.sop = (tx_index == 1);
        beat.eop = (tx_index == tx_beats);
        beat.nbytes = beat.eop ? NBYTES_W'(tx_frame.len - 16 * (tx_beats - 1)) : NBYTES_W'(LANES);
        beat.err = beat.eop && tx_frame.bad;
        beat.data = {rnd(), rnd(), rnd(), rnd()};
        send_beat(beat);
        // A good end beat in the first cycle of a stop has left the pins
        // before it, so the frame counts as received before the stop
        if (beat.eop && stop_at_end && !in_reset) begin
          reset_until = cycle + stop_length;
          mark_reset_hit();
          update_reset();
        end
        if (beat.eop) begin
          end_frame();
        end
      end
    end else if (tx_gap > 0) begin
      tx_gap--;
    end else if (tx_queue.size() != 0 && !final_pending && !in_reset && init_done &&
                 (decision_frame == null || decision_frame.final_cycle < cycle) &&
                 (!CPU_INSTANCE || int'(free_pages) >= tx_queue[0].pages())) begin
      start_frame();
    end
  endtask

  // Frames decided before the port reset lose every copy not yet granted
  function automatic void update_reset();
    if (cycle < reset_until && !in_reset) begin
      foreach (frames[index]) begin
        if (frames[index].final_cycle >= 0 && frames[index].final_cycle < cycle &&
            frames[index].flush_cycle < 0) begin
          frames[index].flush_cycle = cycle;
        end
      end
    end
    in_reset = cycle < reset_until;
    ctl.soft_reset = in_reset;
  endfunction

  function automatic void mark_reset_hit();
    foreach (frames[index]) begin
      if (frames[index].beats.size() != 0) begin
        frames[index].reset_hit = 1'b1;
      end
    end
  endfunction

  task automatic send_beat(input tg_beat_t beat);
    rx_beat_valid = 1'b1;
    rx_beat = beat;
    tx_frame.beats.push_back(beat);
    tx_frame.beat_cycle.push_back(cycle);
    if (beat.sop && late_result) begin
      fwd_first_cycle = -1;
    end else if (beat.sop) begin
      fwd_first_cycle = cycle + (chance(70) ? 2 : 3);
      fwd_final_cycle = tx_frame.has_early ? fwd_first_cycle + rnd_range(1, 10) : -1;
    end
    tx_index++;
  endtask

  task automatic end_frame();
    tx_frame.eop_cycle = cycle;
    tx_frame = null;
    tx_gap = pace_line_rate ? 1 : rnd_range(1, 6);
    // The 25G result of a short frame can come after its end beat, one cycle
    // before the next header
    if (late_result) begin
      fwd_first_cycle = cycle + 1;
    end
  endtask

  task automatic start_frame();
    tg_hdr_t  header;
    tg_beat_t beat;
    tx_frame = tx_queue.pop_front();
    decision_frame = tx_frame;
    final_pending = 1'b1;
    fwd_first_cycle = -1;
    fwd_final_cycle = -1;
    tx_frame.speed25 = cfg.speed;
    tx_frame.cut_through = cfg.cut_through;
    // An injected frame may be as long as MTU_MAX whatever the CPU port's MTU
    tx_frame.mtu = CPU_INSTANCE ? MTU_MAX : int'(cfg.mtu);
    tx_frame.has_early = !cfg.speed && !CPU_INSTANCE;
    if (tx_frame.has_early) begin
      tx_frame.early_fwd.final_decision = 1'b0;
      tx_frame.early_fwd.port_map = tx_frame.early_map;
    end
    tx_frame.header_cycle = cycle;
    tx_frame.sof_cycle = CYCLE_W'(rnd());
    sof_offset = int'(tx_frame.sof_cycle) - cycle;
    if (tx_frame.speed25 && !last_speed25) begin
      rise_seen  = 1'b1;
      rise_cycle = cycle;
    end
    last_speed25 = tx_frame.speed25;
    tx_frame.rise_hold = rise_seen && (cycle - rise_cycle < RISE_HOLD);
    // The CPU port sends only once the exact pages are free, so its frames
    // must always be admitted
    tx_frame.admitted = CPU_INSTANCE ? 1'b1 : init_done && !in_reset &&
        (int'(free_pages) >= (int'(cfg.mtu) + 16 + 255) / 256);
    if (percent_empty_end > 0 && tx_frame.len % 16 == 0 && chance(percent_empty_end)) begin
      tx_frame.empty_end = 1'b1;
    end
    tx_beats = (tx_frame.len + 15) / 16 + int'(tx_frame.empty_end);
    tx_index = 0;
    tx_credit = 0;
    header = {rnd(), rnd(), rnd(), rnd()};
    beat = '0;
    beat.hdr = 1'b1;
    beat.nbytes = NBYTES_W'(LANES);
    beat.data = header;
    beat.data[31:0] = tx_frame.id;
    rx_sof_cycle = tx_frame.sof_cycle;
    send_beat(beat);
  endtask

  // Scripted traffic: each beat and each lookup result goes out in the cycle
  // it is filed under, so a header can come before the final result of a
  // frame that ended bad, as the receive side allows
  bit scripted;
  tb_ibm_frame script_beat_frame[int];
  tg_beat_t script_beat[int];
  tb_ibm_frame script_result_frame[int];
  bit script_result_final[int];
  int script_last;
  bit script_header_busy[int];

  function automatic void drive_script_result();
    tb_ibm_frame frame;
    if (!script_result_frame.exists(cycle)) begin
      return;
    end
    frame = script_result_frame[cycle];
    decision_frame = frame;
    if (script_result_final[cycle]) begin
      fwd = frame.final_fwd;
      frame.final_cycle = cycle;
      model_decide(frame);
    end else begin
      fwd = frame.early_fwd;
    end
    if (!frame.has_early || !script_result_final[cycle]) begin
      fwd_first_cycle = cycle;
    end
  endfunction

  function automatic void drive_script_beat();
    tb_ibm_frame frame;
    tg_beat_t beat;
    if (!script_beat_frame.exists(cycle)) begin
      return;
    end
    frame = script_beat_frame[cycle];
    beat  = script_beat[cycle];
    if (beat.hdr) begin
      // SOF two cycles ahead of the header, on a time line that does not jump
      frame.header_cycle = cycle;
      frame.sof_cycle = CYCLE_W'(cycle + sof_offset - 2);
      rx_sof_cycle = frame.sof_cycle;
      if (frame.speed25 && !last_speed25) begin
        rise_seen  = 1'b1;
        rise_cycle = cycle;
      end
      last_speed25 = frame.speed25;
      frame.rise_hold = rise_seen && (cycle - rise_cycle < RISE_HOLD);
      frame.admitted = init_done && !in_reset &&
          (int'(free_pages) >= (int'(cfg.mtu) + 16 + 255) / 256);
      script_header_busy[frame.id] = stream_busy[BYPASS_STREAM];
    end
    rx_beat_valid = 1'b1;
    rx_beat = beat;
    frame.beats.push_back(beat);
    frame.beat_cycle.push_back(cycle);
    if (beat.eop) begin
      frame.eop_cycle = cycle;
    end
  endfunction

  // Cycles from one beat of a scripted frame to the next: at 25G one or two,
  // three beats in five cycles, and at 10G four or five, eight in 33 cycles
  function automatic int script_step(input int index, input int pace);
    if (cfg.speed == SPEED_25G) begin
      return ((index + pace) % 3 == 0) ? 1 : 2;
    end
    return ((index + pace) % 8 == 0) ? 5 : 4;
  endfunction

  // Cycles from a scripted frame's header to its end beat
  function automatic int script_span(input int len, input int pace);
    int span;
    span = 0;
    for (int index = 1; index <= (len + 15) / 16; index++) begin
      span += script_step(index, pace);
    end
    return span;
  endfunction

  function automatic void script_frame(input tb_ibm_frame frame, input int header, input int pace);
    tg_beat_t beat;
    int at;
    int count;
    frame.speed25 = cfg.speed;
    frame.cut_through = cfg.cut_through;
    frame.mtu = int'(cfg.mtu);
    frame.has_early = (cfg.speed == SPEED_10G);
    if (frame.has_early) begin
      frame.early_fwd.final_decision = 1'b0;
      frame.early_fwd.port_map = frame.early_map;
    end
    count = (frame.len + 15) / 16;
    at = header;
    beat = '0;
    beat.hdr = 1'b1;
    beat.nbytes = NBYTES_W'(LANES);
    beat.data = {rnd(), rnd(), rnd(), rnd()};
    beat.data[31:0] = frame.id;
    script_beat_frame[at] = frame;
    script_beat[at] = beat;
    for (int index = 1; index <= count; index++) begin
      at += script_step(index, pace);
      beat = '0;
      beat.sop = (index == 1);
      beat.eop = (index == count);
      beat.nbytes = beat.eop ? NBYTES_W'(frame.len - 16 * (count - 1)) : NBYTES_W'(LANES);
      beat.err = beat.eop && frame.bad;
      beat.data = {rnd(), rnd(), rnd(), rnd()};
      script_beat_frame[at] = frame;
      script_beat[at] = beat;
    end
    script_last = max_int(script_last, at);
  endfunction

  function automatic void script_result(input tb_ibm_frame frame, input int at,
                                        input bit final_result);
    script_result_frame[at] = frame;
    script_result_final[at] = final_result;
    script_last = max_int(script_last, at);
  endfunction

  function automatic void script_clear();
    script_beat_frame.delete();
    script_beat.delete();
    script_result_frame.delete();
    script_result_final.delete();
  endfunction

  // Egresses for which a good frame of this ingress, decided at least two
  // cycles ago, still has a copy in a queue. A busy read stream whose first
  // beat has not come yet may hold any of its egresses, so those are left out.
  function automatic logic [NUM_XPORTS-1:0] waiting_map();
    logic [NUM_XPORTS-1:0] map;
    logic [NUM_XPORTS-1:0] unknown;
    logic [NUM_XPORTS-1:0] reading;
    unknown = '0;
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      if (stream_busy[stream] && stream_beats[stream].size() == 0) begin
        unknown |= stream_map[stream];
      end
    end
    map = '0;
    foreach (frames[index]) begin
      tb_ibm_frame frame;
      frame = frames[index];
      if (frame.final_cycle >= 0 && frame.final_cycle + 2 <= cycle && frame.admitted &&
          !frame.bad && frame.flush_cycle < 0) begin
        reading = '0;
        for (int stream = 0; stream < READ_STREAMS; stream++) begin
          if (stream_busy[stream] && stream_beats[stream].size() != 0 &&
              int'(stream_beats[stream][0].data[31:0]) == frame.id) begin
            reading |= stream_map[stream];
          end
        end
        for (int port = 0; port < NUM_XPORTS; port++) begin
          bit stopped;
          stopped = disabled_since(port, frame.final_cycle);
          if (frame.queued_map()[port] && !frame.delivered[port] && !reading[port] && !stopped) begin
            map[port] = 1'b1;
          end
        end
      end
    end
    return map & ~unknown & ~CPU_BIT;
  endfunction

  // Model decision at the final result: the CPU VOQ page limit
  function automatic void model_decide(input tb_ibm_frame frame);
    logic [NUM_XPORTS-1:0] queued;
    queued = frame.queued_map();
    if (cpu_limit_phase && frame.admitted && queued[CPU_PORT]) begin
      if (cpu_queue_pages >= int'(global_cfg.cpu_page_limit)) begin
        frame.cpu_limit_drop = 1'b1;
      end else begin
        cpu_queue_pages += frame.pages();
      end
    end
  endfunction

  task automatic sample_cycle();
    logic [NUM_XPORTS-1:0] allowed;
    logic [NUM_XPORTS-1:0] grantable;
    logic [NUM_XPORTS-1:0] subset;
    logic [NUM_XPORTS-1:0] waiting;
    int stream;
    int free_stream;
    int choice;
    int candidates[$];
    int rate;
    int used_rate;

    // Events
    count_drop_vlan += int'(ibm_stats_event.drop_vlan);
    count_drop_admission += int'(ibm_stats_event.drop_admission);
    count_drop_cpu_limit += int'(ibm_stats_event.drop_cpu_limit);
    count_drop_disabled += int'(ibm_stats_event.drop_disabled);
    count_decision_stomp += int'(ibm_stats_event.decision_stomp);
    count_speed_hold += int'(ibm_stats_event.speed_hold);
    check(free_pages <= PAGE_CNT_W'(PAGES), "free count above the page count");

    // Fast-path request only on the first result, within its allowed map
    if (ibm_arb_fast_req.valid) begin
      check(!CPU_INSTANCE, "fast request from the CPU port");
      check(fwd.valid && decision_frame != null && cycle == fwd_first_cycle,
            "fast request without a first result");
      allowed = fwd.port_map & ~CPU_BIT & egress_enable_map &
          (cfg.speed ? egress_fast_map : ~egress_fast_map);
      check(
          (ibm_arb_fast_req.port_map & ~allowed) == '0 && ibm_arb_fast_req.port_map != '0 &&
            !fwd.drop && ibm_arb_fast_req.sof_cycle == decision_frame.sof_cycle &&
            ibm_arb_fast_req.mc_class == fwd.mc_class,
          "fast request map");
      check(!in_reset, "fast request in reset");
      // A queued copy of either class keeps its egress busy
      waiting = waiting_map();
      check((ibm_arb_fast_req.port_map & waiting) == '0, $sformatf(
            "fast request to %0h while copies to %0h wait in the queues",
            ibm_arb_fast_req.port_map,
            waiting
            ));
      check(decision_frame != null && decision_frame.cut_through,
            "fast request from a store-and-forward ingress");
      check(decision_frame != null && !decision_frame.rise_hold,
            "fast request within 4,096 cycles of a receive speed rise");
      check(decision_frame != null && own_fast_seen == decision_frame.speed25,
            "fast request while the port's speed of the cycle before differs from the frame's");
    end

    // A read stream granted at 10G whose egress now runs at 25G, once the
    // reader holds the stream
    for (int index = 0; index < READ_STREAMS; index++) begin
      if (stream_busy[index] && !stream_bypass[index] && stream_rate[index] == 4 &&
          cycle > stream_grant_cycle[index] && stream_rise_cycle[index] < 0 &&
          (stream_map[index] & egress_fast_map & ~stream_grant_fast[index]) != '0) begin
        stream_rise_cycle[index] = cycle;
      end
    end

    // Crossbar input
    if (ibm_xbar_beat.valid) begin
      stream = int'(ibm_xbar_beat.stream);
      check(stream_busy[stream], "beat on a stream that was not granted");
      if (!stream_bypass[stream]) begin
        check((stream_map[stream] & ~egress_room_map) == '0, "read beat without egress room");
      end
      if (ibm_xbar_beat.beat.hdr) begin
        stream_meta[stream] = ibm_xbar_beat.meta;
      end
      stream_beats[stream].push_back(ibm_xbar_beat.beat);
      stream_cycles[stream].push_back(cycle);
      stream_prefills[stream].push_back(ibm_xbar_beat.meta.prefill_words);
      if (ibm_xbar_beat.beat.eop) begin
        stream_stomp[stream] = ibm_xbar_beat.stomp_map;
        check(ibm_arb_release.valid && ibm_arb_release.stream == ibm_xbar_beat.stream,
              "end beat without its release");
      end
    end
    if (ibm_arb_release.valid) begin
      stream = int'(ibm_arb_release.stream);
      check(stream_busy[stream], "release of a free stream");
      check(
          (ibm_xbar_beat.valid && ibm_xbar_beat.stream == ibm_arb_release.stream &&
             ibm_xbar_beat.beat.eop) || stream_beats[stream].size() == 0,
          "release before the end beat");
      if (stream_busy[stream]) begin
        finish_stream(stream);
      end
    end

    // A first result that the bypass cannot take because the other unit
    // still holds the bypass stream. Beats at line rate always leave time for
    // the previous frame to end, faster ones may not.
    if (u_dut.u_writer.fwd_first && u_dut.u_writer.bypass_collecting && !u_dut.stream_free) begin
      count_bypass_held++;
      check(!pace_line_rate, "bypass stream still held at a first result at line rate");
    end

    // Arbiter: answer a fast request on the bypass stream, otherwise maybe
    // grant a head on a read stream
    if (ibm_arb_fast_req.valid) begin
      check(!stream_busy[BYPASS_STREAM], "fast request while the bypass stream is busy");
    end
    free_stream = -1;
    for (int index = READ_STREAMS - 1; index >= 0; index--) begin
      if (!stream_busy[index]) begin
        free_stream = index;
      end
    end
    grantable = ~egress_busy & egress_enable_map & ~paused_map;
    if (ibm_arb_fast_req.valid) begin
      subset = '0;
      for (int port = 0; port < NUM_XPORTS; port++) begin
        if (ibm_arb_fast_req.port_map[port] && grantable[port] && chance(percent_fast_keep)) begin
          subset[port] = 1'b1;
        end
      end
      if (subset != '0 && !stream_busy[BYPASS_STREAM] && !fast_refuse && !in_reset) begin
        grant_next.valid = 1'b1;
        grant_next.fast = 1'b1;
        grant_next.stream = BYPASS_STREAM;
        grant_next.port_map = subset;
        decision_frame.launched = subset;
        decision_frame.launch_cycle = cycle + 1;
        stream_busy[BYPASS_STREAM] = 1'b1;
        stream_bypass[BYPASS_STREAM] = 1'b1;
        stream_rate[BYPASS_STREAM] = 0;
        stream_grant_cycle[BYPASS_STREAM] = cycle + 1;
        stream_map[BYPASS_STREAM] = subset;
        egress_busy |= subset;
      end
    end else if (free_stream >= 0 && !in_reset && chance(percent_grant)) begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        if (ibm_arb_req.uc_req[port] && grantable[port]) begin
          candidates.push_back(port);
        end
      end
      if ((ibm_arb_req.mc_req & grantable) != '0) begin
        candidates.push_back(-1);
      end
      if (candidates.size() != 0) begin
        choice = candidates[rnd_range(0, candidates.size()-1)];
        if (choice < 0) begin
          subset = '0;
          for (int port = 0; port < NUM_XPORTS; port++) begin
            if (ibm_arb_req.mc_req[port] && grantable[port] &&
                (subset == '0 || mc_grant_whole || chance(60))) begin
              subset[port] = 1'b1;
            end
          end
        end else begin
          subset = NUM_XPORTS'(1) << choice;
        end
        // The arbiter's read budget in units of 2.5 Gb/s: 15 in all, 10 for a
        // stream to a 25G egress, 4 to a 10G egress, none to the CPU
        rate = ((subset & egress_fast_map & ~CPU_BIT) != '0) ? 10 :
            ((subset & ~CPU_BIT) != '0) ? 4 : 0;
        used_rate = 0;
        for (int index = 0; index < STREAMS; index++) begin
          if (stream_busy[index]) begin
            used_rate += stream_rate[index];
          end
        end
        if (used_rate + rate <= 15) begin
          grant_next.valid = 1'b1;
          grant_next.stream = STREAM_W'(free_stream);
          grant_next.mc = choice < 0;
          grant_next.rate_fast = (rate == 10);
          grant_next.port_map = subset;
          stream_busy[free_stream] = 1'b1;
          stream_bypass[free_stream] = 1'b0;
          stream_rate[free_stream] = rate;
          stream_grant_cycle[free_stream] = cycle + 1;
          stream_map[free_stream] = subset;
          stream_grant_fast[free_stream] = subset & egress_fast_map;
          stream_rise_cycle[free_stream] = -1;
          egress_busy |= subset;
        end
      end
    end
  endtask

  // Phase control
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain(input int quiet_cycles);
    int quiet;
    int start;
    quiet = 0;
    start = cycle;
    while (quiet < quiet_cycles) begin
      @(posedge clk);
      if (tx_queue.size() == 0 && tx_frame == null && stream_busy == '0 &&
          ibm_arb_req.uc_req == '0 && ibm_arb_req.mc_req == '0 && !final_pending) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (cycle - start > 400_000 || cycle > MAX_CYCLES) begin
        check(1'b0, "traffic did not drain");
        return;
      end
    end
  endtask

  task automatic setup_phase(input string name, input bit speed25, input bit cut_through,
                             input int mtu);
    phase_name = name;
    cfg.speed = speed25 ? SPEED_25G : SPEED_10G;
    cfg.cut_through = cut_through;
    cfg.mtu = LEN_W'(mtu);
    pace_line_rate = 1'b0;
    late_result = 1'b0;
    percent_room = 80;
    percent_grant = 60;
    percent_fast_keep = 85;
    fast_refuse = 1'b0;
    mc_grant_whole = 1'b0;
    paused_map = '0;
    cpu_limit_phase = 1'b0;
    cpu_queue_pages = 0;
    check_drain = 1'b0;
    percent_empty_end = 0;
    stop_after_first = -1;
    stop_at_end = 1'b0;
    stop_length = 40;
    global_cfg.cpu_page_limit = 7'd127;
    for (int port = 0; port < NUM_XPORTS; port++) begin
      egress_fast_map[port] = (port != CPU_PORT) && chance(50);
    end
    // The port's own bit is its committed speed, as in the switch
    if (!CPU_INSTANCE) egress_fast_map[DUT_PORT] = speed25;
  endtask

  // End-of-phase model checks: every copy that must arrive did, event counts
  // match, and the free list is full again
  int checked_frames;
  int base_vlan;
  int base_admission;
  int base_cpu_limit;
  int base_stomp;
  int base_disabled;

  task automatic begin_counts();
    checked_frames = frames.size();
    base_vlan = count_drop_vlan;
    base_admission = count_drop_admission;
    base_cpu_limit = count_drop_cpu_limit;
    base_stomp = count_decision_stomp;
    base_disabled = count_drop_disabled;
  endtask

  task automatic end_phase();
    tb_ibm_frame frame;
    logic [NUM_XPORTS-1:0] must;
    logic [NUM_XPORTS-1:0] queued;
    int expect_vlan;
    int expect_admission_min;
    int expect_admission_max;
    int expect_cpu_limit;
    int expect_stomp;
    drain(300);
    wait_cycles(200);
    expect_vlan = 0;
    expect_admission_min = 0;
    expect_admission_max = 0;
    expect_cpu_limit = 0;
    expect_stomp = 0;
    for (int index = checked_frames; index < frames.size(); index++) begin
      frame  = frames[index];
      must   = frame.launched;
      queued = frame.queued_map();
      for (int port = 0; port < NUM_XPORTS; port++) begin
        if (queued[port] && frame.admitted && !frame.beats[frame.beats.size()-1].err &&
            !frame.reset_hit && !disabled_since(
                port, frame.header_cycle
            ) && !(port == CPU_PORT && frame.cpu_limit_drop)) begin
          must[port] = 1'b1;
        end
      end
      check((must & ~frame.delivered) == '0, $sformatf(
            "frame %0d copies %h missing (launched %h, final %h, admitted %0d)",
            frame.id,
            must & ~frame.delivered,
            frame.launched,
            frame.final_map,
            frame.admitted
            ));
      expect_vlan += int'(frame.drop);
      if (!frame.admitted && frame.queued_map() != '0) begin
        expect_admission_max++;
        if (!frame.reset_hit) begin
          expect_admission_min++;
        end
      end
      expect_cpu_limit += int'(frame.cpu_limit_drop);
      // Every stomped copy counts, not every frame with stomps
      if (frame.has_early) begin
        expect_stomp += $countones(frame.stomp_map());
      end
    end
    check(count_drop_vlan - base_vlan == expect_vlan, $sformatf(
          "drop_vlan %0d, expected %0d", count_drop_vlan - base_vlan, expect_vlan));
    check(
        count_drop_admission - base_admission >= expect_admission_min &&
          count_drop_admission - base_admission <= expect_admission_max,
        $sformatf(
        "drop_admission %0d, expected %0d..%0d",
        count_drop_admission - base_admission,
        expect_admission_min,
        expect_admission_max
        ));
    check(
        count_drop_cpu_limit - base_cpu_limit == expect_cpu_limit, $sformatf(
        "drop_cpu_limit %0d, expected %0d", count_drop_cpu_limit - base_cpu_limit, expect_cpu_limit
        ));
    check(count_decision_stomp - base_stomp == expect_stomp, $sformatf(
          "decision_stomp %0d, expected %0d", count_decision_stomp - base_stomp, expect_stomp));
    check(count_speed_hold == expect_speed_hold, $sformatf(
          "speed holds %0d, expected %0d", count_speed_hold, expect_speed_hold));
    check(free_pages == PAGE_CNT_W'(PAGES), $sformatf(
          "free pages %0d after the phase, expected %0d", free_pages, PAGES));
    check(ibm_busy_map == '0, $sformatf("busy map %h with every queue empty", ibm_busy_map));
    begin
      int copies;
      int bypass_copies;
      int refused;
      int bad;
      copies = 0;
      bypass_copies = 0;
      refused = 0;
      bad = 0;
      for (int index = checked_frames; index < frames.size(); index++) begin
        copies += $countones(frames[index].delivered);
        bypass_copies += $countones(frames[index].launched);
        refused += int'(!frames[index].admitted);
        bad += int'(frames[index].beats[frames[index].beats.size()-1].err);
      end
      $display(
          "tb_ibm: port %0d phase %s done at cycle %0d: %0d frames, %0d bad, %0d refused, %0d copies (%0d bypass), drops vlan %0d admission %0d cpu %0d disabled %0d, stomps %0d",
          DUT_PORT, phase_name, cycle, frames.size() - checked_frames, bad, refused, copies,
          bypass_copies, count_drop_vlan - base_vlan, count_drop_admission - base_admission,
          count_drop_cpu_limit - base_cpu_limit, count_drop_disabled - base_disabled,
          count_decision_stomp - base_stomp);
    end
  endtask

  // Random port resets and egress disables while traffic runs
  bit disturb;
  always @(posedge clk) begin
    if (rst_n && disturb && tx_queue.size() != 0) begin
      if (!in_reset && chance(1) && chance(5)) begin
        reset_until = cycle + (chance(50) ? rnd_range(2, 8) : rnd_range(20, 150));
        for (int index = 0; index < frames.size(); index++) begin
          if (frames[index].beats.size() != 0) begin
            frames[index].reset_hit = 1'b1;
          end
        end
      end
      if (chance(1) && chance(20)) begin
        automatic int port = rnd_range(1, 8);
        if (disable_until[port] <= cycle) begin
          disable_until[port] = cycle + rnd_range(30, 300);
          disable_last_end[port] = disable_until[port];
          disable_ends[port].push_back(disable_until[port]);
        end
      end
    end
  end

  // Phases
  task automatic phase_random(input string name, input bit speed25, input bit cut_through,
                              input int count, input bit with_disturb, input int grant_percent,
                              input int mtu = 1518);
    setup_phase(name, speed25, cut_through, mtu);
    begin_counts();
    percent_grant = grant_percent;
    percent_room = grant_percent > 30 ? 80 : 50;
    disturb = with_disturb;
    queue_random(count, 6, 5, 30, 25, mtu);
    end_phase();
    disturb = 1'b0;
  endtask

  task automatic phase_jumbo_admission(input int held);
    tb_ibm_frame frame;
    bit expect_admit;
    setup_phase($sformatf("jumbo_%0d_free", PAGES - held), 1'b1, 1'b1, MTU_MAX);
    begin_counts();
    fast_refuse   = 1'b1;
    paused_map[5] = 1'b1;
    for (int index = 0; index < held; index++) begin
      void'(new_frame(64, NUM_XPORTS'(1) << 5, 1'b0, 1'b0, 1'b0));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    while (tx_queue.size() != 0 || tx_frame != null || final_pending) begin
      @(posedge clk);
    end
    wait_cycles(100);
    check(free_pages == PAGE_CNT_W'(PAGES - held), $sformatf(
          "free pages %0d with %0d held, expected %0d", free_pages, held, PAGES - held));
    frame = new_frame(MTU_MAX, NUM_XPORTS'(1) << 6, 1'b0, 1'b0, 1'b0);
    tx_queue.push_back(frame);
    while (tx_queue.size() != 0 || tx_frame != null || final_pending) begin
      @(posedge clk);
    end
    expect_admit = (PAGES - held) >= NEED_JUMBO;
    check(frame.admitted == expect_admit, "jumbo admission model");
    wait_cycles(1500);
    check(frame.delivered[6] == expect_admit, $sformatf(
          "jumbo with %0d free pages delivered %0d", PAGES - held, frame.delivered[6]));
    paused_map = '0;
    end_phase();
  endtask

  task automatic phase_jumbo_bypass(input int count);
    setup_phase("jumbo_bypass_25g", 1'b1, 1'b1, MTU_MAX);
    begin_counts();
    pace_line_rate = 1'b1;
    percent_fast_keep = 100;
    percent_room = 100;
    egress_fast_map[3] = 1'b1;
    for (int index = 0; index < count; index++) begin
      void'(new_frame(MTU_MAX, NUM_XPORTS'(1) << 3, 1'b0, 1'b0, 1'b0));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    end_phase();
    for (int index = checked_frames; index < frames.size(); index++) begin
      check(frames[index].admitted && frames[index].launched[3], $sformatf(
            "back-to-back jumbo %0d admitted %0d launched %h",
            index,
            frames[index].admitted,
            frames[index].launched
            ));
    end
    check(count_drop_admission == base_admission, "jumbo refused admission");
  endtask

  // Back-to-back 64-byte frames at 25G whose result comes after the end beat,
  // so each header arrives while the previous frame waits for its grant
  task automatic phase_late_result(input int count);
    setup_phase("late_result_25g", 1'b1, 1'b1, 1518);
    begin_counts();
    pace_line_rate = 1'b1;
    late_result = 1'b1;
    percent_fast_keep = 100;
    percent_room = 100;
    egress_fast_map[3] = 1'b1;
    egress_fast_map[4] = 1'b1;
    for (int index = 0; index < count; index++) begin
      void'(new_frame(64, NUM_XPORTS'(1) << (3 + index % 2), 1'b0, 1'b0, 1'b0));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    end_phase();
    for (int index = checked_frames; index < frames.size(); index++) begin
      check(frames[index].admitted && frames[index].launched == frames[index].final_map, $sformatf(
            "late result frame %0d launched %h, expected %h",
            index,
            frames[index].launched,
            frames[index].final_map
            ));
    end
  endtask

  // A frame that took the fast path, a runt behind it and then a frame to
  // another idle egress, at 25G. The runt is decided before the third
  // frame's header, in its cycle or after it, when the runt has been closed.
  // The third frame is decided once the bypass copies ahead of it have surely
  // left, so it must take the fast path whichever bypass unit is still busy,
  // and the first frame's copy must leave as it was decided.
  int script_trials;
  int script_busy_headers;
  int script_runt_fast;
  int script_runt_fast_at_header;

  task automatic runt_between_trial(input int first_len, input int first_late, input int gap_before,
                                    input int runt_len, input int gap_after, input int runt_offset,
                                    input int pace);
    localparam int FIRST_EGRESS = 3;
    localparam int NEXT_EGRESS = 4;
    localparam int RUNT_EGRESS = 5;
    localparam int NEXT_LEN = 64;
    tb_ibm_frame first;
    tb_ibm_frame runt;
    tb_ibm_frame next;
    int first_header;
    int first_end;
    int first_result;
    int first_done;
    int runt_header;
    int runt_end;
    int runt_result;
    int runt_done;
    int next_header;
    int next_result;

    // Cycles of the script, and the latest cycle in which each bypass copy
    // can leave: held beats drain one a cycle from the second cycle after
    // the grant, and later beats pass straight on. The first frame is decided
    // about its end, but no later than seven cycles after its header, as at
    // cycle 8 of a frame at 25G.
    first_header = cycle + 2;
    first_end = first_header + script_span(first_len, pace);
    first_result = first_end + first_late;
    if (first_result > first_header + 7) begin
      first_result = first_header + 7;
    end
    first_done = max_int(first_result + 1 + (first_len + 15) / 16 + 1, first_end + 2);
    runt_header = max_int(first_end + gap_before, first_result + 1);
    runt_end = runt_header + script_span(runt_len, pace);
    next_header = runt_end + gap_after;
    runt_result = next_header + runt_offset;
    if (runt_result < runt_header + 2) begin
      return;
    end
    runt_done = (runt_offset <= 0) ?
        max_int(runt_result + 1 + (runt_len + 15) / 16 + 1, runt_end + 2) : 0;
    next_result =
        max_int(max_int(next_header + 3, runt_result + 1), max_int(first_done, runt_done) + 1);

    first = new_frame(first_len, NUM_XPORTS'(1) << FIRST_EGRESS, 1'b0, 1'b0, 1'b0);
    runt = new_frame(runt_len, NUM_XPORTS'(1) << RUNT_EGRESS, 1'b0, 1'b1, 1'b0);
    next = new_frame(NEXT_LEN, NUM_XPORTS'(1) << NEXT_EGRESS, 1'b0, 1'b0, 1'b0);
    script_clear();
    script_last = cycle;
    script_frame(first, first_header, pace);
    script_frame(runt, runt_header, pace);
    script_frame(next, next_header, pace);
    script_result(first, first_result, 1'b1);
    script_result(runt, runt_result, 1'b1);
    script_result(next, next_result, 1'b1);
    while (cycle <= script_last) begin
      @(posedge clk);
    end
    drain(20);
    script_clear();

    script_trials++;
    script_busy_headers += int'(script_header_busy[next.id]);
    script_runt_fast += int'(runt.launched != '0);
    script_runt_fast_at_header += int'(runt.launched != '0 && runt_result == next_header);
    check(first.launched == (NUM_XPORTS'(1) << FIRST_EGRESS) && !first.rise_hold, $sformatf(
          "frame %0d of %0d bytes decided at %0d launched %h, expected the fast path to %0d",
          first.id,
          first_len,
          first_result,
          first.launched,
          FIRST_EGRESS
          ));
    check(next.launched == (NUM_XPORTS'(1) << NEXT_EGRESS) && !next.rise_hold, $sformatf(
          "frame %0d (header %0d, decided %0d) launched %h, expected the fast path to %0d; frame %0d of %0d bytes ahead (header %0d, end %0d, decided %0d), runt %0d of %0d bytes (header %0d, end %0d, decided %0d, launched %h), bypass stream busy at the header %0d",
          next.id,
          next_header,
          next_result,
          next.launched,
          NEXT_EGRESS,
          first.id,
          first_len,
          first_header,
          first_end,
          first_result,
          runt.id,
          runt_len,
          runt_header,
          runt_end,
          runt_result,
          runt.launched,
          script_header_busy[next.id]
          ));
  endtask

  task automatic phase_runt_between();
    int first_lens[3] = '{65, 80, 90};
    int runt_lens [3] = '{4, 30, 60};
    int pace;
    setup_phase("runt_between_25g", 1'b1, 1'b1, 300);
    begin_counts();
    percent_fast_keep = 100;
    percent_room = 100;
    egress_fast_map[3] = 1'b1;
    egress_fast_map[4] = 1'b1;
    egress_fast_map[5] = 1'b1;
    script_trials = 0;
    script_busy_headers = 0;
    script_runt_fast = 0;
    script_runt_fast_at_header = 0;
    pace = 0;
    scripted = 1'b1;
    foreach (first_lens[first_index]) begin
      for (int first_late = 0; first_late <= 1; first_late++) begin
        for (int gap_before = 1; gap_before <= 2; gap_before++) begin
          foreach (runt_lens[runt_index]) begin
            for (int gap_after = 1; gap_after <= 3; gap_after++) begin
              for (int runt_offset = -3; runt_offset <= 2; runt_offset++) begin
                runt_between_trial(first_lens[first_index], first_late, gap_before,
                                   runt_lens[runt_index], gap_after, runt_offset, pace);
                pace = (pace + 1) % 3;
              end
            end
          end
        end
      end
    end
    scripted = 1'b0;
    end_phase();
    $display(
        "tb_ibm: port %0d phase %s: %0d trials, %0d headers with the bypass stream busy, %0d runts on the fast path (%0d decided at the next header)",
        DUT_PORT, phase_name, script_trials, script_busy_headers, script_runt_fast,
        script_runt_fast_at_header);
    check(script_busy_headers > 0,
          "no header behind a runt found the bypass stream busy: the case did not arise");
  endtask

  // The same at 10G, where the frame ahead is a short bad frame that took
  // the fast path on its early result to two egresses, one of which its
  // final result drops. The runt's header closes it, its final result comes
  // up to the next frame's header and stomps that copy, and its copies end
  // bad. The runt is decided after that result, before the next header or
  // after it, and may take the fast path too. The next frame must take the
  // fast path once the copies ahead have surely left.
  task automatic runt_between_trial_10g(
      input int first_len, input int gap_before, input int runt_len, input int gap_after,
      input int first_offset, input int runt_offset, input int pace);
    localparam int FIRST_EGRESS = 3;
    localparam int STOMP_EGRESS = 6;
    localparam int NEXT_EGRESS = 4;
    localparam int RUNT_EGRESS = 5;
    localparam int NEXT_LEN = 64;
    tb_ibm_frame first;
    tb_ibm_frame runt;
    tb_ibm_frame next;
    int first_header;
    int first_early;
    int first_end;
    int first_final;
    int first_done;
    int runt_header;
    int runt_early;
    int runt_end;
    int runt_final;
    int runt_done;
    int next_header;
    int next_early;

    first_header = cycle + 2;
    first_early = first_header + 2;
    first_end = first_header + script_span(first_len, pace);
    runt_header = first_end + gap_before;
    runt_end = runt_header + script_span(runt_len, pace);
    next_header = runt_end + gap_after;
    first_final = next_header + first_offset;
    runt_early = next_header + runt_offset;
    runt_final = runt_early + 1;
    // The first frame is closed by the runt's header, and each result
    // follows the results ahead and its own header
    if (first_final <= runt_header || runt_early <= first_final) begin
      return;
    end
    if (runt_early < runt_header + 2) begin
      return;
    end

    // An end beat waits for its final result, and held beats drain one a
    // cycle from the second cycle after the grant
    first_done = max_int(first_early + 1 + (first_len + 15) / 16 + 1, first_final + 1);
    runt_done = max_int(runt_early + 1 + (runt_len + 15) / 16 + 1, runt_final + 1);
    next_early =
        max_int(max_int(next_header + 2, runt_final + 1), max_int(first_done, runt_done) + 1);

    first = new_frame(first_len, NUM_XPORTS'(1) << FIRST_EGRESS, 1'b0, 1'b1, 1'b0);
    first.early_map = first.final_map | (NUM_XPORTS'(1) << STOMP_EGRESS);
    runt = new_frame(runt_len, NUM_XPORTS'(1) << RUNT_EGRESS, 1'b0, 1'b1, 1'b0);
    next = new_frame(NEXT_LEN, NUM_XPORTS'(1) << NEXT_EGRESS, 1'b0, 1'b0, 1'b0);
    script_clear();
    script_last = cycle;
    script_frame(first, first_header, pace);
    script_frame(runt, runt_header, pace);
    script_frame(next, next_header, pace);
    script_result(first, first_early, 1'b0);
    script_result(first, first_final, 1'b1);
    script_result(runt, runt_early, 1'b0);
    script_result(runt, runt_final, 1'b1);
    script_result(next, next_early, 1'b0);
    script_result(next, next_early + 1, 1'b1);
    while (cycle <= script_last) begin
      @(posedge clk);
    end
    drain(20);
    script_clear();

    script_trials++;
    script_busy_headers += int'(script_header_busy[next.id]);
    script_runt_fast += int'(runt.launched != '0);
    check(first.launched == first.early_map && !first.rise_hold, $sformatf(
          "frame %0d of %0d bytes launched %h, expected the fast path to %h",
          first.id,
          first_len,
          first.launched,
          first.early_map
          ));
    check(next.launched == (NUM_XPORTS'(1) << NEXT_EGRESS) && !next.rise_hold, $sformatf(
          "frame %0d (header %0d, early result %0d) launched %h, expected the fast path to %0d; frame %0d of %0d bytes ahead (header %0d, end %0d, final result %0d), runt %0d of %0d bytes (header %0d, end %0d, results %0d and %0d, launched %h)",
          next.id,
          next_header,
          next_early,
          next.launched,
          NEXT_EGRESS,
          first.id,
          first_len,
          first_header,
          first_end,
          first_final,
          runt.id,
          runt_len,
          runt_header,
          runt_end,
          runt_early,
          runt_final,
          runt.launched
          ));
  endtask

  task automatic phase_runt_between_10g();
    int first_lens[2] = '{20, 40};
    int runt_lens [2] = '{4, 30};
    int pace;
    setup_phase("runt_between_10g", 1'b0, 1'b1, 300);
    begin_counts();
    percent_fast_keep = 100;
    percent_room = 100;
    egress_fast_map[3] = 1'b0;
    egress_fast_map[4] = 1'b0;
    egress_fast_map[5] = 1'b0;
    egress_fast_map[6] = 1'b0;
    script_trials = 0;
    script_busy_headers = 0;
    script_runt_fast = 0;
    pace = 0;
    scripted = 1'b1;
    foreach (first_lens[first_index]) begin
      for (int gap_before = 1; gap_before <= 4; gap_before += 3) begin
        foreach (runt_lens[runt_index]) begin
          for (int gap_after = 1; gap_after <= 4; gap_after += 3) begin
            for (int first_offset = -3; first_offset <= 0; first_offset++) begin
              for (int runt_offset = -2; runt_offset <= 2; runt_offset++) begin
                runt_between_trial_10g(first_lens[first_index], gap_before, runt_lens[runt_index],
                                       gap_after, first_offset, runt_offset, pace);
                pace = (pace + 1) % 8;
              end
            end
          end
        end
      end
    end
    scripted = 1'b0;
    end_phase();
    $display(
        "tb_ibm: port %0d phase %s: %0d trials, %0d headers with the bypass stream busy, %0d runts on the fast path",
        DUT_PORT, phase_name, script_trials, script_busy_headers, script_runt_fast);
    check(script_busy_headers > 0,
          "no header behind a runt found the bypass stream busy: the case did not arise");
  endtask

  // Copies queued for an egress before a short stop stay counted after its
  // restart and hold its busy bit until the last one is dropped. The egress
  // is held back by the arbiter so that its unicast copies wait in the VOQ,
  // and its multicast copies wait behind a head held by another egress.
  task automatic phase_stale_busy(input int unicast_count, input int multicast_count);
    localparam int STOPPED = 5;
    localparam int HOLDER = 6;
    int restart;
    int held_cycles;
    setup_phase("stale_busy", 1'b1, 1'b1, 1518);
    begin_counts();
    fast_refuse = 1'b1;
    paused_map[STOPPED] = 1'b1;
    paused_map[HOLDER] = 1'b1;
    for (int index = 0; index < multicast_count; index++) begin
      void'(new_frame(
          rnd_range(
              64, 600
          ),
          (NUM_XPORTS'(1) << STOPPED) | (NUM_XPORTS'(1) << HOLDER),
          1'b1,
          1'b0,
          1'b0
      ));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    for (int index = 0; index < unicast_count; index++) begin
      void'(new_frame(rnd_range(64, 600), NUM_XPORTS'(1) << STOPPED, 1'b0, 1'b0, 1'b0));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    while (tx_queue.size() != 0 || tx_frame != null || final_pending) begin
      @(posedge clk);
    end
    wait_cycles(50);
    check(ibm_busy_map == '0, "busy map set before any stop");

    // A three-cycle stop leaves most copies still queued
    disable_until[STOPPED] = cycle + 3;
    disable_last_end[STOPPED] = disable_until[STOPPED];
    disable_ends[STOPPED].push_back(disable_until[STOPPED]);
    restart = disable_until[STOPPED];
    paused_map[STOPPED] = 1'b0;
    while (cycle < restart + 3) begin
      @(posedge clk);
    end
    check(ibm_busy_map[STOPPED], "busy clear after a short stop with copies queued");

    // The multicast copies stay counted while their head waits for the holder
    held_cycles = 0;
    repeat (100) begin
      @(posedge clk);
      held_cycles += int'(ibm_busy_map[STOPPED]);
    end
    check(held_cycles == 100, $sformatf(
          "busy held for %0d of 100 cycles behind a held multicast head", held_cycles));
    paused_map[HOLDER] = 1'b0;
    end_phase();
    for (int index = checked_frames; index < frames.size(); index++) begin
      check(!frames[index].delivered[STOPPED], $sformatf(
            "frame %0d queued before the stop reached the stopped egress", index));
    end
    check(count_drop_disabled - base_disabled == unicast_count + multicast_count, $sformatf(
          "%0d copies dropped for the stop, expected %0d",
          count_drop_disabled - base_disabled,
          unicast_count + multicast_count
          ));
  endtask

  task automatic wait_sent();
    while (tx_queue.size() != 0 || tx_frame != null || final_pending) begin
      @(posedge clk);
    end
  endtask

  // A multicast frame whose first result is final takes the fast path to an
  // idle egress, and a stop is in force from the next cycle, while the frame
  // still arrives. The decision came before the stop, so its copies to a held
  // egress and to the CPU are queued, then dropped at their heads, and each
  // counts one disabled drop. Unicast copies queued ahead of them hold the
  // heads until the frame has ended bad.
  task automatic phase_stop_after_fast(input int count, input int ahead);
    localparam int IDLE = 3;
    localparam int HELD = 5;
    localparam int HELD_AHEAD = 6;
    localparam logic [NUM_XPORTS-1:0] HELD_MAP = (NUM_XPORTS'(1) << HELD) |
        (NUM_XPORTS'(1) << HELD_AHEAD) | CPU_BIT;
    tb_ibm_frame frame;
    tb_ibm_frame stopped[$];
    int wanted;
    setup_phase($sformatf("stop_after_fast_%0d_ahead", ahead), 1'b1, 1'b1, 600);
    begin_counts();
    pace_line_rate = 1'b1;
    percent_fast_keep = 100;
    percent_room = 100;
    egress_fast_map[IDLE] = 1'b1;
    paused_map = HELD_MAP;
    wanted = 0;
    for (int index = 0; index < count; index++) begin
      for (int extra = 0; extra < ahead; extra++) begin
        void'(new_frame(64, NUM_XPORTS'(1) << HELD_AHEAD, 1'b0, 1'b0, 1'b0));
        tx_queue.push_back(frames[frames.size()-1]);
      end
      wait_sent();
      wait_cycles(20);
      frame = new_frame(500, (NUM_XPORTS'(1) << IDLE) | (NUM_XPORTS'(1) << HELD) | CPU_BIT, 1'b1,
                        1'b0, 1'b0);
      stop_after_first = 1;
      tx_queue.push_back(frame);
      wait_sent();
      while (cycle < reset_until + 5) begin
        @(posedge clk);
      end
      stop_after_first = -1;
      check(frame.launched == (NUM_XPORTS'(1) << IDLE) && frame.reset_hit &&
              frame.beats[frame.beats.size()-1].err, $sformatf(
            "frame %0d launched %h, stopped %0d: the case did not arise", frame.id,
            frame.launched, frame.reset_hit));
      // Every copy the decision queued, and every copy queued ahead
      wanted += ahead + $countones(frame.queued_map());
      stopped.push_back(frame);
      drain(20);
    end
    paused_map = '0;
    end_phase();
    check(count_drop_disabled - base_disabled == wanted, $sformatf(
          "%0d disabled drops for %0d copies queued before the stop",
          count_drop_disabled - base_disabled, wanted));
    for (int index = checked_frames; index < frames.size(); index++) begin
      check((frames[index].delivered & HELD_MAP) == '0, $sformatf(
            "frame %0d queued before the stop was sent to %h", index,
            frames[index].delivered & HELD_MAP));
    end
  endtask

  // Frames whose good end beat arrives in the first cycle of a stop and whose
  // result comes in the next. They were received before the stop, so a VLAN
  // drop counts as usual, and a copy queued for a held egress during the stop
  // counts one disabled drop at its head.
  task automatic phase_stop_at_end(input int count);
    localparam int HELD = 5;
    tb_ibm_frame frame;
    int wanted;
    setup_phase("stop_at_end_25g", 1'b1, 1'b1, 1518);
    begin_counts();
    pace_line_rate = 1'b1;
    late_result = 1'b1;
    percent_room = 100;
    paused_map[HELD] = 1'b1;
    wanted = 0;
    for (int index = 0; index < count; index++) begin
      frame = new_frame(rnd_range(64, 400), NUM_XPORTS'(1) << HELD, 1'b0, 1'b0, index % 2 == 0);
      stop_at_end = 1'b1;
      tx_queue.push_back(frame);
      wait_sent();
      stop_at_end = 1'b0;
      while (cycle < reset_until + 5) begin
        @(posedge clk);
      end
      check(frame.reset_hit && !frame.beats[frame.beats.size()-1].err &&
              frame.final_cycle > frame.eop_cycle, $sformatf(
            "frame %0d stopped %0d, end %0d, result %0d: the case did not arise", frame.id,
            frame.reset_hit, frame.eop_cycle, frame.final_cycle));
      wanted += $countones(frame.queued_map());
    end
    paused_map = '0;
    end_phase();
    check(count_drop_disabled - base_disabled == wanted, $sformatf(
          "%0d disabled drops for %0d copies queued during the stop",
          count_drop_disabled - base_disabled, wanted));
    for (int index = checked_frames; index < frames.size(); index++) begin
      check(!frames[index].delivered[HELD], $sformatf(
            "frame %0d queued during the stop was sent", index));
    end
  endtask

  // Copies read from the buffer while the bypass keeps the crossbar input busy
  // with short frames. Long frames wait for held egresses, which are released
  // once a run of 65-byte frames to an idle egress has started, so the reads
  // share the crossbar input with the bypass and with each other. Every read
  // copy is checked against the drain of its egress from the prefill on.
  task automatic phase_prefill_drain(input bit speed25, input int mtu, input int long_count,
                                     input int short_count);
    localparam logic [NUM_XPORTS-1:0] HELD = (NUM_XPORTS'(1) << 4) | (NUM_XPORTS'(1) << 5) |
        (NUM_XPORTS'(1) << 7) | (NUM_XPORTS'(1) << 8);
    setup_phase($sformatf("prefill_drain_%0dg_mtu_%0d", speed25 ? 25 : 10, mtu), speed25, 1'b1,
                mtu);
    begin_counts();
    pace_line_rate = 1'b1;
    percent_room = 100;
    percent_grant = 100;
    percent_fast_keep = 100;
    check_drain = 1'b1;
    drain_checked = 0;
    drain_underruns = 0;
    egress_fast_map[3] = speed25;
    egress_fast_map[4] = 1'b1;
    egress_fast_map[5] = 1'b1;
    egress_fast_map[7] = 1'b0;
    egress_fast_map[8] = 1'b0;
    paused_map = HELD;
    for (int index = 0; index < long_count; index++) begin
      int egress;
      egress = index % 4;
      egress = egress + (egress < 2 ? 4 : 5);
      void'(new_frame(rnd_range(mtu / 2, mtu), NUM_XPORTS'(1) << egress, 1'b0, 1'b0, 1'b0));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    for (int index = 0; index < short_count; index++) begin
      void'(new_frame(65, NUM_XPORTS'(1) << 3, 1'b0, 1'b0, 1'b0));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    while (tx_queue.size() > short_count - 4) begin
      @(posedge clk);
    end
    paused_map = '0;
    end_phase();
    check_drain = 1'b0;
    $display("tb_ibm: port %0d phase %s: %0d read copies drained, %0d underruns", DUT_PORT,
             phase_name, drain_checked, drain_underruns);
    check(drain_checked == long_count, $sformatf(
          "%0d read copies checked for the drain, expected %0d", drain_checked, long_count));
  endtask

  // One stored copy at a time to a 10G egress, which is raised to 25G once the
  // copy's stream has started and sent a given number of beats: none (before
  // its header), one, three, half and all but the last. Each beat after the rise must carry
  // the raised figure of the interface's table.
  task automatic phase_raised_prefill(input bit speed25, input int mtu, input int len);
    localparam int EGRESS = 4;
    tb_ibm_frame frame;
    int beats;
    int offsets[5];
    int base_raised;
    int wait_start;
    setup_phase($sformatf("raised_prefill_%0dg_mtu_%0d", speed25 ? 25 : 10, mtu), speed25, 1'b1,
                mtu);
    begin_counts();
    fast_refuse = 1'b1;
    percent_grant = 100;
    percent_room = 35;
    base_raised = raised_streams;
    beats = (len + 15) / 16 + 1;
    offsets = '{0, 1, 3, beats / 2, beats - 2};

    // The rows of the table that the model must give
    check(model_raised_prefill(1518, 1'b1) == 88 && model_raised_prefill(9216, 1'b1) == 486 &&
            model_raised_prefill(1518, 1'b0) == 68 && model_raised_prefill(9216, 1'b0) == 369,
          "raised rows of the model against the interface table");

    foreach (offsets[index]) begin
      egress_fast_map[EGRESS] = 1'b0;
      frame = new_frame(len, NUM_XPORTS'(1) << EGRESS, 1'b0, 1'b0, 1'b0);
      raise_after_beats = offsets[index];
      raise_cycle = -1;
      raise_port = EGRESS;
      tx_queue.push_back(frame);
      wait_start = cycle;
      while (!frame.delivered[EGRESS] && cycle - wait_start < 20_000) begin
        @(posedge clk);
      end
      check(frame.delivered[EGRESS] && raise_cycle >= 0, $sformatf(
            "frame %0d to %0d delivered %0d, egress raised at %0d after %0d beats",
            frame.id, EGRESS, frame.delivered[EGRESS], raise_cycle, offsets[index]));
      raise_port = -1;
      drain(20);
    end
    end_phase();
    egress_fast_map[EGRESS] = 1'b0;
    $display("tb_ibm: port %0d phase %s: %0d copies raised under a read", DUT_PORT, phase_name,
             raised_streams - base_raised);
    check(raised_streams - base_raised == 5, $sformatf(
          "%0d copies checked after a rise, expected 5", raised_streams - base_raised));
  endtask

  task automatic phase_cpu_limit(input int count);
    setup_phase("cpu_limit", 1'b1, 1'b1, 1518);
    begin_counts();
    cpu_limit_phase = 1'b1;
    global_cfg.cpu_page_limit = 7'd6;
    paused_map[CPU_PORT] = 1'b1;
    for (int index = 0; index < count; index++) begin
      void'(new_frame(
          rnd_range(
              64, 900
          ),
          chance(
              50
          ) ? CPU_BIT : (CPU_BIT | random_map(
              1, 8, 1
          )),
          1'b0,
          1'b0,
          1'b0
      ));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    while (tx_queue.size() != 0 || tx_frame != null || final_pending) begin
      @(posedge clk);
    end
    wait_cycles(300);
    paused_map = '0;
    end_phase();
    check(count_drop_cpu_limit > base_cpu_limit, "CPU limit never reached");
  endtask

  // A frame of exactly the MTU whose end beat is empty, with only the pages
  // left free that admission reserves for the MTU, is stored and sent whole
  task automatic phase_exact_mtu(input int mtu);
    localparam int HELD_EGRESS = 5;
    localparam int EGRESS = 6;
    tb_ibm_frame frame;
    int need;
    int wait_start;
    need = (mtu + 16 + 255) / 256;
    setup_phase($sformatf("exact_mtu_%0d", mtu), 1'b1, 1'b1, mtu);
    begin_counts();
    fast_refuse = 1'b1;
    paused_map[HELD_EGRESS] = 1'b1;
    for (int index = 0; index < PAGES - need; index++) begin
      void'(new_frame(64, NUM_XPORTS'(1) << HELD_EGRESS, 1'b0, 1'b0, 1'b0));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    while (tx_queue.size() != 0 || tx_frame != null || final_pending) begin
      @(posedge clk);
    end
    wait_cycles(100);
    check(free_pages == PAGE_CNT_W'(need), $sformatf(
          "free pages %0d before the MTU frame, expected %0d", free_pages, need));
    percent_empty_end = 100;
    frame = new_frame(mtu, NUM_XPORTS'(1) << EGRESS, 1'b0, 1'b0, 1'b0);
    tx_queue.push_back(frame);
    wait_start = cycle;
    while (!frame.delivered[EGRESS] && cycle - wait_start < 20_000) begin
      @(posedge clk);
    end
    check(frame.admitted && frame.empty_end && frame.delivered[EGRESS], $sformatf(
          "frame of the MTU %0d with an empty end beat admitted %0d delivered %0d", mtu,
          frame.admitted, frame.delivered[EGRESS]));
    paused_map = '0;
    end_phase();
  endtask

  // Frames of a whole number of words, most of them with an empty end beat,
  // read while they are written and after
  task automatic phase_empty_end(input string name, input bit speed25, input int count);
    setup_phase(name, speed25, 1'b1, 1518);
    begin_counts();
    percent_empty_end = 70;
    count_folded_ends = 0;
    count_empty_ends = 0;
    queue_random(count, 6, 5, 30, 25, 1518);
    foreach (tx_queue[index]) begin
      tx_queue[index].len = max_int(64, tx_queue[index].len / 16 * 16);
    end
    end_phase();
    $display("tb_ibm: port %0d phase %s: stored copies with an empty end beat, %0d ended early and %0d late",
             DUT_PORT, phase_name, count_folded_ends, count_empty_ends);
    check(count_folded_ends > 0 && count_empty_ends > 0,
          "stored copies of frames with an empty end beat did not end both ways");
  endtask

  // The CPU queue limit counts ceil((L + 16) / 256) pages for a frame with
  // an empty end beat as for any other
  task automatic phase_cpu_limit_empty_end(input int count);
    setup_phase("cpu_limit_empty_end", 1'b1, 1'b1, 1518);
    begin_counts();
    cpu_limit_phase = 1'b1;
    percent_empty_end = 100;
    global_cfg.cpu_page_limit = 7'd6;
    paused_map[CPU_PORT] = 1'b1;
    for (int index = 0; index < count; index++) begin
      void'(new_frame(240 + 256 * rnd_range(0, 2), CPU_BIT, 1'b0, 1'b0, 1'b0));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    while (tx_queue.size() != 0 || tx_frame != null || final_pending) begin
      @(posedge clk);
    end
    wait_cycles(300);
    paused_map = '0;
    end_phase();
    check(count_drop_cpu_limit > base_cpu_limit, "CPU limit never reached");
  endtask

  // Back-to-back jumbo frames at 25G line rate, each read from the buffer by
  // one stream to one egress, or to two for a multicast frame, that drains at
  // about the line rate. A page is free
  // once written and passed by the only copy that needs it, so every frame
  // finds the pages of the MTU at its SOF.
  task automatic phase_jumbo_stored(input int count, input bit multicast);
    logic [NUM_XPORTS-1:0] map;
    string kind;
    kind = multicast ? "multicast" : "unicast";
    setup_phase({"jumbo_stored_", kind}, 1'b1, 1'b1, MTU_MAX);
    begin_counts();
    pace_line_rate = 1'b1;
    fast_refuse = 1'b1;
    percent_grant = 100;
    // Room on both egresses of a multicast stream in 62% of cycles
    percent_room = multicast ? 79 : 62;
    mc_grant_whole = 1'b1;
    egress_fast_map[3] = 1'b1;
    egress_fast_map[4] = 1'b1;
    map = multicast ? ((NUM_XPORTS'(1) << 3) | (NUM_XPORTS'(1) << 4)) : (NUM_XPORTS'(1) << 3);
    for (int index = 0; index < count; index++) begin
      void'(new_frame(MTU_MAX, map, multicast, 1'b0, 1'b0));
      tx_queue.push_back(frames[frames.size()-1]);
    end
    end_phase();
    for (int index = checked_frames; index < frames.size(); index++) begin
      check(frames[index].admitted && frames[index].delivered == map, $sformatf(
            "stored jumbo %0d admitted %0d delivered %h", index, frames[index].admitted,
            frames[index].delivered));
    end
    check(count_drop_admission == base_admission, $sformatf(
          "%0d stored jumbo frames refused admission", count_drop_admission - base_admission));
  endtask

  // Main sequence
  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 32'h9E37_79B9 ^ unsigned'(seed * 7919 + 1 + DUT_PORT * 104_729);
    passed = 0;
    failed = 0;
    done = 1'b0;
    cycle = 0;
    phase_name = "reset";
    ctl = '0;
    ctl.enable = 1'b1;
    cfg = '0;
    cfg.speed = SPEED_25G;
    cfg.cut_through = 1'b1;
    cfg.mtu = LEN_W'(1518);
    cfg.port_vid = VID_W'(1);
    global_cfg = '0;
    global_cfg.cut_words = WORD_CNT_W'(3);
    global_cfg.cpu_page_limit = 7'd127;
    egress_fast_map = '0;
    egress_enable_map = '1;
    egress_room_map = '1;
    rx_beat_valid = 1'b0;
    rx_beat = '0;
    rx_sof_cycle = '0;
    sof_offset = 0;
    last_speed25 = 1'b1;
    rise_seen = 1'b0;
    rise_cycle = 0;
    count_speed_hold = 0;
    expect_speed_hold = 0;
    egress_speed_hold = '0;
    for (int egress = 0; egress < NUM_XPORTS; egress++) begin
      egress_speed_hold_port[egress] = '0;
    end
    fwd = '0;
    arb_ibm_grant = '0;
    arb_ibm_chain = '0;
    grant_next = '0;
    tx_frame = null;
    decision_frame = null;
    final_pending = 1'b0;
    stream_busy = '0;
    stream_bypass = '0;
    egress_busy = '0;
    reset_until = 0;
    in_reset = 1'b0;
    stop_after_first = -1;
    stop_at_end = 1'b0;
    stop_length = 40;
    disturb = 1'b0;
    scripted = 1'b0;
    for (int port = 0; port < NUM_XPORTS; port++) begin
      disable_until[port] = 0;
      disable_last_end[port] = -1;
      last_id[port][0] = -1;
      last_id[port][1] = -1;
    end
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_rate[stream]  = 0;
      stream_map[stream]   = '0;
      stream_stomp[stream] = '0;
      stream_meta[stream]  = '0;
      stream_grant_fast[stream] = '0;
      stream_rise_cycle[stream] = -1;
    end
    raise_port = -1;
    raise_after_beats = 0;
    raise_cycle = -1;
    raised_streams = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) begin
      @(posedge clk);
    end
    check(free_pages == PAGE_CNT_W'(PAGES), "free list full after init");

    if (CPU_INSTANCE) begin
      phase_random("cpu_random", 1'b1, 1'b0, 400, 1'b0, 60);
      phase_random("cpu_congested", 1'b1, 1'b0, 300, 1'b0, 4);
      phase_random("cpu_resets", 1'b1, 1'b0, 300, 1'b1, 40);
    end else begin
      phase_random("random_25g", 1'b1, 1'b1, 500, 1'b0, 60);
      phase_random("random_10g", 1'b0, 1'b1, 400, 1'b0, 60);
      phase_runt_between_10g();
      phase_random("store_forward_10g", 1'b0, 1'b0, 200, 1'b0, 60);
      phase_random("mtu_4000_25g", 1'b1, 1'b1, 120, 1'b0, 60, 4000);
      phase_random("mtu_9216_10g", 1'b0, 1'b1, 60, 1'b0, 60, MTU_MAX);
      phase_random("mtu_300_25g", 1'b1, 1'b1, 200, 1'b0, 60, 300);
      phase_random("congested_25g", 1'b1, 1'b1, 400, 1'b0, 4);
      phase_jumbo_admission(PAGES - NEED_JUMBO);
      phase_jumbo_admission(PAGES - NEED_JUMBO + 1);
      phase_jumbo_bypass(8);
      phase_late_result(40);
      phase_runt_between();
      phase_cpu_limit(20);
      phase_stale_busy(10, 6);
      phase_stop_after_fast(5, 0);
      phase_stop_after_fast(5, 4);
      phase_stop_at_end(8);
      phase_prefill_drain(1'b1, 1518, 8, 400);
      phase_prefill_drain(1'b1, 4000, 3, 500);
      phase_prefill_drain(1'b0, 1518, 8, 200);
      phase_prefill_drain(1'b0, 4000, 3, 250);
      phase_raised_prefill(1'b1, 1518, 1500);
      phase_raised_prefill(1'b1, MTU_MAX, 4000);
      phase_raised_prefill(1'b0, 1518, 1500);
      phase_raised_prefill(1'b0, MTU_MAX, 4000);
      phase_random("resets_25g", 1'b1, 1'b1, 500, 1'b1, 60);
      phase_random("resets_10g", 1'b0, 1'b1, 300, 1'b1, 20);
      phase_random("resets_congested_25g", 1'b1, 1'b1, 300, 1'b1, 5);
      phase_exact_mtu(240);
      phase_exact_mtu(1520);
      phase_exact_mtu(9200);
      phase_empty_end("empty_end_25g", 1'b1, 300);
      phase_empty_end("empty_end_10g", 1'b0, 200);
      phase_cpu_limit_empty_end(20);
      phase_jumbo_stored(6, 1'b0);
      phase_jumbo_stored(6, 1'b1);
    end
    $display("ibm: first results that found the bypass stream held: %0d", count_bypass_held);
    done = 1'b1;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $display("ibm: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_ibm: watchdog at cycle %0d on port %0d", cycle, DUT_PORT);
    end
  end

endmodule
