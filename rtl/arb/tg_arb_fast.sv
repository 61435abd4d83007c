// Arbiter fast path. We grant idle egresses to a lone requester in the cycle
// its lookup result appears, and all copies of one frame share the ingress's
// lowest free stream. An egress whose normal grant has stood for a cycle is
// left to the normal path, so queued copies cannot be passed over for good.
module tg_arb_fast
  import tg_pkg::*;
(
    input tg_fast_req_t ibm_arb_fast_req[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] speed_map_q,
    input logic [NUM_XPORTS-1:0] egress_enable_map,
    input logic [NUM_XPORTS-1:0] egress_idle_map,
    input logic [NUM_XPORTS-1:0] egress_busy_q,
    input logic [NUM_XPORTS-1:0] grant_held_q,
    input logic [NUM_XPORTS-1:0] fast_stream_ok,

    output logic [NUM_XPORTS-1:0] fast_grant,
    output logic [NUM_XPORTS-1:0] fast_grant_map[NUM_XPORTS],
    output logic [NUM_XPORTS-1:0] fast_taken,
    output tg_launch_t fast_launch[NUM_XPORTS]
);

  // [ingress][egress] and its transpose
  logic [NUM_XPORTS-1:0] fast_want[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] fast_column[NUM_XPORTS];
  logic [NUM_XPORTS-1:0] egress_single;
  logic [NUM_XPORTS-1:0] egress_open;

  // Requests per egress
  always_comb begin
    for (int i = 0; i < NUM_XPORTS; i++) begin
      for (int e = 0; e < NUM_XPORTS; e++) begin
        fast_want[i][e] = ibm_arb_fast_req[i].valid && ibm_arb_fast_req[i].port_map[e] &&
            egress_enable_map[i] && (e != CPU_PORT) && (speed_map_q[e] == speed_map_q[i]);
        fast_column[e][i] = fast_want[i][e];
      end
    end
  end

  // Lone requester detect tree
  always_comb begin
    logic [NUM_XPORTS-1:0] any_level;
    logic [NUM_XPORTS-1:0] several_level;
    for (int e = 0; e < NUM_XPORTS; e++) begin
      any_level = fast_column[e];
      several_level = '0;
      for (int span = 1; span < NUM_XPORTS; span = span * 2) begin
        for (int k = 0; k + span < NUM_XPORTS; k = k + 2 * span) begin
          several_level[k] = several_level[k] || several_level[k+span] ||
              (any_level[k] && any_level[k+span]);
          any_level[k] = any_level[k] || any_level[k+span];
        end
      end
      egress_single[e] = any_level[0] && !several_level[0];
    end
  end

  assign egress_open = egress_single & egress_idle_map & egress_enable_map & ~egress_busy_q &
      ~grant_held_q;

  // Grants per ingress
  always_comb begin
    fast_taken = '0;
    for (int i = 0; i < NUM_XPORTS; i++) begin
      fast_grant[i] = ((fast_want[i] & egress_open) != '0) && fast_stream_ok[i];
      fast_grant_map[i] = fast_grant[i] ? (fast_want[i] & egress_open) : '0;
      fast_taken = fast_taken | fast_grant_map[i];
    end
  end

  // Launch notice per egress, whose requester is unique wherever it is used
  always_comb begin
    for (int e = 0; e < NUM_XPORTS; e++) begin
      fast_launch[e] = '0;
      fast_launch[e].valid = fast_taken[e];
      for (int i = 0; i < NUM_XPORTS; i++) begin
        if (fast_column[e][i]) begin
          fast_launch[e].src_port  = fast_launch[e].src_port | PORT_W'(i);
          fast_launch[e].sof_cycle = fast_launch[e].sof_cycle | ibm_arb_fast_req[i].sof_cycle;
          fast_launch[e].src_speed = tg_speed_e'(fast_launch[e].src_speed | speed_map_q[i]);
        end
      end
      if (!fast_taken[e]) begin
        fast_launch[e] = '0;
      end
    end
  end

endmodule
