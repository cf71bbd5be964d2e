/* Bit vector helpers */

#include "ard_bits.h"

#include <ctype.h>
#include <string.h>

void ard_bits_put(uint32_t *vec, unsigned lsb, unsigned width, uint64_t value)
{
    unsigned i;

    for (i = 0; i < width; i++) {
        unsigned bit = lsb + i;
        uint32_t mask = (uint32_t)1 << (bit % 32);

        if ((value >> i) & 1)
            vec[bit / 32] |= mask;
        else
            vec[bit / 32] &= ~mask;
    }
}

uint64_t ard_bits_get(const uint32_t *vec, unsigned lsb, unsigned width)
{
    uint64_t value = 0;
    unsigned i;

    for (i = 0; i < width; i++) {
        unsigned bit = lsb + i;

        if ((vec[bit / 32] >> (bit % 32)) & 1)
            value |= (uint64_t)1 << i;
    }
    return value;
}

void ard_bits_put_be(uint32_t *vec, unsigned lsb, const uint8_t *bytes,
                     unsigned n)
{
    unsigned i;

    for (i = 0; i < n; i++)
        ard_bits_put(vec, lsb + 8 * (n - 1 - i), 8, bytes[i]);
}

void ard_bits_get_be(const uint32_t *vec, unsigned lsb, uint8_t *bytes,
                     unsigned n)
{
    unsigned i;

    for (i = 0; i < n; i++)
        bytes[i] = (uint8_t)ard_bits_get(vec, lsb + 8 * (n - 1 - i), 8);
}

void ard_bits_to_hex(const uint32_t *vec, unsigned width, char *text)
{
    static const char digits[] = "0123456789abcdef";
    unsigned count = (width + 3) / 4;
    unsigned i;

    for (i = 0; i < count; i++) {
        unsigned lsb = 4 * (count - 1 - i);
        unsigned bits = width - lsb < 4 ? width - lsb : 4;

        text[i] = digits[ard_bits_get(vec, lsb, bits)];
    }
    text[count] = '\0';
}

int ard_bits_from_hex(const char *text, unsigned width, uint32_t *vec)
{
    unsigned count = (width + 3) / 4;
    unsigned i;

    if (strlen(text) != count)
        return -1;
    memset(vec, 0, 4 * ARD_WORDS(width));
    for (i = 0; i < count; i++) {
        int c = tolower((unsigned char)text[i]);
        unsigned lsb = 4 * (count - 1 - i);
        unsigned value;

        if (c >= '0' && c <= '9')
            value = (unsigned)(c - '0');
        else if (c >= 'a' && c <= 'f')
            value = (unsigned)(c - 'a' + 10);
        else
            return -1;
        if (lsb + 4 > width && (value >> (width - lsb)) != 0)
            return -1;
        ard_bits_put(vec, lsb, width - lsb < 4 ? width - lsb : 4, value);
    }
    return 0;
}
