// One register stage of the block's reset synchronizer
module tg_reset_stage (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      rst_out_n <= 1'b0;
    end else begin
      rst_out_n <= 1'b1;
    end
  end

endmodule
