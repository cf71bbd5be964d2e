/* Random rule sets against the linear first-match search */

#include <stdlib.h>
#include <string.h>

#include "tb_check.h"

#define SETS 3
#define MAX_RULES 300
#define FRAMES_PER_SET 1200
#define COMPILE_TRIES 8
#define POOL 12

static const unsigned set_sizes[SETS] = {16, 100, MAX_RULES};
static const uint8_t protocols[] = {ARD_PROTO_TCP, ARD_PROTO_UDP,
                                    ARD_PROTO_ICMP, ARD_PROTO_ICMPV6, 47};

/* Range ends, few enough that the port classes stay within the tables */
static const uint16_t port_bounds[] = {0,    1,     22,    53,    80,
                                       443,  1023,  1024,  8080,  32767,
                                       49152, 65534, 65535};

/* Keys of the capture, to draw prefixes and ports that packets carry */
static ard_key *keys;

static void parse_frames(const tb_frame *frames, unsigned count)
{
    keys = calloc(count, sizeof *keys);
    for (unsigned i = 0; i < count; i++) {
        tb_parse_frame(&frames[i], &keys[i]);
    }
}

static void random_prefix(ard_prefix *prefix, const ard_key *key, int source)
{
    unsigned pick = tb_rand_range(0, 9);

    memset(prefix, 0, sizeof *prefix);
    prefix->fam = key->fam;
    memcpy(prefix->addr, source ? key->src : key->dst, 16);
    if (pick < 2) {
        prefix->len = 0;
    } else if (pick < 3) {
        prefix->len = 1;
    } else if (key->fam) {
        prefix->len = 1 + tb_rand_range(16, 128);
    } else {
        prefix->len = 1 + tb_rand_range(8, 32);
    }
    *prefix = ard_prefix_normal(prefix);
}

static void random_ports(uint16_t *low, uint16_t *high, uint16_t port)
{
    unsigned pick = tb_rand_range(0, 9);
    unsigned last = sizeof port_bounds / sizeof port_bounds[0] - 1;

    if (pick < 5) {
        *low = 0;
        *high = 65535;
    } else if (pick < 6) {
        *low = port;
        *high = port;
    } else {
        uint16_t a = port_bounds[tb_rand_range(0, last)];
        uint16_t b = port_bounds[tb_rand_range(0, last)];

        *low = a < b ? a : b;
        *high = a < b ? b : a;
    }
}

/* Each set draws its fields from small pools, as real policies reuse a
 * few networks and services; fully random fields make class products
 * that no table holds */
static ard_prefix src_pool[POOL];
static ard_prefix dst_pool[POOL];
static uint16_t sport_pool[POOL][2];
static uint16_t dport_pool[POOL][2];

static void random_pools(unsigned key_count)
{
    for (unsigned i = 0; i < POOL; i++) {
        const ard_key *key = &keys[tb_rand_range(0, key_count - 1)];

        random_prefix(&src_pool[i], key, 1);
        random_prefix(&dst_pool[i], key, 0);
        random_ports(&sport_pool[i][0], &sport_pool[i][1], key->sport);
        random_ports(&dport_pool[i][0], &dport_pool[i][1], key->dport);
    }
}

static void random_rules(ard_rule *rules, unsigned count, unsigned key_count)
{
    random_pools(key_count);
    for (unsigned i = 0; i < count; i++) {
        const ard_key *key = &keys[tb_rand_range(0, key_count - 1)];
        ard_rule *rule = &rules[i];
        unsigned sport = tb_rand_range(0, POOL / 2 - 1);
        unsigned dport = tb_rand_range(0, POOL / 2 - 1);

        memset(rule, 0, sizeof *rule);
        rule->src = src_pool[tb_rand_range(0, POOL - 1)];
        rule->dst = dst_pool[tb_rand_range(0, POOL - 1)];
        rule->sport_lo = sport_pool[sport][0];
        rule->sport_hi = sport_pool[sport][1];
        rule->dport_lo = dport_pool[dport][0];
        rule->dport_hi = dport_pool[dport][1];
        if (tb_rand_range(0, 9) < 3) {
            rule->proto_any = 1;
        } else if (tb_rand_range(0, 1) == 0) {
            rule->proto = key->proto;
        } else {
            rule->proto = protocols[tb_rand_range(0, sizeof protocols - 1)];
        }
        rule->action = tb_rand_range(ARD_ACT_DENY, ARD_ACT_CHECK);
    }
}

TB_TEST(rules)
{
    static ard_rule rules[MAX_RULES];
    unsigned rule_ids[MAX_RULES];
    unsigned frame_count;
    tb_frame *frames;

    tb_set_budget(3000000);
    frame_count = tb_pcap_load("random_keys.pcap", &frames);
    parse_frames(frames, frame_count);
    tb_wait_init_done();

    for (unsigned set = 0; set < SETS; set++) {
        unsigned count = set_sizes[set];
        unsigned first = tb_rand_range(0, frame_count - FRAMES_PER_SET);
        uint32_t default_action = tb_rand_range(0, 3);
        uint32_t exc_action = (uint32_t)tb_rand() & 0xFFFF;

        ard_tables tables;
        char reason[160];
        unsigned tries = 0;
        unsigned flags = tb_rand_range(0, 1) ? ARD_REVALIDATE : 0;

        /* The compiler may refuse a random set whose classes do not fit,
         * as the specification allows; draw again then */
        do {
            random_rules(rules, count, frame_count);
            if (ard_compile(rules, count, &tables, reason, sizeof reason) ==
                0) {
                break;
            }
            tb_info("rule set %u refused by the compiler: %s", set, reason);
        } while (++tries < COMPILE_TRIES);
        if (tries == COMPILE_TRIES) {
            tb_fail("no rule set of %u rules compiled in %u draws", count,
                    tries);
            break;
        }
        tb_info("rule set %u: %u rules, default action %u", set, count,
                default_action);
        tb_load_rules(rules, count, &tables);
        ard_tables_free(&tables);
        tb_expect_same("commit", ard_commit(tb_rtl(), flags),
                       ard_commit(tb_mdl(), flags));
        tb_write_both(ARD_REG_DEFAULT_ACTION, default_action);
        tb_write_both(ARD_REG_EXC_ACTION, exc_action);

        /* Random frames on the ports their MACs name, near line rate */
        for (unsigned i = first; i < first + FRAMES_PER_SET; i++) {
            int port = tb_frame_port(&frames[i]);

            tb_send(port, frames[i].data, frames[i].len, 0, NULL);
            if (tb_port_next_start(port) - tb_now() > 2000) {
                tb_wait(1000);
            }
        }
        tb_drain();

        for (unsigned i = 0; i < count; i++) {
            rule_ids[i] = i;
        }
        tb_check_counters(rule_ids, count);
    }
    tb_check_stats();
    free(keys);
    tb_frames_free(frames, frame_count);
}
