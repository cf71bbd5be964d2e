/* Label lane test vector generator */

#include <errno.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/stat.h>

#include "ard_compile.h"
#include "ard_rand.h"

#define POOL 16

typedef struct generator {
    ard_rand rand;
    uint8_t pool[2][POOL][16];
} generator;

static void random_bytes(ard_rand *rand, uint8_t *bytes, unsigned n)
{
    unsigned i;

    for (i = 0; i < n; i++)
        bytes[i] = (uint8_t)ard_rand_next(rand);
}

/* Draw an address near one of a few bases, so prefixes overlap */
static void draw_address(generator *gen, unsigned fam, uint8_t *addr)
{
    unsigned size = fam ? 16 : 4;
    unsigned keep = ard_rand_below(&gen->rand, size + 1);
    unsigned i;

    memset(addr, 0, 16);
    memcpy(addr, gen->pool[fam][ard_rand_below(&gen->rand, POOL)], size);
    for (i = keep; i < size; i++)
        addr[i] = (uint8_t)ard_rand_next(&gen->rand);
}

static unsigned draw_length(generator *gen, unsigned fam)
{
    unsigned bits = fam ? 128 : 32;
    unsigned pick = ard_rand_below(&gen->rand, 4);

    /* Favour common lengths, keep the rest uniform */
    if (pick == 0)
        return 1 + bits;
    if (pick == 1)
        return 1 + (fam ? 48 + ard_rand_below(&gen->rand, 17)
                        : 16 + ard_rand_below(&gen->rand, 9));
    return 2 + ard_rand_below(&gen->rand, bits);
}

static int known(const ard_prefix *list, unsigned n, const ard_prefix *p)
{
    unsigned i;

    for (i = 0; i < n; i++) {
        if (ard_prefix_same(&list[i], p))
            return 1;
    }
    return 0;
}

static int add(ard_prefix *list, unsigned *n, unsigned want,
               const ard_prefix *p)
{
    ard_prefix normal = ard_prefix_normal(p);

    if (*n >= want || known(list, *n, &normal))
        return 0;
    list[(*n)++] = normal;
    return 1;
}

static int generate(generator *gen, const char *mode, unsigned want,
                    ard_prefix *list, unsigned *n)
{
    unsigned tries = 0;
    ard_prefix p;

    *n = 0;
    memset(&p, 0, sizeof(p));

    /* Wildcard and family prefixes come first in wild mode */
    if (strcmp(mode, "wild") == 0) {
        add(list, n, want, &p);
        p.len = 1;
        p.fam = 0;
        add(list, n, want, &p);
        p.fam = 1;
        add(list, n, want, &p);
    }

    while (*n < want) {
        if (++tries > 1000u * want + 100000u) {
            fprintf(stderr, "ard_lblgen: could not draw %u distinct prefixes "
                            "in mode %s\n",
                    want, mode);
            return -1;
        }
        memset(&p, 0, sizeof(p));
        if (strcmp(mode, "v4") == 0) {
            p.fam = 0;
        } else if (strcmp(mode, "v6") == 0) {
            p.fam = 1;
        } else {
            p.fam = ard_rand_below(&gen->rand, 2);
        }

        if (strcmp(mode, "nested") == 0) {
            /* A chain of prefixes along one address */
            unsigned bits = p.fam ? 128 : 32;
            unsigned len = 1 + ard_rand_below(&gen->rand, 8);

            draw_address(gen, p.fam, p.addr);
            while (len <= bits + 1 && *n < want) {
                p.len = len;
                add(list, n, want, &p);
                len += 1 + ard_rand_below(&gen->rand, p.fam ? 12 : 4);
            }
            continue;
        }
        if (strcmp(mode, "disjoint") == 0) {
            /* One length per family keeps the prefixes disjoint */
            p.len = p.fam ? 1 + 64 : 1 + 28;
            random_bytes(&gen->rand, p.addr, p.fam ? 16 : 4);
            add(list, n, want, &p);
            continue;
        }
        draw_address(gen, p.fam, p.addr);
        p.len = draw_length(gen, p.fam);
        add(list, n, want, &p);
    }
    return 0;
}

static void put_line(FILE *out, const ard_line *line, unsigned leaf)
{
    uint32_t vec[ARD_WORDS(ARD_LINE_W)] = {0};
    char text[ARD_LINE_W / 4 + 2];

    ard_line_put(vec, 0, line);
    ard_bits_to_hex(vec, ARD_LINE_W, text);
    fprintf(out, "%s %03x\n", text, leaf);
}

static int write_levels(const char *dir, const ard_tables *tables)
{
    char path[4096];
    char *text = malloc(ARD_LBL_LEAF_NODE_W / 4 + 2);
    unsigned level;

    if (!text)
        return -1;
    for (level = 0; level < ARD_LBL_LEVELS; level++) {
        const ard_table *table = &tables->table[ARD_T_LBL_SRC1 + level];
        unsigned width = level == 3 ? ARD_LBL_LEAF_NODE_W : ARD_LBL_NODE_W;
        unsigned node;
        FILE *out;

        snprintf(path, sizeof(path), "%s/level%u.hex", dir, level + 1);
        out = fopen(path, "w");
        if (!out) {
            fprintf(stderr, "ard_lblgen: %s: cannot create\n", path);
            free(text);
            return -1;
        }
        for (node = 0; node < table->depth; node++) {
            ard_bits_to_hex(table->data + (size_t)node * table->words, width,
                            text);
            fprintf(out, "%s\n", text);
        }
        if (fclose(out) != 0) {
            free(text);
            return -1;
        }
    }
    free(text);
    return 0;
}

int main(int argc, char **argv)
{
    static const char *const modes[] = {"v4",     "v6",       "mixed",
                                        "nested", "disjoint", "wild"};
    ard_prefix *list = calloc(ARD_MAX_PREFIXES + 1, sizeof(ard_prefix));
    generator gen;
    ard_tables tables;
    char reason[256];
    char path[4096];
    unsigned long seed;
    unsigned long want;
    unsigned n;
    unsigned i;
    unsigned lookups = 0;
    unsigned uncovered = 0;
    unsigned mismatches = 0;
    int mode_ok = 0;
    char *end;
    FILE *out;

    if (argc != 5 || !list) {
        fprintf(stderr, "usage: ard_lblgen SEED NPREFIX MODE OUTDIR\n"
                        "  MODE: v4, v6, mixed, nested, disjoint, wild\n");
        return 2;
    }
    errno = 0;
    seed = strtoul(argv[1], &end, 0);
    if (*end || errno) {
        fprintf(stderr, "ard_lblgen: bad seed %s\n", argv[1]);
        return 2;
    }
    want = strtoul(argv[2], &end, 0);
    if (*end || errno) {
        fprintf(stderr, "ard_lblgen: bad prefix count %s\n", argv[2]);
        return 2;
    }
    for (i = 0; i < sizeof(modes) / sizeof(modes[0]); i++)
        mode_ok |= strcmp(argv[3], modes[i]) == 0;
    if (!mode_ok) {
        fprintf(stderr, "ard_lblgen: unknown mode %s\n", argv[3]);
        return 2;
    }
    if (want > ARD_MAX_PREFIXES) {
        fprintf(stderr, "ard_lblgen: rejected: %lu prefixes, a field holds "
                        "at most %u\n",
                want, ARD_MAX_PREFIXES);
        return 1;
    }

    /* Draw the prefix set */
    ard_rand_seed(&gen.rand, seed);
    for (i = 0; i < POOL; i++) {
        random_bytes(&gen.rand, gen.pool[0][i], 16);
        random_bytes(&gen.rand, gen.pool[1][i], 16);
    }
    if (generate(&gen, argv[3], (unsigned)want, list, &n))
        return 1;

    /* Compile the nodes into OUTDIR, made when missing */
    if (mkdir(argv[4], 0777) != 0 && errno != EEXIST) {
        fprintf(stderr, "ard_lblgen: %s: cannot create\n", argv[4]);
        return 1;
    }
    if (ard_tables_alloc(&tables)) {
        fprintf(stderr, "ard_lblgen: out of memory\n");
        return 1;
    }
    if (ard_label_build(list, n, &tables, ARD_T_LBL_SRC1, reason,
                        sizeof(reason))) {
        fprintf(stderr, "ard_lblgen: rejected: %s\n", reason);
        return 1;
    }
    if (write_levels(argv[4], &tables))
        return 1;

    /* Write the prefix list for reading */
    snprintf(path, sizeof(path), "%s/prefixes.txt", argv[4]);
    out = fopen(path, "w");
    if (!out) {
        fprintf(stderr, "ard_lblgen: %s: cannot create\n", path);
        return 1;
    }
    for (i = 0; i < n; i++) {
        ard_line first;
        ard_line last;

        ard_prefix_range(&list[i], &first, &last);
        fprintf(out, "%u len %u fam %u %016llx%016llx\n", i, list[i].len,
                list[i].fam, (unsigned long long)first.hi,
                (unsigned long long)first.lo);
    }
    fclose(out);

    /* Lookups around every prefix edge and at random, expected values
     * from the linear longest-match search */
    snprintf(path, sizeof(path), "%s/lookups.hex", argv[4]);
    out = fopen(path, "w");
    if (!out) {
        fprintf(stderr, "ard_lblgen: %s: cannot create\n", path);
        return 1;
    }
    for (i = 0; i < n + 256; i++) {
        ard_line probe[6];
        unsigned count = 0;
        unsigned k;

        if (i < n) {
            ard_line first;
            ard_line last;
            ard_line inside;

            ard_prefix_range(&list[i], &first, &last);
            inside = first;
            inside.lo = first.lo | (ard_rand_next(&gen.rand) &
                                    (first.lo ^ last.lo));
            inside.hi = first.hi | (ard_rand_next(&gen.rand) &
                                    (first.hi ^ last.hi));
            probe[count++] = first;
            probe[count++] = last;
            probe[count++] = inside;
            probe[count++] = ard_line_prev(&first);
            probe[count++] = ard_line_next(&last);
        } else {
            uint8_t addr[16];
            unsigned fam = ard_rand_below(&gen.rand, 2);

            random_bytes(&gen.rand, addr, 16);
            if (!fam && (i & 1))
                memset(addr + 4, 0, 12);
            probe[count++] = ard_line_make(fam, addr);
            if (i == n) {
                memset(&probe[count], 0, sizeof(ard_line));
                probe[count + 1] = ard_line_prev(&probe[count]);
                count += 2;
            }
        }
        for (k = 0; k < count; k++) {
            unsigned expect = ard_label_linear(list, n, &probe[k]);

            if (ard_label_lookup(&tables, ARD_T_LBL_SRC1, &probe[k]) !=
                expect)
                mismatches++;
            uncovered += expect >> ARD_LABEL_W;
            put_line(out, &probe[k], expect);
            lookups++;
        }
    }
    if (fclose(out) != 0) {
        fprintf(stderr, "ard_lblgen: %s: write failed\n", path);
        return 1;
    }

    printf("ard_lblgen: seed %lu mode %s: %u prefixes, %u lookups (%u "
           "uncovered) in %s\n",
           seed, argv[3], n, lookups, uncovered, argv[4]);
    if (mismatches) {
        fprintf(stderr, "ard_lblgen: %u lookups through the nodes differ "
                        "from the linear search\n",
                mismatches);
        return 1;
    }
    ard_tables_free(&tables);
    free(list);
    return 0;
}
