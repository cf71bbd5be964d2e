/* Label structure sizes */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ard_bits.h"
#include "ard_compile.h"

#define STAGES 4
#define TRIE_ENTRY_W ARD_LBL_LEAF_W
#define MAX_INTERVALS (2 * ARD_MAX_PREFIXES + 1)

static const unsigned level_nodes[ARD_LBL_LEVELS] = {
    ARD_LBL_L1_NODES, ARD_LBL_L2_NODES, ARD_LBL_L3_NODES, ARD_LBL_L4_NODES};

typedef struct trie {
    unsigned stride[STAGES];
    uint64_t nodes[STAGES];
    uint64_t entries;
} trie;

/* Print with thousands separators */
static const char *grouped(uint64_t value, char *text)
{
    char digits[32];
    unsigned n = (unsigned)snprintf(digits, sizeof(digits), "%llu",
                                    (unsigned long long)value);
    unsigned i;
    unsigned out = 0;

    for (i = 0; i < n; i++) {
        if (i > 0 && (n - i) % 3 == 0)
            text[out++] = ',';
        text[out++] = digits[i];
    }
    text[out] = 0;
    return text;
}

static uint64_t add_sat(uint64_t a, uint64_t b)
{
    return a > UINT64_MAX - b ? UINT64_MAX : a + b;
}

/* Multiply nodes by 2^stride, saturating */
static uint64_t node_entries(uint64_t nodes, unsigned stride)
{
    if (nodes == 0)
        return 0;
    if (stride >= 64 || nodes > (UINT64_MAX >> stride))
        return UINT64_MAX;
    return nodes << stride;
}

/* Keep the first depth bits of a line, family bit first */
static ard_line head(const ard_line *line, unsigned depth)
{
    ard_line out = {0, 0, 0};
    unsigned bits = depth > 0 ? depth - 1 : 0;

    if (depth == 0)
        return out;
    out.top = line->top;
    if (bits >= 64) {
        out.hi = line->hi;
        out.lo = bits == 128 ? line->lo
                             : bits == 64 ? 0
                                          : line->lo & ~(UINT64_MAX >> (bits - 64));
    } else if (bits > 0) {
        out.hi = line->hi & ~(UINT64_MAX >> bits);
    }
    return out;
}

static int line_order(const void *a, const void *b)
{
    return ard_line_cmp((const ard_line *)a, (const ard_line *)b);
}

/* Count the trie nodes at every depth, which are the distinct heads of
 * the prefixes longer than that depth. The root always exists. */
static void count_nodes(const ard_line *first, const unsigned *length,
                        unsigned count, uint64_t *nodes)
{
    ard_line *heads = malloc((count + 1) * sizeof(*heads));
    unsigned depth;

    if (!heads) {
        fprintf(stderr, "ard_lblsize: out of memory\n");
        exit(1);
    }

    for (depth = 0; depth < ARD_LINE_W; depth++) {
        unsigned n = 0;
        unsigned i;

        for (i = 0; i < count; i++) {
            if (length[i] > depth)
                heads[n++] = head(&first[i], depth);
        }
        qsort(heads, n, sizeof(*heads), line_order);
        nodes[depth] = 0;
        for (i = 0; i < n; i++) {
            if (i == 0 || ard_line_cmp(&heads[i], &heads[i - 1]) != 0)
                nodes[depth]++;
        }
        if (depth == 0)
            nodes[depth] = 1;
    }
    free(heads);
}

/* Pick the four strides of least total entries by controlled prefix
 * expansion. best[k][d] covers the first d bits with k + 1 stages. */
static void best_trie(const uint64_t *nodes, trie *out)
{
    static uint64_t best[STAGES][ARD_LINE_W + 1];
    static unsigned start[STAGES][ARD_LINE_W + 1];
    unsigned k;
    unsigned d;
    unsigned e;

    for (d = 1; d <= ARD_LINE_W; d++) {
        best[0][d] = node_entries(nodes[0], d);
        start[0][d] = 0;
    }
    for (k = 1; k < STAGES; k++) {
        for (d = k + 1; d <= ARD_LINE_W; d++) {
            best[k][d] = UINT64_MAX;
            for (e = k; e < d; e++) {
                uint64_t cost = add_sat(best[k - 1][e],
                                        node_entries(nodes[e], d - e));

                if (cost < best[k][d]) {
                    best[k][d] = cost;
                    start[k][d] = e;
                }
            }
        }
    }

    out->entries = best[STAGES - 1][ARD_LINE_W];
    d = ARD_LINE_W;
    for (k = STAGES; k-- > 0;) {
        e = start[k][d];
        out->stride[k] = d - e;
        out->nodes[k] = nodes[e];
        d = e;
    }
}

static void print_trie(const char *name, const trie *t)
{
    char text[4][40];

    printf("  %s: strides %u-%u-%u-%u, nodes %s %s %s %s, ", name,
           t->stride[0], t->stride[1], t->stride[2], t->stride[3],
           grouped(t->nodes[0], text[0]), grouped(t->nodes[1], text[1]),
           grouped(t->nodes[2], text[2]), grouped(t->nodes[3], text[3]));
    if (t->entries == UINT64_MAX)
        printf("over 2^64 entries\n");
    else if ((double)t->entries * TRIE_ENTRY_W < 1e9)
        printf("%s entries, %.1f Mbit\n", grouped(t->entries, text[0]),
               (double)t->entries * TRIE_ENTRY_W / 1e6);
    else
        printf("%s entries, %s Gbit\n", grouped(t->entries, text[0]),
               grouped((uint64_t)((double)t->entries * TRIE_ENTRY_W / 1e9 + 0.5),
                       text[1]));
}

/* Read the prefix list that ard_lblgen wrote */
static int read_prefixes(const char *dir, ard_line *first, unsigned *length,
                         unsigned *count)
{
    char path[4096];
    char text[256];
    FILE *in;

    snprintf(path, sizeof(path), "%s/prefixes.txt", dir);
    in = fopen(path, "r");
    if (!in) {
        fprintf(stderr, "ard_lblsize: %s: cannot open\n", path);
        return -1;
    }
    *count = 0;
    while (fgets(text, sizeof(text), in)) {
        unsigned index;
        unsigned len;
        unsigned fam;
        unsigned long long hi;
        unsigned long long lo;

        if (sscanf(text, "%u len %u fam %u %16llx%16llx", &index, &len, &fam,
                   &hi, &lo) != 5 || index != *count ||
            *count >= ARD_MAX_PREFIXES) {
            fprintf(stderr, "ard_lblsize: %s: bad line %u: %s", path,
                    *count + 1, text);
            fclose(in);
            return -1;
        }
        length[*count] = len > ARD_LINE_W ? ARD_LINE_W : len;
        first[*count].top = len > 0 ? fam & 1 : 0;
        first[*count].hi = hi;
        first[*count].lo = lo;
        (*count)++;
    }
    fclose(in);
    return 0;
}

/* Read the node images, level by level */
static int read_levels(const char *dir, uint32_t **image)
{
    char path[4096];
    char *text = malloc(ARD_LBL_LEAF_NODE_W / 4 + 8);
    unsigned level;

    for (level = 0; level < ARD_LBL_LEVELS; level++) {
        unsigned width = level == 3 ? ARD_LBL_LEAF_NODE_W : ARD_LBL_NODE_W;
        unsigned words = ARD_WORDS(ARD_LBL_LEAF_NODE_W);
        unsigned node = 0;
        FILE *in;

        snprintf(path, sizeof(path), "%s/level%u.hex", dir, level + 1);
        in = fopen(path, "r");
        if (!in) {
            fprintf(stderr, "ard_lblsize: %s: cannot open\n", path);
            free(text);
            return -1;
        }
        image[level] = calloc((size_t)level_nodes[level] * words, 4);
        if (!image[level]) {
            fprintf(stderr, "ard_lblsize: out of memory\n");
            fclose(in);
            free(text);
            return -1;
        }
        while (fgets(text, ARD_LBL_LEAF_NODE_W / 4 + 8, in)) {
            text[strcspn(text, "\r\n")] = 0;
            if (node >= level_nodes[level] ||
                ard_bits_from_hex(text, width,
                                  image[level] + (size_t)node * words)) {
                fprintf(stderr, "ard_lblsize: %s: bad node %u\n", path, node);
                fclose(in);
                free(text);
                return -1;
            }
            node++;
        }
        fclose(in);
        if (node != level_nodes[level]) {
            fprintf(stderr, "ard_lblsize: %s: %u nodes, expected %u\n", path,
                    node, level_nodes[level]);
            free(text);
            return -1;
        }
    }
    free(text);
    return 0;
}

/* Find the node slot of the boundary in front of leaf p (p >= 1) from
 * its base-9 digits, as the lookup indexes the tree */
static void boundary_slot(unsigned p, unsigned *level, unsigned *node,
                          unsigned *index)
{
    unsigned digit[ARD_LBL_LEVELS];
    unsigned k;

    for (k = ARD_LBL_LEVELS; k-- > 0;) {
        digit[k] = p % ARD_LBL_WAYS;
        p /= ARD_LBL_WAYS;
    }
    for (k = ARD_LBL_LEVELS; k-- > 0;) {
        if (digit[k] != 0)
            break;
    }
    *level = k;
    *index = digit[k] - 1;
    *node = 0;
    for (p = 0; p < k; p++)
        *node = *node * ARD_LBL_WAYS + digit[p];
}

typedef struct search {
    unsigned intervals;
    unsigned used[ARD_LBL_LEVELS];
    unsigned needed[ARD_LBL_LEVELS];
} search;

/* Count intervals and the nodes that hold a new boundary */
static int measure_search(uint32_t **image, search *out)
{
    unsigned words = ARD_WORDS(ARD_LBL_LEAF_NODE_W);
    static unsigned char holds[ARD_LBL_LEVELS][ARD_LBL_L4_NODES];
    ard_line previous = {0, 0, 0};
    unsigned p;
    unsigned k;

    memset(holds, 0, sizeof(holds));
    out->intervals = 1;
    for (p = 1; p < ARD_LBL_LEAVES; p++) {
        unsigned level;
        unsigned node;
        unsigned index;
        ard_line bound;
        int order;

        boundary_slot(p, &level, &node, &index);
        bound = ard_line_get(image[level] + (size_t)node * words,
                             ARD_LINE_W * index);
        order = ard_line_cmp(&bound, &previous);
        if (order < 0) {
            fprintf(stderr, "ard_lblsize: boundary of leaf %u is below the "
                            "one before it\n",
                    p);
            return -1;
        }
        if (order > 0) {
            out->intervals++;
            holds[level][node] = 1;
        }
        previous = bound;
    }

    for (k = 0; k < ARD_LBL_LEVELS; k++) {
        unsigned node;
        unsigned span = 1;
        unsigned j;

        out->used[k] = 0;
        for (node = 0; node < level_nodes[k]; node++)
            out->used[k] += holds[k][node];
        for (j = k; j < ARD_LBL_LEVELS; j++)
            span *= ARD_LBL_WAYS;
        out->needed[k] = (out->intervals + span - 1) / span;
    }
    return 0;
}

int main(int argc, char **argv)
{
    uint64_t search_bits = 0;
    ard_line *first = calloc(ARD_MAX_PREFIXES, sizeof(*first));
    unsigned *length = calloc(ARD_MAX_PREFIXES, sizeof(*length));
    uint64_t nodes[ARD_LINE_W];
    unsigned most_intervals = 0;
    unsigned k;
    int set;
    char text[3][40];
    trie t;

    if (argc < 2 || !first || !length) {
        fprintf(stderr, "usage: ard_lblsize NAME=DIR...\n"
                        "  DIR: an ard_lblgen output folder\n");
        return 2;
    }
    for (k = 0; k < ARD_LBL_LEVELS; k++)
        search_bits += (uint64_t)level_nodes[k] *
                       (k == 3 ? ARD_LBL_LEAF_NODE_W : ARD_LBL_NODE_W);

    printf("ard_lblsize: trie entry %u bits ({uncovered, label}, no child "
           "pointer), 9-way nodes %u and %u bits\n",
           TRIE_ENTRY_W, ARD_LBL_NODE_W, ARD_LBL_LEAF_NODE_W);

    for (set = 1; set < argc; set++) {
        const char *dir = strchr(argv[set], '=');
        uint32_t *image[ARD_LBL_LEVELS] = {0};
        unsigned count;
        search s;

        if (!dir) {
            fprintf(stderr, "ard_lblsize: %s: expected NAME=DIR\n", argv[set]);
            return 2;
        }
        dir++;

        /* Size the best four-stage trie for the set */
        if (read_prefixes(dir, first, length, &count))
            return 1;
        printf("%.*s: %s prefixes\n", (int)(dir - 1 - argv[set]), argv[set],
               grouped(count, text[0]));
        count_nodes(first, length, count, nodes);
        best_trie(nodes, &t);
        print_trie("trie", &t);

        /* Measure the 9-way search as compiled */
        if (read_levels(dir, image) || measure_search(image, &s))
            return 1;
        for (k = 0; k < ARD_LBL_LEVELS; k++)
            free(image[k]);
        printf("  9-way: %s intervals, %s boundaries, nodes needed %u/%u "
               "%u/%u %u/%u %u/%u, holding boundaries %u %u %u %u, %s bits\n",
               grouped(s.intervals, text[0]), grouped(s.intervals - 1, text[1]),
               s.needed[0], level_nodes[0], s.needed[1], level_nodes[1],
               s.needed[2], level_nodes[2], s.needed[3], level_nodes[3],
               s.used[0], s.used[1], s.used[2], s.used[3],
               grouped(search_bits, text[2]));
        if (s.intervals > MAX_INTERVALS) {
            fprintf(stderr, "ard_lblsize: %u intervals from %u prefixes, "
                            "more than %u\n",
                    s.intervals, count, MAX_INTERVALS);
            return 1;
        }
        if (s.intervals > most_intervals)
            most_intervals = s.intervals;
    }

    /* Size the worst case from 2,048 IPv6 /128 prefixes that differ in
     * their first 11 address bits. Any trie that takes every set of
     * 2,048 prefixes must take this one. */
    for (k = 0; k < ARD_MAX_PREFIXES; k++) {
        first[k].top = 1;
        first[k].hi = (uint64_t)k << (64 - 11);
        first[k].lo = 0;
        length[k] = ARD_LINE_W;
    }
    count_nodes(first, length, ARD_MAX_PREFIXES, nodes);
    best_trie(nodes, &t);
    printf("worst case, any %s prefixes:\n",
           grouped(ARD_MAX_PREFIXES, text[0]));
    printf("  trie: four strides over %u bits, so one is at least %u and its "
           "nodes hold 2^%u entries\n",
           ARD_LINE_W, (ARD_LINE_W + STAGES - 1) / STAGES,
           (ARD_LINE_W + STAGES - 1) / STAGES);
    print_trie("trie, 2,048 IPv6 /128 distinct in 11 bits", &t);
    printf("  9-way: %s intervals at most, nodes needed %u %u %u %u, %s "
           "leaves, %s bits per lane and bank\n",
           grouped(MAX_INTERVALS, text[0]), 1u,
           (MAX_INTERVALS + ARD_LBL_L4_NODES - 1) / ARD_LBL_L4_NODES,
           (MAX_INTERVALS + ARD_LBL_L3_NODES - 1) / ARD_LBL_L3_NODES,
           (MAX_INTERVALS + ARD_LBL_WAYS - 1) / ARD_LBL_WAYS,
           grouped(ARD_LBL_LEAVES, text[1]),
           grouped(search_bits, text[2]));
    printf("ard_lblsize: %d sets, at most %s intervals\n", argc - 1,
           grouped(most_intervals, text[0]));
    free(first);
    free(length);
    return 0;
}
