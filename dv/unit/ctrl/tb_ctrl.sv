// Unit testbench of the register block
module tb_ctrl;
  import tg_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned MAX_DELAY = 3;
  localparam int unsigned TRAFFIC_CYCLES = 30_000;
  // 4 GiB of bytes at 16,383 bytes a cycle
  localparam int unsigned WIDE_CYCLES = 262_300;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  logic clk;
  logic rst_n;
  // The unit leaves reset through its own reset stage, a cycle after rst_n
  logic unit_rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unit_rst_n <= 1'b0;
    else unit_rst_n <= 1'b1;
  end

  logic [REG_ADDR_W-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [REG_ADDR_W-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  tg_port_cfg_t port_cfg[NUM_XPORTS];
  tg_port_ctl_t port_ctl[NUM_XPORTS];
  tg_global_cfg_t global_cfg;
  tg_tb_ctl_t tb_ctl;
  tg_tb_stat_t tb_stat;
  tg_tbl_cmd_t ctrl_lookup_cmd;
  tg_tbl_rsp_t lookup_ctrl_rsp;
  logic lookup_ctrl_busy;
  logic [NUM_XPORTS-1:0] port_busy_map;
  logic init_done;
  tg_rx_evt_t rx_stat_evt[NUM_PORTS];
  tg_ibm_evt_t ibm_stats_event[NUM_XPORTS];
  tg_tx_evt_t tx_stat_evt[NUM_XPORTS];
  tg_global_evt_t global_stat_evt;

  tg_ctrl dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .port_cfg(port_cfg),
      .port_ctl(port_ctl),
      .global_cfg(global_cfg),
      .tb_ctl(tb_ctl),
      .tb_stat(tb_stat),
      .ctrl_lookup_cmd(ctrl_lookup_cmd),
      .lookup_ctrl_rsp(lookup_ctrl_rsp),
      .lookup_ctrl_busy(lookup_ctrl_busy),
      .init_done(init_done),
      .rx_stat_evt(rx_stat_evt),
      .ibm_stats_event(ibm_stats_event),
      .tx_stat_evt(tx_stat_evt),
      .global_stat_evt(global_stat_evt),
      .port_busy_map(port_busy_map)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint unsigned cycle_count;
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("ctrl: watchdog expired");
      $fatal(1);
    end
  end

  // Random numbers and results
  logic [63:0] rng_state;
  int unsigned passed;
  int unsigned failed;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rnd_range(input int unsigned low, input int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("ctrl: FAIL at cycle %0d: %s", cycle_count, what);
    end
  endfunction

  // Drive just after the edge, sample just before the next one
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // Register bus master with random delays on every channel
  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned b_delay;
    aw_delay = rnd_range(0, MAX_DELAY);
    w_delay  = rnd_range(0, MAX_DELAY);
    b_delay  = rnd_range(0, MAX_DELAY);
    fork
      begin
        repeat (aw_delay) next_cycle();
        awaddr  = addr;
        awvalid = 1'b1;
        #1;
        while (!awready) begin
          next_cycle();
        end
        next_cycle();
        awvalid = 1'b0;
        awaddr  = $urandom;
      end
      begin
        repeat (w_delay) next_cycle();
        wdata  = data;
        wstrb  = strb;
        wvalid = 1'b1;
        #1;
        while (!wready) begin
          next_cycle();
        end
        next_cycle();
        wvalid = 1'b0;
      end
    join
    repeat (b_delay) next_cycle();
    bready = 1'b1;
    #1;
    while (!bvalid) begin
      next_cycle();
    end
    resp = bresp;
    next_cycle();
    bready = 1'b0;
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int unsigned ar_delay;
    int unsigned r_delay;
    ar_delay = rnd_range(0, MAX_DELAY);
    r_delay  = rnd_range(0, MAX_DELAY);
    repeat (ar_delay) next_cycle();
    araddr  = addr;
    arvalid = 1'b1;
    #1;
    while (!arready) begin
      next_cycle();
    end
    next_cycle();
    arvalid = 1'b0;
    repeat (r_delay) next_cycle();
    rready = 1'b1;
    #1;
    while (!rvalid) begin
      next_cycle();
    end
    data = rdata;
    resp = rresp;
    next_cycle();
    rready = 1'b0;
  endtask

  task automatic write_ok(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    reg_write(addr, data, 4'hF, resp);
    check(resp == OKAY, $sformatf("write 0x%04h answered %0d", addr, resp));
  endtask

  task automatic read_expect(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(addr, data, resp);
    check(resp == OKAY && data == expected, $sformatf(
          "%s: read 0x%04h gave 0x%08h resp %0d, expected 0x%08h", what, addr, data, resp, expected
          ));
  endtask

  // Register model: address, reset value, writable bits, kind
  typedef enum int {
    KIND_RW,
    KIND_RO,
    KIND_WO,
    KIND_TB_STEP,
    KIND_PPS_CTRL,
    KIND_MTU,
    KIND_PORT_CTRL
  } reg_kind_e;

  typedef struct {
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0] reset_value;
    logic [31:0] mask;
    reg_kind_e kind;
    string name;
  } reg_desc_t;

  reg_desc_t regs[$];

  function automatic void add_reg(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] reset_value,
                                  input logic [31:0] mask, input reg_kind_e kind,
                                  input string name);
    reg_desc_t desc;
    desc.addr = addr;
    desc.reset_value = reset_value;
    desc.mask = mask;
    desc.kind = kind;
    desc.name = name;
    regs.push_back(desc);
  endfunction

  function automatic logic [REG_ADDR_W-1:0] port_reg(input int port,
                                                     input logic [REG_ADDR_W-1:0] offset);
    return REG_ADDR_W'(16'h1000 + port * 16'h40) + offset;
  endfunction

  function automatic logic [REG_ADDR_W-1:0] counter_reg(input int port, input int counter,
                                                        input bit high);
    return REG_ADDR_W'(16'h4000 + port * 16'h100 + counter * 8 + (high ? 4 : 0));
  endfunction

  function automatic void build_register_model();
    add_reg(16'h0000, 32'h5447_0100, 32'h0, KIND_RO, "VERSION");
    add_reg(16'h0004, 32'h0, 32'hFF, KIND_RW, "DEVICE_ID");
    add_reg(16'h0008, 32'h25, 32'hFF, KIND_RW, "FORWARD_CTRL");
    add_reg(16'h000C, 32'd32, 32'h7F, KIND_RW, "CPU_PAGE_LIMIT");
    add_reg(16'h0010, 32'd1_475_000, 32'hFFFF_FFFF, KIND_RW, "AGING_PERIOD");
    add_reg(16'h0014, 32'h1, 32'h0, KIND_RO, "STATUS");
    add_reg(16'h0018, 32'h0, 32'h0, KIND_WO, "COMMIT");
    add_reg(16'h001C, 32'd3, 32'h3FF, KIND_RW, "CUT_WORDS");
    add_reg(16'h0020, 32'h0, 32'h0, KIND_RO, "SA_DROPS");
    add_reg(16'h0024, 32'h0, 32'h0, KIND_RO, "LEARN_DROPS");
    add_reg(16'h0028, 32'h0, 32'h0, KIND_RO, "EVENT_DROPS");
    add_reg(16'h002C, 32'h0, 32'h0, KIND_RO, "INJECT_DROPS");
    add_reg(16'h0100, 32'h0, 32'h0, KIND_WO, "TB_CTRL");
    add_reg(16'h0104, 32'h0, 32'hFFFF_FFFF, KIND_TB_STEP, "TB_SEC_LO");
    add_reg(16'h0108, 32'h0, 32'hFFFF, KIND_TB_STEP, "TB_SEC_HI");
    add_reg(16'h010C, 32'h0, 32'hFFFF_FFFF, KIND_TB_STEP, "TB_NS");
    add_reg(16'h0110, 32'h0, 32'hFFFF_FFFF, KIND_TB_STEP, "TB_FRAC");
    add_reg(16'h0114, 32'h0, 32'hFFFF_FFFF, KIND_RW, "TB_ADJUST_NS");
    add_reg(16'h0118, 32'd3, 32'hFF, KIND_RW, "TB_INCR_NS");
    add_reg(16'h011C, 32'h1A60_31A6, 32'hFFFF_FFFF, KIND_RW, "TB_INCR_FRAC");
    add_reg(16'h0120, 32'h0, 32'hFFFF_0001, KIND_PPS_CTRL, "TB_PPS_CTRL");
    add_reg(16'h0124, 32'h0, 32'h0, KIND_RO, "TB_PPS_SEC_LO");
    add_reg(16'h0128, 32'h0, 32'h0, KIND_RO, "TB_PPS_SEC_HI");
    add_reg(16'h012C, 32'h0, 32'h0, KIND_RO, "TB_PPS_NS");
    add_reg(16'h0130, 32'h0, 32'h0, KIND_RO, "TB_PPS_FRAC");
    add_reg(16'h0200, 32'h0, 32'h0, KIND_WO, "TBL_CMD");
    add_reg(16'h0204, 32'h0, 32'h0, KIND_RO, "TBL_STATUS");
    add_reg(16'h0208, 32'h0, 32'hFFF, KIND_RW, "TBL_VID");
    add_reg(16'h020C, 32'h0, 32'hFFFF_FFFF, KIND_RW, "TBL_KEY_LO");
    add_reg(16'h0210, 32'h0, 32'hFFFF, KIND_RW, "TBL_KEY_HI");
    add_reg(16'h0214, 32'h0, 32'hFFFF_FFFF, KIND_RW, "TBL_MAP_LO");
    add_reg(16'h0218, 32'h0, 32'h1, KIND_RW, "TBL_MAP_HI");
    add_reg(16'h021C, 32'h0, 32'hFFFF_FFFF, KIND_RW, "TBL_UNTAG_LO");
    add_reg(16'h0220, 32'h0, 32'h1, KIND_RW, "TBL_UNTAG_HI");
    add_reg(16'h0224, 32'h0, 32'h3F, KIND_RW, "TBL_PORT");
    add_reg(16'h0228, 32'h0, 32'h3FFF, KIND_RW, "TBL_INDEX");
    for (int port = 0; port < NUM_XPORTS; port++) begin
      add_reg(port_reg(port, 16'h00), 32'h1, 32'h3, KIND_PORT_CTRL, $sformatf("PORT_CTRL[%0d]", port
              ));
      add_reg(port_reg(port, 16'h04), 32'h23, 32'h3F, KIND_RW, $sformatf("PORT_CFG[%0d]", port));
      add_reg(port_reg(port, 16'h08), 32'd1518, 32'h3FFF, KIND_MTU, $sformatf("PORT_MTU[%0d]", port
              ));
      add_reg(port_reg(port, 16'h0C), 32'h0, 32'hFFFF_FFFF, KIND_RW, $sformatf(
              "PORT_RX_COMP[%0d]", port));
      add_reg(port_reg(port, 16'h10), 32'h0, 32'hFFFF_FFFF, KIND_RW, $sformatf(
              "PORT_TX_COMP[%0d]", port));
      add_reg(port_reg(port, 16'h14), 32'h1, 32'hFFF, KIND_RW, $sformatf("PORT_VID[%0d]", port));
      add_reg(port_reg(port, 16'h18), 32'h0, 32'h0, KIND_RO, $sformatf("PORT_STATUS[%0d]", port));
    end
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strb[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] clamp_mtu(input logic [31:0] value);
    if (value[13:0] < 64) return 32'd64;
    if (value[13:0] > 9216) return 32'd9216;
    return {18'd0, value[13:0]};
  endfunction

  // Statistics model
  longint unsigned model_count[NUM_XPORTS][NUM_COUNTERS];
  // The same count two cycles late, matching the event register
  longint unsigned model_seen[NUM_XPORTS][NUM_COUNTERS];
  int unsigned model_sa_drops;
  int unsigned model_learn_drops;
  int unsigned model_event_drops;
  int unsigned model_inject_drops;
  bit traffic_on;
  bit wide_traffic_on;

  function automatic int size_bin(input int unsigned len);
    if (len == 64) return CNT_RX_64;
    if (len >= 65 && len <= 127) return CNT_RX_65_127;
    if (len >= 128 && len <= 255) return CNT_RX_128_255;
    if (len >= 256 && len <= 511) return CNT_RX_256_511;
    if (len >= 512 && len <= 1023) return CNT_RX_512_1023;
    if (len >= 1024 && len <= 1518) return CNT_RX_1024_1518;
    if (len >= 1519) return CNT_RX_1519_MAX;
    return -1;
  endfunction

  task automatic apply_events();
    for (int port = 0; port < NUM_XPORTS; port++) begin
      if (port < NUM_PORTS && rx_stat_evt[port].valid) begin
        int bin;
        model_count[port][CNT_RX_FRAMES] += 1;
        model_count[port][CNT_RX_BYTES] += rx_stat_evt[port].len;
        bin = size_bin(rx_stat_evt[port].len);
        if (bin >= 0) model_count[port][bin] += 1;
        if (rx_stat_evt[port].fcs_err) model_count[port][CNT_DROP_FCS] += 1;
        if (rx_stat_evt[port].runt) model_count[port][CNT_DROP_RUNT] += 1;
        if (rx_stat_evt[port].oversize) model_count[port][CNT_DROP_OVERSIZE] += 1;
        if (rx_stat_evt[port].code_err) model_count[port][CNT_DROP_CODE] += 1;
      end
      if (ibm_stats_event[port].drop_vlan) model_count[port][CNT_DROP_VLAN] += 1;
      if (ibm_stats_event[port].drop_admission) model_count[port][CNT_DROP_ADMISSION] += 1;
      if (ibm_stats_event[port].drop_cpu_limit) model_count[port][CNT_DROP_CPU_LIMIT] += 1;
      if (ibm_stats_event[port].drop_disabled) model_count[port][CNT_DROP_DISABLED] += 1;
      model_count[port][CNT_DECISION_STOMP] += int'(ibm_stats_event[port].decision_stomp);
      model_count[port][CNT_SPEED_HOLD] += int'(ibm_stats_event[port].speed_hold);
      if (tx_stat_evt[port].valid) begin
        model_count[port][CNT_TX_FRAMES] += 1;
        model_count[port][CNT_TX_BYTES] += tx_stat_evt[port].len;
        if (tx_stat_evt[port].cut) model_count[port][CNT_TX_CUT] += 1;
        else model_count[port][CNT_TX_STORED] += 1;
        if (tx_stat_evt[port].stomped) model_count[port][CNT_TX_STOMPED] += 1;
      end
      model_count[port][CNT_DROP_STOPPED] += tx_stat_evt[port].discarded;
    end
    if (global_stat_evt.sa_lookup_drop) model_sa_drops++;
    if (global_stat_evt.learn_drop) model_learn_drops++;
    if (global_stat_evt.event_drop) model_event_drops++;
    if (global_stat_evt.inject_drop) model_inject_drops++;
  endtask

  // Event driver: sampled at each edge, so the model counts what the DUT sees
  longint unsigned model_delay1[NUM_XPORTS][NUM_COUNTERS];
  always @(posedge clk) begin
    if (unit_rst_n) begin
      apply_events();
    end else begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
          model_count[port][counter] = 0;
        end
      end
      model_sa_drops = 0;
      model_learn_drops = 0;
      model_event_drops = 0;
      model_inject_drops = 0;
      model_inject_drops = 0;
    end
    model_seen   <= model_delay1;
    model_delay1 <= model_count;
  end

  task automatic clear_events();
    for (int port = 0; port < NUM_XPORTS; port++) begin
      if (port < NUM_PORTS) rx_stat_evt[port] = '0;
      ibm_stats_event[port] = '0;
      tx_stat_evt[port] = '0;
    end
    global_stat_evt = '0;
  endtask

  initial begin : event_driver
    forever begin
      next_cycle();
      clear_events();
      if (traffic_on) begin
        for (int port = 0; port < NUM_XPORTS; port++) begin
          if (port < NUM_PORTS) begin
            rx_stat_evt[port].valid = 1'b1;
            rx_stat_evt[port].len =
                LEN_W'((rnd() % 4 == 0) ? rnd_range(0, 16383) : rnd_range(40, 1600));
            rx_stat_evt[port].fcs_err = rnd() % 4 != 0;
            rx_stat_evt[port].runt = rnd() % 4 != 0;
            rx_stat_evt[port].oversize = rnd() % 4 != 0;
            rx_stat_evt[port].code_err = rnd() % 4 != 0;
          end
          ibm_stats_event[port] = $bits(tg_ibm_evt_t)'(rnd() | rnd());
          tx_stat_evt[port].valid = 1'b1;
          tx_stat_evt[port].len = LEN_W'(rnd());
          tx_stat_evt[port].cut = rnd() % 2 == 0;
          tx_stat_evt[port].stomped = rnd() % 3 == 0;
          // Mostly single discards, now and then a whole egress FIFO
          tx_stat_evt[port].discarded = DISCARD_W'((rnd() % 64 == 0) ? rnd_range(2, 200) :
                                                   rnd() % 2);
        end
        global_stat_evt = 4'(rnd());
      end else if (wide_traffic_on) begin
        // Every counter of port 0 and the CPU port moves in every cycle
        rx_stat_evt[0] = '{
            valid: 1'b1,
            len: LEN_W'(16383),
            fcs_err: 1'b1,
            runt: 1'b1,
            oversize: 1'b1,
            code_err: 1'b1
        };
        ibm_stats_event[0] = '1;
        ibm_stats_event[CPU_PORT] = '1;
        tx_stat_evt[0] = '{
            valid: 1'b1,
            len: LEN_W'(16383),
            cut: 1'b1,
            stomped: 1'b1,
            discarded: DISCARD_W'(1)
        };
        tx_stat_evt[CPU_PORT] = '{
            valid: 1'b1,
            len: LEN_W'(16383),
            cut: 1'b0,
            stomped: 1'b1,
            discarded: DISCARD_W'(1)
        };
      end
    end
  end

  // Read one counter as LO then HI
  task automatic read_counter(input int port, input int counter, output longint unsigned value,
                              output bit ok);
    logic [31:0] low;
    logic [31:0] high;
    logic [ 1:0] resp_low;
    logic [ 1:0] resp_high;
    reg_read(counter_reg(port, counter, 1'b0), low, resp_low);
    reg_read(counter_reg(port, counter, 1'b1), high, resp_high);
    value = {high, low};
    ok = resp_low == OKAY && resp_high == OKAY;
  endtask

  // Table model
  tg_tbl_cmd_t seen_cmd;
  int unsigned cmd_pulses;
  always @(posedge clk) begin
    if (unit_rst_n && ctrl_lookup_cmd.valid) begin
      seen_cmd   <= ctrl_lookup_cmd;
      cmd_pulses <= cmd_pulses + 1;
    end
  end

  // Table argument registers, TBL_VID to TBL_INDEX
  localparam int unsigned TBL_ARGS = 9;
  localparam int ARG_VID = 0;
  localparam int ARG_KEY_LO = 1;
  localparam int ARG_KEY_HI = 2;
  localparam int ARG_MAP_LO = 3;
  localparam int ARG_MAP_HI = 4;
  localparam int ARG_UNTAG_LO = 5;
  localparam int ARG_UNTAG_HI = 6;
  localparam int ARG_PORT = 7;
  localparam int ARG_INDEX = 8;
  localparam logic [REG_ADDR_W-1:0] TBL_ARG_ADDR[TBL_ARGS] = '{
      REG_TBL_VID,
      REG_TBL_KEY_LO,
      REG_TBL_KEY_HI,
      REG_TBL_MAP_LO,
      REG_TBL_MAP_HI,
      REG_TBL_UNTAG_LO,
      REG_TBL_UNTAG_HI,
      REG_TBL_PORT,
      REG_TBL_INDEX
  };
  localparam logic [31:0] TBL_ARG_MASK[TBL_ARGS] = '{
      32'hFFF,
      32'hFFFF_FFFF,
      32'hFFFF,
      32'hFFFF_FFFF,
      32'h1,
      32'hFFFF_FFFF,
      32'h1,
      32'h3F,
      32'h3FFF
  };

  logic [31:0] model_args[TBL_ARGS];

  // Status a command can end with, by the interface's table of operations
  function automatic tg_tbl_status_e draw_status(input logic [3:0] op, input logic [1:0] table_sel);
    bit entry_table;
    entry_table = (table_sel == TBL_UC) || (table_sel == TBL_MC);
    if (rnd() % 8 == 0) return TBL_BAD_ARG;
    unique case (op)
      4'(TBL_OP_NOP): return TBL_OK;
      4'(TBL_OP_INSERT): begin
        if (!entry_table) return TBL_BAD_ARG;
        unique case (rnd() % 3)
          0: return TBL_OK;
          1: return TBL_EXISTS;
          default: return TBL_FULL;
        endcase
      end
      4'(TBL_OP_DELETE), 4'(TBL_OP_LOOKUP): begin
        if (!entry_table) return TBL_BAD_ARG;
        return (rnd() % 2 == 0) ? TBL_OK : TBL_NOT_FOUND;
      end
      4'(TBL_OP_READ_INDEX): begin
        if (!entry_table) return TBL_BAD_ARG;
        return (rnd() % 2 == 0) ? TBL_OK : TBL_EMPTY;
      end
      4'(TBL_OP_VLAN_WRITE), 4'(TBL_OP_VLAN_READ): begin
        return (table_sel == TBL_VLAN) ? TBL_OK : TBL_BAD_ARG;
      end
      4'(TBL_OP_FLUSH_DYNAMIC): return entry_table ? TBL_OK : TBL_BAD_ARG;
      default: return TBL_BAD_ARG;
    endcase
  endfunction

  // A response with its status drawn and every other field random, so that a field the
  // command does not return would show if it were taken
  function automatic tg_tbl_rsp_t draw_response(input logic [3:0] op, input logic [1:0] table_sel);
    tg_tbl_rsp_t rsp;
    rsp = '0;
    rsp.done = 1'b1;
    rsp.status = draw_status(op, table_sel);
    rsp.valid_entry = 1'(rnd());
    rsp.vid = 12'(rnd());
    rsp.key = {16'(rnd()), rnd()};
    rsp.map = NUM_XPORTS'({1'(rnd()), rnd()});
    rsp.untag_map = NUM_XPORTS'({1'(rnd()), rnd()});
    rsp.port = PORT_W'(rnd());
    rsp.is_static = 1'(rnd());
    rsp.hit = 1'(rnd());
    rsp.index = 14'(rnd());
    return rsp;
  endfunction

  // Registers that take the result: TBL_INDEX after an insert that ends OK or EXISTS and
  // after a lookup that ends OK, the entry's fields after a lookup or a read that ends OK
  function automatic void model_result(input logic [3:0] op, input logic [1:0] table_sel,
                                       input tg_tbl_rsp_t rsp);
    bit ok;
    bit entry;
    ok = rsp.status == TBL_OK;
    entry = ok && (op == 4'(TBL_OP_LOOKUP) || op == 4'(TBL_OP_READ_INDEX));
    if (entry && table_sel == TBL_UC) begin
      model_args[ARG_VID] = 32'(rsp.vid);
      model_args[ARG_KEY_LO] = rsp.key[31:0];
      model_args[ARG_KEY_HI] = 32'(rsp.key[47:32]);
      model_args[ARG_PORT] = 32'(rsp.port) & TBL_ARG_MASK[ARG_PORT];
    end
    if (entry && table_sel == TBL_MC) begin
      model_args[ARG_VID] = 32'(rsp.vid);
      model_args[ARG_KEY_LO] = rsp.key[31:0];
      model_args[ARG_MAP_LO] = 32'(33'(rsp.map));
      model_args[ARG_MAP_HI] = 32'(33'(rsp.map) >> 32);
    end
    if (ok && op == 4'(TBL_OP_VLAN_READ) && table_sel == TBL_VLAN) begin
      model_args[ARG_MAP_LO]   = 32'(33'(rsp.map));
      model_args[ARG_MAP_HI]   = 32'(33'(rsp.map) >> 32);
      model_args[ARG_UNTAG_LO] = 32'(33'(rsp.untag_map));
      model_args[ARG_UNTAG_HI] = 32'(33'(rsp.untag_map) >> 32);
    end
    if ((op == 4'(TBL_OP_INSERT) && (ok || rsp.status == TBL_EXISTS)) ||
        (op == 4'(TBL_OP_LOOKUP) && ok)) begin
      model_args[ARG_INDEX] = 32'(rsp.index);
    end
  endfunction

  task automatic write_args();
    for (int arg = 0; arg < TBL_ARGS; arg++) begin
      model_args[arg] = rnd() & TBL_ARG_MASK[arg];
      write_ok(TBL_ARG_ADDR[arg], model_args[arg]);
    end
  endtask

  task automatic check_args(input string what);
    for (int arg = 0; arg < TBL_ARGS; arg++) begin
      read_expect(TBL_ARG_ADDR[arg], model_args[arg], $sformatf("%s, register %0d", what, arg));
    end
  endtask

  // Time-base pulse monitor
  int unsigned step_pulses;
  int unsigned adjust_pulses;
  tg_tb_ctl_t  seen_tb_ctl;
  always @(posedge clk) begin
    if (unit_rst_n && tb_ctl.step) begin
      step_pulses <= step_pulses + 1;
      seen_tb_ctl <= tb_ctl;
    end
    if (unit_rst_n && tb_ctl.adjust) begin
      adjust_pulses <= adjust_pulses + 1;
      seen_tb_ctl   <= tb_ctl;
    end
  end

  // Cycles of the last write handshakes and of the time-base controls. The
  // specification times every time-base effect from the later handshake.
  longint unsigned aw_done_cycle;
  longint unsigned w_done_cycle;
  longint unsigned step_cycle;
  longint unsigned adjust_cycle;
  longint unsigned incr_cycle;
  longint unsigned pps_en_cycle;
  logic [7:0] incr_ns_seen;
  logic pps_en_seen;
  always @(posedge clk) begin
    if (unit_rst_n) begin
      if (awvalid && awready) aw_done_cycle <= cycle_count;
      if (wvalid && wready) w_done_cycle <= cycle_count;
      if (tb_ctl.step) step_cycle <= cycle_count;
      if (tb_ctl.adjust) adjust_cycle <= cycle_count;
      if (tb_ctl.incr_ns != incr_ns_seen) incr_cycle <= cycle_count;
      if (tb_ctl.pps_out_en != pps_en_seen) pps_en_cycle <= cycle_count;
      incr_ns_seen <= tb_ctl.incr_ns;
      pps_en_seen  <= tb_ctl.pps_out_en;
    end
  end

  function automatic longint unsigned write_cycle();
    return (aw_done_cycle > w_done_cycle) ? aw_done_cycle : w_done_cycle;
  endfunction

  task automatic idle_bus();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    araddr  = '0;
    wdata   = '0;
    wstrb   = '0;
  endtask

  // Tests
  task automatic test_first_cycle();
    logic [31:0] data;
    logic [1:0] resp;
    bit taken_in_reset;
    bit got_write;
    bit got_read;
    rst_n = 1'b0;
    awvalid = 1'b1;
    awaddr = REG_DEVICE_ID;
    wvalid = 1'b1;
    wdata = 32'h0000_00A5;
    wstrb = 4'hF;
    arvalid = 1'b1;
    araddr = REG_VERSION;
    taken_in_reset = 1'b0;
    repeat (5) begin
      next_cycle();
      #1;
      if (awready || wready || arready) taken_in_reset = 1'b1;
    end
    check(!taken_in_reset, "a bus channel was ready while in reset");
    // Leave reset at an edge with every request already present
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    #1;
    check(awready && wready && arready, "requests not taken in the first cycle after reset");
    next_cycle();
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b1;
    rready = 1'b1;
    got_write = 1'b0;
    got_read = 1'b0;
    repeat (10) begin
      #1;
      if (bvalid && !got_write) begin
        got_write = 1'b1;
        check(bresp == OKAY, "first-cycle write response");
      end
      if (rvalid && !got_read) begin
        got_read = 1'b1;
        check(rresp == OKAY && rdata == VERSION_ID, "first-cycle read of VERSION");
      end
      next_cycle();
    end
    check(got_write && got_read, "first-cycle requests not answered");
    next_cycle();
    idle_bus();
    reg_read(REG_DEVICE_ID, data, resp);
    check(resp == OKAY && data == 32'hA5, "first-cycle write of DEVICE_ID landed");
  endtask

  task automatic apply_reset();
    idle_bus();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) next_cycle();
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    next_cycle();
  endtask

  task automatic test_reset_values();
    foreach (regs[index]) begin
      logic [31:0] expected;
      expected = (regs[index].kind == KIND_WO) ? 32'h0 : regs[index].reset_value;
      read_expect(regs[index].addr, expected, {"reset value of ", regs[index].name});
    end
    for (int port = 0; port < NUM_XPORTS; port++) begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        longint unsigned value;
        bit ok;
        read_counter(port, counter, value, ok);
        check(ok && value == 0, $sformatf(
              "counter %0d of port %0d not zero after reset", counter, port));
      end
    end
    for (int port = 0; port < NUM_XPORTS; port++) begin
      check(port_ctl[port].enable && !port_ctl[port].soft_reset, "port control reset value");
      check(
          port_cfg[port].speed == SPEED_25G && port_cfg[port].cut_through &&
            port_cfg[port].mtu == 14'd1518 && port_cfg[port].trailer == TRAILER_OFF &&
            !port_cfg[port].ptp_corr && port_cfg[port].learn_en &&
            port_cfg[port].port_vid == 12'd1 && port_cfg[port].rx_comp == 0 &&
            port_cfg[port].tx_comp == 0,
          "committed port settings reset value");
    end
    check(
        global_cfg.uc_miss_flood && !global_cfg.uc_miss_cpu && global_cfg.mc_miss_flood &&
          !global_cfg.mc_miss_cpu && !global_cfg.bcast_cpu && global_cfg.igmp_trap &&
          global_cfg.ptp_mode == PTP_FORWARD && global_cfg.device_id == 0 &&
          global_cfg.cut_words == 3 && global_cfg.aging_period == 1_475_000 &&
          32'(global_cfg.cpu_page_limit) == ((32 > (1 << PAGE_CNT_W) - 1) ?
          (1 << PAGE_CNT_W) - 1 : 32),
        "global settings reset value");
    check(
        tb_ctl.incr_ns == 8'd3 && tb_ctl.incr_frac == 32'h1A60_31A6 && !tb_ctl.pps_out_en &&
          tb_ctl.pps_out_cycles == 0 && !tb_ctl.step && !tb_ctl.adjust,
        "time-base controls reset value");
  endtask

  task automatic test_access_types();
    foreach (regs[index]) begin
      logic [31:0] value;
      logic [ 3:0] strb;
      logic [31:0] prior;
      logic [31:0] expected;
      logic [ 1:0] resp;
      logic [31:0] data;
      // Leave port enable and soft reset alone here
      if (regs[index].kind == KIND_PORT_CTRL) continue;
      if (regs[index].addr == REG_TB_CTRL || regs[index].addr == REG_TBL_CMD ||
          regs[index].addr == REG_COMMIT)
        continue;
      reg_read(regs[index].addr, prior, resp);
      for (int round = 0; round < 3; round++) begin
        value = rnd();
        strb  = (round == 0) ? 4'hF : 4'(rnd());
        reg_write(regs[index].addr, value, strb, resp);
        check(resp == OKAY, {"write response of ", regs[index].name});
        case (regs[index].kind)
          KIND_RW: expected = merge(prior, value, strb) & regs[index].mask;
          KIND_MTU: expected = clamp_mtu(merge(prior, value, strb));
          KIND_PPS_CTRL: expected = merge(prior, value, strb) & 32'hFFFF_0001;
          default: expected = prior;
        endcase
        // The step registers keep the written value on the write side only
        if (regs[index].kind == KIND_TB_STEP) expected = 32'h0;
        reg_read(regs[index].addr, data, resp);
        check(resp == OKAY && data == expected, $sformatf(
              "%s: wrote 0x%08h strobe %h over 0x%08h, read 0x%08h, expected 0x%08h",
              regs[index].name,
              value,
              strb,
              prior,
              data,
              expected
              ));
        prior = data;
      end
    end
    // Write-only registers read as zero
    read_expect(REG_COMMIT, 32'h0, "COMMIT reads as zero");
    read_expect(REG_TB_CTRL, 32'h0, "TB_CTRL reads as zero");
    read_expect(REG_TBL_CMD, 32'h0, "TBL_CMD reads as zero");
  endtask

  task automatic test_unmapped();
    logic [REG_ADDR_W-1:0] holes[$];
    holes.push_back(16'h0030);
    holes.push_back(16'h0006);
    holes.push_back(16'h00FC);
    holes.push_back(16'h0134);
    holes.push_back(16'h022C);
    holes.push_back(16'h0800);
    holes.push_back(port_reg(0, 16'h1C));
    holes.push_back(port_reg(3, 16'h3C));
    holes.push_back(port_reg(NUM_XPORTS, 16'h00));
    holes.push_back(counter_reg(0, NUM_COUNTERS, 1'b0));
    holes.push_back(counter_reg(2, 31, 1'b1));
    holes.push_back(counter_reg(NUM_XPORTS, 0, 1'b0));
    holes.push_back(16'h8000);
    holes.push_back(16'hFFFC);
    foreach (holes[index]) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      reg_read(holes[index], data, resp);
      check(resp == SLVERR, $sformatf("read of unmapped 0x%04h answered %0d", holes[index], resp));
      reg_write(holes[index], rnd(), 4'hF, resp);
      check(resp == SLVERR, $sformatf("write of unmapped 0x%04h answered %0d", holes[index], resp));
    end
    // A counter write is mapped and changes nothing
    begin
      logic [1:0] resp;
      reg_write(counter_reg(1, 0, 1'b0), 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == OKAY, "write of a counter answered OKAY");
    end
  endtask

  task automatic test_shadow_commit();
    logic [31:0] cfg_value[NUM_XPORTS];
    logic [31:0] mtu_value[NUM_XPORTS];
    logic [31:0] rx_value[NUM_XPORTS];
    logic [31:0] tx_value[NUM_XPORTS];
    logic [31:0] vid_value[NUM_XPORTS];
    tg_port_cfg_t prior[NUM_XPORTS];
    bit held;
    bit taken;
    foreach (prior[port]) prior[port] = port_cfg[port];
    for (int port = 0; port < NUM_XPORTS; port++) begin
      cfg_value[port] = rnd() & 32'h3F;
      if (cfg_value[port][3:2] == 2'd3) cfg_value[port][3:2] = 2'd1;
      mtu_value[port] = rnd_range(64, 9216);
      rx_value[port]  = rnd();
      tx_value[port]  = rnd();
      vid_value[port] = rnd() & 32'hFFF;
      write_ok(port_reg(port, REG_PORT_CFG), cfg_value[port]);
      write_ok(port_reg(port, REG_PORT_MTU), mtu_value[port]);
      write_ok(port_reg(port, REG_PORT_RX_COMP), rx_value[port]);
      write_ok(port_reg(port, REG_PORT_TX_COMP), tx_value[port]);
      write_ok(port_reg(port, REG_PORT_VID), vid_value[port]);
    end
    held = 1'b1;
    foreach (prior[port]) if (port_cfg[port] != prior[port]) held = 1'b0;
    check(held, "committed settings changed before COMMIT");
    write_ok(REG_COMMIT, 32'h0);
    held = 1'b1;
    foreach (prior[port]) if (port_cfg[port] != prior[port]) held = 1'b0;
    check(held, "COMMIT with bit 0 clear changed the committed settings");
    write_ok(REG_COMMIT, 32'h1);
    taken = 1'b1;
    for (int port = 0; port < NUM_XPORTS; port++) begin
      if (port_cfg[port].speed != tg_speed_e'(cfg_value[port][0]) ||
          port_cfg[port].cut_through != cfg_value[port][1] ||
          port_cfg[port].trailer != tg_trailer_e'(cfg_value[port][3:2]) ||
          port_cfg[port].ptp_corr != cfg_value[port][4] ||
          port_cfg[port].learn_en != cfg_value[port][5] ||
          32'(port_cfg[port].mtu) != mtu_value[port] || port_cfg[port].rx_comp != rx_value[port] ||
          port_cfg[port].tx_comp != tx_value[port] ||
          32'(port_cfg[port].port_vid) != vid_value[port]) begin
        taken = 1'b0;
      end
    end
    check(taken, "COMMIT did not make every port's shadow set active");
    // A shadow write after the commit stays in the shadow
    write_ok(port_reg(1, REG_PORT_VID), 32'hABC);
    check(32'(port_cfg[1].port_vid) == vid_value[1], "shadow write leaked before a commit");
    read_expect(port_reg(1, REG_PORT_VID), 32'hABC, "shadow VID read back");
  endtask

  task automatic read_busy(input int port, output bit busy);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(port_reg(port, REG_PORT_STATUS), data, resp);
    busy = data[0];
  endtask

  task automatic test_soft_reset();
    bit busy;
    int port;
    int other;
    port  = rnd_range(0, NUM_XPORTS - 1);
    other = (port + 1) % NUM_XPORTS;
    // Soft reset acts at once and does not wait for a commit
    write_ok(port_reg(port, REG_PORT_CTRL), 32'h3);
    read_expect(port_reg(port, REG_PORT_CTRL), 32'h3, "PORT_CTRL read back");
    check(port_ctl[port].soft_reset && port_ctl[port].enable, "soft reset did not act at once");
    for (int index = 0; index < NUM_XPORTS; index++) begin
      if (index != port) check(!port_ctl[index].soft_reset, "soft reset reached another port");
    end
    read_busy(port, busy);
    check(busy, "busy clear while in soft reset");
    read_busy(other, busy);
    check(!busy, "busy set on a port that runs and has nothing left");

    // Busy follows the buffers' count of copies left from before the stop
    port_busy_map[port] = 1'b1;
    repeat (100) next_cycle();
    write_ok(port_reg(port, REG_PORT_CTRL), 32'h1);
    check(!port_ctl[port].soft_reset, "soft reset release did not act at once");
    read_busy(port, busy);
    check(busy, "busy clear after the release with copies left");
    repeat (500) next_cycle();
    read_busy(port, busy);
    check(busy, "busy clear while copies are left");
    port_busy_map[port] = 1'b0;
    next_cycle();
    read_busy(port, busy);
    check(!busy, "busy set with no copies left");
    port_busy_map[other] = 1'b1;
    read_busy(other, busy);
    check(busy, "busy clear on a port with copies left");
    port_busy_map[other] = 1'b0;

    // A disable sets busy at once, and a restart with nothing left clears it
    write_ok(port_reg(port, REG_PORT_CTRL), 32'h0);
    check(!port_ctl[port].enable, "disable did not act at once");
    read_busy(port, busy);
    check(busy, "busy clear while disabled");
    repeat (50) next_cycle();
    write_ok(port_reg(port, REG_PORT_CTRL), 32'h1);
    read_busy(port, busy);
    check(!busy, "busy set after a restart with nothing left");
  endtask

  task automatic test_table_commands();
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int round = 0; round < 200; round++) begin
      logic [3:0] op;
      logic [1:0] table_sel;
      logic is_static;
      int unsigned pulses_before;
      tg_tbl_rsp_t rsp;
      op = 4'(rnd_range(1, 7));
      table_sel = 2'(rnd_range(0, 2));
      is_static = 1'(rnd());
      write_args();
      pulses_before = cmd_pulses;
      write_ok(REG_TBL_CMD, {23'd0, is_static, 2'd0, table_sel, op});
      next_cycle();
      check(cmd_pulses == pulses_before + 1, "table command did not pulse once");
      check(
          seen_cmd.op == tg_tbl_op_e'(op) && seen_cmd.table_sel == tg_tbl_sel_e'(table_sel) &&
            seen_cmd.is_static == is_static && 32'(seen_cmd.vid) == model_args[ARG_VID] &&
            seen_cmd.key == {model_args[ARG_KEY_HI][15:0], model_args[ARG_KEY_LO]} &&
            33'(seen_cmd.map) == 33'({model_args[ARG_MAP_HI][0], model_args[ARG_MAP_LO]}) &&
            33'(seen_cmd.untag_map) ==
              33'({model_args[ARG_UNTAG_HI][0], model_args[ARG_UNTAG_LO]}) &&
            32'(seen_cmd.port) == model_args[ARG_PORT] % (1 << PORT_W) &&
            32'(seen_cmd.index) == model_args[ARG_INDEX],
          "table command fields");
      reg_read(REG_TBL_STATUS, data, resp);
      check(data[0] == 1'b1 && data[1] == 1'b0, "table status while the command is in flight");
      reg_read(REG_STATUS, data, resp);
      check(data[1] == 1'b1, "STATUS busy while a table command is in flight");
      // A second command while busy is ignored
      write_ok(REG_TBL_CMD, 32'h3);
      next_cycle();
      check(cmd_pulses == pulses_before + 1, "table command taken while busy");
      // Response
      rsp = draw_response(op, table_sel);
      repeat (rnd_range(0, 20)) next_cycle();
      lookup_ctrl_rsp = rsp;
      next_cycle();
      lookup_ctrl_rsp = '0;
      model_result(op, table_sel, rsp);
      reg_read(REG_TBL_STATUS, data, resp);
      check(data == {21'd0, rsp.is_static, rsp.hit, rsp.valid_entry, 3'd0, rsp.status, 1'b1, 1'b0},
            $sformatf("table status after the response: 0x%08h", data));
      check_args($sformatf("after op %0d on table %0d ending %0d", op, table_sel, rsp.status));
    end
    // Busy from the lookup side blocks a command
    begin
      int unsigned pulses_before;
      lookup_ctrl_busy = 1'b1;
      pulses_before = cmd_pulses;
      write_ok(REG_TBL_CMD, 32'h3);
      next_cycle();
      check(cmd_pulses == pulses_before, "table command taken while the lookup side was busy");
      reg_read(REG_TBL_STATUS, data, resp);
      check(data[0], "table status not busy while the lookup side is busy");
      lookup_ctrl_busy = 1'b0;
    end
  endtask

  // An argument register written while a command runs, in the cycle it completes, or after
  // it, for every operation, table and register. Only the registers that the command returns
  // take its result, and every other one keeps the write.
  task automatic test_table_busy_writes();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned same_cycle;
    same_cycle = 0;
    for (int timing = 0; timing < 3; timing++) begin
      for (int arg = 0; arg < TBL_ARGS; arg++) begin
        for (int table_sel = 0; table_sel < 3; table_sel++) begin
          for (int op = 0; op < 8; op++) begin
            tg_tbl_rsp_t rsp;
            logic [31:0] value;
            int unsigned pulses_before;
            write_args();
            pulses_before = cmd_pulses;
            write_ok(REG_TBL_CMD, {26'd0, 2'(table_sel), 4'(op)});
            next_cycle();
            check(cmd_pulses == pulses_before + 1, "table command did not pulse once");
            rsp   = draw_response(4'(op), 2'(table_sel));
            value = rnd();
            unique case (timing)
              0: begin
                write_ok(TBL_ARG_ADDR[arg], value);
                model_args[arg] = value & TBL_ARG_MASK[arg];
                repeat (rnd_range(0, 3)) next_cycle();
                lookup_ctrl_rsp = rsp;
                next_cycle();
                lookup_ctrl_rsp = '0;
                model_result(4'(op), 2'(table_sel), rsp);
              end
              1: begin
                // The response is driven in the cycle that the write reaches the registers
                fork
                  reg_write(TBL_ARG_ADDR[arg], value, 4'hF, resp);
                  begin
                    while (!(dut.reg_write_valid && dut.reg_write_addr == TBL_ARG_ADDR[arg])) begin
                      next_cycle();
                    end
                    lookup_ctrl_rsp = rsp;
                    same_cycle++;
                    next_cycle();
                    lookup_ctrl_rsp = '0;
                  end
                join
                check(resp == OKAY, "argument write in the completion cycle answered an error");
                model_args[arg] = value & TBL_ARG_MASK[arg];
                model_result(4'(op), 2'(table_sel), rsp);
              end
              default: begin
                lookup_ctrl_rsp = rsp;
                next_cycle();
                lookup_ctrl_rsp = '0;
                model_result(4'(op), 2'(table_sel), rsp);
                write_ok(TBL_ARG_ADDR[arg], value);
                model_args[arg] = value & TBL_ARG_MASK[arg];
              end
            endcase
            reg_read(REG_TBL_STATUS, data, resp);
            check(data[1:0] == 2'b10 && data[4:2] == rsp.status, $sformatf(
                  "table status 0x%08h after op %0d on table %0d", data, op, table_sel));
            check_args($sformatf(
                       "op %0d on table %0d ending %0d, register %0d written at timing %0d",
                       op,
                       table_sel,
                       rsp.status,
                       arg,
                       timing
                       ));
          end
        end
      end
    end
    check(same_cycle == 8 * 3 * TBL_ARGS, $sformatf(
          "%0d writes met the completion cycle", same_cycle));
  endtask

  task automatic test_time_base();
    logic [47:0] sec;
    logic [31:0] ns;
    logic [31:0] adjust;
    int unsigned prior;
    sec = {16'(rnd()), rnd()};
    ns = rnd();
    adjust = rnd();
    write_ok(REG_TB_SEC_LO, sec[31:0]);
    write_ok(REG_TB_SEC_HI, 32'(sec[47:32]));
    write_ok(REG_TB_NS, ns);
    write_ok(REG_TB_ADJUST_NS, adjust);
    prior = step_pulses;
    write_ok(REG_TB_CTRL, 32'h2);
    next_cycle();
    check(step_pulses == prior + 1, "step did not pulse once");
    check(step_cycle == write_cycle() + 2, $sformatf(
          "step pulse %0d cycles after the write handshake, expected 2", step_cycle - write_cycle()
          ));
    check(seen_tb_ctl.step_sec == sec && seen_tb_ctl.step_ns == ns, "step value");
    prior = adjust_pulses;
    write_ok(REG_TB_CTRL, 32'h4);
    next_cycle();
    check(adjust_pulses == prior + 1, "adjust did not pulse once");
    check(adjust_cycle == write_cycle() + 2, "adjust pulse not 2 cycles after the handshake");
    check(seen_tb_ctl.adjust_ns == adjust, "adjust value");
    // Snapshot
    tb_stat.tod_sec  = {16'(rnd()), rnd()};
    tb_stat.tod_ns   = rnd();
    tb_stat.tod_frac = rnd();
    write_ok(REG_TB_CTRL, 32'h1);
    sec = tb_stat.tod_sec;
    ns = tb_stat.tod_ns;
    adjust = tb_stat.tod_frac;
    tb_stat.tod_sec = '0;
    tb_stat.tod_ns = '0;
    tb_stat.tod_frac = '0;
    read_expect(REG_TB_SEC_LO, sec[31:0], "snapshot seconds low");
    read_expect(REG_TB_SEC_HI, 32'(sec[47:32]), "snapshot seconds high");
    read_expect(REG_TB_NS, ns, "snapshot ns");
    read_expect(REG_TB_FRAC, adjust, "snapshot fraction");
    // 1PPS capture, valid bit and write-one-to-clear
    tb_stat.pps_sec = {16'(rnd()), rnd()};
    tb_stat.pps_ns = rnd();
    tb_stat.pps_frac = rnd();
    tb_stat.pps_captured = 1'b1;
    next_cycle();
    tb_stat.pps_captured = 1'b0;
    read_expect(REG_TB_PPS_SEC_LO, tb_stat.pps_sec[31:0], "1PPS seconds low");
    read_expect(REG_TB_PPS_SEC_HI, 32'(tb_stat.pps_sec[47:32]), "1PPS seconds high");
    read_expect(REG_TB_PPS_NS, tb_stat.pps_ns, "1PPS ns");
    read_expect(REG_TB_PPS_FRAC, tb_stat.pps_frac, "1PPS fraction");
    write_ok(REG_TB_PPS_CTRL, 32'h0000_0000);
    check(!tb_ctl.pps_out_en, "1PPS output still enabled after a write of 0");
    write_ok(REG_TB_PPS_CTRL, 32'h0005_0001);
    check(pps_en_cycle == write_cycle() + 2, "1PPS enable not in force 2 cycles after the write");
    read_expect(REG_TB_PPS_CTRL, 32'h0005_0003, "1PPS valid bit survives a write of 0");
    check(tb_ctl.pps_out_en && tb_ctl.pps_out_cycles == 16'd5, "1PPS output controls");
    write_ok(REG_TB_PPS_CTRL, 32'h0005_0003);
    read_expect(REG_TB_PPS_CTRL, 32'h0005_0001, "1PPS valid bit cleared by a write of 1");
    write_ok(REG_TB_INCR_NS, 32'h7);
    check(incr_cycle == write_cycle() + 2, "increment not in force 2 cycles after the write");
    write_ok(REG_TB_INCR_FRAC, 32'h1234_5678);
    check(tb_ctl.incr_ns == 8'd7 && tb_ctl.incr_frac == 32'h1234_5678, "increment controls");
  endtask

  task automatic test_counters();
    int unsigned reads_done;
    // Counters start at zero after the reset before this test
    traffic_on = 1'b1;
    reads_done = 0;
    repeat (TRAFFIC_CYCLES / 8) begin
      int port;
      int counter;
      longint unsigned lower[NUM_COUNTERS];
      longint unsigned upper;
      longint unsigned value;
      bit ok;
      port = rnd_range(0, NUM_XPORTS - 1);
      counter = rnd_range(0, NUM_COUNTERS - 1);
      lower[counter] = model_seen[port][counter];
      read_counter(port, counter, value, ok);
      upper = model_seen[port][counter];
      check(ok && value >= lower[counter] && value <= upper, $sformatf(
            "live read of counter %0d port %0d: %0d outside %0d..%0d",
            counter,
            port,
            value,
            lower[counter],
            upper
            ));
      reads_done++;
    end
    traffic_on = 1'b0;
    repeat (10) next_cycle();
    for (int port = 0; port < NUM_XPORTS; port++) begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        longint unsigned value;
        bit ok;
        read_counter(port, counter, value, ok);
        check(ok && value == model_count[port][counter], $sformatf(
              "counter %0d of port %0d: %0d, model %0d",
              counter,
              port,
              value,
              model_count[port][counter]
              ));
      end
    end
    read_expect(REG_SA_DROPS, model_sa_drops, "SA_DROPS");
    read_expect(REG_LEARN_DROPS, model_learn_drops, "LEARN_DROPS");
    read_expect(REG_EVENT_DROPS, model_event_drops, "EVENT_DROPS");
    read_expect(REG_INJECT_DROPS, model_inject_drops, "INJECT_DROPS");
    $display("ctrl: %0d live counter reads under traffic", reads_done);
  endtask

  // Block reset in the middle of event traffic and settings: everything
  // returns to its reset value and the register bus works in the first cycle
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    logic [1:0] resp;
    bit answered;
    write_ok(REG_CUT_WORDS, 32'h155);
    write_ok(port_reg(2, REG_PORT_VID), 32'h77);
    write_ok(REG_COMMIT, 32'h1);
    write_ok(port_reg(NUM_XPORTS - 1, REG_PORT_CTRL), 32'h2);
    traffic_on = 1'b1;
    repeat (rnd_range(500, 3000)) next_cycle();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) next_cycle();
    // Leave reset with a read already waiting, still under traffic
    araddr  = REG_CUT_WORDS;
    arvalid = 1'b1;
    rready  = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    #1;
    check(arready, "read not taken in the first cycle after a mid-traffic reset");
    next_cycle();
    arvalid  = 1'b0;
    answered = 1'b0;
    repeat (10) begin
      #1;
      if (rvalid && !answered) begin
        answered = 1'b1;
        check(rresp == OKAY && rdata == 32'd3, "first read after reset gave the reset value");
      end
      next_cycle();
    end
    check(answered, "first read after reset not answered");
    idle_bus();
    check(
        port_cfg[2].port_vid == 12'd1 && port_ctl[NUM_XPORTS-1].enable && !port_ctl[NUM_XPORTS-1].soft_reset,
        "port settings not back to reset values");
    repeat (rnd_range(500, 3000)) next_cycle();
    traffic_on = 1'b0;
    repeat (10) next_cycle();
    for (int port = 0; port < NUM_XPORTS; port++) begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        longint unsigned value;
        bit ok;
        read_counter(port, counter, value, ok);
        check(ok && value == model_count[port][counter], $sformatf(
              "after reset, counter %0d of port %0d: %0d, model %0d",
              counter,
              port,
              value,
              model_count[port][counter]
              ));
      end
    end
    read_expect(REG_SA_DROPS, model_sa_drops, "SA_DROPS after reset");
  endtask

  task automatic test_wide_counters();
    longint unsigned value;
    bit ok;
    wide_traffic_on = 1'b1;
    repeat (WIDE_CYCLES) next_cycle();
    wide_traffic_on = 1'b0;
    repeat (10) next_cycle();
    check(model_count[0][CNT_RX_BYTES] > 64'hFFFF_FFFF, "wide test did not pass 2^32 bytes");
    read_counter(0, CNT_RX_BYTES, value, ok);
    check(ok && value == model_count[0][CNT_RX_BYTES], $sformatf(
          "RX_BYTES past 2^32: %0d, model %0d", value, model_count[0][CNT_RX_BYTES]));
    read_counter(CPU_PORT, CNT_TX_BYTES, value, ok);
    check(ok && value == model_count[CPU_PORT][CNT_TX_BYTES], $sformatf(
          "TX_BYTES past 2^32: %0d, model %0d", value, model_count[CPU_PORT][CNT_TX_BYTES]));
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      read_counter(0, counter, value, ok);
      check(ok && value == model_count[0][counter], $sformatf(
            "counter %0d of port 0 after the wide test: %0d, model %0d",
            counter,
            value,
            model_count[0][counter]
            ));
      read_counter(CPU_PORT, counter, value, ok);
      check(ok && value == model_count[CPU_PORT][counter], $sformatf(
            "counter %0d of the CPU port after the wide test: %0d, model %0d",
            counter,
            value,
            model_count[CPU_PORT][counter]
            ));
    end
  endtask

  function automatic logic [31:0] draw_value(input reg_kind_e kind);
    logic [31:0] value;
    value = rnd();
    if (kind == KIND_MTU) value[13:0] = 14'(rnd_range(64, 9216));
    return value;
  endfunction

  // Narrow fields cannot all differ, so only fields of 8 bits or more count
  function automatic bit fields_differ(input logic [31:0] first, input logic [31:0] second,
                                       input logic [31:0] mask);
    int width;
    width = $countones(mask);
    return width < 8 || (first & mask) != (second & mask);
  endfunction

  function automatic logic [31:0] value_after_write(input reg_desc_t desc,
                                                    input logic [31:0] value);
    case (desc.kind)
      KIND_RW, KIND_PORT_CTRL, KIND_PPS_CTRL: return value & desc.mask;
      KIND_MTU: return clamp_mtu(value);
      KIND_RO: return desc.reset_value;
      // Step registers read the snapshot side, still zero after reset
      default: return 32'h0;
    endcase
  endfunction

  function automatic int reg_index(input logic [REG_ADDR_W-1:0] addr);
    foreach (regs[index]) if (regs[index].addr == addr) return index;
    return -1;
  endfunction

  // Each register written with its own value, then every one read back
  task automatic test_write_isolation();
    logic [31:0] value[$];
    int unsigned prior_steps;
    int sec_lo;
    int sec_hi;
    int ns;

    tb_stat = '0;
    apply_reset();

    // Values apart in every field that a stray write could reach
    foreach (regs[index]) begin
      logic [31:0] candidate;
      bit apart;
      candidate = 32'h0;
      if (regs[index].kind != KIND_WO) begin
        do begin
          candidate = draw_value(regs[index].kind);
          apart = 1'b1;
          for (int other = 0; other < index; other++) begin
            if (regs[other].kind == KIND_WO) continue;
            if (!fields_differ(candidate, value[other], regs[index].mask)) apart = 1'b0;
            if (!fields_differ(candidate, value[other], regs[other].mask)) apart = 1'b0;
          end
        end while (!apart);
      end
      value.push_back(candidate);
    end

    foreach (regs[index]) begin
      if (regs[index].kind != KIND_WO) write_ok(regs[index].addr, value[index]);
    end

    foreach (regs[index]) begin
      logic [31:0] expected;
      expected = value_after_write(regs[index], value[index]);
      // PORT_STATUS busy reads 1 while PORT_CTRL holds its port stopped
      if (regs[index].name.substr(0, 10) == "PORT_STATUS") begin
        automatic int control = reg_index(regs[index].addr - REG_PORT_STATUS + REG_PORT_CTRL);
        automatic logic [31:0] control_value = value_after_write(regs[control], value[control]);
        expected = {31'd0, !control_value[0] || control_value[1]};
      end
      read_expect(regs[index].addr, expected, {"after writing every register, ", regs[index].name});
    end

    // The write side of the step registers shows only in a step
    sec_lo = reg_index(REG_TB_SEC_LO);
    sec_hi = reg_index(REG_TB_SEC_HI);
    ns = reg_index(REG_TB_NS);
    prior_steps = step_pulses;
    write_ok(REG_TB_CTRL, 32'h2);
    next_cycle();
    check(step_pulses == prior_steps + 1, "step after writing every register did not pulse once");
    check(
        seen_tb_ctl.step_sec == {value[sec_hi][15:0], value[sec_lo]} &&
            seen_tb_ctl.step_ns == value[ns],
        "step value after writing every register");
  endtask

  initial begin : main
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    cycle_count = 0;
    passed = 0;
    failed = 0;
    traffic_on = 1'b0;
    wide_traffic_on = 1'b0;
    cmd_pulses = 0;
    step_pulses = 0;
    adjust_pulses = 0;
    for (int port = 0; port < NUM_XPORTS; port++) begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        model_count[port][counter] = 0;
      end
    end
    model_sa_drops = 0;
    model_learn_drops = 0;
    model_event_drops = 0;
    model_inject_drops = 0;
    tb_stat = '0;
    lookup_ctrl_rsp = '0;
    lookup_ctrl_busy = 1'b0;
    port_busy_map = '0;
    init_done = 1'b1;
    clear_events();
    idle_bus();
    build_register_model();

    test_first_cycle();
    apply_reset();
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_shadow_commit();
    test_table_commands();
    test_table_busy_writes();
    test_time_base();
    test_counters();
    test_reset_mid_traffic();
    test_wide_counters();
    test_soft_reset();
    test_write_isolation();

    $display("ctrl: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
