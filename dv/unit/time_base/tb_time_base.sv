// Time base unit testbench with its own time-of-day model
`timescale 1ns / 1ps

module tb_time_base;

  import tg_pkg::*;

  localparam time PERIOD = 10ns;
  localparam int unsigned LEAD = TIME_DIST_STAGES;
  // A request written in cycle c shows in the time of cycle c + REQ_DELAY
  localparam int unsigned REQ_DELAY = LEAD + 3;
  localparam longint unsigned SECOND_NS = 64'd1_000_000_000;
  localparam longint unsigned SEC_MASK = (64'd1 << SEC_W) - 1;
  localparam int unsigned HISTORY = 16;
  localparam longint unsigned WATCHDOG_CYCLES = 64'd40_000_000;

  logic clk;
  logic rst_n;
  tg_tb_ctl_t tb_ctl;
  tg_tb_stat_t tb_stat;
  logic pps_in;
  logic pps_out;
  tg_time_t port_time[NUM_XPORTS];

  tg_time_base dut (
      .clk(clk),
      .rst_n(rst_n),
      .tb_ctl(tb_ctl),
      .tb_stat(tb_stat),
      .pps_in(pps_in),
      .pps_out(pps_out),
      .port_time(port_time)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Model state: time of day and free-running time of the current cycle
  longint unsigned model_sec;
  longint signed model_ns;
  longint unsigned model_frac;
  longint unsigned model_fr;
  longint unsigned cycle;
  bit model_pps;
  int unsigned model_pulse_left;

  // Controls driven in each recent cycle
  tg_tb_ctl_t ctl_history[HISTORY];

  int unsigned passed;
  int unsigned failed;
  int unsigned seed;
  int unsigned checks_in_cycle;

  // PPS input schedule and expected capture
  longint unsigned pps_edge_cycle;
  int unsigned pps_edge_delay;
  bit pps_edge_armed;
  bit pps_expect;
  longint unsigned pps_expect_cycle;
  longint unsigned pps_expect_sec;
  longint unsigned pps_expect_ns;
  longint unsigned pps_expect_frac;
  int unsigned pps_captures;
  int unsigned pps_out_pulses;
  bit check_all_ports;

  function automatic tg_tb_ctl_t ctl_at(longint signed at_cycle);
    tg_tb_ctl_t value;
    if (at_cycle < 0) begin
      value = '0;
      value.incr_ns = INCR_NS_RESET;
      value.incr_frac = INCR_FRAC_RESET;
      return value;
    end
    return ctl_history[at_cycle%HISTORY];
  endfunction

  task automatic fail(string what);
    failed++;
    if (failed <= 20) begin
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_time(string where, tg_time_t seen);
    longint unsigned expect_fr;
    expect_fr = (model_fr >> 16) & ((64'd1 << FR_W) - 1);
    if (seen.sec !== SEC_W'(model_sec) || seen.ns !== NS_W'(model_ns) ||
        seen.frac !== STAMP_FRAC_W'(model_frac >> 16) || seen.fr !== FR_W'(expect_fr) ||
        seen.cycle !== CYCLE_W'(cycle)) begin
      fail($sformatf(
           "%s: sec %0d ns %0d frac %h fr %h cyc %0d, model %0d %0d %h %h %0d",
           where,
           seen.sec,
           seen.ns,
           seen.frac,
           seen.fr,
           seen.cycle,
           model_sec,
           model_ns,
           model_frac >> 16,
           expect_fr,
           cycle & 8'hFF
           ));
    end else begin
      checks_in_cycle++;
    end
  endtask

  // Advance the model from this cycle to the next one
  task automatic model_advance();
    tg_tb_ctl_t incr_ctl;
    tg_tb_ctl_t request;
    longint unsigned incr_total;
    longint signed adjust;
    longint unsigned frac_sum;
    bit carried;

    incr_ctl = ctl_at(longint'(cycle) + 1 - longint'(REQ_DELAY));
    request = incr_ctl;
    incr_total = (longint'(incr_ctl.incr_ns) << 32) + longint'(incr_ctl.incr_frac);
    model_fr = model_fr + incr_total;
    carried = 1'b0;

    if (request.step && request.step_ns < NS_PER_SEC) begin
      model_sec  = request.step_sec;
      model_ns   = request.step_ns;
      model_frac = 0;
    end else begin
      adjust = 0;
      if (request.adjust && !request.step && ($signed(
              request.adjust_ns
          ) < 1_000_000_000) && ($signed(
              request.adjust_ns
          ) > -1_000_000_000)) begin
        adjust = $signed(request.adjust_ns);
      end
      frac_sum   = model_frac + incr_ctl.incr_frac;
      model_frac = frac_sum & 64'hFFFF_FFFF;
      model_ns   = model_ns + incr_ctl.incr_ns + (frac_sum >> 32) + adjust;
      if (model_ns >= longint'(SECOND_NS)) begin
        model_ns  = model_ns - longint'(SECOND_NS);
        model_sec = (model_sec + 1) & SEC_MASK;
        carried   = 1'b1;
      end else if (model_ns < 0) begin
        model_ns  = model_ns + longint'(SECOND_NS);
        model_sec = (model_sec - 1) & SEC_MASK;
      end
    end

    // 1PPS output of the next cycle, from this cycle's enable and width
    if (!ctl_at(cycle).pps_out_en) begin
      model_pps = 1'b0;
      model_pulse_left = 0;
    end else if (carried) begin
      model_pps = 1'b1;
      model_pulse_left = (ctl_at(cycle).pps_out_cycles == 0) ? 1 : ctl_at(cycle).pps_out_cycles;
      model_pulse_left--;
      pps_out_pulses++;
    end else if (model_pulse_left != 0) begin
      model_pulse_left--;
    end else begin
      model_pps = 1'b0;
    end
  endtask

  // Per-cycle check, then the controls of this cycle
  task automatic cycle_check();
    checks_in_cycle = 0;
    if (check_all_ports) begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        check_time($sformatf("port %0d", port), port_time[port]);
      end
    end else begin
      check_time("port 0", port_time[0]);
      check_time("rotating port", port_time[cycle%NUM_XPORTS]);
      check_time("last port", port_time[NUM_XPORTS-1]);
    end
    if (tb_stat.tod_sec !== SEC_W'(model_sec) || tb_stat.tod_ns !== NS_W'(model_ns) ||
        tb_stat.tod_frac !== FRAC_W'(model_frac)) begin
      fail($sformatf(
           "status time %0d %0d %h, model %0d %0d %h",
           tb_stat.tod_sec,
           tb_stat.tod_ns,
           tb_stat.tod_frac,
           model_sec,
           model_ns,
           model_frac
           ));
    end else begin
      checks_in_cycle++;
    end
    if (pps_out !== model_pps) begin
      fail($sformatf("pps_out %b, model %b", pps_out, model_pps));
    end
    if (tb_stat.pps_captured) begin
      if (!pps_expect || cycle != pps_expect_cycle) begin
        fail("unexpected 1PPS capture");
      end else if (tb_stat.pps_sec !== SEC_W'(pps_expect_sec) ||
                   tb_stat.pps_ns !== NS_W'(pps_expect_ns) ||
                   tb_stat.pps_frac !== FRAC_W'(pps_expect_frac)) begin
        fail($sformatf(
             "1PPS capture %0d %0d %h, model %0d %0d %h",
             tb_stat.pps_sec,
             tb_stat.pps_ns,
             tb_stat.pps_frac,
             pps_expect_sec,
             pps_expect_ns,
             pps_expect_frac
             ));
      end else begin
        pps_captures++;
        passed++;
      end
      pps_expect = 1'b0;
    end else if (pps_expect && cycle > pps_expect_cycle) begin
      fail("1PPS capture missing");
      pps_expect = 1'b0;
    end
    if (pps_edge_armed && cycle == pps_edge_cycle) begin
      pps_expect = 1'b1;
      pps_expect_cycle = cycle + 3;
      pps_expect_sec = model_sec;
      pps_expect_ns = longint'(model_ns);
      pps_expect_frac = model_frac;
    end
  endtask

  // One cycle: check at the falling edge, drive this cycle's controls,
  // then advance the model
  task automatic run_cycle(tg_tb_ctl_t ctl);
    cycle_check();
    tb_ctl = ctl;
    ctl_history[cycle%HISTORY] = ctl;
    model_advance();
    if (checks_in_cycle != 0) begin
      passed++;
    end
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("time_base: watchdog expired");
      $fatal(1);
    end
  endtask

  tg_tb_ctl_t ctl_idle;

  task automatic run_idle(longint unsigned cycles);
    for (longint unsigned index = 0; index < cycles; index++) begin
      run_cycle(ctl_idle);
    end
  endtask

  task automatic request_step(longint unsigned sec, longint unsigned ns);
    tg_tb_ctl_t ctl;
    ctl = ctl_idle;
    ctl.step = 1'b1;
    ctl.step_sec = SEC_W'(sec);
    ctl.step_ns = NS_W'(ns);
    run_cycle(ctl);
  endtask

  task automatic request_adjust(longint signed ns);
    tg_tb_ctl_t ctl;
    ctl = ctl_idle;
    ctl.adjust = 1'b1;
    ctl.adjust_ns = NS_W'(ns);
    run_cycle(ctl);
  endtask

  task automatic set_increment(int unsigned incr_ns, int unsigned incr_frac);
    ctl_idle.incr_ns   = 8'(incr_ns);
    ctl_idle.incr_frac = incr_frac;
  endtask

  // Runs until the model's time of day reaches this many ns below a second
  task automatic run_to_rollover(longint unsigned below);
    while (model_ns < longint'(SECOND_NS - below)) begin
      run_cycle(ctl_idle);
    end
  endtask

  // Reset of the time base alone; the model and the controls restart too
  task automatic apply_reset();
    rst_n = 1'b0;
    ctl_idle = '0;
    ctl_idle.incr_ns = INCR_NS_RESET;
    ctl_idle.incr_frac = INCR_FRAC_RESET;
    tb_ctl = ctl_idle;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // The unit's own reset stage releases it a cycle after rst_n
    @(negedge clk);
    cycle = 0;
    model_sec = 0;
    model_ns = 0;
    model_frac = 0;
    model_fr = 0;
    model_pps = 1'b0;
    model_pulse_left = 0;
    pps_expect = 1'b0;
  endtask

  // 1PPS input driver: the edge falls at the given delay into its cycle
  initial begin
    pps_in = 1'b0;
    forever begin
      @(posedge clk);
      // The cycle count moves on at the falling edge, so here it still
      // names the cycle that has just ended
      if (pps_edge_armed && cycle + 1 == pps_edge_cycle) begin
        #(pps_edge_delay * 1ps);
        pps_in = 1'b1;
      end else if (pps_edge_armed && cycle + 1 == pps_edge_cycle + 20) begin
        pps_in = 1'b0;
        pps_edge_armed = 1'b0;
      end
    end
  end

  task automatic pps_edge_soon();
    pps_edge_armed = 1'b1;
    pps_edge_cycle = cycle + 2;
    pps_edge_delay = 200 + ($urandom % 9600);
    run_idle(30);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    pps_edge_armed = 1'b0;
    pps_expect = 1'b0;
    pps_captures = 0;
    pps_out_pulses = 0;
    check_all_ports = 1'b1;
    model_sec = 0;
    model_ns = 0;
    model_frac = 0;
    model_fr = 0;
    model_pps = 1'b0;
    model_pulse_left = 0;
    ctl_idle = '0;
    ctl_idle.incr_ns = INCR_NS_RESET;
    ctl_idle.incr_frac = INCR_FRAC_RESET;
    tb_ctl = ctl_idle;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // A step in the first cycle after reset, then the reset increment
    request_step(64'd3, 64'd999_999_000);
    run_idle(2000);

    // Step and the rollover right after it, then a seconds wrap
    request_step(64'd12345, 64'd999_999_900);
    run_idle(200);
    request_step(SEC_MASK, 64'd999_999_950);
    run_idle(100);
    request_step(64'd77, 64'd1_000_000_000);
    run_idle(20);
    request_step(64'd5, 64'd0);
    request_step(64'd6, 64'd500);
    run_idle(20);

    // Offset adjust forwards and backwards across the boundary
    request_step(64'd100, 64'd999_999_000);
    request_adjust(64'sd5000);
    run_idle(20);
    request_adjust(-64'sd10_000);
    run_idle(20);
    request_adjust(64'sd999_999_999);
    run_idle(10);
    request_adjust(-64'sd999_999_999);
    run_idle(10);
    request_step(64'd0, 64'd100);
    run_idle(8);
    request_adjust(-64'sd1000);
    run_idle(10);
    request_adjust(64'sd1_000_000_000);
    request_adjust(-64'sd1_500_000_000);
    run_idle(10);
    begin
      tg_tb_ctl_t both;
      both = ctl_idle;
      both.step = 1'b1;
      both.step_sec = 48'd9;
      both.step_ns = 32'd999_999_990;
      both.adjust = 1'b1;
      both.adjust_ns = 32'd50;
      run_cycle(both);
      run_idle(10);
    end
    for (int index = 0; index < 200; index++) begin
      request_adjust(longint'($urandom % 2_000_000_000) - 64'sd999_999_999);
      run_idle($urandom % 4);
    end
    run_idle(20);

    // Increment changes, one of them every cycle for a while
    for (int index = 0; index < 300; index++) begin
      set_increment($urandom % 256, $urandom);
      run_idle(1 + $urandom % 3);
    end
    set_increment(int'(INCR_NS_RESET), INCR_FRAC_RESET);
    run_idle(20);

    // 1PPS output widths, including enable toggles around a boundary
    ctl_idle.pps_out_en = 1'b1;
    set_increment(250, 32'h9ABC_DEF1);
    for (int round = 0; round < 6; round++) begin
      case (round)
        0: ctl_idle.pps_out_cycles = 16'd0;
        1: ctl_idle.pps_out_cycles = 16'd1;
        2: ctl_idle.pps_out_cycles = 16'd7;
        3: ctl_idle.pps_out_cycles = 16'd300;
        default: ctl_idle.pps_out_cycles = 16'($urandom % 40);
      endcase
      request_step(64'd40 + 64'(round), 64'd999_990_000);
      run_idle(400);
    end
    request_step(64'd60, 64'd999_995_000);
    run_to_rollover(500);
    ctl_idle.pps_out_en = 1'b0;
    run_idle(1);
    ctl_idle.pps_out_en = 1'b1;
    run_idle(100);

    // 1PPS input edges at random phase, one of them across a rollover
    for (int index = 0; index < 20; index++) begin
      pps_edge_soon();
    end
    request_step(64'd70, 64'd999_998_000);
    run_to_rollover(4000);
    pps_edge_soon();

    // Addend trim: two whole seconds at about 250 ns a cycle, every cycle
    // checked, then many seconds hopped over by adjusts
    check_all_ports = 1'b0;
    ctl_idle.pps_out_cycles = 16'd3;
    request_step(64'd1000, 64'd999_000_000);
    run_idle(8_100_000);
    for (int index = 0; index < 40; index++) begin
      run_to_rollover(64'd1_000_000_000 - 64'd999_000_000);
      request_adjust(64'sd990_000_000);
      run_idle(100);
      if (index % 8 == 0) begin
        pps_edge_soon();
      end
    end
    check_all_ports = 1'b1;
    run_idle(100);

    // Reset in the middle of running, with a step in its first cycle after
    set_increment(255, 32'hFFFF_FFFF);
    run_idle(50);
    apply_reset();
    request_step(64'd88, 64'd999_999_999);
    run_idle(300);
    apply_reset();
    run_idle(300);

    if (pps_captures < 20 || pps_out_pulses < 40) begin
      fail($sformatf(
           "too few 1PPS events: %0d captures, %0d output pulses", pps_captures, pps_out_pulses));
    end
    $display("time_base: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
