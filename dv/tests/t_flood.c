/* SYN flood on four shared candidate buckets next to ordinary traffic */

#include <string.h>

#include "tb_check.h"

#define MAX_RULES 4
#define BUCKET_ENTRIES (ARD_FT_TABLES * ARD_FT_WAYS)

/* Flood on port 0 at line rate, the other capture on port 1 beside it */
static void send_flood(const tb_frame *flood, unsigned flood_count,
                       const tb_frame *other, unsigned other_count)
{
    unsigned f = 0;
    unsigned o = 0;

    while (f < flood_count || o < other_count) {
        while (f < flood_count && tb_port_next_start(0) - tb_now() < 300) {
            tb_send(0, flood[f].data, flood[f].len, 0, NULL);
            f++;
        }
        while (o < other_count && tb_port_next_start(1) - tb_now() < 300) {
            tb_send(1, other[o].data, other[o].len, 0, NULL);
            o++;
        }
        tb_wait(100);
    }
    tb_drain();
}

/* Reasons of the flood's packets since the given index of port 0 */
static void count_reasons(unsigned from, unsigned *flow, unsigned *collision)
{
    *flow = 0;
    *collision = 0;
    for (const tb_pkt *pkt = tb_port_packets(0); pkt != NULL;
         pkt = pkt->next) {
        if (pkt->index < from) {
            continue;
        }
        *flow += pkt->result.reason == ARD_RSN_FWD_FLOW;
        *collision += pkt->result.reason == ARD_RSN_COLLISION;
    }
}

TB_TEST(flood)
{
    ard_rule rules[MAX_RULES];
    unsigned count;
    tb_frame *flood;
    tb_frame *other;
    unsigned flood_count;
    unsigned other_count;
    unsigned flow;
    unsigned collision;
    ard_key key;
    ard_flow_key first;
    ard_flow_key last;
    ard_flow_rsp rtl;
    ard_flow_rsp mdl;

    tb_set_budget(200000);
    count = tb_read_rules("flood.rules", rules, MAX_RULES);
    flood_count = tb_pcap_load("flood.pcap", &flood);
    other_count = tb_pcap_load("flood_background.pcap", &other);
    tb_wait_init_done();
    tb_load_policy(rules, count, 0);
    tb_write_both(ARD_REG_IRQ_ENABLE, ARD_IRQ_COLLISION);

    /* Drop on collision: the first 32 keys fill the four buckets */
    tb_info("flood of %u SYNs with the collision action drop", flood_count);
    send_flood(flood, flood_count, other, other_count / 2);
    count_reasons(0, &flow, &collision);
    tb_info("%u entries created, %u collisions", flow, collision);
    tb_expect_u32("SYNs that created entries", flow, BUCKET_ENTRIES);
    tb_expect_u32("SYNs that found the buckets full", collision,
                  flood_count - BUCKET_ENTRIES);
    tb_check_reg("IRQ_STATUS", ARD_REG_IRQ_STATUS, ~0u);
    if (!tb_irq()) {
        tb_fail("irq low after collisions with COLLISION enabled");
    }

    /* Forward on collision: the same flood again */
    tb_write_both(ARD_REG_IRQ_STATUS, ARD_IRQ_MASK);
    tb_write_both(ARD_REG_COLLISION_ACTION, ARD_COLLISION_FWD);
    tb_info("flood again with the collision action forward");
    {
        unsigned from = (unsigned)flood_count;

        send_flood(flood, flood_count, other + other_count / 2,
                   other_count - other_count / 2);
        count_reasons(from, &flow, &collision);
        tb_info("%u retransmitted SYNs on entries, %u collisions", flow,
                collision);
        tb_expect_u32("SYNs on their entries", flow, BUCKET_ENTRIES);
        tb_expect_u32("SYNs forwarded without an entry", collision,
                      flood_count - BUCKET_ENTRIES);
    }

    /* The first key is in the table, the last one is not */
    tb_parse_frame(&flood[0], &key);
    tb_flow_key(&key, &first);
    tb_parse_frame(&flood[flood_count - 1], &key);
    tb_flow_key(&key, &last);
    memset(&rtl, 0, sizeof rtl);
    memset(&mdl, 0, sizeof mdl);
    ard_flow_query(tb_rtl(), &first, &rtl);
    ard_flow_query(tb_mdl(), &first, &mdl);
    tb_expect_same_rsp("query of the first SYN", &rtl, &mdl, 1);
    tb_expect_u32("state of the first SYN", rtl.state, ARD_ST_SYN_SENT);
    ard_flow_query(tb_rtl(), &last, &rtl);
    ard_flow_query(tb_mdl(), &last, &mdl);
    tb_expect_same_rsp("query of the last SYN", &rtl, &mdl, 1);
    tb_expect_u32("status of the last SYN", rtl.status, ARD_CS_NOT_FOUND);

    tb_check_stats();
    tb_frames_free(flood, flood_count);
    tb_frames_free(other, other_count);
}
