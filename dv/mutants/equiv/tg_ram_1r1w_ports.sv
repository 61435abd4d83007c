// Ports of the two-port RAM wrapper, read as a black box by the equivalence scripts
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
endmodule
