// One-port RAM model for the proofs, read in place of the RAM wrapper. A RAM
// of data words keeps the sideband above the word and the low TG_FORMAL_TAG_W
// data bits, and reads zero for the other data bits, which the harness always
// writes as zero. A RAM narrower than a data word holds no frame data and
// keeps every bit. A deeper RAM keeps TG_FORMAL_RAM_ROWS rows, addressed modulo
// that count. On the 4-port build only the egress FIFO is deeper, and its
// write address steps by one from zero, so this is exact while no proof runs
// deeper than that many cycles.
`ifndef TG_FORMAL_TAG_W
`define TG_FORMAL_TAG_W 4
`endif
`ifndef TG_FORMAL_RAM_ROWS
`define TG_FORMAL_RAM_ROWS 32
`endif

module tg_ram_1p #(
    parameter  int unsigned WIDTH  = 128,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic ram_en,
    input logic ram_write,
    input logic [ADDR_W-1:0] ram_addr,
    input logic [WIDTH-1:0] ram_wdata,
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
    if (ram_en) begin
      if (ram_write) begin
        tag_mem[ROW_W'(ram_addr)] <= ram_wdata[TAG_W-1:0];
        if (WIDTH > DATA_W) begin
          side_mem[ROW_W'(ram_addr)] <= SIDE_W'(ram_wdata >> DATA_W);
        end
      end else begin
        tag_q  <= tag_mem[ROW_W'(ram_addr)];
        side_q <= side_mem[ROW_W'(ram_addr)];
      end
    end
  end

  always_comb begin
    ram_rdata = WIDTH'(tag_q);
    if (WIDTH > DATA_W) begin
      ram_rdata = ram_rdata | (WIDTH'(side_q) << DATA_W);
    end
  end

endmodule
