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

  logic [HASH_W-1:0] crc;
  // The low half of the product is the fraction that the shift drops
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HASH_W+INDEX_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Key bits enter most significant first. Synthesis flattens the chain
  // into one XOR tree per output bit
  always_comb begin
    crc = SEED;
    for (int bit_index = KEY_W - 1; bit_index >= 0; bit_index--) begin
      if (crc[HASH_W-1] ^ hash_key[bit_index]) begin
        crc = {crc[HASH_W-2:0], 1'b0} ^ POLY;
      end else begin
        crc = {crc[HASH_W-2:0], 1'b0};
      end
    end
  end

  // Index = crc * BUCKETS / 2^16, a constant multiply
  assign product = (HASH_W + INDEX_W)'(crc) * (HASH_W + INDEX_W)'(BUCKETS_CONST);
  assign hash_index = product[HASH_W+:INDEX_W];

endmodule
