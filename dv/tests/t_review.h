/* Steps shared by the design review tests */

#ifndef T_REVIEW_H
#define T_REVIEW_H

#include "tb_check.h"
#include "tb_ref.h"

#define REVIEW_MAX_RULES 128
#define REVIEW_LATENCY 96u

/* A capture of dv/tests/cases, read from the generated folder */
typedef struct review_capture {
    const char *name;
    tb_frame *frames;
    unsigned count;
} review_capture;

/* Start a test with its cycle budget, a check of the latency L and a wait
 * for INIT_DONE */
void review_start(const char *what, uint64_t budget);

/* Read a capture, and keep its keys for the policy loads */
void review_capture_load(review_capture *capture, const char *name);

/* Read a capture whose keys no staged table needs */
void review_capture_read(review_capture *capture, const char *name);
void review_capture_free(review_capture *capture);

/* Rule list of a file. With index set, line i becomes rule index[i], and
 * every other index up to the largest one gets a rule that no test
 * traffic matches. Returns the number of rules. */
unsigned review_rules(const char *name, const unsigned *index,
                      unsigned lines, ard_rule *rules);

/* Stage a rule list in the shadow bank of both backends. The design gets
 * only the table entries that the kept keys read, because a full load
 * takes about 1.2 million cycles. The model gets every table and the
 * list. */
void review_stage(const ard_rule *rules, unsigned count);

/* Commit on both and compare the statuses, returning the design's */
int review_commit(unsigned flags);

/* Send a capture at the given spacing and wait until it has left. Every
 * marked packet is then checked explicitly on the design (forwarded or
 * dropped as its mark says) besides the model's own checks. */
void review_send(const review_capture *capture, unsigned spacing);

/* Send one frame of a capture on its port, marked as in the capture */
tb_pkt *review_send_frame(const tb_frame *frame, int mac_error);

/* Check the marked packets of both ports from the given counts on */
void review_check_sent(const unsigned *first);
void review_port_counts(unsigned *counts);

/* Host key of a frame's connection, its sender as the originator */
void review_frame_flow(const tb_frame *frame, ard_flow_key *key);

/* Query both and compare them, returning the design's response */
ard_flow_rsp review_query(const char *what, const ard_flow_key *key);

/* The same, and check status and state on the design */
ard_flow_rsp review_expect_flow(const char *what, const ard_flow_key *key,
                                unsigned status, unsigned state);

/* Host insert on both with the statuses compared */
int review_insert(const char *what, const ard_flow_key *key, unsigned state,
                  uint32_t timeout_us, unsigned rule);

/* Push a command on the design without waiting for it, and take the next
 * completion within limit cycles (returns its status, or -1) */
void review_push(unsigned opcode, const uint32_t *args);
int review_take_completion(unsigned opcode, int64_t limit, uint32_t *words);

/* Wait until the model's own time has been passed, after a call that ran
 * the model ahead of the design */
void review_catch_up(void);

/* Statistic of the design */
uint32_t review_stat(unsigned index);

/* tb_check_stats without the statistics in skip (bit i for STAT i), for
 * a test that has let the model's flow table run a different course */
void review_check_stats_except(uint32_t skip);

#endif
