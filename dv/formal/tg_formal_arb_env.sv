// What the arbiter's own proofs take for granted of the buffer managers. A
// stream is never released, nor gives its ending notice, in the cycle of its
// grant, a held stream does neither before its go, a fast request names
// only line ports other than its own, and one that asks behind a bypass end
// beat comes with that beat's release. The arbiter harness assumes these
// rules and the switch harness asserts them of the real buffer managers.
module tg_formal_arb_env
  import tg_pkg::*;
#(
    parameter bit ASSUME = 1'b0
) (
    input logic rst_n,

    input tg_fast_req_t ibm_arb_fast_req[NUM_XPORTS],
    input tg_grant_t arb_ibm_grant[NUM_XPORTS],
    input tg_release_t ibm_arb_release[NUM_XPORTS],

    // Next connections of the arbiter, whose streams are held
    input logic [NUM_XPORTS-1:0] egress_next_q,
    input logic [PORT_W-1:0] next_src_q[NUM_XPORTS],
    input logic [STREAM_W-1:0] next_stream_q[NUM_XPORTS]
);

  localparam logic [NUM_XPORTS-1:0] LINE_PORTS = ~(NUM_XPORTS'(1) << CPU_PORT);

  for (genvar i = 0; i < NUM_XPORTS; i++) begin : g_ingress
    logic [STREAMS-1:0] young;
    logic [STREAMS-1:0] held;
    logic [STREAMS-1:0] release_stream;
    logic [STREAMS-1:0] ending_stream;
    logic release_late;
    logic release_free;
    logic fast_lines;
    logic fast_ending;

    assign young = arb_ibm_grant[i].valid ? (STREAMS'(1) << arb_ibm_grant[i].stream) : '0;
    always_comb begin
      held = '0;
      for (int e = 0; e < NUM_XPORTS; e++) begin
        if (egress_next_q[e] && next_src_q[e] == PORT_W'(i)) begin
          held[next_stream_q[e]] = 1'b1;
        end
      end
    end
    assign release_stream = ibm_arb_release[i].valid ?
        (STREAMS'(1) << ibm_arb_release[i].stream) : '0;
    assign ending_stream = ibm_arb_release[i].ending ?
        (STREAMS'(1) << ibm_arb_release[i].ending_stream) : '0;
    assign release_late = ((release_stream | ending_stream) & young) == '0;
    assign release_free = ((release_stream | ending_stream) & held) == '0;
    assign fast_lines = ((ibm_arb_fast_req[i].port_map & ~LINE_PORTS) == '0) &&
        !ibm_arb_fast_req[i].port_map[i] &&
        (ibm_arb_fast_req[i].valid || ibm_arb_fast_req[i].port_map == '0);
    assign fast_ending = !ibm_arb_fast_req[i].stream_ending ||
        (ibm_arb_fast_req[i].valid && release_stream[BYPASS_STREAM]);

    if (ASSUME) begin : g_assume
      always_comb begin
        if (rst_n) begin
          assume (release_late);
          assume (release_free);
          assume (fast_lines);
          assume (fast_ending);
        end
      end
    end else begin : g_assert
      always_comb begin
        if (rst_n) begin
          env_release_late : assert (release_late);
          env_release_free : assert (release_free);
          env_fast_lines : assert (fast_lines);
          env_fast_ending : assert (fast_ending);
        end
      end
    end
  end

endmodule
