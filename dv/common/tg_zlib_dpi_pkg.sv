// zlib's CRC-32 through DPI-C
package tg_zlib_dpi_pkg;

  localparam int unsigned ZLIB_BUFFER_BYTES = 16384;

  typedef byte unsigned tg_zlib_buffer_t[ZLIB_BUFFER_BYTES];

  import "DPI-C" function int unsigned tg_zlib_crc32(
    input byte unsigned data[ZLIB_BUFFER_BYTES],
    input int unsigned  len
  );

endpackage
