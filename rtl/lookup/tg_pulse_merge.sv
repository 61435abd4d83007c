// Turns several event pulses of one cycle into a train of single pulses
module tg_pulse_merge #(
    parameter int unsigned INPUTS  = 2,
    parameter int unsigned COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [INPUTS-1:0] merge_in,
    output logic merge_out
);

  logic [COUNT_W-1:0] pending_q;
  logic [COUNT_W-1:0] arrivals;
  logic [  COUNT_W:0] pending_next;

  always_comb begin
    arrivals = '0;
    for (int index = 0; index < INPUTS; index++) begin
      arrivals = arrivals + COUNT_W'(merge_in[index]);
    end
    pending_next = {1'b0, pending_q} + {1'b0, arrivals} - (COUNT_W + 1)'(pending_q != '0);
  end

  // Saturate rather than wrap, so a burst is at worst undercounted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      merge_out <= 1'b0;
    end else begin
      pending_q <= pending_next[COUNT_W] ? '1 : pending_next[COUNT_W-1:0];
      merge_out <= (pending_q != '0);
    end
  end

endmodule
