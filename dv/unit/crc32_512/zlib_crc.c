/* zlib reference for the CRC-32 testbench */

#include <zlib.h>

/* Verilator builds this file as C++, so keep the DPI name unmangled */
#ifdef __cplusplus
extern "C"
#endif
unsigned int tb_zlib_crc32_byte(unsigned int crc, unsigned char value)
{
    return (unsigned int)crc32(crc, &value, 1);
}
