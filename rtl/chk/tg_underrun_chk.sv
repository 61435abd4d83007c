// No underrun at the framer: once a frame has started on the wire, every
// strobe until its end finds a word loaded. A stored frame is whole in the
// egress FIFO before it starts, so in practice this is a check on the
// cut-through frames.
// verilator lint_off SYNCASYNCNET
module tg_underrun_chk (
    input logic clk,
    input logic rst_n,
    input logic framer_flush,
    input logic pcs_tx_strobe,
    input logic in_frame_q,
    input logic out_full_q
);

  a_frame_never_underruns :
  assert property (@(posedge clk) disable iff (!rst_n || framer_flush)
      pcs_tx_strobe && in_frame_q |-> out_full_q);

endmodule

bind tg_framer tg_underrun_chk u_underrun_chk (
    .clk(clk),
    .rst_n(rst_n),
    .framer_flush(framer_flush),
    .pcs_tx_strobe(pcs_tx_strobe),
    .in_frame_q(in_frame_q),
    .out_full_q(out_full_q)
);
