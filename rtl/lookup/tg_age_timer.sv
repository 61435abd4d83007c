// Aging clock, one sweep slot every 16 x period cycles and 4,096 slots a pass.
// A held tick leaves the slot where it is, so the next tick falls due for it.
module tg_age_timer
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic timer_enable,
    input logic [31:0] timer_period,
    input logic timer_hold,
    output logic timer_tick,
    output logic [AGE_SLOT_W-1:0] timer_slot
);

  logic [AGE_PRESCALE_W-1:0] prescale_q;
  logic [31:0] count_q;
  logic [31:0] count_limit_q;
  logic running;

  assign running = timer_enable && (timer_period != '0);
  assign timer_tick = running && (&prescale_q) && (count_q >= count_limit_q);

  // We register the period minus one to keep the 32-bit subtract out of the
  // compare path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
      count_q <= '0;
      count_limit_q <= '0;
      timer_slot <= '0;
    end else begin
      count_limit_q <= timer_period - 32'd1;
      if (!running) begin
        prescale_q <= '0;
        count_q <= '0;
      end else begin
        prescale_q <= prescale_q + AGE_PRESCALE_W'(1);
        if (&prescale_q) begin
          count_q <= timer_tick ? '0 : count_q + 32'd1;
        end
      end
      if (timer_tick && !timer_hold) begin
        timer_slot <= timer_slot + AGE_SLOT_W'(1);
      end
    end
  end

endmodule
