// CRC-16 bucket hash with a multiply-and-shift bucket index
module tg_hash #(
    parameter int unsigned KEY_W = 60,
    parameter logic [15:0] POLY = 16'h1021,
    parameter logic [15:0] SEED = 16'hFFFF,
    parameter int unsigned BUCKETS = 1280,
    parameter int unsigned INDEX_W = 11
) (
    input  logic [  KEY_W-1:0] hash_key,
    output logic [INDEX_W-1:0] hash_index
);

  localparam int unsigned HASH_W = 16;
  localparam logic [INDEX_W-1:0] BUCKETS_CONST = INDEX_W'(BUCKETS);

  // Key bits that each CRC bit depends on, with the seed's share in the top
  // bit. We run the serial CRC (key bits most significant first) on these
  // masks once at elaboration. Written as a loop of shifts, the CRC came out
  // of synthesis as XOR chains over 30 gates deep on the receive-to-lookup
  // path, where a masked reduction per bit gives a balanced tree.
  typedef logic [HASH_W-1:0][KEY_W:0] crc_terms_t;

  function automatic crc_terms_t crc_terms();
    crc_terms_t terms;
    logic [KEY_W:0] feedback;
    for (int crc_bit = 0; crc_bit < HASH_W; crc_bit++) begin
      terms[crc_bit] = '0;
      terms[crc_bit][KEY_W] = SEED[crc_bit];
    end
    for (int bit_index = KEY_W - 1; bit_index >= 0; bit_index--) begin
      feedback = terms[HASH_W-1];
      feedback[bit_index] = !feedback[bit_index];
      for (int crc_bit = HASH_W - 1; crc_bit > 0; crc_bit--) begin
        terms[crc_bit] = terms[crc_bit-1] ^ (POLY[crc_bit] ? feedback : '0);
      end
      terms[0] = POLY[0] ? feedback : '0;
    end
    return terms;
  endfunction

  localparam crc_terms_t CRC_TERMS = crc_terms();

  logic [HASH_W-1:0] crc;
  // The low half of the product is the fraction that the shift drops
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HASH_W+INDEX_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar crc_bit = 0; crc_bit < HASH_W; crc_bit++) begin : g_crc
    assign crc[crc_bit] = (^(hash_key & CRC_TERMS[crc_bit][KEY_W-1:0])) ^ CRC_TERMS[crc_bit][KEY_W];
  end

  // Index = crc * BUCKETS / 2^16, a constant multiply
  assign product = (HASH_W + INDEX_W)'(crc) * (HASH_W + INDEX_W)'(BUCKETS_CONST);
  assign hash_index = product[HASH_W+:INDEX_W];

endmodule
