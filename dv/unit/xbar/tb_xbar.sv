// Crossbar testbench: random connections and streams against a two-cycle model
module tb_xbar;
  import tg_pkg::*;

  localparam int unsigned N = NUM_XPORTS;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  tg_xin_t ibm_xbar_beat[N];
  tg_xconn_t arb_xbar_conn[N];
  tg_xout_t xbar_egress_beat[N];

  tg_xbar dut (
      .clk(clk),
      .rst_n(rst_n),
      .ibm_xbar_beat(ibm_xbar_beat),
      .arb_xbar_conn(arb_xbar_conn),
      .xbar_egress_beat(xbar_egress_beat)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Expected outputs for the next two cycles
  bit exp_valid[3][N];
  bit exp_stomp[3][N];
  tg_xout_t exp_beat[3][N];

  // Loop bound held in a variable so that the simulator keeps the loops rolled
  int n_ports;

  int cyc;
  int errors;
  int test_errors;
  int compared;
  int fanout_cycles;
  int stomped;
  int untagged;
  int passed;
  int failed;

  // Stimulus settings
  int p_valid;
  int p_reconnect;
  int p_stomp;
  bit multicast_mode;

  task automatic fail(string msg);
    errors++;
    test_errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  function automatic tg_xin_t random_beat();
    tg_xin_t b;
    b.valid = $urandom_range(99, 0) < p_valid;
    b.stream = STREAM_W'($urandom_range(STREAMS - 1, 0));
    b.meta.cut = $urandom_range(1, 0);
    b.meta.src_speed = tg_speed_e'($urandom_range(1, 0));
    b.meta.sof_cycle = CYCLE_W'($urandom);
    b.meta.prefill_words = WORD_CNT_W'($urandom);
    b.meta.cpu_reason = tg_cpu_reason_e'($urandom_range(7, 0));
    b.meta.vid = VID_W'($urandom);
    for (int e = 0; e < n_ports; e++) begin
      b.meta.untag_map[e] = $urandom_range(1, 0);
      b.stomp_map[e] = $urandom_range(99, 0) < p_stomp;
    end
    b.beat.hdr = $urandom_range(9, 0) == 0;
    b.beat.sop = $urandom_range(9, 0) == 0;
    b.beat.eop = $urandom_range(3, 0) == 0;
    b.beat.err = $urandom_range(15, 0) == 0;
    b.beat.nbytes = NBYTES_W'($urandom_range(16, 1));
    b.beat.data = {$urandom, $urandom, $urandom, $urandom};
    return b;
  endfunction

  // Model of one output for the inputs of this cycle
  task automatic predict(int slot);
    for (int e = 0; e < n_ports; e++) begin
      int src;
      tg_xout_t o;
      src = arb_xbar_conn[e].src_port;
      o = '0;
      exp_valid[slot][e] = 1'b0;
      exp_stomp[slot][e] = 1'b0;
      if (arb_xbar_conn[e].valid && src < N && ibm_xbar_beat[src].valid &&
          ibm_xbar_beat[src].stream == arb_xbar_conn[e].stream) begin
        exp_valid[slot][e] = 1'b1;
        o.valid = 1'b1;
        o.src_port = PORT_W'(src);
        o.untag = ibm_xbar_beat[src].meta.untag_map[e];
        o.cut = ibm_xbar_beat[src].meta.cut;
        o.src_speed = ibm_xbar_beat[src].meta.src_speed;
        o.sof_cycle = ibm_xbar_beat[src].meta.sof_cycle;
        o.prefill_words = ibm_xbar_beat[src].meta.prefill_words;
        o.cpu_reason = ibm_xbar_beat[src].meta.cpu_reason;
        o.vid = ibm_xbar_beat[src].meta.vid;
        o.beat = ibm_xbar_beat[src].beat;
        o.beat.err = ibm_xbar_beat[src].beat.err ||
            (ibm_xbar_beat[src].beat.eop && ibm_xbar_beat[src].stomp_map[e]);
        exp_stomp[slot][e] = !ibm_xbar_beat[src].beat.err && o.beat.err;
      end
      exp_beat[slot][e] = o;
    end
  endtask

  task automatic check(int slot);
    int per_source[N];
    for (int i = 0; i < n_ports; i++) per_source[i] = 0;
    for (int e = 0; e < n_ports; e++) begin
      if (xbar_egress_beat[e].valid != exp_valid[slot][e]) begin
        fail($sformatf(
             "output %0d valid %0d, expected %0d", e, xbar_egress_beat[e].valid, exp_valid[slot][e]
             ));
      end else if (exp_valid[slot][e]) begin
        compared++;
        if (xbar_egress_beat[e] != exp_beat[slot][e]) fail($sformatf("output %0d beat differs", e));
        if (exp_beat[slot][e].untag) untagged++;
        if (exp_stomp[slot][e]) stomped++;
      end
    end
    for (int e = 0; e < n_ports; e++) begin
      if (exp_valid[slot][e]) begin
        per_source[exp_beat[slot][e].src_port]++;
      end
    end
    for (int i = 0; i < n_ports; i++) if (per_source[i] > 1) fanout_cycles++;
  endtask

  // Connections change at random, and in multicast mode many share one input
  task automatic drive();
    for (int e = 0; e < n_ports; e++) begin
      if (multicast_mode) begin
        arb_xbar_conn[e].valid = 1'b1;
        arb_xbar_conn[e].src_port = (e % 3 == 0) ? PORT_W'(N - 1) : '0;
        arb_xbar_conn[e].stream = (e % 3 == 0) ? 2'd1 : 2'd2;
      end else if ($urandom_range(99, 0) < p_reconnect) begin
        arb_xbar_conn[e].valid = $urandom_range(9, 0) != 0;
        arb_xbar_conn[e].src_port = PORT_W'($urandom_range(N - 1, 0));
        arb_xbar_conn[e].stream = STREAM_W'($urandom_range(STREAMS - 1, 0));
      end
    end
    for (int i = 0; i < n_ports; i++) ibm_xbar_beat[i] = random_beat();
    if (multicast_mode && $urandom_range(9, 0) != 0) begin
      ibm_xbar_beat[0].stream   = 2'd2;
      ibm_xbar_beat[N-1].stream = 2'd1;
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    cyc++;
    check(cyc % 3);
    drive();
    predict((cyc + 2) % 3);
  endtask

  task automatic run_test(string name, int cycles);
    test_errors = 0;
    compared = 0;
    fanout_cycles = 0;
    stomped = 0;
    untagged = 0;
    for (int k = 0; k < cycles; k++) step();
    $display("%s: %0d beats compared, %0d fan-out cycles, %0d stomped, %0d untagged", name,
             compared, fanout_cycles, stomped, untagged);
    if (compared < cycles * N / 16) fail("too few beats compared");
    if (multicast_mode && fanout_cycles < cycles / 2) fail("multicast fan-out not exercised");
    if (p_stomp > 0 && stomped < cycles * N / 400) fail("stomp map not exercised");
    if (test_errors == 0) passed++;
    else begin
      failed++;
      $display("FAILED %s: %0d errors", name, test_errors);
    end
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    n_ports = N;
    $display("tb_xbar: seed %0d, %0d crossbar ports", seed, N);
    cyc = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    p_valid = 70;
    p_reconnect = 20;
    p_stomp = 0;
    multicast_mode = 1'b0;
    rst_n = 1'b0;
    for (int e = 0; e < n_ports; e++) begin
      arb_xbar_conn[e] = '0;
      ibm_xbar_beat[e] = '0;
    end
    for (int k = 0; k < 3; k++) begin
      for (int e = 0; e < n_ports; e++) begin
        exp_valid[k][e] = 1'b0;
        exp_stomp[k][e] = 1'b0;
      end
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    run_test("random_connections", 5000);
    multicast_mode = 1'b1;
    run_test("multicast_fanout", 3000);
    multicast_mode = 1'b0;
    p_stomp = 30;
    p_reconnect = 5;
    run_test("stomp_map", 5000);

    $display("xbar: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) $fatal(1, "xbar: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $fatal(1, "xbar: watchdog expired at cycle %0d", cyc);
  end

endmodule
