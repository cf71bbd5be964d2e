/* Hand-written rule set over IPv4 and IPv6 conversations on both ports */

#include "tb_check.h"

#define MAX_RULES 64

TB_TEST(flows)
{
    ard_rule rules[MAX_RULES];
    unsigned rule_ids[MAX_RULES + 1];
    unsigned count;
    unsigned frame_count;
    tb_frame *frames;

    tb_set_budget(400000);
    count = tb_read_rules("flows.rules", rules, MAX_RULES);
    frame_count = tb_pcap_load("flows.pcap", &frames);
    tb_wait_init_done();

    /* Policy in the shadow bank, then live */
    tb_load_policy(rules, count, 0);
    tb_check_reg("STATUS", ARD_REG_STATUS, ~0u);

    /* Every conversation twice: the second pass meets closed, reset and
     * live entries left by the first */
    for (int pass = 0; pass < 2; pass++) {
        tb_info("pass %d: %u frames", pass, frame_count);
        tb_send_capture(frames, frame_count, 24);
        tb_drain();
    }
    tb_check_marks();

    /* Counters of every rule, and of an unused overlay slot */
    for (unsigned i = 0; i < count; i++) {
        rule_ids[i] = i;
    }
    rule_ids[count] = ARD_NUM_RULES - 1;
    tb_check_counters(rule_ids, count + 1);
    tb_check_stats();
    tb_frames_free(frames, frame_count);
}
