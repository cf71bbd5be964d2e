/* Flow table placement at 85 % occupancy */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ard_model.h"
#include "ard_rand.h"

#define CAPACITY (ARD_FT_TABLES * ARD_FT_BUCKETS * ARD_FT_WAYS)
#define TIMEOUT_US 3600000000u

static void random_key(ard_rand *rand, ard_flow_key *key)
{
    uint32_t src = (uint32_t)ard_rand_next(rand);
    uint32_t dst = (uint32_t)ard_rand_next(rand);

    memset(key, 0, sizeof(*key));
    key->src[0] = (uint8_t)(src >> 24);
    key->src[1] = (uint8_t)(src >> 16);
    key->src[2] = (uint8_t)(src >> 8);
    key->src[3] = (uint8_t)src;
    key->dst[0] = (uint8_t)(dst >> 24);
    key->dst[1] = (uint8_t)(dst >> 16);
    key->dst[2] = (uint8_t)(dst >> 8);
    key->dst[3] = (uint8_t)dst;
    key->sport = (uint16_t)ard_rand_next(rand);
    key->dport = (uint16_t)ard_rand_next(rand);
    key->proto = ard_rand_below(rand, 2) ? 6 : 17;
}

int main(int argc, char **argv)
{
    unsigned long churn = argc > 1 ? strtoul(argv[1], NULL, 0) : 1000000ul;
    unsigned target = (unsigned)(CAPACITY * 85ull / 100);
    ard_flow_key *held = malloc(CAPACITY * sizeof(*held));
    ard_model *m = ard_model_new(NULL);
    unsigned count = 0;
    unsigned long inserts = 0;
    unsigned long full = 0;
    unsigned long other = 0;
    unsigned long step;
    unsigned long next_report = 200000;
    ard_rand rand;
    double rate;

    if (!held || !m) {
        fprintf(stderr, "out of memory\n");
        return 1;
    }
    ard_rand_seed(&rand, 85);
    printf("placement: %u tables x %u buckets x %u ways, holding %u keys "
           "(85 %%), %lu churn inserts\n",
           ARD_FT_TABLES, ARD_FT_BUCKETS, ARD_FT_WAYS, target, churn);

    /* Fill to the target, then delete an old key and insert a new one;
     * a key that finds all four candidates full is not held, so another
     * one is tried to keep the occupancy */
    for (step = 0; inserts < churn || count < target; step++) {
        ard_flow_key key;
        unsigned status;

        if (count >= target) {
            unsigned victim = ard_rand_below(&rand, count);

            if (ard_model_flow_delete(m, &held[victim], NULL, NULL) !=
                ARD_CS_DONE) {
                fprintf(stderr, "delete of a held key failed\n");
                return 1;
            }
            held[victim] = held[--count];
        }
        while (count < target) {
            random_key(&rand, &key);
            status = ard_model_flow_insert(
                m, &key,
                key.proto == 6 ? ARD_ST_ESTABLISHED : ARD_ST_UDP_REPLIED,
                TIMEOUT_US, 0, NULL);
            if (step > 0 && count + 1 >= target)
                inserts++;
            if (status == ARD_CS_DONE) {
                held[count++] = key;
            } else if (status == ARD_CS_TABLE_FULL) {
                if (count + 1 >= target)
                    full++;
            } else {
                other++;
            }
        }
        if (inserts >= next_report) {
            printf("  %lu inserts at 85 %%, %lu found four full buckets\n",
                   inserts, full);
            next_report += 200000;
        }
    }

    if (ard_model_flow_live(m) != count) {
        fprintf(stderr, "model holds %u live entries, expected %u\n",
                ard_model_flow_live(m), count);
        return 1;
    }
    rate = inserts ? (double)full / (double)inserts : 1.0;
    printf("placement: %lu of %lu inserts at 85 %% occupancy found all four "
           "candidates full (%.2f in 10,000), %lu other statuses\n",
           full, inserts, rate * 10000.0, other);
    printf("placement: target below 1 in 1,000: %s\n",
           rate < 0.001 && other == 0 ? "met" : "MISSED");
    printf("%u passed, %u failed\n", rate < 0.001 && other == 0 ? 1 : 0,
           rate < 0.001 && other == 0 ? 0 : 1);
    ard_model_free(m);
    free(held);
    return rate < 0.001 && other == 0 ? 0 : 1;
}
