/* Both ports at line rate: 64-byte frames, IMIX and random sizes */

#include "tb_check.h"

#define MAX_RULES 8
#define QUEUE_AHEAD 1500

typedef struct capture {
    const char *name;
    unsigned log_backpressure;
    int gaps;
} capture;

static const capture captures[] = {
    {"rate64.pcap", 0, 0},
    {"imix.pcap", 30, 0},
    {"random_sizes.pcap", 60, 1},
};

/* Frames of each port back to back at line rate. With gaps, a frame now
 * and then gets idle cycles between its beats. */
static void send_line_rate(const tb_frame *frames, unsigned count, int gaps)
{
    unsigned next[TB_PORTS] = {0, 0};
    unsigned idle[ARD_MAX_FRAME / ARD_BEAT_BYTES];

    for (;;) {
        int busy = 0;

        for (int port = 0; port < TB_PORTS; port++) {
            while (next[port] < count &&
                   tb_port_next_start(port) - tb_now() < QUEUE_AHEAD) {
                const tb_frame *frame = &frames[next[port]++];
                unsigned beats = ard_beat_count(frame->len);

                if (tb_frame_port(frame) != port) {
                    continue;
                }
                for (unsigned k = 0; k < beats; k++) {
                    idle[k] = (gaps && k > 0 && tb_rand_range(0, 9) == 0)
                                  ? tb_rand_range(1, 3)
                                  : 0;
                }
                tb_send(port, frame->data, frame->len, 0, idle);
            }
            busy |= next[port] < count;
        }
        if (!busy) {
            return;
        }
        tb_wait(QUEUE_AHEAD / 2);
    }
}

TB_TEST(rate)
{
    ard_rule rules[MAX_RULES];
    unsigned count;

    tb_set_budget(1500000);
    count = tb_read_rules("rate.rules", rules, MAX_RULES);
    tb_wait_init_done();
    tb_load_policy(rules, count, 0);

    for (unsigned c = 0; c < sizeof captures / sizeof captures[0]; c++) {
        tb_frame *frames;
        unsigned frame_count = tb_pcap_load(captures[c].name, &frames);
        int64_t start = tb_now();
        tb_totals before;
        tb_totals after;

        tb_get_totals(&before);
        tb_set_log_backpressure(captures[c].log_backpressure);
        tb_info("%s at line rate on both ports, log ready low %u%% of the "
                "time",
                captures[c].name, captures[c].log_backpressure);
        send_line_rate(frames, frame_count, captures[c].gaps);
        tb_drain();
        tb_get_totals(&after);
        tb_info("%s: %llu packets in %lld cycles", captures[c].name,
                (unsigned long long)(after.sent[0] + after.sent[1] -
                                     before.sent[0] - before.sent[1]),
                (long long)(tb_now() - start));
        tb_frames_free(frames, frame_count);
    }

    /* No packet may have found its key FIFO full */
    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            if (pkt->result.reason == ARD_RSN_OVERRUN) {
                tb_fail("port %d packet %u overran its key FIFO", port,
                        pkt->index);
            }
        }
    }
    tb_set_log_backpressure(0);
    tb_check_stats();
}
