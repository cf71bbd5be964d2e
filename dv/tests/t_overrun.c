/* Both key FIFOs overrun by back-to-back minimum-size frames */

#include "tb_check.h"

#define MAX_RULES 4
#define BURST 48
#define AFTER 32

/* Overruns of one port's burst by the key and slot rule of the
 * specification, the frames entering in consecutive cycles from first */
static unsigned spec_overruns(int port, int64_t first, unsigned count,
                              int *overrun)
{
    int64_t slot[BURST];
    unsigned taken = 0;
    unsigned dropped = 0;
    int64_t last_slot = -1;

    for (unsigned i = 0; i < count; i++) {
        int64_t key = first + i + ARD_D;
        unsigned waiting = 0;

        for (unsigned k = 0; k < taken; k++) {
            waiting += slot[k] > key;
        }
        overrun[i] = waiting >= ARD_KEY_FIFO_DEPTH;
        if (overrun[i]) {
            dropped++;
            continue;
        }
        int64_t s = key + 1 > last_slot + 1 ? key + 1 : last_slot + 1;

        while (s % 3 != port) {
            s++;
        }
        slot[taken++] = s;
        last_slot = s;
    }
    return dropped;
}

/* Frames of one port from a capture, in order */
static unsigned port_frames(const tb_frame *frames, unsigned count, int port,
                            const tb_frame **out, unsigned max)
{
    unsigned found = 0;

    for (unsigned i = 0; i < count && found < max; i++) {
        if (tb_frame_port(&frames[i]) == port) {
            out[found++] = &frames[i];
        }
    }
    return found;
}

TB_TEST(overrun)
{
    ard_rule rules[MAX_RULES];
    const tb_frame *own[TB_PORTS][BURST + AFTER];
    tb_frame *frames;
    unsigned count;
    unsigned rule_count;
    int64_t first;
    int expected[TB_PORTS][BURST];

    tb_set_budget(200000);
    rule_count = tb_read_rules("overrun.rules", rules, MAX_RULES);
    count = tb_pcap_load("overrun.pcap", &frames);
    for (int port = 0; port < TB_PORTS; port++) {
        if (port_frames(frames, count, port, own[port], BURST + AFTER) !=
            BURST + AFTER) {
            tb_fail("overrun.pcap holds too few frames of port %d", port);
            return;
        }
    }
    tb_wait_init_done();
    tb_load_policy(rules, rule_count, 0);
    tb_write_both(ARD_REG_IRQ_ENABLE, ARD_IRQ_KEY_OVERRUN);

    /* Start both bursts in one cycle, one frame per cycle and port */
    first = tb_port_next_start(0);
    if (tb_port_next_start(1) > first) {
        first = tb_port_next_start(1);
    }
    first += 32;
    tb_info("%u frames back to back on each port from cycle %lld", BURST,
            (long long)first);
    for (int port = 0; port < TB_PORTS; port++) {
        tb_send_at(port, own[port][0]->data, own[port][0]->len, 0, first);
        for (unsigned i = 1; i < BURST; i++) {
            tb_send_burst(port, own[port][i]->data, own[port][i]->len);
        }
    }
    tb_drain();

    /* Every packet's reason against the slot rule */
    for (int port = 0; port < TB_PORTS; port++) {
        unsigned want = spec_overruns(port, first, BURST, expected[port]);
        unsigned seen = 0;
        unsigned index = 0;
        uint32_t stat = 0;

        for (const tb_pkt *pkt = tb_port_packets(port);
             pkt != NULL && index < BURST; pkt = pkt->next, index++) {
            int overrun = pkt->result.reason == ARD_RSN_OVERRUN;

            seen += overrun;
            if (overrun != expected[port][index]) {
                tb_fail("port %d packet %u: reason %s, the slot rule says %s",
                        port, pkt->index, tb_reason_name(pkt->result.reason),
                        expected[port][index] ? "OVERRUN" : "classified");
            }
            if (overrun && pkt->result.rule != ARD_RULE_NONE) {
                tb_fail("port %d packet %u: overrun with rule %u", port,
                        pkt->index, pkt->result.rule);
            }
        }
        tb_info("port %d: %u of %u keys overran", port, seen, BURST);
        if (want == 0) {
            tb_fail("port %d: the burst is too short to fill the FIFO", port);
        }
        tb_expect_u32("overruns by the slot rule", seen, want);
        tb_reg_read(ARD_REG_STAT(ARD_STAT_OVERRUN0 + port), &stat);
        tb_expect_u32("STAT OVERRUN", stat, want);
    }

    /* Check the interrupts but LOG_OVERFLOW. The model cannot know which
     * log records the burst discards, and the statistics check compares
     * LOG_DROP with the records that never came. */
    tb_check_reg("IRQ_STATUS", ARD_REG_IRQ_STATUS, ~ARD_IRQ_LOG_OVERFLOW);
    if (!tb_irq()) {
        tb_fail("irq low after overruns with KEY_OVERRUN enabled");
    }

    /* Line rate again: no further overrun */
    tb_write_both(ARD_REG_IRQ_STATUS, ARD_IRQ_MASK);
    tb_info("%u frames per port at line rate", AFTER);
    for (unsigned i = BURST; i < BURST + AFTER; i++) {
        for (int port = 0; port < TB_PORTS; port++) {
            tb_send(port, own[port][i]->data, own[port][i]->len, 0, NULL);
        }
    }
    tb_drain();
    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            if (pkt->index >= BURST &&
                pkt->result.reason == ARD_RSN_OVERRUN) {
                tb_fail("port %d packet %u overran at line rate", port,
                        pkt->index);
            }
        }
    }
    tb_check_reg("IRQ_STATUS", ARD_REG_IRQ_STATUS, ~ARD_IRQ_LOG_OVERFLOW);

    tb_check_stats();
    tb_frames_free(frames, count);
}
