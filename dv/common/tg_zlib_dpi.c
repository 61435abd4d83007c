/* zlib's CRC-32 for the testbenches */
#include <stdint.h>
#include <zlib.h>

#define TG_ZLIB_BUFFER_BYTES 16384u

#ifdef __cplusplus
extern "C" {
#endif

unsigned int tg_zlib_crc32(const unsigned char *data, unsigned int len)
{
    if (len > TG_ZLIB_BUFFER_BYTES)
        return 0xFFFFFFFFu;
    return (unsigned int)crc32(0L, data, len);
}

#ifdef __cplusplus
}
#endif
