/* Seeded random numbers for tests and generators */

#ifndef ARD_RAND_H
#define ARD_RAND_H

#include <stdint.h>

/* splitmix64, so a seed gives the same sequence on every host */
typedef struct ard_rand {
    uint64_t state;
} ard_rand;

static inline void ard_rand_seed(ard_rand *rand, uint64_t seed)
{
    rand->state = seed;
}

static inline uint64_t ard_rand_next(ard_rand *rand)
{
    uint64_t z = (rand->state += 0x9e3779b97f4a7c15ull);

    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
}

/* Uniform in 0 .. bound - 1 (bound > 0) */
static inline uint32_t ard_rand_below(ard_rand *rand, uint32_t bound)
{
    return (uint32_t)(((ard_rand_next(rand) >> 32) * (uint64_t)bound) >> 32);
}

#endif
