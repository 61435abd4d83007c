// Reset release of the switch, bound into tg_switch. Every unit takes the
// synchronizer's second stage in its own tg_reset_stage, so we check that all
// of them match the top's own second stage at every clock edge, and hence
// that every unit leaves reset in the same cycle.
// verilator lint_off SYNCASYNCNET
module tg_reset_chk
  import tg_pkg::*;
(
    input logic clk,
    input logic core_rst_n
);

  localparam int unsigned SHARED_UNITS = 6;
  localparam int unsigned UNITS = SHARED_UNITS + NUM_PORTS + NUM_XPORTS + NUM_PORTS;

  logic [SHARED_UNITS-1:0] shared_rst_n;
  logic [NUM_PORTS-1:0] rx_rst_n;
  logic [NUM_XPORTS-1:0] ibm_rst_n;
  logic [NUM_PORTS-1:0] egress_rst_n;
  logic [UNITS-1:0] unit_rst_map;

  // Unit resets, looked up from the switch around this checker
  assign shared_rst_n = {
    u_ctrl.unit_rst_n,
    u_time_base.unit_rst_n,
    u_lookup.unit_rst_n,
    u_arbiter.unit_rst_n,
    u_xbar.unit_rst_n,
    u_cpu_port.unit_rst_n
  };

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_line
    assign rx_rst_n[port] = g_rx[port].u_rx_mac.unit_rst_n;
    assign egress_rst_n[port] = g_egress[port].u_egress.unit_rst_n;
  end

  for (genvar port = 0; port < NUM_XPORTS; port++) begin : g_buffer
    assign ibm_rst_n[port] = g_ibm[port].u_ibm.unit_rst_n;
  end

  assign unit_rst_map = {egress_rst_n, ibm_rst_n, rx_rst_n, shared_rst_n};

  // No disable here, because the check must hold in reset and at its release.
  // Each attempt checks one edge later, which skips the first edge of a run:
  // a simulation started from random state with rst_n already low clears the
  // stages only at that edge, since their clear waits for a falling edge.
  a_units_release_together :
  assert property (@(posedge clk) ##1 unit_rst_map == {UNITS{core_rst_n}})
  else
    $error(
        "unit resets %b differ from core_rst_n %b", $sampled(unit_rst_map), $sampled(core_rst_n)
    );

endmodule

bind tg_switch tg_reset_chk u_reset_chk (
    .clk(clk),
    .core_rst_n(core_rst_n)
);
