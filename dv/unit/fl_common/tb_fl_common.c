/* ============================================================================
 * tb_fl_common.c : reference CRCs for the common cell testbench
 * ============================================================================ */

#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define TB_MAX_BYTES 32

static void tb_unpack(const svBitVecVal *data, int bytes, unsigned char *out)
{
    for (int k = 0; k < bytes; k++) {
        out[k] = (unsigned char)(data[k / 4] >> (8 * (k % 4)));
    }
}

/* zlib keeps the finished (inverted) CRC between calls */
uint32_t tb_zlib_crc32(uint32_t crc, const svBitVecVal *data, int bytes)
{
    unsigned char buffer[TB_MAX_BYTES];

    if (bytes < 0 || bytes > TB_MAX_BYTES) {
        return 0;
    }
    tb_unpack(data, bytes, buffer);
    return (uint32_t)crc32((uLong)crc, buffer, (uInt)bytes);
}

/* CRC-16 with polynomial 0x1021, seed 0xFFFF, no reflection, no final XOR */
uint32_t tb_crc16_ccitt(const svBitVecVal *data, int bytes)
{
    static uint16_t table[256];
    static int table_ready = 0;
    unsigned char buffer[TB_MAX_BYTES];
    uint16_t crc = 0xFFFF;

    if (!table_ready) {
        for (int value = 0; value < 256; value++) {
            uint16_t entry = (uint16_t)(value << 8);
            for (int bit = 0; bit < 8; bit++) {
                entry = (entry & 0x8000) ? (uint16_t)((entry << 1) ^ 0x1021) : (uint16_t)(entry << 1);
            }
            table[value] = entry;
        }
        table_ready = 1;
    }
    if (bytes < 0 || bytes > TB_MAX_BYTES) {
        return 0;
    }
    tb_unpack(data, bytes, buffer);
    for (int k = 0; k < bytes; k++) {
        crc = (uint16_t)((crc << 8) ^ table[((crc >> 8) ^ buffer[k]) & 0xFF]);
    }
    return crc;
}

#ifdef __cplusplus
}
#endif
