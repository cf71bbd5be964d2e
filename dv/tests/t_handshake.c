/* TCP handshakes across the ports, closes in every order, resets */

#include <stdio.h>
#include <string.h>

#include "tb_check.h"

#define MAX_RULES 8
#define MAX_FLOWS 32

TB_TEST(handshake)
{
    ard_rule rules[MAX_RULES];
    ard_flow_key flows[MAX_FLOWS];
    unsigned flow_count = 0;
    unsigned count;
    unsigned frame_count;
    tb_frame *frames;

    tb_set_budget(300000);
    count = tb_read_rules("handshake.rules", rules, MAX_RULES);
    frame_count = tb_pcap_load("handshake.pcap", &frames);
    tb_wait_init_done();
    tb_load_policy(rules, count, 0);

    /* Every connection starts with a lone SYN from its client */
    for (unsigned i = 0; i < frame_count && flow_count < MAX_FLOWS; i++) {
        ard_key key;

        tb_parse_frame(&frames[i], &key);
        if (key.exc == 0 && key.proto == ARD_PROTO_TCP &&
            key.flags == (1u << ARD_TCP_SYN)) {
            ard_flow_key flow;

            tb_flow_key(&key, &flow);
            if (flow_count == 0 ||
                memcmp(&flows[flow_count - 1], &flow, sizeof flow) != 0) {
                flows[flow_count++] = flow;
            }
        }
    }

    tb_info("%u frames of %u connections", frame_count, flow_count);
    tb_send_capture(frames, frame_count, 30);
    tb_drain();
    tb_check_marks();

    /* Each connection's entry as the host sees it */
    for (unsigned i = 0; i < flow_count; i++) {
        ard_flow_rsp rtl;
        ard_flow_rsp mdl;
        char what[48];

        memset(&rtl, 0, sizeof rtl);
        memset(&mdl, 0, sizeof mdl);
        ard_flow_query(tb_rtl(), &flows[i], &rtl);
        ard_flow_query(tb_mdl(), &flows[i], &mdl);
        snprintf(what, sizeof what, "query of connection %u", i);
        tb_expect_same_rsp(what, &rtl, &mdl, 1);
        tb_info("connection %u: status %u state %u rule %u", i, rtl.status,
                rtl.state, rtl.rule);
    }
    tb_check_stats();
    tb_frames_free(frames, frame_count);
}
