/* ========================================================================== */
/* crc_dpi.c : zlib CRC-32 for the testbench                                  */
/* ========================================================================== */

#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Bytes are read one by one because a simulator may lay out an open array
   with padding between elements. */
unsigned int thc_crc32(const svOpenArrayHandle msg)
{
    unsigned char buffer[256];
    int low = svLow(msg, 1);
    int size = svSize(msg, 1);
    uLong crc = crc32(0L, Z_NULL, 0);

    for (int i = 0; i < size; i++) {
        buffer[i % (int)sizeof(buffer)] = *(const unsigned char *)svGetArrElemPtr1(msg, low + i);
        if ((i + 1) % (int)sizeof(buffer) == 0 || i + 1 == size) {
            crc = crc32(crc, buffer, (uInt)(i % (int)sizeof(buffer)) + 1u);
        }
    }

    return (unsigned int)crc;
}

#ifdef __cplusplus
}
#endif
