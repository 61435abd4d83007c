// One-port RAM with a registered read, one access a cycle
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

`ifdef TG_RAM_MACROS
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 128;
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
    logic [ROW_SEL_W-1:0] row_sel;
    logic [ROW_SEL_W-1:0] row_sel_q;

    assign wdata_padded = {{(TILE_COLS * MACRO_WIDTH - WIDTH) {1'b0}}, ram_wdata};
    if (TILE_ROWS > 1) begin : g_rows
      assign row_sel = ROW_SEL_W'(ram_addr >> 8);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    always_ff @(posedge clk) begin
      if (ram_en) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        fakeram_256x128 u_macro (
            .clk(clk),
            .ce_in(ram_en && (row_sel == ROW_SEL_W'(row))),
            .we_in(ram_write),
            .addr_in(ram_addr[7:0]),
            .wd_in(wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign ram_rdata = tile_rdata[row_sel_q][WIDTH-1:0];
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_en) begin
        if (ram_write) begin
          mem[ram_addr] <= ram_wdata;
        end else begin
          ram_rdata <= mem[ram_addr];
        end
      end
    end
  end

endmodule
