/* Packet traffic, output checks and log records */

#ifndef TB_TRAFFIC_H
#define TB_TRAFFIC_H

#include <stdint.h>

#include "ard_model.h"
#include "tb_env.h"

#define TB_PORTS 2
#define TB_LATENCY ARD_L

/* Longest frame sent. A queued frame is held whole, with its beat
 * schedule, until the next reset. */
#define TB_MAX_FRAME (32u << 20)

/* Link pacing of 100GbE at 450 MHz. The ports carry frames without the
 * frame check sequence, so a frame of B bytes holds the link for B + 24
 * byte times (preamble, FCS and gap), and one cycle carries 250/9 */
#define TB_LINK_UNITS_PER_CYCLE 250u
#define TB_LINK_UNITS_PER_BYTE 9u
#define TB_LINK_OVERHEAD 24u
#define TB_CLOCK_MHZ 450.0

/* Verdict choice for packets whose policy the test cannot pin to a cycle.
 * The hook gets the packet, its observed forward bit and the model's
 * result, and may change the verdict fields (fwd, reason, rule, state) of
 * the result to the outcome it accepts. Where two drops stay possible it
 * sets the packet's alternative, which the log check accepts as well. */
typedef struct tb_pkt tb_pkt;
typedef void (*tb_verdict_hook)(tb_pkt *pkt, int observed_fwd,
                                ard_pkt_result *result);

struct tb_pkt {
    int port;
    unsigned index;
    unsigned pseq;
    uint8_t *data;
    uint8_t *expect;          /* output bytes when they differ, or NULL */
    unsigned len;
    int mac_error;
    unsigned beats;
    int64_t *cycle;
    unsigned *idle;
    uint32_t tag;
    uint64_t slot;

    /* Progress */
    unsigned driven;
    unsigned checked;
    int resolved;
    int observed_fwd;
    ard_pkt_result result;
    int has_alternative;
    ard_pkt_result alternative;
    int log_expected;
    int logged;

    tb_pkt *next;
};

/* A frame read from a generated pcap file */
typedef struct tb_frame {
    uint8_t *data;
    unsigned len;
} tb_frame;

/* Read every frame of a generated capture and give the count. An error
 * fails the test. */
unsigned tb_pcap_load(const char *name, tb_frame **frames);
void tb_frames_free(tb_frame *frames, unsigned count);

/* Queue a frame on a port at line rate after the port's previous frame.
 * The link keeps the fraction of a cycle that each frame leaves, so
 * 60-byte frames sent back to back start 3 or 4 cycles apart as on a
 * real link.
 * gaps, if not NULL, holds idle cycles before each beat (gaps[0] delays
 * the first beat beyond line rate). */
tb_pkt *tb_send(int port, const uint8_t *data, unsigned len, int mac_error,
                const unsigned *gaps);

/* Queue a frame whose first beat must be accepted at first_cycle. The test
 * fails when line rate or the port's previous frame forbids it. */
tb_pkt *tb_send_at(int port, const uint8_t *data, unsigned len,
                   int mac_error, int64_t first_cycle);

/* Queue a frame whose first beat must be accepted at first_cycle, above
 * line rate if need be, one beat per cycle at most. gaps, if not NULL,
 * holds idle cycles before each beat, with gaps[0] zero. Later frames sent
 * at line rate wait until the link has carried it. */
tb_pkt *tb_send_unpaced(int port, const uint8_t *data, unsigned len,
                        const unsigned *gaps, int64_t first_cycle);

/* Queue a frame whose first beat follows the port's previous beat at once,
 * faster than the link allows, to fill the key FIFO */
tb_pkt *tb_send_burst(int port, const uint8_t *data, unsigned len);

/* Earliest cycle at which the next frame of a port can start */
int64_t tb_port_next_start(int port);

/* Wait until every queued packet has left or been dropped, and every
 * expected log record had time to arrive */
void tb_drain(void);

/* Packets of a port since reset, oldest first */
tb_pkt *tb_port_packets(int port);

/* Verdict hook for the packets resolved from now on, NULL for none */
void tb_set_verdict_hook(tb_verdict_hook hook);

/* Percentage of cycles with m_axis_log_tready low */
void tb_set_log_backpressure(unsigned percent);

/* First beats of the packets of a port with index first to end - 1 */
typedef struct tb_rate {
    uint64_t packets;
    int64_t first_cycle;
    int64_t last_cycle;
    double mpps;
    double link_percent;
} tb_rate;

/* Rate of those first beats in Mpps and the share of the link that the
 * packets before the last one hold over the same span */
void tb_port_rate(int port, uint64_t first, uint64_t end, tb_rate *rate);

/* First cycle since reset with tvalid high on an output, or -1 */
int64_t tb_first_valid(int port);

/* Beats of a forwarded frame that have left an output while its last
 * beat has not, or 0 when no such frame is open */
unsigned tb_output_open(int port);

/* Generated frames of an output that started before a cycle */
uint64_t tb_generated_before(int output, int64_t cycle);

/* Totals since reset */
typedef struct tb_totals {
    uint64_t sent[TB_PORTS];
    uint64_t forwarded[TB_PORTS];
    uint64_t dropped[TB_PORTS];
    uint64_t log_records;
    uint64_t log_missing;
} tb_totals;

void tb_get_totals(tb_totals *totals);

/* Count the expected log records that never came (after tb_drain) */
void tb_traffic_settle(void);

#endif
