// Two-port RAM, one write and one registered read a cycle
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

`ifdef TG_RAM_MACROS
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam bit USE_MACRO = (WIDTH * DEPTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef TG_RAM_MACROS
    logic [TILE_ROWS-1:0][TILE_COLS*MACRO_WIDTH-1:0] tile_rdata;
    logic [TILE_COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [ROW_SEL_W-1:0] wrow_sel;
    logic [ROW_SEL_W-1:0] rrow_sel;
    logic [ROW_SEL_W-1:0] rrow_sel_q;

    assign wdata_padded = {{(TILE_COLS * MACRO_WIDTH - WIDTH) {1'b0}}, ram_wdata};
    if (TILE_ROWS > 1) begin : g_rows
      assign wrow_sel = ROW_SEL_W'(ram_waddr >> 7);
      assign rrow_sel = ROW_SEL_W'(ram_raddr >> 7);
    end else begin : g_one_row
      assign wrow_sel = '0;
      assign rrow_sel = '0;
    end

    always_ff @(posedge clk) begin
      if (ram_read) begin
        rrow_sel_q <= rrow_sel;
      end
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk(clk),
            .rclk(clk),
            .wen_in(ram_write && (wrow_sel == ROW_SEL_W'(row))),
            .waddr_in(ram_waddr[6:0]),
            .wdata_in(wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in({MACRO_WIDTH{1'b1}}),
            .ren_in(ram_read && (rrow_sel == ROW_SEL_W'(row))),
            .raddr_in(ram_raddr[6:0]),
            .rdata_out(tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign ram_rdata = tile_rdata[rrow_sel_q][WIDTH-1:0];
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_write) begin
        mem[ram_waddr] <= ram_wdata;
      end
    end

    // Read during a write to the same address returns the old word
    always_ff @(posedge clk) begin
      if (ram_read) begin
        ram_rdata <= mem[ram_raddr];
      end
    end
  end

endmodule
