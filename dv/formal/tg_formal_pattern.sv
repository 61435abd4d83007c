// Valid or strobe pattern of one port for the proofs, as the testbench's PCS
// models run it: 8 cycles in 33 at 10G and 20 in 33 at 25G, from a free phase
module tg_formal_pattern
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tg_speed_e speed,
    input logic [5:0] phase,

    output logic slot
);

  localparam int unsigned PATTERN_PERIOD = 33;
  localparam int unsigned PATTERN_10G = 8;
  localparam int unsigned PATTERN_25G = 20;

  logic [5:0] pattern_q;
  logic [5:0] pattern_step;

  assign pattern_step = (speed == SPEED_25G) ? 6'(PATTERN_25G) : 6'(PATTERN_10G);
  assign slot = pattern_q < pattern_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_q <= phase;
    end else if (pattern_q + pattern_step >= 6'(PATTERN_PERIOD)) begin
      pattern_q <= pattern_q + pattern_step - 6'(PATTERN_PERIOD);
    end else begin
      pattern_q <= pattern_q + pattern_step;
    end
  end

endmodule
