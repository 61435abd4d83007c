// One copy of the unicast, multicast and VLAN tables, shared by a pair of
// ports. Every cycle the copy grants its RAMs to one access: a DA lookup
// (held ones first, so a DA waits at most one cycle), else the oldest SA
// lookup, else the oldest queued row write from the update engine. Results are
// compared in the cycle the RAMs return their rows, against the stash as it
// stands in that cycle, which matches the RAM contents read one cycle before.
module tg_lookup_copy
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic init_active,
    input logic [TBL_ADDR_W-1:0] init_addr,

    input tg_lkp_req_t port_copy_da_req[2],
    input tg_lkp_req_t port_copy_sa_req[2],

    input logic engine_copy_post,
    input tg_tbl_write_t engine_copy_write,
    // Queued row writes, as a thermometer
    output logic [COPY_WRITE_DEPTH-1:0] copy_engine_fill,

    output tg_da_result_t copy_port_da_result[2],
    output tg_sa_result_t copy_port_sa_result[2],
    output logic [1:0] copy_sa_drop
);

  localparam int unsigned SA_AGE_W = $clog2(SA_WAIT_MAX + 1);

  // DA arbitration
  logic [1:0] da_hold_q;
  tg_lkp_req_t da_held_q[2];
  tg_lkp_req_t da_cand[2];
  logic [1:0] da_cand_valid;
  logic da_serve;
  logic da_serve_port;
  tg_lkp_req_t da_req;

  for (genvar port = 0; port < 2; port++) begin : g_da_cand
    assign da_cand[port] = da_hold_q[port] ? da_held_q[port] : port_copy_da_req[port];
    assign da_cand_valid[port] = da_hold_q[port] || port_copy_da_req[port].valid;
  end

  always_comb begin
    da_serve = !init_active && (|da_cand_valid);
    if (da_hold_q[0]) begin
      da_serve_port = 1'b0;
    end else if (da_hold_q[1]) begin
      da_serve_port = 1'b1;
    end else begin
      da_serve_port = !da_cand_valid[0];
    end
    da_req = da_cand[da_serve_port];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      da_hold_q <= '0;
      da_held_q[0] <= '0;
      da_held_q[1] <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        da_hold_q[port] <= da_cand_valid[port] && !init_active && (da_serve_port != 1'(port));
        if (da_cand_valid[port]) begin
          da_held_q[port] <= da_cand[port];
        end
      end
    end
  end

  // SA lookups go ahead of row writes, and are dropped after waiting
  // SA_WAIT_MAX cycles for DA lookups
  logic [1:0] sa_pending_q;
  tg_lkp_req_t sa_req_q[2];
  logic [SA_AGE_W-1:0] sa_age_q[2];
  logic sa_serve;
  logic sa_serve_port;
  logic [1:0] sa_expire;

  always_comb begin
    sa_serve = !init_active && !da_serve && (|sa_pending_q);
    if (sa_pending_q[0] && sa_pending_q[1]) begin
      sa_serve_port = sa_age_q[1] > sa_age_q[0];
    end else begin
      sa_serve_port = !sa_pending_q[0];
    end
    for (int port = 0; port < 2; port++) begin
      sa_expire[port] = sa_pending_q[port] && !(sa_serve && (sa_serve_port == 1'(port))) &&
          (sa_age_q[port] == SA_AGE_W'(SA_WAIT_MAX - 1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_pending_q <= '0;
      sa_req_q[0]  <= '0;
      sa_req_q[1]  <= '0;
      sa_age_q[0]  <= '0;
      sa_age_q[1]  <= '0;
      copy_sa_drop <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        copy_sa_drop[port] <= sa_expire[port] ||
            (port_copy_sa_req[port].valid && sa_pending_q[port] &&
             !(sa_serve && (sa_serve_port == 1'(port))));
        if (port_copy_sa_req[port].valid) begin
          sa_pending_q[port] <= 1'b1;
          sa_req_q[port] <= port_copy_sa_req[port];
          sa_age_q[port] <= '0;
        end else if ((sa_serve && (sa_serve_port == 1'(port))) || sa_expire[port]) begin
          sa_pending_q[port] <= 1'b0;
        end else if (sa_pending_q[port]) begin
          sa_age_q[port] <= sa_age_q[port] + SA_AGE_W'(1);
        end
      end
    end
  end

  // Row writes from the update engine, applied in order
  localparam int unsigned WRITE_PTR_W = $clog2(COPY_WRITE_DEPTH);

  tg_tbl_write_t write_head_data;
  logic [WRITE_PTR_W:0] write_count_q;
  logic write_pending;
  logic write_apply;

  assign write_pending = (write_count_q != '0);
  assign write_apply   = write_pending && !da_serve && !sa_serve && !init_active;

  always_comb begin
    for (int level = 0; level < COPY_WRITE_DEPTH; level++) begin
      copy_engine_fill[level] = (write_count_q > (WRITE_PTR_W + 1)'(level));
    end
  end

  // Nothing is kept beside the entries, so the slot pointers go unused
  /* verilator lint_off PINCONNECTEMPTY */
  tg_fifo_small #(
      .WIDTH($bits(tg_tbl_write_t)),
      .DEPTH(COPY_WRITE_DEPTH)
  ) u_write_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(engine_copy_post),
      .fifo_push_data(engine_copy_write),
      .fifo_pop(write_apply),
      .fifo_head_data(write_head_data),
      .fifo_count(write_count_q),
      .fifo_head_slot(),
      .fifo_tail_slot()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RAM access of this cycle
  tg_lkp_req_t access_req;
  logic [WAYS-1:0] store_read;
  logic store_mc;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] store_bucket;
  logic [WAYS-1:0][UC_ROW_W-1:0] uc_rdata;
  logic [WAYS-1:0][MC_ROW_W-1:0] mc_rdata;
  tg_vlan_entry_t vlan_rdata;
  tg_uc_entry_t uc_stash[STASH_ENTRIES];
  tg_mc_entry_t mc_stash[STASH_ENTRIES];

  assign access_req = da_serve ? da_req : sa_req_q[sa_serve_port];
  assign store_read = {WAYS{da_serve || sa_serve}};
  assign store_mc = da_serve && access_req.mc;
  assign store_bucket[0] = access_req.bucket0;
  assign store_bucket[1] = access_req.bucket1;

  tg_table_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .store_init(init_active),
      .store_init_addr(init_addr),
      .store_write(write_apply),
      .store_write_data(write_head_data),
      .store_read(store_read),
      .store_mc(store_mc),
      .store_bucket(store_bucket),
      .store_vlan_read(da_serve),
      .store_vlan_addr(access_req.vid),
      .store_uc_rdata(uc_rdata),
      .store_mc_rdata(mc_rdata),
      .store_vlan_rdata(vlan_rdata),
      .store_uc_stash(uc_stash),
      .store_mc_stash(mc_stash)
  );

  // Access of the last cycle
  logic op_valid_q;
  logic op_sa_q;
  logic op_port_q;
  logic op_mc_q;
  logic op_tag_q;
  logic [VID_W-1:0] op_vid_q;
  logic [MAC_W-1:0] op_mac_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_sa_q <= 1'b0;
      op_port_q <= 1'b0;
      op_mc_q <= 1'b0;
      op_tag_q <= 1'b0;
      op_vid_q <= '0;
      op_mac_q <= '0;
    end else begin
      op_valid_q <= (da_serve || sa_serve) && access_req.valid;
      if (da_serve || sa_serve) begin
        op_sa_q   <= !da_serve;
        op_port_q <= da_serve ? da_serve_port : sa_serve_port;
        op_mc_q   <= access_req.mc;
        op_tag_q  <= access_req.tag;
        op_vid_q  <= access_req.vid;
        op_mac_q  <= access_req.mac;
      end
    end
  end

  // Match
  tg_uc_row_t uc_row[WAYS];
  tg_mc_row_t mc_row[WAYS];
  tg_uc_entry_t uc_cand[CAND_N];
  tg_mc_entry_t mc_cand[CAND_N];
  logic uc_hit;
  tg_uc_entry_t uc_found;
  tg_da_result_t da_result;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      uc_row[way] = tg_uc_row_t'(uc_rdata[way]);
      mc_row[way] = tg_mc_row_t'(mc_rdata[way]);
      for (int slot = 0; slot < BUCKET_ENTRIES; slot++) begin
        uc_cand[way*BUCKET_ENTRIES+slot] = uc_row[way][slot];
        mc_cand[way*BUCKET_ENTRIES+slot] = mc_row[way][slot];
      end
    end
    for (int slot = 0; slot < STASH_ENTRIES; slot++) begin
      uc_cand[WAYS*BUCKET_ENTRIES+slot] = uc_stash[slot];
      mc_cand[WAYS*BUCKET_ENTRIES+slot] = mc_stash[slot];
    end

    uc_hit = 1'b0;
    uc_found = '0;
    da_result = '0;
    for (int index = 0; index < CAND_N; index++) begin
      if (uc_cand[index].valid && (uc_cand[index].vid == op_vid_q) &&
          (uc_cand[index].mac == op_mac_q) && !op_mc_q) begin
        uc_hit = 1'b1;
        uc_found |= uc_cand[index];
      end
      da_result.cand_match[index] = op_mc_q && mc_cand[index].valid &&
          (mc_cand[index].vid == op_vid_q) &&
          (mc_cand[index].group[MC_GROUP_HASH_W-1:0] == op_mac_q[MC_GROUP_HASH_W-1:0]);
      da_result.cand_upper[index] = mc_cand[index].group[IP_W-1:MC_GROUP_HASH_W];
      da_result.cand_map[index] = mc_cand[index].map;
    end
    da_result.uc_hit = uc_hit;
    da_result.uc_port = uc_found.port;
    da_result.vlan = vlan_rdata;
  end

  for (genvar port = 0; port < 2; port++) begin : g_result
    always_comb begin
      copy_port_da_result[port] = da_result;
      copy_port_da_result[port].valid = op_valid_q && !op_sa_q && (op_port_q == 1'(port));
      copy_port_sa_result[port].valid = op_valid_q && op_sa_q && (op_port_q == 1'(port));
      copy_port_sa_result[port].tag = op_tag_q;
      copy_port_sa_result[port].found = uc_hit;
      copy_port_sa_result[port].entry = uc_found;
    end
  end

endmodule
