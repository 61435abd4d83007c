// Packet buffer of four one-port banks interleaved by word
module tg_ibm_banks
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic write_valid,
    input logic [BUF_ADDR_W-1:0] write_addr,
    input logic [DATA_W-1:0] write_data,

    // The reader never picks the bank being written
    input logic read_valid,
    input logic [BUF_ADDR_W-1:0] read_addr,
    output logic [DATA_W-1:0] read_data
);

  localparam int unsigned ROW_W = BUF_ADDR_W - BANK_W;

  logic [DATA_W-1:0] bank_rdata  [BANKS];
  logic [BANK_W-1:0] read_bank_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;
    logic [ROW_W-1:0] bank_row;

    assign bank_write = write_valid && (write_addr[BANK_W-1:0] == BANK_W'(bank));
    assign bank_read = read_valid && (read_addr[BANK_W-1:0] == BANK_W'(bank));
    assign bank_row = bank_write ? write_addr[BUF_ADDR_W-1:BANK_W] : read_addr[BUF_ADDR_W-1:BANK_W];

    tg_ram_1p #(
        .WIDTH(DATA_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk(clk),
        .ram_en(bank_write || bank_read),
        .ram_write(bank_write),
        .ram_addr(bank_row),
        .ram_wdata(write_data),
        .ram_rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= '0;
    end else if (read_valid) begin
      read_bank_q <= read_addr[BANK_W-1:0];
    end
  end

  assign read_data = bank_rdata[read_bank_q];

endmodule
