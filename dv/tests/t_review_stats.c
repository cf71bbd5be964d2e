/* Statistics events that meet in one cycle */

#include <stdio.h>
#include <string.h>

#include "t_review.h"

#define PAIR_SPACING 8
#define SEND_LEAD 200
#define LOG_STORE_RECORDS 16u
#define BURST_CYCLES 30u
#define CLEAR_FIRST_OFFSET (-8)
#define CLEAR_OFFSETS 20u
#define CLEAR_SETTLE 40

#define FILL_FRAMES 12000u
#define SCAN_ENTRIES_LEAST 4u
#define SCAN_ENTRIES 10u
#define SCAN_KEY_DRAWS 200000u
#define SCAN_EXPIRY_LEAD_US 1100u
#define SCAN_SETTLE_US 30u
#define REUSE_OFFSET 20
#define LONG_TIMEOUT_US 60000000u
#define FLUSH_RULE 17u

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
                            NULL, start + i);
        }
    }
    tb_info("log discards: burst of %u cycles with a frame on each port in "
            "every cycle",
            BURST_CYCLES);
    tb_wait_until(start + BURST_CYCLES + TB_LATENCY + SEND_LEAD);

    /* With nothing read, both ports hold their first 16 records and
     * discard the rest, pair by pair in one cycle */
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
    tb_info("records held per port %u and %u of %u drops each, %u "
            "expected, %llu discarded",
            held[0], held[1], pair_count + BURST_CYCLES, LOG_STORE_RECORDS,
            (unsigned long long)totals.log_missing);
    tb_expect_u32("records held by port 0", held[0], LOG_STORE_RECORDS);
    tb_expect_u32("records held by port 1", held[1], LOG_STORE_RECORDS);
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

/* A statistic on the design and on the model */
typedef struct stat_pair {
    uint32_t design;
    uint32_t model;
} stat_pair;

static stat_pair read_stat(unsigned index)
{
    stat_pair value = {review_stat(index), 0};

    ard_reg_read(tb_mdl_now(), ARD_REG_STAT(index), &value.model);
    return value;
}

/* Compare the growth of a statistic on both with the expected count */
static void expect_growth(const char *what, unsigned index, stat_pair before,
                          uint32_t expected)
{
    stat_pair after = read_stat(index);
    uint32_t design = after.design - before.design;
    uint32_t model = after.model - before.model;
    char label[96];

    tb_info("%s: grew by %u on the design, %u on the model, %u expected",
            what, design, model, expected);
    snprintf(label, sizeof label, "%s on the model", what);
    tb_expect_u32(label, model, expected);
    snprintf(label, sizeof label, "%s on the design", what);
    tb_expect_u32(label, design, model);
}

/* Place keys at one bucket index, each under the given rule, and give the
 * number the model placed there */
static unsigned insert_at_index(const ard_flow_key *keys, unsigned count,
                                unsigned index, uint32_t expiry_us,
                                uint32_t timeout_us, unsigned rule)
{
    unsigned placed = 0;

    for (unsigned i = 0; i < count; i++) {
        uint32_t now_us = (uint32_t)(tb_now() / ARD_TICK_CYCLES);
        unsigned table;
        unsigned bucket;
        unsigned way;
        ard_flow_entry entry;

        review_insert("host insert at one bucket index", &keys[i],
                      ARD_ST_ESTABLISHED,
                      expiry_us ? expiry_us - now_us : timeout_us, rule);
        if (ard_model_flow_find(tb_model_raw(), &keys[i], &entry, &table,
                                &bucket, &way) &&
            bucket == index) {
            placed++;
        }
    }
    return placed;
}

/* Several entries of one bucket index expire together, and one scanner
 * step reclaims them all. One of them is inserted again into its own
 * expired way before the scanner gets there, and the others are then
 * flushed. */
static void remove_at_one_index(void)
{
    static unsigned live[ARD_FT_TABLES][ARD_FT_BUCKETS];
    ard_flow_key keys[SCAN_ENTRIES];
    const ard_flow_entry *reused;
    ard_flow_entry entry;
    unsigned reused_table = 0;
    unsigned reused_bucket = 0;
    unsigned reused_way = 0;
    unsigned table;
    unsigned bucket;
    unsigned way;
    uint32_t expiry_us;
    stat_pair insert_before;
    stat_pair remove_before;
    unsigned index = 0;
    unsigned most_free = 0;
    unsigned found;
    unsigned placed;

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

    /* Give each entry the timeout that ends at one microsecond, so that
     * they expire together */
    expiry_us = (uint32_t)(tb_now() / ARD_TICK_CYCLES) + SCAN_EXPIRY_LEAD_US;
    placed = insert_at_index(keys, found, index, expiry_us, 0, 0);
    tb_expect_u32("entries the model placed at the index", placed, found);
    tb_info("remove at one index: %u entries at bucket index %u, expiring at "
            "%u us",
            placed, index, expiry_us);
    ard_model_flow_find(tb_model_raw(), &keys[0], &entry, &reused_table,
                        &reused_bucket, &reused_way);

    /* Insert the first key again just after expiry, into its own way */
    tb_wait_until((int64_t)(expiry_us + 1) * ARD_TICK_CYCLES + REUSE_OFFSET);
    reused = ard_model_flow_slot(tb_model(), reused_table, reused_bucket,
                                 reused_way);
    if (!reused->valid) {
        tb_fail("the scanner reclaimed bucket index %u before the insert "
                "into an expired way",
                index);
    }
    insert_before = read_stat(ARD_STAT_INSERT);
    remove_before = read_stat(ARD_STAT_REMOVE);
    insert_at_index(keys, 1, index, 0, LONG_TIMEOUT_US, 0);
    if (!ard_model_flow_find(tb_model_raw(), &keys[0], &entry, &table,
                             &bucket, &way) ||
        entry.tmo != LONG_TIMEOUT_US) {
        tb_fail("model holds no new entry of the first key");
    } else if (table != reused_table || bucket != reused_bucket ||
               way != reused_way) {
        tb_fail("new entry of the first key at table %u bucket %u way %u, "
                "not in its expired way",
                table, bucket, way);
    }
    expect_growth("INSERT after an insert into an expired way",
                  ARD_STAT_INSERT, insert_before, 1);
    expect_growth("REMOVE after an insert into an expired way",
                  ARD_STAT_REMOVE, remove_before, 0);

    /* The scanner then takes the others out in one step */
    remove_before = read_stat(ARD_STAT_REMOVE);
    tb_wait_until((int64_t)(expiry_us + SCAN_SETTLE_US) * ARD_TICK_CYCLES);
    expect_growth("REMOVE after the scanner step", ARD_STAT_REMOVE,
                  remove_before, found - 1);
    tb_info("model: %u removing scanner steps, largest %u entries at index "
            "%u",
            scan_steps, scan_largest, scan_largest_index);

    /* Place the others again under one rule and flush it */
    placed = insert_at_index(&keys[1], found - 1, index, 0, LONG_TIMEOUT_US,
                             FLUSH_RULE);
    tb_expect_u32("entries placed again at the index", placed, found - 1);
    remove_before = read_stat(ARD_STAT_REMOVE);
    scan_largest = 0;
    tb_expect_same("flush", ard_flow_flush(tb_rtl(), FLUSH_RULE),
                   ard_flow_flush(tb_mdl(), FLUSH_RULE));
    tb_info("model: largest flushed step %u entries at index %u",
            scan_largest, scan_largest_index);
    expect_growth("REMOVE after the flush", ARD_STAT_REMOVE, remove_before,
                  found - 1);
    ard_model_flow_trace(tb_model_raw(), NULL, NULL);
}

/* A clear of LOG_DROP written around a cycle in which both ports discard
 * a record. Both discards fall on one side of the clear, so each reading
 * is 0 or 2, and it turns from 2 to 0 once as the clear moves later. */
static void clear_around_discards(void)
{
    review_capture pairs;
    uint32_t addr = ARD_REG_STAT(ARD_STAT_LOG_DROP);
    uint32_t reading[CLEAR_OFFSETS];
    int64_t latency;
    int64_t start;
    unsigned turns = 0;

    review_capture_read(&pairs, "review_stats.pcap");
    tb_set_log_backpressure(100);
    tb_bus_plain(1);

    /* Fill both stores again */
    start = tb_now() + SEND_LEAD;
    for (unsigned i = 0; i < LOG_STORE_RECORDS + 2; i++) {
        for (int port = 0; port < TB_PORTS; port++) {
            tb_send_at(port, pairs.frames[2 * i + port].data,
                       pairs.frames[2 * i + port].len, 0,
                       start + (int64_t)i * PAIR_SPACING);
        }
    }
    tb_wait_until(start + (LOG_STORE_RECORDS + 2) * PAIR_SPACING +
                  TB_LATENCY + SEND_LEAD);

    /* Measure the cycles from a write's start to its acceptance */
    start = tb_now();
    tb_reg_write(addr, 0);
    latency = tb_last_accept() - start;
    tb_info("clear of LOG_DROP: a write is accepted %lld cycles after it "
            "starts",
            (long long)latency);

    for (unsigned k = 0; k < CLEAR_OFFSETS; k++) {
        int offset = CLEAR_FIRST_OFFSET + (int)k;
        const tb_frame *frames = &pairs.frames[2 * (LOG_STORE_RECORDS + 2 + k)];
        int64_t entry = tb_now() + SEND_LEAD;
        int64_t leave = entry + TB_LATENCY;

        for (int port = 0; port < TB_PORTS; port++) {
            tb_send_at(port, frames[port].data, frames[port].len, 0, entry);
        }
        tb_wait_until(leave + offset - latency);
        tb_reg_write(addr, 0);
        if (tb_last_accept() != leave + offset) {
            tb_fail("clear accepted at cycle %lld, %lld wanted",
                    (long long)tb_last_accept(), (long long)(leave + offset));
        }
        tb_wait(CLEAR_SETTLE);
        reading[k] = review_stat(ARD_STAT_LOG_DROP);
        tb_info("clear of LOG_DROP accepted %+d cycles from the discards: "
                "reads %u",
                offset, reading[k]);
        if (reading[k] != 0 && reading[k] != 2) {
            tb_fail("LOG_DROP reads %u after a clear %+d cycles from two "
                    "discards in one cycle, 0 or 2 expected",
                    reading[k], offset);
        }
        if (k > 0 && reading[k] != reading[k - 1]) {
            turns++;
        }
    }
    if (reading[0] != 2 || reading[CLEAR_OFFSETS - 1] != 0 || turns != 1) {
        tb_fail("LOG_DROP after clears from %+d to %+d cycles does not turn "
                "once from 2 to 0",
                CLEAR_FIRST_OFFSET, CLEAR_FIRST_OFFSET + CLEAR_OFFSETS - 1);
    }

    /* Let the held records out */
    tb_bus_plain(0);
    tb_set_log_backpressure(0);
    tb_drain();
    review_capture_free(&pairs);
}

TB_TEST(review_stats)
{
    review_start("statistics events in one cycle", 1200000);
    log_drops_in_one_cycle();
    remove_at_one_index();
    tb_check_stats();

    /* Clears leave LOG_DROP apart from the records that never came, so
     * this case runs after the statistics are compared */
    clear_around_discards();
}
