/* Design review cases on flushes, pseudo-states, ageing and placement */

#include <string.h>

#include "t_review.h"

#define SPACING 24

/* Flush test, with the lines of review_flush.rules from index 17 on */
#define FLUSH_RULE 17u
#define FLUSHED_FLOWS 64u
#define KEPT_FLOWS 16u
#define NEW_FLOWS 16u
#define FLUSH_MARGIN_CYCLES 300
#define REPLY_GAP_CYCLES 48
#define NEW_GAP_CYCLES 240
#define FLUSH_LIMIT_CYCLES 40000
#define UDP_NEW_INDEX (ARD_ST_UDP_NEW - 1)

static int64_t flush_push;
static unsigned window_drops;

/* A reply from the server to one of the first 64 clients (10.44.0.x) */
static int flushed_reply(const ard_key *key)
{
    return key->exc == 0 && key->proto == ARD_PROTO_UDP &&
           key->src[0] == 192 && key->src[3] == 44 && key->dst[0] == 10 &&
           key->dst[1] == 44 && key->dst[2] == 0;
}

/* The model runs a flush to its end in one call, so inside the window
 * the verdicts of the flushed flows come from the specification. From
 * the flush slot on, a reply under the check rule misses. */
static void flush_window(tb_pkt *pkt, int observed_fwd,
                         ard_pkt_result *result)
{
    (void)observed_fwd;
    if (!flushed_reply(&result->key)) {
        return;
    }
    if ((int64_t)pkt->slot < flush_push + FLUSH_MARGIN_CYCLES) {
        tb_fail("port %d packet %u slotted at %llu, too close to the flush "
                "push at %lld",
                pkt->port, pkt->index, (unsigned long long)pkt->slot,
                (long long)flush_push);
        return;
    }
    result->fwd = 0;
    result->reason = ARD_RSN_NO_ENTRY;
    result->state = ARD_ST_NONE;
    result->verdict_word = result->reason << ARD_VD_RSN_LSB |
                           result->rule << ARD_VD_RULE_LSB;
    window_drops++;
}

/* A flush of rule 17 takes effect for every flow of the rule at once,
 * whatever its bucket, and spares flows created after it (DR-4) */
TB_TEST(review_flush)
{
    static const unsigned placed[] = {FLUSH_RULE, FLUSH_RULE + 1,
                                      FLUSH_RULE + 2};
    ard_rule rules[REVIEW_MAX_RULES];
    review_capture opening;
    review_capture replies;
    review_capture fresh;
    review_capture final;
    ard_flow_key key;
    uint32_t args[ARD_CMD_DATA_WORDS];
    uint32_t words[ARD_CPL_DATA_WORDS];
    uint32_t udp_new_timeout = 0;
    unsigned first[TB_PORTS];
    unsigned buckets_used = 0;
    unsigned count;
    int64_t start;
    int status;

    review_start("DR-4, flush of rule 17 across buckets", 500000);
    review_capture_load(&opening, "review_flush_open.pcap");
    review_capture_load(&replies, "review_flush_reply.pcap");
    review_capture_load(&fresh, "review_flush_new.pcap");
    review_capture_load(&final, "review_flush_final.pcap");
    count = review_rules("review_flush.rules", placed, 3, rules);
    review_stage(rules, count);
    review_commit(0);

    review_send(&opening, SPACING);
    review_frame_flow(&opening.frames[0], &key);
    review_expect_flow("first flow of rule 17", &key, ARD_CS_DONE,
                       ARD_ST_UDP_NEW);
    review_frame_flow(&opening.frames[FLUSHED_FLOWS], &key);
    review_expect_flow("first flow of rule 18", &key, ARD_CS_DONE,
                       ARD_ST_UDP_NEW);

    /* Count the buckets that hold the flows to be flushed */
    {
        uint8_t seen[ARD_FT_TABLES][ARD_FT_BUCKETS];

        memset(seen, 0, sizeof seen);
        for (unsigned i = 0; i < FLUSHED_FLOWS; i++) {
            unsigned table;
            unsigned bucket;

            review_frame_flow(&opening.frames[i], &key);
            if (ard_model_flow_find(tb_model_raw(), &key, NULL, &table,
                                    &bucket, NULL)) {
                buckets_used += !seen[table][bucket];
                seen[table][bucket] = 1;
            }
        }
        tb_info("the %u flows of rule %u sit in %u buckets", FLUSHED_FLOWS,
                FLUSH_RULE, buckets_used);
    }

    /* Push the flush, then send replies to every flow and new flows of
     * rule 17 while its sweep runs */
    tb_set_verdict_hook(flush_window);
    memset(args, 0, sizeof args);
    args[12] = FLUSH_RULE;
    review_push(ARD_CMD_FLOW_FLUSH, args);
    flush_push = tb_last_push();
    start = flush_push + FLUSH_MARGIN_CYCLES;
    review_port_counts(first);
    for (unsigned i = 0; i < replies.count; i++) {
        tb_send_at(1, replies.frames[i].data, replies.frames[i].len, 0,
                   start + (int64_t)i * REPLY_GAP_CYCLES);
    }
    for (unsigned i = 0; i < fresh.count; i++) {
        tb_pkt *pkt = tb_send_at(0, fresh.frames[i].data, fresh.frames[i].len,
                                 0, start + (int64_t)i * NEW_GAP_CYCLES);

        if (pkt != NULL) {
            pkt->tag = (uint32_t)tb_frame_mark(&fresh.frames[i]) + 1;
        }
    }
    status = review_take_completion(ARD_CMD_FLOW_FLUSH, FLUSH_LIMIT_CYCLES,
                                    words);
    tb_expect_u32("flush status", (uint32_t)status, ARD_CS_DONE);
    tb_info("flush pushed at cycle %lld, completed by cycle %lld",
            (long long)flush_push, (long long)tb_now());
    tb_drain();
    tb_set_verdict_hook(NULL);
    tb_check_marks();
    review_check_sent(first);
    tb_expect_u32("replies of flushed flows dropped in the window",
                  window_drops, FLUSHED_FLOWS);
    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            if (pkt->index >= first[port] && pkt->resolved &&
                flushed_reply(&pkt->result.key) && pkt->observed_fwd) {
                tb_fail("port %d packet %u: reply of a flushed flow "
                        "forwarded",
                        port, pkt->index);
            }
        }
    }

    /* Bring the model to the design's table by flushing it now and giving
     * back the new flows that its late flush removed */
    tb_expect_same("flush on the model", status,
                   ard_flow_flush(tb_mdl(), FLUSH_RULE));
    ard_reg_read(tb_mdl(), ARD_REG_TIMEOUT(UDP_NEW_INDEX), &udp_new_timeout);
    for (unsigned i = 0; i < fresh.count; i++) {
        review_frame_flow(&fresh.frames[i], &key);
        tb_expect_same("new flow given back to the model",
                       ard_flow_insert_rule(tb_mdl(), &key, ARD_ST_UDP_NEW,
                                            udp_new_timeout, FLUSH_RULE),
                       ARD_CS_DONE);
    }
    review_catch_up();

    /* Answer every flow again, so that flushed flows miss and the others
     * pass */
    review_send(&final, SPACING);
    review_frame_flow(&opening.frames[0], &key);
    review_expect_flow("flushed flow", &key, ARD_CS_NOT_FOUND, 0);
    review_frame_flow(&opening.frames[FLUSHED_FLOWS - 1], &key);
    review_expect_flow("last flushed flow", &key, ARD_CS_NOT_FOUND, 0);
    review_frame_flow(&opening.frames[FLUSHED_FLOWS], &key);
    review_expect_flow("flow of rule 18", &key, ARD_CS_DONE,
                       ARD_ST_UDP_REPLIED);
    for (unsigned i = 0; i < fresh.count; i++) {
        ard_flow_rsp rsp;

        review_frame_flow(&fresh.frames[i], &key);
        rsp = review_expect_flow("flow created during the flush", &key,
                                 ARD_CS_DONE, ARD_ST_UDP_REPLIED);
        tb_expect_u32("its rule", rsp.rule, FLUSH_RULE);
    }

    /* Check INSERT and REMOVE here, as the model also counted its own
     * late removals and the flows given back */
    tb_expect_u32("STAT INSERT", review_stat(ARD_STAT_INSERT),
                  FLUSHED_FLOWS + KEPT_FLOWS + NEW_FLOWS);
    tb_expect_u32("STAT REMOVE", review_stat(ARD_STAT_REMOVE), FLUSHED_FLOWS);
    review_check_stats_except(1u << ARD_STAT_INSERT | 1u << ARD_STAT_REMOVE);
    review_capture_free(&opening);
    review_capture_free(&replies);
    review_capture_free(&fresh);
    review_capture_free(&final);
}

/* UDP, ICMP echo and ICMPv6 echo entries go from NEW to REPLIED */
TB_TEST(review_pseudo)
{
    ard_rule rules[REVIEW_MAX_RULES];
    review_capture requests;
    review_capture answers;
    ard_flow_key udp;
    ard_flow_key echo;
    ard_flow_key echo6;
    unsigned count;

    review_start("UDP and ICMP pseudo-states", 400000);
    review_capture_load(&requests, "review_pseudo_a.pcap");
    review_capture_load(&answers, "review_pseudo_b.pcap");
    count = review_rules("review_pseudo.rules", NULL, 0, rules);
    review_stage(rules, count);
    review_commit(0);
    review_frame_flow(&requests.frames[0], &udp);
    review_frame_flow(&requests.frames[2], &echo);
    review_frame_flow(&requests.frames[3], &echo6);

    review_send(&requests, SPACING);
    review_expect_flow("UDP after two requests", &udp, ARD_CS_DONE,
                       ARD_ST_UDP_NEW);
    review_expect_flow("ICMP echo after the request", &echo, ARD_CS_DONE,
                       ARD_ST_ICMP_NEW);
    review_expect_flow("ICMPv6 echo after the request", &echo6, ARD_CS_DONE,
                       ARD_ST_ICMP_NEW);

    review_send(&answers, SPACING);
    review_expect_flow("UDP after the reply", &udp, ARD_CS_DONE,
                       ARD_ST_UDP_REPLIED);
    review_expect_flow("ICMP echo after the reply", &echo, ARD_CS_DONE,
                       ARD_ST_ICMP_REPLIED);
    review_expect_flow("ICMPv6 echo after the reply", &echo6, ARD_CS_DONE,
                       ARD_ST_ICMP_REPLIED);
    tb_check_stats();
    review_capture_free(&requests);
    review_capture_free(&answers);
}

/* Idle removal with the smallest timeout */
#define IDLE_TIMEOUT_US 1000u
#define IDLE_LIMIT_US 60u
#define IDLE_EARLY_US 3u
#define IDLE_POLL_OFFSET 60

TB_TEST(review_idle)
{
    ard_rule rules[REVIEW_MAX_RULES];
    review_capture request;
    ard_flow_key key;
    ard_flow_entry entry;
    ard_flow_rsp rsp;
    uint32_t seen_us;
    uint32_t last_found_age = 0;
    uint32_t gone_age = 0;
    uint32_t removed_age = 0;
    uint32_t removals;
    unsigned count;

    review_start("idle removal with a 1 ms timeout", 700000);
    review_capture_load(&request, "review_idle.pcap");
    count = review_rules("review_idle.rules", NULL, 0, rules);
    review_stage(rules, count);
    review_commit(0);
    tb_write_both(ARD_REG_TIMEOUT(UDP_NEW_INDEX), IDLE_TIMEOUT_US);
    review_frame_flow(&request.frames[0], &key);

    review_send(&request, SPACING);
    rsp = review_expect_flow("entry after the request", &key, ARD_CS_DONE,
                             ARD_ST_UDP_NEW);
    tb_expect_u32("its timeout", rsp.timeout_us, IDLE_TIMEOUT_US);

    /* Take the last-seen time from the design's answer, and compare it
     * with the model's */
    seen_us = (uint32_t)(tb_last_push() / ARD_TICK_CYCLES) - rsp.age_us;
    if (ard_model_flow_find(tb_model_raw(), &key, &entry, NULL, NULL,
                            NULL)) {
        uint32_t diff = entry.seen > seen_us ? entry.seen - seen_us
                                             : seen_us - entry.seen;

        if (diff > 1) {
            tb_fail("last seen at %u us by the design, %u us by the model",
                    seen_us, entry.seen);
        }
    } else {
        tb_fail("model holds no entry for the request");
    }
    tb_info("entry last seen at %u us, timeout %u us", seen_us,
            IDLE_TIMEOUT_US);
    removals = review_stat(ARD_STAT_REMOVE);

    /* Query once a microsecond from shortly before the timeout, each
     * time early in the tick, so that the design and the model take the
     * query in the same microsecond */
    tb_wait_until((int64_t)(seen_us + IDLE_TIMEOUT_US - IDLE_EARLY_US) *
                  ARD_TICK_CYCLES);
    for (;;) {
        int64_t tick = tb_now() / ARD_TICK_CYCLES + 1;
        uint32_t age_now;

        tb_wait_until(tick * ARD_TICK_CYCLES + IDLE_POLL_OFFSET);
        rsp = review_query("entry near its timeout", &key);
        age_now = (uint32_t)(tb_last_push() / ARD_TICK_CYCLES) - seen_us;
        if (rsp.status != ARD_CS_DONE) {
            gone_age = age_now;
            break;
        }
        last_found_age = rsp.age_us;
        if (age_now > IDLE_TIMEOUT_US + IDLE_LIMIT_US) {
            tb_fail("entry still found %u us after it was last seen",
                    age_now);
            break;
        }
    }

    /* Wait for the scanner's removal in STAT REMOVE */
    while (review_stat(ARD_STAT_REMOVE) == removals) {
        removed_age = (uint32_t)(tb_now() / ARD_TICK_CYCLES) - seen_us;
        if (removed_age > IDLE_TIMEOUT_US + IDLE_LIMIT_US) {
            tb_fail("scanner has not removed the entry %u us after it was "
                    "last seen",
                    removed_age);
            break;
        }
        tb_wait(ARD_TICK_CYCLES / 4);
    }
    removed_age = (uint32_t)(tb_now() / ARD_TICK_CYCLES) - seen_us;

    tb_info("idle removal: found at age %u us, gone at age %u us (%d us "
            "after the timeout), counted removed by age %u us (%d us after)",
            last_found_age, gone_age, (int)(gone_age - IDLE_TIMEOUT_US),
            removed_age, (int)(removed_age - IDLE_TIMEOUT_US));
    if (last_found_age > IDLE_TIMEOUT_US) {
        tb_fail("entry found at age %u us, beyond its timeout",
                last_found_age);
    }
    if (gone_age < IDLE_TIMEOUT_US ||
        gone_age > IDLE_TIMEOUT_US + IDLE_LIMIT_US) {
        tb_fail("entry gone at age %u us, outside %u to %u us", gone_age,
                IDLE_TIMEOUT_US, IDLE_TIMEOUT_US + IDLE_LIMIT_US);
    }
    tb_check_stats();
    review_capture_free(&request);
}

/* Placement at 85 % occupancy */
#define TABLE_ENTRIES (ARD_FT_TABLES * ARD_FT_BUCKETS * ARD_FT_WAYS)
#define HOST_INSERTS 800u
#define HOST_TIMEOUT_US 3600000000u

/* Random IPv4 TCP key of the same pools as the capture */
static void random_key(ard_flow_key *key)
{
    uint32_t src = 10u << 24 | (uint32_t)(tb_rand() & 0xFFFFFF);
    uint32_t dst = 172u << 24 | 16u << 16 | (uint32_t)(tb_rand() & 0xFFFFF);

    memset(key, 0, sizeof *key);
    for (int i = 0; i < 4; i++) {
        key->src[i] = (uint8_t)(src >> (24 - 8 * i));
        key->dst[i] = (uint8_t)(dst >> (24 - 8 * i));
    }
    key->sport = (uint16_t)tb_rand_range(1024, 65535);
    key->dport = (uint16_t)tb_rand_range(1, 65535);
    key->proto = ARD_PROTO_TCP;
}

TB_TEST(review_placement)
{
    review_capture syns;
    ard_ovl_rule open_all;
    unsigned created = 0;
    unsigned collisions = 0;
    unsigned full = 0;
    unsigned live;
    uint32_t inserted;
    uint32_t removed;
    ard_flow_key previous;
    int previous_placed = 0;

    review_start("placement at 85 % occupancy", 3000000);
    review_capture_read(&syns, "review_fill.pcap");

    /* Commit without tables, and open every TCP connection by one overlay
     * rule of priority 0, which beats any RFC result. The model's list
     * stays empty. */
    review_commit(0);
    memset(&open_all, 0, sizeof open_all);
    open_all.valid = 1;
    open_all.rule.sport_hi = 0xFFFF;
    open_all.rule.dport_hi = 0xFFFF;
    open_all.rule.proto = ARD_PROTO_TCP;
    open_all.rule.action = ARD_ACT_CREATE;
    tb_expect_same("overlay slot 0", ard_ovl_set(tb_rtl(), 0, &open_all),
                   ard_ovl_set(tb_mdl(), 0, &open_all));

    /* Fill with SYNs at line rate, each checked against the model as it
     * leaves */
    tb_info("sending %u SYNs", syns.count);
    tb_send_capture(syns.frames, syns.count, 1);
    tb_drain();
    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            created += pkt->result.reason == ARD_RSN_FWD_FLOW;
            collisions += pkt->result.reason == ARD_RSN_COLLISION;
        }
    }
    live = ard_model_flow_live(tb_model());
    inserted = review_stat(ARD_STAT_INSERT);
    removed = review_stat(ARD_STAT_REMOVE);
    tb_expect_u32("entries held by the design (INSERT - REMOVE)",
                  inserted - removed, live);
    tb_expect_u32("STAT COLLISION", review_stat(ARD_STAT_COLLISION),
                  collisions);
    tb_info("fill: %u SYNs, %u entries created, %u collisions (%.2f in "
            "10,000), occupancy %.1f %%",
            syns.count, created, collisions,
            syns.count ? 1e4 * collisions / syns.count : 0.0,
            100.0 * live / TABLE_ENTRIES);

    /* Insert random keys by host commands at that occupancy, deleting
     * each one after the next insert so that the table stays at 85 % */
    for (unsigned i = 0; i < HOST_INSERTS; i++) {
        ard_flow_key key;
        int rtl;
        int mdl;

        random_key(&key);
        rtl = ard_flow_insert(tb_rtl(), &key, ARD_ST_ESTABLISHED,
                              HOST_TIMEOUT_US);
        mdl = ard_flow_insert(tb_mdl(), &key, ARD_ST_ESTABLISHED,
                              HOST_TIMEOUT_US);
        if (!tb_expect_same("host insert", rtl, mdl)) {
            tb_info("insert %u of a random key differs", i);
        }
        full += rtl == ARD_CS_TABLE_FULL;
        if (previous_placed) {
            tb_expect_same("host delete",
                           ard_flow_delete(tb_rtl(), &previous, NULL),
                           ard_flow_delete(tb_mdl(), &previous, NULL));
        }
        previous = key;
        previous_placed = rtl == ARD_CS_DONE;
        if ((i + 1) % 250 == 0) {
            tb_info("%u host inserts, %u TABLE_FULL", i + 1, full);
        }
    }
    live = ard_model_flow_live(tb_model());
    tb_info("host inserts: %u, TABLE_FULL %u (%.2f in 10,000), occupancy "
            "%.1f %% of %u entries",
            HOST_INSERTS, full, 1e4 * full / HOST_INSERTS,
            100.0 * live / TABLE_ENTRIES, TABLE_ENTRIES);
    tb_check_stats();
    review_capture_free(&syns);
}
