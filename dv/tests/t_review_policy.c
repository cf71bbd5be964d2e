/* Design review cases on the overlay, commits and revalidation */

#include <stdio.h>
#include <string.h>

#include "t_review.h"

#define SPACING 30
#define HOST_TIMEOUT_US 60000000u
#define SERVER_GAP_CYCLES 900
#define UNUSED_RULE 4000u
#define FLUSH_LIMIT_CYCLES 40000
#define DR2_COPIES 3

/* Overlay rule towards 192.0.2.0/24 with a destination port range */
static void overlay_rule(ard_ovl_rule *slot, unsigned prio, uint16_t low,
                         uint16_t high, int any_protocol, unsigned action)
{
    memset(slot, 0, sizeof *slot);
    slot->valid = 1;
    slot->prio = prio;
    slot->rule.dst.addr[0] = 192;
    slot->rule.dst.addr[2] = 2;
    slot->rule.dst.len = 25;
    slot->rule.sport_hi = 0xFFFF;
    slot->rule.dport_lo = low;
    slot->rule.dport_hi = high;
    slot->rule.proto = ARD_PROTO_TCP;
    slot->rule.proto_any = (unsigned)any_protocol;
    slot->rule.action = action;
}

static void expect_packets(unsigned rule, uint64_t expected)
{
    uint64_t packets = 0;
    uint64_t bytes = 0;
    char what[48];

    ard_cnt_read(tb_rtl(), rule, &packets, &bytes);
    snprintf(what, sizeof what, "packets counted for rule %u", rule);
    tb_expect_u32(what, (uint32_t)packets, (uint32_t)expected);
}

/* Overlay slots 3 (priority 200) and 9 (priority 5) both match, and slot
 * 9 must win over RFC rule 100 (DR-2) */
TB_TEST(review_dr2)
{
    enum { SLOT_WIDE = 3, SLOT_DENY = 9, SLOT_TIE = 12 };
    static const unsigned placed[] = {4, 5, 100};
    static const unsigned counted[] = {4,
                                       5,
                                       100,
                                       ARD_OVL_BASE + SLOT_WIDE,
                                       ARD_OVL_BASE + SLOT_DENY,
                                       ARD_OVL_BASE + SLOT_TIE};
    ard_rule rules[REVIEW_MAX_RULES];
    review_capture packets;
    ard_ovl_rule slot;
    unsigned count;

    review_start("DR-2, overlay winner by priority then slot", 400000);
    review_capture_load(&packets, "review_dr2.pcap");
    count = review_rules("review_dr2.rules", placed, 3, rules);
    review_stage(rules, count);
    review_commit(0);

    /* Set TCP to any port (priority 200), TCP to 9000-9099 denied
     * (priority 5), and any protocol to 9000-9099 (priority 5, a later
     * slot) */
    overlay_rule(&slot, 200, 0, 0xFFFF, 0, ARD_ACT_ALLOW);
    tb_expect_same("overlay slot 3", ard_ovl_set(tb_rtl(), SLOT_WIDE, &slot),
                   ard_ovl_set(tb_mdl(), SLOT_WIDE, &slot));
    overlay_rule(&slot, 5, 9000, 9099, 0, ARD_ACT_DENY);
    tb_expect_same("overlay slot 9", ard_ovl_set(tb_rtl(), SLOT_DENY, &slot),
                   ard_ovl_set(tb_mdl(), SLOT_DENY, &slot));
    overlay_rule(&slot, 5, 9000, 9099, 1, ARD_ACT_ALLOW);
    tb_expect_same("overlay slot 12", ard_ovl_set(tb_rtl(), SLOT_TIE, &slot),
                   ard_ovl_set(tb_mdl(), SLOT_TIE, &slot));

    review_send(&packets, SPACING);

    /* Count slot 9 for the first and fourth groups, rule 100 for the
     * second, slot 3 for the third and rule 4 for the fifth */
    expect_packets(ARD_OVL_BASE + SLOT_DENY, 2 * DR2_COPIES);
    expect_packets(100, DR2_COPIES);
    expect_packets(ARD_OVL_BASE + SLOT_WIDE, DR2_COPIES);
    expect_packets(4, DR2_COPIES);
    expect_packets(5, 0);
    expect_packets(ARD_OVL_BASE + SLOT_TIE, 0);
    tb_check_counters(counted, sizeof counted / sizeof counted[0]);
    tb_check_stats();
    review_capture_free(&packets);
}

/* A table write after a commit push, while a flush ahead keeps the
 * commit pending, is refused and never reaches the bank (DR-8) */
static void pending_commit(void)
{
    static const uint32_t deny_all[ARD_TBL_DATA_WORDS] = {
        ARD_T3_MATCH | ARD_ACT_DENY << ARD_T3_ACT_SHIFT};
    uint32_t args[ARD_CMD_DATA_WORDS];
    uint32_t words[ARD_CPL_DATA_WORDS];
    uint32_t status = 0;
    uint32_t shadow;
    int flushed;
    int committed;

    tb_info("DR-8: commit queued behind a flush");
    memset(args, 0, sizeof args);
    args[12] = UNUSED_RULE;
    review_push(ARD_CMD_FLOW_FLUSH, args);
    args[12] = 0;
    review_push(ARD_CMD_COMMIT, args);
    tb_reg_read(ARD_REG_STATUS, &status);
    tb_expect_u32("COMMIT_PENDING after the push",
                  status & ARD_STATUS_COMMIT_PENDING,
                  ARD_STATUS_COMMIT_PENDING);

    /* Stage a T3 fill of deny, which would drop every packet if it
     * landed, in the bank the commit makes live. Only the command is
     * refused. */
    shadow = status & ARD_STATUS_ACTIVE_EPOCH ? 0 : ARD_TBL_SEL_BANK;
    tb_expect_u32("TBL_SEL", (uint32_t)ard_reg_write(tb_rtl(), ARD_REG_TBL_SEL,
                                                     ARD_T_PH3 | shadow),
                  TB_RESP_OKAY);
    tb_expect_u32("TBL_ADDR",
                  (uint32_t)ard_reg_write(tb_rtl(), ARD_REG_TBL_ADDR, 0),
                  TB_RESP_OKAY);
    tb_expect_u32("TBL_COUNT",
                  (uint32_t)ard_reg_write(tb_rtl(), ARD_REG_TBL_COUNT,
                                          ARD_T3_DEPTH),
                  TB_RESP_OKAY);
    tb_expect_u32("TBL_DATA",
                  (uint32_t)ard_reg_write(tb_rtl(), ARD_REG_TBL_DATA(0),
                                          deny_all[0]),
                  TB_RESP_OKAY);
    tb_expect_u32("TBL_CMD while the commit is pending",
                  (uint32_t)ard_reg_write(tb_rtl(), ARD_REG_TBL_CMD,
                                          ARD_TBL_CMD_WRITE),
                  TB_RESP_SLVERR);
    tb_reg_read(ARD_REG_STATUS, &status);
    tb_expect_u32("COMMIT_PENDING after the refused write",
                  status & ARD_STATUS_COMMIT_PENDING,
                  ARD_STATUS_COMMIT_PENDING);

    flushed = review_take_completion(ARD_CMD_FLOW_FLUSH, FLUSH_LIMIT_CYCLES,
                                     words);
    committed = review_take_completion(ARD_CMD_COMMIT, FLUSH_LIMIT_CYCLES,
                                       words);
    tb_expect_u32("flush status", (uint32_t)flushed, ARD_CS_DONE);
    tb_expect_u32("commit status", (uint32_t)committed, ARD_CS_DONE);
    tb_reg_read(ARD_REG_STATUS, &status);
    tb_expect_u32("COMMIT_PENDING after the completion",
                  status & ARD_STATUS_COMMIT_PENDING, 0);

    /* Repeat both on the model, which runs each to its end at once */
    tb_expect_same("flush on the model", flushed,
                   ard_flow_flush(tb_mdl(), UNUSED_RULE));
    tb_expect_same("commit on the model", committed, ard_commit(tb_mdl(), 0));
    review_catch_up();
    tb_check_reg("STATUS after the commit", ARD_REG_STATUS,
                 ARD_STATUS_ACTIVE_EPOCH | ARD_STATUS_POLICY_VALID |
                     ARD_STATUS_POLICY_GEN_MASK | ARD_STATUS_COMMIT_PENDING);

    /* Write the new shadow bank, which takes writes again */
    tb_expect_same("T3 write after the commit",
                   ard_tbl_write(tb_rtl(), ARD_SHADOW, ARD_T_PH3, 0,
                                 deny_all),
                   ard_tbl_write(tb_mdl(), ARD_SHADOW, ARD_T_PH3, 0,
                                 deny_all));
}

/* Revalidating commits and a commit behind a flush (DR-7, R2-3, DR-8) */
TB_TEST(review_reval)
{
    ard_rule first[REVIEW_MAX_RULES];
    ard_rule second[REVIEW_MAX_RULES];
    review_capture before;
    review_capture server;
    review_capture after;
    review_capture late;
    ard_flow_key host;
    ard_flow_key opened;
    ard_flow_key denied;
    ard_flow_rsp earlier;
    ard_flow_rsp later;
    int64_t earlier_cycle;
    uint32_t elapsed_us;
    uint32_t status = 0;
    unsigned first_count;
    unsigned second_count;

    review_start("DR-7, R2-3 and DR-8, revalidating commits", 600000);
    review_capture_load(&before, "review_reval_a.pcap");
    review_capture_load(&server, "review_reval_server.pcap");
    review_capture_load(&after, "review_reval_b.pcap");
    review_capture_load(&late, "review_reval_c.pcap");
    first_count = review_rules("review_reval_a.rules", NULL, 0, first);
    second_count = review_rules("review_reval_b.rules", NULL, 0, second);
    review_stage(first, first_count);
    review_commit(0);

    /* Insert the host connection, then open the other two by packets */
    review_frame_flow(&before.frames[0], &host);
    review_frame_flow(&before.frames[2], &opened);
    review_frame_flow(&before.frames[6], &denied);
    tb_expect_u32("host insert",
                  (uint32_t)review_insert("host insert", &host,
                                          ARD_ST_ESTABLISHED, HOST_TIMEOUT_US,
                                          0),
                  ARD_CS_DONE);
    review_send(&before, SPACING);
    review_expect_flow("host connection", &host, ARD_CS_DONE,
                       ARD_ST_ESTABLISHED);
    review_expect_flow("opened connection", &opened, ARD_CS_DONE,
                       ARD_ST_ESTABLISHED);
    review_expect_flow("connection to be denied", &denied, ARD_CS_DONE,
                       ARD_ST_ESTABLISHED);

    /* Commit the second policy one generation up */
    review_stage(second, second_count);
    review_commit(ARD_REVALIDATE);
    tb_reg_read(ARD_REG_STATUS, &status);
    tb_expect_u32("POLICY_GEN after the revalidating commit",
                  (status & ARD_STATUS_POLICY_GEN_MASK) >>
                      ARD_STATUS_POLICY_GEN_SHIFT,
                  1);

    /* Send server segments (R2-3), which pass under the check rule but
     * leave the stale entry's age running */
    earlier = review_expect_flow("denied connection before the server",
                                 &denied, ARD_CS_DONE, ARD_ST_ESTABLISHED);
    earlier_cycle = tb_last_push();
    {
        unsigned first_sent[TB_PORTS];

        review_port_counts(first_sent);
        for (unsigned i = 0; i < server.count; i++) {
            tb_wait(SERVER_GAP_CYCLES);
            review_send_frame(&server.frames[i], 0);
        }
        tb_drain();
        tb_check_marks();
        review_check_sent(first_sent);
    }
    later = review_expect_flow("denied connection after the server",
                               &denied, ARD_CS_DONE, ARD_ST_ESTABLISHED);
    elapsed_us = (uint32_t)((tb_last_push() - earlier_cycle) /
                            ARD_TICK_CYCLES);
    if (later.age_us + 1 < earlier.age_us + elapsed_us) {
        tb_fail("stale entry refreshed by the server: age %u us, then %u us "
                "after %u us",
                earlier.age_us, later.age_us, elapsed_us);
    } else {
        tb_info("stale entry aged from %u to %u us over %u us",
                earlier.age_us, later.age_us, elapsed_us);
    }

    /* Send the clients. The host connection stays (DR-7), the opened one
     * needed a create rule, and the denied client's packet removes its
     * entry (R2-3). */
    review_send(&after, SPACING);
    review_expect_flow("host connection after revalidation", &host,
                       ARD_CS_DONE, ARD_ST_ESTABLISHED);
    review_expect_flow("opened connection after revalidation", &opened,
                       ARD_CS_NOT_FOUND, 0);
    review_expect_flow("denied connection after its client", &denied,
                       ARD_CS_NOT_FOUND, 0);
    tb_expect_u32("STAT REMOVE", review_stat(ARD_STAT_REMOVE), 2);

    /* Bring the first policy back (DR-8) and open new clients under it */
    pending_commit();
    review_send(&late, SPACING);

    tb_check_stats();
    review_capture_free(&before);
    review_capture_free(&server);
    review_capture_free(&after);
    review_capture_free(&late);
}
