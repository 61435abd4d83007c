// Two-port RAM model for the proofs, narrowed like the one-port model
`ifndef TG_FORMAL_TAG_W
`define TG_FORMAL_TAG_W 4
`endif
`ifndef TG_FORMAL_RAM_ROWS
`define TG_FORMAL_RAM_ROWS 32
`endif

module tg_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic ram_write,
    input logic [ADDR_W-1:0] ram_waddr,
    input logic [WIDTH-1:0] ram_wdata,
    input logic ram_read,
    input logic [ADDR_W-1:0] ram_raddr,
    output logic [WIDTH-1:0] ram_rdata
);

  localparam int unsigned DATA_W = tg_pkg::DATA_W;
  localparam int unsigned TAG_W = (WIDTH < DATA_W) ? WIDTH : `TG_FORMAL_TAG_W;
  localparam int unsigned SIDE_W = (WIDTH > DATA_W) ? WIDTH - DATA_W : 1;
  localparam int unsigned ROWS = (DEPTH < `TG_FORMAL_RAM_ROWS) ? DEPTH : `TG_FORMAL_RAM_ROWS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [ TAG_W-1:0] tag_mem [ROWS];
  logic [SIDE_W-1:0] side_mem[ROWS];
  logic [ TAG_W-1:0] tag_q;
  logic [SIDE_W-1:0] side_q;

  always_ff @(posedge clk) begin
    if (ram_write) begin
      tag_mem[ROW_W'(ram_waddr)] <= ram_wdata[TAG_W-1:0];
      if (WIDTH > DATA_W) begin
        side_mem[ROW_W'(ram_waddr)] <= SIDE_W'(ram_wdata >> DATA_W);
      end
    end
  end

  // Read during a write to the same address returns the old word
  always_ff @(posedge clk) begin
    if (ram_read) begin
      tag_q  <= tag_mem[ROW_W'(ram_raddr)];
      side_q <= side_mem[ROW_W'(ram_raddr)];
    end
  end

  always_comb begin
    ram_rdata = WIDTH'(tag_q);
    if (WIDTH > DATA_W) begin
      ram_rdata = ram_rdata | (WIDTH'(side_q) << DATA_W);
    end
  end

endmodule
