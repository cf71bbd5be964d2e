/* Bit vector helpers */

#ifndef ARD_BITS_H
#define ARD_BITS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Vectors are arrays of 32-bit words, bit k in word k / 32 at bit k % 32,
 * the same order as the TBL_DATA staging words. */

#define ARD_WORDS(bits) (((bits) + 31) / 32)

void ard_bits_put(uint32_t *vec, unsigned lsb, unsigned width, uint64_t value);
uint64_t ard_bits_get(const uint32_t *vec, unsigned lsb, unsigned width);

/* Store n bytes with bytes[0] as the most significant byte, as addresses
 * are laid out in the key (SRC[127:120] is the first address byte). */
void ard_bits_put_be(uint32_t *vec, unsigned lsb, const uint8_t *bytes,
                     unsigned n);
void ard_bits_get_be(const uint32_t *vec, unsigned lsb, uint8_t *bytes,
                     unsigned n);

/* MSB-first hex of a width-bit vector: (width + 3) / 4 digits and a NUL */
void ard_bits_to_hex(const uint32_t *vec, unsigned width, char *text);

/* Parse MSB-first hex into a zeroed vector of width bits; returns 0 when
 * the digit count is exactly (width + 3) / 4 and every digit is valid. */
int ard_bits_from_hex(const char *text, unsigned width, uint32_t *vec);

#ifdef __cplusplus
}
#endif

#endif
