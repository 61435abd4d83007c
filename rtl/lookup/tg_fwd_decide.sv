// Forwarding decision of one port. We send the DA and SA lookups of the
// first word to the port's table copy, turn the DA result into the early
// decision (10G only) in the cycle it returns, and take the final decision
// once the parser has seen the third word. SA results become learn requests,
// which wait for a good end of frame.
module tg_fwd_decide
  import tg_pkg::*;
  import tg_lookup_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input tg_global_cfg_t global_cfg,

    input logic parser_key_valid,
    input logic [VID_W-1:0] parser_key_vid,
    input logic [MAC_W-1:0] parser_key_da,
    input logic [MAC_W-1:0] parser_key_sa,
    input logic parser_key_learn,
    input tg_speed_e parser_speed,
    input logic parser_learn_en,
    input logic parser_done,
    input tg_parse_t parser_result,
    input logic parser_eop_valid,
    input logic parser_eop_err,

    output tg_lkp_req_t   decide_da_req,
    output tg_lkp_req_t   decide_sa_req,
    input  tg_da_result_t copy_da_result,
    input  tg_sa_result_t copy_sa_result,

    output tg_fwd_t decide_fwd,
    output tg_learn_req_t decide_learn_req
);

  localparam logic [NUM_XPORTS-1:0] CPU_BIT = NUM_XPORTS'(1) << CPU_PORT;
  localparam logic [23:0] IPV4_MC_OUI = 24'h01_00_5E;

  // The decision reads only some fields of the shared parse, result and
  // settings structs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tg_fwd_t decide(tg_da_result_t info, logic final_decision, tg_parse_t parse,
                                     logic [MAC_W-1:0] da, logic [VID_W-1:0] vid,
                                     tg_global_cfg_t cfg);
    tg_fwd_t fwd;
    logic [NUM_XPORTS-1:0] member;
    logic [NUM_XPORTS-1:0] port_map;
    logic [NUM_XPORTS-1:0] group_map;
    logic group_hit;
    logic is_group;
    logic is_bcast;
    logic is_ipmc;
    tg_cpu_reason_e reason;

    member = info.vlan.member_map;
    is_group = da[40];
    is_bcast = &da;
    is_ipmc = (da[47:24] == IPV4_MC_OUI) && !da[23];

    // Group match: early on VID and the 23 bits, final on the whole group
    group_map = '0;
    group_hit = 1'b0;
    for (int index = 0; index < CAND_N; index++) begin
      if (info.cand_match[index] && (!final_decision || (parse.ipv4 &&
          (parse.ip_dst[MC_GROUP_HASH_W-1:0] == da[MC_GROUP_HASH_W-1:0]) &&
          (parse.ip_dst[IP_W-1:MC_GROUP_HASH_W] == info.cand_upper[index])))) begin
        group_hit = 1'b1;
        group_map |= info.cand_map[index];
      end
    end

    // Table result, flood or CPU
    reason = CPU_REASON_NONE;
    if (!is_group) begin
      if (info.uc_hit) begin
        port_map = NUM_XPORTS'(1) << info.uc_port;
        reason   = CPU_REASON_TABLE;
      end else begin
        port_map = (cfg.uc_miss_flood ? member : '0) | (cfg.uc_miss_cpu ? CPU_BIT : '0);
        reason   = CPU_REASON_UC_MISS;
      end
    end else if (is_bcast) begin
      port_map = member | (cfg.bcast_cpu ? CPU_BIT : '0);
      reason   = CPU_REASON_BCAST;
    end else if (is_ipmc && group_hit) begin
      port_map = group_map;
      reason   = CPU_REASON_TABLE;
    end else begin
      port_map = (cfg.mc_miss_flood ? member : '0) | (cfg.mc_miss_cpu ? CPU_BIT : '0);
      reason   = CPU_REASON_MC_MISS;
    end

    // VLAN members, never back to the ingress
    port_map &= member;
    port_map[PORT] = 1'b0;

    // Traps known only from the third word
    if (final_decision && parse.igmp && cfg.igmp_trap) begin
      port_map = CPU_BIT;
      reason   = CPU_REASON_IGMP;
    end
    if (final_decision && parse.ptp_event) begin
      if (cfg.ptp_mode == PTP_COPY) begin
        port_map |= CPU_BIT;
        reason = CPU_REASON_PTP;
      end else if (cfg.ptp_mode == PTP_REDIRECT) begin
        port_map = CPU_BIT;
        reason   = CPU_REASON_PTP;
      end
    end

    fwd = '0;
    fwd.valid = 1'b1;
    fwd.final_decision = final_decision;
    fwd.mc_class = is_group;
    fwd.untag_map = info.vlan.untag_map;
    fwd.vid = vid;
    if (!member[PORT]) begin
      fwd.drop = 1'b1;
    end else begin
      fwd.port_map   = port_map;
      fwd.cpu_reason = port_map[CPU_PORT] ? reason : CPU_REASON_NONE;
    end
    return fwd;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bucket hashes of the first word
  logic da_is_ipmc;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] da_uc_bucket;
  logic [WAYS-1:0][MC_BUCKET_W-1:0] da_mc_bucket;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] sa_bucket;

  assign da_is_ipmc = (parser_key_da[47:24] == IPV4_MC_OUI) && !parser_key_da[23];

  tg_hash_pair u_hash_da_uc (
      .hash_key({parser_key_vid, parser_key_da}),
      .hash_bucket(da_uc_bucket)
  );

  tg_hash_pair #(
      .KEY_W  (MC_HASH_KEY_W),
      .BUCKETS(MC_BUCKETS),
      .INDEX_W(MC_BUCKET_W)
  ) u_hash_da_mc (
      .hash_key({parser_key_vid, parser_key_da[MC_GROUP_HASH_W-1:0]}),
      .hash_bucket(da_mc_bucket)
  );

  tg_hash_pair u_hash_sa (
      .hash_key({parser_key_vid, parser_key_sa}),
      .hash_bucket(sa_bucket)
  );

  // Frame context
  logic frame_tag_q;
  logic frame_open_q;
  logic [MAC_W-1:0] frame_da_q;
  logic [MAC_W-1:0] frame_sa_q;
  logic [VID_W-1:0] frame_vid_q;
  logic da_done_q;
  tg_da_result_t da_q;
  logic final_done_q;
  logic final_drop_q;
  logic learn_need_q;
  logic end_seen_q;
  logic end_good_q;

  logic final_fire;
  logic early_fire;
  tg_da_result_t decide_info;
  tg_fwd_t decide_result;
  logic sa_mine;
  logic sa_need;
  logic learn_fire;

  // Lookup requests
  always_comb begin
    decide_da_req = '0;
    decide_da_req.valid = parser_key_valid;
    decide_da_req.mc = da_is_ipmc;
    decide_da_req.tag = !frame_tag_q;
    decide_da_req.vid = parser_key_vid;
    decide_da_req.mac = parser_key_da;
    decide_da_req.bucket0 = da_is_ipmc ? UC_BUCKET_W'(da_mc_bucket[0]) : da_uc_bucket[0];
    decide_da_req.bucket1 = da_is_ipmc ? UC_BUCKET_W'(da_mc_bucket[1]) : da_uc_bucket[1];

    decide_sa_req = '0;
    decide_sa_req.valid = parser_key_valid && parser_key_learn && !parser_key_sa[40] &&
        (parser_key_sa != '0);
    decide_sa_req.tag = !frame_tag_q;
    decide_sa_req.vid = parser_key_vid;
    decide_sa_req.mac = parser_key_sa;
    decide_sa_req.bucket0 = sa_bucket[0];
    decide_sa_req.bucket1 = sa_bucket[1];
  end

  // Decisions
  assign final_fire = frame_open_q && !final_done_q && parser_done &&
      (copy_da_result.valid || da_done_q);
  assign early_fire = frame_open_q && !final_done_q && copy_da_result.valid &&
      (parser_speed == SPEED_10G) && !final_fire;
  assign decide_info = copy_da_result.valid ? copy_da_result : da_q;
  assign decide_result = decide(
      decide_info, final_fire, parser_result, frame_da_q, frame_vid_q, global_cfg
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_fwd <= '0;
    end else begin
      if (final_fire || early_fire) begin
        decide_fwd <= decide_result;
      end else begin
        decide_fwd <= '0;
      end
    end
  end

  // Learning
  assign sa_mine = copy_sa_result.valid && (copy_sa_result.tag == frame_tag_q) && frame_open_q;
  assign sa_need = !copy_sa_result.found || (!copy_sa_result.entry.is_static &&
      ((copy_sa_result.entry.port != PORT_W'(PORT)) || !copy_sa_result.entry.hit));
  assign learn_fire = learn_need_q && end_seen_q && end_good_q && final_done_q && !final_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_tag_q <= 1'b0;
      frame_open_q <= 1'b0;
      frame_da_q <= '0;
      frame_sa_q <= '0;
      frame_vid_q <= '0;
      da_done_q <= 1'b0;
      da_q <= '0;
      final_done_q <= 1'b0;
      final_drop_q <= 1'b0;
      learn_need_q <= 1'b0;
      end_seen_q <= 1'b0;
      end_good_q <= 1'b0;
    end else begin
      if (parser_key_valid) begin
        frame_tag_q <= !frame_tag_q;
        frame_open_q <= 1'b1;
        frame_da_q <= parser_key_da;
        frame_sa_q <= parser_key_sa;
        frame_vid_q <= parser_key_vid;
        da_done_q <= 1'b0;
        final_done_q <= 1'b0;
        final_drop_q <= 1'b0;
        learn_need_q <= 1'b0;
        end_seen_q <= 1'b0;
        end_good_q <= 1'b0;
      end else begin
        if (copy_da_result.valid && frame_open_q) begin
          da_done_q <= 1'b1;
          da_q <= copy_da_result;
        end
        if (final_fire) begin
          final_done_q <= 1'b1;
          final_drop_q <= decide_result.drop;
        end
        if (learn_fire) begin
          learn_need_q <= 1'b0;
        end else if (sa_mine && parser_learn_en && sa_need) begin
          learn_need_q <= 1'b1;
        end
        if (parser_eop_valid) begin
          end_seen_q <= 1'b1;
          end_good_q <= !parser_eop_err;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_learn_req <= '0;
    end else begin
      decide_learn_req.valid <= learn_fire;
      if (learn_fire) begin
        decide_learn_req.vid  <= frame_vid_q;
        decide_learn_req.mac  <= frame_sa_q;
        decide_learn_req.port <= PORT_W'(PORT);
      end
    end
  end

endmodule
