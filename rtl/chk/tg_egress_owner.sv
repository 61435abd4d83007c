// Ghost owner of every egress for the checkers and the proofs: an egress is
// owned from its grant until the owning ingress releases the granted stream.
// Once the owner has given its ending notice, one held grant may name the
// next owner, who takes over at the release.
module tg_egress_owner
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_grant_t   arb_ibm_grant  [NUM_XPORTS],
    input tg_release_t ibm_arb_release[NUM_XPORTS],

    // Packed, so that the proofs never take them for memories
    output logic [NUM_XPORTS-1:0] owned_q,
    output logic [NUM_XPORTS-1:0][PORT_W-1:0] owner_q,
    output logic [NUM_XPORTS-1:0][STREAM_W-1:0] owner_stream_q,
    output logic [NUM_XPORTS-1:0] ended_q,
    output logic [NUM_XPORTS-1:0] next_owned_q,
    output logic [NUM_XPORTS-1:0][PORT_W-1:0] next_owner_q,
    output logic [NUM_XPORTS-1:0][STREAM_W-1:0] next_owner_stream_q,
    output logic [NUM_XPORTS-1:0] released,
    output logic [NUM_XPORTS-1:0] granted,
    output logic [NUM_XPORTS-1:0] granted_twice,
    output logic [NUM_XPORTS-1:0] grant_hold,
    output logic [NUM_XPORTS-1:0] grant_allowed,
    output logic [NUM_XPORTS-1:0][PORT_W-1:0] grant_port,
    output logic [NUM_XPORTS-1:0][STREAM_W-1:0] grant_stream
);

  logic [NUM_XPORTS-1:0] ending;

  // Grants, notices and releases of this cycle
  always_comb begin
    for (int egress = 0; egress < NUM_XPORTS; egress++) begin
      released[egress] = 1'b0;
      ending[egress] = 1'b0;
      granted[egress] = 1'b0;
      granted_twice[egress] = 1'b0;
      grant_hold[egress] = 1'b0;
      grant_port[egress] = '0;
      grant_stream[egress] = '0;
      for (int port = 0; port < NUM_XPORTS; port++) begin
        if (ibm_arb_release[port].valid && owner_q[egress] == PORT_W'(port) &&
            owner_stream_q[egress] == ibm_arb_release[port].stream) begin
          released[egress] = owned_q[egress];
        end
        if (ibm_arb_release[port].ending && owner_q[egress] == PORT_W'(port) &&
            owner_stream_q[egress] == ibm_arb_release[port].ending_stream) begin
          ending[egress] = owned_q[egress];
        end
        if (arb_ibm_grant[port].valid && arb_ibm_grant[port].port_map[egress]) begin
          granted_twice[egress] = granted_twice[egress] || granted[egress];
          granted[egress] = 1'b1;
          grant_hold[egress] = arb_ibm_grant[port].hold;
          grant_port[egress] = PORT_W'(port);
          grant_stream[egress] = arb_ibm_grant[port].stream;
        end
      end
      grant_allowed[egress] = !next_owned_q[egress] && (!owned_q[egress] || released[egress] ||
                                                       (grant_hold[egress] && ended_q[egress]));
    end
  end

  // Owner per egress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      owner_q <= '0;
      owner_stream_q <= '0;
      ended_q <= '0;
      next_owned_q <= '0;
      next_owner_q <= '0;
      next_owner_stream_q <= '0;
    end else begin
      for (int egress = 0; egress < NUM_XPORTS; egress++) begin
        if (granted[egress] && owned_q[egress] && !released[egress]) begin
          next_owned_q[egress] <= 1'b1;
          next_owner_q[egress] <= grant_port[egress];
          next_owner_stream_q[egress] <= grant_stream[egress];
        end else if (granted[egress]) begin
          owned_q[egress] <= 1'b1;
          owner_q[egress] <= grant_port[egress];
          owner_stream_q[egress] <= grant_stream[egress];
          ended_q[egress] <= 1'b0;
        end else if (released[egress] && next_owned_q[egress]) begin
          owner_q[egress] <= next_owner_q[egress];
          owner_stream_q[egress] <= next_owner_stream_q[egress];
          next_owned_q[egress] <= 1'b0;
          ended_q[egress] <= 1'b0;
        end else if (released[egress]) begin
          owned_q[egress] <= 1'b0;
          ended_q[egress] <= 1'b0;
        end
        if (ending[egress] && !released[egress]) begin
          ended_q[egress] <= 1'b1;
        end
      end
    end
  end

endmodule
