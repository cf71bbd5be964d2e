/* Commits while both ports run at line rate */

#include <stdlib.h>

#include "tb_check.h"

#define MAX_RULES 4
#define COMMITS 3
#define POLICY_OLD 1u
#define POLICY_NEW 2u

static ard_rule policy[2][MAX_RULES];
static unsigned policy_count[2];

/* Policy live before the commit in progress (0 or 1) */
static unsigned old_policy;

static void verdict_under(const tb_pkt *pkt, unsigned which,
                          ard_pkt_result *result)
{
    ard_match match = ard_classify_linear(policy[which], policy_count[which],
                                          NULL, 0, &pkt->result.key);

    *result = pkt->result;
    tb_stateless_verdict(&pkt->result.key, match, ARD_ACT_DENY, result);
}

/* Take whichever policy the design's forward bit shows, and remember it
 * in the tag; when both agree the packet tells nothing */
static void choose_policy(tb_pkt *pkt, int observed_fwd,
                          ard_pkt_result *result)
{
    ard_pkt_result old_result;
    ard_pkt_result new_result;

    verdict_under(pkt, old_policy, &old_result);
    verdict_under(pkt, 1 - old_policy, &new_result);
    if (old_result.fwd == new_result.fwd) {
        *result = old_result;
        pkt->tag = 0;
    } else if ((int)new_result.fwd == observed_fwd) {
        *result = new_result;
        pkt->tag = POLICY_NEW;
    } else {
        *result = old_result;
        pkt->tag = POLICY_OLD;
    }
}

/* Packets of both ports in slot order */
static int slot_order(const void *a, const void *b)
{
    const tb_pkt *const *x = a;
    const tb_pkt *const *y = b;

    return (*x)->slot < (*y)->slot ? -1 : (*x)->slot > (*y)->slot;
}

/* Within the commit's window the policies must not interleave, before it
 * every packet has the old one and after it the new one */
static void check_commit(int64_t push, int64_t done, unsigned commit)
{
    tb_pkt **order;
    unsigned total = 0;
    unsigned n = 0;
    int64_t last_old = -1;
    int64_t first_new = -1;

    for (int port = 0; port < TB_PORTS; port++) {
        for (tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            total++;
        }
    }
    order = calloc(total, sizeof *order);
    for (int port = 0; port < TB_PORTS; port++) {
        for (tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            if (pkt->tag != 0 && pkt->tag >> 8 == commit + 1) {
                order[n++] = pkt;
            }
        }
    }
    qsort(order, n, sizeof *order, slot_order);
    for (unsigned i = 0; i < n; i++) {
        const tb_pkt *pkt = order[i];
        unsigned which = pkt->tag & 0xFF;

        if (which == POLICY_OLD) {
            last_old = (int64_t)pkt->slot;
            if (first_new >= 0) {
                tb_fail("commit %u: port %d packet %u (slot %llu) has the "
                        "old policy after a packet of slot %lld had the new",
                        commit, pkt->port, pkt->index,
                        (unsigned long long)pkt->slot, (long long)first_new);
            }
            if ((int64_t)pkt->slot > done) {
                tb_fail("commit %u: port %d packet %u slotted at %llu, after "
                        "the commit completed at %lld, has the old policy",
                        commit, pkt->port, pkt->index,
                        (unsigned long long)pkt->slot, (long long)done);
            }
        } else {
            if (first_new < 0) {
                first_new = (int64_t)pkt->slot;
            }
            if ((int64_t)pkt->slot < push) {
                tb_fail("commit %u: port %d packet %u slotted at %llu, "
                        "before the push at %lld, has the new policy",
                        commit, pkt->port, pkt->index,
                        (unsigned long long)pkt->slot, (long long)push);
            }
        }
    }
    tb_info("commit %u: pushed at %lld, done at %lld; last old slot %lld, "
            "first new slot %lld, over %u packets",
            commit, (long long)push, (long long)done, (long long)last_old,
            (long long)first_new, n);
    free(order);
}

TB_TEST(commit)
{
    tb_frame *frames;
    unsigned frame_count;
    unsigned next[TB_PORTS] = {0, 0};
    ard_tables tables[2];
    char reason[128];
    int64_t push[COMMITS];
    int64_t done[COMMITS];

    tb_set_budget(400000);
    policy_count[0] = tb_read_rules("commit_a.rules", policy[0], MAX_RULES);
    policy_count[1] = tb_read_rules("commit_b.rules", policy[1], MAX_RULES);
    for (int p = 0; p < 2; p++) {
        if (ard_compile(policy[p], policy_count[p], &tables[p], reason,
                        sizeof reason) != 0) {
            tb_fail("policy %d refused: %s", p, reason);
            return;
        }
    }
    frame_count = tb_pcap_load("rate64.pcap", &frames);
    tb_wait_init_done();
    tb_load_policy(policy[0], policy_count[0], 0);
    tb_set_verdict_hook(choose_policy);

    for (unsigned commit = 0; commit < COMMITS; commit++) {
        unsigned incoming = (commit + 1) % 2;
        int rtl;
        int mdl;

        /* Stage the other policy, then keep both ports busy */
        old_policy = 1 - incoming;
        tb_load_rules(policy[incoming], policy_count[incoming],
                      &tables[incoming]);
        for (int port = 0; port < TB_PORTS; port++) {
            while (tb_port_next_start(port) - tb_now() < 600 &&
                   next[port] < frame_count) {
                const tb_frame *frame = &frames[next[port]++];

                if (tb_frame_port(frame) == port) {
                    tb_send(port, frame->data, frame->len, 0, NULL);
                }
            }
        }
        tb_wait(200);

        /* Commit in the middle of the traffic */
        rtl = ard_commit(tb_rtl(), commit == 1 ? ARD_REVALIDATE : 0);
        done[commit] = tb_last_reply();
        push[commit] = tb_last_push();
        mdl = ard_commit(tb_mdl(), commit == 1 ? ARD_REVALIDATE : 0);
        tb_expect_same("commit", rtl, mdl);
        tb_drain();
        for (int port = 0; port < TB_PORTS; port++) {
            for (tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
                 pkt = pkt->next) {
                if (pkt->tag != 0 && pkt->tag < 0x100) {
                    pkt->tag |= (commit + 1) << 8;
                }
            }
        }
        check_commit(push[commit], done[commit], commit);
    }
    tb_set_verdict_hook(NULL);
    tb_check_stats();
    for (int p = 0; p < 2; p++) {
        ard_tables_free(&tables[p]);
    }
    tb_frames_free(frames, frame_count);
}
