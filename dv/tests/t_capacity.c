/* Full RFC rule capacity */

#include <stdlib.h>
#include <string.h>

#include "tb_check.h"

#define RULES 4096
#define PACKETS 1200
#define ADDRESS_POOL 48
#define SERVICES 10
#define COMPILE_TRIES 4
#define LAST_RULE_TRIES 200
#define KEY_TRIES 12
#define MIN_DISTINCT 200
#define MIN_FRAME 64
#define ETHER_BYTES 14
#define PAYLOAD_BYTES 16

/* Source and destination prefixes by family */
static ard_prefix src_pool[2][ADDRESS_POOL];
static ard_prefix dst_pool[2][ADDRESS_POOL];

/* Services: protocol and port ranges, as in a real policy */
typedef struct service {
    unsigned proto;
    unsigned proto_any;
    uint16_t sport_lo;
    uint16_t sport_hi;
    uint16_t dport_lo;
    uint16_t dport_hi;
} service;

static const service services[SERVICES] = {
    {ARD_PROTO_TCP, 0, 1024, 65535, 80, 80},
    {ARD_PROTO_TCP, 0, 1024, 65535, 443, 443},
    {ARD_PROTO_TCP, 0, 0, 65535, 22, 22},
    {ARD_PROTO_TCP, 0, 0, 65535, 8000, 8999},
    {ARD_PROTO_UDP, 0, 0, 65535, 53, 53},
    {ARD_PROTO_UDP, 0, 49152, 65535, 5000, 5999},
    {ARD_PROTO_ICMP, 0, 0, 65535, 0, 65535},
    {ARD_PROTO_ICMPV6, 0, 0, 65535, 0, 65535},
    {47, 0, 0, 65535, 0, 65535},
    {0, 1, 0, 65535, 1024, 2047},
};

static const unsigned ipv4_lengths[] = {8, 12, 16, 20, 24, 28, 32};
static const unsigned ipv6_lengths[] = {16, 32, 48, 56, 64, 96, 128};

static void random_address(uint8_t *addr, unsigned fam)
{
    memset(addr, 0, 16);
    for (unsigned i = 0; i < (fam ? 16u : 4u); i++) {
        addr[i] = (uint8_t)tb_rand();
    }
}

static void random_prefix(ard_prefix *prefix, unsigned fam, unsigned index)
{
    unsigned pick = tb_rand_range(0, 6);

    memset(prefix, 0, sizeof *prefix);
    prefix->fam = fam;
    random_address(prefix->addr, fam);

    /* Keep one family-wide entry per pool, so later rules are shadowed
     * by earlier ones now and then */
    if (index == 0) {
        prefix->len = 1;
    } else if (fam) {
        prefix->len = 1 + ipv6_lengths[pick];
    } else {
        prefix->len = 1 + ipv4_lengths[pick];
    }
    *prefix = ard_prefix_normal(prefix);
}

static void random_pools(void)
{
    for (unsigned fam = 0; fam < 2; fam++) {
        for (unsigned i = 0; i < ADDRESS_POOL; i++) {
            random_prefix(&src_pool[fam][i], fam, i);
            random_prefix(&dst_pool[fam][i], fam, i);
        }
    }
}

static void random_rule(ard_rule *rule)
{
    unsigned fam = tb_rand_range(0, 1);
    const service *use = &services[tb_rand_range(0, SERVICES - 1)];

    memset(rule, 0, sizeof *rule);
    rule->src = src_pool[fam][tb_rand_range(0, ADDRESS_POOL - 1)];
    rule->dst = dst_pool[fam][tb_rand_range(0, ADDRESS_POOL - 1)];
    rule->proto = use->proto;
    rule->proto_any = use->proto_any;
    rule->sport_lo = use->sport_lo;
    rule->sport_hi = use->sport_hi;
    rule->dport_lo = use->dport_lo;
    rule->dport_hi = use->dport_hi;
    rule->action = tb_rand_range(ARD_ACT_DENY, ARD_ACT_CHECK);
}

/* Address inside a prefix, with random bits below its length */
static void address_in(const ard_prefix *prefix, uint8_t *addr)
{
    unsigned bits = prefix->len ? prefix->len - 1 : 0;
    unsigned bytes = prefix->fam ? 16 : 4;

    memset(addr, 0, 16);
    for (unsigned i = 0; i < bytes; i++) {
        uint8_t mask;

        if (bits >= 8 * (i + 1)) {
            mask = 0xFF;
        } else if (bits <= 8 * i) {
            mask = 0;
        } else {
            mask = (uint8_t)(0xFF << (8 * (i + 1) - bits));
        }
        addr[i] = (uint8_t)((prefix->addr[i] & mask) |
                            ((uint8_t)tb_rand() & (uint8_t)~mask));
    }
}

static uint16_t port_in(uint16_t low, uint16_t high)
{
    return (uint16_t)tb_rand_range(low, high);
}

/* Key of a packet that falls inside every field of a rule */
static void key_in(const ard_rule *rule, ard_key *key)
{
    memset(key, 0, sizeof *key);
    key->fam = rule->src.fam;
    address_in(&rule->src, key->src);
    address_in(&rule->dst, key->dst);
    key->proto = (uint8_t)rule->proto;
    if (rule->proto_any) {
        key->proto = tb_rand_range(0, 1) ? ARD_PROTO_TCP : ARD_PROTO_UDP;
    }
    if (key->proto == ARD_PROTO_TCP || key->proto == ARD_PROTO_UDP) {
        key->sport = port_in(rule->sport_lo, rule->sport_hi);
        key->dport = port_in(rule->dport_lo, rule->dport_hi);
    } else if ((key->fam == 0 && key->proto == ARD_PROTO_ICMP) ||
               (key->fam == 1 && key->proto == ARD_PROTO_ICMPV6)) {
        /* Send echo requests, whose identifier is the source port */
        key->dport = key->fam ? 128u << 8 : 8u << 8;
        key->sport = (uint16_t)tb_rand();
    }
}

/* First rule whose fields a drawn key of the given rule meets, or -1 */
static int key_for_rule(const ard_rule *rules, unsigned count,
                        unsigned target, ard_key *key)
{
    for (unsigned tries = 0; tries < KEY_TRIES; tries++) {
        ard_match match;

        key_in(&rules[target], key);
        match = ard_classify_linear(rules, count, NULL, 0, key);
        if (match.match && match.rule == target) {
            return 0;
        }
    }
    return -1;
}

static void put16(uint8_t *data, unsigned value)
{
    data[0] = (uint8_t)(value >> 8);
    data[1] = (uint8_t)value;
}

/* Ethernet, IP and L4 headers of a key, padded to the minimum frame */
static unsigned build_frame(const ard_key *key, int port, uint8_t *data)
{
    unsigned ip_bytes = key->fam ? 40 : 20;
    unsigned l4_bytes;
    unsigned l4;
    unsigned len;

    /* Size the L4 part */
    if (key->proto == ARD_PROTO_TCP) {
        l4_bytes = 20 + PAYLOAD_BYTES;
    } else {
        l4_bytes = 8 + PAYLOAD_BYTES;
    }
    len = ETHER_BYTES + ip_bytes + l4_bytes;
    if (len < MIN_FRAME) {
        len = MIN_FRAME;
    }
    memset(data, 0, len);

    /* Write the Ethernet header */
    data[5] = (uint8_t)(2 - port);
    data[11] = (uint8_t)(1 + port);
    data[0] = data[6] = 0x02;

    /* Write the IP header */
    if (key->fam) {
        put16(&data[12], 0x86DD);
        data[14] = 0x60;
        put16(&data[18], l4_bytes);
        data[20] = key->proto;
        data[21] = 64;
        memcpy(&data[22], key->src, 16);
        memcpy(&data[38], key->dst, 16);
    } else {
        put16(&data[12], 0x0800);
        data[14] = 0x45;
        put16(&data[16], ip_bytes + l4_bytes);
        put16(&data[20], 0x4000);
        data[22] = 64;
        data[23] = key->proto;
        memcpy(&data[26], key->src, 4);
        memcpy(&data[30], key->dst, 4);
    }
    l4 = ETHER_BYTES + ip_bytes;

    /* Write the L4 header */
    if (key->proto == ARD_PROTO_TCP) {
        put16(&data[l4], key->sport);
        put16(&data[l4 + 2], key->dport);
        put16(&data[l4 + 4], (unsigned)tb_rand());
        data[l4 + 12] = 5 << 4;
        data[l4 + 13] = 1u << ARD_TCP_SYN;
        put16(&data[l4 + 14], 65535);
    } else if (key->proto == ARD_PROTO_UDP) {
        put16(&data[l4], key->sport);
        put16(&data[l4 + 2], key->dport);
        put16(&data[l4 + 4], l4_bytes);
    } else {
        put16(&data[l4], key->dport);
        put16(&data[l4 + 4], key->sport);
    }
    return len;
}

/* A rule set of the full size that the compiler takes and whose last
 * rule a packet can reach */
static int build_rules(ard_rule *rules, ard_tables *tables)
{
    char reason[256];
    ard_key key;

    for (unsigned set = 0; set < COMPILE_TRIES; set++) {
        unsigned tries = 0;

        random_pools();
        for (unsigned i = 0; i < RULES; i++) {
            random_rule(&rules[i]);
        }

        /* Draw the last rule again while earlier rules hide it */
        while (key_for_rule(rules, RULES, RULES - 1, &key) != 0) {
            if (++tries == LAST_RULE_TRIES) {
                break;
            }
            random_rule(&rules[RULES - 1]);
        }
        if (tries == LAST_RULE_TRIES) {
            tb_info("rule set %u: rule %u stays shadowed, drawing again", set,
                    RULES - 1);
            continue;
        }

        if (ard_compile(rules, RULES, tables, reason, sizeof reason) == 0) {
            return 0;
        }
        tb_info("rule set %u refused by the compiler: %s", set, reason);
    }
    return -1;
}

TB_TEST(capacity)
{
    static ard_rule rules[RULES];
    static uint8_t hit[RULES];
    static uint8_t frame[ARD_MAX_FRAME];
    unsigned actions[4] = {0, 0, 0, 0};
    unsigned families[2] = {0, 0};
    unsigned sent = 0;
    unsigned unreachable = 0;
    unsigned checked = 0;
    unsigned matched = 0;
    unsigned distinct = 0;
    unsigned lowest = RULES;
    unsigned highest = 0;
    ard_tables tables;

    tb_set_budget(1500000);
    tb_wait_init_done();

    /* Build and compile the rule set */
    if (build_rules(rules, &tables) != 0) {
        tb_fail("no rule set of %u rules compiled in %u draws", RULES,
                COMPILE_TRIES);
        return;
    }
    for (unsigned i = 0; i < RULES; i++) {
        actions[rules[i].action]++;
        families[rules[i].src.fam]++;
    }
    tb_info("%u rules compiled: %u IPv4 and %u IPv6, actions deny %u "
            "allow %u create %u check %u",
            RULES, families[0], families[1], actions[ARD_ACT_DENY],
            actions[ARD_ACT_ALLOW], actions[ARD_ACT_CREATE],
            actions[ARD_ACT_CHECK]);
    tb_info("classes: %u src labels, %u dst labels, %u sport, %u dport, "
            "%u proto, T1 %u, T2 %u",
            tables.src_labels, tables.dst_labels, tables.sport_classes,
            tables.dport_classes, tables.proto_classes, tables.t1_classes,
            tables.t2_classes);

    /* Load both backends and commit */
    tb_info("loading %u rules into the shadow bank", RULES);
    tb_load_rules(rules, RULES, &tables);
    ard_tables_free(&tables);
    tb_expect_same("commit", ard_commit(tb_rtl(), 0),
                   ard_commit(tb_mdl(), 0));
    tb_write_both(ARD_REG_DEFAULT_ACTION, ARD_ACT_DENY);
    tb_info("rule set committed");

    /* Send packets aimed at rules spread over the index range. The first
     * and last targets are rules 0 and 4095. */
    for (unsigned k = 0; k < PACKETS; k++) {
        unsigned target = (unsigned)((uint64_t)k * (RULES - 1) / (PACKETS - 1));
        int port = (int)(k & 1);
        ard_key key;
        unsigned len;

        /* Take the next rule up that a packet can reach */
        while (target < RULES &&
               key_for_rule(rules, RULES, target, &key) != 0) {
            unreachable++;
            target++;
        }
        if (target == RULES) {
            continue;
        }

        len = build_frame(&key, port, frame);
        tb_send(port, frame, len, 0, NULL);
        sent++;
        if (tb_port_next_start(port) - tb_now() > 2000) {
            tb_wait(1000);
        }
        if (sent % 200 == 0) {
            tb_info("%u packets queued, latest aimed at rule %u", sent,
                    target);
        }
    }
    tb_info("%u packets queued, %u draws fell on a shadowed rule", sent,
            unreachable);
    tb_drain();

    /* Count the rules that the model's classification saw hit */
    for (int port = 0; port < TB_PORTS; port++) {
        for (tb_pkt *pkt = tb_port_packets(port); pkt; pkt = pkt->next) {
            ard_match linear;
            ard_key key;

            checked++;
            if (!pkt->result.classified || !pkt->result.cls.match) {
                continue;
            }
            matched++;
            tb_parse_frame(&(tb_frame){pkt->data, pkt->len}, &key);
            linear = ard_classify_linear(rules, RULES, NULL, 0, &key);
            if (!linear.match || linear.rule != pkt->result.cls.rule) {
                tb_fail("packet %u of port %d: classified as rule %u, "
                        "linear search gives rule %u",
                        pkt->index, port, pkt->result.cls.rule,
                        linear.match ? linear.rule : ARD_RULE_NONE);
            }
            if (pkt->result.cls.rule < RULES &&
                !hit[pkt->result.cls.rule]) {
                hit[pkt->result.cls.rule] = 1;
                distinct++;
                if (pkt->result.cls.rule < lowest) {
                    lowest = pkt->result.cls.rule;
                }
                if (pkt->result.cls.rule > highest) {
                    highest = pkt->result.cls.rule;
                }
            }
        }
    }
    tb_info("%u packets checked, %u matched a rule, %u distinct rules hit "
            "(lowest %u, highest %u)",
            checked, matched, distinct, lowest, highest);

    /* Check the spread */
    tb_expect_u32("packets checked", checked, sent);
    if (sent < 1000) {
        tb_fail("only %u packets sent", sent);
    }
    if (!hit[RULES - 1]) {
        tb_fail("rule %u was never hit", RULES - 1);
    }
    if (distinct < MIN_DISTINCT) {
        tb_fail("only %u distinct rules hit, %u needed", distinct,
                MIN_DISTINCT);
    }
    tb_check_stats();
}
