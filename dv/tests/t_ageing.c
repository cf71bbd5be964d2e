/* Idle entries leave after their timeout and within 60 us of it */

#include <string.h>

#include "tb_check.h"

#define MAX_RULES 4
#define TIMEOUT_US 1000u
#define POLL_CYCLES 450
#define REMOVAL_LIMIT_US 60u
#define SECOND_ENTRY_DELAY_US 150u
#define ENTRIES 2
#define UDP_NEW_INDEX (ARD_ST_UDP_NEW - 1)

typedef struct watched {
    const char *name;
    ard_flow_key key;
    uint32_t seen_us;
    int64_t expiry_cycle;
    int64_t removed_before;
    int64_t removed_after;
} watched;

static uint32_t read_removals(void)
{
    uint32_t value = 0;

    tb_reg_read(ARD_REG_STAT(ARD_STAT_REMOVE), &value);
    return value;
}

/* The entry's last-seen time from the design's query, checked against the
 * model; the entry stops being live one microsecond after SEEN + TMO */
static void note_entry(watched *entry)
{
    ard_flow_rsp rtl;
    ard_flow_rsp mdl;
    ard_flow_entry found;
    int64_t query_cycle;

    memset(&rtl, 0, sizeof rtl);
    memset(&mdl, 0, sizeof mdl);
    ard_flow_query(tb_rtl(), &entry->key, &rtl);
    query_cycle = tb_last_push();
    ard_flow_query(tb_mdl(), &entry->key, &mdl);
    tb_expect_same_rsp(entry->name, &rtl, &mdl, 1);
    tb_expect_u32("timeout of the entry", rtl.timeout_us, TIMEOUT_US);
    if (ard_model_flow_find(ard_dev_get_model(tb_mdl()), &entry->key, &found,
                            NULL, NULL, NULL)) {
        entry->seen_us = found.seen;
    } else {
        tb_fail("%s: model has no entry", entry->name);
        entry->seen_us = (uint32_t)(query_cycle / ARD_TICK_CYCLES) -
                         rtl.age_us;
    }
    entry->expiry_cycle =
        (int64_t)(entry->seen_us + TIMEOUT_US + 1) * ARD_TICK_CYCLES;
    tb_info("%s: state %u, age %u us, seen at %u us, not live from cycle "
            "%lld",
            entry->name, rtl.state, rtl.age_us, entry->seen_us,
            (long long)entry->expiry_cycle);
}

TB_TEST(ageing)
{
    ard_rule rules[MAX_RULES];
    unsigned count;
    tb_frame *frames;
    unsigned frame_count;
    watched entries[ENTRIES];
    ard_key key;
    uint32_t removals;
    unsigned removed = 0;

    tb_set_budget(700000);
    count = tb_read_rules("ageing.rules", rules, MAX_RULES);
    frame_count = tb_pcap_load("ageing.pcap", &frames);
    tb_wait_init_done();
    tb_load_policy(rules, count, 0);
    tb_write_both(ARD_REG_TIMEOUT(UDP_NEW_INDEX), TIMEOUT_US);

    /* A host entry with the smallest timeout */
    memset(entries, 0, sizeof entries);
    entries[0].name = "host entry";
    entries[0].key.src[0] = 10;
    entries[0].key.src[1] = 7;
    entries[0].key.src[3] = 1;
    entries[0].key.dst[0] = 192;
    entries[0].key.dst[2] = 2;
    entries[0].key.dst[3] = 9;
    entries[0].key.sport = 40000;
    entries[0].key.dport = 443;
    entries[0].key.proto = ARD_PROTO_TCP;
    tb_expect_same("insert",
                   ard_flow_insert(tb_rtl(), &entries[0].key,
                                   ARD_ST_ESTABLISHED, TIMEOUT_US),
                   ard_flow_insert(tb_mdl(), &entries[0].key,
                                   ARD_ST_ESTABLISHED, TIMEOUT_US));
    note_entry(&entries[0]);

    /* Later, an entry created by a packet with the UDP_NEW timeout */
    tb_wait_until(tb_now() + SECOND_ENTRY_DELAY_US * ARD_TICK_CYCLES);
    entries[1].name = "packet entry";
    tb_parse_frame(&frames[0], &key);
    tb_flow_key(&key, &entries[1].key);
    tb_send_capture(frames, 1, 0);
    tb_drain();
    tb_check_marks();
    note_entry(&entries[1]);

    /* Watch STAT REMOVE while each entry's window passes */
    removals = read_removals();
    while (removed < ENTRIES) {
        watched *entry = &entries[removed];
        int64_t before = tb_now();
        uint32_t now_removals;

        tb_wait(POLL_CYCLES);
        now_removals = read_removals();
        if (now_removals == removals) {
            if (tb_now() > entry->expiry_cycle +
                               (int64_t)REMOVAL_LIMIT_US * ARD_TICK_CYCLES) {
                tb_fail("%s still not removed %lld cycles after it expired",
                        entry->name,
                        (long long)(tb_now() - entry->expiry_cycle));
                removed++;
            }
            continue;
        }
        entry->removed_before = before;
        entry->removed_after = tb_now();
        tb_info("%s removed between cycles %lld and %lld: %lld to %lld "
                "cycles after it expired",
                entry->name, (long long)before, (long long)tb_now(),
                (long long)(before - entry->expiry_cycle),
                (long long)(tb_now() - entry->expiry_cycle));
        if (tb_now() < entry->expiry_cycle) {
            tb_fail("%s removed before it expired", entry->name);
        }
        if (now_removals != removals + 1) {
            tb_fail("REMOVE went from %u to %u", removals, now_removals);
        }
        removals = now_removals;
        removed++;

        /* Once removed, the host no longer finds it */
        {
            ard_flow_rsp rtl;
            ard_flow_rsp mdl;

            memset(&rtl, 0, sizeof rtl);
            memset(&mdl, 0, sizeof mdl);
            ard_flow_query(tb_rtl(), &entry->key, &rtl);
            ard_flow_query(tb_mdl(), &entry->key, &mdl);
            tb_expect_same_rsp(entry->name, &rtl, &mdl, 1);
            tb_expect_u32("status after removal", rtl.status,
                          ARD_CS_NOT_FOUND);
        }
    }
    tb_check_stats();
    tb_frames_free(frames, frame_count);
}
