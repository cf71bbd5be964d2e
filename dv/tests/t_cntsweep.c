/* Packets counted while a counter clear of every rule sweeps */

#include <stdio.h>
#include <string.h>

#include "tb_check.h"

#define MAX_RULES 8
#define RULES 4
#define BEFORE 200
#define AFTER 60
#define SPACING 4
#define LEAD 1500
#define WINDOW 12000
#define SWEEP_CYCLES 4352

/* Rule id and frame length of each traffic class of the case script. Two
 * classes move to overlay slots, whose ids the sweep reaches last. */
static const unsigned class_rule[RULES] = {0, 4224, 2, 4351};
static const unsigned class_length[RULES] = {64, 128, 100, 200};

static int class_of(unsigned rule)
{
    for (int c = 0; c < RULES; c++) {
        if (class_rule[c] == rule) {
            return c;
        }
    }
    return -1;
}

/* Send frames from next on, each port's first beats at least SPACING idle
 * cycles apart, until both ports are booked up to the given cycle */
static unsigned send_until(const tb_frame *frames, unsigned count,
                           unsigned next, int64_t until)
{
    unsigned gaps[ARD_MAX_FRAME / ARD_BEAT_BYTES] = {SPACING};

    while (next < count) {
        int port = tb_frame_port(&frames[next]);

        if (tb_port_next_start(0) > until && tb_port_next_start(1) > until) {
            break;
        }
        tb_send(port, frames[next].data, frames[next].len, 0, gaps);
        next++;
    }
    return next;
}

/* Counters of every class on both backends */
static void read_counters(uint64_t rtl[RULES][2], uint64_t mdl[RULES][2])
{
    for (unsigned c = 0; c < RULES; c++) {
        ard_cnt_read(tb_rtl(), class_rule[c], &rtl[c][0], &rtl[c][1]);
        ard_cnt_read(tb_mdl_now(), class_rule[c], &mdl[c][0], &mdl[c][1]);
    }
}

/* Give the RFC rule of a class to an overlay slot of priority 0 */
static void move_to_overlay(const ard_rule *rule, unsigned id)
{
    ard_ovl_rule slot;

    memset(&slot, 0, sizeof slot);
    slot.rule = *rule;
    slot.prio = 0;
    slot.valid = 1;
    tb_expect_same("overlay set",
                   ard_ovl_set(tb_rtl(), id - ARD_OVL_BASE, &slot),
                   ard_ovl_set(tb_mdl(), id - ARD_OVL_BASE, &slot));
}

TB_TEST(cntsweep)
{
    ard_rule rules[MAX_RULES];
    tb_frame *frames;
    unsigned count;
    unsigned rule_count;
    unsigned next;
    unsigned first_index[TB_PORTS];
    int64_t push;
    int64_t done;
    int64_t last_exit = 0;
    uint64_t lower[RULES] = {0};
    uint64_t upper[RULES] = {0};
    uint64_t rtl[RULES][2];
    uint64_t mdl[RULES][2];
    uint64_t rtl_after[RULES][2];
    uint64_t mdl_after[RULES][2];
    int status;

    tb_set_budget(400000);
    rule_count = tb_read_rules("cntsweep.rules", rules, MAX_RULES);
    count = tb_pcap_load("cntsweep.pcap", &frames);
    tb_wait_init_done();
    tb_load_policy(rules, rule_count, 0);
    for (unsigned c = 0; c < RULES; c++) {
        if (class_rule[c] >= ARD_OVL_BASE) {
            move_to_overlay(&rules[c], class_rule[c]);
        }
    }

    /* Count traffic of every rule before the clear */
    tb_info("%u frames before the clear", BEFORE);
    next = send_until(frames, BEFORE, 0, INT64_MAX);
    tb_drain();
    tb_check_counters(class_rule, RULES);

    /* Clear every counter in the middle of steady traffic on both ports */
    for (int port = 0; port < TB_PORTS; port++) {
        first_index[port] = 0;
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            first_index[port] = pkt->index + 1;
        }
    }
    next = send_until(frames, count - AFTER, next, tb_now() + WINDOW);
    tb_wait(LEAD);
    tb_info("CNT_CLEAR of every rule under traffic");
    status = ard_cnt_clear(tb_rtl(), ARD_CNT_ALL);
    push = tb_last_push();
    done = tb_now();
    tb_expect_same("CNT_CLEAR", status, ard_cnt_clear(tb_mdl(), ARD_CNT_ALL));
    tb_info("clear accepted at cycle %lld, completion seen at %lld",
            (long long)push, (long long)done);
    if (done - push < SWEEP_CYCLES) {
        tb_fail("CNT_CLEAR completed %lld cycles after its push, before a "
                "sweep of %u counters could end",
                (long long)(done - push), SWEEP_CYCLES);
    }
    tb_drain();

    /* A packet that left before the push must be gone, one that left
     * after the completion must be counted, and any in between may be */
    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            int64_t exit_cycle = pkt->cycle[pkt->beats - 1] + TB_LATENCY;
            int c = class_of(pkt->result.rule);

            if (pkt->index < first_index[port]) {
                continue;
            }
            if (c < 0) {
                tb_fail("port %d packet %u: rule %u, outside the test's rules",
                        port, pkt->index, pkt->result.rule);
                continue;
            }
            if (pkt->len != class_length[c]) {
                tb_fail("port %d packet %u of rule %u: %u bytes, expected %u",
                        port, pkt->index, class_rule[c], pkt->len,
                        class_length[c]);
            }
            upper[c] += exit_cycle >= push;
            lower[c] += exit_cycle > done;
            if (exit_cycle > last_exit) {
                last_exit = exit_cycle;
            }
        }
    }
    if (last_exit <= done) {
        tb_fail("traffic ended at cycle %lld, before the clear completed",
                (long long)last_exit);
    }
    read_counters(rtl, mdl);
    for (unsigned c = 0; c < RULES; c++) {
        unsigned rule = class_rule[c];

        tb_info("rule %u: design %llu packets, model %llu, allowed %llu to "
                "%llu",
                rule, (unsigned long long)rtl[c][0],
                (unsigned long long)mdl[c][0], (unsigned long long)lower[c],
                (unsigned long long)upper[c]);
        if (rtl[c][0] < lower[c] || rtl[c][0] > upper[c]) {
            tb_fail("rule %u: design counted %llu packets, outside %llu to "
                    "%llu",
                    rule, (unsigned long long)rtl[c][0],
                    (unsigned long long)lower[c], (unsigned long long)upper[c]);
        }
        if (mdl[c][0] < lower[c] || mdl[c][0] > upper[c]) {
            tb_fail("rule %u: model counted %llu packets, outside %llu to "
                    "%llu",
                    rule, (unsigned long long)mdl[c][0],
                    (unsigned long long)lower[c], (unsigned long long)upper[c]);
        }
        if (rtl[c][1] != rtl[c][0] * class_length[c]) {
            tb_fail("rule %u: %llu bytes for %llu packets of %u bytes", rule,
                    (unsigned long long)rtl[c][1],
                    (unsigned long long)rtl[c][0], class_length[c]);
        }
    }

    /* Later packets add to both backends alike */
    tb_info("%u frames after the clear", AFTER);
    send_until(frames, count, next, INT64_MAX);
    tb_drain();
    read_counters(rtl_after, mdl_after);
    for (unsigned c = 0; c < RULES; c++) {
        for (unsigned kind = 0; kind < 2; kind++) {
            char what[48];

            snprintf(what, sizeof what, "rule %u %s added after the clear",
                     class_rule[c], kind ? "bytes" : "packets");
            tb_expect_u32(what, (uint32_t)(rtl_after[c][kind] - rtl[c][kind]),
                          (uint32_t)(mdl_after[c][kind] - mdl[c][kind]));
        }
    }

    tb_check_stats();
    tb_frames_free(frames, count);
}
