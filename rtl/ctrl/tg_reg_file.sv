// Global, time-base and table-command registers. Writes land in one cycle, and
// the time-base and table commands leave as one-cycle pulses with their
// arguments held in the registers behind them. A table response is written back
// into the argument registers that hold what the command returns, so software
// reads the entry it asked for from the same addresses it wrote.
module tg_reg_file
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic reg_write_valid,
    input logic [REG_ADDR_W-1:0] reg_write_addr,
    input logic [31:0] reg_write_data,
    input logic [3:0] reg_write_strb,
    output logic reg_write_mapped,
    input logic [REG_ADDR_W-1:0] reg_read_addr,
    output logic [31:0] reg_read_data,
    output logic reg_read_mapped,

    output tg_global_cfg_t global_cfg,
    output logic commit,

    output tg_tb_ctl_t  tb_ctl,
    input  tg_tb_stat_t tb_stat,

    output tg_tbl_cmd_t ctrl_lookup_cmd,
    input tg_tbl_rsp_t lookup_ctrl_rsp,
    input logic lookup_ctrl_busy,

    input logic init_done,
    input tg_global_evt_t global_stat_evt
);

  localparam logic [6:0] CPU_PAGE_LIMIT_RESET = 7'd32;
  localparam logic [9:0] CUT_WORDS_RESET = 10'd3;
  localparam logic [31:0] AGING_PERIOD_RESET = 32'd1_475_000;
  localparam logic [7:0] FORWARD_CTRL_RESET = 8'b0010_0101;

  function automatic logic [31:0] merge_strobe(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // Global settings
  logic [7:0] device_id_q;
  logic [7:0] forward_ctrl_q;
  logic [6:0] cpu_page_limit_q;
  logic [31:0] aging_period_q;
  logic [9:0] cut_words_q;
  logic [31:0] sa_drops_q;
  logic [31:0] learn_drops_q;
  logic [31:0] event_drops_q;
  logic [31:0] inject_drops_q;

  // Time base
  logic [31:0] step_sec_lo_q;
  logic [15:0] step_sec_hi_q;
  logic [31:0] step_ns_q;
  logic [31:0] adjust_ns_q;
  logic [7:0] incr_ns_q;
  logic [31:0] incr_frac_q;
  logic pps_out_en_q;
  logic [15:0] pps_out_cycles_q;
  logic step_q;
  logic adjust_q;
  logic [SEC_W-1:0] snap_sec_q;
  logic [NS_W-1:0] snap_ns_q;
  logic [FRAC_W-1:0] snap_frac_q;
  logic pps_valid_q;
  logic pps_seen_q;
  logic [SEC_W-1:0] pps_sec_q;
  logic [NS_W-1:0] pps_ns_q;
  logic [FRAC_W-1:0] pps_frac_q;

  // Table command
  logic [VID_W-1:0] tbl_vid_q;
  logic [31:0] tbl_key_lo_q;
  logic [15:0] tbl_key_hi_q;
  logic [31:0] tbl_map_lo_q;
  logic tbl_map_hi_q;
  logic [31:0] tbl_untag_lo_q;
  logic tbl_untag_hi_q;
  logic [5:0] tbl_port_q;
  logic [TBL_INDEX_W-1:0] tbl_index_q;
  logic tbl_in_flight_q;
  logic tbl_done_q;
  tg_tbl_status_e tbl_status_q;
  logic tbl_entry_valid_q;
  logic tbl_hit_q;
  logic tbl_static_q;
  tg_tbl_cmd_t tbl_cmd_q;
  logic tbl_busy;

  logic [2:0] write_masked;
  // Only the fields of TB_PPS_CTRL are kept from the merged word
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] pps_ctrl_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_masked = reg_write_data[2:0] & {3{reg_write_strb[0]}};

  assign pps_ctrl_merged = merge_strobe(
      {pps_out_cycles_q, 15'd0, pps_out_en_q}, reg_write_data, reg_write_strb
  );

  function automatic logic write_hits(input logic [REG_ADDR_W-1:0] addr,
                                      input logic [REG_ADDR_W-1:0] target);
    return addr == target;
  endfunction

  logic wr_device_id;
  logic wr_forward_ctrl;
  logic wr_cpu_page_limit;
  logic wr_aging_period;
  logic wr_commit;
  logic wr_cut_words;
  logic wr_tb_ctrl;
  logic wr_tb_sec_lo;
  logic wr_tb_sec_hi;
  logic wr_tb_ns;
  logic wr_tb_adjust;
  logic wr_tb_incr_ns;
  logic wr_tb_incr_frac;
  logic wr_tb_pps_ctrl;
  logic wr_tbl_cmd;
  logic wr_tbl_vid;
  logic wr_tbl_key_lo;
  logic wr_tbl_key_hi;
  logic wr_tbl_map_lo;
  logic wr_tbl_map_hi;
  logic wr_tbl_untag_lo;
  logic wr_tbl_untag_hi;
  logic wr_tbl_port;
  logic wr_tbl_index;

  // Write decode
  always_comb begin
    wr_device_id = reg_write_valid && write_hits(reg_write_addr, REG_DEVICE_ID);
    wr_forward_ctrl = reg_write_valid && write_hits(reg_write_addr, REG_FORWARD_CTRL);
    wr_cpu_page_limit = reg_write_valid && write_hits(reg_write_addr, REG_CPU_PAGE_LIMIT);
    wr_aging_period = reg_write_valid && write_hits(reg_write_addr, REG_AGING_PERIOD);
    wr_commit = reg_write_valid && write_hits(reg_write_addr, REG_COMMIT);
    wr_cut_words = reg_write_valid && write_hits(reg_write_addr, REG_CUT_WORDS);
    wr_tb_ctrl = reg_write_valid && write_hits(reg_write_addr, REG_TB_CTRL);
    wr_tb_sec_lo = reg_write_valid && write_hits(reg_write_addr, REG_TB_SEC_LO);
    wr_tb_sec_hi = reg_write_valid && write_hits(reg_write_addr, REG_TB_SEC_HI);
    wr_tb_ns = reg_write_valid && write_hits(reg_write_addr, REG_TB_NS);
    wr_tb_adjust = reg_write_valid && write_hits(reg_write_addr, REG_TB_ADJUST_NS);
    wr_tb_incr_ns = reg_write_valid && write_hits(reg_write_addr, REG_TB_INCR_NS);
    wr_tb_incr_frac = reg_write_valid && write_hits(reg_write_addr, REG_TB_INCR_FRAC);
    wr_tb_pps_ctrl = reg_write_valid && write_hits(reg_write_addr, REG_TB_PPS_CTRL);
    wr_tbl_cmd = reg_write_valid && write_hits(reg_write_addr, REG_TBL_CMD);
    wr_tbl_vid = reg_write_valid && write_hits(reg_write_addr, REG_TBL_VID);
    wr_tbl_key_lo = reg_write_valid && write_hits(reg_write_addr, REG_TBL_KEY_LO);
    wr_tbl_key_hi = reg_write_valid && write_hits(reg_write_addr, REG_TBL_KEY_HI);
    wr_tbl_map_lo = reg_write_valid && write_hits(reg_write_addr, REG_TBL_MAP_LO);
    wr_tbl_map_hi = reg_write_valid && write_hits(reg_write_addr, REG_TBL_MAP_HI);
    wr_tbl_untag_lo = reg_write_valid && write_hits(reg_write_addr, REG_TBL_UNTAG_LO);
    wr_tbl_untag_hi = reg_write_valid && write_hits(reg_write_addr, REG_TBL_UNTAG_HI);
    wr_tbl_port = reg_write_valid && write_hits(reg_write_addr, REG_TBL_PORT);
    wr_tbl_index = reg_write_valid && write_hits(reg_write_addr, REG_TBL_INDEX);
  end

  // Address hit decode
  function automatic logic block_maps(input logic [REG_ADDR_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    if (addr[1:0] == 2'b00) begin
      if (addr <= REG_INJECT_DROPS) begin
        hit = 1'b1;
      end else if (addr >= REG_TB_CTRL && addr <= REG_TB_PPS_FRAC) begin
        hit = 1'b1;
      end else if (addr >= REG_TBL_CMD && addr <= REG_TBL_INDEX) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  assign reg_write_mapped = block_maps(reg_write_addr);

  // Global settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      device_id_q <= '0;
      forward_ctrl_q <= FORWARD_CTRL_RESET;
      cpu_page_limit_q <= CPU_PAGE_LIMIT_RESET;
      aging_period_q <= AGING_PERIOD_RESET;
      cut_words_q <= CUT_WORDS_RESET;
    end else begin
      if (wr_device_id) begin
        device_id_q <= 8'(merge_strobe({24'd0, device_id_q}, reg_write_data, reg_write_strb));
      end
      if (wr_forward_ctrl) begin
        forward_ctrl_q <= 8'(merge_strobe({24'd0, forward_ctrl_q}, reg_write_data, reg_write_strb));
      end
      if (wr_cpu_page_limit) begin
        cpu_page_limit_q <=
            7'(merge_strobe({25'd0, cpu_page_limit_q}, reg_write_data, reg_write_strb));
      end
      if (wr_aging_period) begin
        aging_period_q <= merge_strobe(aging_period_q, reg_write_data, reg_write_strb);
      end
      if (wr_cut_words) begin
        cut_words_q <= 10'(merge_strobe({22'd0, cut_words_q}, reg_write_data, reg_write_strb));
      end
    end
  end

  // Global event counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_drops_q <= '0;
      learn_drops_q <= '0;
      event_drops_q <= '0;
      inject_drops_q <= '0;
    end else begin
      if (global_stat_evt.sa_lookup_drop) begin
        sa_drops_q <= sa_drops_q + 32'd1;
      end
      if (global_stat_evt.learn_drop) begin
        learn_drops_q <= learn_drops_q + 32'd1;
      end
      if (global_stat_evt.event_drop) begin
        event_drops_q <= event_drops_q + 32'd1;
      end
      if (global_stat_evt.inject_drop) begin
        inject_drops_q <= inject_drops_q + 32'd1;
      end
    end
  end

  // A page limit above what the buffer can hold saturates in small builds
  always_comb begin
    global_cfg = '0;
    global_cfg.device_id = device_id_q;
    global_cfg.uc_miss_flood = forward_ctrl_q[0];
    global_cfg.uc_miss_cpu = forward_ctrl_q[1];
    global_cfg.mc_miss_flood = forward_ctrl_q[2];
    global_cfg.mc_miss_cpu = forward_ctrl_q[3];
    global_cfg.bcast_cpu = forward_ctrl_q[4];
    global_cfg.igmp_trap = forward_ctrl_q[5];
    global_cfg.ptp_mode = tg_ptp_mode_e'(forward_ctrl_q[7:6]);
    if (32'(cpu_page_limit_q) > 32'((1 << PAGE_CNT_W) - 1)) begin
      global_cfg.cpu_page_limit = '1;
    end else begin
      global_cfg.cpu_page_limit = PAGE_CNT_W'(cpu_page_limit_q);
    end
    global_cfg.cut_words = WORD_CNT_W'(cut_words_q);
    global_cfg.aging_period = aging_period_q;
  end

  assign commit = wr_commit && reg_write_data[0] && reg_write_strb[0];

  // Time base settings and commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_sec_lo_q <= '0;
      step_sec_hi_q <= '0;
      step_ns_q <= '0;
      adjust_ns_q <= '0;
      incr_ns_q <= INCR_NS_RESET;
      incr_frac_q <= INCR_FRAC_RESET;
      pps_out_en_q <= 1'b0;
      pps_out_cycles_q <= '0;
      step_q <= 1'b0;
      adjust_q <= 1'b0;
    end else begin
      step_q   <= wr_tb_ctrl && write_masked[1];
      adjust_q <= wr_tb_ctrl && write_masked[2];
      if (wr_tb_sec_lo) begin
        step_sec_lo_q <= merge_strobe(step_sec_lo_q, reg_write_data, reg_write_strb);
      end
      if (wr_tb_sec_hi) begin
        step_sec_hi_q <= 16'(merge_strobe({16'd0, step_sec_hi_q}, reg_write_data, reg_write_strb));
      end
      if (wr_tb_ns) begin
        step_ns_q <= merge_strobe(step_ns_q, reg_write_data, reg_write_strb);
      end
      if (wr_tb_adjust) begin
        adjust_ns_q <= merge_strobe(adjust_ns_q, reg_write_data, reg_write_strb);
      end
      if (wr_tb_incr_ns) begin
        incr_ns_q <= 8'(merge_strobe({24'd0, incr_ns_q}, reg_write_data, reg_write_strb));
      end
      if (wr_tb_incr_frac) begin
        incr_frac_q <= merge_strobe(incr_frac_q, reg_write_data, reg_write_strb);
      end
      if (wr_tb_pps_ctrl) begin
        pps_out_en_q <= pps_ctrl_merged[0];
        pps_out_cycles_q <= pps_ctrl_merged[31:16];
      end
    end
  end

  always_comb begin
    tb_ctl = '0;
    tb_ctl.step = step_q;
    tb_ctl.step_sec = {step_sec_hi_q, step_sec_lo_q};
    tb_ctl.step_ns = step_ns_q;
    tb_ctl.adjust = adjust_q;
    tb_ctl.adjust_ns = adjust_ns_q;
    tb_ctl.incr_ns = incr_ns_q;
    tb_ctl.incr_frac = incr_frac_q;
    tb_ctl.pps_out_en = pps_out_en_q;
    tb_ctl.pps_out_cycles = pps_out_cycles_q;
  end

  // Snapshot and 1PPS capture. The capture is taken on the rising edge of
  // pps_captured, so a level held by the time base is not taken twice and a
  // software clear sticks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_sec_q <= '0;
      snap_ns_q <= '0;
      snap_frac_q <= '0;
      pps_seen_q <= 1'b0;
      pps_valid_q <= 1'b0;
      pps_sec_q <= '0;
      pps_ns_q <= '0;
      pps_frac_q <= '0;
    end else begin
      if (wr_tb_ctrl && write_masked[0]) begin
        snap_sec_q  <= tb_stat.tod_sec;
        snap_ns_q   <= tb_stat.tod_ns;
        snap_frac_q <= tb_stat.tod_frac;
      end
      pps_seen_q <= tb_stat.pps_captured;
      if (tb_stat.pps_captured && !pps_seen_q) begin
        pps_valid_q <= 1'b1;
        pps_sec_q <= tb_stat.pps_sec;
        pps_ns_q <= tb_stat.pps_ns;
        pps_frac_q <= tb_stat.pps_frac;
      end else if (wr_tb_pps_ctrl && write_masked[1]) begin
        pps_valid_q <= 1'b0;
      end
    end
  end

  // Table command write-back
  logic tbl_complete;
  logic tbl_result_ok;
  logic tbl_entry_back;
  logic tbl_unicast_back;
  logic tbl_multicast_back;
  logic vid_from_rsp;
  logic key_lo_from_rsp;
  logic key_hi_from_rsp;
  logic map_from_rsp;
  logic untag_from_rsp;
  logic port_from_rsp;
  logic index_from_rsp;

  // Only the fields a command returns take its result. Every other argument
  // register keeps taking software writes, also in the completion cycle.
  always_comb begin
    tbl_complete = lookup_ctrl_rsp.done && tbl_in_flight_q;
    tbl_result_ok = lookup_ctrl_rsp.status == TBL_OK;
    tbl_entry_back = tbl_complete && tbl_result_ok &&
        ((tbl_cmd_q.op == TBL_OP_LOOKUP) || (tbl_cmd_q.op == TBL_OP_READ_INDEX));
    tbl_unicast_back = tbl_entry_back && (tbl_cmd_q.table_sel == TBL_UC);
    tbl_multicast_back = tbl_entry_back && (tbl_cmd_q.table_sel == TBL_MC);
    untag_from_rsp = tbl_complete && tbl_result_ok && (tbl_cmd_q.op == TBL_OP_VLAN_READ) &&
        (tbl_cmd_q.table_sel == TBL_VLAN);
    vid_from_rsp = tbl_unicast_back || tbl_multicast_back;
    key_lo_from_rsp = tbl_unicast_back || tbl_multicast_back;
    key_hi_from_rsp = tbl_unicast_back;
    port_from_rsp = tbl_unicast_back;
    map_from_rsp = tbl_multicast_back || untag_from_rsp;
    index_from_rsp = tbl_complete && (((tbl_cmd_q.op == TBL_OP_INSERT) &&
        (tbl_result_ok || (lookup_ctrl_rsp.status == TBL_EXISTS))) ||
        ((tbl_cmd_q.op == TBL_OP_LOOKUP) && tbl_result_ok));
  end

  // Table command arguments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_vid_q <= '0;
      tbl_key_lo_q <= '0;
      tbl_key_hi_q <= '0;
      tbl_map_lo_q <= '0;
      tbl_map_hi_q <= 1'b0;
      tbl_untag_lo_q <= '0;
      tbl_untag_hi_q <= 1'b0;
      tbl_port_q <= '0;
      tbl_index_q <= '0;
    end else begin
      if (vid_from_rsp) begin
        tbl_vid_q <= lookup_ctrl_rsp.vid;
      end else if (wr_tbl_vid) begin
        tbl_vid_q <= 12'(merge_strobe({20'd0, tbl_vid_q}, reg_write_data, reg_write_strb));
      end

      if (key_lo_from_rsp) begin
        tbl_key_lo_q <= lookup_ctrl_rsp.key[31:0];
      end else if (wr_tbl_key_lo) begin
        tbl_key_lo_q <= merge_strobe(tbl_key_lo_q, reg_write_data, reg_write_strb);
      end

      if (key_hi_from_rsp) begin
        tbl_key_hi_q <= lookup_ctrl_rsp.key[47:32];
      end else if (wr_tbl_key_hi) begin
        tbl_key_hi_q <= 16'(merge_strobe({16'd0, tbl_key_hi_q}, reg_write_data, reg_write_strb));
      end

      if (map_from_rsp) begin
        {tbl_map_hi_q, tbl_map_lo_q} <= 33'(lookup_ctrl_rsp.map);
      end else begin
        if (wr_tbl_map_lo) begin
          tbl_map_lo_q <= merge_strobe(tbl_map_lo_q, reg_write_data, reg_write_strb);
        end
        if (wr_tbl_map_hi && reg_write_strb[0]) begin
          tbl_map_hi_q <= reg_write_data[0];
        end
      end

      if (untag_from_rsp) begin
        {tbl_untag_hi_q, tbl_untag_lo_q} <= 33'(lookup_ctrl_rsp.untag_map);
      end else begin
        if (wr_tbl_untag_lo) begin
          tbl_untag_lo_q <= merge_strobe(tbl_untag_lo_q, reg_write_data, reg_write_strb);
        end
        if (wr_tbl_untag_hi && reg_write_strb[0]) begin
          tbl_untag_hi_q <= reg_write_data[0];
        end
      end

      if (port_from_rsp) begin
        tbl_port_q <= 6'(lookup_ctrl_rsp.port);
      end else if (wr_tbl_port && reg_write_strb[0]) begin
        tbl_port_q <= reg_write_data[5:0];
      end

      if (index_from_rsp) begin
        tbl_index_q <= lookup_ctrl_rsp.index;
      end else if (wr_tbl_index) begin
        tbl_index_q <=
            TBL_INDEX_W'(merge_strobe({18'd0, tbl_index_q}, reg_write_data, reg_write_strb));
      end
    end
  end

  // Table command issue and status
  assign tbl_busy = lookup_ctrl_busy || tbl_in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_cmd_q <= '0;
      tbl_in_flight_q <= 1'b0;
      tbl_done_q <= 1'b0;
      tbl_status_q <= TBL_OK;
      tbl_entry_valid_q <= 1'b0;
      tbl_hit_q <= 1'b0;
      tbl_static_q <= 1'b0;
    end else begin
      tbl_cmd_q.valid <= 1'b0;
      if (wr_tbl_cmd && !tbl_busy && reg_write_strb[0]) begin
        tbl_cmd_q.valid <= 1'b1;
        tbl_cmd_q.op <= tg_tbl_op_e'(reg_write_data[3:0]);
        tbl_cmd_q.table_sel <= tg_tbl_sel_e'(reg_write_data[5:4]);
        tbl_cmd_q.is_static <= reg_write_strb[1] && reg_write_data[8];
        tbl_cmd_q.vid <= tbl_vid_q;
        tbl_cmd_q.key <= {tbl_key_hi_q, tbl_key_lo_q};
        tbl_cmd_q.map <= NUM_XPORTS'({tbl_map_hi_q, tbl_map_lo_q});
        tbl_cmd_q.untag_map <= NUM_XPORTS'({tbl_untag_hi_q, tbl_untag_lo_q});
        tbl_cmd_q.port <= PORT_W'(tbl_port_q);
        tbl_cmd_q.index <= tbl_index_q;
        tbl_in_flight_q <= 1'b1;
        tbl_done_q <= 1'b0;
      end else if (tbl_complete) begin
        tbl_in_flight_q <= 1'b0;
        tbl_done_q <= 1'b1;
        tbl_status_q <= lookup_ctrl_rsp.status;
        tbl_entry_valid_q <= lookup_ctrl_rsp.valid_entry;
        tbl_hit_q <= lookup_ctrl_rsp.hit;
        tbl_static_q <= lookup_ctrl_rsp.is_static;
      end
    end
  end

  assign ctrl_lookup_cmd = tbl_cmd_q;

  // Read side
  always_comb begin
    reg_read_data   = '0;
    reg_read_mapped = block_maps(reg_read_addr);
    unique case (reg_read_addr)
      REG_VERSION: reg_read_data = VERSION_ID;
      REG_DEVICE_ID: reg_read_data = {24'd0, device_id_q};
      REG_FORWARD_CTRL: reg_read_data = {24'd0, forward_ctrl_q};
      REG_CPU_PAGE_LIMIT: reg_read_data = {25'd0, cpu_page_limit_q};
      REG_AGING_PERIOD: reg_read_data = aging_period_q;
      REG_STATUS: reg_read_data = {30'd0, tbl_busy, init_done};
      REG_CUT_WORDS: reg_read_data = {22'd0, cut_words_q};
      REG_SA_DROPS: reg_read_data = sa_drops_q;
      REG_LEARN_DROPS: reg_read_data = learn_drops_q;
      REG_EVENT_DROPS: reg_read_data = event_drops_q;
      REG_INJECT_DROPS: reg_read_data = inject_drops_q;
      REG_TB_SEC_LO: reg_read_data = snap_sec_q[31:0];
      REG_TB_SEC_HI: reg_read_data = {16'd0, snap_sec_q[47:32]};
      REG_TB_NS: reg_read_data = snap_ns_q;
      REG_TB_FRAC: reg_read_data = snap_frac_q;
      REG_TB_ADJUST_NS: reg_read_data = adjust_ns_q;
      REG_TB_INCR_NS: reg_read_data = {24'd0, incr_ns_q};
      REG_TB_INCR_FRAC: reg_read_data = incr_frac_q;
      REG_TB_PPS_CTRL: reg_read_data = {pps_out_cycles_q, 14'd0, pps_valid_q, pps_out_en_q};
      REG_TB_PPS_SEC_LO: reg_read_data = pps_sec_q[31:0];
      REG_TB_PPS_SEC_HI: reg_read_data = {16'd0, pps_sec_q[47:32]};
      REG_TB_PPS_NS: reg_read_data = pps_ns_q;
      REG_TB_PPS_FRAC: reg_read_data = pps_frac_q;
      REG_TBL_STATUS: begin
        reg_read_data = {
          21'd0,
          tbl_static_q,
          tbl_hit_q,
          tbl_entry_valid_q,
          3'd0,
          tbl_status_q,
          tbl_done_q,
          tbl_busy
        };
      end
      REG_TBL_VID: reg_read_data = {20'd0, tbl_vid_q};
      REG_TBL_KEY_LO: reg_read_data = tbl_key_lo_q;
      REG_TBL_KEY_HI: reg_read_data = {16'd0, tbl_key_hi_q};
      REG_TBL_MAP_LO: reg_read_data = tbl_map_lo_q;
      REG_TBL_MAP_HI: reg_read_data = {31'd0, tbl_map_hi_q};
      REG_TBL_UNTAG_LO: reg_read_data = tbl_untag_lo_q;
      REG_TBL_UNTAG_HI: reg_read_data = {31'd0, tbl_untag_hi_q};
      REG_TBL_PORT: reg_read_data = {26'd0, tbl_port_q};
      REG_TBL_INDEX: reg_read_data = {18'd0, tbl_index_q};
      default: reg_read_data = '0;
    endcase
  end

endmodule
