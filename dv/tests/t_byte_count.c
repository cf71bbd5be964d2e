/* Byte counts of every last-beat size */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tb_check.h"
#include "tb_gen.h"

#define SIZES ARD_BEAT_BYTES
#define BUDGET 400000

/* Overlay slots of the rules. Each port has a rule per last-beat size,
 * both ports share another per size, and two more take the meter fillers
 * and the SYNs. */
#define PORT_SLOT(port, size) ((unsigned)(port) * SIZES + (size) - 1)
#define SHARED_SLOT(size) (2 * SIZES + (size) - 1)
#define METER_SLOT (3 * SIZES)
#define PROXY_SLOT (3 * SIZES + 1)
#define SLOTS (3 * SIZES + 2)

/* Destination ports of the case script's frames */
#define PORT_CLASS_BASE 5000
#define PORT_CLASS_STEP 100
#define SHARED_CLASS_BASE 5200
#define METER_PORT 7000
#define SERVER_PORT 80

/* Frames above the log record's 65,535-byte field, one to a deny and one
 * to an allow rule on each port */
#define BIG_BASE 65536u
#define BIG_PER_PORT 2

/* Idle cycles inside the shuffled frames. Beat 1 must come by cycle
 * n + 6, because it can hold the UDP header. */
#define GAP_BEAT1_MAX 4
#define GAP_MAX 6

/* Meter round timing */
#define METER_DRAIN_RATE 0xFFFFu
#define METER_HOLD 24
#define METER_WRITE_DELAY 2
#define METER_WAIT_BOUND 7
#define METER_FRAMES 4

/* Sixteen cycles at the full drain rate clear about 3,500 bytes after the
 * write delay, several times what a round leaves in a meter */
#define METER_EMPTY_CYCLES 16

/* Fillers are one to three beats long. A cookie joins its queue 3 cycles
 * before its SYN leaves the delay line. */
#define FILLER_BEATS_MAX 3
#define COOKIE_JOIN_LEAD 3

/* Look a few cycles past the wait bound, by which a two-beat cookie
 * started at the bound has ended */
#define METER_AFTER_BOUND 4

/* Cap the final wait for cookies, which a passing run has already seen
 * in their rounds */
#define COOKIE_WAIT_LIMIT 20000

/* Scheduling lead */
#define LEAD 2000

static unsigned slot_action[SLOTS];
static unsigned slot_dport[SLOTS];
static unsigned slot_proto[SLOTS];
static uint64_t sent_packets[SLOTS];
static uint64_t sent_bytes[SLOTS];

static unsigned last_beat(unsigned len)
{
    return (len - 1) % SIZES + 1;
}

static int64_t later(int64_t a, int64_t b)
{
    return a > b ? a : b;
}

static unsigned slot_rule(unsigned slot)
{
    return ARD_OVL_BASE + slot;
}

static unsigned slot_forwards(unsigned slot)
{
    return slot_action[slot] == ARD_ACT_ALLOW;
}

/* Fill the rule table. Port 0 denies the odd sizes and port 1 the even
 * ones, so that every size is both forwarded and dropped. */
static void plan_rules(void)
{
    for (unsigned size = 1; size <= SIZES; size++) {
        for (unsigned port = 0; port < TB_PORTS; port++) {
            unsigned slot = PORT_SLOT(port, size);

            slot_dport[slot] = PORT_CLASS_BASE + PORT_CLASS_STEP * port + size;
            slot_proto[slot] = ARD_PROTO_UDP;
            slot_action[slot] =
                (size + port) % 2 ? ARD_ACT_DENY : ARD_ACT_ALLOW;
        }
        slot_dport[SHARED_SLOT(size)] = SHARED_CLASS_BASE + size;
        slot_proto[SHARED_SLOT(size)] = ARD_PROTO_UDP;
        slot_action[SHARED_SLOT(size)] =
            size % 2 ? ARD_ACT_DENY : ARD_ACT_ALLOW;
    }
    slot_dport[METER_SLOT] = METER_PORT;
    slot_proto[METER_SLOT] = ARD_PROTO_UDP;
    slot_action[METER_SLOT] = ARD_ACT_ALLOW;
    slot_dport[PROXY_SLOT] = SERVER_PORT;
    slot_proto[PROXY_SLOT] = ARD_PROTO_TCP;
    slot_action[PROXY_SLOT] = ARD_ACT_PROXY;
}

/* Set the rules at overlay priority 0 and commit without writing the RFC
 * tables, because loading them takes about 400,000 cycles and a priority-0
 * overlay rule wins over any RFC result */
static void load_overlay(void)
{
    int design;
    int model;

    tb_info("setting %u overlay rules", SLOTS);
    for (unsigned slot = 0; slot < SLOTS; slot++) {
        ard_ovl_rule rule;

        memset(&rule, 0, sizeof rule);
        rule.rule.sport_hi = 0xFFFF;
        rule.rule.dport_lo = (uint16_t)slot_dport[slot];
        rule.rule.dport_hi = (uint16_t)slot_dport[slot];
        rule.rule.proto = slot_proto[slot];
        rule.rule.action = slot_action[slot];
        rule.valid = 1;
        design = ard_ovl_set(tb_rtl(), slot, &rule);
        model = ard_ovl_set(tb_mdl(), slot, &rule);
        tb_expect_same("overlay set", design, model);
    }
    tb_info("committing the bank");
    design = ard_commit(tb_rtl(), 0);
    model = ard_commit(tb_mdl(), 0);
    tb_expect_same("commit", design, model);
}

/* Apply a key, so that the PROXY rule answers SYNs */
static void apply_key(void)
{
    for (unsigned j = 0; j < ARD_PX_KEY_WORDS; j++) {
        tb_write_both(ARD_REG_PX_KEY(j), (uint32_t)tb_rand());
    }
    tb_write_both(ARD_REG_PX_KEY_APPLY, 1);
}

/* Check a capture frame's rule */
static void check_capture(const tb_frame *frame, unsigned slot)
{
    ard_key key;

    tb_parse_frame(frame, &key);
    if (key.exc != ARD_EXC_NONE || key.proto != slot_proto[slot] ||
        key.dport != slot_dport[slot]) {
        tb_fail("capture frame of %u bytes: class %u, protocol %u, port %u, "
                "expected protocol %u, port %u",
                frame->len, key.exc, key.proto, key.dport, slot_proto[slot],
                slot_dport[slot]);
    }
}

/* Count the packets and bytes sent */
static tb_pkt *account(tb_pkt *pkt, unsigned slot)
{
    if (pkt != NULL) {
        pkt->tag = slot + 1;
        sent_packets[slot]++;
        sent_bytes[slot] += pkt->len;
    }
    return pkt;
}

/* Hold the schedule within LEAD cycles of the simulator */
static void keep_lead(int port)
{
    while (tb_port_next_start(port) - tb_now() > LEAD) {
        tb_wait(LEAD / 4);
    }
}

/* Pick the port that starts first */
static int earlier_port(const unsigned *next, const unsigned *count)
{
    if (next[0] == count[0]) {
        return 1;
    }
    if (next[1] == count[1]) {
        return 0;
    }
    return tb_port_next_start(1) < tb_port_next_start(0);
}

/* Send frames by last-beat size */
static void send_grouped(tb_frame *const *frames, const unsigned *count)
{
    unsigned next[TB_PORTS] = {0, 0};

    tb_info("frames of each port grouped by last-beat size, at line rate");
    while (next[0] < count[0] || next[1] < count[1]) {
        int port = earlier_port(next, count);
        const tb_frame *frame = frames[port] + next[port]++;

        keep_lead(port);
        account(tb_send(port, frame->data, frame->len, 0, NULL),
                PORT_SLOT(port, last_beat(frame->len)));
    }
}

/* Send shuffled frames with gaps */
static void send_shuffled(tb_frame *const *frames, const unsigned *count)
{
    unsigned *order[TB_PORTS];
    unsigned next[TB_PORTS] = {0, 0};
    unsigned gaps[ARD_MAX_FRAME / ARD_BEAT_BYTES];

    tb_info("the same frames shuffled, with idle cycles inside them");
    for (int port = 0; port < TB_PORTS; port++) {
        order[port] = malloc(count[port] * sizeof *order[port]);
        for (unsigned i = 0; i < count[port]; i++) {
            order[port][i] = i;
        }
        for (unsigned i = count[port]; i > 1; i--) {
            unsigned j = tb_rand_range(0, i - 1);
            unsigned held = order[port][i - 1];

            order[port][i - 1] = order[port][j];
            order[port][j] = held;
        }
    }
    while (next[0] < count[0] || next[1] < count[1]) {
        int port = earlier_port(next, count);
        const tb_frame *frame = frames[port] + order[port][next[port]++];
        unsigned beats = ard_beat_count(frame->len);

        memset(gaps, 0, beats * sizeof *gaps);
        gaps[0] = tb_rand_range(0, 3);
        for (unsigned k = 1; k < beats; k++) {
            if (tb_rand_range(0, 3) == 0) {
                gaps[k] = tb_rand_range(1, k == 1 ? GAP_BEAT1_MAX : GAP_MAX);
            }
        }
        if (beats > 1 && tb_rand_range(0, 2) == 0) {
            gaps[beats - 1] = tb_rand_range(1, beats == 2 ? GAP_BEAT1_MAX
                                                          : GAP_MAX);
        }
        keep_lead(port);
        account(tb_send(port, frame->data, frame->len, 0, gaps),
                PORT_SLOT(port, last_beat(frame->len)));
    }
    free(order[0]);
    free(order[1]);
}

/* Pad a head frame to len bytes */
static uint8_t *padded_frame(const tb_frame *head, unsigned len)
{
    uint8_t *data = malloc(len);

    /* Number the words to expose a lost or repeated beat */
    for (unsigned at = 0; at < len; at++) {
        data[at] = (uint8_t)((at / 4) ^ ((at % 4) << 6) ^ len);
    }
    memcpy(data, head->data, head->len);
    return data;
}

/* Send frames over 65,535 bytes */
static void send_big(tb_frame *const *frames, const unsigned *count)
{
    tb_info("frames of 65,598 and 65,599 bytes on both ports");
    for (unsigned i = 0; i < BIG_PER_PORT; i++) {
        for (int port = 0; port < TB_PORTS; port++) {
            unsigned len = BIG_BASE + SIZES - 1 - i;
            unsigned slot = PORT_SLOT(port, last_beat(len));
            const tb_frame *head = NULL;
            uint8_t *data;

            for (unsigned f = 0; f < count[port] && head == NULL; f++) {
                if (last_beat(frames[port][f].len) == last_beat(len)) {
                    head = &frames[port][f];
                }
            }
            if (head == NULL) {
                tb_fail("port %d: no frame of last-beat size %u to extend",
                        port, last_beat(len));
                continue;
            }
            data = padded_frame(head, len);
            keep_lead(port);
            account(tb_send(port, data, len, 0, NULL), slot);
            free(data);
        }
    }
}

/* Send pairs to the shared rules */
static void send_shared(const tb_frame *frames, unsigned count)
{
    tb_info("%u frame pairs to the shared rules, both ports in one cycle",
            count / 2);
    for (unsigned i = 0; i + 1 < count; i += 2) {
        int64_t first = later(tb_port_next_start(0), tb_port_next_start(1));

        for (int port = 0; port < TB_PORTS; port++) {
            const tb_frame *frame = &frames[i + (unsigned)port];
            unsigned slot = SHARED_SLOT(last_beat(frame->len));

            if (tb_frame_port(frame) != port ||
                frame->len != frames[i].len) {
                tb_fail("shared capture: pair %u is not one length on both "
                        "ports",
                        i / 2);
                return;
            }
            check_capture(frame, slot);
            account(tb_send_at(port, frame->data, frame->len, 0, first),
                    slot);
        }
        while (first - tb_now() > LEAD) {
            tb_wait(LEAD / 4);
        }
    }
}

/* Find when the cookie starts */
static int64_t cookie_start(int output, uint64_t base, int64_t from,
                            int64_t end)
{
    for (int64_t cycle = from; cycle < end; cycle++) {
        if (tb_generated_before(output, cycle + 1) > base) {
            return cycle;
        }
    }
    return -1;
}

/* Check the metered bytes of one last-beat size on both outputs. A beat
 * counted one byte short lets the cookie start while the slack equals the
 * filler's wire bytes, and one byte long keeps it back once the slack is
 * one byte higher. */
static void meter_round(const tb_frame *frames, unsigned size)
{
    const tb_frame *fill[TB_PORTS] = {&frames[0], &frames[1]};
    const tb_frame *syn[TB_PORTS] = {&frames[2], &frames[3]};
    uint64_t base[TB_PORTS];
    int64_t raised[TB_PORTS];
    unsigned wire[TB_PORTS];
    int64_t fill_at;
    int64_t syn_at;

    /* Empty both meters and stop their drain */
    for (int output = 0; output < TB_PORTS; output++) {
        tb_write_both(ARD_REG_LINK_RATE(output), METER_DRAIN_RATE);
    }
    tb_wait(METER_EMPTY_CYCLES);
    for (int output = 0; output < TB_PORTS; output++) {
        wire[output] = fill[output]->len + TB_LINK_TLAST_BYTES;
        tb_write_both(ARD_REG_LINK_RATE(output), 0);
        tb_write_both(ARD_REG_LINK_SLACK(output), wire[output]);
        base[output] = tb_generated_before(output, tb_now() + 1);
    }

    /* Send the fillers */
    fill_at = later(later(tb_port_next_start(0), tb_port_next_start(1)),
                    tb_now() + 8);
    for (int output = 0; output < TB_PORTS; output++) {
        check_capture(fill[output], METER_SLOT);
        check_capture(syn[output], PROXY_SLOT);
        account(tb_send_at(output, fill[output]->data, fill[output]->len, 0,
                           fill_at),
                METER_SLOT);
    }

    /* Send the SYNs so that each cookie joins its queue after the longest
     * filler has left and the meter has counted its last beat */
    syn_at = later(later(tb_port_next_start(0), tb_port_next_start(1)),
                   fill_at + FILLER_BEATS_MAX + COOKIE_JOIN_LEAD + 1);
    for (int output = 0; output < TB_PORTS; output++) {
        account(tb_send_at(1 - output, syn[output]->data, syn[output]->len,
                           0, syn_at),
                PROXY_SLOT);
    }
    tb_wait_until(syn_at + TB_LATENCY + METER_HOLD);

    /* Hold while the meter equals the slack */
    for (int output = 0; output < TB_PORTS; output++) {
        int64_t early = cookie_start(output, base[output], syn_at, tb_now());

        if (early >= 0) {
            tb_fail("size %u: cookie on m_axis%d started at cycle %lld with "
                    "the meter at the slack of %u bytes",
                    size, output, (long long)early, wire[output]);
        }
    }

    /* Release by one byte of slack */
    for (int output = 0; output < TB_PORTS; output++) {
        tb_write_both(ARD_REG_LINK_SLACK(output), wire[output] + 1);
        raised[output] = tb_last_accept();
    }
    tb_wait_until(later(raised[0], raised[1]) + METER_WRITE_DELAY + 1 +
                  METER_WAIT_BOUND + METER_AFTER_BOUND);
    for (int output = 0; output < TB_PORTS; output++) {
        int64_t bound =
            raised[output] + METER_WRITE_DELAY + 1 + METER_WAIT_BOUND;
        int64_t start = cookie_start(output, base[output], syn_at, tb_now());

        if (start < 0 || start > bound) {
            tb_fail("size %u: cookie on m_axis%d not out by cycle %lld with "
                    "the meter at %u bytes and the slack at %u",
                    size, output, (long long)bound, wire[output],
                    wire[output] + 1);
        } else if (start <= raised[output]) {
            tb_fail("size %u: cookie on m_axis%d started at cycle %lld, "
                    "before the slack rose at %lld",
                    size, output, (long long)start,
                    (long long)raised[output]);
        }
    }
}

static void run_meter(const tb_frame *frames, unsigned count)
{
    if (count != METER_FRAMES * SIZES) {
        tb_fail("meter capture: %u frames, expected %u", count,
                METER_FRAMES * SIZES);
        return;
    }
    tb_info("link meter rounds of last-beat sizes 1 to %u on both outputs",
            SIZES);

    /* Take each write response at once, because the testbench's meter
     * check takes a new slack at the response and the design may take it
     * from the write's accept on */
    tb_bus_plain(1);
    for (unsigned size = 1; size <= SIZES; size++) {
        const tb_frame *round = &frames[METER_FRAMES * (size - 1)];

        for (int output = 0; output < TB_PORTS; output++) {
            if (tb_frame_port(&round[output]) != output ||
                last_beat(round[output].len) != size ||
                tb_frame_port(&round[2 + output]) != 1 - output) {
                tb_fail("meter capture: filler %u of size %u does not fit",
                        output, size);
                return;
            }
        }
        meter_round(round, size);
    }
    tb_bus_plain(0);
    tb_info("meter rounds done");
}

/* Check verdicts, lengths and log records */
static void check_packets(void)
{
    unsigned logged[TB_PORTS][SIZES + 1];
    unsigned checked = 0;

    memset(logged, 0, sizeof logged);
    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            unsigned slot = pkt->tag - 1;
            char what[64];

            if (pkt->tag == 0 || slot >= SLOTS) {
                tb_fail("port %d packet %u: no rule of the test", port,
                        pkt->index);
                continue;
            }
            snprintf(what, sizeof what, "port %d packet %u rule", port,
                     pkt->index);
            tb_expect_u32(what, pkt->result.rule, slot_rule(slot));
            snprintf(what, sizeof what, "port %d packet %u forwarded", port,
                     pkt->index);
            tb_expect_u32(what, pkt->result.fwd, slot_forwards(slot));
            snprintf(what, sizeof what, "port %d packet %u model length",
                     port, pkt->index);
            tb_expect_u32(what, pkt->result.len, pkt->len);
            if (!pkt->result.fwd) {
                if (pkt->logged) {
                    logged[port][last_beat(pkt->len)]++;
                } else {
                    tb_fail("port %d packet %u of %u bytes: no log record",
                            port, pkt->index, pkt->len);
                }
            }
            checked++;
        }
    }

    /* Every size must have reached the log's length field */
    for (unsigned size = 1; size <= SIZES; size++) {
        if (logged[0][size] + logged[1][size] == 0) {
            tb_fail("no log record of a frame with a last beat of %u bytes",
                    size);
        }
    }
    tb_info("%u packets checked against the test's rules and lengths",
            checked);
}

/* Compare the rule counters */
static void check_counters(void)
{
    uint64_t total = 0;

    for (unsigned slot = 0; slot < SLOTS; slot++) {
        uint64_t packets[2] = {0, 0};
        uint64_t bytes[2] = {0, 0};
        int status[2];

        status[0] =
            ard_cnt_read(tb_rtl(), slot_rule(slot), &packets[0], &bytes[0]);
        status[1] = ard_cnt_read(tb_mdl_now(), slot_rule(slot), &packets[1],
                                 &bytes[1]);
        for (unsigned side = 0; side < 2; side++) {
            if (status[side] != 0 || packets[side] != sent_packets[slot] ||
                bytes[side] != sent_bytes[slot]) {
                tb_fail("rule %u (dport %u): %s counted %llu packets and "
                        "%llu bytes (status %d), sent %llu and %llu",
                        slot_rule(slot), slot_dport[slot],
                        side ? "model" : "design",
                        (unsigned long long)packets[side],
                        (unsigned long long)bytes[side], status[side],
                        (unsigned long long)sent_packets[slot],
                        (unsigned long long)sent_bytes[slot]);
            }
        }
        total += sent_bytes[slot];
    }
    tb_info("counters of %u rules compared, %llu bytes in all", SLOTS,
            (unsigned long long)total);
}

TB_TEST(byte_count)
{
    tb_frame *port_frames;
    tb_frame *shared_frames;
    tb_frame *meter_frames;
    tb_frame *by_port[TB_PORTS];
    unsigned port_count;
    unsigned shared_count;
    unsigned meter_count;
    unsigned count[TB_PORTS] = {0, 0};
    tb_totals totals;

    tb_set_budget(BUDGET);
    plan_rules();
    port_count = tb_pcap_load("byte_count_port.pcap", &port_frames);
    shared_count = tb_pcap_load("byte_count_shared.pcap", &shared_frames);
    meter_count = tb_pcap_load("byte_count_meter.pcap", &meter_frames);

    /* Split the port capture and sort each port's frames by size */
    for (int port = 0; port < TB_PORTS; port++) {
        by_port[port] = calloc(port_count, sizeof *by_port[port]);
    }
    for (unsigned size = 1; size <= SIZES; size++) {
        for (unsigned i = 0; i < port_count; i++) {
            const tb_frame *frame = &port_frames[i];
            int port = tb_frame_port(frame);

            if (last_beat(frame->len) == size) {
                check_capture(frame, PORT_SLOT(port, size));
                by_port[port][count[port]++] = *frame;
            }
        }
    }
    tb_info("%u frames on port 0 and %u on port 1, every last-beat size",
            count[0], count[1]);

    tb_wait_init_done();
    load_overlay();
    apply_key();

    /* Send traffic to the class rules */
    send_grouped(by_port, count);
    send_shuffled(by_port, count);
    send_big(by_port, count);
    send_shared(shared_frames, shared_count);
    tb_drain();

    /* Test the link meter with every last-beat size */
    run_meter(meter_frames, meter_count);
    tb_drain();
    tb_gen_finish(COOKIE_WAIT_LIMIT);

    /* Compare every packet, counter and statistic */
    check_packets();
    check_counters();
    tb_check_stats();
    tb_get_totals(&totals);
    if (totals.log_missing != 0) {
        tb_fail("%llu log records discarded, so their lengths went unchecked",
                (unsigned long long)totals.log_missing);
    }

    free(by_port[0]);
    free(by_port[1]);
    tb_frames_free(port_frames, port_count);
    tb_frames_free(shared_frames, shared_count);
    tb_frames_free(meter_frames, meter_count);
}
