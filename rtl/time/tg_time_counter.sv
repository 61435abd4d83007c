// Time-of-day and free-running counters, running LEAD cycles ahead of the
// ports and adding the increment every cycle. The fraction carry into the
// nanoseconds is precomputed one cycle early, and the seconds keep their
// neighbours (plus and minus one) ready, so no add is wider than 35 bits.
// Step, adjust and increment changes pass two request registers and all
// take effect in the same update.
module tg_time_counter
  import tg_pkg::*;
  import tg_time_pkg::*;
#(
    parameter int unsigned LEAD = TIME_DIST_STAGES
) (
    input logic clk,
    input logic rst_n,

    // The 1PPS output fields are not used here
    // verilator lint_off UNUSEDSIGNAL
    input tg_tb_ctl_t tb_ctl,
    // verilator lint_on UNUSEDSIGNAL

    output tg_time_full_t src_time,
    output logic src_second
);

  localparam int unsigned DELTA_W = NS_W + 2;
  localparam int unsigned SUM_W = NS_W + 3;
  localparam int unsigned HALF_SEC_W = SEC_W / 2;
  localparam logic signed [DELTA_W-1:0] SECOND = DELTA_W'(NS_PER_SEC);
  localparam tg_time_full_t RESET_TIME = time_after_reset(LEAD);
  localparam logic [FRAC_W:0] RESET_FRAC_SUM = {1'b0, RESET_TIME.frac} + {1'b0, INCR_FRAC_RESET};
  localparam logic [FRAC_W:0] RESET_PAIR = {INCR_FRAC_RESET, 1'b0};

  function automatic logic [SEC_W-1:0] sec_plus_one(logic [SEC_W-1:0] sec);
    logic [HALF_SEC_W-1:0] low;
    logic [HALF_SEC_W-1:0] high;
    low  = sec[HALF_SEC_W-1:0] + HALF_SEC_W'(1);
    high = sec[SEC_W-1:HALF_SEC_W] + HALF_SEC_W'(&sec[HALF_SEC_W-1:0]);
    return {high, low};
  endfunction

  function automatic logic [SEC_W-1:0] sec_minus_one(logic [SEC_W-1:0] sec);
    logic [HALF_SEC_W-1:0] low;
    logic [HALF_SEC_W-1:0] high;
    low  = sec[HALF_SEC_W-1:0] - HALF_SEC_W'(1);
    high = sec[SEC_W-1:HALF_SEC_W] - HALF_SEC_W'(sec[HALF_SEC_W-1:0] == '0);
    return {high, low};
  endfunction

  // Request stage A
  logic step_a_q;
  logic [SEC_W-1:0] step_sec_a_q;
  logic [NS_W-1:0] step_ns_a_q;
  logic adjust_a_q;
  logic signed [DELTA_W-1:0] adjust_a_q_value;
  logic signed [DELTA_W-1:0] adjust_minus_a_q;
  logic signed [DELTA_W-1:0] adjust_plus_a_q;
  logic [7:0] incr_ns_a_q;
  logic [FRAC_W-1:0] incr_frac_a_q;
  logic [FRAC_W:0] incr_pair_q;

  logic signed [DELTA_W-1:0] adjust_value;
  logic adjust_ok;
  logic step_ok;

  assign adjust_value = DELTA_W'(signed'(tb_ctl.adjust_ns));
  assign adjust_ok = (adjust_value < SECOND) && (adjust_value > -SECOND);
  assign step_ok = (tb_ctl.step_ns < NS_PER_SEC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_a_q <= 1'b0;
      step_sec_a_q <= '0;
      step_ns_a_q <= '0;
      adjust_a_q <= 1'b0;
      adjust_a_q_value <= '0;
      adjust_minus_a_q <= '0;
      adjust_plus_a_q <= '0;
      incr_ns_a_q <= INCR_NS_RESET;
      incr_frac_a_q <= INCR_FRAC_RESET;
      incr_pair_q <= RESET_PAIR;
    end else begin
      step_a_q <= tb_ctl.step && step_ok;
      if (tb_ctl.step) begin
        step_sec_a_q <= tb_ctl.step_sec;
        step_ns_a_q  <= tb_ctl.step_ns;
      end
      adjust_a_q <= tb_ctl.adjust && adjust_ok && !tb_ctl.step;
      if (tb_ctl.adjust) begin
        adjust_a_q_value <= adjust_value;
        adjust_minus_a_q <= adjust_value - SECOND;
        adjust_plus_a_q  <= adjust_value + SECOND;
      end
      incr_ns_a_q   <= tb_ctl.incr_ns;
      incr_frac_a_q <= tb_ctl.incr_frac;
      incr_pair_q   <= {1'b0, incr_frac_a_q} + {1'b0, tb_ctl.incr_frac};
    end
  end

  // Request stage B
  logic step_b_q;
  logic [SEC_W-1:0] step_sec_b_q;
  logic [SEC_W-1:0] step_sec_plus_b_q;
  logic [SEC_W-1:0] step_sec_minus_b_q;
  logic [NS_W-1:0] step_ns_b_q;
  logic [7:0] incr_ns_q;
  logic [FRAC_W-1:0] incr_frac_q;
  logic signed [DELTA_W-1:0] delta_q;
  logic signed [DELTA_W-1:0] delta_minus_q;
  logic signed [DELTA_W-1:0] delta_plus_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_b_q <= 1'b0;
      step_sec_b_q <= '0;
      step_sec_plus_b_q <= '0;
      step_sec_minus_b_q <= '0;
      step_ns_b_q <= '0;
      incr_ns_q <= INCR_NS_RESET;
      incr_frac_q <= INCR_FRAC_RESET;
      delta_q <= DELTA_W'(INCR_NS_RESET);
      delta_minus_q <= DELTA_W'(INCR_NS_RESET) - SECOND;
      delta_plus_q <= DELTA_W'(INCR_NS_RESET) + SECOND;
    end else begin
      step_b_q <= step_a_q;
      if (step_a_q) begin
        step_sec_b_q <= step_sec_a_q;
        step_sec_plus_b_q <= sec_plus_one(step_sec_a_q);
        step_sec_minus_b_q <= sec_minus_one(step_sec_a_q);
        step_ns_b_q <= step_ns_a_q;
      end
      incr_ns_q   <= incr_ns_a_q;
      incr_frac_q <= incr_frac_a_q;
      if (adjust_a_q) begin
        delta_q <= DELTA_W'(incr_ns_a_q) + adjust_a_q_value;
        delta_minus_q <= DELTA_W'(incr_ns_a_q) + adjust_minus_a_q;
        delta_plus_q <= DELTA_W'(incr_ns_a_q) + adjust_plus_a_q;
      end else begin
        delta_q <= DELTA_W'(incr_ns_a_q);
        delta_minus_q <= DELTA_W'(incr_ns_a_q) - SECOND;
        delta_plus_q <= DELTA_W'(incr_ns_a_q) + SECOND;
      end
    end
  end

  // Next fractions and carries
  logic [FRAC_W-1:0] frac_q;
  logic frac_carry_q;
  logic [FRAC_W-1:0] fr_frac_q;
  logic fr_carry_q;
  logic [FRAC_W:0] frac_pair_sum;
  logic [FRAC_W:0] fr_pair_sum;
  logic frac_carry_next;
  logic fr_carry_next;

  // The next carry is bit 32 of frac plus this and the next increment,
  // toggled by this cycle's carry. Both increments are known a cycle early,
  // so the carry never waits for the fraction add.
  assign frac_pair_sum = {1'b0, frac_q} + incr_pair_q;
  assign fr_pair_sum = {1'b0, fr_frac_q} + incr_pair_q;
  assign frac_carry_next = frac_pair_sum[FRAC_W] ^ frac_carry_q;
  assign fr_carry_next = fr_pair_sum[FRAC_W] ^ fr_carry_q;

  // Nanoseconds with wrap and borrow
  logic [NS_W-1:0] ns_q;
  logic signed [SUM_W-1:0] ns_sum;
  logic signed [SUM_W-1:0] ns_sum_minus;
  // After a borrow the sum is below one second, so its top bits are zero
  // verilator lint_off UNUSEDSIGNAL
  logic signed [SUM_W-1:0] ns_sum_plus;
  // verilator lint_on UNUSEDSIGNAL
  logic second_carry;
  logic second_borrow;

  assign ns_sum = SUM_W'(ns_q) + SUM_W'(delta_q) + SUM_W'(frac_carry_q);
  assign ns_sum_minus = SUM_W'(ns_q) + SUM_W'(delta_minus_q) + SUM_W'(frac_carry_q);
  assign ns_sum_plus = SUM_W'(ns_q) + SUM_W'(delta_plus_q) + SUM_W'(frac_carry_q);
  assign second_borrow = (ns_sum < 0);
  assign second_carry = !second_borrow && (ns_sum_minus >= 0);

  // Seconds with both neighbours ready
  logic [SEC_W-1:0] sec_q;
  logic [SEC_W-1:0] sec_plus_q;
  logic [SEC_W-1:0] sec_minus_q;
  logic [NS_W-1:0] fr_ns_q;
  logic [CYCLE_W-1:0] cycle_q;
  logic second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_q <= '0;
      sec_plus_q <= SEC_W'(1);
      sec_minus_q <= '1;
      ns_q <= RESET_TIME.ns;
      frac_q <= RESET_TIME.frac;
      frac_carry_q <= RESET_FRAC_SUM[FRAC_W];
      second_q <= 1'b0;
    end else if (step_b_q) begin
      // A step, adjust or new increment written in cycle c becomes the time
      // of cycle c + LEAD + 3, which every port and the status view show in
      // that same cycle.
      sec_q <= step_sec_b_q;
      sec_plus_q <= step_sec_plus_b_q;
      sec_minus_q <= step_sec_minus_b_q;
      ns_q <= step_ns_b_q;
      frac_q <= '0;
      frac_carry_q <= 1'b0;
      second_q <= 1'b0;
    end else begin
      if (second_carry) begin
        sec_q <= sec_plus_q;
        sec_plus_q <= sec_plus_one(sec_plus_q);
        sec_minus_q <= sec_q;
        ns_q <= NS_W'(ns_sum_minus);
      end else if (second_borrow) begin
        sec_q <= sec_minus_q;
        sec_plus_q <= sec_q;
        sec_minus_q <= sec_minus_one(sec_minus_q);
        ns_q <= NS_W'(ns_sum_plus);
      end else begin
        ns_q <= NS_W'(ns_sum);
      end
      frac_q <= frac_q + incr_frac_q;
      frac_carry_q <= frac_carry_next;
      second_q <= second_carry;
    end
  end

  // Free-running time and cycle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_ns_q <= RESET_TIME.fr_ns;
      fr_frac_q <= RESET_TIME.fr_frac;
      fr_carry_q <= RESET_FRAC_SUM[FRAC_W];
      cycle_q <= RESET_TIME.cycle;
    end else begin
      fr_ns_q <= fr_ns_q + NS_W'(incr_ns_q) + NS_W'(fr_carry_q);
      fr_frac_q <= fr_frac_q + incr_frac_q;
      fr_carry_q <= fr_carry_next;
      cycle_q <= cycle_q + CYCLE_W'(1);
    end
  end

  always_comb begin
    src_time.sec = sec_q;
    src_time.ns = ns_q;
    src_time.frac = frac_q;
    src_time.fr_ns = fr_ns_q;
    src_time.fr_frac = fr_frac_q;
    src_time.cycle = cycle_q;
  end

  assign src_second = second_q;

endmodule
