// Packet buffer of four one-port banks interleaved by word
module tg_ibm_banks
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic wr_valid,
    input logic [BUF_ADDR_W-1:0] wr_addr,
    input logic [DATA_W-1:0] wr_data,

    // The reader never picks the bank being written
    input logic rd_valid,
    input logic [BUF_ADDR_W-1:0] rd_addr,
    output logic [DATA_W-1:0] rd_data
);

  localparam int unsigned ROW_W = BUF_ADDR_W - BANK_W;

  logic [DATA_W-1:0] bank_rdata[BANKS];
  logic [BANK_W-1:0] rd_bank_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;
    logic [ROW_W-1:0] bank_row;

    assign bank_write = wr_valid && (wr_addr[BANK_W-1:0] == BANK_W'(bank));
    assign bank_read  = rd_valid && (rd_addr[BANK_W-1:0] == BANK_W'(bank));
    assign bank_row   = bank_write ? wr_addr[BUF_ADDR_W-1:BANK_W] : rd_addr[BUF_ADDR_W-1:BANK_W];

    tg_ram_1p #(
        .WIDTH(DATA_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk(clk),
        .ram_en(bank_write || bank_read),
        .ram_write(bank_write),
        .ram_addr(bank_row),
        .ram_wdata(wr_data),
        .ram_rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
    end else if (rd_valid) begin
      rd_bank_q <= rd_addr[BANK_W-1:0];
    end
  end

  assign rd_data = bank_rdata[rd_bank_q];

endmodule
