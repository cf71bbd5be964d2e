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

/* Placement alone, for comparing geometries over one key sequence. Each
 * way holds the index of its key in the held list. */
typedef struct geometry {
    const char *name;
    unsigned tables;
    unsigned buckets;
    unsigned ways;
} geometry;

typedef struct place {
    unsigned table;
    unsigned bucket;
    unsigned way;
} place;

static void candidates(const geometry *g, const ard_flow_key *key,
                       unsigned *bucket)
{
    uint8_t bytes[38];
    uint32_t first;
    uint32_t second;

    ard_canon_flow_key(key, bytes);
    if (g->tables == ARD_FT_TABLES && g->buckets == ARD_FT_BUCKETS) {
        ard_buckets(bytes, ARD_SALT0_RESET, ARD_SALT1_RESET, bucket);
        return;
    }

    /* Two tables, one salted hash each */
    first = ard_crc32(bytes, 38) + ARD_SALT0_RESET;
    second = ard_crc32c(bytes, 38) + ARD_SALT1_RESET;
    bucket[0] = first % g->buckets;
    bucket[1] = second % g->buckets;
}

static double compare_geometry(const geometry *g, unsigned long churn,
                               unsigned long *full_out,
                               unsigned long *inserts_out)
{
    unsigned capacity = g->tables * g->buckets * g->ways;
    unsigned target = (unsigned)(capacity * 85ull / 100);
    unsigned *way_key = malloc((size_t)capacity * sizeof(*way_key));
    unsigned *live = calloc((size_t)g->tables * g->buckets, sizeof(*live));
    place *where = malloc((size_t)capacity * sizeof(*where));
    unsigned long inserts = 0;
    unsigned long full = 0;
    unsigned count = 0;
    ard_rand rand;

    if (!way_key || !live || !where) {
        fprintf(stderr, "out of memory\n");
        exit(1);
    }
    ard_rand_seed(&rand, 85);

    /* Fill, then delete a random held key before every insert */
    while (inserts < churn) {
        unsigned bucket[ARD_FT_TABLES];
        unsigned best = g->tables;
        unsigned best_live = g->ways;
        ard_flow_key key;
        unsigned t;

        if (count >= target) {
            unsigned victim = ard_rand_below(&rand, count);
            place gone = where[victim];
            unsigned cell = gone.table * g->buckets + gone.bucket;
            unsigned last_way = --live[cell];
            size_t base = (size_t)cell * g->ways;

            /* Keep each bucket's live ways packed at the front */
            way_key[base + gone.way] = way_key[base + last_way];
            where[way_key[base + gone.way]].way = gone.way;
            where[victim] = where[--count];
            way_key[((size_t)where[victim].table * g->buckets +
                     where[victim].bucket) * g->ways + where[victim].way] =
                victim;
        }

        random_key(&rand, &key);
        candidates(g, &key, bucket);
        for (t = 0; t < g->tables; t++) {
            unsigned n = live[t * g->buckets + bucket[t]];

            if (n < best_live) {
                best = t;
                best_live = n;
            }
        }
        if (count + 1 >= target)
            inserts++;
        if (best == g->tables) {
            if (count + 1 >= target)
                full++;
            continue;
        }
        where[count].table = best;
        where[count].bucket = bucket[best];
        where[count].way = live[best * g->buckets + bucket[best]]++;
        way_key[((size_t)best * g->buckets + bucket[best]) * g->ways +
                where[count].way] = count;
        count++;
    }
    free(way_key);
    free(live);
    free(where);
    *full_out = full;
    *inserts_out = inserts;
    return (double)full / (double)inserts;
}

int main(int argc, char **argv)
{
    static const geometry geometries[] = {
        {"chosen, 4 tables x 1K buckets x 8 ways", ARD_FT_TABLES,
         ARD_FT_BUCKETS, ARD_FT_WAYS},
        {"requirements, 2 tables x 4K buckets x 4 ways", 2, 4096, 4},
    };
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

    /* Compare both geometries with emptier-bucket inserts */
    for (step = 0; step < sizeof(geometries) / sizeof(geometries[0]);
         step++) {
        unsigned long geometry_full;
        unsigned long geometry_inserts;
        double geometry_rate = compare_geometry(
            &geometries[step], churn, &geometry_full, &geometry_inserts);

        printf("geometry %s: %lu of %lu inserts at 85 %% found every "
               "candidate full (%.2f in 10,000)\n",
               geometries[step].name, geometry_full, geometry_inserts,
               geometry_rate * 10000.0);

        /* The chosen geometry must give the model's own figure */
        if (step == 0 && (geometry_full != full || geometry_inserts != inserts)) {
            printf("placement: chosen geometry gives %lu of %lu, the model "
                   "%lu of %lu\n",
                   geometry_full, geometry_inserts, full, inserts);
            other++;
        }
    }
    printf("placement: target below 1 in 1,000: %s\n",
           rate < 0.001 && other == 0 ? "met" : "MISSED");
    printf("%u passed, %u failed\n", rate < 0.001 && other == 0 ? 1 : 0,
           rate < 0.001 && other == 0 ? 0 : 1);
    ard_model_free(m);
    free(held);
    return rate < 0.001 && other == 0 ? 0 : 1;
}
