// Ingress buffer manager checks. Page ownership and its checks are kept by
// tg_page_life_chk.
//
// Each property is one boolean expression so that the formal flow can read it
// as well. The reset only disables the properties and is never flopped.
// verilator lint_off SYNCASYNCNET
module tg_ibm_chk
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic read_valid,
    input logic [WORD_CNT_W-1:0] read_word,
    input logic [WORD_CNT_W-1:0] read_frame_words,

    input logic rx_beat_valid,
    input logic rx_beat_hdr,
    input logic rx_beat_eop,
    input logic rx_beat_err,
    input logic fwd_valid,
    input logic fwd_final,
    input logic sof_valid,
    input logic [PAGE_W-1:0] sof_frame,
    input logic enqueue_valid,
    input logic [PAGE_W-1:0] enqueue_frame,
    input logic enqueue_class,
    input logic fast_req_valid,
    input logic fast_req_class,
    input logic fast_previous,
    input logic grant_valid,
    input logic grant_fast,
    input logic [NUM_XPORTS-1:0] grant_map,
    input logic start_valid,
    input logic [STREAM_W-1:0] start_stream,
    input logic [1:0] bypass_unit_valid,
    // Bypass units: header taken, fast request, grant awaited, and the
    // decisions of the current and the closed frame and what each unit gets
    input logic [1:0] bypass_header_unit,
    input logic [1:0] bypass_unit_start,
    input logic [1:0] bypass_unit_asked,
    input logic [1:0] bypass_unit_waiting,
    input logic bypass_decide,
    input logic [NUM_XPORTS-1:0] bypass_stomp,
    input logic bypass_previous_decide,
    input logic [NUM_XPORTS-1:0] bypass_previous_stomp,
    input logic [1:0] bypass_unit_decide,
    input logic [1:0][NUM_XPORTS-1:0] bypass_unit_stomp,
    input logic start_empty,
    input logic [PAGE_W-1:0] start_frame,
    input logic [NUM_XPORTS-1:0] start_map,

    // Chained copies
    input logic chain_valid,
    input logic [STREAM_W-1:0] chain_stream,
    input logic [PAGE_W-1:0] chain_frame,
    input logic chain_mc,
    input logic [NUM_XPORTS-1:0] chain_map,
    input logic [NUM_XPORTS-1:0] chain_uc_allow,
    input logic [NUM_XPORTS-1:0] chain_mc_allow,
    input logic [NUM_XPORTS-1:0] egress_fast_map,
    input tg_speed_e rx_speed,
    input logic [CYCLE_W-1:0] rx_sof_cycle,
    input logic [CYCLE_W-1:0] cycle_now,
    input logic start_rate_fast,
    input logic out_hdr,
    input logic [WORD_CNT_W-1:0] out_prefill_words,
    input logic [READ_STREAMS-1:0] stream_active,
    input logic [READ_STREAMS-1:0] stream_cpu,
    input logic [READ_STREAMS-1:0] stream_raised,
    input logic out_valid,
    input logic [STREAM_W-1:0] out_stream,
    input logic out_eop,
    input logic release_valid,
    input logic [STREAM_W-1:0] release_stream,

    // Enqueue behind a fast ask
    input logic ask_cut,
    input logic late_enqueue_fire,
    input logic [NUM_XPORTS-1:0] late_queued_map,
    input logic [NUM_XPORTS-1:0] late_live_map,
    input logic [NUM_XPORTS-1:0] late_launched_map
);

  // A copy to a stalled CPU can wait while hundreds of frames arrive, so the
  // numbers must span far more than a buffer's worth of frames
  localparam int unsigned SEQ_W = 16;

  // Reads behind writer
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_valid) || (read_word < read_frame_words));

  // Final results owed, one per header. A header may come before the final
  // result of the frame ahead only when that frame ended bad, and never
  // while an older frame still owes its own. A result in the header's cycle
  // is the older frame's.
  logic [1:0] finals_owed_q;
  logic [1:0] finals_owed_now;
  logic end_bad_q;

  assign finals_owed_now = finals_owed_q - ((fwd_valid && fwd_final && (finals_owed_q != '0)) ?
      2'd1 : 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finals_owed_q <= '0;
      end_bad_q <= 1'b0;
    end else begin
      finals_owed_q <= finals_owed_now + ((rx_beat_valid && rx_beat_hdr) ? 2'd1 : 2'd0);
      if (rx_beat_valid && !rx_beat_hdr && rx_beat_eop) begin
        end_bad_q <= rx_beat_err;
      end
    end
  end
  a_final_before_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rx_beat_valid && rx_beat_hdr) || (finals_owed_now == '0) ||
      ((finals_owed_now == 2'd1) && end_bad_q));

  // Enqueue behind a fast ask. A final result that asks for the fast path in
  // a cycle its frame is not cut by a stop must queue, in the next cycle,
  // every copy of its map that the grant did not launch, whatever stop comes
  // in between. A header in the cycle of the ask closes the frame instead,
  // which has then ended short and queues nothing.
  logic late_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_due_q <= 1'b0;
    end else begin
      late_due_q <= fast_req_valid && fwd_final && !ask_cut && !(rx_beat_valid && rx_beat_hdr);
    end
  end
  a_late_enqueue_keeps_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !late_due_q ||
      (late_enqueue_fire && (late_queued_map == (late_live_map & ~late_launched_map))));

  // Order per egress and class
  // Frames are numbered at their header, and every copy that starts must be
  // younger than the last one started for that egress and class. A fast grant
  // for a frame closed by the next header is that frame's.
  logic [SEQ_W-1:0] header_seq_q;
  logic [SEQ_W-1:0] frame_seq_q[PAGES];
  logic [PAGES-1:0] frame_class_q;
  logic fast_class_q;
  logic [SEQ_W-1:0] last_seq_q[2*NUM_XPORTS];
  logic [2*NUM_XPORTS-1:0] last_valid_q;

  logic launch_valid;
  logic [NUM_XPORTS-1:0] launch_map;
  logic [SEQ_W-1:0] launch_seq;
  logic launch_class;
  logic order_ok;

  always_comb begin
    launch_valid = 1'b0;
    launch_map   = '0;
    launch_seq   = header_seq_q - (fast_previous ? SEQ_W'(1) : SEQ_W'(0));
    launch_class = fast_class_q;
    if (grant_valid && grant_fast) begin
      launch_valid = 1'b1;
      launch_map   = grant_map;
    end else if (start_valid && !start_empty) begin
      launch_valid = 1'b1;
      launch_map   = start_map;
      launch_seq   = frame_seq_q[start_frame];
      launch_class = frame_class_q[start_frame];
    end else if (chain_valid) begin
      launch_valid = 1'b1;
      launch_map   = chain_map;
      launch_seq   = frame_seq_q[chain_frame];
      launch_class = frame_class_q[chain_frame];
    end
  end

  // Last-sequence table slot
  function automatic int unsigned order_slot(input int unsigned port, input logic klass);
    return klass ? NUM_XPORTS + port : port;
  endfunction

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned port = 0; port < NUM_XPORTS; port++) begin
      logic [SEQ_W-1:0] distance;
      distance = launch_seq - last_seq_q[order_slot(port, launch_class)];
      if (launch_valid && launch_map[port] && last_valid_q[order_slot(
              port, launch_class
          )] && ((distance == '0) || distance[SEQ_W-1])) begin
        order_ok = 1'b0;
      end
    end
  end

  logic [SEQ_W-1:0] last_seq_next[2*NUM_XPORTS];
  logic [2*NUM_XPORTS-1:0] last_valid_next;

  always_comb begin
    last_seq_next   = last_seq_q;
    last_valid_next = last_valid_q;
    for (int unsigned port = 0; port < NUM_XPORTS; port++) begin
      if (launch_valid && launch_map[port]) begin
        last_seq_next[order_slot(port, launch_class)]   = launch_seq;
        last_valid_next[order_slot(port, launch_class)] = 1'b1;
      end
    end

    // Forget a last copy once it is half the number space old, so that the
    // comparison never wraps. The age is compared, not matched, because a
    // copy that waited long may start already that old.
    for (int slot = 0; slot < 2 * NUM_XPORTS; slot++) begin
      logic [SEQ_W-1:0] age;
      age = header_seq_q - last_seq_next[slot];
      if (age[SEQ_W-1]) begin
        last_valid_next[slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_seq_q  <= '0;
      frame_class_q <= '0;
      fast_class_q  <= 1'b0;
      last_valid_q  <= '0;
      for (int page = 0; page < PAGES; page++) begin
        frame_seq_q[page] <= '0;
      end
      for (int slot = 0; slot < 2 * NUM_XPORTS; slot++) begin
        last_seq_q[slot] <= '0;
      end
    end else begin
      if (rx_beat_valid && rx_beat_hdr) begin
        header_seq_q <= header_seq_q + SEQ_W'(1);
      end
      if (sof_valid) begin
        frame_seq_q[sof_frame] <= header_seq_q;
      end
      if (enqueue_valid) begin
        frame_class_q[enqueue_frame] <= enqueue_class;
      end
      if (fast_req_valid) begin
        fast_class_q <= fast_req_class;
      end
      last_seq_q   <= last_seq_next;
      last_valid_q <= last_valid_next;
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  // Chained copies. A read stream owes the frames it has started or been
  // chained and not yet ended. It is chained only while it owes its current
  // frame, never beside a grant and only to egresses the arbiter left open,
  // and it is released only once it owes nothing.
  logic [1:0] owed_q[READ_STREAMS];
  logic [READ_STREAMS-1:0] owed_one;
  logic [READ_STREAMS-1:0] release_whole;

  always_comb begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      logic ends;
      ends = out_valid && out_eop && (out_stream == STREAM_W'(stream));
      owed_one[stream] = owed_q[stream] == 2'd1;
      release_whole[stream] = !(release_valid && (release_stream == STREAM_W'(stream))) ||
          (owed_q[stream] == 2'd0) ||
          (owed_one[stream] && ends && !(chain_valid && (chain_stream == STREAM_W'(stream))));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < READ_STREAMS; stream++) begin
        owed_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < READ_STREAMS; stream++) begin
        logic [1:0] owed;
        owed = owed_q[stream];
        if (start_valid && (start_stream == STREAM_W'(stream))) begin
          owed = start_empty ? 2'd0 : 2'd1;
        end
        if (chain_valid && (chain_stream == STREAM_W'(stream))) begin
          owed = owed + 2'd1;
        end
        if (out_valid && out_eop && (out_stream == STREAM_W'(stream))) begin
          owed = owed - 2'd1;
        end
        owed_q[stream] <= owed;
      end
    end
  end

  a_chain_owes_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chain_valid || (int'(chain_stream) < READ_STREAMS && owed_one[chain_stream]));
  a_chain_not_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(chain_valid && grant_valid));
  a_chain_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chain_valid || ((chain_map != '0) &&
      ((chain_map & ~(chain_mc ? chain_mc_allow : chain_uc_allow)) == '0)));
  a_chain_unicast_one_egress :
  assert property (@(posedge clk) disable iff (!rst_n) !chain_valid || chain_mc || $onehot(
      chain_map
  ));
  // A chain keeps the read budget of its start, so it must not outlive a
  // change of its egress speed
  logic [READ_STREAMS-1:0] start_fast_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_fast_q <= '0;
    end else if (start_valid && (int'(start_stream) < READ_STREAMS)) begin
      start_fast_q[start_stream] <= start_rate_fast;
    end
  end
  a_chain_same_speed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chain_valid || (int'(chain_stream) >= READ_STREAMS) ||
      (((chain_map & egress_fast_map) != '0) == start_fast_q[chain_stream]));

  // A stream granted for a 10G egress that has run at 25G for two cycles sends
  // the raised prefill, and no beat of a copy carries less than the one
  // before it
  logic [NUM_XPORTS-1:0] start_map_q[READ_STREAMS];
  logic [READ_STREAMS-1:0] raised_seen_q;
  logic [WORD_CNT_W-1:0] last_prefill_q[READ_STREAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raised_seen_q <= '0;
      for (int stream = 0; stream < READ_STREAMS; stream++) begin
        start_map_q[stream] <= '0;
        last_prefill_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < READ_STREAMS; stream++) begin
        raised_seen_q[stream] <= stream_active[stream] && !stream_cpu[stream] &&
            !start_fast_q[stream] && ((start_map_q[stream] & egress_fast_map) != '0);
      end
      if (start_valid && (int'(start_stream) < READ_STREAMS)) begin
        start_map_q[start_stream]   <= start_map;
        raised_seen_q[start_stream] <= 1'b0;
      end
      if (out_valid && (int'(out_stream) < READ_STREAMS)) begin
        last_prefill_q[out_stream] <= out_prefill_words;
      end
    end
  end

  for (genvar stream = 0; stream < READ_STREAMS; stream++) begin : g_raise
    a_raised_prefill :
    assert property (@(posedge clk) disable iff (!rst_n)
        raised_seen_q[stream] && stream_active[stream] && !start_fast_q[stream] &&
        ((start_map_q[stream] & egress_fast_map) != '0) |-> stream_raised[stream]);
  end

  a_prefill_never_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (int'(out_stream) < READ_STREAMS) && !out_hdr |->
      out_prefill_words >= last_prefill_q[out_stream]);

  // No fast path from the SOF of the first 25G frame after a 10G frame until
  // 4,096 cycles later, counted here on a clock of its own
  localparam int unsigned RISE_HOLD = 4096;
  logic [31:0] clock_q;
  logic [31:0] frame_sof;
  logic [31:0] rise_sof_q;
  logic rise_valid_q;
  tg_speed_e last_speed_q;
  logic frame_held_q;
  logic rising;

  assign frame_sof = clock_q - 32'(CYCLE_W'(cycle_now - rx_sof_cycle));
  assign rising = rx_beat_valid && rx_beat_hdr && (rx_speed == SPEED_25G) &&
      (last_speed_q == SPEED_10G);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_q <= '0;
      rise_sof_q <= '0;
      rise_valid_q <= 1'b0;
      last_speed_q <= SPEED_25G;
      frame_held_q <= 1'b0;
    end else begin
      clock_q <= clock_q + 1'b1;
      if (rx_beat_valid && rx_beat_hdr) begin
        last_speed_q <= rx_speed;
        frame_held_q <= rising || (rise_valid_q && (frame_sof - rise_sof_q < 32'(RISE_HOLD)));
      end
      if (rising) begin
        rise_sof_q   <= frame_sof;
        rise_valid_q <= 1'b1;
      end
    end
  end

  a_no_fast_after_rise :
  assert property (@(posedge clk) disable iff (!rst_n) fast_req_valid |-> !frame_held_q);

  a_release_whole :
  assert property (@(posedge clk) disable iff (!rst_n) &release_whole);

  // The two bypass units never send in the same cycle
  a_bypass_units_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(&bypass_unit_valid));

  // Every header finds a bypass unit that is free to take it
  a_header_finds_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rx_beat_valid && rx_beat_hdr) || (bypass_header_unit != '0));

  // Frame numbers of the bypass units. A unit notes the number of the frame
  // whose header it takes. The current frame is the last one numbered and
  // the closed frame the one before.
  logic [SEQ_W-1:0] unit_seq_q[2];
  logic [1:0] unit_seq_valid_q;
  logic [1:0] unit_current;
  logic [1:0] unit_previous;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_seq_q[0] <= '0;
      unit_seq_q[1] <= '0;
      unit_seq_valid_q <= '0;
    end else begin
      for (int unit = 0; unit < 2; unit++) begin
        if (bypass_unit_start[unit]) begin
          unit_seq_q[unit] <= header_seq_q + SEQ_W'(1);
          unit_seq_valid_q[unit] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unit = 0; unit < 2; unit++) begin
      unit_current[unit] = unit_seq_valid_q[unit] && (unit_seq_q[unit] == header_seq_q);
      unit_previous[unit] = unit_seq_valid_q[unit] &&
          (unit_seq_q[unit] == header_seq_q - SEQ_W'(1));
    end
  end

  // Only the unit of the current frame asks for the fast path, with the
  // request itself, and a header never takes it in that cycle. The grant
  // then finds that unit still waiting for it, so the arbiter never launches
  // a copy that no unit sends.
  logic [1:0] asked_unit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_unit_q <= '0;
    end else begin
      asked_unit_q <= bypass_unit_asked;
    end
  end
  a_asking_unit_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bypass_unit_asked == '0) || (fast_req_valid && ((bypass_unit_asked & ~unit_current) == '0)));
  a_asking_unit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bypass_unit_asked & bypass_unit_start) == '0);
  a_fast_grant_unit_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(grant_valid && grant_fast) ||
      ((asked_unit_q != '0) && ((asked_unit_q & ~bypass_unit_waiting) == '0)));

  // Each decision reaches exactly the unit that holds its frame, if any, with
  // its own stomp map. A closed frame whose unit the next header took gets
  // its decision at no unit.
  for (genvar unit = 0; unit < 2; unit++) begin : g_unit
    a_decide_own_unit :
    assert property (@(posedge clk) disable iff (!rst_n)
        bypass_unit_decide[unit] == ((bypass_decide && unit_current[unit]) ||
        (bypass_previous_decide && unit_previous[unit])));
    a_decide_own_stomp :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bypass_unit_decide[unit] ||
        (bypass_unit_stomp[unit] == (unit_current[unit] ? bypass_stomp : bypass_previous_stomp)));
  end

endmodule

bind tg_ibm tg_ibm_chk u_ibm_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .read_valid(read_valid),
    .read_word(read_word),
    .read_frame_words(frame_state[read_frame].words),
    .rx_beat_valid(rx_beat_valid),
    .rx_beat_hdr(rx_beat.hdr),
    .rx_beat_eop(rx_beat.eop),
    .rx_beat_err(rx_beat.err),
    .fwd_valid(fwd.valid),
    .fwd_final(fwd.final_decision),
    .sof_valid(sof_event.valid),
    .sof_frame(sof_event.frame),
    .enqueue_valid(enqueue.valid),
    .enqueue_frame(enqueue.frame),
    .enqueue_class(enqueue.mc_class),
    .bypass_unit_valid(unit_out_valid),
    .bypass_header_unit(header_unit),
    .bypass_unit_start({g_bypass[1].u_bypass.rx_start, g_bypass[0].u_bypass.rx_start}),
    .bypass_unit_asked({g_bypass[1].u_bypass.bypass_req, g_bypass[0].u_bypass.bypass_req}),
    .bypass_unit_waiting({g_bypass[1].u_bypass.grant_wait, g_bypass[0].u_bypass.grant_wait}),
    .bypass_decide(bypass_decide),
    .bypass_stomp(bypass_stomp),
    .bypass_previous_decide(bypass_previous_decide),
    .bypass_previous_stomp(bypass_previous_stomp),
    .bypass_unit_decide({g_bypass[1].u_bypass.bypass_decide, g_bypass[0].u_bypass.bypass_decide}),
    .bypass_unit_stomp({g_bypass[1].u_bypass.bypass_stomp, g_bypass[0].u_bypass.bypass_stomp}),
    .fast_req_valid(ibm_arb_fast_req.valid),
    .fast_req_class(ibm_arb_fast_req.mc_class),
    .fast_previous(u_writer.previous_fast_pending_q),
    .grant_valid(arb_ibm_grant.valid),
    .grant_fast(arb_ibm_grant.fast),
    .grant_map(arb_ibm_grant.port_map),
    .start_valid(stream_start.valid),
    .start_stream(stream_start.stream),
    .start_empty(stream_start.empty),
    .start_frame(stream_start.frame),
    .start_map(stream_start.port_map),
    .chain_valid(stream_chain.valid),
    .chain_stream(stream_chain.stream),
    .chain_frame(stream_chain.frame),
    .chain_mc(stream_chain.mc),
    .chain_map(stream_chain.port_map),
    .chain_uc_allow(arb_ibm_chain.uc_map),
    .chain_mc_allow(arb_ibm_chain.mc_map),
    .egress_fast_map(egress_fast_map),
    .rx_speed(cfg.speed),
    .rx_sof_cycle(rx_sof_cycle),
    .cycle_now(cycle_now),
    .start_rate_fast(stream_start.rate_fast),
    .out_hdr(ibm_xbar_beat.beat.hdr),
    .out_prefill_words(ibm_xbar_beat.meta.prefill_words),
    .stream_active(u_reader.stream_active_q),
    .stream_cpu(u_reader.stream_cpu_q),
    .stream_raised(u_reader.stream_raised_q),
    .out_valid(ibm_xbar_beat.valid),
    .out_stream(ibm_xbar_beat.stream),
    .out_eop(ibm_xbar_beat.beat.eop),
    .release_valid(ibm_arb_release.valid),
    .release_stream(ibm_arb_release.stream),
    .ask_cut(u_writer.frame_cut),
    .late_enqueue_fire(u_writer.enqueue_fire),
    .late_queued_map(u_writer.queued_map),
    .late_live_map(u_writer.live_map),
    .late_launched_map(u_writer.launched_map)
);
