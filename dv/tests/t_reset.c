/* Resets alone, under traffic and with work pending */

#include "tb_check.h"

#define MAX_RULES 8
#define RESET_CYCLES 5
#define SHORT_RESETS 3

static const unsigned counted[] = {0, 1, 3, 4, 4095};
static const unsigned counted_count = sizeof counted / sizeof counted[0];

static const struct {
    const char *name;
    uint32_t addr;
} reset_values[] = {
    {"ID", ARD_REG_ID},
    {"VERSION", ARD_REG_VERSION},
    {"CTRL", ARD_REG_CTRL},
    {"IRQ_STATUS", ARD_REG_IRQ_STATUS},
    {"IRQ_ENABLE", ARD_REG_IRQ_ENABLE},
    {"SALT0", ARD_REG_SALT0},
    {"SALT1", ARD_REG_SALT1},
    {"DEFAULT_ACTION", ARD_REG_DEFAULT_ACTION},
    {"NOPOLICY_ACTION", ARD_REG_NOPOLICY_ACTION},
    {"COLLISION_ACTION", ARD_REG_COLLISION_ACTION},
    {"EXC_ACTION", ARD_REG_EXC_ACTION},
    {"TIMEOUT[0]", ARD_REG_TIMEOUT(0)},
    {"TIMEOUT[8]", ARD_REG_TIMEOUT(8)},
    {"TBL_SEL", ARD_REG_TBL_SEL},
    {"TBL_ADDR", ARD_REG_TBL_ADDR},
    {"TBL_COUNT", ARD_REG_TBL_COUNT},
    {"CPL_COUNT", ARD_REG_CPL_COUNT},
};

/* Keep both ports at line rate for a while, from a capture */
static void traffic(const tb_frame *frames, unsigned count, unsigned *next,
                    int64_t until)
{
    while (tb_now() < until) {
        for (int port = 0; port < TB_PORTS; port++) {
            while (tb_port_next_start(port) - tb_now() < 200) {
                const tb_frame *frame = &frames[(*next)++ % count];

                tb_send(port, frame->data, frame->len, 0, NULL);
            }
        }
        tb_wait(50);
    }
}

/* Everything the design holds goes back to its reset value. Traffic after
 * the reset can overflow the log, which the model does not predict, so
 * LOG_OVERFLOW must be set exactly when LOG_DROP counts a discarded record,
 * and LOG_DROP must equal the records that never came. Traffic must have
 * drained and settled, or no record may be due yet. */
static void check_reset_values(void)
{
    uint32_t irq_status = 0;
    uint32_t discarded = 0;
    tb_totals totals;

    for (unsigned i = 0; i < sizeof reset_values / sizeof reset_values[0];
         i++) {
        uint32_t addr = reset_values[i].addr;
        uint32_t value = tb_check_reg(
            reset_values[i].name, addr,
            addr == ARD_REG_IRQ_STATUS ? ~ARD_IRQ_LOG_OVERFLOW : ~0u);

        if (addr == ARD_REG_IRQ_STATUS) {
            irq_status = value;
        }
    }
    tb_check_reg("STATUS", ARD_REG_STATUS, ~ARD_STATUS_INIT_DONE);

    /* Log discards since the reset */
    tb_get_totals(&totals);
    tb_reg_read(ARD_REG_STAT(ARD_STAT_LOG_DROP), &discarded);
    tb_expect_u32("STAT LOG_DROP against the records that never came",
                  discarded, (uint32_t)totals.log_missing);
    tb_expect_u32("IRQ_STATUS.LOG_OVERFLOW against LOG_DROP",
                  (irq_status & ARD_IRQ_LOG_OVERFLOW) != 0, discarded != 0);
    tb_info("after the reset: %llu log records, %u discarded, IRQ_STATUS "
            "0x%08x",
            (unsigned long long)totals.log_records, discarded, irq_status);
}

TB_TEST(reset)
{
    ard_rule rules[MAX_RULES];
    unsigned count;
    tb_frame *frames;
    unsigned frame_count;
    unsigned next = 0;

    tb_set_budget(200000);
    count = tb_read_rules("rate.rules", rules, MAX_RULES);
    frame_count = tb_pcap_load("rate_min.pcap", &frames);
    tb_wait_init_done();
    tb_load_policy(rules, count, 0);

    /* Change what a reset must restore, with traffic on both ports */
    tb_write_both(ARD_REG_CTRL, 0);
    tb_write_both(ARD_REG_IRQ_ENABLE, ARD_IRQ_MASK);
    tb_write_both(ARD_REG_DEFAULT_ACTION, ARD_ACT_ALLOW);
    tb_write_both(ARD_REG_TIMEOUT(0), 5000);
    tb_write_both(ARD_REG_TBL_COUNT, 9);
    traffic(frames, frame_count, &next, tb_now() + 3000);

    /* Reset while frames are in the delay lines and in flight on the
     * links; none of them may come out */
    tb_info("reset in mid-traffic");
    tb_reset(RESET_CYCLES);

    /* A beat on each port and a read in cycle 1 */
    tb_send_at(0, frames[0].data, frames[0].len, 0, 1);
    tb_send_at(1, frames[1].data, frames[1].len, 0, 1);
    tb_check_reg("ID", ARD_REG_ID, ~0u);
    tb_expect_u32("first read accepted at cycle", (uint32_t)tb_last_accept(),
                  1);
    traffic(frames, frame_count, &next, tb_now() + 2000);
    tb_drain();
    tb_traffic_settle();
    check_reset_values();
    tb_check_stats();

    /* Again, now with a write in cycle 1 that lets packets through */
    tb_info("reset, then a write in cycle 1");
    traffic(frames, frame_count, &next, tb_now() + 1000);
    tb_bus_plain(1);
    tb_reset(1);
    tb_send_at(0, frames[2].data, frames[2].len, 0, 1);
    tb_write_both(ARD_REG_NOPOLICY_ACTION, ARD_NOPOLICY_FWD);
    tb_expect_u32("first write accepted at cycle",
                  (uint32_t)tb_last_accept(), 1);
    tb_bus_plain(0);
    traffic(frames, frame_count, &next, tb_now() + 2000);
    tb_drain();
    tb_check_stats();
    tb_frames_free(frames, frame_count);
}

/* Push a command on the design alone. The reset that follows discards it
 * on both sides. */
static void push_raw(unsigned opcode)
{
    tb_reg_write(ARD_REG_CMD_DATA(12), 0);
    tb_expect_u32("command push", tb_reg_write(ARD_REG_CMD_PUSH, opcode),
                  TB_RESP_OKAY);
}

/* Find a UDP packet that created a flow entry, which no later packet
 * can remove */
static const tb_pkt *first_udp_insert(void)
{
    for (int port = 0; port < TB_PORTS; port++) {
        for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
             pkt = pkt->next) {
            if (pkt->result.inserted && pkt->result.key.proto == 17) {
                return pkt;
            }
        }
    }
    return NULL;
}

static void query_both(const char *what, const ard_flow_key *key,
                       unsigned status)
{
    ard_flow_rsp rtl;
    ard_flow_rsp mdl;

    ard_flow_query(tb_rtl(), key, &rtl);
    ard_flow_query(tb_mdl(), key, &mdl);
    tb_expect_same_rsp(what, &rtl, &mdl, 1);
    tb_expect_u32(what, mdl.status, status);
}

TB_TEST(reset_state)
{
    ard_rule rules[MAX_RULES];
    unsigned count;
    tb_frame *frames;
    unsigned frame_count;
    unsigned next = 0;
    const tb_pkt *created;
    ard_flow_key key;
    uint64_t packets = 0;
    uint64_t bytes = 0;

    tb_set_budget(200000);
    count = tb_read_rules("rate.rules", rules, MAX_RULES);
    frame_count = tb_pcap_load("rate_min.pcap", &frames);
    tb_wait_init_done();
    tb_load_policy(rules, count, 0);

    /* Give the flow table, the counters and the statistics some state */
    traffic(frames, frame_count, &next, tb_now() + 3000);
    tb_drain();
    tb_check_counters(counted, counted_count);
    ard_cnt_read(tb_rtl(), 1, &packets, &bytes);
    created = first_udp_insert();
    if (created == NULL || packets == 0) {
        tb_fail("no flow created or no packet counted before the reset");
        tb_frames_free(frames, frame_count);
        return;
    }
    tb_flow_key(&created->result.key, &key);
    query_both("flow before the reset", &key, ARD_CS_DONE);
    tb_check_stats();
    tb_write_both(ARD_REG_IRQ_ENABLE, ARD_IRQ_MASK);
    tb_write_both(ARD_REG_TIMEOUT(8), 7000);
    tb_write_both(ARD_REG_TBL_ADDR, 5);

    /* Reset with nothing in flight, and a read and a beat in cycle 1 */
    tb_info("reset alone, with no traffic and no command");
    tb_reset(RESET_CYCLES);
    tb_send_at(1, frames[0].data, frames[0].len, 0, 1);
    tb_check_reg("STATUS", ARD_REG_STATUS, ~0u);
    tb_expect_u32("first read accepted at cycle", (uint32_t)tb_last_accept(),
                  1);
    check_reset_values();
    tb_wait_init_done();
    tb_check_counters(counted, counted_count);
    query_both("flow after the reset", &key, ARD_CS_NOT_FOUND);
    traffic(frames, frame_count, &next, tb_now() + 1000);
    tb_drain();
    tb_check_stats();

    /* Reset while records wait for the log, a table fill runs, and a
     * commit and a query wait behind it */
    tb_info("reset with the log held, a table fill and two commands pending");
    tb_set_log_backpressure(100);
    traffic(frames, frame_count, &next, tb_now() + 600);
    tb_reg_write(ARD_REG_TBL_SEL, ARD_T_PH0_SPORT | ARD_TBL_SEL_BANK);
    tb_reg_write(ARD_REG_TBL_ADDR, 0);
    tb_reg_write(ARD_REG_TBL_COUNT, ARD_PH0_PORT_DEPTH);
    tb_reg_write(ARD_REG_TBL_CMD, ARD_TBL_CMD_WRITE);
    push_raw(ARD_CMD_COMMIT);
    push_raw(ARD_CMD_FLOW_QUERY);
    traffic(frames, frame_count, &next, tb_now() + 300);
    {
        uint32_t status = 0;
        uint32_t busy = ARD_STATUS_TBL_BUSY | ARD_STATUS_COMMIT_PENDING;
        uint32_t discarded = 0;

        tb_reg_read(ARD_REG_STATUS, &status);
        tb_expect_u32("STATUS busy bits before the reset", status & busy,
                      busy);
        tb_reg_read(ARD_REG_STAT(ARD_STAT_LOG_DROP), &discarded);
        if (discarded == 0) {
            tb_fail("no log record discarded, so the log stores were not "
                    "full before the reset");
        }
    }
    tb_reset(RESET_CYCLES);

    /* Write the window in cycle 1, which would stall behind a fill that
     * survived the reset */
    tb_bus_plain(1);
    tb_send_at(0, frames[1].data, frames[1].len, 0, 1);
    tb_send_at(1, frames[2].data, frames[2].len, 0, 1);
    tb_write_both(ARD_REG_TBL_SEL, ARD_T_PH0_DPORT | ARD_TBL_SEL_BANK);
    tb_expect_u32("first write accepted at cycle",
                  (uint32_t)tb_last_accept(), 1);
    tb_bus_plain(0);
    tb_check_reg("STATUS", ARD_REG_STATUS, ~ARD_STATUS_INIT_DONE);
    tb_check_reg("CPL_COUNT", ARD_REG_CPL_COUNT, ~0u);
    tb_set_log_backpressure(0);
    traffic(frames, frame_count, &next, tb_now() + 2000);
    tb_drain();
    tb_wait_init_done();
    tb_check_reg("CPL_COUNT", ARD_REG_CPL_COUNT, ~0u);
    tb_check_stats();
    tb_frames_free(frames, frame_count);
}

/* A frame on each port and a read or a write, all accepted at cycle 1.
 * The write lets packets through while no policy is loaded. */
static void first_cycle_access(const tb_frame *frames, int write)
{
    tb_bus_plain(1);
    tb_send_at(0, frames[0].data, frames[0].len, 0, 1);
    tb_send_at(1, frames[1].data, frames[1].len, 0, 1);
    if (write) {
        tb_write_both(ARD_REG_NOPOLICY_ACTION, ARD_NOPOLICY_FWD);
    } else {
        tb_check_reg("ID", ARD_REG_ID, ~0u);
    }
    tb_expect_u32(write ? "first write accepted at cycle"
                        : "first read accepted at cycle",
                  (uint32_t)tb_last_accept(), 1);
    tb_bus_plain(0);
}

/* Rules, frames and the flow entry of the latest reset */
typedef struct short_run {
    ard_rule rules[MAX_RULES];
    unsigned rule_count;
    tb_frame *frames;
    unsigned frame_count;
    unsigned next;
    ard_flow_key key;
    int have_key;
} short_run;

/* Traffic after a reset, checked against the model with its statistics
 * and counters, and a flow entry: one that the traffic created under a
 * policy, or without one a host entry for a frame of the traffic. The
 * entry of the previous reset must be gone. */
static void checked_traffic(short_run *run, int policy)
{
    const tb_pkt *created;
    ard_key parsed;
    int rtl;
    int mdl;

    tb_wait_init_done();
    if (run->have_key) {
        query_both("flow from before the reset", &run->key,
                   ARD_CS_NOT_FOUND);
    }
    run->have_key = 0;
    if (policy) {
        tb_load_policy(run->rules, run->rule_count, 0);
    }
    traffic(run->frames, run->frame_count, &run->next, tb_now() + 2000);
    tb_drain();
    tb_check_stats();
    tb_check_counters(counted, counted_count);

    /* Take a flow of the traffic, or insert one */
    if (policy) {
        created = first_udp_insert();
        if (created == NULL) {
            tb_fail("no flow created by the traffic");
            return;
        }
        tb_flow_key(&created->result.key, &run->key);
    } else {
        unsigned state = 0;

        for (unsigned i = 0; i < run->frame_count && state == 0; i++) {
            tb_parse_frame(&run->frames[i], &parsed);
            if (parsed.proto == 6) {
                state = ARD_ST_ESTABLISHED;
            } else if (parsed.proto == 17) {
                state = ARD_ST_UDP_NEW;
            }
        }
        if (state == 0) {
            tb_fail("no TCP or UDP frame for a host entry");
            return;
        }
        tb_flow_key(&parsed, &run->key);
        rtl = ard_flow_insert(tb_rtl(), &run->key, state, 5000);
        mdl = ard_flow_insert(tb_mdl(), &run->key, state, 5000);
        tb_expect_same("host insert", rtl, mdl);
        tb_expect_u32("host insert status", (uint32_t)mdl, ARD_CS_DONE);
    }
    run->have_key = 1;
    query_both("flow after the reset", &run->key, ARD_CS_DONE);
}

/* Power-up reset of a few edges from random flop state, then resets of
 * one to three cycles in mid-traffic, each with an access in cycle 1.
 * Loading a policy takes about 400,000 cycles at the full table sizes,
 * so only the test of the one-edge power-up reset loads one. */
static void reset_short(unsigned powerup, int policy)
{
    static short_run run;

    tb_set_budget(60000);
    run.rule_count = tb_read_rules("rate.rules", run.rules, MAX_RULES);
    run.frame_count = tb_pcap_load("rate_min.pcap", &run.frames);
    tb_info("power-up reset of %u edges, access in cycle 1 by a %s",
            tb_powerup_edges(), powerup % 2 ? "write" : "read");
    first_cycle_access(run.frames, powerup % 2);
    tb_expect_u32("edges of the power-up reset", tb_powerup_edges(),
                  powerup);
    check_reset_values();
    checked_traffic(&run, policy);

    for (unsigned length = 1; length <= SHORT_RESETS; length++) {
        int write = (powerup + length) % 2;

        tb_info("reset of %u cycles in mid-traffic, then a %s in cycle 1",
                length, write ? "write" : "read");
        traffic(run.frames, run.frame_count, &run.next, tb_now() + 1000);
        tb_reset(length);
        first_cycle_access(run.frames, write);
        check_reset_values();
        checked_traffic(&run, 0);
    }
    tb_frames_free(run.frames, run.frame_count);
}

TB_TEST(reset_short1)
{
    reset_short(1, 1);
}

TB_TEST(reset_edge1)
{
    reset_short(1, 0);
}

TB_TEST(reset_short2)
{
    reset_short(2, 0);
}

TB_TEST(reset_short3)
{
    reset_short(3, 0);
}
