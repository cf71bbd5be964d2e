/* Frames of 64 KiB and of just over 16 MiB */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tb_check.h"

#define MAX_RULES 4
#define RULES 2
#define RULE_ALLOW 0
#define RULE_DENY 1
#define LONG_BASE (1u << 24)
#define ORDINARY 30
#define MIN_SPACING 3
#define MAX_SPACING 24
#define LOG_PAUSE 100
#define MID_FRAME 100000

/* Each round sends a long frame on one port and, a little later, one on
 * the other port, one to each rule. Every length leaves a partial last
 * beat. */
static const struct {
    int first;
    unsigned first_rule;
    unsigned length[TB_PORTS];
} rounds[] = {
    {0, RULE_ALLOW, {LONG_BASE + 37, LONG_BASE + 5}},
    {1, RULE_ALLOW, {LONG_BASE + 63, LONG_BASE + 1}},
};

/* Frames around the log record's saturation at 65,535 */
static const struct {
    unsigned rule;
    unsigned length;
} near_limit[] = {
    {RULE_DENY, 65534},  {RULE_DENY, 65535},  {RULE_DENY, 65536},
    {RULE_ALLOW, 65535}, {RULE_ALLOW, 65536},
};

#define NEAR_LIMIT (sizeof near_limit / sizeof near_limit[0])

static const unsigned rule_ids[RULES] = {RULE_ALLOW, RULE_DENY};

static const tb_frame *ordinary;
static unsigned ordinary_count;
static unsigned cursor[TB_PORTS];
static int64_t next_free[TB_PORTS];

/* Queue a frame a few idle cycles after the port's previous beat. Frame
 * starts stay at least four cycles apart, so no key finds its FIFO full. */
static tb_pkt *send_spaced(int port, const uint8_t *data, unsigned len,
                           const unsigned *gaps)
{
    int64_t first = next_free[port];
    tb_pkt *pkt;

    if (first < tb_now() + 1) {
        first = tb_now() + 1;
    }
    pkt = tb_send_unpaced(port, data, len, gaps, first);
    if (pkt != NULL) {
        next_free[port] = pkt->cycle[pkt->beats - 1] + 1 +
                          tb_rand_range(MIN_SPACING, MAX_SPACING);
    }
    return pkt;
}

/* Queue the next frames of the capture that enter the given port */
static void send_ordinary(int port, unsigned count)
{
    while (count > 0) {
        const tb_frame *frame = &ordinary[cursor[port]++ % ordinary_count];

        if (tb_frame_port(frame) == port) {
            send_spaced(port, frame->data, frame->len, NULL);
            count--;
        }
    }
}

/* Pad a head frame to len bytes. Each filler word holds its own word
 * number, so a lost, repeated or swapped beat shows in the output. */
static uint8_t *long_frame(const tb_frame *head, unsigned len, uint32_t salt)
{
    uint8_t *data = malloc(len);

    for (unsigned at = 0; at < len; at += 4) {
        uint32_t word = (at / 4) ^ salt;

        for (unsigned i = 0; i < 4 && at + i < len; i++) {
            data[at + i] = (uint8_t)(word >> (8 * i));
        }
    }
    memcpy(data, head->data, head->len);
    return data;
}

/* Queue a long frame with idle cycles before a few of its beats, the
 * last one included */
static tb_pkt *send_long(const tb_frame *heads, int port, unsigned rule,
                         unsigned len)
{
    unsigned beats = ard_beat_count(len);
    unsigned *gaps = calloc(beats, sizeof *gaps);
    uint8_t *data = long_frame(&heads[2 * port + rule], len,
                               0x5a000000u ^ len);
    tb_pkt *pkt;

    gaps[1] = 2;
    gaps[beats / 2] = 7;
    gaps[LONG_BASE / ARD_BEAT_BYTES - 1] = 3;
    gaps[beats - 1] = 20;
    next_free[port] += LOG_PAUSE;
    pkt = send_spaced(port, data, len, gaps);
    free(data);
    free(gaps);
    if (pkt != NULL) {
        tb_info("port %d: %u-byte frame to rule %u, %u beats from cycle "
                "%lld to %lld",
                port, len, rule, pkt->beats, (long long)pkt->cycle[0],
                (long long)pkt->cycle[pkt->beats - 1]);
    }
    return pkt;
}

/* Check the frame's rule and verdict, and a dropped frame's record */
static void check_outcome(const tb_pkt *pkt, unsigned rule)
{
    char what[64];

    if (pkt == NULL) {
        return;
    }
    snprintf(what, sizeof what, "port %d %u-byte frame rule", pkt->port,
             pkt->len);
    tb_expect_u32(what, pkt->result.rule, rule);
    snprintf(what, sizeof what, "port %d %u-byte frame forwarded", pkt->port,
             pkt->len);
    tb_expect_u32(what, (uint32_t)pkt->result.fwd, rule == RULE_ALLOW);
    if (!pkt->result.fwd && !pkt->logged) {
        tb_fail("port %d: no log record of the %u-byte frame", pkt->port,
                pkt->len);
    }
}

/* Compare the model's counters with the lengths sent */
static void check_model_sums(void)
{
    uint64_t packets[RULES] = {0};
    uint64_t bytes[RULES] = {0};

    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            if (pkt->result.rule < RULES) {
                packets[pkt->result.rule]++;
                bytes[pkt->result.rule] += pkt->len;
            }
        }
    }
    for (unsigned rule = 0; rule < RULES; rule++) {
        uint64_t model_packets = 0;
        uint64_t model_bytes = 0;

        ard_cnt_read(tb_mdl_now(), rule, &model_packets, &model_bytes);
        tb_info("rule %u: %llu packets and %llu bytes sent, model counted "
                "%llu and %llu",
                rule, (unsigned long long)packets[rule],
                (unsigned long long)bytes[rule],
                (unsigned long long)model_packets,
                (unsigned long long)model_bytes);
        if (model_packets != packets[rule] || model_bytes != bytes[rule]) {
            tb_fail("rule %u: the model's counters differ from the frames "
                    "sent",
                    rule);
        }
    }
}

TB_TEST(bigframe)
{
    ard_rule rules[MAX_RULES];
    unsigned rule_count;
    tb_frame *frames;
    tb_frame *heads;
    unsigned head_count;
    tb_pkt *near_pkt[TB_PORTS][NEAR_LIMIT];

    tb_set_budget(1500000);
    rule_count = tb_read_rules("bigframe.rules", rules, MAX_RULES);
    ordinary_count = tb_pcap_load("bigframe.pcap", &frames);
    head_count = tb_pcap_load("bigframe_heads.pcap", &heads);
    ordinary = frames;
    if (ordinary_count == 0 || head_count != 2 * TB_PORTS) {
        tb_fail("bigframe captures: %u frames and %u heads", ordinary_count,
                head_count);
        return;
    }
    memset(cursor, 0, sizeof cursor);
    memset(next_free, 0, sizeof next_free);
    tb_wait_init_done();
    tb_load_policy(rules, rule_count, 0);

    /* Send long frames on both ports, amid ordinary frames */
    for (unsigned r = 0; r < sizeof rounds / sizeof rounds[0]; r++) {
        int first = rounds[r].first;
        int second = 1 - first;
        unsigned first_rule = rounds[r].first_rule;
        tb_pkt *first_pkt;
        tb_pkt *second_pkt;
        int64_t both_in;

        tb_info("round %u: long frames on port %d, then on port %d", r,
                first, second);
        send_ordinary(first, ORDINARY);
        send_ordinary(second, ORDINARY);
        first_pkt = send_long(heads, first, first_rule,
                              rounds[r].length[first]);
        send_ordinary(second, ORDINARY);
        second_pkt = send_long(heads, second, RULES - 1 - first_rule,
                               rounds[r].length[second]);
        if (first_pkt == NULL || second_pkt == NULL) {
            break;
        }

        /* Compare counters while neither long frame may count yet */
        both_in = second_pkt->cycle[0] > first_pkt->cycle[0]
                      ? second_pkt->cycle[0]
                      : first_pkt->cycle[0];
        tb_wait_until(both_in + MID_FRAME);
        tb_info("round %u: counters while both long frames pass", r);
        tb_check_counters(rule_ids, RULES);

        send_ordinary(first, ORDINARY);
        send_ordinary(second, ORDINARY);
        tb_drain();
        tb_check_counters(rule_ids, RULES);
        check_outcome(first_pkt, first_rule);
        check_outcome(second_pkt, RULES - 1 - first_rule);
    }

    /* Send lengths at the log record's limit on both ports */
    tb_info("frames of 65,534 to 65,536 bytes");
    for (int port = 0; port < TB_PORTS; port++) {
        for (unsigned i = 0; i < NEAR_LIMIT; i++) {
            unsigned len = near_limit[i].length;
            uint8_t *data = long_frame(&heads[2 * port + near_limit[i].rule],
                                       len, 0xa5000000u ^ len);

            send_ordinary(port, 2);
            next_free[port] += LOG_PAUSE;
            near_pkt[port][i] = send_spaced(port, data, len, NULL);
            free(data);
        }
        send_ordinary(port, ORDINARY);
    }
    tb_drain();
    for (int port = 0; port < TB_PORTS; port++) {
        for (unsigned i = 0; i < NEAR_LIMIT; i++) {
            check_outcome(near_pkt[port][i], near_limit[i].rule);
        }
    }

    tb_check_counters(rule_ids, RULES);
    check_model_sums();
    tb_check_stats();
    tb_frames_free(frames, ordinary_count);
    tb_frames_free(heads, head_count);
}
