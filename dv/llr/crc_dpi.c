/* =============================================================================
 * crc_dpi.c : zlib crc32 of a flit message for the testbench
 * ========================================================================== */

#include <stdint.h>
#include <zlib.h>

#define MSG_BYTES 122

#ifdef __cplusplus
extern "C" {
#endif

/* The message arrives as a packed 976-bit vector in 32-bit words, word 0 holding
 * bits 31:0, so byte i of the message is bits 8i+7:8i. */
uint32_t llr_crc32_ref(const uint32_t *msg)
{
    unsigned char bytes[MSG_BYTES];

    for (int i = 0; i < MSG_BYTES; i++) {
        bytes[i] = (unsigned char)(msg[i / 4] >> (8 * (i % 4)));
    }
    return (uint32_t)crc32(0L, bytes, MSG_BYTES);
}

#ifdef __cplusplus
}
#endif
