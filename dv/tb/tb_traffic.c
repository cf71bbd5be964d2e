/* Packet traffic, output checks and log records */

#define _GNU_SOURCE

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "tb_gen.h"
#include "tb_ref.h"
#include "tb_traffic.h"

#define TB_LOG_BEATS_MAX 3
#define TB_LOG_SETTLE 256

typedef struct tb_port {
    tb_pkt *head;
    tb_pkt *tail;
    tb_pkt *drive;
    tb_pkt *check;
    tb_pkt *log_next;
    unsigned count;
    int64_t last_cycle;
    uint64_t link_units;
} tb_port;

/* Start cycles of the generated frames of an output */
typedef struct tb_gen_starts {
    int64_t *cycle;
    uint64_t count;
    uint64_t capacity;
    int open;
} tb_gen_starts;

static tb_port ports[TB_PORTS];
static tb_gen_starts gen_starts[TB_PORTS];
static tb_totals totals;
static tb_verdict_hook verdict_hook;
static unsigned log_backpressure;
static int log_enabled = 1;
static int64_t last_log_due = -1;
static int64_t last_log_beat = -1;
static int64_t first_valid[TB_PORTS] = {-1, -1};

/* Log record being received */
static uint8_t log_beat[TB_LOG_BEATS_MAX][ARD_BEAT_BYTES];
static uint64_t log_keep[TB_LOG_BEATS_MAX];
static unsigned log_beats;

static void tb_port_free(tb_port *port)
{
    tb_pkt *pkt = port->head;

    while (pkt != NULL) {
        tb_pkt *next = pkt->next;

        free(pkt->data);
        free(pkt->expect);
        free(pkt->cycle);
        free(pkt->idle);
        free(pkt);
        pkt = next;
    }
    memset(port, 0, sizeof *port);
}

static void tb_gen_starts_free(tb_gen_starts *starts)
{
    free(starts->cycle);
    memset(starts, 0, sizeof *starts);
}

void tb_traffic_init(void)
{
    tb_ref_init();
    tb_gen_reset();
    memset(ports, 0, sizeof ports);
    memset(&totals, 0, sizeof totals);
    first_valid[0] = -1;
    first_valid[1] = -1;
}

void tb_traffic_reset(void)
{
    /* Frames cut off by the reset are never sent */
    tb_gen_model_check(0);
    for (int p = 0; p < TB_PORTS; p++) {
        tb_port_free(&ports[p]);
        tb_gen_starts_free(&gen_starts[p]);
    }
    memset(&totals, 0, sizeof totals);
    log_beats = 0;
    log_enabled = 1;
    last_log_due = -1;
    last_log_beat = -1;
    first_valid[0] = -1;
    first_valid[1] = -1;
    tb_gen_reset();
    tb_ref_reset();
}

void tb_traffic_log_enable(int enable)
{
    log_enabled = enable;
}

void tb_set_verdict_hook(tb_verdict_hook hook)
{
    verdict_hook = hook;
}

void tb_set_log_backpressure(unsigned percent)
{
    log_backpressure = percent;
}

tb_pkt *tb_port_packets(int port)
{
    return ports[port].head;
}

void tb_port_rate(int port, uint64_t first, uint64_t end, tb_rate *rate)
{
    uint64_t link_units = 0;
    uint64_t last_units = 0;
    int64_t span;

    memset(rate, 0, sizeof *rate);
    for (const tb_pkt *pkt = ports[port].head; pkt != NULL; pkt = pkt->next) {
        if (pkt->index < first || pkt->index >= end) {
            continue;
        }
        if (rate->packets == 0) {
            rate->first_cycle = pkt->cycle[0];
        }
        rate->last_cycle = pkt->cycle[0];
        rate->packets++;
        last_units =
            (uint64_t)(pkt->len + TB_LINK_OVERHEAD) * TB_LINK_UNITS_PER_BYTE;
        link_units += last_units;
    }
    link_units -= last_units;
    span = rate->last_cycle - rate->first_cycle;
    if (rate->packets < 2 || span <= 0) {
        return;
    }
    rate->mpps = (double)(rate->packets - 1) * TB_CLOCK_MHZ / (double)span;
    rate->link_percent = 100.0 * (double)link_units /
                         ((double)span * TB_LINK_UNITS_PER_CYCLE);
}

int64_t tb_first_valid(int port)
{
    return first_valid[port];
}

unsigned tb_output_open(int port)
{
    const tb_pkt *pkt = ports[port].check;

    if (pkt == NULL || !pkt->result.fwd || pkt->checked == 0 ||
        pkt->checked == pkt->beats) {
        return 0;
    }
    return pkt->checked;
}

uint64_t tb_generated_before(int output, int64_t cycle)
{
    const tb_gen_starts *starts = &gen_starts[output];
    uint64_t low = 0;
    uint64_t high = starts->count;

    while (low < high) {
        uint64_t middle = low + (high - low) / 2;

        if (starts->cycle[middle] < cycle) {
            low = middle + 1;
        } else {
            high = middle;
        }
    }
    return low;
}

static void tb_note_generated(int output, int64_t cycle, int last)
{
    tb_gen_starts *starts = &gen_starts[output];

    if (!starts->open) {
        if (starts->count == starts->capacity) {
            starts->capacity = starts->capacity ? 2 * starts->capacity : 256;
            starts->cycle = realloc(starts->cycle,
                                    starts->capacity * sizeof *starts->cycle);
        }
        starts->cycle[starts->count++] = cycle;
    }
    starts->open = !last;
}

void tb_get_totals(tb_totals *out)
{
    *out = totals;
}

/* Earliest start by line rate and by the previous beat */
static int64_t tb_link_start(const tb_port *port, int64_t earliest)
{
    uint64_t units = port->link_units + TB_LINK_UNITS_PER_CYCLE - 1;
    int64_t start = (int64_t)(units / TB_LINK_UNITS_PER_CYCLE);

    if (start < port->last_cycle + 1) {
        start = port->last_cycle + 1;
    }
    if (start < earliest) {
        start = earliest;
    }
    return start;
}

/* A packet must reach the model before the model's time passes its slot,
 * and a host call on the model moves that time to the call's end */
static int64_t tb_earliest(void)
{
    int64_t earliest = tb_now() + 1;
    int64_t model_ready = tb_ref_time() - ARD_D;

    return model_ready > earliest ? model_ready : earliest;
}

int64_t tb_port_next_start(int port)
{
    return tb_link_start(&ports[port], tb_earliest());
}

static tb_pkt *tb_queue(int port_index, const uint8_t *data, unsigned len,
                        int mac_error, const unsigned *gaps,
                        int64_t first_cycle)
{
    tb_port *port = &ports[port_index];
    tb_pkt *pkt;
    uint64_t link_from;

    if (len == 0 || len > TB_MAX_FRAME) {
        tb_fail("port %d: frame length %u not sent", port_index, len);
        return NULL;
    }
    pkt = calloc(1, sizeof *pkt);
    pkt->port = port_index;
    pkt->index = port->count++;
    pkt->pseq = pkt->index % ARD_RING_DEPTH;
    pkt->len = len;
    pkt->mac_error = mac_error;
    pkt->beats = ard_beat_count(len);
    pkt->data = malloc(pkt->beats * ARD_BEAT_BYTES);
    memset(pkt->data, 0, pkt->beats * ARD_BEAT_BYTES);
    memcpy(pkt->data, data, len);
    pkt->cycle = calloc(pkt->beats, sizeof *pkt->cycle);
    pkt->idle = calloc(pkt->beats, sizeof *pkt->idle);

    /* Schedule every beat now */
    pkt->cycle[0] = first_cycle + (gaps != NULL ? gaps[0] : 0);
    for (unsigned k = 1; k < pkt->beats; k++) {
        pkt->cycle[k] = pkt->cycle[k - 1] + 1 + (gaps != NULL ? gaps[k] : 0);
    }
    pkt->idle[0] = (unsigned)(pkt->cycle[0] - port->last_cycle - 1);
    for (unsigned k = 1; k < pkt->beats; k++) {
        pkt->idle[k] = (unsigned)(pkt->cycle[k] - pkt->cycle[k - 1] - 1);
    }

    /* The link is busy from the frame start for its length and overhead.
     * A frame whose first beat falls in the cycle in which the link comes
     * free starts where the previous frame ended, so that the fraction of
     * the cycle is kept; a later one starts at its first beat. */
    link_from = (uint64_t)pkt->cycle[0] * TB_LINK_UNITS_PER_CYCLE;
    if (link_from < port->link_units + TB_LINK_UNITS_PER_CYCLE) {
        link_from = port->link_units;
    }
    port->link_units = link_from + (uint64_t)(len + TB_LINK_OVERHEAD) *
                                       TB_LINK_UNITS_PER_BYTE;
    port->last_cycle = pkt->cycle[pkt->beats - 1];

    if (port->tail != NULL) {
        port->tail->next = pkt;
    } else {
        port->head = pkt;
    }
    port->tail = pkt;
    if (port->drive == NULL) {
        port->drive = pkt;
    }
    if (port->check == NULL) {
        port->check = pkt;
    }
    if (port->log_next == NULL) {
        port->log_next = pkt;
    }
    totals.sent[port_index]++;

    /* The model gets the packet with its whole schedule now rather than
     * at its first beat, so that a host call made on the model while the
     * packet waits in the queue finds it there */
    tb_ref_submit(pkt);
    return pkt;
}

/* Earliest cycle of a frame that ignores the link's pacing */
static int64_t tb_burst_start(int port)
{
    int64_t start = ports[port].last_cycle + 1;

    return start < tb_earliest() ? tb_earliest() : start;
}

tb_pkt *tb_send_unpaced(int port, const uint8_t *data, unsigned len,
                        const unsigned *gaps, int64_t first_cycle)
{
    int64_t start = tb_burst_start(port);

    if (first_cycle < start) {
        tb_fail("port %d: a frame cannot start at cycle %lld (earliest %lld)",
                port, (long long)first_cycle, (long long)start);
        return NULL;
    }
    if (gaps != NULL && gaps[0] != 0) {
        tb_fail("port %d: a frame due at cycle %lld has a gap before its "
                "first beat",
                port, (long long)first_cycle);
        return NULL;
    }
    return tb_queue(port, data, len, 0, gaps, first_cycle);
}

tb_pkt *tb_send(int port, const uint8_t *data, unsigned len, int mac_error,
                const unsigned *gaps)
{
    int64_t start = tb_link_start(&ports[port], tb_earliest());

    return tb_queue(port, data, len, mac_error, gaps, start);
}

tb_pkt *tb_send_at(int port, const uint8_t *data, unsigned len,
                   int mac_error, int64_t first_cycle)
{
    int64_t start = tb_link_start(&ports[port], tb_earliest());

    if (first_cycle < start) {
        tb_fail("port %d: a frame cannot start at cycle %lld (earliest %lld)",
                port, (long long)first_cycle, (long long)start);
        return NULL;
    }
    return tb_queue(port, data, len, mac_error, NULL, first_cycle);
}

tb_pkt *tb_send_burst(int port, const uint8_t *data, unsigned len)
{
    return tb_queue(port, data, len, 0, NULL, tb_burst_start(port));
}

static void tb_put_beat(const tb_pkt *pkt, const uint8_t *source,
                        unsigned k, svBitVecVal *data, svBitVecVal *keep,
                        svBit *last, svBit *user)
{
    unsigned bytes = pkt->len - k * ARD_BEAT_BYTES;
    uint64_t mask;

    if (bytes > ARD_BEAT_BYTES) {
        bytes = ARD_BEAT_BYTES;
    }
    for (unsigned w = 0; w < 16; w++) {
        const uint8_t *b = source + k * ARD_BEAT_BYTES + 4 * w;

        data[w] = (uint32_t)b[0] | (uint32_t)b[1] << 8 | (uint32_t)b[2] << 16 |
                  (uint32_t)b[3] << 24;
    }
    mask = bytes == 64 ? ~0ull : ((1ull << bytes) - 1);
    keep[0] = (uint32_t)mask;
    keep[1] = (uint32_t)(mask >> 32);
    *last = k + 1 == pkt->beats;
    *user = (k + 1 == pkt->beats) && pkt->mac_error;
}

/* Beat to drive for the given cycle */
void tb_drv_beat(int port_index, int64_t cycle, svBit *valid,
                 svBitVecVal *data, svBitVecVal *keep, svBit *last,
                 svBit *user)
{
    tb_port *port = &ports[port_index];
    tb_pkt *pkt = port->drive;

    *valid = 0;
    *last = 0;
    *user = 0;
    memset(data, 0, 64);
    memset(keep, 0, 8);
    if (pkt == NULL) {
        return;
    }
    if (pkt->cycle[pkt->driven] < cycle) {
        tb_fail("port %d: beat %u of packet %u missed its cycle %lld",
                port_index, pkt->driven, pkt->index,
                (long long)pkt->cycle[pkt->driven]);
        pkt->cycle[pkt->driven] = cycle;
    }
    if (pkt->cycle[pkt->driven] != cycle) {
        return;
    }
    *valid = 1;
    tb_put_beat(pkt, pkt->data, pkt->driven, data, keep, last, user);
    pkt->driven++;
    if (pkt->driven == pkt->beats) {
        port->drive = pkt->next;
    }
}

/* The model's rewrite of a forwarded packet, against the bytes the test
 * expects. A test that expects none takes the model's. */
static void tb_check_translation(tb_pkt *pkt)
{
    const ard_xlate *xlate = &pkt->result.xlate;
    unsigned field = xlate->off + (xlate->sel ? 8u : 4u);
    unsigned sum = xlate->off + 16u;
    uint8_t *model;
    char why[96];

    if (!pkt->result.fwd || !xlate->valid) {
        if (pkt->result.fwd && pkt->expect != NULL) {
            tb_fail("port %d packet %u: the test expects a translation, the "
                    "model forwards it unchanged",
                    pkt->port, pkt->index);
        }
        return;
    }
    if (sum + 2 > pkt->len) {
        tb_fail("port %d packet %u: the model translates at offset %u past "
                "the frame",
                pkt->port, pkt->index, xlate->off);
        return;
    }
    model = calloc(pkt->beats, ARD_BEAT_BYTES);
    memcpy(model, pkt->data, pkt->len);
    for (unsigned i = 0; i < 4; i++) {
        model[field + i] = (uint8_t)(xlate->value >> (24 - 8 * i));
    }
    model[sum] = (uint8_t)(xlate->csum >> 8);
    model[sum + 1] = (uint8_t)xlate->csum;
    if (pkt->expect == NULL) {
        if (tb_frame_checksums(model, pkt->len, why, sizeof why) != 0) {
            tb_fail("port %d packet %u: the model's translation: %s",
                    pkt->port, pkt->index, why);
        }
        pkt->expect = model;
        return;
    }
    if (memcmp(model, pkt->expect, pkt->len) != 0) {
        tb_fail("port %d packet %u: the model's translation differs from "
                "the test's",
                pkt->port, pkt->index);
    }
    free(model);
}

static void tb_resolve(tb_pkt *pkt, int observed_fwd)
{
    ard_log_record record;

    pkt->resolved = 1;
    pkt->observed_fwd = observed_fwd;
    tb_ref_result(pkt, &pkt->result);
    if (verdict_hook != NULL) {
        verdict_hook(pkt, observed_fwd, &pkt->result);
    }
    tb_check_translation(pkt);

    /* Records are rebuilt from the accepted verdict, so the model's own
     * queue is only emptied */
    while (ard_model_log_pop(tb_model_raw(), (unsigned)pkt->port,
                             &record)) {
    }
    pkt->log_expected = !pkt->result.fwd && log_enabled;
    if (pkt->log_expected) {
        last_log_due = pkt->cycle[0] + TB_LATENCY;
    }
}

static int tb_beat_equal(const tb_pkt *pkt, unsigned k,
                         const svBitVecVal *data, const svBitVecVal *keep,
                         svBit last, svBit user)
{
    svBitVecVal want_data[16];
    svBitVecVal want_keep[2];
    svBit want_last;
    svBit want_user;

    /* A translated packet leaves with the bytes the test expects */
    tb_put_beat(pkt, pkt->expect != NULL ? pkt->expect : pkt->data, k,
                want_data, want_keep, &want_last, &want_user);
    return memcmp(want_data, data, sizeof want_data) == 0 &&
           memcmp(want_keep, keep, sizeof want_keep) == 0 &&
           want_last == last && want_user == user;
}

/* Output beat sampled at the given cycle */
void tb_mon_beat(int port_index, int64_t cycle, svBit valid,
                 const svBitVecVal *data, const svBitVecVal *keep,
                 svBit last, svBit user)
{
    tb_port *port = &ports[port_index];
    tb_pkt *pkt = port->check;
    int due;

    uint8_t beat[ARD_BEAT_BYTES];
    int frame_open;

    if (valid && first_valid[port_index] < 0) {
        first_valid[port_index] = cycle;
    }
    due = pkt != NULL && pkt->driven > pkt->checked &&
          pkt->cycle[pkt->checked] + TB_LATENCY <= cycle;
    if (due && pkt->cycle[pkt->checked] + TB_LATENCY < cycle) {
        tb_fail("port %d: output check of packet %u fell behind", port_index,
                pkt->index);
    }

    /* Beats outside the delay line's belong to generated frames */
    frame_open = pkt != NULL && pkt->checked > 0 && pkt->checked < pkt->beats;
    for (unsigned i = 0; i < ARD_BEAT_BYTES; i++) {
        beat[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    }
    if (tb_gen_cycle(port_index, cycle, valid, beat,
                     (uint64_t)keep[1] << 32 | keep[0], last, user, due,
                     frame_open)) {
        tb_note_generated(port_index, cycle, last);
    }
    if (!due) {
        return;
    }

    if (pkt->checked == 0) {
        tb_resolve(pkt, valid);
    }
    if (pkt->result.fwd) {
        if (!valid) {
            tb_fail("m_axis%d: packet %u (pseq %u) beat %u missing at cycle "
                    "%lld (entered %lld, reason %u rule %u)",
                    port_index, pkt->index, pkt->pseq, pkt->checked,
                    (long long)cycle, (long long)pkt->cycle[pkt->checked],
                    pkt->result.reason, pkt->result.rule);
        } else if (!tb_beat_equal(pkt, pkt->checked, data, keep, last,
                                  user)) {
            tb_fail("m_axis%d: packet %u beat %u differs at cycle %lld",
                    port_index, pkt->index, pkt->checked, (long long)cycle);
        }
    } else if (valid) {
        tb_fail("m_axis%d: beat %u of packet %u (pseq %u) appeared at cycle "
                "%lld, expected a drop with reason %u rule %u",
                port_index, pkt->checked, pkt->index, pkt->pseq,
                (long long)cycle, pkt->result.reason, pkt->result.rule);
    }

    pkt->checked++;
    if (pkt->checked == pkt->beats) {
        if (pkt->result.fwd) {
            totals.forwarded[port_index]++;
        } else {
            totals.dropped[port_index]++;
        }
        port->check = pkt->next;
    }
}

svBit tb_log_ready(int64_t cycle)
{
    (void)cycle;
    return log_backpressure == 0 || tb_rand_range(0, 99) >= log_backpressure;
}

/* Field of a 512-bit beat held as bytes */
static uint64_t tb_field(const uint8_t *beat, unsigned lsb, unsigned width)
{
    uint64_t value = 0;

    for (unsigned i = 0; i < width; i++) {
        unsigned bit = lsb + i;

        value |= (uint64_t)(beat[bit / 8] >> (bit % 8) & 1) << i;
    }
    return value;
}

static void tb_log_meta_report(const uint8_t *seen,
                               const ard_log_record *want)
{
    const uint8_t *wanted = want->data[0];

    tb_info("  metadata seen:     time %llu port %llu rule %llu reason %llu "
            "fwd %llu state %llu length %llu pseq %llu",
            (unsigned long long)tb_field(seen, 0, 32),
            (unsigned long long)tb_field(seen, 32, 1),
            (unsigned long long)tb_field(seen, 33, 13),
            (unsigned long long)tb_field(seen, 46, 4),
            (unsigned long long)tb_field(seen, 50, 1),
            (unsigned long long)tb_field(seen, 51, 4),
            (unsigned long long)tb_field(seen, 55, 16),
            (unsigned long long)tb_field(seen, 71, 7));
    tb_info("  metadata expected: time %llu port %llu rule %llu reason %llu "
            "fwd %llu state %llu length %llu pseq %llu",
            (unsigned long long)tb_field(wanted, 0, 32),
            (unsigned long long)tb_field(wanted, 32, 1),
            (unsigned long long)tb_field(wanted, 33, 13),
            (unsigned long long)tb_field(wanted, 46, 4),
            (unsigned long long)tb_field(wanted, 50, 1),
            (unsigned long long)tb_field(wanted, 51, 4),
            (unsigned long long)tb_field(wanted, 55, 16),
            (unsigned long long)tb_field(wanted, 71, 7));
}

static int tb_log_equal(const ard_log_record *want)
{
    if (log_beats != want->beats) {
        return 0;
    }
    for (unsigned k = 0; k < want->beats; k++) {
        if (memcmp(want->data[k], log_beat[k], ARD_BEAT_BYTES) != 0 ||
            want->keep[k] != log_keep[k]) {
            return 0;
        }
    }
    return 1;
}

static void tb_log_record(int64_t cycle)
{
    const uint8_t *meta = log_beat[0];
    unsigned port_index = (unsigned)tb_field(meta, 32, 1);
    unsigned pseq = (unsigned)tb_field(meta, 71, 7);
    tb_port *port = &ports[port_index];
    tb_pkt *pkt;
    ard_log_record want;

    totals.log_records++;

    /* Records of one port come in packet order, and a record that did not
     * fit was discarded whole, so skip expected records up to this one */
    for (pkt = port->log_next; pkt != NULL; pkt = pkt->next) {
        if (pkt->resolved && pkt->log_expected && !pkt->logged &&
            pkt->pseq == pseq) {
            break;
        }
        if (!pkt->resolved) {
            pkt = NULL;
            break;
        }
    }
    if (pkt == NULL) {
        tb_fail("m_axis_log: record of port %u pseq %u at cycle %lld matches "
                "no dropped packet",
                port_index, pseq, (long long)cycle);
        return;
    }
    for (tb_pkt *skip = port->log_next; skip != pkt; skip = skip->next) {
        if (skip->log_expected && !skip->logged) {
            totals.log_missing++;
        }
    }
    pkt->logged = 1;
    port->log_next = pkt->next;

    /* Whole record against the model's layout, or the alternative */
    ard_model_log_build(&pkt->result, pkt->data, &want);
    if (!tb_log_equal(&want) && pkt->has_alternative) {
        ard_log_record other;

        ard_model_log_build(&pkt->alternative, pkt->data, &other);
        if (tb_log_equal(&other)) {
            pkt->result = pkt->alternative;
            return;
        }
    }
    if (log_beats != want.beats) {
        tb_fail("m_axis_log: port %u packet %u: record of %u beats, expected "
                "%u",
                port_index, pkt->index, log_beats, want.beats);
        return;
    }
    for (unsigned k = 0; k < want.beats; k++) {
        if (memcmp(want.data[k], log_beat[k], ARD_BEAT_BYTES) != 0 ||
            want.keep[k] != log_keep[k]) {
            tb_fail("m_axis_log: port %u packet %u (pseq %u, reason %u, "
                    "rule %u): beat %u differs",
                    port_index, pkt->index, pkt->pseq, want.reason, want.rule,
                    k);
            if (k == 0) {
                tb_log_meta_report(log_beat[0], &want);
            }
        }
    }
}

void tb_log_beat(int64_t cycle, const svBitVecVal *data,
                 const svBitVecVal *keep, svBit last)
{
    last_log_beat = cycle;
    if (log_beats < TB_LOG_BEATS_MAX) {
        for (unsigned i = 0; i < ARD_BEAT_BYTES; i++) {
            log_beat[log_beats][i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
        }
        log_keep[log_beats] = (uint64_t)keep[1] << 32 | keep[0];
    }
    log_beats++;
    if (!last) {
        if (log_beats > TB_LOG_BEATS_MAX) {
            tb_fail("m_axis_log: record longer than %d beats at cycle %lld",
                    TB_LOG_BEATS_MAX, (long long)cycle);
        }
        return;
    }
    if (log_beats <= TB_LOG_BEATS_MAX) {
        tb_log_record(cycle);
    }
    log_beats = 0;
}

static int tb_ports_idle(void)
{
    for (int p = 0; p < TB_PORTS; p++) {
        if (ports[p].drive != NULL || ports[p].check != NULL) {
            return 0;
        }
    }
    return 1;
}

void tb_drain(void)
{
    while (!tb_ports_idle()) {
        tb_wait(16);
    }

    /* Records can queue behind a slow log receiver: wait until the log
     * stream has been quiet for a while after the last drop left */
    for (;;) {
        int64_t quiet_from =
            last_log_due > last_log_beat ? last_log_due : last_log_beat;

        if (quiet_from < 0 || tb_now() >= quiet_from + TB_LOG_SETTLE) {
            break;
        }
        tb_wait_until(quiet_from + TB_LOG_SETTLE);
    }
}

/* Count expected records that never came */
static void tb_log_settle(void)
{
    for (int p = 0; p < TB_PORTS; p++) {
        for (tb_pkt *pkt = ports[p].log_next; pkt != NULL; pkt = pkt->next) {
            if (pkt->resolved && pkt->log_expected && !pkt->logged) {
                totals.log_missing++;
            }
        }
        ports[p].log_next = NULL;
    }
}

void tb_traffic_settle(void)
{
    tb_log_settle();
}

void tb_traffic_final(void)
{
    for (int p = 0; p < TB_PORTS; p++) {
        if (ports[p].drive != NULL || ports[p].check != NULL) {
            tb_fail("port %d: traffic still in flight at the end", p);
        }
    }
    tb_info("port 0: %llu sent, %llu forwarded, %llu dropped; port 1: %llu "
            "sent, %llu forwarded, %llu dropped; %llu log records",
            (unsigned long long)totals.sent[0],
            (unsigned long long)totals.forwarded[0],
            (unsigned long long)totals.dropped[0],
            (unsigned long long)totals.sent[1],
            (unsigned long long)totals.forwarded[1],
            (unsigned long long)totals.dropped[1],
            (unsigned long long)totals.log_records);
}

unsigned tb_pcap_load(const char *name, tb_frame **frames)
{
    char path[1024];
    char error[256];
    uint8_t *buffer = malloc(ARD_MAX_FRAME);
    unsigned count = 0;
    unsigned capacity = 256;
    unsigned len;
    ard_pcap *pcap;
    int rc;

    *frames = calloc(capacity, sizeof **frames);
    snprintf(path, sizeof path, "%s/%s", tb_case_dir(), name);
    pcap = ard_pcap_open(path, error, sizeof error);
    if (pcap == NULL) {
        tb_fail("cannot read %s: %s", path, error);
        free(buffer);
        return 0;
    }
    while ((rc = ard_pcap_next(pcap, buffer, ARD_MAX_FRAME, &len, error,
                               sizeof error)) == 1) {
        if (count == capacity) {
            capacity *= 2;
            *frames = realloc(*frames, capacity * sizeof **frames);
        }
        (*frames)[count].data = malloc(len);
        memcpy((*frames)[count].data, buffer, len);
        (*frames)[count].len = len;
        count++;
    }
    if (rc < 0) {
        tb_fail("%s: %s", path, error);
    }
    ard_pcap_close(pcap);
    free(buffer);
    tb_info("read %u frames from %s", count, name);
    return count;
}

void tb_frames_free(tb_frame *frames, unsigned count)
{
    for (unsigned i = 0; i < count; i++) {
        free(frames[i].data);
    }
    free(frames);
}
