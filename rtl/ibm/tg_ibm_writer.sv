// Writer and forwarding decision of one ingress. A frame is admitted at its
// header beat when the free list holds the pages a frame of the port's MTU
// needs, then written word by word from a fresh page, one pipeline stage
// behind the receive stream. The fast-path request follows the first
// forwarding result. The final result, once the fast grant is known, decides
// which copies are queued, dropped or stomped.
module tg_ibm_writer
  import tg_pkg::*;
  import tg_ibm_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input tg_port_ctl_t ctl,
    // Only speed, cut-through mode and MTU are taken at SOF here, and the
    // receive stream's start flag and the grant's class are not needed
    // verilator lint_off UNUSEDSIGNAL
    input tg_port_cfg_t cfg,
    input logic [NUM_XPORTS-1:0] egress_fast_map,
    input logic [NUM_XPORTS-1:0] egress_enable_map,

    input logic rx_beat_valid,
    input tg_beat_t rx_beat,
    input logic [CYCLE_W-1:0] rx_sof_cycle,
    input logic [CYCLE_W-1:0] cycle_now,
    input tg_fwd_t fwd,
    input tg_grant_t arb_ibm_grant,
    // verilator lint_on UNUSEDSIGNAL
    output tg_fast_req_t ibm_arb_fast_req,

    // Queue state
    input logic [NUM_XPORTS-1:0] voq_busy_map,
    input logic [NUM_XPORTS-1:0] mc_queue_uc_map,
    input logic [NUM_XPORTS-1:0] mc_queue_mc_map,
    input logic cpu_over,
    input logic current_refs_one,
    input logic stream_free,
    input logic stream_ending,

    // Bypass control
    input logic bypass_collecting,
    output logic bypass_req,
    output logic bypass_abandon,
    output tg_meta_t bypass_meta,
    output logic bypass_decide,
    output logic [NUM_XPORTS-1:0] bypass_stomp,
    output logic bypass_previous_decide,
    output logic [NUM_XPORTS-1:0] bypass_previous_stomp,

    // Free list
    input logic free_init_done,
    input logic [PAGE_CNT_W-1:0] free_count,
    input logic [PAGE_W-1:0] free_head_page,
    output logic free_pop,
    output logic free_push,
    output logic [PAGE_W-1:0] free_push_page,

    // Buffer write
    output logic bank_write_valid,
    output logic [BUF_ADDR_W-1:0] bank_write_addr,
    output logic [DATA_W-1:0] bank_write_data,

    // Page links and frame table
    output logic [PAGE_W-1:0] page_link[PAGES],
    output tg_ibm_frame_state_t frame_state[PAGES],
    output tg_ibm_frame_meta_t frame_meta[PAGES],
    output logic info_write,
    output logic [PAGE_W-1:0] info_write_frame,
    output tg_ibm_frame_info_t info_write_data,

    output tg_ibm_enqueue_t enqueue,
    output tg_ibm_frame_event_t sof_event,
    output tg_ibm_frame_event_t alloc_event,
    output tg_ibm_frame_event_t release_event,
    output logic [PAGE_W-1:0] current_frame,

    output logic drop_vlan,
    output logic drop_admission,
    output logic drop_cpu_limit,
    output logic [NUM_XPORTS-1:0] decision_stomp_map
);

  localparam logic [NUM_XPORTS-1:0] CPU_BIT = NUM_XPORTS'(1) << CPU_PORT;
  localparam bit IS_CPU = (PORT == CPU_PORT);

  // Current frame
  logic current_active_q;
  logic current_admitted_q;
  logic [PAGE_W-1:0] current_frame_q;
  logic [PAGE_W-1:0] current_page_q;
  logic [WORD_CNT_W-1:0] current_word_q;
  logic [PAGE_CNT_W-1:0] current_pages_q;
  logic current_eop_seen_q;
  logic current_truncated_q;
  tg_speed_e current_speed_q;
  logic current_cut_through_q;
  logic [CYCLE_W-1:0] current_sof_cycle_q;
  logic [WORD_CNT_W-1:0] current_mtu_words_q;
  logic current_sof_committed_q;
  logic current_eop_committed_q;
  logic current_released_q;

  // Decision
  logic current_first_seen_q;
  logic current_first_early_q;
  logic current_fast_pending_q;
  logic current_fast_asked_q;
  logic [NUM_XPORTS-1:0] current_launched_q;
  logic current_final_known_q;
  // Kept whole, although its valid and final flags are implied
  // verilator lint_off UNUSEDSIGNAL
  tg_fwd_t current_final_q;
  // verilator lint_on UNUSEDSIGNAL
  logic current_enqueue_done_q;
  logic current_stopped_q;
  logic current_end_bad_q;

  // Frame closed by the next header before its final result came
  logic previous_owed_q;
  logic previous_open_q;
  logic previous_first_early_q;
  logic previous_fast_pending_q;
  logic [NUM_XPORTS-1:0] previous_launched_q;
  logic previous_final_known_q;
  logic [NUM_XPORTS-1:0] previous_live_q;
  logic [CYCLE_W-1:0] previous_sof_cycle_q;

  // Page walk of a frame freed while it is written
  logic walk_started_q;
  logic [PAGE_W-1:0] walk_page_q;

  // Commit stage
  logic commit_valid_q;
  logic commit_write_q;
  logic commit_sof_q;
  logic commit_eop_q;
  logic commit_err_q;
  logic commit_link_q;
  logic [PAGE_W-1:0] commit_link_from_q;
  logic [PAGE_W-1:0] commit_frame_q;
  logic [PAGE_W-1:0] commit_page_q;
  logic [PAGE_OFFSET_W-1:0] commit_offset_q;
  logic [WORD_CNT_W-1:0] commit_words_q;
  logic [PAGE_CNT_W-1:0] commit_pages_q;
  logic [NBYTES_W-1:0] commit_nbytes_q;
  logic [DATA_W-1:0] commit_data_q;
  tg_speed_e commit_speed_q;
  logic commit_cut_ok_q;

  logic in_reset;
  // The CPU instance admits on one free page and never reads the MTU sum
  // verilator lint_off UNUSEDSIGNAL
  logic [LEN_W:0] mtu_sum;
  logic [NEED_W-1:0] mtu_pages;
  logic [WORD_CNT_W-1:0] mtu_words;
  // verilator lint_on UNUSEDSIGNAL
  logic rx_header;
  logic rx_data;
  logic rx_empty_end;
  logic admit;
  logic page_needed;
  logic page_missing;
  logic data_write;

  assign in_reset  = ctl.soft_reset || !ctl.enable;
  assign rx_header = rx_beat_valid && rx_beat.hdr;
  assign rx_data   = rx_beat_valid && !rx_beat.hdr && current_active_q && !current_eop_seen_q;

  // Admission needs ceil((MTU + 16) / 256) pages
  assign mtu_sum   = (LEN_W + 1)'(cfg.mtu) + (LEN_W + 1)'(16 + 255);
  assign mtu_pages = NEED_W'(mtu_sum >> 8);

  // A frame of the MTU takes ceil(MTU / 16) words plus its header. An injected
  // frame may be as long as MTU_MAX whatever the CPU port's MTU, so the prefill
  // of CPU frames is worked out for MTU_MAX.
  if (IS_CPU) begin : g_mtu_words_cpu
    assign mtu_words = WORD_CNT_W'((MTU_MAX + 31) >> 4);
  end else begin : g_mtu_words_port
    assign mtu_words = WORD_CNT_W'(((LEN_W + 1)'(cfg.mtu) + (LEN_W + 1)'(31)) >> 4);
  end
  if (IS_CPU) begin : g_admit_cpu
    assign admit = free_init_done && !in_reset && (free_count != '0);
  end else begin : g_admit_port
    assign admit = free_init_done && !in_reset && (NEED_W'(free_count) >= mtu_pages);
  end

  // An empty end beat (a lane-8 frame whose /T/ falls in lane 0) takes no
  // word, and the word before becomes the end. Stored, it would need a page
  // beyond the ceil((L + 16) / 256) that admission reserves.
  assign rx_empty_end = rx_beat.eop && !rx_beat.sop && (rx_beat.nbytes == '0);

  assign page_needed = rx_data && current_admitted_q && !current_truncated_q && !rx_empty_end &&
      (current_word_q[PAGE_OFFSET_W-1:0] == '0);
  assign page_missing = page_needed && (free_count == '0);
  assign data_write = rx_data && current_admitted_q && !current_truncated_q && !page_missing &&
      !rx_empty_end;
  assign free_pop = (rx_header && admit) || (page_needed && !page_missing);

  // Receive speed rise. Copies whose read began at 10G have a prefill worked
  // out for a 10G bypass, so no frame takes the fast path for RISE_HOLD_CYCLES
  // from the SOF of the first 25G frame after a 10G one. The age counts
  // cycles since that SOF and saturates far past the window.
  localparam int unsigned RISE_HOLD_CYCLES = 4096;
  localparam int unsigned RISE_AGE_W = $clog2(RISE_HOLD_CYCLES) + 2;
  localparam logic [RISE_AGE_W-1:0] RISE_AGE_MAX = '1;

  tg_speed_e last_speed_q;
  logic [RISE_AGE_W-1:0] rise_age_q;
  logic current_rise_hold_q;
  logic rise_now;
  logic [CYCLE_W-1:0] header_age;
  logic [RISE_AGE_W-1:0] rise_age_next;

  assign header_age = cycle_now - rx_sof_cycle;
  assign rise_now = rx_header && (cfg.speed == SPEED_25G) && (last_speed_q == SPEED_10G);
  assign rise_age_next = (rise_age_q == RISE_AGE_MAX) ? rise_age_q : rise_age_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_speed_q <= SPEED_25G;
      rise_age_q <= RISE_AGE_MAX;
      current_rise_hold_q <= 1'b0;
    end else begin
      rise_age_q <= rise_age_next;
      if (rx_header) begin
        last_speed_q <= cfg.speed;
        current_rise_hold_q <= rise_now ||
            (rise_age_q < RISE_AGE_W'(RISE_HOLD_CYCLES) + RISE_AGE_W'(header_age));
      end
      if (rise_now) begin
        rise_age_q <= RISE_AGE_W'(header_age) + 1'b1;
      end
    end
  end

  // Fast-path request
  logic fwd_first;
  logic fwd_final;
  logic previous_final;
  logic fast_ok;
  logic [NUM_XPORTS-1:0] speed_match_map;
  logic [NUM_XPORTS-1:0] class_busy_map;
  logic [NUM_XPORTS-1:0] fast_map;

  // Own committed speed of D - 2
  logic port_fast_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_fast_seen_q <= 1'b1;
    end else begin
      port_fast_seen_q <= egress_fast_map[PORT];
    end
  end

  // Results come in frame order. While a closed frame still owes its final
  // result, every result is that frame's. Such a frame ended bad before its
  // decision, so those results ask for no fast path.
  assign fwd_first = fwd.valid && !previous_owed_q && current_active_q && !current_first_seen_q;
  assign fwd_final = fwd.valid && fwd.final_decision && !previous_owed_q && current_active_q &&
      !current_final_known_q;
  assign previous_final = fwd.valid && fwd.final_decision && previous_owed_q;

  // Every queued copy of this ingress keeps its egress busy, whatever its class
  assign speed_match_map = (current_speed_q == SPEED_25G) ? egress_fast_map : ~egress_fast_map;
  assign class_busy_map = voq_busy_map | mc_queue_uc_map | mc_queue_mc_map;
  assign fast_map = fwd.port_map & ~CPU_BIT & speed_match_map & egress_enable_map & ~class_busy_map;
  // The bypass is cut-through, so a store-and-forward ingress never asks for it.
  // The arbiter grants only where its speed map of D - 2 gives the egress the
  // ingress port's speed, so we also ask that the port still ran at the frame's
  // speed in D - 2. Otherwise two COMMITs could move both ports away by D - 2
  // and bring the egress back by D - 1, and both checks would pass.
  assign fast_ok = !IS_CPU && current_cut_through_q && fwd_first && !fwd.drop &&
      bypass_collecting && (stream_free || stream_ending) && !in_reset && !current_rise_hold_q &&
      (fast_map != '0) &&
      (port_fast_seen_q == (current_speed_q == SPEED_25G));

  always_comb begin
    ibm_arb_fast_req = '0;
    ibm_arb_fast_req.valid = fast_ok;
    ibm_arb_fast_req.mc_class = fwd.mc_class;
    ibm_arb_fast_req.port_map = fast_ok ? fast_map : '0;
    ibm_arb_fast_req.sof_cycle = current_sof_cycle_q;
    ibm_arb_fast_req.stream_ending = fast_ok && stream_ending;
  end

  assign bypass_req = fast_ok;
  assign bypass_abandon = fwd_first && !fast_ok;
  always_comb begin
    bypass_meta = '0;
    bypass_meta.cut = 1'b1;
    bypass_meta.src_speed = current_speed_q;
    bypass_meta.sof_cycle = current_sof_cycle_q;
    bypass_meta.prefill_words = '0;
    bypass_meta.untag_map = fwd.untag_map;
    bypass_meta.cpu_reason = fwd.cpu_reason;
    bypass_meta.vid = fwd.vid;
  end

  // Enqueue as soon as the final result and the fast grant are known, which
  // may be the cycle they arrive in. The next header beat can come in the
  // cycle after the final result, and the frame must be closed by then.
  logic final_now;
  // Its valid and final flags are implied as well
  // verilator lint_off UNUSEDSIGNAL
  tg_fwd_t final_fwd;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_XPORTS-1:0] launched_map;
  logic enqueue_fire;
  logic stop_in_frame;
  logic frame_cut;
  logic enqueue_late;
  logic enqueue_cut;
  logic stop_wait;
  logic stop_bad;
  logic [NUM_XPORTS-1:0] live_map;
  logic [NUM_XPORTS-1:0] queued_map;
  logic [NUM_XPORTS-1:0] rest_map;
  logic [NUM_XPORTS-1:0] rest_minus_one;
  logic cpu_copy;
  logic rest_single;
  logic rest_divert;
  logic to_voq;
  logic to_mc;
  logic [PORT_W-1:0] rest_port;

  assign final_now = current_final_known_q || fwd_final;
  assign final_fwd = current_final_known_q ? current_final_q : fwd;
  assign launched_map = !current_fast_pending_q ? current_launched_q :
      (arb_ibm_grant.valid && arb_ibm_grant.fast) ? arb_ibm_grant.port_map : '0;
  assign enqueue_fire = current_active_q && final_now && !current_enqueue_done_q &&
      !(fwd_first && fast_ok) && !stop_wait;
  assign live_map = final_fwd.drop ? '0 : final_fwd.port_map;

  // A stop counts against a frame that is still arriving. The receive MAC
  // judges that at the pins, a few cycles ahead of our beats, so a frame whose
  // end beat is still on its way may have ended good before the stop. We hold
  // its enqueue until that beat, queue nothing if it is bad, and otherwise
  // queue as usual. During the stop the queues then drop each copy at its
  // head and count it as a disabled drop. A frame that asked for the fast path
  // is never held, because its bypass copies wait for the decision, so it
  // queues nothing as before.
  assign stop_in_frame = in_reset && current_active_q && !current_eop_seen_q;
  assign frame_cut = current_stopped_q || stop_in_frame;
  assign stop_wait = frame_cut && !current_eop_seen_q && !current_fast_asked_q;

  // A final result that asked for the fast path is enqueued a cycle late, once
  // the grant is known. We judge that enqueue by the stop state of its decision
  // cycle, which current_stopped_q still holds because a fast ask needs the
  // port running, so copies decided before a stop are queued and then counted
  // as disabled drops at the heads.
  assign enqueue_late = current_fast_pending_q && current_final_known_q;
  assign enqueue_cut = current_stopped_q || (stop_in_frame && !enqueue_late);
  assign stop_bad = enqueue_cut && (current_end_bad_q || !current_eop_seen_q);
  assign queued_map = stop_bad ? '0 : (live_map & ~launched_map);
  assign cpu_copy = queued_map[CPU_PORT];
  assign rest_map = queued_map & ~CPU_BIT;
  assign rest_minus_one = rest_map - NUM_XPORTS'(1);
  assign rest_single = (rest_map != '0) && ((rest_map & rest_minus_one) == '0);
  assign rest_divert = (rest_map & mc_queue_uc_map) != '0;
  assign to_voq = rest_single && !final_fwd.mc_class && !rest_divert;
  assign to_mc = (rest_map != '0) && !to_voq;

  always_comb begin
    rest_port = '0;
    for (int port = NUM_XPORTS - 1; port >= 0; port--) begin
      if (rest_map[port]) begin
        rest_port = PORT_W'(port);
      end
    end
  end

  always_comb begin
    enqueue = '0;
    enqueue.valid = enqueue_fire && current_admitted_q &&
        ((cpu_copy && !cpu_over) || (rest_map != '0));
    enqueue.frame = current_frame_q;
    enqueue.mc_class = final_fwd.mc_class;
    enqueue.cpu = cpu_copy && !cpu_over;
    enqueue.voq = to_voq;
    enqueue.voq_port = rest_port;
    enqueue.mc = to_mc;
    enqueue.mc_map = rest_map;
  end

  assign bypass_decide = enqueue_fire;
  assign bypass_stomp = launched_map & ~live_map;

  // A frame cut by its port's stop counts as a code error alone. One that
  // ended good before the stop keeps the drops of its decision.
  assign drop_vlan = enqueue_fire && final_fwd.drop && !stop_bad;
  assign drop_admission = enqueue_fire && !current_admitted_q && (queued_map != '0);
  assign drop_cpu_limit = enqueue_fire && current_admitted_q && cpu_copy && cpu_over;

  // Closed frame. A frame whose next header comes before its final result
  // has ended short of the decision point, so it is bad. The header releases
  // it unqueued. Copies it launched before (a 10G early result) wait in its
  // bypass unit for the final result, which stomps those outside its map. A
  // result that has not come within PREVIOUS_WAIT_CYCLES of its SOF, or a
  // second closed frame, ends the wait so that the unit never holds its end
  // beat for good.
  localparam int unsigned PREVIOUS_WAIT_CYCLES = 32;

  logic close_now;
  logic previous_expired;
  logic previous_force;
  logic [NUM_XPORTS-1:0] previous_launched;
  logic [NUM_XPORTS-1:0] previous_live;
  logic [CYCLE_W-1:0] previous_age;

  assign close_now = rx_header && current_active_q && !current_enqueue_done_q && !enqueue_fire;
  assign previous_age = cycle_now - previous_sof_cycle_q;
  assign previous_expired = previous_owed_q && (previous_age >= CYCLE_W'(PREVIOUS_WAIT_CYCLES));
  assign previous_force = previous_expired || rx_header;
  assign previous_launched = !previous_fast_pending_q ? previous_launched_q :
      (arb_ibm_grant.valid && arb_ibm_grant.fast) ? arb_ibm_grant.port_map : '0;
  assign previous_live = previous_final ? (fwd.drop ? '0 : fwd.port_map) :
      previous_final_known_q ? previous_live_q : '0;
  assign bypass_previous_decide = previous_open_q &&
      (previous_force || previous_final || previous_final_known_q);
  assign bypass_previous_stomp = previous_launched & ~previous_live;

  assign decision_stomp_map =
      ((enqueue_fire && current_first_early_q) ? bypass_stomp : '0) |
      ((bypass_previous_decide && previous_first_early_q) ? bypass_previous_stomp : '0);

  // Writer reference release
  logic release_fire;
  logic eop_commit_now;

  assign eop_commit_now = commit_valid_q && commit_eop_q;
  assign release_fire = current_active_q && current_admitted_q &&
      (current_enqueue_done_q || enqueue_fire || close_now) && !current_released_q &&
      (current_eop_committed_q || eop_commit_now);
  assign release_event.valid = release_fire;
  assign release_event.frame = current_frame_q;
  assign current_frame = current_frame_q;

  // Free pages behind the writer while no copy needs the frame. The first
  // page stays until the end because it names the frame's descriptor.
  logic [PAGE_W-1:0] committed_page;
  logic walk_track;
  logic walk_free;
  logic walk_started_next;
  logic [PAGE_W-1:0] walk_page_next;

  assign committed_page = frame_state[current_frame_q].last;
  assign walk_track = current_active_q && current_admitted_q && current_sof_committed_q &&
      !current_released_q;
  assign walk_free = walk_track && walk_started_q && current_enqueue_done_q && current_refs_one &&
      (walk_page_q != committed_page);

  always_comb begin
    walk_started_next = walk_started_q;
    walk_page_next = walk_page_q;
    if (walk_track && !walk_started_q && (committed_page != current_frame_q)) begin
      walk_started_next = 1'b1;
      walk_page_next = page_link[current_frame_q];
    end else if (walk_free) begin
      walk_page_next = page_link[walk_page_q];
    end
  end

  assign free_push = walk_free;
  assign free_push_page = walk_page_q;

  // Frame and decision state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_active_q <= 1'b0;
      current_admitted_q <= 1'b0;
      current_frame_q <= '0;
      current_page_q <= '0;
      current_word_q <= '0;
      current_pages_q <= '0;
      current_eop_seen_q <= 1'b0;
      current_truncated_q <= 1'b0;
      current_speed_q <= SPEED_10G;
      current_cut_through_q <= 1'b0;
      current_sof_cycle_q <= '0;
      current_mtu_words_q <= '0;
      current_sof_committed_q <= 1'b0;
      current_eop_committed_q <= 1'b0;
      current_released_q <= 1'b0;
      current_first_seen_q <= 1'b0;
      current_first_early_q <= 1'b0;
      current_fast_pending_q <= 1'b0;
      current_fast_asked_q <= 1'b0;
      current_launched_q <= '0;
      current_final_known_q <= 1'b0;
      current_final_q <= '0;
      current_enqueue_done_q <= 1'b0;
      current_stopped_q <= 1'b0;
      current_end_bad_q <= 1'b0;
      walk_started_q <= 1'b0;
      walk_page_q <= '0;
    end else begin
      walk_started_q <= walk_started_next;
      walk_page_q <= walk_page_next;

      if (rx_data) begin
        if (page_missing) begin
          current_truncated_q <= 1'b1;
        end else if (data_write) begin
          current_word_q <= current_word_q + WORD_CNT_W'(1);
          if (page_needed) begin
            current_page_q  <= free_head_page;
            current_pages_q <= current_pages_q + PAGE_CNT_W'(1);
          end
        end
        if (rx_beat.eop) begin
          current_eop_seen_q <= 1'b1;
          current_end_bad_q  <= rx_beat.err || current_truncated_q || page_missing;
        end
      end

      if (commit_valid_q && commit_sof_q) begin
        current_sof_committed_q <= 1'b1;
      end
      if (eop_commit_now) begin
        current_eop_committed_q <= 1'b1;
      end
      if (release_fire) begin
        current_released_q <= 1'b1;
      end

      if (stop_in_frame) begin
        current_stopped_q <= 1'b1;
      end

      if (fwd_first) begin
        current_first_seen_q   <= 1'b1;
        current_first_early_q  <= !fwd.final_decision;
        current_fast_pending_q <= fast_ok;
        current_fast_asked_q   <= fast_ok;
      end
      if (current_fast_pending_q) begin
        current_fast_pending_q <= 1'b0;
        current_launched_q <= (arb_ibm_grant.valid && arb_ibm_grant.fast) ?
            arb_ibm_grant.port_map : '0;
      end
      if (fwd_final) begin
        current_final_known_q <= 1'b1;
        current_final_q <= fwd;
      end
      if (enqueue_fire) begin
        current_enqueue_done_q <= 1'b1;
      end

      // Next frame on header
      if (rx_header) begin
        current_active_q <= 1'b1;
        current_admitted_q <= admit;
        current_frame_q <= free_head_page;
        current_page_q <= free_head_page;
        current_word_q <= WORD_CNT_W'(1);
        current_pages_q <= PAGE_CNT_W'(1);
        current_eop_seen_q <= 1'b0;
        current_truncated_q <= 1'b0;
        current_speed_q <= cfg.speed;
        current_cut_through_q <= cfg.cut_through;
        current_sof_cycle_q <= rx_sof_cycle;
        current_mtu_words_q <= mtu_words;
        current_sof_committed_q <= 1'b0;
        current_eop_committed_q <= 1'b0;
        current_released_q <= 1'b0;
        current_first_seen_q <= 1'b0;
        current_first_early_q <= 1'b0;
        current_fast_pending_q <= 1'b0;
        current_fast_asked_q <= 1'b0;
        current_launched_q <= '0;
        current_final_known_q <= 1'b0;
        current_final_q <= '0;
        current_enqueue_done_q <= 1'b0;
        current_stopped_q <= in_reset;
        current_end_bad_q <= 1'b0;
        walk_started_q <= 1'b0;
      end
    end
  end

  // Closed frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_owed_q <= 1'b0;
      previous_open_q <= 1'b0;
      previous_first_early_q <= 1'b0;
      previous_fast_pending_q <= 1'b0;
      previous_launched_q <= '0;
      previous_final_known_q <= 1'b0;
      previous_live_q <= '0;
      previous_sof_cycle_q <= '0;
    end else begin
      if (previous_fast_pending_q) begin
        previous_fast_pending_q <= 1'b0;
        previous_launched_q <= previous_launched;
      end
      if (previous_final) begin
        previous_owed_q <= 1'b0;
        previous_final_known_q <= 1'b1;
        previous_live_q <= previous_live;
      end
      if (bypass_previous_decide) begin
        previous_owed_q <= 1'b0;
        previous_open_q <= 1'b0;
      end

      // The closing header hands over the frame's own decision state,
      // including a result or grant that comes in that very cycle
      if (close_now) begin
        previous_owed_q <= !final_now;
        previous_open_q <= 1'b1;
        previous_first_early_q <= fwd_first ? !fwd.final_decision : current_first_early_q;
        previous_fast_pending_q <= fwd_first && fast_ok;
        previous_launched_q <= launched_map;
        previous_final_known_q <= final_now;
        previous_live_q <= live_map;
        previous_sof_cycle_q <= current_sof_cycle_q;
      end
    end
  end

  // Buffer and frame table writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid_q <= 1'b0;
      commit_write_q <= 1'b0;
      commit_sof_q <= 1'b0;
      commit_eop_q <= 1'b0;
      commit_err_q <= 1'b0;
      commit_link_q <= 1'b0;
      commit_link_from_q <= '0;
      commit_frame_q <= '0;
      commit_page_q <= '0;
      commit_offset_q <= '0;
      commit_words_q <= '0;
      commit_pages_q <= '0;
      commit_nbytes_q <= '0;
      commit_speed_q <= SPEED_10G;
      commit_cut_ok_q <= 1'b0;
    end else begin
      commit_valid_q <= (rx_header && admit) || (rx_data && current_admitted_q);
      commit_write_q <= (rx_header && admit) || data_write;
      commit_sof_q   <= rx_header;
      commit_eop_q   <= rx_data && rx_beat.eop;
      commit_link_q  <= data_write && page_needed;

      // Word facts, read only with the valid bit they come with
      if (rx_beat_valid) begin
        commit_err_q <= rx_beat.err || current_truncated_q || page_missing;
        commit_link_from_q <= current_page_q;
        commit_nbytes_q <= (current_truncated_q || page_missing || rx_empty_end) ?
            NBYTES_W'(LANES) : rx_beat.nbytes;
        if (rx_header) begin
          commit_frame_q  <= free_head_page;
          commit_page_q   <= free_head_page;
          commit_offset_q <= '0;
          commit_words_q  <= WORD_CNT_W'(1);
          commit_pages_q  <= PAGE_CNT_W'(1);
          commit_speed_q  <= cfg.speed;
          commit_cut_ok_q <= cfg.cut_through && !IS_CPU;
        end else begin
          commit_frame_q <= current_frame_q;
          commit_page_q <= (page_needed && !page_missing) ? free_head_page : current_page_q;
          commit_offset_q <= current_word_q[PAGE_OFFSET_W-1:0];
          commit_words_q <= data_write ? current_word_q + WORD_CNT_W'(1) : current_word_q;
          commit_pages_q <= (data_write && page_needed) ? current_pages_q + PAGE_CNT_W'(1) :
              current_pages_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_beat_valid) begin
      commit_data_q <= rx_beat.data;
    end
  end

  assign bank_write_valid  = commit_valid_q && commit_write_q;
  assign bank_write_addr   = {commit_page_q, commit_offset_q};
  assign bank_write_data   = commit_data_q;

  assign sof_event.valid   = commit_valid_q && commit_sof_q;
  assign sof_event.frame   = commit_frame_q;
  assign alloc_event.valid = commit_valid_q && commit_write_q && (commit_sof_q || commit_link_q);
  assign alloc_event.frame = commit_frame_q;

  // Frame table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int frame = 0; frame < PAGES; frame++) begin
        frame_state[frame] <= '0;
      end
    end else begin
      if (commit_valid_q) begin
        frame_state[commit_frame_q].words <= commit_words_q;
        frame_state[commit_frame_q].pages <= commit_pages_q;
        frame_state[commit_frame_q].last  <= commit_page_q;
        if (commit_sof_q) begin
          frame_state[commit_frame_q].complete <= 1'b0;
          frame_state[commit_frame_q].bad <= 1'b0;
          frame_state[commit_frame_q].nbytes <= NBYTES_W'(LANES);
        end
        if (commit_eop_q) begin
          frame_state[commit_frame_q].complete <= 1'b1;
          frame_state[commit_frame_q].bad <= commit_err_q;
          frame_state[commit_frame_q].nbytes <= commit_nbytes_q;
        end
      end
      if (release_fire) begin
        frame_state[current_frame_q].partial <= walk_started_next;
        frame_state[current_frame_q].free_start <= walk_page_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid_q && commit_write_q && commit_link_q) begin
      page_link[commit_link_from_q] <= commit_page_q;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid_q && commit_sof_q) begin
      frame_meta[commit_frame_q].speed  <= commit_speed_q;
      frame_meta[commit_frame_q].cut_ok <= commit_cut_ok_q;
    end
  end

  // Read facts go into the RAM once, when the frame is queued
  assign info_write = enqueue_fire && current_admitted_q;
  assign info_write_frame = current_frame_q;
  always_comb begin
    info_write_data = '0;
    info_write_data.speed = current_speed_q;
    info_write_data.mtu_words = current_mtu_words_q;
    info_write_data.sof_cycle = current_sof_cycle_q;
    info_write_data.untag_map = final_fwd.untag_map;
    info_write_data.cpu_reason = final_fwd.cpu_reason;
    info_write_data.vid = final_fwd.vid;
  end

endmodule
