/* Flow keys that share candidate buckets */

#include "ftab_keys.h"

#include <string.h>

#define CANON_BYTES 38
#define MAX_VARS 320
#define COMBO_WORDS ((MAX_VARS + 63) / 64)
#define TRIES_PER_KEY 64

/* Hash bits that decide a table's bucket, salt carries included */
#define LOW_BITS 0x3FFull
#define HIGH_BITS 0x3FFFFFFull

/* A key bit, or a pair of bits that change together (echo identifier) */
typedef struct variable {
    unsigned pos[2];
    unsigned n;
} variable;

typedef struct combo {
    uint64_t bits[COMBO_WORDS];
} combo;

static int get_bit(const uint8_t *bytes, unsigned pos)
{
    return (bytes[pos / 8] >> (pos % 8)) & 1;
}

static void flip_bit(uint8_t *bytes, unsigned pos)
{
    bytes[pos / 8] ^= (uint8_t)(1u << (pos % 8));
}

static int is_echo(const ard_flow_key *key)
{
    return (key->fam == 0 && key->proto == ARD_PROTO_ICMP) ||
           (key->fam == 1 && key->proto == ARD_PROTO_ICMPV6);
}

static unsigned get_field(const uint8_t *bytes, unsigned lsb, unsigned width)
{
    unsigned value = 0;
    unsigned i;

    for (i = 0; i < width; i++)
        value |= (unsigned)get_bit(bytes, lsb + i) << i;
    return value;
}

/* Flow key of canonical bytes, low endpoint as source */
static void decode(const uint8_t *canon, const ard_flow_key *base,
                   ard_flow_key *key)
{
    unsigned k;

    *key = *base;
    memset(key->src, 0, sizeof(key->src));
    memset(key->dst, 0, sizeof(key->dst));
    for (k = 0; k < 128; k++) {
        key->src[15 - k / 8] |=
            (uint8_t)(get_bit(canon, ARD_CK_LOADDR_LSB + k) << (k % 8));
        key->dst[15 - k / 8] |=
            (uint8_t)(get_bit(canon, ARD_CK_HIADDR_LSB + k) << (k % 8));
    }
    key->sport = (uint16_t)get_field(canon, ARD_CK_LOPORT_LSB, 16);
    if (!is_echo(base))
        key->dport = (uint16_t)get_field(canon, ARD_CK_HIPORT_LSB, 16);
}

static uint64_t hash_bits(const uint8_t *canon, unsigned tables)
{
    uint64_t mask1 = 0;
    uint64_t mask2 = 0;

    if (tables & 1)
        mask1 |= LOW_BITS;
    if (tables & 2)
        mask1 |= HIGH_BITS;
    if (tables & 4)
        mask2 |= LOW_BITS;
    if (tables & 8)
        mask2 |= HIGH_BITS;
    return ((uint64_t)ard_crc32(canon, CANON_BYTES) & mask1) |
           (((uint64_t)ard_crc32c(canon, CANON_BYTES) & mask2) << 32);
}

/* Address bits below the top one of each endpoint, and the ports */
static unsigned variables(const ard_flow_key *base, variable *vars)
{
    unsigned first = base->fam ? 0 : 96;
    unsigned n = 0;
    unsigned k;

    for (k = first; k < 127; k++) {
        vars[n].pos[0] = ARD_CK_LOADDR_LSB + k;
        vars[n++].n = 1;
        vars[n].pos[0] = ARD_CK_HIADDR_LSB + k;
        vars[n++].n = 1;
    }
    for (k = 0; k < 16; k++) {
        if (is_echo(base)) {
            vars[n].pos[0] = ARD_CK_LOPORT_LSB + k;
            vars[n].pos[1] = ARD_CK_HIPORT_LSB + k;
            vars[n++].n = 2;
        } else {
            vars[n].pos[0] = ARD_CK_LOPORT_LSB + k;
            vars[n++].n = 1;
            vars[n].pos[0] = ARD_CK_HIPORT_LSB + k;
            vars[n++].n = 1;
        }
    }
    return n;
}

static void apply(uint8_t *canon, const variable *v)
{
    unsigned i;

    for (i = 0; i < v->n; i++)
        flip_bit(canon, v->pos[i]);
}

static int same_buckets(const ard_flow_key *a, const ard_flow_key *b,
                        unsigned tables, uint32_t salt0, uint32_t salt1)
{
    uint8_t bytes[CANON_BYTES];
    unsigned x[ARD_FT_TABLES];
    unsigned y[ARD_FT_TABLES];
    unsigned t;

    ard_canon_flow_key(a, bytes);
    ard_buckets(bytes, salt0, salt1, x);
    ard_canon_flow_key(b, bytes);
    ard_buckets(bytes, salt0, salt1, y);
    for (t = 0; t < ARD_FT_TABLES; t++) {
        if (((tables >> t) & 1) && x[t] != y[t])
            return 0;
    }
    return 1;
}

static int same_key(const ard_flow_key *a, const ard_flow_key *b)
{
    uint8_t x[CANON_BYTES];
    uint8_t y[CANON_BYTES];

    ard_canon_flow_key(a, x);
    ard_canon_flow_key(b, y);
    return memcmp(x, y, CANON_BYTES) == 0;
}

void ftab_keys_random(unsigned fam, unsigned proto, ard_rand *rand,
                      ard_flow_key *key)
{
    unsigned i;

    memset(key, 0, sizeof(*key));
    key->fam = fam;
    key->proto = (uint8_t)proto;
    for (i = 0; i < 16; i++) {
        key->src[i] = (uint8_t)ard_rand_next(rand);
        key->dst[i] = (uint8_t)ard_rand_next(rand);
    }
    if (fam == 0) {
        memset(key->src + 4, 0, 12);
        memset(key->dst + 4, 0, 12);
    }

    /* Top address bit orders the endpoints */
    key->src[0] &= 0x7f;
    key->dst[0] |= 0x80;
    key->sport = (uint16_t)ard_rand_next(rand);
    key->dport = (uint16_t)ard_rand_next(rand);
    if ((fam == 0 && proto == ARD_PROTO_ICMP) ||
        (fam == 1 && proto == ARD_PROTO_ICMPV6))
        key->dport = fam ? 128u << 8 : 8u << 8;
}

int ftab_keys_share(const ard_flow_key *base, unsigned tables,
                    uint32_t salt0, uint32_t salt1, ard_rand *rand,
                    ard_flow_key *out, unsigned count)
{
    static variable vars[MAX_VARS];
    static uint64_t pivot_vec[64];
    static combo pivot_combo[64];
    static combo kernel[MAX_VARS];
    uint8_t canon[CANON_BYTES];
    uint64_t base_hash;
    unsigned nvars = variables(base, vars);
    unsigned nkernel = 0;
    unsigned found = 0;
    unsigned tries;
    int has_pivot[64];
    unsigned v;

    ard_canon_flow_key(base, canon);
    base_hash = hash_bits(canon, tables);
    memset(has_pivot, 0, sizeof(has_pivot));

    /* Kernel of the linear part over the key variables */
    for (v = 0; v < nvars; v++) {
        uint64_t vec;
        combo c;
        unsigned bit;
        int pivoted = 0;

        apply(canon, &vars[v]);
        vec = hash_bits(canon, tables) ^ base_hash;
        apply(canon, &vars[v]);
        memset(&c, 0, sizeof(c));
        c.bits[v / 64] |= 1ull << (v % 64);

        /* Reduce by the pivots, lowest bit first */
        for (bit = 0; bit < 64 && vec && !pivoted; bit++) {
            unsigned w;

            if (!((vec >> bit) & 1))
                continue;
            if (!has_pivot[bit]) {
                has_pivot[bit] = 1;
                pivot_vec[bit] = vec;
                pivot_combo[bit] = c;
                pivoted = 1;
                continue;
            }
            vec ^= pivot_vec[bit];
            for (w = 0; w < COMBO_WORDS; w++)
                c.bits[w] ^= pivot_combo[bit].bits[w];
        }
        if (!pivoted)
            kernel[nkernel++] = c;
    }
    if (nkernel < 8)
        return -1;

    /* Random members of the kernel, checked against the model's hash */
    for (tries = 0; found < count && tries < TRIES_PER_KEY * count; tries++) {
        uint8_t key_bytes[CANON_BYTES];
        ard_flow_key key;
        unsigned k;
        unsigned i;
        int fresh = 1;

        memcpy(key_bytes, canon, CANON_BYTES);
        for (k = 0; k < nkernel; k++) {
            if (!(ard_rand_next(rand) & 1))
                continue;
            for (v = 0; v < nvars; v++) {
                if ((kernel[k].bits[v / 64] >> (v % 64)) & 1)
                    apply(key_bytes, &vars[v]);
            }
        }
        decode(key_bytes, base, &key);
        if (same_key(&key, base))
            continue;
        for (i = 0; i < found; i++)
            fresh &= !same_key(&key, &out[i]);
        if (!fresh || !same_buckets(&key, base, tables, salt0, salt1))
            continue;
        out[found++] = key;
    }
    return found == count ? 0 : -1;
}
