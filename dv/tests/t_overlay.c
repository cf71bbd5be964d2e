/* Overlay rules set while both ports run at line rate */

#include <string.h>

#include "tb_check.h"

#define CHANGES 24
#define SLOTS_USED 16
#define MAX_RULES 4

static ard_rule rfc_rules[MAX_RULES];
static unsigned rfc_count;

/* Overlay after each change, and the cycles at which the design accepted
 * each set and answered it */
static ard_ovl_rule overlay[CHANGES + 1][ARD_OVL_RULES];
static int64_t accepted[CHANGES + 1];
static int64_t answered[CHANGES + 1];
static unsigned changes_made;
static int slot_written[ARD_OVL_RULES];

static void verdict_with(const tb_pkt *pkt, unsigned state,
                         ard_pkt_result *result)
{
    ard_match match = ard_classify_linear(rfc_rules, rfc_count,
                                          overlay[state], ARD_OVL_RULES,
                                          &pkt->result.key);

    *result = pkt->result;
    tb_stateless_verdict(&pkt->result.key, match, ARD_ACT_DENY, result);
}

static int same_verdict(const ard_pkt_result *a, const ard_pkt_result *b)
{
    return a->fwd == b->fwd && a->reason == b->reason && a->rule == b->rule;
}

/* Before a set the old rule, after its answer the new one, in between
 * either */
static void check_overlay(tb_pkt *pkt, int observed_fwd,
                          ard_pkt_result *result)
{
    int64_t slot = (int64_t)pkt->slot;
    unsigned state = 0;
    ard_pkt_result before;
    ard_pkt_result after;

    while (state < changes_made && answered[state + 1] < slot) {
        state++;
    }
    verdict_with(pkt, state, &before);
    if (state == changes_made || slot < accepted[state + 1]) {
        if (!same_verdict(&before, result)) {
            tb_fail("port %d packet %u: model verdict %s rule %u, linear "
                    "search %s rule %u",
                    pkt->port, pkt->index, tb_reason_name(result->reason),
                    result->rule, tb_reason_name(before.reason), before.rule);
        }
        *result = before;
        return;
    }

    verdict_with(pkt, state + 1, &after);
    *result = (int)after.fwd == observed_fwd ? after : before;
    if (!after.fwd && !before.fwd && !same_verdict(&before, &after)) {
        pkt->has_alternative = 1;
        pkt->alternative = after;
    }
}

static void random_overlay_rule(const tb_frame *frames, unsigned count,
                                ard_ovl_rule *rule)
{
    ard_key key;

    memset(rule, 0, sizeof *rule);
    if (tb_rand_range(0, 3) == 0) {
        return;
    }
    tb_parse_frame(&frames[tb_rand_range(0, count - 1)], &key);
    rule->valid = 1;
    rule->prio = tb_rand_range(0, 4) == 0 ? tb_rand_range(1, 40) : 0;
    rule->rule.action = tb_rand_range(0, 2) ? ARD_ACT_DENY : ARD_ACT_ALLOW;
    rule->rule.src.fam = key.fam;
    memcpy(rule->rule.src.addr, key.src, 16);
    rule->rule.src.len = tb_rand_range(0, 1) ? 0 : (key.fam ? 129 : 33) -
                                                       tb_rand_range(0, 12);
    rule->rule.src = ard_prefix_normal(&rule->rule.src);
    rule->rule.dst.fam = key.fam;
    memcpy(rule->rule.dst.addr, key.dst, 16);
    rule->rule.dst.len = tb_rand_range(0, 1) ? 0 : (key.fam ? 129 : 33);
    rule->rule.sport_hi = 65535;
    rule->rule.dport_lo = tb_rand_range(0, 1) ? key.dport : 0;
    rule->rule.dport_hi = rule->rule.dport_lo ? key.dport : 65535;
    rule->rule.proto_any = tb_rand_range(0, 1);
    rule->rule.proto = key.proto;
}

TB_TEST(overlay)
{
    tb_frame *frames;
    unsigned frame_count;
    unsigned next[TB_PORTS] = {0, 0};

    tb_set_budget(400000);
    rfc_count = tb_read_rules("overlay.rules", rfc_rules, MAX_RULES);
    frame_count = tb_pcap_load("rate64.pcap", &frames);
    tb_wait_init_done();
    tb_load_policy(rfc_rules, rfc_count, 0);
    tb_set_verdict_hook(check_overlay);

    for (unsigned change = 1; change <= CHANGES; change++) {
        unsigned slot = tb_rand_range(0, SLOTS_USED - 1);
        ard_ovl_rule rule;
        int rtl;
        int mdl;

        /* Keep both ports at line rate */
        for (int port = 0; port < TB_PORTS; port++) {
            while (tb_port_next_start(port) - tb_now() < 400 &&
                   next[port] < frame_count) {
                const tb_frame *frame = &frames[next[port]++];

                if (tb_frame_port(frame) == port) {
                    tb_send(port, frame->data, frame->len, 0, NULL);
                }
            }
        }
        tb_wait(tb_rand_range(20, 200));

        random_overlay_rule(frames, frame_count, &rule);
        memcpy(overlay[change], overlay[change - 1], sizeof overlay[0]);
        overlay[change][slot] = rule;
        slot_written[slot] = 1;
        rtl = ard_ovl_set(tb_rtl(), slot, &rule);
        accepted[change] = tb_last_accept();
        answered[change] = tb_last_reply();
        mdl = ard_ovl_set(tb_mdl(), slot, &rule);
        changes_made = change;
        tb_expect_same("overlay set", rtl, mdl);
        tb_info("overlay slot %u: valid %u prio %u action %u, accepted at "
                "%lld",
                slot, rule.valid, rule.prio, rule.rule.action,
                (long long)accepted[change]);
    }
    tb_drain();
    tb_set_verdict_hook(NULL);

    /* Slots read back the same from both. Only the valid bit of a slot
     * never written since reset is defined. */
    for (unsigned slot = 0; slot < SLOTS_USED; slot++) {
        ard_ovl_rule rtl;
        ard_ovl_rule mdl;
        int written = slot_written[slot];

        memset(&rtl, 0, sizeof rtl);
        memset(&mdl, 0, sizeof mdl);
        ard_ovl_get(tb_rtl(), slot, &rtl);
        ard_ovl_get(tb_mdl(), slot, &mdl);
        if (written ? memcmp(&rtl, &mdl, sizeof rtl) != 0
                    : rtl.valid != mdl.valid) {
            tb_fail("overlay slot %u (%s) reads back differently: valid %u "
                    "prio %u action %u, model valid %u prio %u action %u",
                    slot, written ? "written" : "not written", rtl.valid,
                    rtl.prio, rtl.rule.action, mdl.valid, mdl.prio,
                    mdl.rule.action);
        }
    }
    tb_check_stats();
    tb_frames_free(frames, frame_count);
}
