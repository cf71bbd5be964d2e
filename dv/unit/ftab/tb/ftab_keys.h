/* Flow keys that share candidate buckets */

#ifndef FTAB_KEYS_H
#define FTAB_KEYS_H

#include <stdint.h>

#include "ard_model.h"
#include "ard_rand.h"

/* Tables whose candidate bucket the keys must share, one bit a table */
#define FTAB_SHARE_ALL 0xFu

/*
 * Fill out[] with count distinct keys of base's family and protocol whose
 * candidate buckets equal those of base in every table of tables, under
 * the given salts. Each key has its low endpoint as source, so its side
 * is 0. The CRCs are affine in the key bits, so the keys are base plus
 * random vectors of the kernel of that map on the address and port bits.
 * Returns 0, or -1 when not enough keys were found.
 */
int ftab_keys_share(const ard_flow_key *base, unsigned tables,
                    uint32_t salt0, uint32_t salt1, ard_rand *rand,
                    ard_flow_key *out, unsigned count);

/* A random key with its low endpoint as source */
void ftab_keys_random(unsigned fam, unsigned proto, ard_rand *rand,
                      ard_flow_key *key);

#endif
