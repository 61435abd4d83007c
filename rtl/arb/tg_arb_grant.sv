// Request and grant stages of the arbiter. Requests are registered with the
// ingress's stream, budget and CPU room limits applied, and then every free
// egress grants one requesting ingress round-robin. An egress pointer
// moves past its ingress only when the grant is accepted.
module tg_arb_grant
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request stage
    input tg_arb_req_t ibm_arb_req[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] egress_fast_map,
    input logic [NUM_XPORTS-1:0] egress_enable_map,
    input logic [WORD_CNT_W-1:0] cpu_room_words,
    input logic [NUM_XPORTS-1:0] ingress_stream_free,
    input logic [NUM_XPORTS-1:0] ingress_fits_slow,
    input logic [NUM_XPORTS-1:0] ingress_fits_fast,

    // Grant stage
    input logic [NUM_XPORTS-1:0] egress_open,
    input logic [NUM_XPORTS-1:0] egress_accept,

    // [ingress][egress]
    output logic [NUM_XPORTS-1:0] req_uc_q[NUM_XPORTS],
    output logic [NUM_XPORTS-1:0] req_mc_q[NUM_XPORTS],
    // [egress], one-hot ingress
    output logic [NUM_XPORTS-1:0] grant_q [NUM_XPORTS]
);

  logic [NUM_XPORTS-1:0] req_uc_d[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] req_mc_d[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] grant_column[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] grant_pick[NUM_XPORTS];
  logic [PORT_W-1:0] grant_pick_index[NUM_XPORTS];
  logic [PORT_W-1:0] grant_index_q[NUM_XPORTS];
  logic [PORT_W-1:0] grant_pointer_q[NUM_XPORTS];

  // Requests an ingress could accept now. While a 25G head of an ingress
  // does not fit its read budget, the ingress asks for no 10G egress, or a
  // steady flow of 10G streams could hold that head back for good.
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      logic [NUM_XPORTS-1:0] fast_wanted;
      logic slow_hold;
      fast_wanted = (ibm_arb_req[i].uc_req | ibm_arb_req[i].mc_req) & egress_fast_map;
      fast_wanted[CPU_PORT] = 1'b0;
      slow_hold = (|fast_wanted) && !ingress_fits_fast[i];
      for (int e = 0; e < NUM_XPORTS; e++) begin
        logic fits;
        fits = egress_fast_map[e] ? ingress_fits_fast[i] : ingress_fits_slow[i];
        if (e == CPU_PORT) begin
          req_uc_d[i][e] = ibm_arb_req[i].uc_req[e] &&
              (ibm_arb_req[i].cpu_head_words <= cpu_room_words);
          req_mc_d[i][e] = 1'b0;
        end else begin
          req_uc_d[i][e] = ibm_arb_req[i].uc_req[e] && fits && (egress_fast_map[e] || !slow_hold);
          req_mc_d[i][e] = ibm_arb_req[i].mc_req[e] && fits && (egress_fast_map[e] || !slow_hold);
        end
      end
      if (!egress_enable_map[i] || !ingress_stream_free[i]) begin
        req_uc_d[i] = '0;
        req_mc_d[i] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        req_uc_q[i] <= '0;
        req_mc_q[i] <= '0;
      end
    end else begin
      req_uc_q <= req_uc_d;
      req_mc_q <= req_mc_d;
    end
  end

  // Per-egress round-robin
  always_comb begin
    for (int e = 0; e < NUM_XPORTS; e++) begin
      for (int i = 0; i < NUM_XPORTS; i++) begin
        grant_column[e][i] = (req_uc_q[i][e] || req_mc_q[i][e]) && egress_open[e];
      end
    end
  end

  for (genvar e = 0; e < NUM_XPORTS; e++) begin : g_egress
    tg_rr_pick #(
        .WIDTH(NUM_XPORTS)
    ) u_pick (
        .request(grant_column[e]),
        .pointer(grant_pointer_q[e]),
        .grant(grant_pick[e]),
        .grant_index(grant_pick_index[e])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_q[e] <= '0;
        grant_index_q[e] <= '0;
      end else begin
        grant_q[e] <= grant_pick[e];
        grant_index_q[e] <= grant_pick_index[e];
      end
    end

    // Pointer past accepted ingress
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_pointer_q[e] <= '0;
      end else if (egress_accept[e]) begin
        grant_pointer_q[e] <= (grant_index_q[e] == PORT_W'(NUM_XPORTS - 1)) ?
            '0 : grant_index_q[e] + 1'b1;
      end
    end
  end

endmodule
