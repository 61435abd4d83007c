// Exclusive egress for the proofs, bound into tg_arbiter. An egress is owned
// from its grant until the owning stream is released. A grant of an owned
// egress fails unless it is a held grant behind an owner that has given its
// ending notice, with no other held grant waiting, and two grants of one
// egress in a cycle fail. The exclusive_state_* assertions tie the owner and
// the next owner to the arbiter's own egress and stream state, which is what
// makes the property inductive.
module tg_formal_exclusive
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_grant_t   arb_ibm_grant  [NUM_XPORTS],
    input tg_release_t ibm_arb_release[NUM_XPORTS],

    input logic [NUM_XPORTS-1:0] egress_busy_q,
    input logic [NUM_XPORTS-1:0] egress_ending_q,
    input logic [NUM_XPORTS-1:0] egress_next_q,
    input logic [PORT_W-1:0] next_src_q[NUM_XPORTS],
    input logic [STREAM_W-1:0] next_stream_q[NUM_XPORTS],
    input tg_xconn_t arb_xbar_conn[NUM_XPORTS],
    input logic [STREAMS-1:0] stream_busy_q[NUM_XPORTS],
    input logic [NUM_XPORTS-1:0] grant_q[NUM_XPORTS]
);

  logic [NUM_XPORTS-1:0] owned_q;
  logic [NUM_XPORTS-1:0][PORT_W-1:0] owner_q;
  logic [NUM_XPORTS-1:0][STREAM_W-1:0] owner_stream_q;
  logic [NUM_XPORTS-1:0] ended_q;
  logic [NUM_XPORTS-1:0] next_owned_q;
  logic [NUM_XPORTS-1:0][PORT_W-1:0] next_owner_q;
  logic [NUM_XPORTS-1:0][STREAM_W-1:0] next_owner_stream_q;
  logic [NUM_XPORTS-1:0] released;
  logic [NUM_XPORTS-1:0] granted;
  logic [NUM_XPORTS-1:0] granted_twice;
  logic [NUM_XPORTS-1:0] grant_hold;
  logic [NUM_XPORTS-1:0] grant_allowed;
  logic [NUM_XPORTS-1:0][PORT_W-1:0] grant_port;
  logic [NUM_XPORTS-1:0][STREAM_W-1:0] grant_stream;

  tg_egress_owner u_owner (
      .clk(clk),
      .rst_n(rst_n),
      .arb_ibm_grant(arb_ibm_grant),
      .ibm_arb_release(ibm_arb_release),
      .owned_q(owned_q),
      .owner_q(owner_q),
      .owner_stream_q(owner_stream_q),
      .ended_q(ended_q),
      .next_owned_q(next_owned_q),
      .next_owner_q(next_owner_q),
      .next_owner_stream_q(next_owner_stream_q),
      .released(released),
      .granted(granted),
      .granted_twice(granted_twice),
      .grant_hold(grant_hold),
      .grant_allowed(grant_allowed),
      .grant_port(grant_port),
      .grant_stream(grant_stream)
  );

  for (genvar egress = 0; egress < NUM_XPORTS; egress++) begin : g_egress
    logic [PORT_W-1:0] conn_port;
    logic [STREAM_W-1:0] conn_stream;
    logic [PORT_W-1:0] next_port;
    logic [STREAM_W-1:0] next_stream;
    logic conn_is_grant;
    logic next_is_grant;

    assign conn_port = arb_xbar_conn[egress].src_port;
    assign conn_stream = arb_xbar_conn[egress].stream;
    assign next_port = next_src_q[egress];
    assign next_stream = next_stream_q[egress];
    assign conn_is_grant = conn_port == grant_port[egress] && conn_stream == grant_stream[egress];
    assign next_is_grant = next_port == grant_port[egress] && next_stream == grant_stream[egress];

    always_comb begin
      if (rst_n) begin
        exclusive_one_grant : assert (!granted_twice[egress]);
        reach_handover : assert (!(released[egress] && next_owned_q[egress]));
        exclusive_free_egress : assert (!granted[egress] || grant_allowed[egress]);

        // Strengthening
        exclusive_state_one_pick : assert ((grant_q[egress] & (grant_q[egress] - 1'b1)) == '0);
        exclusive_state_owned_busy :
        assert (!owned_q[egress] || (egress_busy_q[egress] && conn_port == owner_q[egress] &&
                                     conn_stream == owner_stream_q[egress]));
        exclusive_state_busy_owned :
        assert (!egress_busy_q[egress] || owned_q[egress] || granted[egress]);
        exclusive_state_grant_busy :
        assert (!granted[egress] || (egress_busy_q[egress] && (grant_hold[egress] ?
            ((egress_next_q[egress] && next_is_grant) || (!egress_next_q[egress] && conn_is_grant)) :
            (!egress_next_q[egress] && conn_is_grant))));
        exclusive_state_stream_busy :
        assert (!egress_busy_q[egress] || (conn_port < PORT_W'(NUM_XPORTS) &&
                                           stream_busy_q[conn_port][conn_stream]));
        exclusive_state_ended :
        assert (owned_q[egress] ? (ended_q[egress] == egress_ending_q[egress]) :
                                  !egress_ending_q[egress]);
        exclusive_state_next_owned :
        assert (!next_owned_q[egress] || (owned_q[egress] && egress_next_q[egress] &&
                                          next_port == next_owner_q[egress] &&
                                          next_stream == next_owner_stream_q[egress]));
        exclusive_state_next_busy :
        assert (!egress_next_q[egress] || next_owned_q[egress] ||
                (granted[egress] && grant_hold[egress]));
        exclusive_state_next_stream :
        assert (!egress_next_q[egress] || (egress_busy_q[egress] && egress_ending_q[egress] &&
                                           next_port < PORT_W'(NUM_XPORTS) &&
                                           stream_busy_q[next_port][next_stream] &&
                                           !(next_port == conn_port && next_stream == conn_stream)));
      end
    end
  end

endmodule

bind tg_arbiter tg_formal_exclusive u_formal_exclusive (
    .clk(clk),
    .rst_n(unit_rst_n),
    .arb_ibm_grant(arb_ibm_grant),
    .ibm_arb_release(ibm_arb_release),
    .egress_busy_q(egress_busy_q),
    .egress_ending_q(egress_ending_q),
    .egress_next_q(egress_next_q),
    .next_src_q(next_src_q),
    .next_stream_q(next_stream_q),
    .arb_xbar_conn(arb_xbar_conn),
    .stream_busy_q(stream_busy_q),
    .grant_q(grant_q)
);
