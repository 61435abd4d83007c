// Fixed-delay time distribution to the ports and the status view
module tg_time_dist
  import tg_pkg::*;
  import tg_time_pkg::*;
#(
    parameter int unsigned STAGES = TIME_DIST_STAGES
) (
    input logic clk,
    input logic rst_n,

    input tg_time_full_t src_time,
    input logic src_second,

    output tg_time_t port_time[NUM_XPORTS],
    output tg_time_full_t stat_time,
    output logic stat_second_next
);

  // Chain entry k holds the source delayed by k cycles
  tg_time_full_t chain_time[STAGES];
  logic [STAGES-1:0] chain_second;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_chain
    if (stage == 0) begin : g_source
      assign chain_time[stage]   = src_time;
      assign chain_second[stage] = src_second;
    end else begin : g_stage
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chain_time[stage]   <= time_after_reset(STAGES - stage);
          chain_second[stage] <= 1'b0;
        end else begin
          chain_time[stage]   <= chain_time[stage-1];
          chain_second[stage] <= chain_second[stage-1];
        end
      end
    end
  end

  // The look-ahead free-running time is taken from the source, which leads
  // the last stage by STAGES - 1 cycles
  tg_time_t port_next;
  tg_time_t port_reset;
  localparam tg_time_full_t AHEAD_RESET = time_after_reset(STAGES - 1);

  always_comb begin
    port_next = port_view(chain_time[STAGES-1]);
    port_next.fr_ahead = {chain_time[0].fr_ns, chain_time[0].fr_frac[FRAC_W-1-:STAMP_FRAC_W]};
    port_reset = port_view(time_after_reset(0));
    port_reset.fr_ahead = {AHEAD_RESET.fr_ns, AHEAD_RESET.fr_frac[FRAC_W-1-:STAMP_FRAC_W]};
  end

  // Last stage per port
  for (genvar port = 0; port < NUM_XPORTS; port++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_time[port] <= port_reset;
      end else begin
        port_time[port] <= port_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_time <= time_after_reset(0);
    end else begin
      stat_time <= chain_time[STAGES-1];
    end
  end

  assign stat_second_next = chain_second[STAGES-1];

endmodule
