// Ingress buffer manager of one port (or of the CPU port when PORT equals
// NUM_PORTS). Every admitted frame is written into the port's own paged
// buffer and queued on VOQs or the multicast queue once its forwarding result
// is final. Copies to idle egresses leave at once through the bypass. Three
// read streams and the bypass share the crossbar input, and the bypass always
// goes first.
module tg_ibm
  import tg_pkg::*;
  import tg_ibm_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input tg_port_ctl_t ctl,
    input tg_port_cfg_t cfg,
    input tg_global_cfg_t global_cfg,
    // Egress speed and usability
    input logic [NUM_XPORTS-1:0] egress_fast_map,
    input logic [NUM_XPORTS-1:0] egress_enable_map,

    // Receive stream (RX MAC, or the CPU port for the CPU instance)
    input logic rx_beat_valid,
    input tg_beat_t rx_beat,
    input logic [CYCLE_W-1:0] rx_sof_cycle,
    input logic [CYCLE_W-1:0] cycle_now,
    input tg_fwd_t fwd,

    // Arbiter
    output tg_fast_req_t ibm_arb_fast_req,
    output tg_arb_req_t ibm_arb_req,
    input tg_grant_t arb_ibm_grant,
    output tg_release_t ibm_arb_release,
    // Egresses whose stream may take the next head of their VOQ
    input tg_chain_t arb_ibm_chain,

    // Crossbar input and egress room
    output tg_xin_t ibm_xbar_beat,
    input logic [NUM_XPORTS-1:0] egress_room_map,

    output logic [PAGE_CNT_W-1:0] free_pages,
    output logic init_done,
    output tg_ibm_evt_t ibm_stats_event,
    // Fast-path copies held by each egress for a speed rise, by source port
    input logic [NUM_XPORTS-1:0] egress_speed_hold,
    input logic [PORT_W-1:0] egress_speed_hold_port[NUM_XPORTS],
    // Ports that still have copies here from before their last stop
    output logic [NUM_XPORTS-1:0] ibm_busy_map
);

  // Second reset synchronizer stage
  logic unit_rst_n;

  tg_reset_stage u_reset_stage (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n)
  );

  // Frame table
  logic [PAGE_W-1:0] page_link[PAGES];
  tg_ibm_frame_state_t frame_state[PAGES];
  tg_ibm_frame_meta_t frame_meta[PAGES];
  logic info_write;
  logic [PAGE_W-1:0] info_write_frame;
  tg_ibm_frame_info_t info_write_data;
  logic info_read;
  logic [PAGE_W-1:0] info_read_frame;
  tg_ibm_frame_info_t info_read_data;

  // Free list
  logic free_pop;
  logic [PAGE_W-1:0] free_head_page;
  logic writer_free_push;
  logic [PAGE_W-1:0] writer_free_page;
  logic queues_free_push;
  logic [PAGE_W-1:0] queues_free_page;
  logic [PAGE_CNT_W-1:0] free_count;
  logic free_init_done;

  // Buffer
  logic bank_write_valid;
  logic [BUF_ADDR_W-1:0] bank_write_addr;
  logic [DATA_W-1:0] bank_write_data;
  logic read_valid;
  logic [BUF_ADDR_W-1:0] read_addr;
  logic [DATA_W-1:0] read_data;
  // Read issue position, observed by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [PAGE_W-1:0] read_frame;
  logic [WORD_CNT_W-1:0] read_word;
  // verilator lint_on UNUSEDSIGNAL

  // Writer to queues
  tg_ibm_enqueue_t enqueue;
  tg_ibm_frame_event_t sof_event;
  tg_ibm_frame_event_t alloc_event;
  tg_ibm_frame_event_t release_event;
  tg_ibm_frame_event_t stream_end_event;
  tg_ibm_start_t stream_start;
  tg_ibm_chain_t stream_chain;
  logic [READ_STREAMS-1:0] chain_want;
  logic [PORT_W-1:0] chain_port[READ_STREAMS];
  logic [READ_STREAMS-1:0] chain_mc;
  logic [NUM_XPORTS-1:0] chain_map[READ_STREAMS];
  logic [PAGE_W-1:0] current_frame;
  logic current_refs_one;
  logic stream_sole_valid;
  logic [STREAM_W-1:0] stream_sole_stream;
  logic read_free_valid;
  logic [PAGE_W-1:0] read_free_page;
  logic [NUM_XPORTS-1:0] voq_busy_map;
  logic [NUM_XPORTS-1:0] mc_queue_uc_map;
  logic [NUM_XPORTS-1:0] mc_queue_mc_map;
  logic cpu_over;
  logic [NUM_XPORTS-1:0] stale_map;
  logic own_stale;
  logic stream_free;

  // Bypass
  logic bypass_collecting;
  logic bypass_req;
  logic bypass_abandon;
  tg_meta_t bypass_meta;
  logic bypass_decide;
  logic [NUM_XPORTS-1:0] bypass_stomp;
  logic bypass_previous_decide;
  logic [NUM_XPORTS-1:0] bypass_previous_stomp;
  logic bypass_active;
  logic bypass_ending;
  logic bypass_out_valid;
  tg_xin_t bypass_out;

  logic drop_vlan;
  logic drop_admission;
  logic drop_cpu_limit;
  logic drop_disabled;
  logic [NUM_XPORTS-1:0] decision_stomp_map;
  logic [NUM_XPORTS-1:0] decision_stomp_map_q;

  tg_ibm_free_list u_free_list (
      .clk(clk),
      .rst_n(unit_rst_n),
      .pop(free_pop),
      .head_page(free_head_page),
      .writer_push(writer_free_push),
      .writer_page(writer_free_page),
      .queues_push(queues_free_push),
      .queues_page(queues_free_page),
      .count(free_count),
      .init_done(free_init_done)
  );

  tg_ibm_banks u_banks (
      .clk(clk),
      .rst_n(unit_rst_n),
      .write_valid(bank_write_valid),
      .write_addr(bank_write_addr),
      .write_data(bank_write_data),
      .read_valid(read_valid),
      .read_addr(read_addr),
      .read_data(read_data)
  );

  tg_ibm_writer #(
      .PORT(PORT)
  ) u_writer (
      .clk(clk),
      .rst_n(unit_rst_n),
      .ctl(ctl),
      .cfg(cfg),
      .egress_fast_map(egress_fast_map),
      .egress_enable_map(egress_enable_map),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .rx_sof_cycle(rx_sof_cycle),
      .cycle_now(cycle_now),
      .fwd(fwd),
      .arb_ibm_grant(arb_ibm_grant),
      .ibm_arb_fast_req(ibm_arb_fast_req),
      .voq_busy_map(voq_busy_map),
      .mc_queue_uc_map(mc_queue_uc_map),
      .mc_queue_mc_map(mc_queue_mc_map),
      .cpu_over(cpu_over),
      .current_refs_one(current_refs_one),
      .stream_free(stream_free),
      .stream_ending(bypass_ending),
      .bypass_collecting(bypass_collecting),
      .bypass_req(bypass_req),
      .bypass_abandon(bypass_abandon),
      .bypass_meta(bypass_meta),
      .bypass_decide(bypass_decide),
      .bypass_stomp(bypass_stomp),
      .bypass_previous_decide(bypass_previous_decide),
      .bypass_previous_stomp(bypass_previous_stomp),
      .free_init_done(free_init_done),
      .free_count(free_count),
      .free_head_page(free_head_page),
      .free_pop(free_pop),
      .free_push(writer_free_push),
      .free_push_page(writer_free_page),
      .bank_write_valid(bank_write_valid),
      .bank_write_addr(bank_write_addr),
      .bank_write_data(bank_write_data),
      .page_link(page_link),
      .frame_state(frame_state),
      .frame_meta(frame_meta),
      .info_write(info_write),
      .info_write_frame(info_write_frame),
      .info_write_data(info_write_data),
      .enqueue(enqueue),
      .sof_event(sof_event),
      .alloc_event(alloc_event),
      .release_event(release_event),
      .current_frame(current_frame),
      .drop_vlan(drop_vlan),
      .drop_admission(drop_admission),
      .drop_cpu_limit(drop_cpu_limit),
      .decision_stomp_map(decision_stomp_map)
  );

  // Two bypass units. At 25G the final result of a 64-byte frame comes after
  // its last beat, so the next header can arrive while the frame ahead still
  // waits for its grant or drains its holding FIFO. A header therefore takes
  // the unit that the frame being received does not hold. When that unit is
  // still sending the frame two before, the header takes the current frame's
  // unit instead, unless the current frame asks for the fast path in this
  // cycle. That frame has then been decided without the fast path, or has
  // ended bad before its decision and gets none. Both units send on the one
  // stream kept for the bypass and never hold it at once.
  localparam int unsigned BYPASSES = 2;
  localparam bit COLLECT = (PORT != CPU_PORT);

  logic rx_header_beat;
  // Units holding the frame being received and the frame closed before it
  logic [BYPASSES-1:0] current_unit_q;
  logic [BYPASSES-1:0] previous_unit_q;
  logic [BYPASSES-1:0] unit_free;
  logic [BYPASSES-1:0] unit_takable;
  logic [BYPASSES-1:0] header_unit;
  logic [BYPASSES-1:0] unit_collecting;
  logic [BYPASSES-1:0] unit_active;
  logic [BYPASSES-1:0] unit_ending;
  logic [BYPASSES-1:0] unit_out_valid;
  tg_xin_t unit_out[BYPASSES];

  assign rx_header_beat = rx_beat_valid && rx_beat.hdr;

  // A fast request keeps the current frame's unit. The request is late in the
  // cycle, so it reaches only the unit registers and never the request pin.
  assign unit_takable   = unit_free & ~(bypass_req ? current_unit_q : '0);

  always_comb begin
    header_unit = unit_takable & current_unit_q;
    for (int unit = BYPASSES - 1; unit >= 0; unit--) begin
      if (unit_takable[unit] && !current_unit_q[unit]) begin
        header_unit = BYPASSES'(1) << unit;
      end
    end
  end

  // A frame whose unit the next header takes keeps none, and its final
  // decision then goes to no unit
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      current_unit_q  <= '0;
      previous_unit_q <= '0;
    end else if (rx_header_beat) begin
      current_unit_q  <= COLLECT ? header_unit : '0;
      previous_unit_q <= current_unit_q & ~header_unit;
    end
  end

  // The writer's requests and decisions are for the current frame, also in
  // the cycle a new header arrives
  for (genvar unit = 0; unit < BYPASSES; unit++) begin : g_bypass
    tg_ibm_bypass u_bypass (
        .clk(clk),
        .rst_n(unit_rst_n),
        .rx_beat_valid(rx_beat_valid && current_unit_q[unit]),
        .rx_beat(rx_beat),
        .rx_header_take(rx_header_beat && header_unit[unit]),
        .collect_enable(COLLECT),
        .bypass_req(bypass_req && current_unit_q[unit]),
        .bypass_abandon(bypass_abandon && current_unit_q[unit]),
        .bypass_meta(bypass_meta),
        .fast_grant_valid(arb_ibm_grant.valid && arb_ibm_grant.fast),
        .bypass_decide((bypass_decide && current_unit_q[unit]) ||
                       (bypass_previous_decide && previous_unit_q[unit])),
        .bypass_stomp(current_unit_q[unit] ? bypass_stomp : bypass_previous_stomp),
        .bypass_free(unit_free[unit]),
        .bypass_collecting(unit_collecting[unit]),
        .bypass_active(unit_active[unit]),
        .bypass_ending(unit_ending[unit]),
        .bypass_out_valid(unit_out_valid[unit]),
        .bypass_out(unit_out[unit])
    );
  end

  assign bypass_collecting = |(unit_collecting & current_unit_q);
  assign bypass_active = |unit_active;
  assign bypass_ending = |unit_ending;
  assign bypass_out_valid = |unit_out_valid;
  assign bypass_out = unit_out_valid[1] ? unit_out[1] : unit_out[0];

  tg_ibm_queues u_queues (
      .clk(clk),
      .rst_n(unit_rst_n),
      .ctl(ctl),
      .global_cfg(global_cfg),
      .egress_fast_map(egress_fast_map),
      .egress_enable_map(egress_enable_map),
      .page_link(page_link),
      .frame_state(frame_state),
      .frame_meta(frame_meta),
      .enqueue(enqueue),
      .sof_event(sof_event),
      .alloc_event(alloc_event),
      .release_event(release_event),
      .stream_end_event(stream_end_event),
      .current_frame(current_frame),
      .current_refs_one(current_refs_one),
      .ibm_arb_req(ibm_arb_req),
      .arb_ibm_grant(arb_ibm_grant),
      .stream_start(stream_start),
      .arb_ibm_chain(arb_ibm_chain),
      .chain_want(chain_want),
      .chain_port(chain_port),
      .chain_mc(chain_mc),
      .chain_map(chain_map),
      .stream_chain(stream_chain),
      .stream_sole_valid(stream_sole_valid),
      .stream_sole_stream(stream_sole_stream),
      .read_free_valid(read_free_valid),
      .read_free_page(read_free_page),
      .voq_busy_map(voq_busy_map),
      .mc_queue_uc_map(mc_queue_uc_map),
      .mc_queue_mc_map(mc_queue_mc_map),
      .cpu_over(cpu_over),
      .stale_map(stale_map),
      .own_stale(own_stale),
      .free_push(queues_free_push),
      .free_push_page(queues_free_page),
      .drop_disabled(drop_disabled)
  );

  tg_ram_1r1w #(
      .WIDTH($bits(tg_ibm_frame_info_t)),
      .DEPTH(PAGES)
  ) u_frame_info (
      .clk(clk),
      .ram_write(info_write),
      .ram_waddr(info_write_frame),
      .ram_wdata(info_write_data),
      .ram_read(info_read),
      .ram_raddr(info_read_frame),
      .ram_rdata(info_read_data)
  );

  tg_ibm_reader u_reader (
      .clk(clk),
      .rst_n(unit_rst_n),
      .stream_start(stream_start),
      .stream_chain(stream_chain),
      .egress_fast_map(egress_fast_map),
      .ingress_fast((PORT < NUM_PORTS) && egress_fast_map[PORT]),
      .arb_ibm_grant(arb_ibm_grant),
      .arb_ibm_chain(arb_ibm_chain),
      .page_link(page_link),
      .frame_state(frame_state),
      .info_read(info_read),
      .info_read_frame(info_read_frame),
      .info_read_data(info_read_data),
      .bank_write_valid(bank_write_valid),
      .bank_write_bank(bank_write_addr[BANK_W-1:0]),
      .read_valid(read_valid),
      .read_addr(read_addr),
      .read_data(read_data),
      .bypass_out_valid(bypass_out_valid),
      .bypass_out(bypass_out),
      .bypass_active(bypass_active),
      .egress_room_map(egress_room_map),
      .ibm_xbar_beat(ibm_xbar_beat),
      .ibm_arb_release(ibm_arb_release),
      .stream_free(stream_free),
      .stream_end_event(stream_end_event),
      .stream_sole_valid(stream_sole_valid),
      .stream_sole_stream(stream_sole_stream),
      .read_free_valid(read_free_valid),
      .read_free_page(read_free_page),
      .chain_want(chain_want),
      .chain_port(chain_port),
      .chain_mc(chain_mc),
      .chain_map(chain_map),
      .read_frame(read_frame),
      .read_word(read_word)
  );

  // The registered map feeds a wide OR across every buffer manager
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      ibm_busy_map <= '0;
    end else begin
      ibm_busy_map <= stale_map | (own_stale ? NUM_XPORTS'(1) << PORT : '0);
    end
  end

  assign free_pages = free_count;
  assign init_done  = free_init_done;

  // Statistics leave from registers, because the drop decisions end deep in
  // the queue logic and the counters sit far away. Stomped copies are counted
  // a cycle after the rest, off the registered map.
  // Copies of one frame to several raised egresses are held in one cycle,
  // so the holds of this port are summed like the stomped copies.
  logic [NUM_XPORTS-1:0] speed_hold_map_q;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      speed_hold_map_q <= '0;
    end else begin
      for (int egress = 0; egress < NUM_XPORTS; egress++) begin
        speed_hold_map_q[egress] <= egress_speed_hold[egress] &&
            (egress_speed_hold_port[egress] == PORT_W'(PORT));
      end
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      decision_stomp_map_q <= '0;
      ibm_stats_event <= '0;
    end else begin
      decision_stomp_map_q <= decision_stomp_map;
      ibm_stats_event.speed_hold <= PORT_W'($countones(speed_hold_map_q));
      ibm_stats_event.drop_vlan <= drop_vlan;
      ibm_stats_event.drop_admission <= drop_admission;
      ibm_stats_event.drop_cpu_limit <= drop_cpu_limit;
      ibm_stats_event.drop_disabled <= drop_disabled;
      ibm_stats_event.decision_stomp <= PORT_W'($countones(decision_stomp_map_q));
    end
  end

endmodule
