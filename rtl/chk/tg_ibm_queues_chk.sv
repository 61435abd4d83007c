// Stale copy counts and head copies of the buffer manager queues
//
// The reset only disables the properties and is never flopped.
// verilator lint_off SYNCASYNCNET
module tg_ibm_queues_chk
  import tg_pkg::*;
  import tg_ibm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_XPORTS-1:0] egress_enable_map,
    input logic [PAGE_CNT_W-1:0] voq_count[NUM_XPORTS],
    input logic [PAGE_CNT_W-1:0] mc_uc_count[NUM_XPORTS],
    input logic [PAGE_CNT_W-1:0] mc_mc_count[NUM_XPORTS],
    input logic [PAGE_CNT_W-1:0] stale_voq_count[NUM_XPORTS],
    input logic [PAGE_CNT_W-1:0] stale_mc_count[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] uc_req,
    input logic [PAGE_W-1:0] queue_head[NUM_QUEUES],
    input logic [PAGES-1:0] head_select[NUM_QUEUES]
);

  // Stale copies are a part of the copies queued for each egress
  logic counts_ok;
  logic requests_ok;

  always_comb begin
    counts_ok   = 1'b1;
    requests_ok = 1'b1;
    for (int port = 0; port < NUM_XPORTS; port++) begin
      if ((stale_voq_count[port] > voq_count[port]) ||
          ((PAGE_CNT_W + 1)'(stale_mc_count[port]) >
           (PAGE_CNT_W + 1)'(mc_uc_count[port]) + (PAGE_CNT_W + 1)'(mc_mc_count[port]))) begin
        counts_ok = 1'b0;
      end
      if (egress_enable_map[port] && (stale_voq_count[port] != '0) && uc_req[port]) begin
        requests_ok = 1'b0;
      end
    end
  end

  a_stale_within_queued :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok);
  a_no_stale_request :
  assert property (@(posedge clk) disable iff (!rst_n) requests_ok);

  // The decoded head always names the binary one
  logic heads_ok;

  always_comb begin
    heads_ok = 1'b1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (head_select[queue] != (PAGES'(1) << queue_head[queue])) begin
        heads_ok = 1'b0;
      end
    end
  end

  a_head_select_matches :
  assert property (@(posedge clk) disable iff (!rst_n) heads_ok);

endmodule

bind tg_ibm_queues tg_ibm_queues_chk u_ibm_queues_chk (
    .clk(clk),
    .rst_n(rst_n),
    .egress_enable_map(egress_enable_map),
    .voq_count(voq_count_q),
    .mc_uc_count(mc_queue_uc_count_q),
    .mc_mc_count(mc_queue_mc_count_q),
    .stale_voq_count(stale_voq_count_q),
    .stale_mc_count(stale_mc_count_q),
    .uc_req(request_next.uc_req),
    .queue_head(queue_head_q),
    .head_select(head_select)
);
