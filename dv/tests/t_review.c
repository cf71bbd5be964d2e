/* Steps shared by the design review tests */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "t_review.h"

#define MAX_KEYS 16384
#define COMPLETION_POLL 64
#define FILLER_LINE_LEN 17
#define POISON 0xA5A5A5A5u

static ard_key kept_keys[MAX_KEYS];
static unsigned kept_count;

void review_start(const char *what, uint64_t budget)
{
    tb_info("review test: %s", what);
    tb_set_budget(budget);
    tb_expect_u32("latency L of the checks", TB_LATENCY, REVIEW_LATENCY);
    tb_wait_init_done();
}

void review_capture_read(review_capture *capture, const char *name)
{
    capture->name = name;
    capture->count = tb_pcap_load(name, &capture->frames);
}

void review_capture_load(review_capture *capture, const char *name)
{
    review_capture_read(capture, name);
    for (unsigned i = 0; i < capture->count; i++) {
        if (kept_count == MAX_KEYS) {
            tb_fail("more than %d keys kept for the policy loads", MAX_KEYS);
            return;
        }
        tb_parse_frame(&capture->frames[i], &kept_keys[kept_count++]);
    }
}

void review_capture_free(review_capture *capture)
{
    tb_frames_free(capture->frames, capture->count);
    capture->frames = NULL;
    capture->count = 0;
}

unsigned review_rules(const char *name, const unsigned *index,
                      unsigned lines, ard_rule *rules)
{
    ard_rule given[REVIEW_MAX_RULES];
    unsigned count = tb_read_rules(name, given, REVIEW_MAX_RULES);
    unsigned total = 0;
    ard_rule filler;

    if (index == NULL) {
        memcpy(rules, given, count * sizeof *rules);
        return count;
    }
    if (count != lines) {
        tb_fail("%s holds %u rules, the test places %u", name, count, lines);
        return 0;
    }

    /* Fill with rules of 198.18.0.0/16, which no capture uses */
    memset(&filler, 0, sizeof filler);
    filler.src.addr[0] = 198;
    filler.src.addr[1] = 18;
    filler.src.len = FILLER_LINE_LEN;
    filler.sport_hi = 0xFFFF;
    filler.dport_hi = 0xFFFF;
    filler.proto_any = 1;
    filler.action = ARD_ACT_DENY;
    for (unsigned i = 0; i < lines; i++) {
        if (index[i] + 1 > total) {
            total = index[i] + 1;
        }
    }
    if (total > REVIEW_MAX_RULES) {
        tb_fail("rule index %u beyond the test's list", total - 1);
        return 0;
    }
    for (unsigned r = 0; r < total; r++) {
        rules[r] = filler;
    }
    for (unsigned i = 0; i < lines; i++) {
        rules[index[i]] = given[i];
    }
    return total;
}

/* Table entries read by the kept keys, marked per table */
typedef struct entry_marks {
    uint8_t *used[ARD_NUM_TABLES];
} entry_marks;

static const uint32_t *table_entry(const ard_tables *tables, unsigned id,
                                   unsigned addr)
{
    const ard_table *table = &tables->table[id];

    return table->data + (size_t)addr * table->words;
}

/* Walk one lane as the search does, the branch counting the boundaries
 * at or below the line */
static void mark_lane(const ard_tables *tables, entry_marks *marks,
                      unsigned first, const ard_line *line)
{
    unsigned node = 0;

    for (unsigned level = 0; level < ARD_LBL_LEVELS; level++) {
        const uint32_t *entry = table_entry(tables, first + level, node);
        unsigned branch = 0;

        marks->used[first + level][node] = 1;
        for (unsigned b = 0; b < ARD_LBL_BOUNDS; b++) {
            ard_line bound = ard_line_get(entry, b * ARD_LINE_W);

            branch += ard_line_cmp(&bound, line) <= 0;
        }
        node = node * ARD_LBL_WAYS + branch;
    }
}

static void mark_key(const ard_tables *tables, entry_marks *marks,
                     const ard_key *key)
{
    ard_line src = ard_line_make(key->fam, key->src);
    ard_line dst = ard_line_make(key->fam, key->dst);
    uint32_t count[4];
    uint32_t sport_id;
    uint32_t dport_id;
    uint32_t proto_id;
    uint32_t src_label;
    uint32_t dst_label;
    uint32_t t1_class;
    uint32_t t2_class;
    uint32_t t1_index;
    uint32_t t2_index;
    uint32_t t3_index;
    uint32_t label_mask = (1u << ARD_LABEL_W) - 1;
    unsigned proto_index = ard_proto_index(key);

    mark_lane(tables, marks, ARD_T_LBL_SRC1, &src);
    mark_lane(tables, marks, ARD_T_LBL_DST1, &dst);
    for (unsigned i = 0; i < 4; i++) {
        count[i] = table_entry(tables, ARD_T_BANKREG, i)[0] & 0xFFFF;
        marks->used[ARD_T_BANKREG][i] = 1;
    }

    /* Mark phase 0 and the three crosses by the specified indices */
    marks->used[ARD_T_PH0_SPORT][key->sport] = 1;
    marks->used[ARD_T_PH0_DPORT][key->dport] = 1;
    marks->used[ARD_T_PH0_PROTO][proto_index] = 1;
    sport_id = table_entry(tables, ARD_T_PH0_SPORT, key->sport)[0] & 0xFFFF;
    dport_id = table_entry(tables, ARD_T_PH0_DPORT, key->dport)[0] & 0xFFFF;
    proto_id = table_entry(tables, ARD_T_PH0_PROTO, proto_index)[0] & 0xFFFF;
    t1_index = ((sport_id * count[ARD_BR_CNT_DPORT] + dport_id) *
                    count[ARD_BR_CNT_PROTO] +
                proto_id) %
               ARD_T1_DEPTH;
    src_label = ard_label_lookup(tables, ARD_T_LBL_SRC1, &src) & label_mask;
    dst_label = ard_label_lookup(tables, ARD_T_LBL_DST1, &dst) & label_mask;
    t2_index = (src_label * count[ARD_BR_CNT_DLABEL] + dst_label) %
               ARD_T2_DEPTH;
    t1_class = table_entry(tables, ARD_T_PH1, t1_index)[0] & 0xFFFF;
    t2_class = table_entry(tables, ARD_T_PH2, t2_index)[0] & 0xFFFF;
    t3_index = (t1_class * count[ARD_BR_CNT_T2] + t2_class) % ARD_T3_DEPTH;
    marks->used[ARD_T_PH1][t1_index] = 1;
    marks->used[ARD_T_PH2][t2_index] = 1;
    marks->used[ARD_T_PH3][t3_index] = 1;
}

/* The marked entries alone must classify every kept key as the whole
 * tables do, with every other entry overwritten */
static void check_marks(const ard_tables *tables, const entry_marks *marks)
{
    ard_tables poisoned;
    unsigned wrong = 0;

    if (ard_tables_alloc(&poisoned) != 0) {
        tb_fail("no memory for the table check");
        return;
    }
    for (unsigned id = 0; id < ARD_NUM_TABLES; id++) {
        const ard_table *table = &tables->table[id];
        ard_table *copy = &poisoned.table[id];

        for (unsigned addr = 0; addr < table->depth; addr++) {
            for (unsigned w = 0; w < table->words; w++) {
                copy->data[(size_t)addr * table->words + w] =
                    marks->used[id][addr]
                        ? table->data[(size_t)addr * table->words + w]
                        : POISON;
            }
        }
    }
    for (unsigned k = 0; k < kept_count; k++) {
        ard_match full = ard_tables_classify(tables, &kept_keys[k]);
        ard_match part = ard_tables_classify(&poisoned, &kept_keys[k]);

        if (kept_keys[k].exc == 0 &&
            (full.match != part.match || full.action != part.action ||
             full.rule != part.rule)) {
            wrong++;
        }
    }
    if (wrong != 0) {
        tb_fail("%u keys classify differently from the marked entries alone",
                wrong);
    }
    ard_tables_free(&poisoned);
}

/* Write the marked entries, a run of equal neighbours with one fill */
static unsigned write_marked(const ard_tables *tables,
                             const entry_marks *marks)
{
    unsigned commands = 0;

    for (unsigned id = 0; id < ARD_NUM_TABLES; id++) {
        const ard_table *table = &tables->table[id];
        unsigned addr = 0;

        while (addr < table->depth) {
            const uint32_t *entry = table_entry(tables, id, addr);
            unsigned run = 1;

            if (!marks->used[id][addr]) {
                addr++;
                continue;
            }
            while (addr + run < table->depth && marks->used[id][addr + run] &&
                   memcmp(entry, table_entry(tables, id, addr + run),
                          4 * table->words) == 0) {
                run++;
            }
            if (ard_tbl_fill(tb_rtl(), ARD_SHADOW, id, addr, run, entry) !=
                0) {
                tb_fail("table %u entry %u: write refused", id, addr);
            }
            commands++;
            addr += run;
        }
    }
    return commands;
}

void review_stage(const ard_rule *rules, unsigned count)
{
    ard_tables tables;
    entry_marks marks;
    char reason[256];
    ard_key none;
    int64_t start = tb_now();
    unsigned commands;

    if (ard_compile(rules, count, &tables, reason, sizeof reason) != 0) {
        tb_fail("rule list of %u rules refused: %s", count, reason);
        return;
    }
    for (unsigned id = 0; id < ARD_NUM_TABLES; id++) {
        marks.used[id] = calloc(tables.table[id].depth, 1);
    }

    /* Mark the all-zero key too, which exception packets carry */
    memset(&none, 0, sizeof none);
    mark_key(&tables, &marks, &none);
    for (unsigned k = 0; k < kept_count; k++) {
        mark_key(&tables, &marks, &kept_keys[k]);
    }
    check_marks(&tables, &marks);

    tb_info("staging %u rules for %u keys", count, kept_count);
    commands = write_marked(&tables, &marks);
    tb_expect_same("rules into the model's shadow bank",
                   ard_load_rules(tb_mdl(), ARD_SHADOW, rules, count, &tables),
                   0);
    tb_info("staged with %u table writes in %lld cycles", commands,
            (long long)(tb_now() - start));
    for (unsigned id = 0; id < ARD_NUM_TABLES; id++) {
        free(marks.used[id]);
    }
    ard_tables_free(&tables);
}

int review_commit(unsigned flags)
{
    int rtl = ard_commit(tb_rtl(), flags);
    int mdl = ard_commit(tb_mdl(), flags);

    tb_expect_same(flags & ARD_REVALIDATE ? "revalidating commit" : "commit",
                   rtl, mdl);
    tb_expect_u32("commit status", (uint32_t)rtl, ARD_CS_DONE);
    return rtl;
}

void review_port_counts(unsigned *counts)
{
    for (int port = 0; port < TB_PORTS; port++) {
        counts[port] = 0;
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            counts[port]++;
        }
    }
}

/* Reasons whose forward bit comes from an action register */
static int reason_fixes_forward(unsigned reason, int *forward)
{
    switch (reason) {
    case ARD_RSN_FWD_RULE:
    case ARD_RSN_FWD_FLOW:
    case ARD_RSN_FWD_STATELESS:
        *forward = 1;
        return 1;
    case ARD_RSN_EXCEPTION:
    case ARD_RSN_NO_POLICY:
    case ARD_RSN_COLLISION:
        return 0;
    default:
        *forward = 0;
        return 1;
    }
}

void review_check_sent(const unsigned *first)
{
    unsigned checked = 0;

    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            unsigned mark = pkt->tag & 0xFF;
            int forward;

            if (pkt->index < first[port] || mark == 0 ||
                !reason_fixes_forward(mark - 1, &forward)) {
                continue;
            }
            checked++;
            if (!pkt->resolved) {
                tb_fail("port %d packet %u never left", port, pkt->index);
            } else if (pkt->observed_fwd != forward) {
                tb_fail("port %d packet %u: design %s it, the capture "
                        "expects %s",
                        port, pkt->index,
                        pkt->observed_fwd ? "forwarded" : "dropped",
                        tb_reason_name(mark - 1));
            }
        }
    }
    tb_info("%u marked packets checked on the design", checked);
}

void review_send(const review_capture *capture, unsigned spacing)
{
    unsigned first[TB_PORTS];

    tb_info("sending %s: %u frames", capture->name, capture->count);
    review_port_counts(first);
    tb_send_capture(capture->frames, capture->count, spacing);
    tb_drain();
    tb_check_marks();
    review_check_sent(first);
}

tb_pkt *review_send_frame(const tb_frame *frame, int mac_error)
{
    int mark = tb_frame_mark(frame);
    tb_pkt *pkt = tb_send(tb_frame_port(frame), frame->data, frame->len,
                          mac_error, NULL);

    if (pkt != NULL && mark >= 0) {
        pkt->tag = (uint32_t)mark + 1;
    }
    return pkt;
}

void review_frame_flow(const tb_frame *frame, ard_flow_key *key)
{
    ard_key parsed;

    tb_parse_frame(frame, &parsed);
    tb_flow_key(&parsed, key);
}

ard_flow_rsp review_query(const char *what, const ard_flow_key *key)
{
    ard_flow_rsp rtl;
    ard_flow_rsp mdl;

    memset(&rtl, 0, sizeof rtl);
    memset(&mdl, 0, sizeof mdl);
    ard_flow_query(tb_rtl(), key, &rtl);
    ard_flow_query(tb_mdl(), key, &mdl);
    tb_expect_same_rsp(what, &rtl, &mdl, 1);
    return rtl;
}

ard_flow_rsp review_expect_flow(const char *what, const ard_flow_key *key,
                                unsigned status, unsigned state)
{
    ard_flow_rsp rtl = review_query(what, key);

    if (rtl.status != status) {
        tb_fail("%s: design status %u, expected %u", what, rtl.status,
                status);
    } else if (status == ARD_CS_DONE && rtl.state != state) {
        tb_fail("%s: design state %u, expected %u", what, rtl.state, state);
    }
    tb_info("%s: status %u state %u age %u us rule %u", what, rtl.status,
            rtl.state, rtl.age_us, rtl.rule);
    return rtl;
}

int review_insert(const char *what, const ard_flow_key *key, unsigned state,
                  uint32_t timeout_us, unsigned rule)
{
    int rtl = ard_flow_insert_rule(tb_rtl(), key, state, timeout_us, rule);
    int mdl = ard_flow_insert_rule(tb_mdl(), key, state, timeout_us, rule);

    tb_expect_same(what, rtl, mdl);
    return rtl;
}

void review_push(unsigned opcode, const uint32_t *args)
{
    for (unsigned j = 0; j < ARD_CMD_DATA_WORDS; j++) {
        ard_reg_write(tb_rtl(), ARD_REG_CMD_DATA(j), args[j]);
    }

    /* Push through the host call layer, so that its sequence count
     * stays right for the calls that follow */
    if (ard_reg_write(tb_rtl(), ARD_REG_CMD_PUSH, opcode) != TB_RESP_OKAY) {
        tb_fail("CMD_PUSH of opcode %u refused", opcode);
    }
}

int review_take_completion(unsigned opcode, int64_t limit, uint32_t *words)
{
    int64_t until = tb_now() + limit;
    uint32_t count = 0;

    while ((count & 0xF) == 0) {
        if (tb_now() > until) {
            tb_fail("no completion of opcode %u within %lld cycles", opcode,
                    (long long)limit);
            return -1;
        }
        tb_wait(COMPLETION_POLL);
        tb_reg_read(ARD_REG_CPL_COUNT, &count);
    }
    for (unsigned j = 0; j < ARD_CPL_DATA_WORDS; j++) {
        tb_reg_read(ARD_REG_CPL_DATA(j), &words[j]);
    }
    tb_reg_write(ARD_REG_CPL_POP, 1);
    if ((words[0] >> 4 & 0xF) != opcode) {
        tb_fail("completion 0x%08x is not of opcode %u", words[0], opcode);
        return -1;
    }
    return (int)(words[0] & 0xF);
}

void review_catch_up(void)
{
    int64_t model_time = (int64_t)ard_model_time(tb_model_raw());

    if (model_time > tb_now()) {
        tb_info("waiting for the model, which ran to cycle %lld",
                (long long)model_time);
        tb_wait_until(model_time + 2 * ARD_D);
    }
}

uint32_t review_stat(unsigned index)
{
    uint32_t value = 0;

    tb_reg_read(ARD_REG_STAT(index), &value);
    return value;
}

void review_check_stats_except(uint32_t skip)
{
    tb_totals totals;

    tb_traffic_settle();
    tb_get_totals(&totals);
    for (unsigned i = 0; i < ARD_STAT_COUNT; i++) {
        uint32_t rtl = review_stat(i);
        uint32_t mdl = 0;
        char what[24];

        if (skip >> i & 1) {
            continue;
        }
        ard_reg_read(tb_mdl_now(), ARD_REG_STAT(i), &mdl);
        snprintf(what, sizeof what, "STAT %u", i);
        if (i <= ARD_STAT_DROP1) {
            uint64_t seen = i < 2   ? totals.sent[i]
                            : i < 4 ? totals.forwarded[i - 2]
                                    : totals.dropped[i - 4];

            tb_expect_u32(what, rtl, (uint32_t)seen);
        } else if (i == ARD_STAT_LOG_DROP) {
            tb_expect_u32(what, rtl, (uint32_t)totals.log_missing);
        } else {
            tb_expect_u32(what, rtl, mdl);
        }
    }
    tb_info("statistics compared, mask 0x%04x left out", skip);
}
