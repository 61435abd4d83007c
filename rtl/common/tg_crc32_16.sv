// Ethernet CRC-32 over up to 16 bytes of a word, byte 0 first
module tg_crc32_16 (
    input  logic [ 31:0] crc_in,
    input  logic [127:0] crc_data,
    input  logic [  4:0] crc_nbytes,
    output logic [ 31:0] crc_out
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned BLOCK_BYTES = 4;
  localparam int unsigned BLOCKS = 4;

  // Feedback of one to four bytes. After r bytes the register holds its own
  // upper bits shifted down by 8r, XOR a linear function of the low 8r bits
  // of (register XOR data); these masks give that function, one per output
  // bit, over those low bits.
  typedef logic [BLOCK_BYTES:1][CRC_W-1:0][CRC_W-1:0] feedback_t;

  function automatic feedback_t feedback_terms();
    feedback_t terms;
    logic [CRC_W-1:0][CRC_W-1:0] value;
    logic [CRC_W-1:0] low;
    for (int bytes = 1; bytes <= BLOCK_BYTES; bytes++) begin
      for (int crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin
        value[crc_bit] = '0;
        if (crc_bit < 8 * bytes) begin
          value[crc_bit][crc_bit] = 1'b1;
        end
      end
      for (int step = 0; step < 8 * bytes; step++) begin
        low = value[0];
        for (int crc_bit = 0; crc_bit < CRC_W - 1; crc_bit++) begin
          value[crc_bit] = value[crc_bit+1] ^ (POLY_REFLECTED[crc_bit] ? low : '0);
        end
        value[CRC_W-1] = POLY_REFLECTED[CRC_W-1] ? low : '0;
      end
      terms[bytes] = value;
    end
    return terms;
  endfunction

  localparam feedback_t FEEDBACK = feedback_terms();

  function automatic logic [CRC_W-1:0] advance(logic [CRC_W-1:0] crc, logic [CRC_W-1:0] data,
                                               int unsigned bytes);
    logic [CRC_W-1:0] mixed;
    logic [CRC_W-1:0] low;
    logic [CRC_W-1:0] result;
    mixed = crc ^ data;
    low   = '0;
    for (int index = 0; index < 8 * bytes; index++) begin
      low[index] = mixed[index];
    end
    result = (bytes == BLOCK_BYTES) ? '0 : crc >> (8 * bytes);
    for (int crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin
      result[crc_bit] = result[crc_bit] ^ (^(low & FEEDBACK[bytes][crc_bit]));
    end
    return result;
  endfunction

  // Whole blocks in a chain, and up to three bytes past each. Written as a
  // byte-serial loop, the step came out of synthesis as XOR chains about 40
  // gates deep, the latest path of the receive MAC; four balanced block steps
  // cost the CRC some area and cut its depth well below that.
  logic [BLOCKS:0][CRC_W-1:0] crc_block;
  logic [16:0][31:0] crc_after;

  assign crc_block[0] = crc_in;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    assign crc_block[block+1] = advance(crc_block[block], crc_data[block*32+:32], BLOCK_BYTES);
    assign crc_after[block*BLOCK_BYTES] = crc_block[block];
    for (genvar bytes = 1; bytes < BLOCK_BYTES; bytes++) begin : g_tap
      assign crc_after[block*BLOCK_BYTES+bytes] = advance(
          crc_block[block], crc_data[block*32+:32], bytes
      );
    end
  end
  assign crc_after[16] = crc_block[BLOCKS];

  always_comb begin
    if (crc_nbytes > 5'd16) begin
      crc_out = crc_after[16];
    end else begin
      crc_out = crc_after[crc_nbytes];
    end
  end

endmodule
