// Crossbar assertions, bound into every tg_xbar

// disable iff samples rst_n, which Verilator reports as a synchronous use
// of the asynchronous reset. No logic is built from it.
// verilator lint_off SYNCASYNCNET
module tg_xbar_chk
  import tg_pkg::*;
#(
    parameter bit LINE_OUT_REGISTER = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input tg_xin_t ibm_xbar_beat[NUM_XPORTS],
    input tg_xconn_t arb_xbar_conn[NUM_XPORTS],
    input tg_xout_t xbar_egress_beat[NUM_XPORTS]
);

  for (genvar e = 0; e < NUM_XPORTS; e++) begin : g_egress
    logic expect_valid;
    tg_xout_t expect_beat;
    logic [1:0] expect_valid_q;
    tg_xout_t expect_beat_q[2];

    // The connected input, indexed directly
    always_comb begin
      expect_valid = 1'b0;
      expect_beat  = '0;
      if (arb_xbar_conn[e].valid && int'(arb_xbar_conn[e].src_port) < NUM_XPORTS) begin
        expect_valid = ibm_xbar_beat[arb_xbar_conn[e].src_port].valid &&
            ibm_xbar_beat[arb_xbar_conn[e].src_port].stream == arb_xbar_conn[e].stream;
        expect_beat.src_port = arb_xbar_conn[e].src_port;
        expect_beat.untag = ibm_xbar_beat[arb_xbar_conn[e].src_port].meta.untag_map[e];
        expect_beat.cut = ibm_xbar_beat[arb_xbar_conn[e].src_port].meta.cut;
        expect_beat.src_speed = ibm_xbar_beat[arb_xbar_conn[e].src_port].meta.src_speed;
        expect_beat.sof_cycle = ibm_xbar_beat[arb_xbar_conn[e].src_port].meta.sof_cycle;
        expect_beat.prefill_words = ibm_xbar_beat[arb_xbar_conn[e].src_port].meta.prefill_words;
        expect_beat.cpu_reason = ibm_xbar_beat[arb_xbar_conn[e].src_port].meta.cpu_reason;
        expect_beat.vid = ibm_xbar_beat[arb_xbar_conn[e].src_port].meta.vid;
        expect_beat.beat = ibm_xbar_beat[arb_xbar_conn[e].src_port].beat;
        if (ibm_xbar_beat[arb_xbar_conn[e].src_port].beat.eop &&
            ibm_xbar_beat[arb_xbar_conn[e].src_port].stomp_map[e]) begin
          expect_beat.beat.err = 1'b1;
        end
      end
      expect_beat.valid = expect_valid;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expect_valid_q   <= '0;
        expect_beat_q[0] <= '0;
        expect_beat_q[1] <= '0;
      end else begin
        expect_valid_q   <= {expect_valid_q[0], expect_valid};
        expect_beat_q[0] <= expect_beat;
        expect_beat_q[1] <= expect_beat_q[0];
      end
    end

    // Connected stream two stages later, or one where the egress holds the
    // second register
    localparam int unsigned STAGE = (LINE_OUT_REGISTER || e >= NUM_PORTS) ? 1 : 0;

    a_valid_follows_connection :
    assert property (@(posedge clk) disable iff (!rst_n)
        xbar_egress_beat[e].valid == expect_valid_q[STAGE]);
    a_beat_follows_connection :
    assert property (@(posedge clk) disable iff (!rst_n)
        xbar_egress_beat[e].valid |-> xbar_egress_beat[e] == expect_beat_q[STAGE]);
  end

endmodule

bind tg_xbar tg_xbar_chk #(
    .LINE_OUT_REGISTER(LINE_OUT_REGISTER)
) u_xbar_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .ibm_xbar_beat(ibm_xbar_beat),
    .arb_xbar_conn(arb_xbar_conn),
    .xbar_egress_beat(xbar_egress_beat)
);
