/* Design review cases on TCP connections */

#include <string.h>

#include "t_review.h"

#define SPACING 40
#define ESTABLISHED_TIMEOUT_US 30000000u
#define CLOSED_IDLE_US 10u

/* The server's SYN+ACK matches an allow rule, and the entry that the
 * client's SYN created must still follow it (DR-1) */
TB_TEST(review_dr1)
{
    static const unsigned rule_ids[] = {0, 1, 2, 3};
    ard_rule rules[REVIEW_MAX_RULES];
    review_capture opening;
    review_capture data;
    ard_flow_key ipv4;
    ard_flow_key ipv6;
    unsigned count;

    review_start("DR-1, replies under an allow rule update the entry",
                 400000);
    review_capture_load(&opening, "review_dr1_open.pcap");
    review_capture_load(&data, "review_dr1_data.pcap");
    count = review_rules("review_dr1.rules", NULL, 0, rules);
    review_stage(rules, count);
    review_commit(0);
    review_frame_flow(&opening.frames[0], &ipv4);
    review_frame_flow(&opening.frames[2], &ipv6);

    /* Send the SYNs, then the SYN+ACKs under the allow rule */
    review_send(&opening, SPACING);
    review_expect_flow("IPv4 entry after the SYN+ACK", &ipv4, ARD_CS_DONE,
                       ARD_ST_SYN_RECV);
    review_expect_flow("IPv6 entry after the SYN+ACK", &ipv6, ARD_CS_DONE,
                       ARD_ST_SYN_RECV);

    /* Send the clients' ACKs and data both ways */
    review_send(&data, SPACING);
    review_expect_flow("IPv4 entry after the data", &ipv4, ARD_CS_DONE,
                       ARD_ST_ESTABLISHED);
    review_expect_flow("IPv6 entry after the data", &ipv6, ARD_CS_DONE,
                       ARD_ST_ESTABLISHED);

    tb_check_counters(rule_ids, sizeof rule_ids / sizeof rule_ids[0]);
    tb_check_stats();
    review_capture_free(&opening);
    review_capture_free(&data);
}

/* A host-inserted connection has no sequence data and no window scale,
 * and its segments must still pass (DR-3, R2-2) */
TB_TEST(review_window)
{
    ard_rule rules[REVIEW_MAX_RULES];
    review_capture segments;
    ard_flow_key key;
    unsigned count;

    review_start("DR-3 and R2-2, host insert with window scale 7", 400000);
    review_capture_load(&segments, "review_window.pcap");
    count = review_rules("review_window.rules", NULL, 0, rules);
    review_stage(rules, count);
    review_commit(0);

    /* Insert under the client's check rule */
    review_frame_flow(&segments.frames[0], &key);
    tb_expect_u32("host insert",
                  (uint32_t)review_insert("host insert", &key,
                                          ARD_ST_ESTABLISHED,
                                          ESTABLISHED_TIMEOUT_US, 0),
                  ARD_CS_DONE);
    review_expect_flow("entry after the insert", &key, ARD_CS_DONE,
                       ARD_ST_ESTABLISHED);

    /* Send the segments, of which only one far outside the window fails */
    review_send(&segments, SPACING);
    review_expect_flow("entry after the data", &key, ARD_CS_DONE,
                       ARD_ST_ESTABLISHED);
    tb_expect_u32("STAT OUT_OF_STATE", review_stat(ARD_STAT_OUT_OF_STATE),
                  1);
    tb_check_stats();
    review_capture_free(&segments);
}

/* Send one frame, optionally with idle cycles before its beats, and
 * check on the design that it was forwarded or not */
static void send_checked(const tb_frame *frame, int mac_error,
                         const unsigned *gaps, int forward, const char *what)
{
    int mark = tb_frame_mark(frame);
    tb_pkt *pkt = tb_send(tb_frame_port(frame), frame->data, frame->len,
                          mac_error, gaps);

    if (pkt != NULL && mark >= 0) {
        pkt->tag = (uint32_t)mark + 1;
    }
    tb_drain();
    if (pkt == NULL || !pkt->resolved) {
        tb_fail("%s: not sent or never left", what);
    } else if (pkt->observed_fwd != forward) {
        tb_fail("%s: design %s it", what,
                pkt->observed_fwd ? "forwarded" : "dropped");
    } else {
        tb_info("%s: %s as expected", what,
                forward ? "forwarded" : "dropped");
    }
}

/* Damaged RST+ACK frames on live connections (DR-6). The MAC error counts
 * when the last beat comes by cycle n + 15 and is too late at n + 16. */
TB_TEST(review_macerr)
{
    static const unsigned last_in_time[] = {0, 14};
    static const unsigned last_too_late[] = {0, 15};
    ard_rule rules[REVIEW_MAX_RULES];
    review_capture opening;
    review_capture reset;
    review_capture after;
    ard_flow_key first_key;
    ard_flow_key second_key;
    unsigned first[TB_PORTS];
    unsigned count;

    review_start("DR-6, damaged RST+ACK on a live connection", 400000);
    review_capture_load(&opening, "review_macerr_open.pcap");
    review_capture_load(&reset, "review_macerr_rst.pcap");
    review_capture_load(&after, "review_macerr_after.pcap");
    count = review_rules("review_macerr.rules", NULL, 0, rules);
    review_stage(rules, count);
    review_commit(0);
    review_frame_flow(&opening.frames[0], &first_key);
    review_frame_flow(&opening.frames[opening.count / 2], &second_key);

    review_send(&opening, SPACING);
    review_expect_flow("entry before the damaged frames", &first_key,
                       ARD_CS_DONE, ARD_ST_ESTABLISHED);
    review_port_counts(first);

    /* Send it damaged with the exception action drop, then forward */
    tb_expect_u32("frame of one beat", ard_beat_count(reset.frames[0].len),
                  1);
    send_checked(&reset.frames[0], 1, NULL, 0,
                 "damaged RST+ACK, action drop");
    review_expect_flow("entry after the dropped frame", &first_key,
                       ARD_CS_DONE, ARD_ST_ESTABLISHED);
    tb_write_both(ARD_REG_EXC_ACTION, 1u << ARD_EXC_MAC_ERROR);
    send_checked(&reset.frames[1], 1, NULL, 1,
                 "damaged RST+ACK, action forward");
    review_expect_flow("entry after the forwarded frame", &first_key,
                       ARD_CS_DONE, ARD_ST_ESTABLISHED);

    /* Send two beats with the damaged last one at cycle n + 15 */
    tb_expect_u32("frame of two beats", ard_beat_count(reset.frames[2].len),
                  2);
    send_checked(&reset.frames[2], 1, last_in_time, 1,
                 "damaged RST+ACK ending at n + 15");
    review_expect_flow("entry after the two-beat frame", &first_key,
                       ARD_CS_DONE, ARD_ST_ESTABLISHED);

    /* Send a server segment, then the same RST+ACK undamaged, which
     * removes the entry */
    send_checked(&reset.frames[3], 0, NULL, 1, "server segment");
    send_checked(&reset.frames[4], 0, NULL, 1, "undamaged RST+ACK");
    review_expect_flow("entry after the undamaged RST+ACK", &first_key,
                       ARD_CS_NOT_FOUND, 0);
    send_checked(&after.frames[0], 0, NULL, 0, "server after the reset");

    /* Let the error of the second connection's RST+ACK come at n + 16, by
     * when the verdict is decided, so that the reset takes effect */
    review_expect_flow("second entry", &second_key, ARD_CS_DONE,
                       ARD_ST_ESTABLISHED);
    send_checked(&after.frames[1], 1, last_too_late, 1,
                 "damaged RST+ACK ending at n + 16");
    review_expect_flow("second entry after the late error", &second_key,
                       ARD_CS_NOT_FOUND, 0);
    send_checked(&after.frames[2], 0, NULL, 0, "server after the late error");
    tb_check_marks();
    review_check_sent(first);

    tb_expect_u32("STAT MACERR0", review_stat(ARD_STAT_MACERR0), 4);
    tb_expect_u32("STAT EXCEPTION", review_stat(ARD_STAT_EXCEPTION), 3);
    tb_check_stats();
    review_capture_free(&opening);
    review_capture_free(&reset);
    review_capture_free(&after);
}

/* Lone SYNs of a capture, in order, as host keys */
static unsigned opening_flows(const review_capture *capture,
                              ard_flow_key *flows, unsigned max)
{
    unsigned count = 0;

    for (unsigned i = 0; i < capture->count && count < max; i++) {
        ard_key key;

        tb_parse_frame(&capture->frames[i], &key);
        if (key.exc == 0 && key.proto == ARD_PROTO_TCP &&
            key.flags == (1u << ARD_TCP_SYN)) {
            tb_flow_key(&key, &flows[count++]);
        }
    }
    return count;
}

/* Closes in every order, a reset, and a reconnect from the port of a
 * closed connection (DR-9, R2-4) */
TB_TEST(review_close)
{
    enum { CROSSING, CLIENT_FIRST, SERVER_FIRST, RESET, CONNECTIONS };
    ard_rule rules[REVIEW_MAX_RULES];
    review_capture closing;
    review_capture late;
    review_capture reopen;
    review_capture handshake;
    ard_flow_key flows[CONNECTIONS];
    ard_flow_rsp before;
    ard_flow_rsp after;
    int64_t before_cycle;
    uint32_t elapsed_us;
    unsigned count;

    review_start("DR-9 and R2-4, closes, reset and reconnect", 500000);
    review_capture_load(&closing, "review_close_a.pcap");
    review_capture_load(&late, "review_close_b.pcap");
    review_capture_load(&reopen, "review_close_c.pcap");
    review_capture_load(&handshake, "review_close_d.pcap");
    count = review_rules("review_close.rules", NULL, 0, rules);
    review_stage(rules, count);
    review_commit(0);
    tb_expect_u32("connections in the capture",
                  opening_flows(&closing, flows, CONNECTIONS), CONNECTIONS);

    /* Close three connections and reset one */
    review_send(&closing, SPACING);
    review_expect_flow("simultaneous close", &flows[CROSSING], ARD_CS_DONE,
                       ARD_ST_CLOSED);
    before = review_expect_flow("client closed first", &flows[CLIENT_FIRST],
                                ARD_CS_DONE, ARD_ST_CLOSED);
    before_cycle = tb_last_push();
    review_expect_flow("server closed first", &flows[SERVER_FIRST],
                       ARD_CS_DONE, ARD_ST_CLOSED);
    review_expect_flow("reset", &flows[RESET], ARD_CS_NOT_FOUND, 0);

    /* Send late segments. FIN and ACK pass, and a refused SYN must not
     * refresh the entry. */
    tb_wait(CLOSED_IDLE_US * ARD_TICK_CYCLES);
    review_send(&late, SPACING);
    review_expect_flow("simultaneous close after the late segments",
                       &flows[CROSSING], ARD_CS_DONE, ARD_ST_CLOSED);
    after = review_expect_flow("client closed first after a refused SYN",
                               &flows[CLIENT_FIRST], ARD_CS_DONE,
                               ARD_ST_CLOSED);
    elapsed_us = (uint32_t)((tb_last_push() - before_cycle) /
                            ARD_TICK_CYCLES);
    if (after.age_us + 1 < before.age_us + elapsed_us) {
        tb_fail("closed entry refreshed by a refused SYN: age %u us, then "
                "%u us after %u us",
                before.age_us, after.age_us, elapsed_us);
    }
    review_expect_flow("reset after the late segment", &flows[RESET],
                       ARD_CS_NOT_FOUND, 0);

    /* Reconnect from the same client port */
    review_send(&reopen, SPACING);
    review_expect_flow("reconnect after the SYN", &flows[CROSSING],
                       ARD_CS_DONE, ARD_ST_SYN_SENT);
    review_send(&handshake, SPACING);
    review_expect_flow("reconnect after the handshake", &flows[CROSSING],
                       ARD_CS_DONE, ARD_ST_ESTABLISHED);

    tb_expect_u32("STAT OUT_OF_STATE", review_stat(ARD_STAT_OUT_OF_STATE),
                  1);
    tb_check_stats();
    review_capture_free(&closing);
    review_capture_free(&late);
    review_capture_free(&reopen);
    review_capture_free(&handshake);
}
