// Ethernet CRC-32 over up to 16 bytes of a word, byte 0 first
module tg_crc32_16 (
    input  logic [ 31:0] crc_in,
    input  logic [127:0] crc_data,
    input  logic [  4:0] crc_nbytes,
    output logic [ 31:0] crc_out
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  // Running value after each whole byte. Synthesis flattens the chain into
  // one XOR tree per bit and count.
  logic [16:0][31:0] crc_after;

  always_comb begin
    logic [31:0] value;
    value = crc_in;
    crc_after[0] = crc_in;
    for (int byte_index = 0; byte_index < 16; byte_index++) begin
      value = value ^ {24'd0, crc_data[byte_index*8+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        value = value[0] ? ((value >> 1) ^ POLY_REFLECTED) : (value >> 1);
      end
      crc_after[byte_index+1] = value;
    end
  end

  always_comb begin
    if (crc_nbytes > 5'd16) begin
      crc_out = crc_after[16];
    end else begin
      crc_out = crc_after[crc_nbytes];
    end
  end

endmodule
