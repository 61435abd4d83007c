// Top-level testbench of the switch: PCS, CPU stream and register bus models around tg_switch
`timescale 1ps / 1ps

module tg_tb_top;
  import tg_pkg::*;
  import tg_tb_pkg::*;

  localparam int unsigned HALF_PERIOD_PS = 1552;
  localparam longint unsigned FIRST_RESET_CYCLES = 16;
  // Cycles after each release for which the pins of the block reset's table are logged
  localparam longint unsigned PIN_WINDOW = 24;

  typedef struct {
    int epoch;
    longint unsigned cycle;
    longint unsigned length;
    // Picoseconds after the clock edge at which rst_n falls, 0 for the edge itself
    int unsigned offset_ps;
  } tg_reset_t;

  typedef struct {
    int epoch;
    longint unsigned cycle;
    int port;
    int speed;
  } tg_speed_change_t;

  typedef struct {
    int epoch;
    longint unsigned cycle;
    bit level;
  } tg_pps_step_t;

  // Cycles from a COMMIT's write cycle to the first frame gap at which the receive and the
  // transmit model may change pattern
  longint unsigned rx_commit_lead;
  longint unsigned tx_commit_lead;

  // DUT connections
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_PORTS-1:0] tb_dut_rx_valid = '0;
  logic [NUM_PORTS-1:0][DATA_W-1:0] tb_dut_rx_data = '0;
  logic [NUM_PORTS-1:0][LANES-1:0] tb_dut_rx_ctrl = '0;
  logic [NUM_PORTS-1:0] tb_dut_tx_strobe = '0;
  logic [NUM_PORTS-1:0][DATA_W-1:0] dut_tb_tx_data;
  logic [NUM_PORTS-1:0][LANES-1:0] dut_tb_tx_ctrl;
  logic [DATA_W-1:0] tb_dut_s_tdata = '0;
  logic [LANES-1:0] tb_dut_s_tkeep = '0;
  logic tb_dut_s_tlast = '0;
  logic tb_dut_s_tvalid = '0;
  logic dut_tb_s_tready;
  logic [DATA_W-1:0] dut_tb_m_tdata;
  logic [LANES-1:0] dut_tb_m_tkeep;
  logic dut_tb_m_tlast;
  logic dut_tb_m_tvalid;
  logic tb_dut_m_tready = '0;
  logic [REG_ADDR_W-1:0] tb_dut_awaddr = '0;
  logic tb_dut_awvalid = '0;
  logic dut_tb_awready;
  logic [31:0] tb_dut_wdata = '0;
  logic tb_dut_wvalid = '0;
  logic dut_tb_wready;
  logic [1:0] dut_tb_bresp;
  logic dut_tb_bvalid;
  logic tb_dut_bready = '0;
  logic [REG_ADDR_W-1:0] tb_dut_araddr = '0;
  logic tb_dut_arvalid = '0;
  logic dut_tb_arready;
  logic [31:0] dut_tb_rdata;
  logic [1:0] dut_tb_rresp;
  logic dut_tb_rvalid;
  logic tb_dut_rready = '0;
  logic tb_dut_pps = '0;
  logic dut_tb_pps;

  always #(HALF_PERIOD_PS) clk = ~clk;

  tg_switch dut (
      .clk(clk),
      .rst_n(rst_n),
      .xgmii_rx_valid(tb_dut_rx_valid),
      .xgmii_rx_data(tb_dut_rx_data),
      .xgmii_rx_ctrl(tb_dut_rx_ctrl),
      .xgmii_tx_strobe(tb_dut_tx_strobe),
      .xgmii_tx_data(dut_tb_tx_data),
      .xgmii_tx_ctrl(dut_tb_tx_ctrl),
      .s_axis_tdata(tb_dut_s_tdata),
      .s_axis_tkeep(tb_dut_s_tkeep),
      .s_axis_tlast(tb_dut_s_tlast),
      .s_axis_tvalid(tb_dut_s_tvalid),
      .s_axis_tready(dut_tb_s_tready),
      .m_axis_tdata(dut_tb_m_tdata),
      .m_axis_tkeep(dut_tb_m_tkeep),
      .m_axis_tlast(dut_tb_m_tlast),
      .m_axis_tvalid(dut_tb_m_tvalid),
      .m_axis_tready(tb_dut_m_tready),
      .s_axil_awaddr(tb_dut_awaddr),
      .s_axil_awvalid(tb_dut_awvalid),
      .s_axil_awready(dut_tb_awready),
      .s_axil_wdata(tb_dut_wdata),
      .s_axil_wstrb(4'hF),
      .s_axil_wvalid(tb_dut_wvalid),
      .s_axil_wready(dut_tb_wready),
      .s_axil_bresp(dut_tb_bresp),
      .s_axil_bvalid(dut_tb_bvalid),
      .s_axil_bready(tb_dut_bready),
      .s_axil_araddr(tb_dut_araddr),
      .s_axil_arvalid(tb_dut_arvalid),
      .s_axil_arready(dut_tb_arready),
      .s_axil_rdata(dut_tb_rdata),
      .s_axil_rresp(dut_tb_rresp),
      .s_axil_rvalid(dut_tb_rvalid),
      .s_axil_rready(tb_dut_rready),
      .pps_in(tb_dut_pps),
      .pps_out(dut_tb_pps)
  );

  tg_tb_cover cover_points (
      .clk(clk),
      .rst_n(rst_n),
      .rx_valid(tb_dut_rx_valid),
      .rx_data(tb_dut_rx_data),
      .rx_ctrl(tb_dut_rx_ctrl),
      .tx_strobe(tb_dut_tx_strobe),
      .tx_data(dut_tb_tx_data),
      .tx_ctrl(dut_tb_tx_ctrl),
      .awaddr(tb_dut_awaddr),
      .awvalid(tb_dut_awvalid),
      .awready(dut_tb_awready),
      .wdata(tb_dut_wdata),
      .wvalid(tb_dut_wvalid),
      .wready(dut_tb_wready),
      .araddr(tb_dut_araddr),
      .arvalid(tb_dut_arvalid),
      .arready(dut_tb_arready),
      .rdata(dut_tb_rdata),
      .rvalid(dut_tb_rvalid),
      .rready(tb_dut_rready)
  );

  // Models
  tg_pcs_rx_model rx_model[NUM_PORTS];
  tg_pcs_tx_model tx_model[NUM_PORTS];
  tg_axis_source axis_source;
  tg_axis_sink axis_sink;
  tg_axil_master axil_master;
  tg_reset_t reset_queue[$];
  tg_speed_change_t speed_queue[$];
  int tx_speed_next[NUM_PORTS];
  tg_speed_change_t gap_queue[$];
  tg_speed_change_t armed_changes[$];
  int armed_commit_counts[$];
  tg_pps_step_t pps_queue[$];
  bit pps_in_level;
  logic pps_out_seen;
  longint unsigned cycle;
  longint unsigned reset_start;
  longint unsigned reset_end;
  int unsigned reset_offset_ps;
  event reset_fall;
  longint unsigned edge_ps;
  longint unsigned max_cycles;
  longint unsigned drain_cycles;
  bit stimulus_done;
  int trace_port;

  function automatic void load_stimulus(string path);
    int fd;
    int code;
    string keyword;
    string hex;
    int port, speed, rx_phase, tx_phase, epoch, lane, code_error, length, id, percent;
    longint unsigned at;
    longint unsigned span;
    int address, data, mask, limit;
    tg_tb_frame frame;
    tg_axil_master::tg_cmd_t command;
    tg_reset_t reset_item;
    tg_speed_change_t speed_item;
    tg_pps_step_t pps_item;
    int level;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open stimulus %s", path);
    forever begin
      code = $fscanf(fd, "%s", keyword);
      if (code != 1) break;
      case (keyword)
        "ports": begin
          code = $fscanf(fd, "%d", port);
          if (port != NUM_PORTS)
            $fatal(1, "stimulus for %0d ports, build has %0d", port, NUM_PORTS);
        end
        "pcs": begin
          code = $fscanf(fd, "%d %d %d %d", port, speed, rx_phase, tx_phase);
          rx_model[port] = new(port, speed, rx_phase);
          tx_model[port] = new(port, speed, tx_phase);
        end
        "frame": begin
          code = $fscanf(fd, "%d %d %d %d %d %d %d %s", id, port, epoch, at, lane, code_error,
                         length, hex);
          frame = new(id, port, epoch, at, lane, code_error);
          hex_to_bytes(hex, frame.data);
          rx_model[port].queue.push_back(frame);
        end
        "inject": begin
          code  = $fscanf(fd, "%d %d %d %d %s", id, epoch, at, length, hex);
          frame = new(id, NUM_PORTS, epoch, at, 0, -1);
          hex_to_bytes(hex, frame.data);
          axis_source.queue.push_back(frame);
        end
        "wr", "rd", "poll": begin
          code = $fscanf(fd, "%d %d %h", epoch, at, address);
          command.epoch = epoch;
          command.cycle = at;
          command.address = address[REG_ADDR_W-1:0];
          command.data = 0;
          command.mask = 0;
          command.limit = 1;
          if (keyword == "wr") begin
            code = $fscanf(fd, "%h", data);
            command.kind = tg_axil_master::CMD_WRITE;
            command.data = data;
          end else if (keyword == "rd") begin
            command.kind = tg_axil_master::CMD_READ;
          end else begin
            code = $fscanf(fd, "%h %h %d", mask, data, limit);
            command.kind = tg_axil_master::CMD_POLL;
            command.mask = mask;
            command.data = data;
            command.limit = limit;
          end
          axil_master.add(command);
        end
        "go": begin
          code = $fscanf(fd, "%d", epoch);
          command.kind = tg_axil_master::CMD_GO;
          command.epoch = epoch;
          axil_master.add(command);
        end
        "reset", "areset": begin
          code = $fscanf(fd, "%d %d %d", epoch, at, span);
          reset_item.epoch = epoch;
          reset_item.cycle = at;
          reset_item.length = span;
          reset_item.offset_ps = 0;
          if (keyword == "areset") code = $fscanf(fd, "%d", reset_item.offset_ps);
          if (reset_item.offset_ps >= 2 * HALF_PERIOD_PS)
            $fatal(1, "reset offset %0d ps is not inside a clock period", reset_item.offset_ps);
          reset_queue.push_back(reset_item);
        end
        "speed": begin
          code = $fscanf(fd, "%d %d %d %d", epoch, at, port, speed);
          speed_item.epoch = epoch;
          speed_item.cycle = at;
          speed_item.port = port;
          speed_item.speed = speed;
          speed_queue.push_back(speed_item);
        end
        "speedgap": begin
          code = $fscanf(fd, "%d %d %d %d", epoch, at, port, speed);
          speed_item.epoch = epoch;
          speed_item.cycle = at;
          speed_item.port = port;
          speed_item.speed = speed;
          gap_queue.push_back(speed_item);
        end
        "pps": begin
          code = $fscanf(fd, "%d %d %d", epoch, at, level);
          pps_item.epoch = epoch;
          pps_item.cycle = at;
          pps_item.level = level != 0;
          pps_queue.push_back(pps_item);
        end
        "ready": begin
          code = $fscanf(fd, "%d %d %d", epoch, at, percent);
          axis_sink.add(epoch, at, percent);
        end
        "drain": begin
          code = $fscanf(fd, "%d", span);
          drain_cycles = span;
        end
        default: $fatal(1, "unknown stimulus keyword %s", keyword);
      endcase
    end
    $fclose(fd);
  endfunction

  initial begin
    string stimulus_path;
    string log_path;
    longint unsigned seed;
    int valid_percent;

    if (!$value$plusargs("stimulus=%s", stimulus_path)) stimulus_path = "stimulus.txt";
    if (!$value$plusargs("log=%s", log_path)) log_path = "tb_log.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("inject_valid=%d", valid_percent)) valid_percent = 70;
    // Word trace of one port's PCS pins, for debugging only
    if (!$value$plusargs("trace_port=%d", trace_port)) trace_port = -1;
    if (!$value$plusargs("rx_commit_lead=%d", rx_commit_lead)) rx_commit_lead = 3;
    if (!$value$plusargs("tx_commit_lead=%d", tx_commit_lead)) tx_commit_lead = 7;
    log_fd = $fopen(log_path, "w");
    for (int i = 0; i < MAX_EPOCHS; i++) epoch_base[i] = UNSET;
    epoch_base[0] = FIRST_RESET_CYCLES;
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_model[port] = new(port, 1, 0);
      tx_model[port] = new(port, 1, 0);
      tx_speed_next[port] = -1;
    end
    axis_source = new(valid_percent, seed);
    axis_sink = new(seed + 1);
    axil_master = new();
    drain_cycles = 3000;
    load_stimulus(stimulus_path);
    $fdisplay(log_fd, "reset 0 %0d", FIRST_RESET_CYCLES);

    cycle = 0;
    in_reset = 1'b1;
    reset_start = 0;
    reset_end = FIRST_RESET_CYCLES;
    reset_offset_ps = 0;
    last_activity = 0;
    stimulus_done = 1'b0;
    pps_in_level = 1'b0;
    pps_out_seen = 1'b0;
  end

  function automatic bit stimulus_busy();
    if (axis_source.busy() || axil_master.busy() || reset_queue.size() != 0) return 1'b1;
    if (speed_queue.size() != 0 || gap_queue.size() != 0) return 1'b1;
    if (armed_changes.size() != 0) return 1'b1;
    foreach (tx_speed_next[port]) if (tx_speed_next[port] >= 0) return 1'b1;
    if (pps_queue.size() != 0) return 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rx_model[port].busy()) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Values the testbench drives in the current cycle
  function automatic void drive_cycle();
    logic [DATA_W-1:0] data;
    logic [ LANES-1:0] control;

    while (reset_queue.size() != 0 && epoch_due(
        reset_queue[0].epoch, cycle, reset_queue[0].cycle
    )) begin
      if (!in_reset) reset_start = cycle;
      reset_end = cycle + reset_queue[0].length;
      reset_offset_ps = reset_queue[0].offset_ps;
      $fdisplay(log_fd, "reset %0d %0d", cycle, reset_end);
      void'(reset_queue.pop_front());
    end
    // The receive model changes pattern at the cycle given. The transmit model
    // waits for the end of a frame on the wire, so no frame is sent at two
    // speeds.
    while (speed_queue.size() != 0 && epoch_due(
        speed_queue[0].epoch, cycle, speed_queue[0].cycle
    )) begin
      rx_model[speed_queue[0].port].speed = speed_queue[0].speed;
      tx_speed_next[speed_queue[0].port] = speed_queue[0].speed;
      void'(speed_queue.pop_front());
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (tx_speed_next[port] >= 0 && !tx_model[port].in_frame) begin
        tx_model[port].speed = tx_speed_next[port];
        tx_speed_next[port] = -1;
      end
    end
    // A change at the frame gap waits for the next COMMIT from its cycle on
    while (gap_queue.size() != 0 && epoch_due(
        gap_queue[0].epoch, cycle, gap_queue[0].cycle
    )) begin
      armed_commit_counts.push_back(axil_master.commit_count);
      armed_changes.push_back(gap_queue.pop_front());
    end
    while (armed_changes.size() != 0 && axil_master.commit_count > armed_commit_counts[0]) begin
      rx_model[armed_changes[0].port].next_speed = armed_changes[0].speed;
      rx_model[armed_changes[0].port].switch_at  = axil_master.commit_cycle + rx_commit_lead;
      tx_model[armed_changes[0].port].next_speed = armed_changes[0].speed;
      tx_model[armed_changes[0].port].switch_at  = axil_master.commit_cycle + tx_commit_lead;
      void'(armed_commit_counts.pop_front());
      void'(armed_changes.pop_front());
    end

    // An assertion inside the cycle leaves rst_n high at the edge and lowers it later
    in_reset = cycle < reset_end;
    if (in_reset && rst_n && reset_offset_ps != 0) ->reset_fall;
    else rst_n <= !in_reset;

    for (int port = 0; port < NUM_PORTS; port++) begin
      tb_dut_rx_valid[port]  <= rx_model[port].step(cycle, data, control);
      tb_dut_rx_data[port]   <= data;
      tb_dut_rx_ctrl[port]   <= control;
      tb_dut_tx_strobe[port] <= tx_model[port].strobe(cycle);
    end

    axis_source.drive(cycle);
    tb_dut_s_tvalid <= axis_source.valid;
    tb_dut_s_tdata  <= axis_source.data;
    tb_dut_s_tkeep  <= axis_source.keep;
    tb_dut_s_tlast  <= axis_source.last;

    axis_sink.drive(cycle);
    tb_dut_m_tready <= axis_sink.ready;

    axil_master.drive(cycle);
    tb_dut_awaddr <= axil_master.address;
    tb_dut_awvalid <= axil_master.awvalid;
    tb_dut_wdata <= axil_master.wdata;
    tb_dut_wvalid <= axil_master.wvalid;
    tb_dut_bready <= axil_master.bready;
    tb_dut_araddr <= axil_master.address;
    tb_dut_arvalid <= axil_master.arvalid;
    tb_dut_rready <= axil_master.rready;

    // 1PPS input level, logged in each cycle it changes
    while (pps_queue.size() != 0 && epoch_due(
        pps_queue[0].epoch, cycle, pps_queue[0].cycle
    )) begin
      if (pps_queue[0].level != pps_in_level)
        $fdisplay(log_fd, "ppsin %0d %0d", cycle, pps_queue[0].level);
      pps_in_level = pps_queue[0].level;
      void'(pps_queue.pop_front());
    end
    tb_dut_pps <= pps_in_level;
  endfunction

  initial begin
    forever begin
      @(reset_fall);
      #(reset_offset_ps) rst_n = 1'b0;
      $fdisplay(log_fd, "resetfall %0d %0d", cycle, $time - edge_ps);
    end
  end

  // Pins of every row of the block reset's table, as sampled at this edge
  function automatic void log_pins();
    logic [NUM_PORTS-1:0] tx_busy;
    for (int port = 0; port < NUM_PORTS; port++) begin
      tx_busy[port] = dut_tb_tx_ctrl[port] !== '1
          || dut_tb_tx_data[port] !== {LANES{XGMII_IDLE}};
    end
    $fdisplay(log_fd, "pins %0d %b %b%b %b%b %b%b %b%b %b%b %b %h %h", cycle, rst_n,
              tb_dut_awvalid, dut_tb_awready, tb_dut_wvalid, dut_tb_wready, tb_dut_arvalid,
              dut_tb_arready, tb_dut_s_tvalid, dut_tb_s_tready, dut_tb_m_tvalid, tb_dut_m_tready,
              dut_tb_pps, tb_dut_tx_strobe, tx_busy);
  endfunction

  always @(posedge clk) begin
    edge_ps = $time;
    // Sample the cycle that ends at this edge
    if (cycle >= reset_start && cycle < reset_end + PIN_WINDOW) log_pins();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == trace_port && (tb_dut_tx_strobe[port] || tb_dut_rx_valid[port]))
        $fdisplay(
            log_fd,
            "trace %0d %0d %032x %04x %0d %032x %04x",
            cycle,
            tb_dut_tx_strobe[port],
            dut_tb_tx_data[port],
            dut_tb_tx_ctrl[port],
            tb_dut_rx_valid[port],
            tb_dut_rx_data[port],
            tb_dut_rx_ctrl[port]
        );
      if (in_reset) tx_model[port].abort(cycle);
      else if (tb_dut_tx_strobe[port])
        tx_model[port].take(cycle, dut_tb_tx_data[port], dut_tb_tx_ctrl[port]);
    end
    if (dut_tb_pps !== pps_out_seen) begin
      $fdisplay(log_fd, "ppsout %0d %0b", cycle, dut_tb_pps);
      pps_out_seen = dut_tb_pps;
    end
    axis_sink.sample(cycle, dut_tb_m_tvalid, dut_tb_m_tdata, dut_tb_m_tkeep, dut_tb_m_tlast);
    axis_source.sample(cycle, dut_tb_s_tready);
    axil_master.sample(cycle, dut_tb_awready, dut_tb_wready, dut_tb_bvalid, dut_tb_bresp,
                       dut_tb_arready, dut_tb_rvalid, dut_tb_rdata, dut_tb_rresp);

    // End of run and watchdog
    if (!stimulus_done && !stimulus_busy()) begin
      stimulus_done = 1'b1;
      last_activity = cycle;
      $fdisplay(log_fd, "stimulus_done %0d", cycle);
    end
    if (stimulus_done && cycle > last_activity + drain_cycles) begin
      $fdisplay(log_fd, "end %0d", cycle);
      $fclose(log_fd);
      $finish;
    end
    if (cycle >= max_cycles) begin
      $fdisplay(log_fd, "timeout %0d", cycle);
      $fclose(log_fd);
      $finish;
    end

    cycle++;
    drive_cycle();
  end

endmodule
