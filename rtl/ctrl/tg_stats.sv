// Per-port statistics accumulators. Every event is registered, decoded into
// counter increments and added to a narrow accumulator per port and counter.
// The counter bank takes one accumulator a cycle and gets its snapshot in the
// next cycle. With clear set the accumulator restarts from this cycle's
// increment, so no event is lost between the accumulator and the counter RAM.
module tg_stats
  import tg_pkg::*;
#(
    // Widths sized for a flush interval of up to 4,096 cycles
    parameter int unsigned EVENT_ACC_W = 12,
    parameter int unsigned BYTE_ACC_W  = 26
) (
    input logic clk,
    input logic rst_n,

    input tg_rx_evt_t rx_stat_evt[NUM_PORTS],
    input tg_ibm_evt_t ibm_stats_event[NUM_XPORTS],
    input tg_tx_evt_t tx_stat_evt[NUM_XPORTS],

    // Counter bank snapshot request
    input logic snap_valid,
    input logic [PORT_W-1:0] snap_port,
    input logic [4:0] snap_counter,
    input logic snap_clear,
    output logic [BYTE_ACC_W-1:0] snap_value_q
);

  localparam int unsigned BIN_64 = 64;
  localparam int unsigned BIN_127 = 127;
  localparam int unsigned BIN_255 = 255;
  localparam int unsigned BIN_511 = 511;
  localparam int unsigned BIN_1023 = 1023;
  localparam int unsigned BIN_1518 = 1518;

  function automatic int unsigned acc_width(input int unsigned counter);
    if (counter == 32'(CNT_RX_BYTES) || counter == 32'(CNT_TX_BYTES)) begin
      return BYTE_ACC_W;
    end
    // Up to one stomped or held copy per port in every event
    if (counter == 32'(CNT_DECISION_STOMP) || counter == 32'(CNT_SPEED_HOLD)) begin
      return EVENT_ACC_W + PORT_W;
    end
    // A stop drops every copy in the egress FIFO in one event
    if (counter == 32'(CNT_DROP_STOPPED)) begin
      return EVENT_ACC_W + 2;
    end
    return EVENT_ACC_W;
  endfunction

  tg_rx_evt_t rx_evt_q[NUM_XPORTS];
  tg_ibm_evt_t ibm_evt_q[NUM_XPORTS];
  tg_tx_evt_t tx_evt_q[NUM_XPORTS];

  // Accumulators
  logic [BYTE_ACC_W-1:0] acc_value[NUM_XPORTS][NUM_COUNTERS];
  // Carry out of each accumulator add, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_COUNTERS-1:0] acc_carry[NUM_XPORTS];
  /* verilator lint_on UNUSEDSIGNAL */

  // Event stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        rx_evt_q[port]  <= '0;
        ibm_evt_q[port] <= '0;
        tx_evt_q[port]  <= '0;
      end
    end else begin
      for (int port = 0; port < NUM_XPORTS; port++) begin
        rx_evt_q[port]  <= (port < NUM_PORTS) ? rx_stat_evt[port%NUM_PORTS] : '0;
        ibm_evt_q[port] <= ibm_stats_event[port];
        tx_evt_q[port]  <= tx_stat_evt[port];
      end
    end
  end

  for (genvar port = 0; port < NUM_XPORTS; port++) begin : g_port
    logic [BYTE_ACC_W-1:0] increment[NUM_COUNTERS];
    logic [LEN_W-1:0] rx_len;
    logic rx_valid;

    assign rx_len   = rx_evt_q[port].len;
    assign rx_valid = rx_evt_q[port].valid;

    // Increments
    always_comb begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        increment[counter] = '0;
      end
      increment[CNT_RX_FRAMES] = BYTE_ACC_W'(rx_valid);
      increment[CNT_RX_BYTES] = rx_valid ? BYTE_ACC_W'(rx_len) : '0;
      increment[CNT_TX_FRAMES] = BYTE_ACC_W'(tx_evt_q[port].valid);
      increment[CNT_TX_BYTES] = tx_evt_q[port].valid ? BYTE_ACC_W'(tx_evt_q[port].len) : '0;
      increment[CNT_RX_64] = BYTE_ACC_W'(rx_valid && rx_len == LEN_W'(BIN_64));
      increment[CNT_RX_65_127] = BYTE_ACC_W'(rx_valid && rx_len > LEN_W'(BIN_64) &&
                                             rx_len <= LEN_W'(BIN_127));
      increment[CNT_RX_128_255] = BYTE_ACC_W'(rx_valid && rx_len > LEN_W'(BIN_127) &&
                                              rx_len <= LEN_W'(BIN_255));
      increment[CNT_RX_256_511] = BYTE_ACC_W'(rx_valid && rx_len > LEN_W'(BIN_255) &&
                                              rx_len <= LEN_W'(BIN_511));
      increment[CNT_RX_512_1023] = BYTE_ACC_W'(rx_valid && rx_len > LEN_W'(BIN_511) &&
                                               rx_len <= LEN_W'(BIN_1023));
      increment[CNT_RX_1024_1518] = BYTE_ACC_W'(rx_valid && rx_len > LEN_W'(BIN_1023) &&
                                                rx_len <= LEN_W'(BIN_1518));
      increment[CNT_RX_1519_MAX] = BYTE_ACC_W'(rx_valid && rx_len > LEN_W'(BIN_1518));
      increment[CNT_DROP_FCS] = BYTE_ACC_W'(rx_valid && rx_evt_q[port].fcs_err);
      increment[CNT_DROP_RUNT] = BYTE_ACC_W'(rx_valid && rx_evt_q[port].runt);
      increment[CNT_DROP_OVERSIZE] = BYTE_ACC_W'(rx_valid && rx_evt_q[port].oversize);
      increment[CNT_DROP_CODE] = BYTE_ACC_W'(rx_valid && rx_evt_q[port].code_err);
      increment[CNT_DROP_VLAN] = BYTE_ACC_W'(ibm_evt_q[port].drop_vlan);
      increment[CNT_DROP_ADMISSION] = BYTE_ACC_W'(ibm_evt_q[port].drop_admission);
      increment[CNT_DROP_CPU_LIMIT] = BYTE_ACC_W'(ibm_evt_q[port].drop_cpu_limit);
      increment[CNT_DROP_DISABLED] = BYTE_ACC_W'(ibm_evt_q[port].drop_disabled);
      increment[CNT_TX_CUT] = BYTE_ACC_W'(tx_evt_q[port].valid && tx_evt_q[port].cut);
      increment[CNT_TX_STORED] = BYTE_ACC_W'(tx_evt_q[port].valid && !tx_evt_q[port].cut);
      increment[CNT_TX_STOMPED] = BYTE_ACC_W'(tx_evt_q[port].valid && tx_evt_q[port].stomped);
      increment[CNT_DECISION_STOMP] = BYTE_ACC_W'(ibm_evt_q[port].decision_stomp);
      increment[CNT_SPEED_HOLD] = BYTE_ACC_W'(ibm_evt_q[port].speed_hold);
      increment[CNT_DROP_STOPPED] = BYTE_ACC_W'(tx_evt_q[port].discarded);
    end

    for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
      localparam int unsigned WIDTH = acc_width(counter);
      logic [WIDTH-1:0] acc_q;
      logic [WIDTH-1:0] acc_base;
      logic [WIDTH:0] acc_sum;
      logic taken;

      assign taken = snap_valid && snap_clear && (32'(snap_port) == port) &&
          (32'(snap_counter) == counter);
      assign acc_base = taken ? '0 : acc_q;
      assign acc_sum = {1'b0, acc_base} + {1'b0, increment[counter][WIDTH-1:0]};
      assign acc_carry[port][counter] = acc_sum[WIDTH];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_q <= '0;
        end else begin
          acc_q <= acc_sum[WIDTH-1:0];
        end
      end

      assign acc_value[port][counter] = BYTE_ACC_W'(acc_q);
    end
  end

  // Snapshot mux
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_value_q <= '0;
    end else if (snap_valid) begin
      snap_value_q <= '0;
      for (int port = 0; port < NUM_XPORTS; port++) begin
        for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
          if (32'(snap_port) == port && 32'(snap_counter) == counter) begin
            snap_value_q <= acc_value[port][counter];
          end
        end
      end
    end
  end

endmodule
