/* Collision rate at 85 % occupancy under churn */

#include <string.h>

#include "t_review.h"

/* Fill frames at the head of churn.pcap, as its generator writes them */
#define FILL_CONNECTIONS 27852u
#define TABLE_ENTRIES (ARD_FT_TABLES * ARD_FT_BUCKETS * ARD_FT_WAYS)

typedef struct phase_count {
    unsigned syns;
    unsigned created;
    unsigned collisions;
    unsigned rsts;
    unsigned removed;
} phase_count;

/* Outcomes of the packets of both ports from the given counts on */
static void count_phase(const unsigned *first, phase_count *count)
{
    memset(count, 0, sizeof *count);
    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            const ard_pkt_result *result = &pkt->result;

            if (pkt->index < first[port]) {
                continue;
            }
            if (result->key.flags >> ARD_TCP_SYN & 1) {
                count->syns++;
                count->created += result->reason == ARD_RSN_FWD_FLOW;
                count->collisions += result->reason == ARD_RSN_COLLISION;
            } else if (result->key.flags >> ARD_TCP_RST & 1) {
                count->rsts++;
                count->removed += result->reason == ARD_RSN_FWD_FLOW;
            }
        }
    }
}

/* Send part of the capture and report its outcome */
static void run_phase(const char *what, const tb_frame *frames,
                      unsigned count, phase_count *outcome,
                      uint32_t *collision_stat)
{
    unsigned first[TB_PORTS];
    uint32_t before = review_stat(ARD_STAT_COLLISION);
    uint32_t inserted;
    uint32_t removed;
    unsigned live;
    int64_t start = tb_now();

    review_port_counts(first);
    tb_info("%s: sending %u frames", what, count);
    tb_send_capture(frames, count, 1);
    tb_drain();
    count_phase(first, outcome);
    *collision_stat = review_stat(ARD_STAT_COLLISION) - before;
    live = ard_model_flow_live(tb_model());
    inserted = review_stat(ARD_STAT_INSERT);
    removed = review_stat(ARD_STAT_REMOVE);
    tb_expect_u32("entries held by the design (INSERT - REMOVE)",
                  inserted - removed, live);
    tb_expect_u32("collisions counted by the design", *collision_stat,
                  outcome->collisions);
    tb_info("%s: %u SYNs, %u created, %u collisions (%.2f in 10,000); %u "
            "RSTs, %u removed; occupancy %.2f %% in %lld cycles",
            what, outcome->syns, outcome->created, outcome->collisions,
            outcome->syns ? 1e4 * outcome->collisions / outcome->syns : 0.0,
            outcome->rsts, outcome->removed, 100.0 * live / TABLE_ENTRIES,
            (long long)(tb_now() - start));
}

TB_TEST(churn)
{
    review_capture capture;
    ard_ovl_rule open_all;
    phase_count fill;
    phase_count churn;
    uint32_t fill_stat;
    uint32_t churn_stat;
    double rate;

    review_start("collision rate at 85 % occupancy under churn", 400000);
    review_capture_read(&capture, "churn.pcap");
    if (capture.count <= FILL_CONNECTIONS) {
        tb_fail("churn.pcap holds %u frames, no churn after the fill",
                capture.count);
        return;
    }
    tb_extend_budget(4ull * capture.count);

    /* Commit without tables, and open every TCP connection by one overlay
     * rule of priority 0 */
    review_commit(0);
    memset(&open_all, 0, sizeof open_all);
    open_all.valid = 1;
    open_all.rule.sport_hi = 0xFFFF;
    open_all.rule.dport_hi = 0xFFFF;
    open_all.rule.proto = ARD_PROTO_TCP;
    open_all.rule.action = ARD_ACT_CREATE;
    tb_expect_same("overlay slot 0", ard_ovl_set(tb_rtl(), 0, &open_all),
                   ard_ovl_set(tb_mdl(), 0, &open_all));

    /* Fill to 85 %, then churn there, each packet checked against the
     * model as it leaves */
    run_phase("fill", capture.frames, FILL_CONNECTIONS, &fill, &fill_stat);
    run_phase("churn", capture.frames + FILL_CONNECTIONS,
              capture.count - FILL_CONNECTIONS, &churn, &churn_stat);

    rate = churn.syns ? (double)churn_stat / churn.syns : 1.0;
    tb_info("collision rate at 85 %% occupancy: design %u and model %u "
            "collisions in %u inserts, %.2f in 10,000, target below 10 in "
            "10,000: %s",
            churn_stat, churn.collisions, churn.syns, 1e4 * rate,
            rate < 0.001 ? "met" : "MISSED");
    if (rate >= 0.001) {
        tb_fail("collision rate %.2f in 10,000 misses the target",
                1e4 * rate);
    }
    tb_check_stats();
    review_capture_free(&capture);
}
