/* Table window and policy at the reduced sizes */

#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "t_review.h"

/* Sizes of the reduced build (REDUCED_PARAMS in the Makefile) */
#define REDUCED_DEPTH 16u
#define REDUCED_OVL_RULES 16u
#define REDUCED_CNT_RULES 64u

#define WINDOW_BANK 1u
#define FIRST_PATTERN 0x1111u
#define SECOND_PATTERN 0x2222u
#define STAGED_PATTERN 0x3333u
#define SENTINEL_PATTERN 0x0A0Au
#define LAST_PATTERN 0x5A00u
#define BUSY_POLL_LIMIT 1000
#define OVERLAY_INDEX 17u
#define TRAFFIC_SPACING 8u

/* Entries of table id in the reduced build */
static unsigned reduced_depth(unsigned table)
{
    switch (table) {
    case ARD_T_LBL_SRC3:
    case ARD_T_LBL_SRC4:
    case ARD_T_LBL_DST3:
    case ARD_T_LBL_DST4:
    case ARD_T_PH0_SPORT:
    case ARD_T_PH0_DPORT:
    case ARD_T_PH0_PROTO:
    case ARD_T_PH1:
    case ARD_T_PH2:
    case ARD_T_PH3:
        return REDUCED_DEPTH;
    default:
        return ard_table_depth(table);
    }
}

static unsigned entry_words(unsigned table)
{
    return (ard_table_width(table) + 31) / 32;
}

/* Bits of word 0 that hold the entry */
static uint32_t word0_mask(unsigned table)
{
    return ard_table_width(table) < 32 ? (1u << ard_table_width(table)) - 1
                                       : ~0u;
}

/* Problems of one table, reported as one failure */
static char problems[1024];

static void note(const char *format, ...)
    __attribute__((format(printf, 1, 2)));

static void note(const char *format, ...)
{
    size_t used = strlen(problems);
    va_list args;

    if (used + 2 >= sizeof problems) {
        return;
    }
    if (used > 0) {
        strcpy(problems + used, ", ");
        used += 2;
    }
    va_start(args, format);
    vsnprintf(problems + used, sizeof problems - used, format, args);
    va_end(args);
}

static void report(unsigned table, unsigned depth)
{
    if (problems[0] != '\0') {
        tb_fail("table %u of %u entries: %s", table, depth, problems);
    }
    problems[0] = '\0';
}

static const char *resp_name(int resp)
{
    return resp == TB_RESP_OKAY ? "OKAY" : "SLVERR";
}

static void expect_resp(const char *what, int seen, int expected)
{
    if (seen != expected) {
        note("%s answered %s", what, resp_name(seen));
    }
}

static void wait_window_idle(void)
{
    uint32_t status = ARD_STATUS_TBL_BUSY;

    for (int poll = 0; poll < BUSY_POLL_LIMIT && (status & ARD_STATUS_TBL_BUSY);
         poll++) {
        tb_reg_read(ARD_REG_STATUS, &status);
    }
    if (status & ARD_STATUS_TBL_BUSY) {
        tb_fail("TBL_BUSY still set after %d polls", BUSY_POLL_LIMIT);
    }
}

/* Issue one window command at table, addr and count of the window bank */
static int window_command(unsigned table, unsigned addr, unsigned count,
                          unsigned command)
{
    tb_reg_write(ARD_REG_TBL_SEL, table | WINDOW_BANK << ARD_TBL_SEL_BANK_SHIFT);
    tb_reg_write(ARD_REG_TBL_ADDR, addr);
    tb_reg_write(ARD_REG_TBL_COUNT, count);
    return tb_reg_write(ARD_REG_TBL_CMD, command);
}

/* Stage a value in word 0 and zero in the rest of the entry */
static void stage_value(unsigned table, uint32_t value)
{
    for (unsigned w = 0; w < entry_words(table); w++) {
        tb_reg_write(ARD_REG_TBL_DATA(w), w == 0 ? value : 0);
    }
}

static uint32_t staged_word0(unsigned table)
{
    uint32_t value = 0;

    wait_window_idle();
    tb_reg_read(ARD_REG_TBL_DATA(0), &value);
    return value & word0_mask(table);
}

static void expect_entry(unsigned table, unsigned addr, uint32_t expected)
{
    char what[64];
    uint32_t seen;

    snprintf(what, sizeof what, "read of entry %u", addr);
    expect_resp(what, window_command(table, addr, 1, ARD_TBL_CMD_READ),
                TB_RESP_OKAY);
    seen = staged_word0(table);
    if (seen != expected) {
        note("entry %u reads %#x, not %#x", addr, seen, expected);
    }
}

/* A write of the last entry and its read succeed, and a write or read
 * past the end is refused, leaving the entries and the staging words */
static void check_table_end(unsigned table)
{
    unsigned depth = reduced_depth(table);
    unsigned last = depth - 1;
    uint32_t pattern = LAST_PATTERN + table;
    uint32_t staged;

    tb_info("table %u: %u entries", table, depth);

    /* Sentinel in entry 0, where a wrapped address would land */
    if (last != 0) {
        stage_value(table, SENTINEL_PATTERN);
        expect_resp("write of entry 0",
                    window_command(table, 0, 1, ARD_TBL_CMD_WRITE),
                    TB_RESP_OKAY);
    }

    /* Write the last entry, then writes that do not fit */
    stage_value(table, pattern);
    expect_resp("write of the last entry",
                window_command(table, last, 1, ARD_TBL_CMD_WRITE),
                TB_RESP_OKAY);
    stage_value(table, pattern ^ SECOND_PATTERN);
    expect_resp("write of two entries from the last",
                window_command(table, last, 2, ARD_TBL_CMD_WRITE),
                TB_RESP_SLVERR);
    expect_resp("write past the end",
                window_command(table, depth, 1, ARD_TBL_CMD_WRITE),
                TB_RESP_SLVERR);

    /* Read back, then a refused read past the end */
    expect_entry(table, last, pattern);
    tb_reg_write(ARD_REG_TBL_DATA(0), STAGED_PATTERN);
    expect_resp("read past the end",
                window_command(table, depth, 1, ARD_TBL_CMD_READ),
                TB_RESP_SLVERR);
    staged = staged_word0(table);
    if (staged != (STAGED_PATTERN & word0_mask(table))) {
        note("TBL_DATA[0] %#x after the read past the end", staged);
    }
    if (last != 0) {
        expect_entry(table, 0, SENTINEL_PATTERN);
    }
    report(table, depth);
}

/* The case of T1 in the shadow bank, step by step */
static void check_t1_case(void)
{
    tb_info("T1 of bank %u: entry 15, then 15 with count 2, then 16",
            WINDOW_BANK);
    stage_value(ARD_T_PH1, FIRST_PATTERN);
    expect_resp("write of entry 15",
                window_command(ARD_T_PH1, 15, 1, ARD_TBL_CMD_WRITE),
                TB_RESP_OKAY);
    tb_reg_write(ARD_REG_TBL_DATA(0), SECOND_PATTERN);
    expect_resp("write of entries 15 and 16",
                window_command(ARD_T_PH1, 15, 2, ARD_TBL_CMD_WRITE),
                TB_RESP_SLVERR);
    expect_resp("write of entry 16",
                window_command(ARD_T_PH1, 16, 1, ARD_TBL_CMD_WRITE),
                TB_RESP_SLVERR);
    expect_entry(ARD_T_PH1, 15, FIRST_PATTERN);
    expect_resp("read of entry 16",
                window_command(ARD_T_PH1, 16, 1, ARD_TBL_CMD_READ),
                TB_RESP_SLVERR);
    report(ARD_T_PH1, REDUCED_DEPTH);
}

/* Wildcard addresses, ICMP identifiers and protocol 0 only, so that every
 * index of the test traffic lies inside the reduced tables */
static unsigned reduced_rules(ard_rule *rules)
{
    static const struct {
        unsigned proto;
        unsigned sport_lo;
        unsigned sport_hi;
        unsigned action;
    } list[] = {
        {ARD_PROTO_ICMP, 0, 3, ARD_ACT_DENY},
        {ARD_PROTO_ICMP, 16, 16, ARD_ACT_DENY},
        {ARD_PROTO_ICMP, 4, 13, ARD_ACT_ALLOW},
        {0, 0, 0xFFFF, ARD_ACT_ALLOW},
    };
    unsigned count = sizeof list / sizeof list[0];

    memset(rules, 0, count * sizeof *rules);
    for (unsigned i = 0; i < count; i++) {
        rules[i].sport_lo = (uint16_t)list[i].sport_lo;
        rules[i].sport_hi = (uint16_t)list[i].sport_hi;
        rules[i].dport_hi = 0xFFFF;
        rules[i].proto = list[i].proto;
        rules[i].action = list[i].action;
    }
    return count;
}

/* Label nodes whose boundaries are all the largest line, so that every
 * address of the traffic walks node 0 of each level to leaf 0 (label 0,
 * the wildcard). The compiler spreads one interval over every leaf,
 * which the reduced levels 3 and 4 cannot hold. */
static void flatten_labels(ard_tables *tables)
{
    ard_line top;

    top.top = 1;
    top.hi = ~0ull;
    top.lo = ~0ull;
    for (unsigned table = ARD_T_LBL_SRC1; table <= ARD_T_LBL_DST4; table++) {
        ard_table *lane = &tables->table[table];

        memset(lane->data, 0, (size_t)lane->depth * lane->words * 4);
        for (unsigned node = 0; node < lane->depth; node++) {
            for (unsigned b = 0; b < ARD_LBL_BOUNDS; b++) {
                ard_line_put(lane->data + (size_t)node * lane->words,
                             b * ARD_LINE_W, &top);
            }
        }
    }
}

/* Stage the policy in the shadow bank: the design gets every entry that
 * its reduced tables hold, the model the whole tables */
static void stage_policy(void)
{
    ard_rule rules[REVIEW_MAX_RULES];
    ard_tables tables;
    char reason[256];
    unsigned count = reduced_rules(rules);

    if (ard_compile(rules, count, &tables, reason, sizeof reason) != 0) {
        tb_fail("rule list refused: %s", reason);
        return;
    }
    flatten_labels(&tables);
    if (tables.sport_classes * tables.dport_classes * tables.proto_classes >
            REDUCED_DEPTH ||
        tables.t1_classes * tables.t2_classes > REDUCED_DEPTH) {
        tb_fail("class counts of the rule list do not fit %u entries",
                REDUCED_DEPTH);
    }

    tb_info("staging %u rules in the reduced tables", count);
    for (unsigned table = 0; table < ARD_NUM_TABLES; table++) {
        const ard_table *source = &tables.table[table];

        for (unsigned addr = 0; addr < reduced_depth(table); addr++) {
            if (ard_tbl_write(tb_rtl(), ARD_SHADOW, table, addr,
                              source->data + (size_t)addr * source->words) !=
                0) {
                tb_fail("table %u entry %u: write refused", table, addr);
            }
        }
    }
    tb_expect_same("rules into the model's shadow bank",
                   ard_load_rules(tb_mdl(), ARD_SHADOW, rules, count, &tables),
                   0);
    ard_tables_free(&tables);
}

/* An overlay command past the reduced rules is refused and changes
 * nothing, then slot 1 takes the rule */
static void check_overlay(void)
{
    const unsigned slot = OVERLAY_INDEX % REDUCED_OVL_RULES;
    ard_ovl_rule rule;
    uint32_t word;

    memset(&rule, 0, sizeof rule);
    rule.valid = 1;
    rule.rule.src.addr[0] = 10;
    rule.rule.src.addr[1] = 9;
    rule.rule.src.len = 17;
    rule.rule.sport_hi = 0xFFFF;
    rule.rule.dport_hi = 0xFFFF;
    rule.rule.proto = ARD_PROTO_ICMP;
    rule.rule.action = ARD_ACT_DENY;

    /* Refused write and read at index 17 */
    tb_info("overlay write and read at index %u, both refused", OVERLAY_INDEX);
    tb_expect_u32("overlay write past the rules",
                  (uint32_t)ard_ovl_set(tb_rtl(), OVERLAY_INDEX, &rule),
                  (uint32_t)ARD_E_REFUSED);
    for (unsigned j = 0; j < ARD_OVL_DATA_WORDS; j++) {
        tb_reg_write(ARD_REG_OVL_DATA(j), STAGED_PATTERN + j);
    }
    tb_expect_u32("overlay read past the rules",
                  (uint32_t)tb_reg_write(ARD_REG_OVL_CMD,
                                         OVERLAY_INDEX | ARD_OVL_CMD_READ),
                  TB_RESP_SLVERR);
    for (unsigned j = 0; j < ARD_OVL_DATA_WORDS; j++) {
        tb_reg_read(ARD_REG_OVL_DATA(j), &word);
        tb_expect_u32("OVL_DATA after the refused read", word,
                      STAGED_PATTERN + j);
    }

    /* Slot 1 untouched, then written and read back */
    tb_expect_u32("read of slot 1",
                  (uint32_t)tb_reg_write(ARD_REG_OVL_CMD,
                                         slot | ARD_OVL_CMD_READ),
                  TB_RESP_OKAY);
    tb_reg_read(ARD_REG_OVL_DATA(ARD_OVL_DATA_WORDS - 1), &word);
    tb_expect_u32("VALID of slot 1 after the refused write", word >> 31, 0);
    tb_info("overlay write and read at slot %u", slot);
    tb_expect_same("overlay write", ard_ovl_set(tb_rtl(), slot, &rule),
                   ard_ovl_set(tb_mdl(), slot, &rule));
    for (unsigned j = 0; j < ARD_OVL_DATA_WORDS; j++) {
        tb_write_both(ARD_REG_OVL_DATA(j), 0);
    }
    tb_write_both(ARD_REG_OVL_CMD, slot | ARD_OVL_CMD_READ);
    for (unsigned j = 0; j < ARD_OVL_DATA_WORDS; j++) {
        tb_check_reg("OVL_DATA of slot 1", ARD_REG_OVL_DATA(j), ~0u);
    }
}

/* Snapshot and clear of the last counter and of the first id past it. The
 * model stands for a full-size build, where rule id 4,352 is the first one
 * refused. */
static void check_counters(void)
{
    static const unsigned counted[] = {0, 2, 3};
    const unsigned last = REDUCED_CNT_RULES - 1;
    const unsigned full_past = ARD_NUM_RULES;
    int rtl;

    tb_check_counters(counted, sizeof counted / sizeof counted[0]);

    tb_info("CNT_RULE %u, then %u", last, REDUCED_CNT_RULES);
    tb_expect_u32("CNT_RULE write of the last counter",
                  (uint32_t)tb_write_both(ARD_REG_CNT_RULE, last),
                  TB_RESP_OKAY);
    tb_expect_u32("CNT_RULE write past the last counter",
                  (uint32_t)tb_reg_write(ARD_REG_CNT_RULE, REDUCED_CNT_RULES),
                  TB_RESP_SLVERR);
    tb_expect_u32("CNT_RULE write past the counters of the model",
                  (uint32_t)ard_reg_write(tb_mdl(), ARD_REG_CNT_RULE, full_past),
                  TB_RESP_SLVERR);
    tb_check_reg("CNT_RULE", ARD_REG_CNT_RULE, ~0u);
    tb_check_reg("CNT_PKT_LO", ARD_REG_CNT_PKT_LO, ~0u);
    tb_check_reg("CNT_PKT_HI", ARD_REG_CNT_PKT_HI, ~0u);
    tb_check_reg("CNT_BYTE_LO", ARD_REG_CNT_BYTE_LO, ~0u);
    tb_check_reg("CNT_BYTE_HI", ARD_REG_CNT_BYTE_HI, ~0u);

    tb_info("CNT_CLEAR %u, then %u", last, REDUCED_CNT_RULES);
    rtl = ard_cnt_clear(tb_rtl(), last);
    tb_expect_same("CNT_CLEAR of the last counter", rtl,
                   ard_cnt_clear(tb_mdl(), last));
    tb_expect_u32("CNT_CLEAR status of the last counter", (uint32_t)rtl,
                  ARD_CS_DONE);
    rtl = ard_cnt_clear(tb_rtl(), REDUCED_CNT_RULES);
    tb_expect_same("CNT_CLEAR past the last counter", rtl,
                   ard_cnt_clear(tb_mdl(), full_past));
    tb_expect_u32("CNT_CLEAR status past the last counter", (uint32_t)rtl,
                  ARD_CS_BAD_CMD);
    tb_check_reg("IRQ_STATUS", ARD_REG_IRQ_STATUS, ~0u);
}

TB_TEST(reduced_window)
{
    review_capture traffic;

    review_start("table window, overlay and counters at the reduced sizes",
                 400000);

    /* Window of the shadow bank */
    check_t1_case();
    for (unsigned table = 0; table < ARD_NUM_TABLES; table++) {
        check_table_end(table);
    }

    /* Policy, overlay slot and traffic */
    stage_policy();
    review_commit(0);
    check_overlay();
    review_capture_read(&traffic, "reduced.pcap");
    review_send(&traffic, TRAFFIC_SPACING);
    review_capture_free(&traffic);

    check_counters();
    tb_check_stats();
}
