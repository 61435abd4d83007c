// One crossbar output. The first stage selects within groups of 16
// inputs and filters on the connected stream, and the second picks the group.
// Without OUT_REGISTER the second stage's register is left to the egress,
// which keeps it behind its FIFO and the first half of its editor.
module tg_xbar_out
  import tg_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter bit OUT_REGISTER = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input tg_xin_t ibm_xbar_beat[NUM_XPORTS],
    input tg_xconn_t arb_xbar_conn,
    output tg_xout_t xbar_egress_beat
);

  localparam int unsigned GROUP_W_MAX = 4;
  localparam int unsigned GROUP_W = (PORT_W > GROUP_W_MAX) ? GROUP_W_MAX : PORT_W;
  localparam int unsigned GROUP_SIZE = 1 << GROUP_W;
  localparam int unsigned GROUPS = (NUM_XPORTS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned GROUP_SEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // Beat payload
  typedef struct packed {
    logic untag;
    logic cut;
    tg_speed_e src_speed;
    logic [CYCLE_W-1:0] sof_cycle;
    logic [WORD_CNT_W-1:0] prefill_words;
    tg_cpu_reason_e cpu_reason;
    logic [VID_W-1:0] vid;
    tg_beat_t beat;
  } tg_xbar_payload_t;

  logic [GROUPS-1:0] group_valid;
  tg_xbar_payload_t group_payload[GROUPS];
  logic [GROUPS-1:0] group_valid_s1;
  tg_xbar_payload_t group_payload_s1[GROUPS];
  logic [GROUP_SEL_W-1:0] group_sel;
  logic [GROUP_SEL_W-1:0] group_sel_s1;
  logic [PORT_W-1:0] src_port_s1;
  logic out_valid;
  tg_xbar_payload_t out_payload;
  logic final_valid;
  tg_xbar_payload_t final_payload;
  logic [PORT_W-1:0] final_src_port;

  // Stage 1 group select
  always_comb begin
    tg_xin_t source_beat;
    source_beat = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_valid[g]   = 1'b0;
      group_payload[g] = '0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        if (g * GROUP_SIZE + k < NUM_XPORTS) begin
          source_beat = ibm_xbar_beat[g*GROUP_SIZE+k];
          if (arb_xbar_conn.src_port == PORT_W'(g * GROUP_SIZE + k)) begin
            group_valid[g] = arb_xbar_conn.valid && source_beat.valid &&
                source_beat.stream == arb_xbar_conn.stream;
            group_payload[g].untag = source_beat.meta.untag_map[PORT];
            group_payload[g].cut = source_beat.meta.cut;
            group_payload[g].src_speed = source_beat.meta.src_speed;
            group_payload[g].sof_cycle = source_beat.meta.sof_cycle;
            group_payload[g].prefill_words = source_beat.meta.prefill_words;
            group_payload[g].cpu_reason = source_beat.meta.cpu_reason;
            group_payload[g].vid = source_beat.meta.vid;
            group_payload[g].beat = source_beat.beat;
            group_payload[g].beat.err = source_beat.beat.err ||
                (source_beat.beat.eop && source_beat.stomp_map[PORT]);
          end
        end
      end
    end
  end

  always_comb begin
    group_sel = '0;
    for (int g = 1; g < GROUPS; g++) begin
      if (int'(arb_xbar_conn.src_port) >= g * GROUP_SIZE) begin
        group_sel = GROUP_SEL_W'(g);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_s1 <= '0;
      group_sel_s1 <= '0;
      src_port_s1 <= '0;
    end else begin
      group_valid_s1 <= group_valid;
      group_sel_s1   <= group_sel;
      if (group_valid != '0) begin
        src_port_s1 <= arb_xbar_conn.src_port;
      end
    end
  end

  // Payload is not reset and loads only with a valid beat
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    always_ff @(posedge clk) begin
      if (group_valid[g]) begin
        group_payload_s1[g] <= group_payload[g];
      end
    end
  end

  // Stage 2 final select
  always_comb begin
    out_valid   = 1'b0;
    out_payload = group_payload_s1[0];
    for (int g = 0; g < GROUPS; g++) begin
      if (group_sel_s1 == GROUP_SEL_W'(g)) begin
        out_valid   = group_valid_s1[g];
        out_payload = group_payload_s1[g];
      end
    end
  end

  if (OUT_REGISTER) begin : g_out_register
    logic out_valid_s2;
    tg_xbar_payload_t out_payload_s2;
    logic [PORT_W-1:0] src_port_s2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_s2 <= 1'b0;
      end else begin
        out_valid_s2 <= out_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (out_valid) begin
        out_payload_s2 <= out_payload;
        src_port_s2 <= src_port_s1;
      end
    end

    assign final_valid = out_valid_s2;
    assign final_payload = out_payload_s2;
    assign final_src_port = src_port_s2;
  end else begin : g_out_direct
    assign final_valid = out_valid;
    assign final_payload = out_payload;
    assign final_src_port = src_port_s1;
  end

  always_comb begin
    xbar_egress_beat.valid = final_valid;
    xbar_egress_beat.src_port = final_src_port;
    xbar_egress_beat.untag = final_payload.untag;
    xbar_egress_beat.cut = final_payload.cut;
    xbar_egress_beat.src_speed = final_payload.src_speed;
    xbar_egress_beat.sof_cycle = final_payload.sof_cycle;
    xbar_egress_beat.prefill_words = final_payload.prefill_words;
    xbar_egress_beat.cpu_reason = final_payload.cpu_reason;
    xbar_egress_beat.vid = final_payload.vid;
    xbar_egress_beat.beat = final_payload.beat;
  end

endmodule
