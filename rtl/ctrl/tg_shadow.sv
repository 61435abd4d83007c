// Per-port registers with immediate controls, shadowed settings and status.
// Software writes the shadow set, and a commit copies every port's shadow set
// into the committed set at once, which the units take at their frame
// boundaries. Enable and soft reset bypass the shadow. PORT_STATUS busy is set
// while a port is stopped and while any buffer still holds a copy queued for it,
// or received by it, before the stop ended.
module tg_shadow
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic reg_write_valid,
    input logic [REG_ADDR_W-1:0] reg_write_addr,
    input logic [31:0] reg_write_data,
    input logic [3:0] reg_write_strb,
    output logic reg_write_mapped,
    input logic [REG_ADDR_W-1:0] reg_read_addr,
    output logic [31:0] reg_read_data,
    output logic reg_read_mapped,

    input logic commit,

    output tg_port_cfg_t port_cfg[NUM_XPORTS],
    output tg_port_ctl_t port_ctl[NUM_XPORTS],

    input logic [NUM_XPORTS-1:0] port_busy_map
);

  localparam int unsigned PORT_FIELD_W = 6;
  localparam logic [5:0] OFFSET_LAST = 6'h18;
  localparam logic [13:0] MTU_RESET = 14'd1518;

  typedef struct packed {
    logic speed;
    logic cut_through;
    logic [1:0] trailer;
    logic ptp_corr;
    logic learn_en;
    logic [LEN_W-1:0] mtu;
    logic [31:0] rx_comp;
    logic [31:0] tx_comp;
    logic [VID_W-1:0] port_vid;
  } tg_port_regs_t;

  localparam tg_port_regs_t PORT_REGS_RESET = '{
      speed: 1'b1,
      cut_through: 1'b1,
      trailer: 2'd0,
      ptp_corr: 1'b0,
      learn_en: 1'b1,
      mtu: MTU_RESET,
      rx_comp: 32'd0,
      tx_comp: 32'd0,
      port_vid: 12'd1
  };

  function automatic logic [31:0] merge_strobe(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  function automatic logic port_block_maps(input logic [REG_ADDR_W-1:0] addr);
    return (addr[15:12] == 4'h1) && (32'(addr[11:6]) < NUM_XPORTS) &&
        (addr[5:0] <= OFFSET_LAST) && (addr[1:0] == 2'b00);
  endfunction

  // A value of the [13:0] field outside 64..9216 is pulled to the limit
  function automatic logic [LEN_W-1:0] clamp_mtu(input logic [LEN_W-1:0] value);
    logic [LEN_W-1:0] mtu;
    if (32'(value) < MTU_MIN) begin
      mtu = LEN_W'(MTU_MIN);
    end else if (32'(value) > MTU_MAX) begin
      mtu = LEN_W'(MTU_MAX);
    end else begin
      mtu = value;
    end
    return mtu;
  endfunction

  logic [PORT_FIELD_W-1:0] write_port;
  logic [5:0] write_offset;
  logic [PORT_FIELD_W-1:0] read_port;
  logic [5:0] read_offset;

  tg_port_regs_t shadow_q[NUM_XPORTS];
  tg_port_regs_t active_q[NUM_XPORTS];
  tg_port_ctl_t ctl_q[NUM_XPORTS];

  assign write_port = reg_write_addr[11:6];
  assign write_offset = reg_write_addr[5:0];
  assign read_port = reg_read_addr[11:6];
  assign read_offset = reg_read_addr[5:0];
  assign reg_write_mapped = port_block_maps(reg_write_addr);
  assign reg_read_mapped = port_block_maps(reg_read_addr);

  for (genvar port = 0; port < NUM_XPORTS; port++) begin : g_port
    logic write_here;
    logic ctl_write;
    tg_port_ctl_t ctl_next;
    // Only each register's own fields are kept from the merged words
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] cfg_merged;
    logic [31:0] mtu_merged;
    logic [31:0] vid_merged;
    /* verilator lint_on UNUSEDSIGNAL */

    assign write_here = reg_write_valid && port_block_maps(
        reg_write_addr
    ) && (32'(write_port) == port);
    assign ctl_write = write_here && (write_offset == REG_PORT_CTRL[5:0]) && reg_write_strb[0];
    assign ctl_next = '{enable: reg_write_data[0], soft_reset: reg_write_data[1]};

    assign cfg_merged = merge_strobe(
        {
          26'd0,
          shadow_q[port].learn_en,
          shadow_q[port].ptp_corr,
          shadow_q[port].trailer,
          shadow_q[port].cut_through,
          shadow_q[port].speed
        },
        reg_write_data,
        reg_write_strb
    );
    assign mtu_merged = merge_strobe({18'd0, shadow_q[port].mtu}, reg_write_data, reg_write_strb);
    assign vid_merged = merge_strobe(
        {20'd0, shadow_q[port].port_vid}, reg_write_data, reg_write_strb
    );

    // Immediate controls
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctl_q[port] <= '{enable: 1'b1, soft_reset: 1'b0};
      end else if (ctl_write) begin
        ctl_q[port] <= ctl_next;
      end
    end

    // Shadow set
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q[port] <= PORT_REGS_RESET;
      end else if (write_here) begin
        unique case (write_offset)
          REG_PORT_CFG[5:0]: begin
            shadow_q[port].speed <= cfg_merged[0];
            shadow_q[port].cut_through <= cfg_merged[1];
            shadow_q[port].trailer <= cfg_merged[3:2];
            shadow_q[port].ptp_corr <= cfg_merged[4];
            shadow_q[port].learn_en <= cfg_merged[5];
          end
          REG_PORT_MTU[5:0]: shadow_q[port].mtu <= clamp_mtu(mtu_merged[LEN_W-1:0]);
          REG_PORT_RX_COMP[5:0]: begin
            shadow_q[port].rx_comp <=
                merge_strobe(shadow_q[port].rx_comp, reg_write_data, reg_write_strb);
          end
          REG_PORT_TX_COMP[5:0]: begin
            shadow_q[port].tx_comp <=
                merge_strobe(shadow_q[port].tx_comp, reg_write_data, reg_write_strb);
          end
          REG_PORT_VID[5:0]: shadow_q[port].port_vid <= vid_merged[VID_W-1:0];
          default: ;
        endcase
      end
    end

    // Committed set
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[port] <= PORT_REGS_RESET;
      end else if (commit) begin
        active_q[port] <= shadow_q[port];
      end
    end

    always_comb begin
      port_cfg[port] = '0;
      port_cfg[port].speed = tg_speed_e'(active_q[port].speed);
      port_cfg[port].cut_through = active_q[port].cut_through;
      port_cfg[port].mtu = active_q[port].mtu;
      port_cfg[port].trailer = tg_trailer_e'(active_q[port].trailer);
      port_cfg[port].ptp_corr = active_q[port].ptp_corr;
      port_cfg[port].learn_en = active_q[port].learn_en;
      port_cfg[port].port_vid = active_q[port].port_vid;
      port_cfg[port].rx_comp = active_q[port].rx_comp;
      port_cfg[port].tx_comp = active_q[port].tx_comp;
    end

    assign port_ctl[port] = ctl_q[port];
  end

  // Read side
  always_comb begin
    tg_port_regs_t shadow;
    tg_port_ctl_t ctl;
    logic busy;
    shadow = PORT_REGS_RESET;
    ctl = '0;
    busy = 1'b0;
    for (int port = 0; port < NUM_XPORTS; port++) begin
      if (32'(read_port) == port) begin
        shadow = shadow_q[port];
        ctl = ctl_q[port];
        busy = port_busy_map[port] || !ctl_q[port].enable || ctl_q[port].soft_reset;
      end
    end
    reg_read_data = '0;
    unique case (read_offset)
      REG_PORT_CTRL[5:0]: reg_read_data = {30'd0, ctl.soft_reset, ctl.enable};
      REG_PORT_CFG[5:0]: begin
        reg_read_data = {
          26'd0, shadow.learn_en, shadow.ptp_corr, shadow.trailer, shadow.cut_through, shadow.speed
        };
      end
      REG_PORT_MTU[5:0]: reg_read_data = {18'd0, shadow.mtu};
      REG_PORT_RX_COMP[5:0]: reg_read_data = shadow.rx_comp;
      REG_PORT_TX_COMP[5:0]: reg_read_data = shadow.tx_comp;
      REG_PORT_VID[5:0]: reg_read_data = {20'd0, shadow.port_vid};
      REG_PORT_STATUS[5:0]: reg_read_data = {31'd0, busy};
      default: reg_read_data = '0;
    endcase
  end

endmodule
