/* Generated frames, link meters and checksums */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ard_regs.h"
#include "tb_gen.h"
#include "tb_ref.h"

typedef struct tb_gen_frame {
    uint8_t data[TB_GEN_MAX_BYTES];
    unsigned len;
} tb_gen_frame;

typedef struct tb_gen_output {
    /* Predictions in order, and the next one to match */
    tb_gen_frame *expect;
    unsigned count;
    unsigned capacity;
    unsigned next;
    uint64_t skipped;

    /* Frame being received */
    uint8_t frame[TB_GEN_MAX_BYTES];
    unsigned len;
    unsigned beats;
    int open;
    int64_t start;
    int64_t last_cycle;

    /* Link meter in 1/256 bytes, and its registers */
    uint64_t meter;
    uint32_t rate;
    uint32_t slack;
    uint64_t meter_peak;

    /* Every frame seen, for the match against the model */
    tb_gen_frame *seen_frames;
    unsigned seen_capacity;
    uint64_t seen;
} tb_gen_output;

/* Cycles without a generated frame after which a lossy run has drained */
#define TB_GEN_QUIET 4000

static tb_gen_output outputs[TB_PORTS];
static int lossy;
static int64_t last_frame_cycle;

void tb_gen_reset(void)
{
    for (int o = 0; o < TB_PORTS; o++) {
        free(outputs[o].expect);
        free(outputs[o].seen_frames);
        memset(&outputs[o], 0, sizeof outputs[o]);
        outputs[o].rate = TB_LINK_RATE_RESET;
        outputs[o].slack = TB_LINK_SLACK_RESET;
    }
    lossy = 0;
    last_frame_cycle = 0;
}

void tb_gen_set_lossy(int enable)
{
    lossy = enable;
}

void tb_gen_expect(int output, const uint8_t *data, unsigned len)
{
    tb_gen_output *out = &outputs[output];
    tb_gen_frame *frame;

    if (len > TB_GEN_MAX_BYTES) {
        tb_fail("output %d: predicted frame of %u bytes is too long", output,
                len);
        return;
    }
    if (out->count == out->capacity) {
        out->capacity = out->capacity ? 2 * out->capacity : 64;
        out->expect = realloc(out->expect,
                              out->capacity * sizeof *out->expect);
    }
    frame = &out->expect[out->count++];
    memset(frame, 0, sizeof *frame);
    memcpy(frame->data, data, len);
    frame->len = len;
}

void tb_gen_note_write(uint32_t addr, uint32_t data)
{
    for (int o = 0; o < TB_PORTS; o++) {
        if (addr == ARD_REG_LINK_RATE(o)) {
            outputs[o].rate = data & 0xFFFF;
        } else if (addr == ARD_REG_LINK_SLACK(o)) {
            outputs[o].slack = data & 0xFFFF;
        }
    }
}

unsigned tb_gen_pending(int output)
{
    return outputs[output].count - outputs[output].next;
}

unsigned tb_gen_open(int output)
{
    return outputs[output].open ? outputs[output].beats : 0;
}

uint64_t tb_gen_seen(int output)
{
    return outputs[output].seen;
}

uint64_t tb_gen_predicted(int output)
{
    return outputs[output].count;
}

/* Frame checks and matching */

static void tb_gen_dump(const char *what, const uint8_t *data, unsigned len)
{
    char line[3 * TB_GEN_MAX_BYTES + 1];
    unsigned used = 0;

    for (unsigned i = 0; i < len && used + 4 < sizeof line; i++) {
        used += (unsigned)snprintf(line + used, sizeof line - used, "%02x",
                                   data[i]);
        if (i % 4 == 3) {
            line[used++] = ' ';
            line[used] = '\0';
        }
    }
    tb_info("  %s (%u bytes): %s", what, len, line);
}

static int tb_gen_equal(const tb_gen_frame *frame, const uint8_t *data,
                        unsigned len)
{
    return frame->len == len && memcmp(frame->data, data, len) == 0;
}

static void tb_gen_match(int output, tb_gen_output *out)
{
    char why[96];
    unsigned found;

    if (out->seen == out->seen_capacity) {
        out->seen_capacity = out->seen_capacity ? 2 * out->seen_capacity : 64;
        out->seen_frames = realloc(out->seen_frames,
                                   out->seen_capacity *
                                       sizeof *out->seen_frames);
    }
    memcpy(out->seen_frames[out->seen].data, out->frame, out->len);
    out->seen_frames[out->seen].len = out->len;
    out->seen++;
    if (tb_frame_checksums(out->frame, out->len, why, sizeof why) != 0) {
        tb_fail("m_axis%d: generated frame at cycle %lld: %s", output,
                (long long)out->start, why);
    }
    if (out->count == 0) {
        /* Only the model predicts this output's frames */
        return;
    }
    if (out->next == out->count) {
        tb_fail("m_axis%d: generated frame at cycle %lld was not predicted",
                output, (long long)out->start);
        tb_gen_dump("seen", out->frame, out->len);
        return;
    }

    /* The next prediction, or in lossy mode any later one */
    found = out->next;
    if (lossy) {
        while (found < out->count &&
               !tb_gen_equal(&out->expect[found], out->frame, out->len)) {
            found++;
        }
    } else if (!tb_gen_equal(&out->expect[found], out->frame, out->len)) {
        found = out->count;
    }
    if (found == out->count) {
        const tb_gen_frame *want = &out->expect[out->next];
        unsigned first = 0;

        while (first < want->len && first < out->len &&
               want->data[first] == out->frame[first]) {
            first++;
        }
        tb_fail("m_axis%d: generated frame %u at cycle %lld differs from "
                "the prediction from byte %u",
                output, out->next, (long long)out->start, first);
        tb_gen_dump("seen", out->frame, out->len);
        tb_gen_dump("predicted", want->data, want->len);
        out->next++;
        return;
    }
    out->skipped += found - out->next;
    out->next = found + 1;
}

static void tb_gen_beat(int output, tb_gen_output *out, int64_t cycle,
                        const uint8_t *beat, uint64_t keep, int last,
                        int user, int frame_open)
{
    unsigned bytes = 0;

    while (bytes < 64 && (keep >> bytes & 1)) {
        bytes++;
    }
    if (bytes == 0 || (bytes < 64 && keep >> bytes != 0)) {
        tb_fail("m_axis%d: generated beat at cycle %lld has tkeep "
                "0x%016llx, not contiguous from byte 0",
                output, (long long)cycle, (unsigned long long)keep);
    }
    if (user) {
        tb_fail("m_axis%d: generated beat at cycle %lld has tuser set",
                output, (long long)cycle);
    }

    if (!out->open) {
        /* A frame may start only between the port's frames and with the
         * meter below the slack */
        if (frame_open) {
            tb_fail("m_axis%d: generated frame starts at cycle %lld inside "
                    "a frame of the port",
                    output, (long long)cycle);
        }
        if (out->meter / 256 >= out->slack) {
            tb_fail("m_axis%d: generated frame starts at cycle %lld with the "
                    "link meter at %llu bytes, slack %u",
                    output, (long long)cycle,
                    (unsigned long long)(out->meter / 256), out->slack);
        }
        out->open = 1;
        out->len = 0;
        out->beats = 0;
        out->start = cycle;
    } else if (cycle != out->last_cycle + 1) {
        tb_fail("m_axis%d: generated frame from cycle %lld has a gap before "
                "cycle %lld",
                output, (long long)out->start, (long long)cycle);
    }

    if (out->beats >= 2 || (!last && bytes != 64)) {
        tb_fail("m_axis%d: generated frame from cycle %lld has a short or "
                "third beat at cycle %lld",
                output, (long long)out->start, (long long)cycle);
    } else {
        memcpy(out->frame + out->len, beat, bytes);
        out->len += bytes;
    }
    out->beats++;
    out->last_cycle = cycle;
    last_frame_cycle = cycle;

    if (last) {
        out->open = 0;
        if (out->len < TB_GEN_MIN_BYTES || out->len > TB_GEN_MAX_BYTES) {
            tb_fail("m_axis%d: generated frame from cycle %lld has %u bytes",
                    output, (long long)out->start, out->len);
        }
        tb_gen_match(output, out);
    }
}

int tb_gen_cycle(int output, int64_t cycle, int valid, const uint8_t *beat,
                 uint64_t keep, int last, int user, int line_beat,
                 int frame_open)
{
    tb_gen_output *out = &outputs[output];
    unsigned bytes = 0;
    int taken = 0;

    if (line_beat && out->open) {
        tb_fail("m_axis%d: a beat of the delay line leaves at cycle %lld "
                "inside the generated frame from cycle %lld",
                output, (long long)cycle, (long long)out->start);
        out->open = 0;
    }
    if (!line_beat && out->open && !valid) {
        tb_fail("m_axis%d: generated frame from cycle %lld stops at cycle "
                "%lld",
                output, (long long)out->start, (long long)cycle);
        out->open = 0;
    }
    if (valid && !line_beat) {
        if (out->count == 0 && out->seen == 0 &&
            ard_model_gen_count(tb_model_raw(), (unsigned)output) == 0) {
            /* Neither the test nor the model predicts a frame here. The
             * model has already taken the trigger, whose first beat left
             * before any frame it causes. */
            tb_fail("m_axis%d: unexpected beat at cycle %lld", output,
                    (long long)cycle);
        } else {
            tb_gen_beat(output, out, cycle, beat, keep, last, user,
                        frame_open);
        }
        taken = 1;
    }

    /* Meter of every byte the output sends */
    if (valid) {
        bytes = (unsigned)__builtin_popcountll(keep);
        if (last) {
            bytes += TB_LINK_TLAST_BYTES;
        }
    }
    out->meter = (out->meter > out->rate ? out->meter - out->rate : 0) +
                 256ull * bytes;
    if (out->meter > out->meter_peak) {
        out->meter_peak = out->meter;
    }
    return taken;
}

void tb_gen_model_check(int complete)
{
    for (int o = 0; o < TB_PORTS; o++) {
        tb_gen_output *out = &outputs[o];
        ard_gen_match match;
        ard_model *model;
        unsigned predicted;
        unsigned dropped;

        /* The model moves to the current cycle only where frames exist,
         * so that other tests keep their host-call timing */
        if (out->seen == 0 && out->count == 0 &&
            ard_model_gen_count(tb_model_raw(), (unsigned)o) == 0) {
            continue;
        }
        model = tb_model();
        predicted = ard_model_gen_count(model, (unsigned)o);
        ard_gen_match_init(&match, (unsigned)o);
        for (uint64_t i = 0; i < out->seen; i++) {
            if (!ard_gen_match_frame(model, &match, out->seen_frames[i].data,
                                     out->seen_frames[i].len, NULL)) {
                tb_fail("m_axis%d: generated frame %llu matches no later "
                        "frame that the model predicts",
                        o, (unsigned long long)i);
                tb_gen_dump("seen", out->seen_frames[i].data,
                            out->seen_frames[i].len);
            }
        }
        dropped = ard_gen_match_finish(model, &match);
        if (complete && !lossy && dropped != 0) {
            tb_fail("m_axis%d: %u frames that the model predicts never came",
                    o, dropped);
        }
        if (out->count != 0 && predicted != out->count) {
            tb_fail("m_axis%d: the model predicts %u generated frames, the "
                    "test %u",
                    o, predicted, out->count);
        }
        tb_info("m_axis%d: %llu generated frames matched against %u that "
                "the model predicts",
                o, (unsigned long long)out->seen, predicted);
    }
}

void tb_gen_finish(uint64_t limit)
{
    int64_t start = tb_now();
    int64_t until = start + (int64_t)limit;

    /* In lossy mode the queues have drained once no frame came for a
     * while after the call and after every link meter fell below its
     * slack, since a busy output's meter drains first */
    while (tb_now() < until &&
           (tb_gen_pending(0) != 0 || tb_gen_pending(1) != 0)) {
        int64_t quiet_from =
            last_frame_cycle > start ? last_frame_cycle : start;

        for (int o = 0; o < TB_PORTS; o++) {
            if (outputs[o].meter / 256 >= outputs[o].slack) {
                quiet_from = tb_now();
            }
        }

        if (lossy && tb_now() - quiet_from > TB_GEN_QUIET) {
            break;
        }
        tb_wait(64);
    }

    tb_gen_model_check(1);
    for (int o = 0; o < TB_PORTS; o++) {
        tb_gen_output *out = &outputs[o];
        uint32_t sent = 0;
        uint32_t dropped = 0;
        uint64_t missing = out->skipped + (out->count - out->next);

        if (out->open) {
            tb_fail("m_axis%d: generated frame from cycle %lld never ended",
                    o, (long long)out->start);
        }
        if (!lossy && out->next < out->count) {
            tb_fail("m_axis%d: %u predicted frames never came, the first of "
                    "them frame %u",
                    o, out->count - out->next, out->next);
            tb_gen_dump("missing", out->expect[out->next].data,
                        out->expect[out->next].len);
        }
        tb_reg_read(ARD_REG_STAT(o == 0 ? ARD_STAT_GEN_SENT0
                                        : ARD_STAT_GEN_SENT1),
                    &sent);
        tb_reg_read(ARD_REG_STAT(o == 0 ? ARD_STAT_GEN_DROP0
                                        : ARD_STAT_GEN_DROP1),
                    &dropped);
        tb_expect_u32(o == 0 ? "STAT GEN_SENT0" : "STAT GEN_SENT1", sent,
                      (uint32_t)out->seen);
        if (lossy) {
            tb_expect_u32(o == 0 ? "GEN_SENT0 + GEN_DROP0"
                                 : "GEN_SENT1 + GEN_DROP1",
                          sent + dropped, (uint32_t)out->count);
        } else {
            tb_expect_u32(o == 0 ? "STAT GEN_DROP0" : "STAT GEN_DROP1",
                          dropped, 0);
        }
        tb_info("m_axis%d: %llu generated frames seen of %u predicted, %llu "
                "missing; meter peak %llu bytes",
                o, (unsigned long long)out->seen, out->count,
                (unsigned long long)missing,
                (unsigned long long)(out->meter_peak / 256));
    }
}
