/* Generated frames, link meters and checksums */

#ifndef TB_GEN_H
#define TB_GEN_H

#include <stddef.h>
#include <stdint.h>

#include "tb_csum.h"
#include "tb_traffic.h"

#define TB_GEN_MAX_BYTES 128u
#define TB_GEN_MIN_BYTES 60u

/* Meter defaults after reset: 100 Gb/s at 450 MHz and 1,536 bytes */
#define TB_LINK_RATE_RESET 0x1BC7u
#define TB_LINK_SLACK_RESET 1536u

/* Bytes that a tlast beat adds to the meter: preamble, FCS and gap */
#define TB_LINK_TLAST_BYTES 24u

void tb_gen_reset(void);

/* Predicted frame of an output, in the order the frames must leave */
void tb_gen_expect(int output, const uint8_t *data, unsigned len);

/* With lossy set, the frames seen need only be an ordered subsequence of
 * the predictions, since a full output queue drops frames */
void tb_gen_set_lossy(int lossy);

/* Register writes that the meter follows */
void tb_gen_note_write(uint32_t addr, uint32_t data);

/* One output cycle. line_beat: a beat of the port's delay line leaves in
 * this cycle, forwarded or dropped; frame_open: a frame of the port has
 * left its first beat and not yet its last. Returns 1 when the beat was
 * taken as part of a generated frame. */
int tb_gen_cycle(int output, int64_t cycle, int valid, const uint8_t *beat,
                 uint64_t keep, int last, int user, int line_beat,
                 int frame_open);

/* Beats of a generated frame that has started and not ended, or 0 */
unsigned tb_gen_open(int output);

/* Frames predicted and not yet seen, and the counts since reset */
unsigned tb_gen_pending(int output);
uint64_t tb_gen_seen(int output);
uint64_t tb_gen_predicted(int output);

/* Match the frames seen since reset against the model's predictions of
 * each output; with complete set, every prediction must have come unless
 * the run is lossy */
void tb_gen_model_check(int complete);

/* Wait up to limit cycles for every predicted frame, then check that none
 * is missing (in lossy mode the missing ones count as dropped) and that
 * GEN_SENT and GEN_DROP of the design agree */
void tb_gen_finish(uint64_t limit);

#endif
