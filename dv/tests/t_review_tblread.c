/* Design review case on table reads under traffic */

#include <string.h>

#include "t_review.h"

#define READ_ROUNDS 2
#define QUEUE_AHEAD_CYCLES 600
#define LEAF_LABEL_MASK ((1u << ARD_LABEL_W) - 1)

static review_capture requests;
static review_capture answers;
static unsigned next_frame;
static unsigned reads_done;

/* Keep both ports busy at line rate, cycling through the two captures */
static void top_up_traffic(void)
{
    unsigned total = requests.count + answers.count;

    for (int port = 0; port < TB_PORTS; port++) {
        while (tb_port_next_start(port) - tb_now() < QUEUE_AHEAD_CYCLES) {
            unsigned pick = next_frame++ % total;
            const tb_frame *frame = pick < requests.count
                                        ? &requests.frames[pick]
                                        : &answers.frames[pick - requests.count];

            tb_send(port, frame->data, frame->len, 0, NULL);
        }
    }
}

static unsigned entry_words(unsigned table)
{
    return (ard_table_width(table) + 31) / 32;
}

/* Read one entry from the design and the model and compare them; the
 * model's copy is returned in expected */
static void compare_entry(const char *what, unsigned bank, unsigned table,
                          unsigned addr, uint32_t *expected)
{
    uint32_t seen[ARD_TBL_DATA_WORDS];
    int rtl;
    int mdl;

    top_up_traffic();
    memset(seen, 0, sizeof seen);
    memset(expected, 0, 4 * ARD_TBL_DATA_WORDS);
    rtl = ard_tbl_read(tb_rtl(), bank, table, addr, seen);
    mdl = ard_tbl_read(tb_mdl(), bank, table, addr, expected);
    tb_expect_same(what, rtl, mdl);
    for (unsigned w = 0; w < entry_words(table); w++) {
        if (seen[w] != expected[w]) {
            tb_fail("%s: table %u entry %u word %u reads %08x, expected %08x",
                    what, table, addr, w, seen[w], expected[w]);
            return;
        }
    }
    reads_done++;
}

/* Walk one label lane of the active bank as the search does */
static unsigned read_lane(unsigned first, const ard_key *key)
{
    ard_line line = ard_line_make(key->fam, key->src);
    uint32_t entry[ARD_TBL_DATA_WORDS];
    unsigned node = 0;
    unsigned branch = 0;

    if (first == ARD_T_LBL_DST1) {
        line = ard_line_make(key->fam, key->dst);
    }
    for (unsigned level = 0; level < ARD_LBL_LEVELS; level++) {
        compare_entry("label node of the active bank", ARD_ACTIVE,
                      first + level, node, entry);
        branch = 0;
        for (unsigned b = 0; b < ARD_LBL_BOUNDS; b++) {
            ard_line bound = ard_line_get(entry, b * ARD_LINE_W);

            branch += ard_line_cmp(&bound, &line) <= 0;
        }
        if (level + 1 < ARD_LBL_LEVELS) {
            node = node * ARD_LBL_WAYS + branch;
        }
    }

    /* Leaf j sits above the boundaries, 12 bits each */
    {
        unsigned lsb = ARD_LBL_NODE_W + branch * ARD_LBL_LEAF_W;
        uint64_t pair = entry[lsb / 32] |
                        (uint64_t)entry[lsb / 32 + 1] << 32;

        return (unsigned)(pair >> (lsb % 32)) & LEAF_LABEL_MASK;
    }
}

/* Every entry that a key reads in the active bank, in phase order */
static void read_key_path(const ard_key *key, const uint32_t *count)
{
    uint32_t entry[ARD_TBL_DATA_WORDS];
    uint32_t sport_id;
    uint32_t dport_id;
    uint32_t proto_id;
    uint32_t t1_class;
    uint32_t t2_class;
    unsigned src_label;
    unsigned dst_label;
    unsigned t1_index;
    unsigned t2_index;
    unsigned t3_index;

    src_label = read_lane(ARD_T_LBL_SRC1, key);
    dst_label = read_lane(ARD_T_LBL_DST1, key);
    compare_entry("source port class", ARD_ACTIVE, ARD_T_PH0_SPORT,
                  key->sport, entry);
    sport_id = entry[0] & 0xFFFF;
    compare_entry("destination port class", ARD_ACTIVE, ARD_T_PH0_DPORT,
                  key->dport, entry);
    dport_id = entry[0] & 0xFFFF;
    compare_entry("protocol class", ARD_ACTIVE, ARD_T_PH0_PROTO,
                  ard_proto_index(key), entry);
    proto_id = entry[0] & 0xFFFF;

    t1_index = ((sport_id * count[ARD_BR_CNT_DPORT] + dport_id) *
                    count[ARD_BR_CNT_PROTO] +
                proto_id) %
               ARD_T1_DEPTH;
    t2_index = (src_label * count[ARD_BR_CNT_DLABEL] + dst_label) %
               ARD_T2_DEPTH;
    compare_entry("phase 1 class", ARD_ACTIVE, ARD_T_PH1, t1_index, entry);
    t1_class = entry[0] & 0xFFFF;
    compare_entry("phase 2 class", ARD_ACTIVE, ARD_T_PH2, t2_index, entry);
    t2_class = entry[0] & 0xFFFF;
    t3_index = (t1_class * count[ARD_BR_CNT_T2] + t2_class) % ARD_T3_DEPTH;
    compare_entry("phase 3 result", ARD_ACTIVE, ARD_T_PH3, t3_index, entry);
}

/* Fill an entry with a pattern cut to the table's width */
static void make_pattern(unsigned table, uint32_t *entry)
{
    unsigned width = ard_table_width(table);

    memset(entry, 0, 4 * ARD_TBL_DATA_WORDS);
    for (unsigned w = 0; w < entry_words(table); w++) {
        entry[w] = (uint32_t)tb_rand();
    }
    if (width % 32 != 0) {
        entry[width / 32] &= (1u << (width % 32)) - 1;
    }
}

/* A refused read command leaves the staging words as they were */
static void refused_reads(void)
{
    static const struct {
        const char *what;
        uint32_t sel;
        uint32_t addr;
    } refused[] = {
        {"read past the end of phase 1", ARD_T_PH1, ARD_T1_DEPTH},
        {"read of table id 15", ARD_T_COUNT, 0},
    };
    const uint32_t pattern[2] = {0x5A5A0F0Fu, 0x00C0FFEEu};

    for (unsigned i = 0; i < sizeof refused / sizeof refused[0]; i++) {
        uint32_t seen;
        uint32_t expected;

        tb_info("refused %s", refused[i].what);
        tb_write_both(ARD_REG_TBL_DATA(0), pattern[0]);
        tb_write_both(ARD_REG_TBL_DATA(1), pattern[1]);
        tb_write_both(ARD_REG_TBL_SEL, refused[i].sel);
        tb_write_both(ARD_REG_TBL_ADDR, refused[i].addr);
        tb_expect_u32("response to the refused read command",
                      (uint32_t)tb_write_both(ARD_REG_TBL_CMD, ARD_TBL_CMD_READ),
                      TB_RESP_SLVERR);
        for (unsigned w = 0; w < 2; w++) {
            tb_reg_read(ARD_REG_TBL_DATA(w), &seen);
            ard_reg_read(tb_mdl(), ARD_REG_TBL_DATA(w), &expected);
            tb_expect_u32("staging word on the design after the refusal", seen,
                          pattern[w]);
            tb_expect_u32("staging word on the model after the refusal",
                          expected, pattern[w]);
        }
    }
}

/* Reads of both banks while both ports run at line rate return what was
 * written, and the packets keep their verdicts */
TB_TEST(review_tblread)
{
    static const unsigned pattern_tables[] = {
        ARD_T_LBL_SRC1, ARD_T_LBL_SRC4, ARD_T_LBL_DST2, ARD_T_LBL_DST4,
        ARD_T_PH0_SPORT, ARD_T_PH0_DPORT, ARD_T_PH0_PROTO, ARD_T_PH1,
        ARD_T_PH2, ARD_T_PH3, ARD_T_BANKREG};
    const unsigned pattern_count =
        sizeof pattern_tables / sizeof pattern_tables[0];
    ard_rule rules[REVIEW_MAX_RULES];
    uint32_t entry[ARD_TBL_DATA_WORDS];
    uint32_t count[ARD_BANKREG_DEPTH];
    unsigned rule_count;

    review_start("table reads of both banks under line-rate traffic",
                 600000);
    refused_reads();
    review_capture_load(&requests, "review_pseudo_a.pcap");
    review_capture_load(&answers, "review_pseudo_b.pcap");
    rule_count = review_rules("review_pseudo.rules", NULL, 0, rules);
    review_stage(rules, rule_count);
    review_commit(0);

    /* Write a pattern to the first and last entry of some tables of the
     * shadow bank, which no packet reads */
    tb_info("writing patterns into the shadow bank");
    for (unsigned t = 0; t < pattern_count; t++) {
        unsigned table = pattern_tables[t];
        unsigned last = ard_table_depth(table) - 1;

        make_pattern(table, entry);
        tb_expect_same("pattern write", ard_tbl_write(tb_rtl(), ARD_SHADOW,
                                                      table, 0, entry),
                       ard_tbl_write(tb_mdl(), ARD_SHADOW, table, 0, entry));
        make_pattern(table, entry);
        tb_expect_same("pattern write", ard_tbl_write(tb_rtl(), ARD_SHADOW,
                                                      table, last, entry),
                       ard_tbl_write(tb_mdl(), ARD_SHADOW, table, last,
                                     entry));
    }

    for (unsigned round = 0; round < READ_ROUNDS; round++) {
        tb_info("read round %u under traffic, %u frames queued so far", round,
                next_frame);

        /* Active bank: the counts, then the path of every parsed key */
        for (unsigned i = 0; i < ARD_BANKREG_DEPTH; i++) {
            compare_entry("class count of the active bank", ARD_ACTIVE,
                          ARD_T_BANKREG, i, entry);
            count[i] = entry[0] & 0xFFFF;
        }
        for (unsigned i = 0; i < requests.count + answers.count; i++) {
            const tb_frame *frame =
                i < requests.count ? &requests.frames[i]
                                   : &answers.frames[i - requests.count];
            ard_key key;

            tb_parse_frame(frame, &key);
            if (key.exc == 0) {
                read_key_path(&key, count);
            }
        }

        /* Shadow bank: the patterns */
        for (unsigned t = 0; t < pattern_count; t++) {
            unsigned table = pattern_tables[t];

            compare_entry("pattern in the shadow bank", ARD_SHADOW, table, 0,
                          entry);
            compare_entry("pattern in the shadow bank", ARD_SHADOW, table,
                          ard_table_depth(table) - 1, entry);
        }
    }
    tb_info("%u entries read back, %u frames sent", reads_done, next_frame);

    tb_drain();
    tb_check_stats();
    review_capture_free(&requests);
    review_capture_free(&answers);
}
