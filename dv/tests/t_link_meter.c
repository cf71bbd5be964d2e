/* Link meter start limit */

#include <stdio.h>
#include <string.h>

#include "tb_check.h"
#include "tb_gen.h"

#define METER_OUTPUT 1
#define METER_SLACK 100u
#define METER_LIMIT (256u * METER_SLACK)
#define METER_FILL_LEN 77u
#define METER_FILL (256u * (METER_FILL_LEN + TB_LINK_TLAST_BYTES))
#define METER_RELEASE_RATE 0xFFFFu
#define METER_BUDGET 600000
#define METER_MAX_RULES 4

/* Write delay and wait bound of the specification */
#define METER_WRITE_DELAY 2
#define METER_WAIT_BOUND 7

/* Cycles of a hold, and of the look for the frame after a release */
#define METER_HOLD 40
#define METER_AFTER 24

/* Drain write delays that the two writes of a round can differ by */
#define METER_SKEW_MIN (-METER_WRITE_DELAY)
#define METER_SKEW_MAX METER_WRITE_DELAY

/* Calibration and boundary sweeps */
#define METER_CAL_RATE 2u
#define METER_CAL_FIRST 125u
#define METER_CAL_ROUNDS 9u
#define METER_EDGE_RATE 1u
#define METER_EDGE_SPAN 2

typedef struct meter_round {
    uint32_t rate;
    int64_t drain_accept;
    int64_t hold_accept;
    int64_t release_accept;
    int64_t start;
} meter_round;

static unsigned round_count;

static void put16(uint8_t *p, unsigned v)
{
    p[0] = (uint8_t)(v >> 8);
    p[1] = (uint8_t)v;
}

static uint32_t sum_bytes(const uint8_t *data, unsigned len, uint32_t acc)
{
    for (unsigned i = 0; i + 1 < len; i += 2) {
        acc += (uint32_t)data[i] << 8 | data[i + 1];
    }
    if (len & 1) {
        acc += (uint32_t)data[len - 1] << 8;
    }
    return acc;
}

static uint16_t sum_fold(uint32_t acc)
{
    while (acc >> 16) {
        acc = (acc & 0xFFFF) + (acc >> 16);
    }
    return (uint16_t)~acc;
}

/* IPv4 frame of a port, TCP with an MSS option or UDP with a payload */
static unsigned meter_frame(int port, unsigned proto, const uint8_t *src,
                            const uint8_t *dst, unsigned sport, unsigned dport,
                            unsigned payload, uint8_t *frame)
{
    unsigned header = proto == ARD_PROTO_TCP ? 24 : 8;
    unsigned l4len = header + payload;
    uint8_t *ip = frame + 14;
    uint8_t *l4 = ip + 20;
    uint32_t acc;
    unsigned len;

    memset(frame, 0, 128);

    /* Set the addresses by port, as the captures do */
    frame[0] = 0x02;
    frame[5] = (uint8_t)(port == 0 ? 2 : 1);
    frame[6] = 0x02;
    frame[11] = (uint8_t)(port == 0 ? 1 : 2);
    put16(frame + 12, 0x0800);

    /* Build the IP header */
    ip[0] = 0x45;
    put16(ip + 2, 20 + l4len);
    put16(ip + 6, 0x4000);
    ip[8] = 64;
    ip[9] = (uint8_t)proto;
    memcpy(ip + 12, src, 4);
    memcpy(ip + 16, dst, 4);
    put16(ip + 10, sum_fold(sum_bytes(ip, 20, 0)));

    /* Build the transport header */
    put16(l4, sport);
    put16(l4 + 2, dport);
    if (proto == ARD_PROTO_TCP) {
        put16(l4 + 4, 0x1234);
        put16(l4 + 6, (unsigned)(sport * 7919u));
        l4[12] = 6 << 4;
        l4[13] = 0x02;
        put16(l4 + 14, 64240);
        l4[20] = 2;
        l4[21] = 4;
        put16(l4 + 22, 1460);
    } else {
        put16(l4 + 4, l4len);
        for (unsigned i = 0; i < payload; i++) {
            l4[header + i] = (uint8_t)(i * 37 + sport);
        }
    }

    /* Add the checksum over the pseudo-header */
    acc = sum_bytes(src, 4, 0);
    acc = sum_bytes(dst, 4, acc);
    acc += proto + l4len;
    acc = sum_bytes(l4, l4len, acc);
    put16(l4 + (proto == ARD_PROTO_TCP ? 16 : 6), sum_fold(acc));

    len = 34 + l4len;
    return len < 60 ? 60 : len;
}

static int64_t later(int64_t a, int64_t b)
{
    return a > b ? a : b;
}

static void meter_rate(uint32_t rate)
{
    tb_write_both(ARD_REG_LINK_RATE(METER_OUTPUT), rate);
}

/* Start cycle of the next generated frame of the output after base frames,
 * or -1 when it has not started before cycle end */
static int64_t meter_start(uint64_t base, int64_t from, int64_t end)
{
    for (int64_t cycle = from; cycle < end; cycle++) {
        if (tb_generated_before(METER_OUTPUT, cycle + 1) > base) {
            return cycle;
        }
    }
    return -1;
}

/*
 * One round. With LINK_RATE at 0 and the output idle the meter holds 0
 * whenever the write lands. A 77-byte UDP frame of port 1 then adds
 * 256 x (77 + 24) = 25,856, one byte above a slack of 100, and a SYN of
 * port 0 queues its cookie on m_axis1, where it waits. LINK_RATE is set to
 * rate and gap cycles later back to 0, so the meter holds
 * 25,856 - rate x (gap + skew), where skew is how much later the second
 * write lands than the first. Last, a release write drains the meter.
 */
static void meter_round_run(uint32_t rate, int64_t gap, meter_round *round)
{
    static const uint8_t client[4] = {10, 3, 0, 7};
    static const uint8_t server[4] = {192, 0, 2, 10};
    static const uint8_t sender[4] = {10, 9, 0, 4};
    static const uint8_t receiver[4] = {198, 18, 0, 4};
    uint8_t fill[128];
    uint8_t syn[128];
    unsigned fill_len;
    unsigned syn_len;
    uint64_t base;
    int64_t fill_at;
    int64_t syn_at;
    int64_t lead;
    int64_t posted;

    memset(round, 0, sizeof *round);
    round->rate = rate;
    round->start = -1;

    /* Empty the meter, then stop its drain */
    meter_rate(METER_RELEASE_RATE);
    tb_wait(32);
    meter_rate(0);
    tb_wait(8);
    base = tb_generated_before(METER_OUTPUT, tb_now() + 1);

    /* Fill it to one byte above the slack and queue a cookie */
    fill_len = meter_frame(1, ARD_PROTO_UDP, sender, receiver,
                           5000 + round_count, 9000,
                           METER_FILL_LEN - 42, fill);
    syn_len = meter_frame(0, ARD_PROTO_TCP, client, server,
                          20000 + round_count, 80, 0, syn);
    fill_at = later(tb_port_next_start(1), tb_now() + 8);
    syn_at = later(tb_port_next_start(0), fill_at + 8);
    tb_send_at(1, fill, fill_len, 0, fill_at);
    tb_send_at(0, syn, syn_len, 0, syn_at);
    round_count++;
    tb_wait_until(syn_at + TB_LATENCY + 24);

    /* Drain by rate for gap cycles */
    posted = tb_now();
    meter_rate(rate);
    round->drain_accept = tb_last_accept();
    lead = round->drain_accept - posted;
    tb_wait_until(round->drain_accept + gap - lead);
    meter_rate(0);
    round->hold_accept = tb_last_accept();

    /* Hold, then release */
    tb_wait_until(round->hold_accept + METER_HOLD);
    meter_rate(METER_RELEASE_RATE);
    round->release_accept = tb_last_accept();
    tb_wait_until(round->release_accept + METER_AFTER);
    round->start = meter_start(base, syn_at, tb_now());
}

static int64_t meter_gap(const meter_round *round)
{
    return round->hold_accept - round->drain_accept;
}

/* Meter in 1/256 bytes during the hold */
static int64_t meter_held(const meter_round *round, int skew)
{
    return (int64_t)METER_FILL -
           (int64_t)round->rate * (meter_gap(round) + skew);
}

/*
 * A frame may start at t only while the meter of cycle t - 1 is below
 * the limit. The hold write has landed by hold_accept + 2, so the held
 * value is compared from hold_accept + 3 on at the latest, and after seven
 * such cycles the frame must be out. Above the limit the meter only falls
 * until the release, which has landed by release_accept + 2 and drains
 * the meter in one cycle.
 */
static int meter_expect(const meter_round *round, int skew, int report)
{
    int64_t held = meter_held(round, skew);
    int64_t first = round->hold_accept + METER_WRITE_DELAY + 1;
    int64_t release = round->release_accept + METER_WRITE_DELAY + 1;
    int good = 1;

    if (round->start < 0 || round->start > release + METER_WAIT_BOUND) {
        good = 0;
        if (report) {
            tb_fail("m_axis%d: cookie not out by cycle %lld, seven cycles "
                    "after the release of cycle %lld",
                    METER_OUTPUT, (long long)(release + METER_WAIT_BOUND),
                    (long long)round->release_accept);
        }
    } else if (held >= (int64_t)METER_LIMIT &&
               round->start <= round->release_accept) {
        good = 0;
        if (report) {
            tb_fail("m_axis%d: cookie started at cycle %lld with the meter "
                    "held at %lld/256 bytes, not below %u bytes",
                    METER_OUTPUT, (long long)round->start, (long long)held,
                    METER_SLACK);
        }
    } else if (held < (int64_t)METER_LIMIT &&
               round->start > first + METER_WAIT_BOUND) {
        good = 0;
        if (report) {
            tb_fail("m_axis%d: cookie waited until cycle %lld with the meter "
                    "held at %lld/256 bytes from cycle %lld, below %u bytes",
                    METER_OUTPUT, (long long)round->start, (long long)held,
                    (long long)first, METER_SLACK);
        }
    }
    return good;
}

static void meter_show(const char *what, const meter_round *round, int skew)
{
    int64_t held = meter_held(round, skew);

    tb_info("%s: rate %u for %lld cycles, meter held at %lld/256 bytes "
            "(limit %u), hold written at %lld, cookie at %lld",
            what, round->rate, (long long)meter_gap(round), (long long)held,
            METER_LIMIT, (long long)round->hold_accept,
            (long long)round->start);
}

static void meter_setup(void)
{
    ard_rule rules[METER_MAX_RULES];
    unsigned count = tb_read_rules("link_meter.rules", rules,
                                   METER_MAX_RULES);

    tb_wait_init_done();
    if (count > 0) {
        tb_load_policy(rules, count, 0);
    }

    /* Apply a key, so that PROXY answers SYNs */
    for (unsigned j = 0; j < ARD_PX_KEY_WORDS; j++) {
        tb_write_both(ARD_REG_PX_KEY(j), (uint32_t)tb_rand());
    }
    tb_write_both(ARD_REG_PX_KEY_APPLY, 1);
    tb_write_both(ARD_REG_LINK_SLACK(METER_OUTPUT), METER_SLACK);

    /* Keep every transfer the same length, so that a write's delay repeats */
    tb_bus_plain(1);
}

TB_TEST(link_meter)
{
    meter_round calibration[METER_CAL_ROUNDS];
    meter_round edge[2 * METER_EDGE_SPAN + 1];
    unsigned edge_rounds = 2 * METER_EDGE_SPAN + 1;
    int skews[METER_SKEW_MAX - METER_SKEW_MIN + 1];
    unsigned skew_count = 0;
    int skew;
    int boundary = 0;

    tb_set_budget(METER_BUDGET);
    meter_setup();

    /*
     * Find the skew with whole bytes first. At rate 2 the held meter is
     * even, so it is at most 25,598 when below 25,600, and a limit 1/256
     * lower gives the same outcome. The cookie starts when
     * 2 x (gap + skew) > 256, and gaps 125 to 133 place that edge for
     * every skew from -2 to 2.
     */
    for (unsigned i = 0; i < METER_CAL_ROUNDS; i++) {
        meter_round_run(METER_CAL_RATE, METER_CAL_FIRST + i, &calibration[i]);
        tb_info("calibration %u: rate %u for %lld cycles, cookie at %lld, "
                "hold written at %lld",
                i, METER_CAL_RATE, (long long)meter_gap(&calibration[i]),
                (long long)calibration[i].start,
                (long long)calibration[i].hold_accept);
    }
    for (skew = METER_SKEW_MIN; skew <= METER_SKEW_MAX; skew++) {
        unsigned i = 0;

        while (i < METER_CAL_ROUNDS && meter_expect(&calibration[i], skew, 0)) {
            i++;
        }
        if (i == METER_CAL_ROUNDS) {
            skews[skew_count++] = skew;
        }
    }
    if (skew_count != 1) {
        tb_fail("calibration fits %u skews of the two LINK_RATE writes from "
                "%d to %d, not one",
                skew_count, METER_SKEW_MIN, METER_SKEW_MAX);
        for (unsigned i = 0; i < METER_CAL_ROUNDS; i++) {
            meter_show("calibration", &calibration[i], 0);
        }
        return;
    }
    skew = skews[0];
    tb_info("the hold write lands %d cycles later than the drain write, "
            "relative to their accepts",
            skew);

    /*
     * Sweep the edge at rate 1. The meter holds 25,856 - (gap + skew), and
     * gap + skew = 257 holds it at 25,599, the last value below the limit
     * of 25,600. The rounds around it hold 25,601 down to 25,597.
     */
    for (unsigned i = 0; i < edge_rounds; i++) {
        int64_t gap = 257 - skew + (int64_t)i - METER_EDGE_SPAN;

        meter_round_run(METER_EDGE_RATE, gap, &edge[i]);
        meter_show("edge round", &edge[i], skew);
        meter_expect(&edge[i], skew, 1);
        if (meter_held(&edge[i], skew) == (int64_t)METER_LIMIT - 1) {
            boundary = 1;
        }
    }
    if (!boundary) {
        tb_fail("no round held the meter at %u/256 bytes", METER_LIMIT - 1);
    }

    /* Check the cookies and their counts */
    tb_drain();
    tb_gen_finish(20000);
    tb_check_stats();
}
