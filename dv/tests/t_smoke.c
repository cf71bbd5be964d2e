/* Smoke test: reset, identity, and the no-policy action */

#include "tb_check.h"

/* Send every frame of a capture on the port its source MAC names */
static void send_capture(tb_frame *frames, unsigned count)
{
    for (unsigned i = 0; i < count; i++) {
        tb_send(tb_frame_port(&frames[i]), frames[i].data, frames[i].len, 0,
                NULL);
    }
}

TB_TEST(smoke)
{
    tb_frame *frames;
    unsigned count;

    tb_set_budget(60000);
    count = tb_pcap_load("flows.pcap", &frames);

    /* Take a beat and a register read in cycle 1 */
    tb_send_at(0, frames[0].data, frames[0].len, 0, 1);
    tb_expect_u32("ID", tb_check_reg("ID", ARD_REG_ID, ~0u), ARD_ID_VALUE);
    tb_expect_u32("first read accepted at cycle", (uint32_t)tb_last_accept(),
                  1);
    tb_expect_u32("VERSION", tb_check_reg("VERSION", ARD_REG_VERSION, ~0u),
                  ARD_VERSION_VALUE);
    tb_check_reg("CTRL", ARD_REG_CTRL, ~0u);

    /* STATUS out of reset, then after the init sweeps */
    tb_check_reg("STATUS", ARD_REG_STATUS, ~ARD_STATUS_INIT_DONE);
    tb_wait_init_done();
    tb_check_reg("STATUS", ARD_REG_STATUS, ~0u);

    /* No policy: every packet is dropped */
    tb_info("no policy, drop action: %u frames", count);
    send_capture(frames, count);
    tb_drain();

    /* No policy with the forward action: every packet leaves at L */
    tb_write_both(ARD_REG_NOPOLICY_ACTION, ARD_NOPOLICY_FWD);
    tb_info("no policy, forward action: %u frames", count);
    send_capture(frames, count);
    tb_drain();

    /* MAC errors: a short frame gets the MAC_ERROR class, a frame whose
     * last beat comes after its key keeps its verdict and its tuser */
    tb_info("frames with a MAC error");
    {
        unsigned early = 0;
        unsigned late = 0;

        for (unsigned i = 0; i < count && (early < 3 || late < 3); i++) {
            unsigned gaps[ARD_MAX_FRAME / ARD_BEAT_BYTES] = {0};
            unsigned beats = ard_beat_count(frames[i].len);
            int port = tb_frame_port(&frames[i]);

            if (beats > 1 && late < 3) {
                gaps[beats - 1] = ARD_D + 4;
                late++;
            } else if (early < 3) {
                early++;
            } else {
                continue;
            }
            tb_send(port, frames[i].data, frames[i].len, 1, gaps);
        }
    }
    tb_drain();

    tb_check_stats();
    tb_frames_free(frames, count);
}
