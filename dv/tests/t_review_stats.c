/* Statistics events that meet in one cycle */

#include <string.h>

#include "t_review.h"

#define PAIR_SPACING 8
#define SEND_LEAD 200
#define LOG_STORE_RECORDS 16u
#define BURST_CYCLES 30u

#define FILL_FRAMES 12000u
#define SCAN_ENTRIES_LEAST 4u
#define SCAN_ENTRIES 10u
#define SCAN_KEY_DRAWS 200000u
#define SCAN_EXPIRY_LEAD_US 1100u
#define SCAN_SETTLE_US 30u

/* Scanner steps of the model that removed entries, for the report */
static unsigned scan_steps;
static unsigned scan_largest;
static unsigned scan_largest_index;

static void count_scans(void *user, uint64_t cycle, const ard_flow_op *op,
                        const ard_flow_op_result *result)
{
    (void)user;
    (void)cycle;
    if (op->kind != ARD_OP_SCAN || result->removed == 0) {
        return;
    }
    scan_steps++;
    if (result->removed > scan_largest) {
        scan_largest = result->removed;
        scan_largest_index = op->scan;
    }
}

/* Both ports drop a packet in the same cycle while m_axis_log_tready is
 * held low, so once each port's store is full two records are discarded
 * in one cycle */
static void log_drops_in_one_cycle(void)
{
    review_capture pairs;
    uint32_t log_drop_before = review_stat(ARD_STAT_LOG_DROP);
    uint32_t log_drop_held;
    uint32_t irq_status = 0;
    unsigned held[TB_PORTS] = {0, 0};
    unsigned pair_count;
    unsigned expected;
    int64_t start;
    tb_totals totals;

    review_capture_read(&pairs, "review_stats.pcap");
    pair_count = pairs.count / 2;
    tb_info("log discards: %u pairs of drops, one per port in one cycle, "
            "log ready held low",
            pair_count);
    tb_set_log_backpressure(100);

    /* Send each pair with one first cycle, so their first beats leave
     * the delay lines together */
    start = tb_now() + SEND_LEAD;
    for (unsigned i = 0; i < pair_count; i++) {
        const tb_frame *frames = &pairs.frames[2 * i];
        int64_t cycle = start + (int64_t)i * PAIR_SPACING;

        for (int port = 0; port < TB_PORTS; port++) {
            if (tb_frame_port(&frames[port]) != port) {
                tb_fail("frame %u of the capture is not for port %d",
                        2 * i + port, port);
            }
            tb_send_at(port, frames[port].data, frames[port].len, 0, cycle);
        }
    }

    /* Then a frame on each port in every cycle, above line rate, so that
     * two records are discarded in each cycle of the burst */
    start += (int64_t)pair_count * PAIR_SPACING;
    for (unsigned i = 0; i < BURST_CYCLES; i++) {
        const tb_frame *frames = &pairs.frames[2 * (i % pair_count)];

        for (int port = 0; port < TB_PORTS; port++) {
            tb_send_unpaced(port, frames[port].data, frames[port].len,
                            start + i);
        }
    }
    tb_info("log discards: burst of %u cycles with a frame on each port in "
            "every cycle",
            BURST_CYCLES);
    tb_wait_until(start + BURST_CYCLES + TB_LATENCY + SEND_LEAD);

    /* With nothing read, both ports hold their first records and discard
     * the rest, pair by pair in one cycle */
    log_drop_held = review_stat(ARD_STAT_LOG_DROP) - log_drop_before;
    tb_reg_read(ARD_REG_IRQ_STATUS, &irq_status);
    if (!(irq_status & ARD_IRQ_LOG_OVERFLOW)) {
        tb_fail("LOG_OVERFLOW not set after discarded records");
    }

    /* Release the log and let the held records out */
    tb_set_log_backpressure(0);
    tb_drain();
    tb_traffic_settle();
    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            held[port] += pkt->logged;
        }
    }
    tb_get_totals(&totals);
    tb_info("records held per port %u and %u of %u drops each (the "
            "specification's store holds %u), %llu discarded",
            held[0], held[1], pair_count + BURST_CYCLES, LOG_STORE_RECORDS,
            (unsigned long long)totals.log_missing);
    tb_expect_u32("records held by port 1, as by port 0", held[1], held[0]);
    expected = 2 * (pair_count + BURST_CYCLES) - held[0] - held[1];
    tb_info("LOG_DROP with log ready low: %u, %u records discarded",
            log_drop_held, expected);
    tb_expect_u32("LOG_DROP after coincident discards", log_drop_held,
                  expected);
    tb_check_marks();
    review_capture_free(&pairs);
}

/* Host key of a TCP connection numbered n */
static void numbered_key(uint32_t n, ard_flow_key *key)
{
    memset(key, 0, sizeof *key);
    key->src[0] = 10;
    key->src[1] = 62;
    key->src[2] = (uint8_t)(n >> 8);
    key->src[3] = (uint8_t)n;
    key->dst[0] = 192;
    key->dst[1] = 0;
    key->dst[2] = 2;
    key->dst[3] = 62;
    key->sport = (uint16_t)(1024 + (n >> 16));
    key->dport = 443;
    key->proto = ARD_PROTO_TCP;
}

/* Draw keys that the table as it stands places at one bucket index.
 * Placement takes the candidate with the fewest live entries, the lowest
 * table on a tie. */
static unsigned keys_for_index(unsigned live[][ARD_FT_BUCKETS], unsigned index,
                               ard_flow_key *keys, unsigned wanted)
{
    unsigned found = 0;

    for (uint32_t n = 0; n < SCAN_KEY_DRAWS && found < wanted; n++) {
        uint8_t bytes[38];
        unsigned bucket[ARD_FT_TABLES];
        unsigned best = 0;
        ard_flow_key key;

        numbered_key(n, &key);
        ard_canon_flow_key(&key, bytes);
        ard_buckets(bytes, ARD_SALT0_RESET, ARD_SALT1_RESET, bucket);
        for (unsigned t = 1; t < ARD_FT_TABLES; t++) {
            if (live[t][bucket[t]] < live[best][bucket[best]]) {
                best = t;
            }
        }
        if (bucket[best] != index || live[best][index] == ARD_FT_WAYS) {
            continue;
        }
        live[best][index]++;
        keys[found++] = key;
    }
    return found;
}

/* Fill part of the table with SYNs under an overlay create rule, so that
 * keys of one bucket index can be found in every table */
static void fill_part(void)
{
    review_capture syns;
    ard_ovl_rule open_all;

    review_capture_read(&syns, "review_fill.pcap");
    if (syns.count > FILL_FRAMES) {
        syns.count = FILL_FRAMES;
    }
    review_commit(0);
    memset(&open_all, 0, sizeof open_all);
    open_all.valid = 1;
    open_all.rule.sport_hi = 0xFFFF;
    open_all.rule.dport_hi = 0xFFFF;
    open_all.rule.proto = ARD_PROTO_TCP;
    open_all.rule.action = ARD_ACT_CREATE;
    tb_expect_same("overlay slot 0", ard_ovl_set(tb_rtl(), 0, &open_all),
                   ard_ovl_set(tb_mdl(), 0, &open_all));
    tb_info("filling with %u SYNs", syns.count);
    tb_send_capture(syns.frames, syns.count, 1);
    tb_drain();
    tb_info("%u entries live in the model", ard_model_flow_live(tb_model()));
    review_capture_free(&syns);
}

/* Several entries of one bucket index expire together, and one scanner
 * step reclaims them all */
static void remove_by_one_scan(void)
{
    ard_flow_key keys[SCAN_ENTRIES];
    uint32_t expiry_us;
    uint32_t remove_before;
    uint32_t remove_after;
    uint32_t model_before = 0;
    uint32_t model_after = 0;
    static unsigned live[ARD_FT_TABLES][ARD_FT_BUCKETS];
    unsigned index = 0;
    unsigned most_free = 0;
    unsigned found;
    unsigned placed = 0;

    /* Take the bucket index with the most free ways */
    fill_part();
    for (unsigned b = 0; b < ARD_FT_BUCKETS; b++) {
        unsigned free_ways = 0;

        for (unsigned t = 0; t < ARD_FT_TABLES; t++) {
            live[t][b] = 0;
            for (unsigned w = 0; w < ARD_FT_WAYS; w++) {
                live[t][b] += ard_model_flow_slot(tb_model(), t, b, w)->valid;
            }
            free_ways += ARD_FT_WAYS - live[t][b];
        }
        if (free_ways > most_free) {
            most_free = free_ways;
            index = b;
        }
    }
    found = keys_for_index(live, index, keys, SCAN_ENTRIES);
    if (found < SCAN_ENTRIES_LEAST) {
        tb_fail("found %u keys for bucket index %u, at least %u wanted",
                found, index, SCAN_ENTRIES_LEAST);
        return;
    }
    ard_model_flow_trace(tb_model_raw(), count_scans, NULL);
    remove_before = review_stat(ARD_STAT_REMOVE);
    ard_reg_read(tb_mdl_now(), ARD_REG_STAT(ARD_STAT_REMOVE), &model_before);

    /* Give each entry the timeout that ends at one microsecond, so that
     * they expire together */
    expiry_us = (uint32_t)(tb_now() / ARD_TICK_CYCLES) + SCAN_EXPIRY_LEAD_US;
    for (unsigned i = 0; i < found; i++) {
        uint32_t now_us = (uint32_t)(tb_now() / ARD_TICK_CYCLES);
        unsigned table;
        unsigned bucket;
        unsigned way;
        ard_flow_entry entry;

        review_insert("host insert at one bucket index", &keys[i],
                      ARD_ST_ESTABLISHED, expiry_us - now_us, 0);
        if (ard_model_flow_find(tb_model_raw(), &keys[i], &entry, &table,
                                &bucket, &way) &&
            bucket == index) {
            placed++;
        }
    }
    tb_expect_u32("entries the model placed at the index", placed, found);
    tb_info("remove by one scanner step: %u entries at bucket index %u, "
            "expiring at %u us",
            placed, index, expiry_us);

    tb_wait_until((int64_t)(expiry_us + SCAN_SETTLE_US) * ARD_TICK_CYCLES);
    remove_after = review_stat(ARD_STAT_REMOVE);
    ard_reg_read(tb_mdl_now(), ARD_REG_STAT(ARD_STAT_REMOVE), &model_after);
    tb_info("model: %u removing scanner steps, largest %u entries at index "
            "%u",
            scan_steps, scan_largest, scan_largest_index);
    tb_info("REMOVE grew by %u on the design, %u on the model, %u entries "
            "expired",
            remove_after - remove_before, model_after - model_before, found);
    tb_expect_u32("REMOVE on the model", model_after - model_before, found);
    tb_expect_u32("REMOVE after the scanner step",
                  remove_after - remove_before, model_after - model_before);
    ard_model_flow_trace(tb_model_raw(), NULL, NULL);
}

TB_TEST(review_stats)
{
    review_start("statistics events in one cycle", 1200000);
    log_drops_in_one_cycle();
    remove_by_one_scan();
    tb_check_stats();
}
