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
#define FLUSH_PORT 4000u
#define FLUSH_TIMEOUT_US 30000000u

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

static void report(unsigned bank, unsigned table, unsigned depth)
{
    if (problems[0] != '\0') {
        tb_fail("table %u of bank %u, %u entries: %s", table, bank, depth,
                problems);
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

/* Issue one window command at bank, table, addr and count */
static int bank_command(unsigned bank, unsigned table, unsigned addr,
                        unsigned count, unsigned command)
{
    tb_reg_write(ARD_REG_TBL_SEL, table | bank << ARD_TBL_SEL_BANK_SHIFT);
    tb_reg_write(ARD_REG_TBL_ADDR, addr);
    tb_reg_write(ARD_REG_TBL_COUNT, count);
    return tb_reg_write(ARD_REG_TBL_CMD, command);
}

static int window_command(unsigned table, unsigned addr, unsigned count,
                          unsigned command)
{
    return bank_command(WINDOW_BANK, table, addr, count, command);
}

/* Bits of word w that hold the entry */
static uint32_t word_mask(unsigned table, unsigned w)
{
    unsigned width = ard_table_width(table);

    if (32 * (w + 1) <= width) {
        return ~0u;
    }
    return 32 * w >= width ? 0 : (1u << (width - 32 * w)) - 1;
}

/* Stage a value in word 0 and zero in the rest of the entry */
static void stage_value(unsigned table, uint32_t value)
{
    for (unsigned w = 0; w < entry_words(table); w++) {
        tb_reg_write(ARD_REG_TBL_DATA(w), w == 0 ? value : 0);
    }
}

/* Word w of a pattern that fills every word of the entry */
static uint32_t pattern_word(unsigned table, uint32_t seed, unsigned w)
{
    return (seed ^ (0x9E3779B1u * (w + 1))) & word_mask(table, w);
}

static void stage_pattern(unsigned table, uint32_t seed)
{
    for (unsigned w = 0; w < entry_words(table); w++) {
        tb_reg_write(ARD_REG_TBL_DATA(w), pattern_word(table, seed, w));
    }
}

/* Compare every staging word of the entry with expected, or with the
 * pattern of seed when expected is NULL */
static void expect_staged(const char *what, unsigned table, uint32_t seed,
                          const uint32_t *expected)
{
    wait_window_idle();
    for (unsigned w = 0; w < entry_words(table); w++) {
        uint32_t want = expected ? expected[w] & word_mask(table, w)
                                 : pattern_word(table, seed, w);
        uint32_t seen = 0;

        tb_reg_read(ARD_REG_TBL_DATA(w), &seen);
        seen &= word_mask(table, w);
        if (seen != want) {
            note("%s: word %u %#x, not %#x", what, w, seen, want);
            return;
        }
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

/* Read one entry of bank and compare every word with the pattern of seed,
 * or with expected when given */
static void expect_bank_entry(unsigned bank, unsigned table, unsigned addr,
                              uint32_t seed, const uint32_t *expected)
{
    char what[64];

    snprintf(what, sizeof what, "read of entry %u of bank %u", addr, bank);
    expect_resp(what, bank_command(bank, table, addr, 1, ARD_TBL_CMD_READ),
                TB_RESP_OKAY);
    expect_staged(what, table, seed, expected);
}

/* Writes that do not fit, all refused */
static void refuse_writes(unsigned bank, unsigned table, unsigned start)
{
    static const char *const what[] = {
        "write of two entries from the last",
        "fill that runs past the end",
        "write of the first entry past the end",
        "write past the end with count 0",
        "write at the depth plus the last entry",
        "write at the largest address",
        "fill of one entry more than the table",
    };
    unsigned depth = reduced_depth(table);
    unsigned last = depth - 1;
    const unsigned addr[] = {last, start, depth, depth, depth + last,
                             ARD_TBL_ADDR_MASK, 0};
    const unsigned count[] = {2, depth - start + 1, 1, 0, 1, 1, depth + 1};

    for (unsigned i = 0; i < sizeof addr / sizeof addr[0]; i++) {
        if (i == 1 && start == last) {
            continue;
        }
        expect_resp(what[i],
                    bank_command(bank, table, addr[i], count[i],
                                 ARD_TBL_CMD_WRITE),
                    TB_RESP_SLVERR);
    }
}

/* Reads past the end, refused with the staging words kept */
static void refuse_reads(unsigned bank, unsigned table, uint32_t seed)
{
    unsigned depth = reduced_depth(table);
    const unsigned addr[] = {depth, depth + depth - 1, ARD_TBL_ADDR_MASK};

    stage_pattern(table, seed);
    for (unsigned i = 0; i < sizeof addr / sizeof addr[0]; i++) {
        char what[64];

        snprintf(what, sizeof what, "read of entry %u", addr[i]);
        expect_resp(what,
                    bank_command(bank, table, addr[i], 1, ARD_TBL_CMD_READ),
                    TB_RESP_SLVERR);
    }
    expect_staged("staging words after the reads past the end", table, seed,
                  NULL);
}

/* The shadow bank takes a fill that ends at the last entry and a write of
 * the last entry, refuses every write that does not fit without writing
 * any entry, reads the entries back and refuses reads past the end */
static void check_shadow_end(unsigned bank, unsigned table)
{
    unsigned depth = reduced_depth(table);
    unsigned last = depth - 1;
    unsigned start = depth > 3 ? depth - 3 : 0;
    uint32_t fill_seed = LAST_PATTERN + (bank << 12) + table;
    uint32_t last_seed = fill_seed ^ FIRST_PATTERN;

    tb_info("table %u of bank %u, the shadow bank: %u entries", table, bank,
            depth);

    /* Sentinel in entry 0, where a wrapped address would land */
    if (start != 0) {
        stage_pattern(table, SENTINEL_PATTERN);
        expect_resp("write of entry 0",
                    bank_command(bank, table, 0, 1, ARD_TBL_CMD_WRITE),
                    TB_RESP_OKAY);
    }

    /* Fill up to the end, then the last entry alone */
    stage_pattern(table, fill_seed);
    expect_resp("fill that ends at the last entry",
                bank_command(bank, table, start, depth - start,
                             ARD_TBL_CMD_WRITE),
                TB_RESP_OKAY);
    stage_pattern(table, last_seed);
    expect_resp("write of the last entry",
                bank_command(bank, table, last, 1, ARD_TBL_CMD_WRITE),
                TB_RESP_OKAY);

    /* Refused writes leave every entry */
    stage_pattern(table, STAGED_PATTERN);
    refuse_writes(bank, table, start);
    expect_staged("staging words after the refused writes", table,
                  STAGED_PATTERN, NULL);
    for (unsigned addr = start; addr < last; addr++) {
        expect_bank_entry(bank, table, addr, fill_seed, NULL);
    }
    expect_bank_entry(bank, table, last, last_seed, NULL);
    if (start != 0) {
        expect_bank_entry(bank, table, 0, SENTINEL_PATTERN, NULL);
    }

    refuse_reads(bank, table, SECOND_PATTERN);
    report(bank, table, depth);
}

/* The active bank refuses every write, reads its last entry (checked when
 * its contents are known) and refuses reads past the end */
static void check_active_end(unsigned bank, unsigned table,
                             const uint32_t *expected)
{
    unsigned depth = reduced_depth(table);
    unsigned last = depth - 1;
    char what[64];

    tb_info("table %u of bank %u, the active bank: %u entries", table, bank,
            depth);
    stage_pattern(table, STAGED_PATTERN);
    expect_resp("write of the last entry of the active bank",
                bank_command(bank, table, last, 1, ARD_TBL_CMD_WRITE),
                TB_RESP_SLVERR);
    refuse_writes(bank, table, depth > 3 ? depth - 3 : 0);
    expect_staged("staging words after the refused writes", table,
                  STAGED_PATTERN, NULL);

    snprintf(what, sizeof what, "read of the last entry of bank %u", bank);
    expect_resp(what, bank_command(bank, table, last, 1, ARD_TBL_CMD_READ),
                TB_RESP_OKAY);
    if (expected) {
        expect_staged(what, table, 0, expected);
    }

    refuse_reads(bank, table, SECOND_PATTERN);
    report(bank, table, depth);
}

/* A count that carries out of an 18-bit sum with the address is still
 * refused. An accepted one keeps the window busy for about 2^18 cycles,
 * so the loop stops at the first. */
static void check_count_wrap(unsigned bank)
{
    for (unsigned table = 0; table < ARD_NUM_TABLES; table++) {
        unsigned last = reduced_depth(table) - 1;
        unsigned count = ARD_TBL_COUNT_MASK + 1 - last;

        if (last == 0) {
            continue;
        }
        if (bank_command(bank, table, last, count, ARD_TBL_CMD_WRITE) !=
            TB_RESP_SLVERR) {
            tb_fail("table %u of bank %u: write of %u entries from entry %u "
                    "answered OKAY",
                    table, bank, count, last);
            return;
        }
    }
    tb_info("writes whose address and count carry past 18 bits refused in "
            "bank %u",
            bank);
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
    report(WINDOW_BANK, ARD_T_PH1, REDUCED_DEPTH);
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

/* Compiled tables of the policy, kept for the reads of the active bank */
static ard_tables policy;

/* Stage the policy in the shadow bank: the design gets every entry that
 * its reduced tables hold, the model the whole tables */
static void stage_policy(void)
{
    ard_rule rules[REVIEW_MAX_RULES];
    char reason[256];
    unsigned count = reduced_rules(rules);

    if (ard_compile(rules, count, &policy, reason, sizeof reason) != 0) {
        tb_fail("rule list refused: %s", reason);
        return;
    }
    flatten_labels(&policy);
    if (policy.sport_classes * policy.dport_classes * policy.proto_classes >
            REDUCED_DEPTH ||
        policy.t1_classes * policy.t2_classes > REDUCED_DEPTH) {
        tb_fail("class counts of the rule list do not fit %u entries",
                REDUCED_DEPTH);
    }

    tb_info("staging %u rules in the reduced tables", count);
    for (unsigned table = 0; table < ARD_NUM_TABLES; table++) {
        const ard_table *source = &policy.table[table];

        for (unsigned addr = 0; addr < reduced_depth(table); addr++) {
            if (ard_tbl_write(tb_rtl(), ARD_SHADOW, table, addr,
                              source->data + (size_t)addr * source->words) !=
                0) {
                tb_fail("table %u entry %u: write refused", table, addr);
            }
        }
    }
    tb_expect_same("rules into the model's shadow bank",
                   ard_load_rules(tb_mdl(), ARD_SHADOW, rules, count, &policy),
                   0);
}

/* Last entry of a policy table */
static const uint32_t *policy_last(unsigned table)
{
    const ard_table *source = &policy.table[table];

    return source->data + (size_t)(reduced_depth(table) - 1) * source->words;
}

/* A write and a read at index past the reduced rules are refused, keep the
 * staging words and leave the slot that the index wraps to unwritten */
static void refuse_slot(unsigned index, const ard_ovl_rule *rule)
{
    const unsigned alias = index % REDUCED_OVL_RULES;
    char what[64];
    uint32_t word;

    tb_info("overlay write and read at index %u, both refused", index);
    snprintf(what, sizeof what, "overlay write at index %u", index);
    tb_expect_u32(what, (uint32_t)ard_ovl_set(tb_rtl(), index, rule),
                  (uint32_t)ARD_E_REFUSED);
    for (unsigned j = 0; j < ARD_OVL_DATA_WORDS; j++) {
        tb_reg_write(ARD_REG_OVL_DATA(j), STAGED_PATTERN + j);
    }
    snprintf(what, sizeof what, "overlay read at index %u", index);
    tb_expect_u32(what,
                  (uint32_t)tb_reg_write(ARD_REG_OVL_CMD,
                                         index | ARD_OVL_CMD_READ),
                  TB_RESP_SLVERR);
    for (unsigned j = 0; j < ARD_OVL_DATA_WORDS; j++) {
        tb_reg_read(ARD_REG_OVL_DATA(j), &word);
        tb_expect_u32("OVL_DATA after the refused read", word,
                      STAGED_PATTERN + j);
    }

    snprintf(what, sizeof what, "read of slot %u", alias);
    tb_expect_u32(what,
                  (uint32_t)tb_reg_write(ARD_REG_OVL_CMD,
                                         alias | ARD_OVL_CMD_READ),
                  TB_RESP_OKAY);
    tb_reg_read(ARD_REG_OVL_DATA(ARD_OVL_DATA_WORDS - 1), &word);
    snprintf(what, sizeof what, "VALID of slot %u after the write at %u",
             alias, index);
    tb_expect_u32(what, word >> 31, 0);
}

/* Write a slot on both and compare its read back */
static void set_slot(unsigned slot, const ard_ovl_rule *rule)
{
    tb_info("overlay write and read at slot %u", slot);
    tb_expect_same("overlay write", ard_ovl_set(tb_rtl(), slot, rule),
                   ard_ovl_set(tb_mdl(), slot, rule));
    for (unsigned j = 0; j < ARD_OVL_DATA_WORDS; j++) {
        tb_write_both(ARD_REG_OVL_DATA(j), 0);
    }
    tb_write_both(ARD_REG_OVL_CMD, slot | ARD_OVL_CMD_READ);
    for (unsigned j = 0; j < ARD_OVL_DATA_WORDS; j++) {
        tb_check_reg("OVL_DATA of the slot", ARD_REG_OVL_DATA(j), ~0u);
    }
}

/* Overlay commands at and past the reduced rule count are refused and
 * change nothing. Slot 1 then takes a rule that the traffic meets, and
 * the last slot one that it never meets. */
static void check_overlay(void)
{
    static const unsigned refused[] = {REDUCED_OVL_RULES, OVERLAY_INDEX,
                                       ARD_OVL_SLOTS - 1};
    ard_ovl_rule rule;
    ard_ovl_rule unused;

    memset(&rule, 0, sizeof rule);
    rule.valid = 1;
    rule.rule.src.addr[0] = 10;
    rule.rule.src.addr[1] = 9;
    rule.rule.src.len = 17;
    rule.rule.sport_hi = 0xFFFF;
    rule.rule.dport_hi = 0xFFFF;
    rule.rule.proto = ARD_PROTO_ICMP;
    rule.rule.action = ARD_ACT_DENY;

    /* Source 192.0.2.0/24, which no frame of the traffic has */
    unused = rule;
    unused.rule.src.addr[0] = 192;
    unused.rule.src.addr[1] = 0;
    unused.rule.src.addr[2] = 2;
    unused.rule.src.len = 25;

    for (unsigned i = 0; i < sizeof refused / sizeof refused[0]; i++) {
        refuse_slot(refused[i], &rule);
    }
    set_slot(OVERLAY_INDEX % REDUCED_OVL_RULES, &rule);
    set_slot(REDUCED_OVL_RULES - 1, &unused);
}

/* Clear with ALL and the given rule field on both */
static void clear_all(unsigned rule)
{
    uint32_t args[ARD_CMD_DATA_WORDS];
    uint32_t completion[ARD_CPL_DATA_WORDS];
    char what[64];
    int rtl;

    memset(args, 0, sizeof args);
    args[ARD_CMD_RULE_WORD] = (rule & ARD_CMD_RULE_MASK) | ARD_CMD_ALL;
    snprintf(what, sizeof what, "CNT_CLEAR with ALL and rule %u", rule);
    rtl = ard_command(tb_rtl(), ARD_OPC_CNT_CLEAR, args, completion);
    tb_expect_same(what, rtl,
                   ard_command(tb_mdl(), ARD_OPC_CNT_CLEAR, args, completion));
    tb_expect_u32(what, (uint32_t)rtl, ARD_CS_DONE);
}

/* Snapshot and clear of the last counter and of ids past it. The ids past
 * it include those that wrap to counters with packets (67 and 4,354) and
 * rule NONE. The model stands for a full-size build, where rule id 4,352
 * is the first one refused. */
static void check_counters(void)
{
    static const unsigned counted[] = {0, 1, 2, 3, REDUCED_CNT_RULES - 1};
    static const unsigned refused[] = {REDUCED_CNT_RULES,
                                       REDUCED_CNT_RULES + 3,
                                       ARD_NUM_RULES - 1,
                                       ARD_NUM_RULES,
                                       ARD_NUM_RULES + 2,
                                       ARD_RULE_NONE};
    const unsigned counted_count = sizeof counted / sizeof counted[0];
    const unsigned refused_count = sizeof refused / sizeof refused[0];
    const unsigned last = REDUCED_CNT_RULES - 1;
    const unsigned full_past = ARD_NUM_RULES;
    char what[64];
    int rtl;

    tb_check_counters(counted, counted_count);

    /* Snapshots */
    tb_info("CNT_RULE %u, then the ids past it", last);
    tb_expect_u32("CNT_RULE write of the last counter",
                  (uint32_t)tb_write_both(ARD_REG_CNT_RULE, last),
                  TB_RESP_OKAY);
    for (unsigned i = 0; i < refused_count; i++) {
        snprintf(what, sizeof what, "CNT_RULE write of %u", refused[i]);
        tb_expect_u32(what,
                      (uint32_t)tb_reg_write(ARD_REG_CNT_RULE, refused[i]),
                      TB_RESP_SLVERR);
    }
    tb_expect_u32("CNT_RULE write past the counters of the model",
                  (uint32_t)ard_reg_write(tb_mdl(), ARD_REG_CNT_RULE, full_past),
                  TB_RESP_SLVERR);
    tb_check_reg("CNT_RULE", ARD_REG_CNT_RULE, ~0u);
    tb_check_reg("CNT_PKT_LO", ARD_REG_CNT_PKT_LO, ~0u);
    tb_check_reg("CNT_PKT_HI", ARD_REG_CNT_PKT_HI, ~0u);
    tb_check_reg("CNT_BYTE_LO", ARD_REG_CNT_BYTE_LO, ~0u);
    tb_check_reg("CNT_BYTE_HI", ARD_REG_CNT_BYTE_HI, ~0u);

    /* Clears of one rule */
    tb_info("CNT_CLEAR %u, then the ids past it", last);
    rtl = ard_cnt_clear(tb_rtl(), last);
    tb_expect_same("CNT_CLEAR of the last counter", rtl,
                   ard_cnt_clear(tb_mdl(), last));
    tb_expect_u32("CNT_CLEAR status of the last counter", (uint32_t)rtl,
                  ARD_CS_DONE);
    rtl = ard_cnt_clear(tb_rtl(), REDUCED_CNT_RULES);
    tb_expect_same("CNT_CLEAR past the last counter", rtl,
                   ard_cnt_clear(tb_mdl(), full_past));
    for (unsigned i = 0; i < refused_count; i++) {
        snprintf(what, sizeof what, "CNT_CLEAR status of %u", refused[i]);
        tb_expect_u32(what, (uint32_t)ard_cnt_clear(tb_rtl(), refused[i]),
                      ARD_CS_BAD_CMD);
    }
    tb_check_counters(counted, counted_count);
    tb_check_reg("IRQ_STATUS", ARD_REG_IRQ_STATUS, ~0u);

    /* Clears of every rule, whatever the rule field holds */
    tb_info("CNT_CLEAR with ALL and rule ids past the counters");
    clear_all(REDUCED_CNT_RULES);
    tb_check_counters(counted, counted_count);
    clear_all(ARD_NUM_RULES);
    clear_all(ARD_RULE_NONE);
    tb_check_counters(counted, counted_count);
}

/* Host entry i of the flush check: UDP from 10.7.0.i + 1 to 10.8.0.1 */
static void flush_key(unsigned i, ard_flow_key *key)
{
    memset(key, 0, sizeof *key);
    key->src[0] = 10;
    key->src[1] = 7;
    key->src[3] = (uint8_t)(i + 1);
    key->dst[0] = 10;
    key->dst[1] = 8;
    key->dst[3] = 1;
    key->sport = (uint16_t)(FLUSH_PORT + i);
    key->dport = 53;
    key->proto = ARD_PROTO_UDP;
}

/* FLOW_FLUSH takes every rule id up to 4,351 at the reduced sizes too, and
 * refuses ids above it. The entries of rules 63 and 256 stand where 4,352
 * and NONE would wrap in 6 or 12 bits. */
static void check_flush(void)
{
    static const unsigned rule[] = {REDUCED_CNT_RULES - 1, REDUCED_CNT_RULES,
                                    ARD_NUM_RULES % ARD_RFC_RULES,
                                    ARD_NUM_RULES - 1};
    static const struct {
        unsigned rule;
        unsigned status;
    } flush[] = {
        {ARD_NUM_RULES - 1, ARD_CS_DONE},
        {REDUCED_CNT_RULES, ARD_CS_DONE},
        {ARD_NUM_RULES, ARD_CS_BAD_CMD},
        {ARD_RULE_NONE, ARD_CS_BAD_CMD},
    };
    const unsigned entries = sizeof rule / sizeof rule[0];
    unsigned flushed = 0;
    ard_flow_key key;
    char what[64];

    for (unsigned i = 0; i < entries; i++) {
        flush_key(i, &key);
        snprintf(what, sizeof what, "insert of an entry of rule %u", rule[i]);
        tb_expect_u32(what,
                      (uint32_t)review_insert(what, &key, ARD_ST_UDP_NEW,
                                              FLUSH_TIMEOUT_US, rule[i]),
                      ARD_CS_DONE);
    }

    for (unsigned f = 0; f < sizeof flush / sizeof flush[0]; f++) {
        int rtl;

        tb_info("FLOW_FLUSH of rule %u", flush[f].rule);
        snprintf(what, sizeof what, "flush of rule %u", flush[f].rule);
        rtl = ard_flow_flush(tb_rtl(), flush[f].rule);
        tb_expect_same(what, rtl, ard_flow_flush(tb_mdl(), flush[f].rule));
        tb_expect_u32(what, (uint32_t)rtl, flush[f].status);
        for (unsigned i = 0; i < entries; i++) {
            if (flush[f].status == ARD_CS_DONE && rule[i] == flush[f].rule) {
                flushed |= 1u << i;
            }
        }
        for (unsigned i = 0; i < entries; i++) {
            int gone = (flushed >> i) & 1;

            flush_key(i, &key);
            snprintf(what, sizeof what, "entry of rule %u", rule[i]);
            review_expect_flow(what, &key,
                               gone ? ARD_CS_NOT_FOUND : ARD_CS_DONE,
                               ARD_ST_UDP_NEW);
        }
    }
}

TB_TEST(reduced_window)
{
    review_capture traffic;

    review_start("table window, overlay, counters and flush at the reduced "
                 "sizes",
                 400000);

    /* Window with bank 1 as the shadow bank */
    check_t1_case();
    for (unsigned table = 0; table < ARD_NUM_TABLES; table++) {
        check_shadow_end(1, table);
        check_active_end(0, table, NULL);
    }

    /* Policy, overlay slots and traffic */
    stage_policy();
    review_commit(0);
    check_overlay();
    review_capture_read(&traffic, "reduced.pcap");
    review_send(&traffic, TRAFFIC_SPACING);
    review_capture_free(&traffic);

    check_counters();
    check_flush();

    /* Window with bank 1 active, holding the policy */
    for (unsigned table = 0; table < ARD_NUM_TABLES; table++) {
        check_active_end(1, table, policy_last(table));
        check_shadow_end(0, table);
    }
    tb_check_stats();

    check_count_wrap(0);
    ard_tables_free(&policy);
}
