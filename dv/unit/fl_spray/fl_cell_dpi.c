/* ==========================================================================
 * fl_cell_dpi.c  Testbench cell checks: header CRC-16 and zlib CRC-32
 * ========================================================================== */

#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CELL_BYTES   256
#define CHECK_BYTES  10
#define CRC_BYTES    252

static void cell_bytes(const svBitVecVal *cell, uint8_t *bytes, int count)
{
    for (int i = 0; i < count; i++) {
        bytes[i] = (uint8_t)(cell[i / 4] >> (8 * (i % 4)));
    }
}

/* CRC-16, polynomial 0x1021, seed 0xFFFF, no reflection, no final XOR */
static uint16_t header_check(const uint8_t *bytes)
{
    uint16_t crc = 0xFFFF;
    for (int i = 0; i < CHECK_BYTES; i++) {
        crc ^= (uint16_t)bytes[i] << 8;
        for (int b = 0; b < 8; b++) {
            crc = (crc & 0x8000) ? (uint16_t)((crc << 1) ^ 0x1021) : (uint16_t)(crc << 1);
        }
    }
    return crc;
}

int fl_tb_hcs16(const svBitVecVal *cell)
{
    uint8_t bytes[CHECK_BYTES];
    cell_bytes(cell, bytes, CHECK_BYTES);
    return header_check(bytes);
}

unsigned int fl_tb_crc32(const svBitVecVal *cell)
{
    uint8_t bytes[CELL_BYTES];
    cell_bytes(cell, bytes, CELL_BYTES);
    return (unsigned int)crc32(0L, bytes, CRC_BYTES);
}

/* Known-answer self test of both checks, run once at the start of a bench */
int fl_tb_check_selftest(void)
{
    static const uint8_t digits[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
    uint16_t crc = 0xFFFF;
    for (int i = 0; i < 9; i++) {
        crc ^= (uint16_t)digits[i] << 8;
        for (int b = 0; b < 8; b++) {
            crc = (crc & 0x8000) ? (uint16_t)((crc << 1) ^ 0x1021) : (uint16_t)(crc << 1);
        }
    }
    if (crc != 0x29B1) {
        return 0;
    }
    return crc32(0L, digits, 9) == 0xCBF43926UL;
}

#ifdef __cplusplus
}
#endif
