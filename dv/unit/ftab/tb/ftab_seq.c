/* Flow-table test sequences */

#include "ftab_seq.h"

#include <stdio.h>
#include <string.h>

#define FIN (1u << ARD_TCP_FIN)
#define SYN (1u << ARD_TCP_SYN)
#define RST (1u << ARD_TCP_RST)
#define PSH (1u << ARD_TCP_PSH)
#define ACK (1u << ARD_TCP_ACK)
#define ORIG FTAB_FROM_ORIG
#define RESP FTAB_FROM_RESP
#define AUTO FTAB_AUTO

/* Common set-up */

static int new_flow(ftab_gen *g, unsigned fam, unsigned proto)
{
    ard_flow_key key;

    ftab_keys_random(fam, proto, &g->rand, &key);
    return ftab_gen_flow(g, &key);
}

/* Exact rules for both directions of a flow */
static void flow_rules(ftab_gen *g, int flow, unsigned orig_action,
                       unsigned resp_action)
{
    ftab_flow *f = &g->flows[flow];

    f->rule_id[ORIG] = ftab_gen_rule_exact(g, flow, ORIG, orig_action);
    f->action[ORIG] = orig_action;
    f->rule_id[RESP] = ftab_gen_rule_exact(g, flow, RESP, resp_action);
    f->action[RESP] = resp_action;
}

/* A packet that the parser turns into an exception, a fragment or a
 * protocol without flow state */
static uint64_t odd_packet(ftab_gen *g, unsigned port, uint64_t slot,
                           int flow, unsigned which)
{
    ftab_pkt pkt;
    const char *note = "";

    ftab_gen_endpoint(&g->flows[flow], ORIG, &pkt);
    pkt.paylen = 16;
    switch (which % 5) {
    case 0:
        pkt.exc = FTAB_EXC_NON_IP;
        note = "not IP";
        break;
    case 1:
        pkt.exc = FTAB_EXC_MAC_ERROR;
        note = "MAC error";
        break;
    case 2:
        pkt.frag = 1;
        note = "non-first fragment";
        break;
    case 3:
        pkt.proto = 47;
        note = "GRE";
        break;
    default:
        pkt.proto = pkt.fam ? ARD_PROTO_ICMPV6 : ARD_PROTO_ICMP;
        pkt.sport = 0;
        pkt.dport = pkt.fam ? 1u << 8 : 3u << 8;
        note = "ICMP other than echo";
        break;
    }
    return ftab_gen_send(g, port, slot, &pkt, flow, note);
}

/* Smoke test: one of each protocol through its life */

static void seq_basic(ftab_gen *g)
{
    uint64_t t = g->start;
    int tcp4 = new_flow(g, 0, ARD_PROTO_TCP);
    int udp4 = new_flow(g, 0, ARD_PROTO_UDP);
    int icmp4 = new_flow(g, 0, ARD_PROTO_ICMP);
    int tcp6 = new_flow(g, 1, ARD_PROTO_TCP);
    int icmp6 = new_flow(g, 1, ARD_PROTO_ICMPV6);
    int flow;
    unsigned i;

    for (flow = 0; flow < (int)g->flow_count; flow++)
        flow_rules(g, flow, ARD_ACT_CREATE, ARD_ACT_CHECK);

    /* Packets before the first commit get the no-policy action */
    ftab_gen_datagram(g, 0, t, udp4, ORIG, 20, "before any policy");
    ftab_gen_datagram(g, 1, t, icmp4, ORIG, 8, "before any policy");
    t = ftab_gen_commit(g, 0, t + 12) + 60;

    /* TCP over IPv4, open, data and close */
    t = ftab_gen_tcp(g, 0, t, tcp4, ORIG, SYN, AUTO, AUTO, 0, "SYN");
    t = ftab_gen_tcp(g, 1, t + 9, tcp4, RESP, SYN | ACK, AUTO, AUTO, 0,
                     "SYN+ACK");
    t = ftab_gen_tcp(g, 0, t + 9, tcp4, ORIG, ACK, AUTO, AUTO, 0, "ACK");
    t = ftab_gen_tcp(g, 0, t + 9, tcp4, ORIG, ACK | PSH, AUTO, AUTO, 100,
                     "data");
    t = ftab_gen_tcp(g, 1, t + 9, tcp4, RESP, ACK | PSH, AUTO, AUTO, 40,
                     "data");
    t = ftab_gen_tcp(g, 0, t + 9, tcp4, ORIG, FIN | ACK, AUTO, AUTO, 0,
                     "FIN");
    t = ftab_gen_tcp(g, 1, t + 9, tcp4, RESP, FIN | ACK, AUTO, AUTO, 0,
                     "FIN");
    t = ftab_gen_tcp(g, 0, t + 9, tcp4, ORIG, ACK, AUTO, AUTO, 0,
                     "last ACK");
    t = ftab_gen_tcp(g, 1, t + 9, tcp4, RESP, ACK, AUTO, AUTO, 0,
                     "last ACK");

    /* UDP and echo */
    t = ftab_gen_datagram(g, 0, t + 9, udp4, ORIG, 20, "first datagram");
    t = ftab_gen_datagram(g, 1, t + 9, udp4, RESP, 30, "reply");
    t = ftab_gen_datagram(g, 0, t + 9, udp4, ORIG, 20, "datagram");
    t = ftab_gen_datagram(g, 1, t + 9, icmp4, ORIG, 8, "echo request");
    t = ftab_gen_datagram(g, 0, t + 9, icmp4, RESP, 8, "echo reply");
    t = ftab_gen_datagram(g, 0, t + 9, icmp6, ORIG, 8, "echo request");
    t = ftab_gen_datagram(g, 1, t + 9, icmp6, RESP, 8, "echo reply");

    /* TCP over IPv6 in back-to-back slots */
    t = ftab_gen_tcp(g, 0, t + 9, tcp6, ORIG, SYN, AUTO, AUTO, 0, "SYN");
    t = ftab_gen_tcp(g, 1, t, tcp6, RESP, SYN | ACK, AUTO, AUTO, 0,
                     "SYN+ACK");
    t = ftab_gen_tcp(g, 0, t, tcp6, ORIG, ACK, AUTO, AUTO, 0, "ACK");
    t = ftab_gen_tcp(g, 1, t, tcp6, RESP, ACK | PSH, AUTO, AUTO, 12, "data");

    /* Stateless and exception packets */
    for (i = 0; i < 10; i++)
        t = odd_packet(g, i & 1, t + 1, (int)i % 5, i);

    /* Host view of each flow, then a delete */
    for (flow = 0; flow < (int)g->flow_count; flow++)
        t = ftab_gen_host(g, FTAB_OP_QUERY, flow, NULL, 0, 0, 0, t + 3,
                          "query");
    t = ftab_gen_host(g, FTAB_OP_DELETE, udp4, NULL, 0, 0, 0, t, "delete");
    t = ftab_gen_host(g, FTAB_OP_QUERY, udp4, NULL, 0, 0, 0, t, "query");
    t = ftab_gen_datagram(g, 1, t, udp4, RESP, 30, "reply after delete");
    ftab_ref_finish(t + 30);
}

/* Expiry at the boundary: now - SEEN equal to the timeout is live and
 * one microsecond more is not, also when a hit lands next to it */

static void short_timeouts(ftab_cfg *cfg)
{
    unsigned i;

    for (i = 0; i < ARD_NUM_TIMEOUTS; i++)
        cfg->timeouts[i] = 1000;
    cfg->timeouts[ARD_ST_UDP_REPLIED - 1] = 2000;
    cfg->timeouts[ARD_ST_ICMP_REPLIED - 1] = 2000;
}

/* Crafted TCP flows that share all four candidate buckets */
static unsigned shared_flows(ftab_gen *g, unsigned fam, unsigned proto,
                             unsigned count, int *flows)
{
    ard_flow_key base;
    ard_flow_key keys[64];
    unsigned i;

    ftab_keys_random(fam, proto, &g->rand, &base);
    if (count > 64 || ftab_keys_share(&base, FTAB_SHARE_ALL, g->cfg.salt0,
                                      g->cfg.salt1, &g->rand, keys, count)) {
        printf("ftab_seq: could not find %u keys sharing their buckets\n",
               count);
        return 0;
    }
    for (i = 0; i < count; i++)
        flows[i] = ftab_gen_flow(g, &keys[i]);
    return count;
}

static uint64_t handshake(ftab_gen *g, uint64_t t, int flow, unsigned port)
{
    t = ftab_gen_tcp(g, port, t, flow, ORIG, SYN, AUTO, AUTO, 0, "SYN");
    t = ftab_gen_tcp(g, port ^ 1, t + 1, flow, RESP, SYN | ACK, AUTO, AUTO,
                     0, "SYN+ACK");
    return ftab_gen_tcp(g, port, t + 1, flow, ORIG, ACK, AUTO, AUTO, 0,
                        "ACK");
}

static void seq_expiry(ftab_gen *g)
{
    int udp[10];
    int tcp[2];
    int full[34];
    int host[2];
    uint32_t t0;
    uint64_t c;
    uint64_t b;
    unsigned i;

    for (i = 0; i < 10; i++) {
        udp[i] = new_flow(g, i & 1, ARD_PROTO_UDP);
        flow_rules(g, udp[i], ARD_ACT_CREATE,
                   i == 7 ? ARD_ACT_DENY : ARD_ACT_CHECK);
    }
    for (i = 0; i < 2; i++) {
        tcp[i] = new_flow(g, 0, ARD_PROTO_TCP);
        flow_rules(g, tcp[i], ARD_ACT_CREATE, ARD_ACT_CHECK);
    }
    shared_flows(g, 0, ARD_PROTO_TCP, 34, full);
    for (i = 0; i < 2; i++) {
        host[i] = new_flow(g, 0, ARD_PROTO_UDP);
        flow_rules(g, host[i], ARD_ACT_CHECK, ARD_ACT_CHECK);
    }
    ftab_gen_rule_proto(g, ARD_PROTO_TCP, ARD_ACT_CREATE);
    ftab_gen_commit(g, 0, g->start + 3);

    /* Entries seen at t0, and udp[7] at t0 + 1 */
    t0 = ftab_gen_now(g, g->start) + 2;
    c = ftab_gen_us_slot(g, t0, 0);
    for (i = 0; i < 10; i++) {
        if (i != 7)
            c = ftab_gen_datagram(g, i & 1, c, udp[i], ORIG, 10, "create");
    }
    for (i = 0; i < 2; i++)
        c = handshake(g, c + 1, tcp[i], i);
    for (i = 0; i < 32; i++)
        c = ftab_gen_tcp(g, i & 1, c + 1, full[i], ORIG, SYN, AUTO, AUTO, 0,
                         "SYN into the shared buckets");
    for (i = 0; i < 2; i++)
        ftab_gen_host(g, FTAB_OP_INSERT, host[i], NULL, ARD_ST_UDP_NEW, 1000,
                      77, c + 1, "insert with 1000 us");
    c = ftab_gen_us_slot(g, t0 + 1, 0);
    ftab_gen_datagram(g, 1, c, udp[7], ORIG, 10, "create");

    /* now - SEEN = timeout: every entry still live */
    c = ftab_gen_us_slot(g, t0 + 1000, 0);
    c = ftab_gen_datagram(g, 0, c, udp[0], ORIG, 10, "hit at the timeout");
    c = ftab_gen_datagram(g, 1, c, udp[1], RESP, 10, "reply at the timeout");
    c = ftab_gen_tcp(g, 0, c, tcp[0], ORIG, ACK | PSH, AUTO, AUTO, 20,
                     "data at the timeout");
    c = ftab_gen_tcp(g, 1, c, full[32], ORIG, SYN, AUTO, AUTO, 0,
                     "SYN while the shared buckets are full");
    c = ftab_gen_datagram(g, 0, c, host[0], ORIG, 10,
                          "hit on a host entry at the timeout");
    ftab_gen_host(g, FTAB_OP_QUERY, udp[2], NULL, 0, 0, 0, c,
                  "query at the timeout");

    /* Hit in the last slot of a microsecond and the first of the next */
    b = ftab_gen_us_cycle(g, t0 + 1001);
    ftab_gen_datagram(g, 1, b - 2, udp[3], RESP, 10,
                      "reply that refreshes SEEN at the timeout");
    ftab_gen_datagram(g, 0, b, udp[3], ORIG, 10,
                      "hit one microsecond later, needs the refreshed SEEN");
    ftab_gen_datagram(g, 1, b + 1, udp[4], ORIG, 10,
                      "one microsecond past the timeout");
    ftab_gen_datagram(g, 0, b + 3, udp[5], RESP, 10,
                      "reply one microsecond past the timeout");
    ftab_gen_tcp(g, 1, b + 4, tcp[1], ORIG, ACK | PSH, AUTO, AUTO, 20,
                 "data one microsecond past the timeout");
    ftab_gen_tcp(g, 0, b + 6, full[33], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN when the shared buckets have expired");
    ftab_gen_tcp(g, 1, b + 7, full[32], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN again when the shared buckets have expired");
    ftab_gen_tcp(g, 0, b + 9, full[0], ORIG, ACK, AUTO, AUTO, 0,
                 "ACK on an expired entry");
    ftab_gen_datagram(g, 1, b + 10, host[1], ORIG, 10,
                      "host entry one microsecond past its timeout");
    ftab_gen_host(g, FTAB_OP_QUERY, udp[6], NULL, 0, 0, 0, b + 11,
                  "query one microsecond past the timeout");

    /* A dropped packet does not refresh SEEN */
    b = ftab_gen_us_cycle(g, t0 + 1002);
    ftab_gen_datagram(g, 1, b - 2, udp[7], RESP, 10,
                      "denied reply at the timeout");
    ftab_gen_datagram(g, 0, b, udp[7], ORIG, 10,
                      "one microsecond later, after a denied reply");
    ftab_ref_finish(b + 200);
}

/* One flow in consecutive slots of both ports and the maintenance slot */

/* First port-0 slot at or after t with both ports free */
static uint64_t round_at(ftab_gen *g, uint64_t t)
{
    if (t < g->port_free[0])
        t = g->port_free[0];
    if (t + 1 < g->port_free[1])
        t = g->port_free[1] - 1;
    return ftab_slot_at(t, ARD_SLOT_PORT0);
}

/* First maintenance slot at or after t where a host command may go */
static uint64_t host_at(ftab_gen *g, uint64_t t)
{
    if (t < g->host_free)
        t = g->host_free;
    return ftab_slot_at(t, ARD_SLOT_MAINT);
}

#define DISTANCES 30
#define REMOVED_PROXIED 6

/* A cookie ACK makes a proxied entry (P2), an RST from C removes it in the
 * next slot, a host insert makes a fresh entry with the server as
 * originator, and two SYN+ACKs from C follow in the next port slots. The
 * first fills its record and sets the server's MAXEND from its own ACK, not
 * translated, and the second is checked against that MAXEND. */
static uint64_t removed_proxied(ftab_gen *g, uint64_t c, int flow)
{
    ftab_flow *f = &g->flows[flow];
    ard_flow_key server_key = f->key;
    ftab_pkt syn;
    uint32_t isn = (uint32_t)ard_rand_next(&g->rand);
    uint32_t ack = (uint32_t)ard_rand_next(&g->rand);
    uint32_t cookie;
    uint64_t m = host_at(g, c + 2);

    while (round_at(g, m - 2) != m - 2)
        m = host_at(g, m + 1);
    memset(&syn, 0, sizeof(syn));
    cookie = ftab_gen_cookie(g, flow, m - 2, isn, &syn, 0);
    memcpy(server_key.src, f->key.dst, 16);
    memcpy(server_key.dst, f->key.src, 16);
    server_key.sport = f->key.dport;
    server_key.dport = f->key.sport;

    ftab_gen_segment(g, 0, m - 2, flow, ORIG, ACK, isn + 1, cookie + 1, 0,
                     NULL, "cookie ACK makes a proxied entry");
    ftab_gen_segment(g, 1, m - 1, flow, ORIG, RST | ACK, isn + 1, 0, 0, NULL,
                     "RST from C removes it");
    ftab_gen_host(g, FTAB_OP_INSERT, flow, &server_key, ARD_ST_SYN_SENT, 1000,
                  11, m, "insert with the server as originator");
    ftab_gen_segment(g, 0, m + 1, flow, ORIG, SYN | ACK, isn, ack, 0, NULL,
                     "SYN+ACK from C sets the server's MAXEND");
    ftab_gen_segment(g, 1, m + 2, flow, ORIG, SYN | ACK, isn,
                     ack + 1 + ftab_gen_below(g, 1000), 0, NULL,
                     "SYN+ACK again, checked against that MAXEND");
    return m + 60;
}

static void seq_adjacent(ftab_gen *g)
{
    int tcp[8];
    int udp[4];
    int echo[2];
    int both;
    int distance[DISTANCES][2];
    int removed[REMOVED_PROXIED];
    uint64_t c;
    uint64_t m;
    unsigned i;

    for (i = 0; i < 8; i++) {
        tcp[i] = new_flow(g, i / 4, ARD_PROTO_TCP);
        flow_rules(g, tcp[i], ARD_ACT_CREATE, ARD_ACT_CHECK);
    }
    for (i = 0; i < 4; i++) {
        udp[i] = new_flow(g, i & 1, ARD_PROTO_UDP);
        flow_rules(g, udp[i], ARD_ACT_CREATE, ARD_ACT_CHECK);
    }
    echo[0] = new_flow(g, 0, ARD_PROTO_ICMP);
    echo[1] = new_flow(g, 1, ARD_PROTO_ICMPV6);
    for (i = 0; i < 2; i++)
        flow_rules(g, echo[i], ARD_ACT_CREATE, ARD_ACT_CHECK);
    both = new_flow(g, 0, ARD_PROTO_TCP);
    flow_rules(g, both, ARD_ACT_CREATE, ARD_ACT_CREATE);
    for (i = 0; i < DISTANCES; i++) {
        distance[i][0] = new_flow(g, i & 1, ARD_PROTO_UDP);
        distance[i][1] = new_flow(g, i & 1, ARD_PROTO_TCP);
        flow_rules(g, distance[i][0], ARD_ACT_CREATE, ARD_ACT_CHECK);
        flow_rules(g, distance[i][1], ARD_ACT_CREATE, ARD_ACT_CHECK);
    }
    for (i = 0; i < REMOVED_PROXIED; i++) {
        removed[i] = new_flow(g, i & 1, ARD_PROTO_TCP);
        flow_rules(g, removed[i], ARD_ACT_PROXY, ARD_ACT_CREATE);
    }
    c = ftab_gen_commit(g, 0, g->start + 3) + 60;

    /* SYN on port 0, SYN+ACK on port 1 a cycle later, then the ACK */
    for (i = 0; i < 4; i++) {
        c = round_at(g, c);
        ftab_gen_tcp(g, 0, c, tcp[i], ORIG, SYN, AUTO, AUTO, 0, "SYN");
        ftab_gen_tcp(g, 1, c + 1, tcp[i], RESP, SYN | ACK, AUTO, AUTO, 0,
                     "SYN+ACK in the next cycle");
        ftab_gen_tcp(g, 0, c + 3, tcp[i], ORIG, ACK, AUTO, AUTO, 0, "ACK");
        ftab_gen_tcp(g, 1, c + 4, tcp[i], RESP, ACK | PSH, AUTO, AUTO,
                     10 + i, "data");
        ftab_gen_tcp(g, 0, c + 6, tcp[i], ORIG, ACK | PSH, AUTO, AUTO,
                     20 + i, "data");
        ftab_gen_tcp(g, 1, c + 7, tcp[i], RESP, FIN | ACK, AUTO, AUTO, 0,
                     "FIN");
        ftab_gen_tcp(g, 0, c + 9, tcp[i], ORIG, FIN | ACK, AUTO, AUTO, 0,
                     "FIN");
        ftab_gen_tcp(g, 1, c + 10, tcp[i], RESP, ACK, AUTO, AUTO, 0,
                     "last ACK");
        ftab_gen_tcp(g, 0, c + 12, tcp[i], ORIG, ACK, AUTO, AUTO, 0,
                     "last ACK");
        c += 15;
    }

    /* Port 1 opens and port 0 answers two cycles later */
    for (i = 4; i < 8; i++) {
        c = round_at(g, c);
        ftab_gen_tcp(g, 1, c + 1, tcp[i], ORIG, SYN, AUTO, AUTO, 0, "SYN");
        ftab_gen_tcp(g, 0, c + 3, tcp[i], RESP, SYN | ACK, AUTO, AUTO, 0,
                     "SYN+ACK two cycles later");
        ftab_gen_tcp(g, 1, c + 4, tcp[i], ORIG, ACK, AUTO, AUTO, 0,
                     "ACK in the next cycle");
        ftab_gen_tcp(g, 0, c + 6, tcp[i], RESP, ACK | PSH, AUTO, AUTO, 30,
                     "data");
        ftab_gen_tcp(g, 1, c + 7, tcp[i], ORIG, RST, AUTO, AUTO, 0,
                     "RST in window");
        ftab_gen_tcp(g, 0, c + 9, tcp[i], RESP, ACK, AUTO, AUTO, 0,
                     "ACK after the RST");
        c += 12;
    }

    /* Two flows interleaved in every port slot */
    c = round_at(g, c);
    ftab_gen_tcp(g, 0, c, tcp[0], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN on a closed entry restarts it");
    ftab_gen_tcp(g, 1, c + 1, tcp[1], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN on a closed entry restarts it");
    ftab_gen_tcp(g, 0, c + 3, tcp[0], RESP, SYN | ACK, AUTO, AUTO, 0,
                 "SYN+ACK");
    ftab_gen_tcp(g, 1, c + 4, tcp[1], RESP, SYN | ACK, AUTO, AUTO, 0,
                 "SYN+ACK");
    ftab_gen_tcp(g, 0, c + 6, tcp[1], ORIG, ACK, AUTO, AUTO, 0, "ACK");
    ftab_gen_tcp(g, 1, c + 7, tcp[0], ORIG, ACK, AUTO, AUTO, 0, "ACK");
    c += 12;

    /* UDP and echo in consecutive slots */
    for (i = 0; i < 4; i++) {
        c = round_at(g, c);
        ftab_gen_datagram(g, 0, c, udp[i], ORIG, 10, "first datagram");
        ftab_gen_datagram(g, 1, c + 1, udp[i], RESP, 10,
                          "reply in the next cycle");
        ftab_gen_datagram(g, 0, c + 3, udp[i], ORIG, 10, "datagram");
        c += 6;
    }
    for (i = 0; i < 2; i++) {
        c = round_at(g, c);
        ftab_gen_datagram(g, 1, c + 1, echo[i], ORIG, 8, "echo request");
        ftab_gen_datagram(g, 0, c + 3, echo[i], RESP, 8,
                          "echo reply two cycles later");
        ftab_gen_datagram(g, 1, c + 4, echo[i], ORIG, 8, "echo request");
        c += 6;
    }

    /* RST removes and the other side's SYN creates in the next cycle */
    c = handshake(g, round_at(g, c), both, 0) + 3;
    c = round_at(g, c);
    ftab_gen_tcp(g, 0, c, both, ORIG, RST, AUTO, AUTO, 0, "RST in window");
    g->flows[both].next[RESP] += 1000;
    ftab_gen_tcp(g, 1, c + 1, both, RESP, SYN, AUTO, AUTO, 0,
                 "SYN from the other side in the next cycle");
    ftab_gen_tcp(g, 0, c + 3, both, ORIG, SYN | ACK, AUTO, AUTO, 0,
                 "SYN+ACK from the first originator");
    c += 6;

    /* Host commands next to packets of the same key */
    m = host_at(g, c + 6);
    ftab_gen_tcp(g, 0, m - 2, tcp[2], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN two cycles before a query");
    ftab_gen_tcp(g, 1, m - 1, tcp[2], RESP, SYN | ACK, AUTO, AUTO, 0,
                 "SYN+ACK just before a query");
    ftab_gen_host(g, FTAB_OP_QUERY, tcp[2], NULL, 0, 0, 0, m,
                  "query right after two packets");

    m = host_at(g, m);
    ftab_gen_host(g, FTAB_OP_INSERT, udp[0], NULL, ARD_ST_UDP_NEW, 5000000,
                  4000, m, "insert over a live entry");
    ftab_gen_datagram(g, 0, m + 1, udp[0], RESP, 10,
                      "reply right after the insert");
    ftab_gen_datagram(g, 1, m + 2, udp[0], ORIG, 10,
                      "datagram two cycles after the insert");

    m = host_at(g, m);
    ftab_gen_host(g, FTAB_OP_DELETE, udp[1], NULL, 0, 0, 0, m, "delete");
    ftab_gen_datagram(g, 0, m + 1, udp[1], RESP, 10,
                      "reply right after the delete");
    ftab_gen_datagram(g, 1, m + 2, udp[1], ORIG, 10,
                      "datagram two cycles after the delete");

    m = host_at(g, m);
    ftab_gen_datagram(g, 1, m - 1, udp[2], ORIG, 10,
                      "datagram just before a delete");
    ftab_gen_host(g, FTAB_OP_DELETE, udp[2], NULL, 0, 0, 0, m,
                  "delete right after a datagram");
    ftab_gen_datagram(g, 0, m + 1, udp[2], ORIG, 10,
                      "datagram right after the delete");

    m = host_at(g, m);
    ftab_gen_host(g, FTAB_OP_INSERT, tcp[5], NULL, ARD_ST_ESTABLISHED,
                  8000000, 4001, m, "insert of a removed TCP flow");
    ftab_gen_tcp(g, 0, m + 1, tcp[5], RESP, ACK, AUTO, AUTO, 0,
                 "first packet from one side fills its record");
    ftab_gen_tcp(g, 1, m + 2, tcp[5], ORIG, ACK | PSH, AUTO, AUTO, 50,
                 "first packet from the other side");
    ftab_gen_tcp(g, 0, m + 4, tcp[5], RESP, ACK, AUTO, AUTO, 0, "ACK");
    m = host_at(g, m);
    ftab_gen_host(g, FTAB_OP_QUERY, tcp[5], NULL, 0, 0, 0, m, "query");

    /* The second operation of a flow 1 to 30 cycles after the first,
     * across every stage of the read-modify-write pipeline */
    c = m + 3;
    for (i = 1; i <= DISTANCES; i++) {
        int flow = distance[i - 1][0];
        int tflow = distance[i - 1][1];
        uint64_t second;
        unsigned kind;
        char note[64];

        c = round_at(g, host_at(g, c) - 2);
        second = c + i;
        kind = (unsigned)(second % 3);
        snprintf(note, sizeof(note), "%u cycles after the first", i);
        ftab_gen_datagram(g, 0, c, flow, ORIG, 10, "first datagram");
        ftab_gen_tcp(g, 1, c + 1, tflow, ORIG, SYN, AUTO, AUTO, 0, "SYN");
        if (kind == ARD_SLOT_MAINT) {
            ftab_gen_host(g, FTAB_OP_QUERY, flow, NULL, 0, 0, 0, second,
                          note);
        } else {
            ftab_gen_datagram(g, kind, second, flow, RESP, 10, note);
            if (second + 1 >= g->port_free[kind ^ 1] &&
                (second + 1) % 3 != ARD_SLOT_MAINT)
                ftab_gen_tcp(g, (unsigned)((second + 1) % 3), second + 1,
                             tflow, RESP, SYN | ACK, AUTO, AUTO, 0, note);
        }
        c = second + 60;
    }

    /* Proxied entries removed and inserted again, under a cookie key */
    ftab_gen_key(g, c, "cookie key");
    c += 30;
    for (i = 0; i < REMOVED_PROXIED; i++)
        c = removed_proxied(g, c, removed[i]);
    ftab_ref_finish(c + 60);
}

/* New flows into one bucket back to back, until all four are full */

static void seq_bucket(ftab_gen *g)
{
    int f[40];
    ard_rule rule;
    uint8_t low[16];
    uint8_t high[16];
    ftab_cfg cfg = g->cfg;
    uint64_t c;
    uint64_t m;
    unsigned i;

    if (shared_flows(g, 0, ARD_PROTO_TCP, 40, f) != 40)
        return;

    /* Flows 16 to 31 have rules of their own; the others share rule A
     * (every low endpoint) and the answers share rule C */
    for (i = 16; i < 32; i++)
        g->flows[f[i]].rule_id[ORIG] =
            ftab_gen_rule_exact(g, f[i], ORIG, ARD_ACT_CREATE);
    memset(low, 0, sizeof(low));
    memset(high, 0, sizeof(high));
    high[0] = 0x80;
    ftab_gen_rule_address(&rule, 0, low, 1, ARD_ACT_CREATE);
    rule.src.len = 2;
    ftab_gen_rule_add(g, &rule);
    ftab_gen_rule_address(&rule, 0, high, 1, ARD_ACT_CHECK);
    rule.src.len = 2;
    ftab_gen_rule_add(g, &rule);
    c = ftab_gen_commit(g, 0, g->start + 3) + 60;

    /* 32 SYNs in consecutive port slots fill the four buckets */
    c = round_at(g, c);
    for (i = 0; i < 32; i++)
        ftab_gen_tcp(g, i & 1, c + 3 * (i / 2) + (i & 1), f[i], ORIG, SYN,
                     AUTO, AUTO, 0, "SYN into the shared buckets");
    c += 48;
    ftab_gen_tcp(g, 0, c, f[32], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN with all four buckets full");
    ftab_gen_tcp(g, 1, c + 1, f[33], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN with all four buckets full");
    c += 3;
    for (i = 0; i < 32; i++)
        ftab_gen_tcp(g, (i & 1) ^ 1, c + 3 * (i / 2) + ((i & 1) ^ 1), f[i],
                     RESP, SYN | ACK, AUTO, AUTO, 0, "SYN+ACK");
    c += 51;

    /* Host view of the full buckets */
    m = host_at(g, c);
    m = ftab_gen_host(g, FTAB_OP_INSERT, f[34], NULL, ARD_ST_ESTABLISHED,
                      60000000, 9, m, "insert with all four buckets full");
    m = ftab_gen_host(g, FTAB_OP_QUERY, f[5], NULL, 0, 0, 0, m, "query");
    m = ftab_gen_host(g, FTAB_OP_INSERT, f[6], NULL, ARD_ST_ESTABLISHED,
                      60000000, 9, m, "insert of a held key, buckets full");
    m = ftab_gen_host(g, FTAB_OP_QUERY, f[6], NULL, 0, 0, 0, m, "query");
    m = ftab_gen_host(g, FTAB_OP_QUERY, f[34], NULL, 0, 0, 0, m, "query");

    /* Collision action drop, with no packet in flight at the change */
    c = m + 60;
    cfg.collision_fwd = 0;
    ftab_gen_config(g, &cfg, c);
    c = round_at(g, c + 3);
    ftab_gen_tcp(g, 0, c, f[32], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN with all buckets full, collision action drop");
    ftab_gen_tcp(g, 1, c + 1, f[35], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN with all buckets full, collision action drop");

    /* A removal frees a way for the SYN in the next cycle */
    c = round_at(g, c + 3);
    ftab_gen_tcp(g, 0, c, f[7], ORIG, RST, AUTO, AUTO, 0, "RST in window");
    ftab_gen_tcp(g, 1, c + 1, f[32], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN right after a removal");
    ftab_gen_tcp(g, 0, c + 3, f[33], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN with the freed way taken");
    m = host_at(g, c + 3);
    ftab_gen_host(g, FTAB_OP_DELETE, f[8], NULL, 0, 0, 0, m, "delete");
    ftab_gen_tcp(g, 0, m + 1, f[33], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN right after a delete");
    ftab_gen_tcp(g, 1, m + 2, f[35], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN with the freed way taken");

    /* Flushing rule A frees its ways; new SYNs go to the emptiest
     * bucket */
    m = ftab_gen_flush(g, 16, m + 60);
    c = round_at(g, m + 1);
    for (i = 0; i < 6; i++)
        ftab_gen_tcp(g, i & 1, c + 3 * (i / 2) + (i & 1), f[34 + i], ORIG,
                     SYN, AUTO, AUTO, 0, "SYN after the flush");
    c += 12;
    for (i = 0; i < 8; i++)
        ftab_gen_tcp(g, i & 1, c + 3 * (i / 2) + (i & 1), f[i], RESP, ACK,
                     AUTO, AUTO, 0, "ACK on a flushed entry");
    c += 15;
    for (i = 16; i < 24; i++)
        ftab_gen_tcp(g, i & 1, c + 3 * ((i - 16) / 2) + (i & 1), f[i], ORIG,
                     ACK, AUTO, AUTO, 0, "ACK on a kept entry");
    c += 15;
    m = host_at(g, c);
    for (i = 0; i < 4; i++)
        m = ftab_gen_host(g, FTAB_OP_QUERY, f[34 + i], NULL, 0, 0, 0, m,
                          "query");
    ftab_ref_finish(m + 60);
}

/* Window checks across the sequence wrap, one probe per fresh flow */

typedef struct probe {
    const char *what;
    unsigned from;
    unsigned flags;
    int edge;          /* which boundary, see probe_values */
    int offset;
    unsigned stage;    /* packets before the probe: 1, 2 or 3 */
} probe;

enum {
    EDGE_C1,
    EDGE_C2,
    EDGE_C3,
    EDGE_C4,
    EDGE_HANDSHAKE
};

typedef struct window_set {
    uint32_t isn[2];
    uint16_t syn_win[2];
    uint16_t ack_win;
    unsigned scale[2];
} window_set;

/* Sequence and acknowledgment values at the probe's boundary after the
 * three-packet handshake of probe_flow */
static void probe_values(const window_set *w, const probe *p, uint32_t *seq,
                         uint32_t *ack)
{
    uint32_t end[2];
    uint32_t maxwin[2];
    uint32_t maxend[2];
    uint32_t ack_wins = (uint32_t)w->ack_win << w->scale[ORIG];
    unsigned s = p->from;
    unsigned r = s ^ 1;

    end[ORIG] = w->isn[ORIG] + 1;
    end[RESP] = w->isn[RESP] + 1;
    maxwin[ORIG] = w->syn_win[ORIG] > ack_wins ? w->syn_win[ORIG] : ack_wins;
    maxwin[RESP] = w->syn_win[RESP];
    maxend[ORIG] = end[ORIG] + (w->syn_win[RESP] > w->syn_win[ORIG]
                                    ? w->syn_win[RESP]
                                    : w->syn_win[ORIG]);
    maxend[RESP] = end[RESP] + (ack_wins > w->syn_win[RESP]
                                    ? ack_wins
                                    : w->syn_win[RESP]);
    *seq = end[s];
    *ack = end[r];
    switch (p->edge) {
    case EDGE_C1:
        *seq = maxend[s] + (uint32_t)p->offset;
        break;
    case EDGE_C2:
        *seq = end[s] - maxwin[r] + (uint32_t)p->offset;
        break;
    case EDGE_C3:
        *ack = end[r] + (uint32_t)p->offset;
        break;
    case EDGE_C4:
        *ack = end[r] - (maxwin[s] ? maxwin[s] : 66000) + (uint32_t)p->offset;
        break;
    default:
        *ack = end[r] + (uint32_t)p->offset;
        break;
    }
}

static uint64_t probe_flow(ftab_gen *g, uint64_t c, const window_set *w,
                           const probe *p)
{
    int flow = new_flow(g, (unsigned)(c / 3) & 1, ARD_PROTO_TCP);
    ftab_flow *f = &g->flows[flow];
    uint32_t seq;
    uint32_t ack;
    char note[96];

    flow_rules(g, flow, ARD_ACT_CREATE, ARD_ACT_CHECK);
    f->next[ORIG] = w->isn[ORIG];
    f->next[RESP] = w->isn[RESP];
    f->win[ORIG] = w->syn_win[ORIG];
    f->win[RESP] = w->syn_win[RESP];
    f->wscale[ORIG] = w->scale[ORIG];
    f->wscale[RESP] = w->scale[RESP];
    probe_values(w, p, &seq, &ack);

    c = round_at(g, c);
    ftab_gen_tcp(g, 0, c, flow, ORIG, SYN, AUTO, AUTO, 0, "SYN");
    if (p->stage >= 2)
        ftab_gen_tcp(g, 1, c + 1, flow, RESP, SYN | ACK, AUTO, AUTO, 0,
                     "SYN+ACK");
    f->win[ORIG] = w->ack_win;
    if (p->stage >= 3)
        ftab_gen_tcp(g, 0, c + 3, flow, ORIG, ACK, AUTO, AUTO, 0, "ACK");
    snprintf(note, sizeof(note), "%s, offset %d", p->what, p->offset);
    ftab_gen_tcp(g, 1 ^ (p->from == ORIG), c + 4 + (p->from == ORIG ? 2 : 0),
                 flow, p->from, p->flags, seq, ack, 0, note);
    return c + 9;
}

static const probe probes[] = {
    {"sequence at C1 limit", ORIG, ACK | PSH, EDGE_C1, 0, 3},
    {"sequence at C1 limit", RESP, ACK | PSH, EDGE_C1, 0, 3},
    {"sequence at C2 limit", ORIG, ACK | PSH, EDGE_C2, 0, 3},
    {"sequence at C2 limit", RESP, ACK | PSH, EDGE_C2, 0, 3},
    {"ack at C3 limit", ORIG, ACK, EDGE_C3, 0, 3},
    {"ack at C3 limit", RESP, ACK, EDGE_C3, 0, 3},
    {"ack at C4 limit", ORIG, ACK, EDGE_C4, 0, 3},
    {"ack at C4 limit", RESP, ACK, EDGE_C4, 0, 3},
    {"RST at C1 limit", ORIG, RST, EDGE_C1, 0, 3},
    {"RST at C1 limit", RESP, RST | ACK, EDGE_C1, 0, 3},
    {"RST at C2 limit", ORIG, RST, EDGE_C2, 0, 3},
    {"RST at C2 limit", RESP, RST, EDGE_C2, 0, 3},
    {"FIN at C1 limit", ORIG, FIN | ACK, EDGE_C1, 0, 3},
    {"ACK that opens the flow", ORIG, ACK, EDGE_HANDSHAKE, 0, 2},
    {"RST in SYN_RECV at C1 limit", RESP, RST, EDGE_C1, 0, 2},
};

static void window_probes(ftab_gen *g, uint64_t *c, const window_set *w)
{
    unsigned i;
    int offset;

    for (i = 0; i < sizeof(probes) / sizeof(probes[0]); i++) {
        for (offset = -1; offset <= 1; offset++) {
            probe p = probes[i];

            p.offset = offset;
            *c = probe_flow(g, *c, w, &p);
        }
    }
}

static void seq_wrap(ftab_gen *g)
{
    static const window_set sets[] = {
        /* Limits past 2^32 on both sides */
        {{0xFFFFF800u, 0xFFFFFA00u}, {1000, 3000}, 500, {2, 3}},
        /* Scaled windows, the ACK window larger than both SYN windows */
        {{0xFFFFFFF0u, 0x7FFFFF00u}, {65535, 200}, 40000, {14, 0}},
        /* Limits around 2^31 */
        {{0x7FFFFC00u, 0x00000010u}, {4096, 4096}, 1, {7, 7}},
    };
    int flow;
    uint64_t c;
    unsigned i;

    c = ftab_gen_commit(g, 0, g->start + 3) + 60;
    for (i = 0; i < sizeof(sets) / sizeof(sets[0]); i++)
        window_probes(g, &c, &sets[i]);

    /* A conversation whose sequence numbers cross zero, closed by FINs */
    flow = new_flow(g, 1, ARD_PROTO_TCP);
    flow_rules(g, flow, ARD_ACT_CREATE, ARD_ACT_CHECK);
    g->flows[flow].next[ORIG] = 0xFFFFF000u;
    g->flows[flow].next[RESP] = 0xFFFFFE00u;
    g->flows[flow].wscale[ORIG] = 15;
    g->flows[flow].wscale[RESP] = 1;
    c = handshake(g, round_at(g, c), flow, 0) + 3;
    for (i = 0; i < 60; i++) {
        c = round_at(g, c);
        ftab_gen_tcp(g, i & 1, c + (i & 1), flow, i % 3 ? ORIG : RESP,
                     ACK | PSH, AUTO, AUTO, 90, "data across the wrap");
        c += 3;
    }
    c = round_at(g, c);
    ftab_gen_tcp(g, 0, c, flow, ORIG, FIN | ACK, AUTO, AUTO, 0, "FIN");
    ftab_gen_tcp(g, 1, c + 1, flow, RESP, FIN | ACK, AUTO, AUTO, 0, "FIN");
    ftab_gen_tcp(g, 0, c + 3, flow, ORIG, ACK, AUTO, AUTO, 0, "last ACK");
    ftab_gen_tcp(g, 1, c + 4, flow, RESP, ACK, AUTO, AUTO, 0, "last ACK");
    ftab_gen_tcp(g, 0, c + 6, flow, ORIG, FIN | ACK,
                 g->flows[flow].next[ORIG] - 1, AUTO, 0,
                 "FIN again on the closed entry");
    ftab_ref_finish(c + 60);
}

/* Host insert, query and delete, with EXISTS and TABLE_FULL */

static void seq_host(ftab_gen *g)
{
    int full[34];
    int tcp[3];
    int udp;
    int echo[2];
    ard_flow_key key;
    uint64_t m;
    uint64_t c;
    unsigned i;

    for (i = 0; i < 3; i++) {
        tcp[i] = new_flow(g, i == 2, ARD_PROTO_TCP);
        flow_rules(g, tcp[i], ARD_ACT_CHECK, ARD_ACT_CHECK);
    }
    udp = new_flow(g, 0, ARD_PROTO_UDP);
    flow_rules(g, udp, ARD_ACT_CHECK, ARD_ACT_CHECK);
    echo[0] = new_flow(g, 0, ARD_PROTO_ICMP);
    echo[1] = new_flow(g, 1, ARD_PROTO_ICMPV6);
    for (i = 0; i < 2; i++)
        flow_rules(g, echo[i], ARD_ACT_CHECK, ARD_ACT_CHECK);
    shared_flows(g, 1, ARD_PROTO_UDP, 34, full);
    m = ftab_gen_commit(g, 0, g->start + 3) + 60;

    /* Insert, query, insert again, delete */
    m = ftab_gen_host(g, FTAB_OP_QUERY, tcp[0], NULL, 0, 0, 0, m,
                      "query before any insert");
    m = ftab_gen_host(g, FTAB_OP_INSERT, tcp[0], NULL, ARD_ST_ESTABLISHED,
                      30000000, 12, m, "insert");
    m = ftab_gen_host(g, FTAB_OP_QUERY, tcp[0], NULL, 0, 0, 0, m, "query");
    m = ftab_gen_host(g, FTAB_OP_INSERT, tcp[0], NULL, ARD_ST_CLOSING, 1000,
                      4100, m + 900, "insert of a held key");
    m = ftab_gen_host(g, FTAB_OP_QUERY, tcp[0], NULL, 0, 0, 0, m + 450,
                      "query a microsecond later");
    m = ftab_gen_host(g, FTAB_OP_DELETE, tcp[0], NULL, 0, 0, 0, m, "delete");
    m = ftab_gen_host(g, FTAB_OP_DELETE, tcp[0], NULL, 0, 0, 0, m,
                      "delete of a removed key");
    m = ftab_gen_host(g, FTAB_OP_QUERY, tcp[0], NULL, 0, 0, 0, m,
                      "query of a removed key");

    /* The originator as the high endpoint: the entry's ORIG is side 1 */
    key = g->flows[tcp[1]].key;
    memcpy(key.src, g->flows[tcp[1]].key.dst, 16);
    memcpy(key.dst, g->flows[tcp[1]].key.src, 16);
    key.sport = g->flows[tcp[1]].key.dport;
    key.dport = g->flows[tcp[1]].key.sport;
    m = ftab_gen_host(g, FTAB_OP_INSERT, tcp[1], &key, ARD_ST_SYN_RECV,
                      2000000, 13, m, "insert from the high endpoint");
    m = ftab_gen_host(g, FTAB_OP_QUERY, tcp[1], NULL, 0, 0, 0, m,
                      "query from the low endpoint");
    c = round_at(g, m + 3);
    ftab_gen_tcp(g, 0, c, tcp[1], RESP, ACK, AUTO, AUTO, 0,
                 "ACK from the host's originator");
    ftab_gen_tcp(g, 1, c + 1, tcp[1], ORIG, ACK | PSH, AUTO, AUTO, 30,
                 "data from the other side");

    /* Each protocol's states */
    m = ftab_gen_host(g, FTAB_OP_INSERT, tcp[2], NULL, ARD_ST_CLOSED, 1000,
                      14, c + 6, "insert IPv6 TCP CLOSED");
    m = ftab_gen_host(g, FTAB_OP_INSERT, udp, NULL, ARD_ST_UDP_REPLIED,
                      3600000000u, 15, m, "insert UDP REPLIED");
    m = ftab_gen_host(g, FTAB_OP_INSERT, echo[0], NULL, ARD_ST_ICMP_NEW,
                      5000, 16, m, "insert echo");
    m = ftab_gen_host(g, FTAB_OP_INSERT, echo[1], NULL, ARD_ST_ICMP_REPLIED,
                      5000, 17, m, "insert ICMPv6 echo");
    c = round_at(g, m + 3);
    ftab_gen_tcp(g, 0, c, tcp[2], ORIG, ACK, AUTO, AUTO, 0,
                 "ACK on a host CLOSED entry");
    ftab_gen_datagram(g, 1, c + 1, udp, RESP, 10, "reply on a host entry");
    ftab_gen_datagram(g, 0, c + 3, echo[0], RESP, 8, "reply on a host entry");
    ftab_gen_datagram(g, 1, c + 4, echo[1], ORIG, 8,
                      "request on a host entry");
    for (i = 0; i < 4; i++)
        m = ftab_gen_host(g, FTAB_OP_QUERY, i ? (i == 1 ? udp : echo[i - 2])
                                              : tcp[2],
                          NULL, 0, 0, 0, c + 6, "query");

    /* Commands the command check refuses never reach the table */
    m = ftab_gen_host(g, FTAB_OP_INSERT, udp, NULL, ARD_ST_ESTABLISHED,
                      5000, 1, m, "UDP key with a TCP state");
    m = ftab_gen_host(g, FTAB_OP_INSERT, tcp[1], NULL, ARD_ST_ESTABLISHED,
                      999, 1, m, "timeout below the range");

    /* Fill the shared buckets from the host, then one more */
    for (i = 0; i < 33; i++)
        m = ftab_gen_host(g, FTAB_OP_INSERT, full[i], NULL, ARD_ST_UDP_NEW,
                          60000000, 100 + i, m, "insert into shared buckets");
    m = ftab_gen_host(g, FTAB_OP_QUERY, full[32], NULL, 0, 0, 0, m,
                      "query of the key that did not fit");
    m = ftab_gen_host(g, FTAB_OP_INSERT, full[3], NULL, ARD_ST_UDP_REPLIED,
                      70000000, 200, m, "insert of a held key, buckets full");
    for (i = 0; i < 32; i += 5)
        m = ftab_gen_host(g, FTAB_OP_QUERY, full[i], NULL, 0, 0, 0, m,
                          "query in the full buckets");
    m = ftab_gen_host(g, FTAB_OP_DELETE, full[9], NULL, 0, 0, 0, m,
                      "delete in the full buckets");
    c = round_at(g, m + 1);
    ftab_gen_datagram(g, 0, c, full[9], ORIG, 10, "datagram after delete");
    m = ftab_gen_host(g, FTAB_OP_INSERT, full[33], NULL, ARD_ST_UDP_NEW,
                      60000000, 300, m, "insert into the freed way");
    m = ftab_gen_host(g, FTAB_OP_INSERT, full[32], NULL, ARD_ST_UDP_NEW,
                      60000000, 301, m, "insert with the buckets full again");
    c = round_at(g, m + 3);
    for (i = 0; i < 6; i++)
        ftab_gen_datagram(g, i & 1, c + 3 * (i / 2) + (i & 1), full[i * 5],
                          (i & 2) ? RESP : ORIG, 10,
                          "datagram on a host entry");
    ftab_ref_finish(c + 80);
}

/* Flush marks and revalidation under both banks' generations */

/* Flow from a chosen source address, the rest random */
static int flow_from(ftab_gen *g, unsigned fam, unsigned proto,
                     const uint8_t *src)
{
    ard_flow_key key;

    ftab_keys_random(fam, proto, &g->rand, &key);
    memcpy(key.src, src, 16);
    return ftab_gen_flow(g, &key);
}

static uint64_t touch(ftab_gen *g, unsigned port, uint64_t c, int flow,
                      unsigned from, const char *note)
{
    if (g->flows[flow].key.proto == ARD_PROTO_TCP)
        return ftab_gen_tcp(g, port, c, flow, from, ACK | PSH, AUTO, AUTO, 8,
                            note);
    return ftab_gen_datagram(g, port, c, flow, from, 8, note);
}

/* Rules of the flush sequence: sources A, B, C and R0 to R7 create or
 * check by the actions given, and every answer is checked */
typedef struct flush_policy {
    uint8_t src[11][16];
    unsigned action[11];
} flush_policy;

/* Eleven sources 10.0.0.1 to 20.0.0.1, each under a create rule */
static void flush_policy_init(flush_policy *p)
{
    unsigned i;

    memset(p, 0, sizeof(*p));
    for (i = 0; i < 11; i++) {
        p->src[i][0] = (uint8_t)(10 + i);
        p->src[i][3] = 1;
        p->action[i] = ARD_ACT_CREATE;
    }
}

static void flush_rules(ftab_gen *g, const flush_policy *p)
{
    ard_rule rule;
    unsigned i;

    ftab_gen_rules_clear(g);
    for (i = 0; i < 11; i++) {
        ftab_gen_rule_address(&rule, 0, p->src[i], 1, p->action[i]);
        ftab_gen_rule_add(g, &rule);
    }
    for (i = 0; i < 11; i++) {
        ftab_gen_rule_address(&rule, 0, p->src[i], 0, ARD_ACT_CHECK);
        ftab_gen_rule_add(g, &rule);
    }
}

static void seq_flush(ftab_gen *g)
{
    flush_policy policy;
    int a[5];
    int b[4];
    int ovl[3];
    int r[8];
    int keep;
    ard_ovl_rule overlay;
    uint64_t c;
    uint64_t m;
    unsigned i;
    unsigned round;

    /* Sources: 0 A, 1 B, 2 C (overlay), 3..10 R0..R7 */
    flush_policy_init(&policy);
    for (i = 0; i < 5; i++)
        a[i] = flow_from(g, 0, i & 1 ? ARD_PROTO_UDP : ARD_PROTO_TCP,
                         policy.src[0]);
    for (i = 0; i < 4; i++)
        b[i] = flow_from(g, 0, i & 1 ? ARD_PROTO_UDP : ARD_PROTO_TCP,
                         policy.src[1]);
    for (i = 0; i < 3; i++)
        ovl[i] = flow_from(g, 0, ARD_PROTO_UDP, policy.src[2]);
    for (i = 0; i < 8; i++)
        r[i] = flow_from(g, 0, i & 1 ? ARD_PROTO_UDP : ARD_PROTO_TCP,
                         policy.src[3 + i]);
    keep = flow_from(g, 0, ARD_PROTO_UDP, policy.src[10]);
    flush_rules(g, &policy);
    c = ftab_gen_commit(g, 0, g->start + 3) + 60;

    /* Overlay slot 3 creates flows from C under rule 4099 */
    memset(&overlay, 0, sizeof(overlay));
    ftab_gen_rule_address(&overlay.rule, 0, policy.src[2], 1, ARD_ACT_CREATE);
    overlay.valid = 1;
    ftab_ref_overlay(3, &overlay, c);

    /* Entries under A, B, C and R */
    c = round_at(g, c + 3);
    for (i = 0; i < 4; i++) {
        c = handshake(g, c, a[i], 0) + 3;
        c = handshake(g, c, b[i], 1) + 3;
    }
    for (i = 0; i < 3; i++)
        c = ftab_gen_datagram(g, i & 1, c + 1, ovl[i], ORIG, 8, "create");
    for (i = 0; i < 8; i++)
        c = handshake(g, c + 1, r[i], i & 1) + 3;
    c = ftab_gen_datagram(g, 0, c + 1, keep, ORIG, 8, "create");

    /* Packets of A in the slots around the flush of A */
    m = host_at(g, c + 6);
    ftab_gen_flush(g, 0, m);
    touch(g, 0, m - 2, a[0], ORIG, "two cycles before the flush");
    touch(g, 1, m - 1, a[1], RESP, "just before the flush");
    touch(g, 0, m + 1, a[2], RESP, "just after the flush");
    touch(g, 1, m + 2, a[3], ORIG, "two cycles after the flush");
    c = round_at(g, m + 3);
    for (i = 0; i < 4; i++) {
        touch(g, 0, c, a[i], RESP, "answer on a flushed entry");
        touch(g, 1, c + 1, b[i], RESP, "answer on an entry of another rule");
        c += 3;
    }
    c = handshake(g, round_at(g, c), a[4], 0) + 3;
    m = ftab_gen_host(g, FTAB_OP_QUERY, a[0], NULL, 0, 0, 0, g->host_free,
                      "query of a flushed entry");
    m = ftab_gen_host(g, FTAB_OP_QUERY, a[4], NULL, 0, 0, 0, m,
                      "query of an entry made after the flush");

    /* Second flush, of B: entries made before the first flush carry the
     * old mark until the sweep rewrites it */
    m = ftab_gen_flush(g, 1, m);
    c = round_at(g, m + 1);
    for (i = 0; i < 4; i++) {
        touch(g, 0, c, b[i], RESP, "answer after the flush of B");
        touch(g, 1, c + 1, a[4], RESP, "answer on the A entry made later");
        c += 3;
    }

    /* Flush of the overlay rule */
    m = ftab_gen_flush(g, ARD_OVL_BASE + 3, m);
    c = round_at(g, m + 1);
    for (i = 0; i < 3; i++)
        c = touch(g, i & 1, c + 1, ovl[i], RESP, "answer after the flush of "
                                                 "the overlay rule");

    /* A host entry under R2 for revalidation by a check rule */
    m = ftab_gen_host(g, FTAB_OP_DELETE, r[2], NULL, 0, 0, 0, m, "delete");
    m = ftab_gen_host(g, FTAB_OP_INSERT, r[2], NULL,
                      g->flows[r[2]].key.proto == ARD_PROTO_TCP
                          ? ARD_ST_ESTABLISHED
                          : ARD_ST_UDP_REPLIED,
                      90000000, 4200, m, "host entry");

    /* Revalidating commit with new actions, packets in every slot
     * around the flip */
    policy.action[3 + 1] = ARD_ACT_CHECK;
    policy.action[3 + 2] = ARD_ACT_CHECK;
    policy.action[3 + 3] = ARD_ACT_ALLOW;
    policy.action[3 + 4] = ARD_ACT_DENY;
    flush_rules(g, &policy);
    g->rules[11 + 3 + 6].action = ARD_ACT_DENY;
    c = round_at(g, m + 6);
    ftab_gen_commit(g, 1, c + 6);
    for (round = 0; round < 2; round++) {
        for (i = 0; i < 8; i++) {
            unsigned from = (i == 5 || i == 6) && round == 0 ? RESP : ORIG;

            touch(g, (i & 1), c + 3 * (i / 2) + (i & 1) + 12 * round, r[i],
                  from, "around a revalidating commit");
        }
    }
    c += 30;
    m = host_at(g, c);
    m = ftab_gen_host(g, FTAB_OP_QUERY, r[5], NULL, 0, 0, 0, m,
                      "query after a stale answer");
    m = ftab_gen_host(g, FTAB_OP_QUERY, r[1], NULL, 0, 0, 0, m,
                      "query after revalidation removed the entry");

    /* Plain commit back to the other bank, same generation */
    c = round_at(g, m + 3);
    ftab_gen_commit(g, 0, c + 4);
    for (i = 0; i < 8; i++)
        touch(g, i & 1, c + 3 * (i / 2) + (i & 1), r[i], ORIG,
              "around a plain commit");
    c += 15;

    /* Three more revalidating commits, one sweep apart, bring G back to
     * the untouched entry's generation at creation; only the sweeps'
     * rewrite keeps it stale */
    for (round = 0; round < 3; round++) {
        c = ftab_gen_commit(g, 1, c + 3);
        touch(g, 0, round_at(g, c + 1), r[0], ORIG, "revalidated by create");
        c += 6;
    }
    policy.action[10] = ARD_ACT_CHECK;
    flush_rules(g, &policy);
    c = ftab_gen_commit(g, 0, c + 3);
    touch(g, 0, round_at(g, c + 1), keep, RESP,
          "answer on an entry untouched for four generations");
    touch(g, 1, round_at(g, c + 1) + 1, keep, ORIG,
          "stale entry under a check rule");
    ftab_ref_finish(c + 80);
}

/* Packets of one flow one to four operations behind a write of its entry,
 * on both sides of a flush of the entry's rule. Answers come under a check
 * rule, so an entry wrongly taken as flushed drops the packet. */
static void seq_flush_near(ftab_gen *g)
{
    flush_policy policy;
    int flows[4][2];
    uint64_t c;
    uint64_t m;
    unsigned i;
    unsigned round;

    flush_policy_init(&policy);
    for (round = 0; round < 4; round++)
        for (i = 0; i < 2; i++)
            flows[round][i] = flow_from(g, 0, ARD_PROTO_TCP, policy.src[0]);
    flush_rules(g, &policy);
    c = ftab_gen_commit(g, 0, g->start + 3) + 60;

    for (round = 0; round < 4; round++) {
        int x = flows[round][0];
        int y = flows[round][1];

        /* Open both flows under the rule that is flushed next */
        c = round_at(g, c + 3);
        c = handshake(g, c, x, 0) + 3;
        c = handshake(g, c, y, 1) + 3;
        m = host_at(g, c + 12);

        if (round == 0) {
            /* One behind, both before the flush */
            touch(g, 0, m - 2, x, RESP, "answer before the flush");
            touch(g, 1, m - 1, x, RESP, "answer one behind, before the flush");
        } else if (round == 1) {
            /* Three behind on one port, the flush right after */
            touch(g, 1, m - 4, x, RESP, "answer before the flush");
            touch(g, 1, m - 1, x, RESP, "answer three behind, before the flush");
        } else if (round == 2) {
            /* Two behind, across the flush */
            touch(g, 1, m - 1, x, RESP, "answer before the flush");
            touch(g, 0, m + 1, x, RESP, "answer two behind, after the flush");
        } else {
            /* Four behind, across the flush */
            touch(g, 0, m - 2, x, RESP, "answer before the flush");
            touch(g, 1, m + 2, x, RESP, "answer four behind, after the flush");
        }
        ftab_gen_flush(g, 0, m);

        /* Both flows of the round are gone afterwards */
        c = round_at(g, m + 6);
        touch(g, 0, c, x, RESP, "answer on a flushed entry");
        touch(g, 1, c + 1, y, RESP, "answer on a flushed entry");
        c += 3;
    }
    ftab_ref_finish(c + 80);
}

/* The scanner removing expired and flushed entries, and scanner steps
 * next to packets of the bucket they rewrite */

static unsigned table0_bucket(ftab_gen *g, int flow)
{
    unsigned bucket[ARD_FT_TABLES];

    ftab_ref_buckets(&g->flows[flow].key, g->cfg.salt0, g->cfg.salt1,
                     bucket);
    return bucket[0];
}

static void seq_scan(ftab_gen *g)
{
    flush_policy policy;
    int udp[12];
    int fl[6];
    int live[3];
    int pair[4];
    uint32_t t0;
    uint64_t c;
    uint64_t m;
    uint64_t x;
    unsigned i;

    /* Sources: 0 flushed rule, 1..3 the three live flows, 4 the others */
    memset(&policy, 0, sizeof(policy));
    for (i = 0; i < 11; i++) {
        policy.src[i][0] = (uint8_t)(20 + i);
        policy.src[i][3] = 7;
        policy.action[i] = ARD_ACT_CREATE;
    }
    for (i = 0; i < 6; i++)
        fl[i] = flow_from(g, 0, i & 1 ? ARD_PROTO_UDP : ARD_PROTO_TCP,
                          policy.src[0]);
    for (i = 0; i < 3; i++)
        live[i] = flow_from(g, 0, ARD_PROTO_TCP, policy.src[1 + i]);
    for (i = 0; i < 12; i++)
        udp[i] = flow_from(g, i & 1, ARD_PROTO_UDP, policy.src[4]);
    shared_flows(g, 0, ARD_PROTO_TCP, 4, pair);
    flush_rules(g, &policy);
    ftab_gen_rule_proto(g, ARD_PROTO_TCP, ARD_ACT_CREATE);
    ftab_gen_commit(g, 0, g->start + 3);

    /* Everything is seen at t0 */
    t0 = ftab_gen_now(g, g->start) + 2;
    c = ftab_gen_us_slot(g, t0, 0);
    for (i = 0; i < 12; i++)
        c = ftab_gen_datagram(g, i & 1, c, udp[i], ORIG, 10, "create") + 1;
    for (i = 0; i < 6; i++)
        c = touch(g, i & 1, c, fl[i], ORIG, "create under the rule to flush");
    for (i = 0; i < 3; i++)
        c = handshake(g, c + 1, live[i], i & 1) + 1;
    c = ftab_gen_tcp(g, 0, c + 1, pair[0], ORIG, SYN, AUTO, AUTO, 0,
                     "SYN that will expire");

    /* The flush: the sweep after it removes the flushed entries and
     * rewrites the mark of the others, one of them next to its packets */
    m = ftab_gen_flush(g, 0, c + 6);
    x = ftab_gen_scan_cycle(g, table0_bucket(g, live[0]), m + 3);
    ftab_gen_tcp(g, 0, x - 2, live[0], ORIG, ACK | PSH, AUTO, AUTO, 40,
                 "data two cycles before the scanner step of its bucket");
    ftab_gen_tcp(g, 1, x - 1, live[0], RESP, ACK | PSH, AUTO, AUTO, 50,
                 "data just before the scanner step of its bucket");
    ftab_gen_tcp(g, 0, x + 1, live[0], ORIG, ACK | PSH, AUTO, AUTO, 60,
                 "data just after the scanner step of its bucket");
    ftab_gen_tcp(g, 1, x + 2, live[0], RESP, ACK, AUTO, AUTO, 0,
                 "ACK two cycles after the scanner step of its bucket");
    c = round_at(g, x + 9);
    for (i = 0; i < 6; i++)
        c = touch(g, i & 1, c, fl[i], RESP, "answer on a flushed entry") + 1;

    /* Revalidating commit; the sweep after it rewrites stale GEN next
     * to a packet that revalidates the entry */
    policy.action[2] = ARD_ACT_CREATE;
    flush_rules(g, &policy);
    ftab_gen_rule_proto(g, ARD_PROTO_TCP, ARD_ACT_CREATE);
    c = ftab_gen_commit(g, 1, g->host_free);
    x = ftab_gen_scan_cycle(g, table0_bucket(g, live[1]), c + 3);
    ftab_gen_tcp(g, 0, x - 2, live[1], RESP, ACK, AUTO, AUTO, 0,
                 "stale answer two cycles before the scanner step");
    ftab_gen_tcp(g, 1, x - 1, live[1], ORIG, ACK | PSH, AUTO, AUTO, 10,
                 "revalidated just before the scanner step");
    ftab_gen_tcp(g, 0, x + 1, live[1], ORIG, ACK | PSH, AUTO, AUTO, 10,
                 "data just after the scanner step");
    x = ftab_gen_scan_cycle(g, table0_bucket(g, live[2]), x + 3);
    ftab_gen_tcp(g, 0, x - 2, live[2], RESP, ACK, AUTO, AUTO, 0,
                 "stale answer before the scanner step");
    ftab_gen_tcp(g, 1, x + 1, live[2], RESP, ACK, AUTO, AUTO, 0,
                 "stale answer after the scanner step");

    /* A plain commit that makes the revalidated flow's rule a check
     * rule: the entry must still be current */
    policy.action[2] = ARD_ACT_CHECK;
    policy.action[3] = ARD_ACT_CHECK;
    flush_rules(g, &policy);
    ftab_gen_rule_proto(g, ARD_PROTO_TCP, ARD_ACT_CREATE);
    c = ftab_gen_commit(g, 0, g->host_free);
    c = round_at(g, c + 6);
    ftab_gen_tcp(g, 0, c, live[1], ORIG, ACK, AUTO, AUTO, 0,
                 "current entry under a check rule");
    ftab_gen_tcp(g, 1, c + 1, live[2], ORIG, ACK, AUTO, AUTO, 0,
                 "stale entry under a check rule");

    /* Second flush of the live flow's rule: its entry carries the mark
     * the sweep gave it, so it is flushed now */
    m = ftab_gen_flush(g, 1, g->host_free);
    c = round_at(g, m + 3);
    ftab_gen_tcp(g, 0, c, live[0], ORIG, ACK, AUTO, AUTO, 0,
                 "packet after the second flush");

    /* After the timeout the scanner removes the expired entry next to a
     * SYN that takes its way */
    x = ftab_gen_scan_cycle(g, table0_bucket(g, pair[0]),
                            ftab_gen_us_cycle(g, t0 + 1001) + 300);
    ftab_gen_tcp(g, 1, x - 1, pair[1], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN just before the scanner removes an expired way");
    ftab_gen_tcp(g, 0, x + 1, pair[2], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN just after the scanner removes an expired way");
    ftab_gen_tcp(g, 1, x + 2, pair[3], ORIG, SYN, AUTO, AUTO, 0,
                 "SYN two cycles after the scanner step");
    c = round_at(g, x + 6);
    for (i = 1; i < 4; i++)
        c = ftab_gen_tcp(g, (i & 1) ^ 1, c, pair[i], RESP, SYN | ACK, AUTO,
                         AUTO, 0, "SYN+ACK") + 1;

    /* Let a sweep pass over everything that expired */
    c = ftab_gen_us_cycle(g, t0 + 1001 + 10);
    ftab_gen_host(g, FTAB_OP_QUERY, udp[0], NULL, 0, 0, 0, c,
                  "query after the sweep");
    ftab_ref_finish(c + 100);
}

/* Random operations from both ports and the maintenance slot over a
 * small population whose keys share buckets */

/* Stages of a proxied connection as its client and server see it */
enum {
    PX_IDLE = 0,
    PX_COOKIE,
    PX_OPENING,
    PX_OPEN,
    PX_CLOSING
};

/* Slot cycles between a cookie ACK and the server's SYN+ACK. The server
 * answers the SYN that P2 sends, so its SYN+ACK never comes sooner. */
#define PX_ANSWER_GAP 24

/* Slot cycles a proxied flow keeps quiet after a host command on it */
#define PX_HOST_QUIET 15

/* A proxied flow. C sends on its own port and S on the other. The
 * numbers are those each endpoint uses, ISN(S) in S's numbers and the
 * cookie in C's. */
typedef struct proxied {
    int flow;
    unsigned port;
    unsigned stage;
    uint32_t isn;
    uint32_t cookie;
    uint32_t server_isn;
    ftab_pkt syn;
    uint64_t ack_slot;
    uint64_t quiet_until;
} proxied;

#define PX_FLOWS 16

typedef struct population {
    int flow[64];
    unsigned count;
    unsigned ovl_used[4];
    proxied px[PX_FLOWS];
    unsigned px_count;
    /* Operations may take any port and follow one another freely */
    int free_order;
    /* Cycles from the start to the first key */
    uint64_t key_delay;
} population;

static unsigned pick_action(ftab_gen *g)
{
    unsigned roll = ftab_gen_below(g, 100);

    if (roll < 45)
        return ARD_ACT_CREATE;
    if (roll < 70)
        return ARD_ACT_CHECK;
    if (roll < 85)
        return ARD_ACT_ALLOW;
    return ARD_ACT_DENY;
}

/* A fresh rule list: most directions get an exact rule, in a random
 * order so that rule ids change between policies */
static void random_rules(ftab_gen *g, const population *p)
{
    unsigned order[128];
    unsigned n = 0;
    unsigned i;

    ftab_gen_rules_clear(g);
    for (i = 0; i < 2 * p->count; i++)
        order[n++] = i;
    for (i = n; i > 1; i--) {
        unsigned j = ftab_gen_below(g, i);
        unsigned t = order[i - 1];

        order[i - 1] = order[j];
        order[j] = t;
    }
    for (i = 0; i < n; i++) {
        int flow = p->flow[order[i] / 2];
        unsigned from = order[i] & 1;
        unsigned action;

        if (!ftab_gen_chance(g, 85))
            continue;
        action = pick_action(g);
        if (g->flows[flow].key.proto != ARD_PROTO_TCP && ftab_gen_chance(g, 8))
            action = ARD_ACT_PROXY;
        ftab_gen_rule_exact(g, flow, from, action);
    }

    /* Give proxied flows mostly PROXY from C and any action from S */
    for (i = 0; i < p->px_count; i++) {
        ftab_flow *f = &g->flows[p->px[i].flow];
        unsigned roll = ftab_gen_below(g, 100);

        f->action[ORIG] = roll < 70   ? ARD_ACT_PROXY
                          : roll < 80 ? ARD_ACT_CREATE
                          : roll < 88 ? ARD_ACT_CHECK
                          : roll < 96 ? ARD_ACT_ALLOW
                                      : ARD_ACT_DENY;

        /* Keep the last two flows mostly under CHECK from C, so that
         * their valid cookie ACKs reach the RST of row 9 */
        if (i + 2 >= p->px_count && ftab_gen_chance(g, 60))
            f->action[ORIG] = ARD_ACT_CHECK;
        roll = ftab_gen_below(g, 100);
        f->action[RESP] = roll < 25   ? ARD_ACT_PROXY
                          : roll < 50 ? ARD_ACT_CREATE
                          : roll < 70 ? ARD_ACT_CHECK
                          : roll < 96 ? ARD_ACT_ALLOW
                                      : ARD_ACT_DENY;
        f->rule_id[ORIG] = ftab_gen_rule_exact(g, p->px[i].flow, ORIG,
                                               f->action[ORIG]);
        f->rule_id[RESP] = ftab_gen_rule_exact(g, p->px[i].flow, RESP,
                                               f->action[RESP]);
    }
}

/* Options of a SYN: MSS around the class limits, window scale mostly */
static void syn_options(ftab_gen *g, ftab_pkt *options)
{
    static const unsigned mss[] = {400, 536, 1000, 1220, 1300, 1440, 1460,
                                   9000};

    memset(options, 0, sizeof(*options));
    options->mssok = ftab_gen_chance(g, 80);
    options->mss = mss[ftab_gen_below(g, 8)];
    options->wsok = ftab_gen_chance(g, 75);
    options->wscale = ftab_gen_below(g, 16);
}

/* A cookie ACK whose cookie fails: a check bit flipped, a time step too
 * old or too new, or a random acknowledgment */
static uint32_t bad_cookie(ftab_gen *g, const proxied *x, uint64_t c)
{
    switch (ftab_gen_below(g, 4)) {
    case 0:
        return x->cookie ^ (1u << (9 + ftab_gen_below(g, 23)));
    case 1:
        return ftab_gen_cookie(g, x->flow, c, x->isn, &x->syn, -2);
    case 2:
        return ftab_gen_cookie(g, x->flow, c, x->isn, &x->syn, 1);
    default:
        return (uint32_t)ard_rand_next(&g->rand);
    }
}

/* Data or FIN of an open proxied connection from one side, or its ACK
 * once the connection closes. The client acknowledges in its own numbers,
 * so the delta comes off the server's. Only the client starts over once
 * both sides have sent their FIN. */
static void proxy_open_step(ftab_gen *g, unsigned port, uint64_t c,
                            proxied *x, unsigned from, unsigned roll,
                            unsigned data_below, unsigned paylen)
{
    static const char *const data_note[2] = {"data from C", "data from S"};
    static const char *const fin_note[2] = {"FIN from C", "FIN from S"};
    static const char *const ack_note[2] = {"ACK from C", "ACK from S"};
    ftab_flow *f = &g->flows[x->flow];
    unsigned to = from == ORIG ? RESP : ORIG;
    uint32_t delta = from == ORIG ? x->server_isn - x->cookie : 0;
    uint32_t ack = f->next[to] - delta;

    if (x->stage == PX_OPEN) {
        if (roll < data_below) {
            ftab_gen_segment(g, port, c, x->flow, from, ACK | PSH,
                             f->next[from], ack, paylen, NULL,
                             data_note[from]);
            f->next[from] += paylen;
            return;
        }
        ftab_gen_segment(g, port, c, x->flow, from, FIN | ACK, f->next[from],
                         ack, 0, NULL, fin_note[from]);
        f->next[from]++;
        f->fin[from] = 1;
        x->stage = PX_CLOSING;
        return;
    }

    ftab_gen_segment(g, port, c, x->flow, from,
                     f->fin[from] ? ACK : FIN | ACK, f->next[from], ack, 0,
                     NULL, f->fin[from] ? ack_note[from] : fin_note[from]);
    if (!f->fin[from])
        f->next[from]++;
    f->fin[from] = 1;
    if (from == ORIG && f->fin[RESP] && roll < 50)
        x->stage = PX_IDLE;
}

/* Next packet of a proxied connection from the endpoint on this port */
static void proxy_packet(ftab_gen *g, population *p, unsigned port,
                         uint64_t c)
{
    proxied *x = &p->px[ftab_gen_below(g, p->px_count)];
    ftab_flow *f = &g->flows[x->flow];
    unsigned from = port == x->port ? ORIG : RESP;
    unsigned roll = ftab_gen_below(g, 100);
    unsigned paylen = ftab_gen_chance(g, 40) ? 0 : 1 + ftab_gen_below(g, 120);
    uint32_t delta = x->server_isn - x->cookie;
    ftab_pkt options;

    if (p->free_order)
        from = ftab_gen_below(g, 2);
    if (c < x->quiet_until)
        return;

    if (from == ORIG) {
        if (roll < 4) {
            ftab_gen_segment(g, port, c, x->flow, ORIG, RST | ACK,
                             f->next[ORIG], f->next[RESP] - delta, 0, NULL,
                             "RST from C");
            x->stage = PX_IDLE;
            return;
        }
        if (roll < 9) {
            ftab_gen_segment(g, port, c, x->flow, ORIG, ACK, x->isn + 1,
                             bad_cookie(g, x, c) + 1, 0, NULL,
                             "cookie ACK with a bad cookie");
            return;
        }
        if (roll < 11 && x->stage != PX_IDLE) {
            ftab_gen_segment(g, port, c, x->flow, ORIG, SYN, x->isn, 0, 0,
                             &x->syn, "SYN again");
            return;
        }
        switch (x->stage) {
        case PX_IDLE:
            x->isn = (uint32_t)ard_rand_next(&g->rand);
            syn_options(g, &x->syn);
            x->cookie = ftab_gen_cookie(g, x->flow,
                                        ftab_gen_port_slot(g, port, c),
                                        x->isn, &x->syn, 0);
            f->fin[0] = f->fin[1] = 0;
            ftab_gen_segment(g, port, c, x->flow, ORIG, SYN, x->isn, 0, 0,
                             &x->syn, "lone SYN to a proxied server");
            x->stage = PX_COOKIE;
            break;
        case PX_COOKIE:
            /* Use now and then a cookie of the step before, still valid */
            if (ftab_gen_chance(g, 10))
                x->cookie = ftab_gen_cookie(g, x->flow,
                                            ftab_gen_port_slot(g, port, c),
                                            x->isn, &x->syn, -1);
            x->ack_slot = ftab_gen_segment(
                g, port, c, x->flow, ORIG, ACK, x->isn + 1, x->cookie + 1,
                ftab_gen_chance(g, 15) ? paylen : 0, NULL, "cookie ACK");
            f->next[ORIG] = x->isn + 1;
            x->stage = PX_OPENING;
            break;
        case PX_OPENING:
            /* Hold the server's answer back from the latest cookie ACK,
             * because after a full table or a commit any of them may be
             * the one that P2 takes */
            if (roll < 64) {
                x->ack_slot = ftab_gen_segment(g, port, c, x->flow, ORIG, ACK,
                                               x->isn + 1, x->cookie + 1, 0,
                                               NULL, "cookie ACK again");
            } else if (roll < 70) {
                ftab_gen_segment(g, port, c, x->flow, ORIG, RST, x->isn + 1,
                                 0, 0, NULL, "RST from C while opening");
                x->stage = PX_IDLE;
            } else {
                x->ack_slot = ftab_gen_segment(
                    g, port, c, x->flow, ORIG, ACK | PSH, x->isn + 1,
                    x->cookie + 1, paylen, NULL,
                    "data before the server answered");
            }
            break;
        default:
            proxy_open_step(g, port, c, x, ORIG, roll, 92, paylen);
            break;
        }
        return;
    }

    /* Answer from S */
    if (roll < 4) {
        ftab_gen_segment(g, port, c, x->flow, RESP, RST,
                         x->stage >= PX_OPEN ? f->next[RESP]
                                             : (uint32_t)ard_rand_next(&g->rand),
                         0, 0, NULL, "RST from S");
        x->stage = PX_IDLE;
        return;
    }
    if (roll < 9 || x->stage < PX_OPENING) {
        ftab_gen_segment(g, port, c, x->flow, RESP, ACK, f->next[RESP],
                         f->next[ORIG], 0, NULL, "ACK from S");
        return;
    }
    switch (x->stage) {
    case PX_OPENING:
        if (c < x->ack_slot + (p->free_order ? 1 : PX_ANSWER_GAP) ||
            roll < 40) {
            ftab_gen_segment(g, port, c, x->flow, RESP, ACK, f->next[RESP],
                             f->next[ORIG], 0, NULL,
                             "ACK from S before its SYN+ACK");
            break;
        }
        if (roll < 46) {
            ftab_gen_segment(g, port, c, x->flow, RESP, RST,
                             (uint32_t)ard_rand_next(&g->rand), 0, 0, NULL,
                             "RST from S while opening");
            x->stage = PX_IDLE;
            break;
        }
        syn_options(g, &options);
        if (ftab_gen_chance(g, 40))
            options.wscale = g->cfg.px_adv_wscale;
        x->server_isn = (uint32_t)ard_rand_next(&g->rand);
        if (roll < 52) {
            ftab_gen_segment(g, port, c, x->flow, RESP, SYN | ACK,
                             x->server_isn, x->isn + 2, 0, &options,
                             "SYN+ACK with a wrong ACK");
            break;
        }
        ftab_gen_segment(g, port, c, x->flow, RESP, SYN | ACK, x->server_isn,
                         x->isn + 1, 0, &options, "SYN+ACK from S");
        f->next[RESP] = x->server_isn + 1;
        x->stage = PX_OPEN;
        break;
    case PX_OPEN:
        if (roll < 18) {
            syn_options(g, &options);
            ftab_gen_segment(g, port, c, x->flow, RESP, SYN | ACK,
                             x->server_isn, x->isn + 1, 0, &options,
                             "SYN+ACK again");
            break;
        }
        proxy_open_step(g, port, c, x, RESP, roll, 93, paylen);
        break;
    default:
        proxy_open_step(g, port, c, x, RESP, roll, 93, paylen);
        break;
    }
}

/* Host command on a proxied flow: mostly inserts, which keep a proxied
 * entry's fields */
static void proxy_host(ftab_gen *g, population *p, uint64_t m)
{
    proxied *x = &p->px[ftab_gen_below(g, p->px_count)];
    unsigned roll = ftab_gen_below(g, 100);
    uint64_t slot;

    if (roll < 20)
        slot = ftab_gen_host(g, FTAB_OP_QUERY, x->flow, NULL, 0, 0, 0, m,
                             "query of a proxied flow");
    else if (roll < 30)
        slot = ftab_gen_host(g, FTAB_OP_DELETE, x->flow, NULL, 0, 0, 0, m,
                             "delete of a proxied flow");
    else
        slot = ftab_gen_host(g, FTAB_OP_INSERT, x->flow, NULL,
                             roll < 33 ? ARD_ST_PROXY_SYN_SENT
                                       : ARD_ST_SYN_SENT +
                                             ftab_gen_below(g, 5),
                             1000000 + ftab_gen_below(g, 100000000),
                             ftab_gen_below(g, 8), m,
                             "insert on a proxied flow");
    if (!p->free_order)
        x->quiet_until = slot + PX_HOST_QUIET;
}

/* Next packet of a flow's conversation, with some faults mixed in */
static void random_packet(ftab_gen *g, unsigned port, uint64_t c, int flow)
{
    ftab_flow *f = &g->flows[flow];
    unsigned from = ftab_gen_below(g, 2);
    unsigned roll = ftab_gen_below(g, 100);
    unsigned paylen = ftab_gen_chance(g, 50) ? 0 : ftab_gen_below(g, 120);

    if (f->key.proto != ARD_PROTO_TCP) {
        ftab_gen_datagram(g, port, c, flow, from, paylen, "datagram");
        return;
    }
    if (roll < 4) {
        ftab_gen_tcp(g, port, c, flow, from, ACK | PSH,
                     f->next[from] + ftab_gen_below(g, 0x40000000) -
                         0x20000000u,
                     AUTO, paylen, "data at a random sequence");
        return;
    }
    if (roll < 7) {
        ftab_gen_tcp(g, port, c, flow, from, RST, AUTO, AUTO, 0, "RST");
        f->stage = STAGE_IDLE;
        return;
    }
    if (roll < 9) {
        ftab_gen_tcp(g, port, c, flow, from, ACK,
                     AUTO, f->next[from ^ 1] + ftab_gen_below(g, 200000) -
                               100000u,
                     0, "ACK of a random value");
        return;
    }
    if (roll < 10) {
        ftab_gen_tcp(g, port, c, flow, ORIG, SYN, f->next[ORIG] - 1, AUTO, 0,
                     "SYN again");
        return;
    }
    switch (f->stage) {
    case STAGE_IDLE:
        f->next[ORIG] = (uint32_t)ard_rand_next(&g->rand);
        f->fin[0] = f->fin[1] = 0;
        ftab_gen_tcp(g, port, c, flow, ORIG, SYN, AUTO, AUTO, 0, "SYN");
        f->stage = STAGE_SYN;
        break;
    case STAGE_SYN:
        ftab_gen_tcp(g, port, c, flow, RESP, SYN | ACK, AUTO, AUTO, 0,
                     "SYN+ACK");
        f->stage = STAGE_SYNACK;
        break;
    case STAGE_SYNACK:
        ftab_gen_tcp(g, port, c, flow, ORIG, ACK, AUTO, AUTO, 0, "ACK");
        f->stage = STAGE_OPEN;
        break;
    case STAGE_OPEN:
        if (roll < 90) {
            ftab_gen_tcp(g, port, c, flow, from, ACK | PSH, AUTO, AUTO,
                         paylen, "data");
        } else {
            ftab_gen_tcp(g, port, c, flow, from, FIN | ACK, AUTO, AUTO, 0,
                         "FIN");
            f->fin[from] = 1;
            f->stage = STAGE_CLOSING;
        }
        break;
    default:
        if (!f->fin[from]) {
            ftab_gen_tcp(g, port, c, flow, from, FIN | ACK, AUTO, AUTO, 0,
                         "FIN");
            f->fin[from] = 1;
        } else {
            ftab_gen_tcp(g, port, c, flow, from, ACK, AUTO, AUTO, 0, "ACK");
            if (f->fin[from ^ 1] && roll < 60)
                f->stage = STAGE_IDLE;
        }
        break;
    }
}

static void random_host(ftab_gen *g, const population *p, uint64_t m)
{
    int flow = p->flow[ftab_gen_below(g, p->count)];
    const ftab_flow *f = &g->flows[flow];
    unsigned roll = ftab_gen_below(g, 100);
    unsigned state;

    if (roll < 40) {
        ftab_gen_host(g, FTAB_OP_QUERY, flow, NULL, 0, 0, 0, m, "query");
        return;
    }
    if (roll < 60) {
        ftab_gen_host(g, FTAB_OP_DELETE, flow, NULL, 0, 0, 0, m, "delete");
        return;
    }
    /* Host TCP entries start open or closing: the opening states wait
     * for an acknowledgment of an unknown record, which the host case
     * of the host sequence covers */
    if (f->key.proto == ARD_PROTO_TCP)
        state = ARD_ST_ESTABLISHED + ftab_gen_below(g, 3);
    else if (f->key.proto == ARD_PROTO_UDP)
        state = ARD_ST_UDP_NEW + ftab_gen_below(g, 2);
    else
        state = ARD_ST_ICMP_NEW + ftab_gen_below(g, 2);
    ftab_gen_host(g, FTAB_OP_INSERT, flow, NULL, state,
                  1000000 + ftab_gen_below(g, 100000000),
                  ftab_gen_below(g, 8) + (roll & 1 ? ARD_OVL_BASE : 0), m,
                  "insert");
}

/* Population: TCP and UDP keys that share all their buckets, and a few
 * others of each kind. The same seed gives the same keys. */
static void random_population(ftab_gen *g, population *p)
{
    int shared[62];
    unsigned i;

    memset(p, 0, sizeof(*p));
    shared_flows(g, 0, ARD_PROTO_TCP, 56, shared);
    shared_flows(g, 1, ARD_PROTO_UDP, 6, shared + 56);
    for (i = 0; i < 48; i++)
        p->flow[p->count++] = shared[i];
    for (i = 56; i < 62; i++)
        p->flow[p->count++] = shared[i];
    for (i = 0; i < 4; i++)
        p->flow[p->count++] = new_flow(g, 1, ARD_PROTO_TCP);
    for (i = 0; i < 2; i++)
        p->flow[p->count++] = new_flow(g, 0, ARD_PROTO_UDP);
    p->flow[p->count++] = new_flow(g, 0, ARD_PROTO_ICMP);
    p->flow[p->count++] = new_flow(g, 1, ARD_PROTO_ICMPV6);

    /* Add proxied flows, eight in the buckets of the TCP flows above so
     * that P2 can find the table full and eight of their own. Half have C
     * as the high endpoint. */
    for (i = 0; i < PX_FLOWS; i++) {
        proxied *x = &p->px[p->px_count++];

        x->flow = i < 8 ? shared[48 + i] : new_flow(g, i & 1, ARD_PROTO_TCP);
        x->port = i & 1;
        if (i & 2) {
            ard_flow_key *key = &g->flows[x->flow].key;
            uint8_t addr[16];
            uint16_t port = key->sport;

            memcpy(addr, key->src, 16);
            memcpy(key->src, key->dst, 16);
            memcpy(key->dst, addr, 16);
            key->sport = key->dport;
            key->dport = port;
        }
    }
    random_rules(g, p);
}

static void random_traffic(ftab_gen *g, population *pop, uint64_t length)
{
    population p = *pop;
    uint64_t c;
    uint64_t end = g->start + length;
    uint64_t next_host;
    uint64_t next_commit;
    uint64_t next_flush;
    uint64_t next_overlay;
    uint64_t next_key;

    ftab_gen_key(g, g->start + p.key_delay, "first key");
    c = ftab_gen_commit(g, 0, g->start + 3) + 30;
    next_host = c;
    next_commit = c + 4000;
    next_flush = c + 9000;
    next_overlay = c + 500;
    next_key = c + 3000 + ftab_gen_below(g, 6000);

    for (; c < end; c++) {
        unsigned kind = (unsigned)(c % 3);

        if (kind != ARD_SLOT_MAINT) {
            if (c >= g->port_free[kind] && ftab_gen_chance(g, 85)) {
                if (p.px_count && ftab_gen_chance(g, 30))
                    proxy_packet(g, &p, kind, c);
                else if (ftab_gen_chance(g, 3))
                    odd_packet(g, kind, c,
                               p.flow[ftab_gen_below(g, p.count)],
                               ftab_gen_below(g, 5));
                else
                    random_packet(g, kind, c,
                                  p.flow[ftab_gen_below(g, p.count)]);
            }
            continue;
        }
        if (c >= next_commit && c >= g->commit_free) {
            random_rules(g, &p);
            ftab_gen_commit(g, ftab_gen_chance(g, 50), c);
            next_commit = c + 2000 + ftab_gen_below(g, 6000);
        } else if (c >= next_flush && c >= g->host_free) {
            ftab_gen_flush(g, ftab_gen_below(g, 2) ? ftab_gen_below(g, 40)
                                                   : ARD_OVL_BASE +
                                                         ftab_gen_below(g, 4),
                           c);
            next_flush = c + 9000 + ftab_gen_below(g, 9000);
        } else if (c >= next_key && c >= g->host_free &&
                   c >= g->commit_free) {
            /* Apply a new key. It lands in the other slot, so cookies of
             * the key before stay valid until the next apply. */
            ftab_gen_key(g, c, "new key");
            next_key = c + 3000 + ftab_gen_below(g, 6000);
        } else if (c >= next_host && c >= g->host_free) {
            if (p.px_count && ftab_gen_chance(g, 25))
                proxy_host(g, &p, c);
            else
                random_host(g, &p, c);
            next_host = c + 48 + ftab_gen_below(g, 400);
        } else if (c >= next_overlay) {
            unsigned slot = ftab_gen_below(g, 4);

            ftab_gen_overlay(g, slot,
                             ftab_gen_chance(g, 20)
                                 ? -1
                                 : p.flow[ftab_gen_below(g, p.count)],
                             ftab_gen_below(g, 2), pick_action(g),
                             ftab_gen_below(g, 60), c);
            next_overlay = c + 200 + ftab_gen_below(g, 800);
        }
    }
    ftab_ref_finish(end + 60);
}

/* Resend and RST gap short enough that random traffic meets both sides
 * of each */
static void proxy_timing(ftab_cfg *cfg)
{
    cfg->px_resend = 1;
    cfg->px_rst_gap = 90;
    cfg->px_adv_wscale = 9;
    cfg->px_mss[1] = 1300;
}

static void seq_random(ftab_gen *g)
{
    population p;

    random_population(g, &p);
    p.key_delay = 1500;
    random_traffic(g, &p, 150000);
}

/* The same traffic over a tenth of the time, for quick runs */
static void seq_short(ftab_gen *g)
{
    population p;

    random_population(g, &p);
    random_traffic(g, &p, 20000);
}

/* The same traffic with every proxied packet on a random port, so that
 * operations of one flow meet in adjacent slots in any order, with no
 * quiet time after a host command and the server's SYN+ACK free to
 * follow the cookie ACK in the next slot */
static void seq_proxy_free(ftab_gen *g)
{
    population p;

    random_population(g, &p);
    p.free_order = 1;
    random_traffic(g, &p, 20000);
}

/* Reset in the middle of random traffic (the bench cuts the sequence),
 * then the same keys after the init sweep: every lookup must miss */

#define RESET_SEED 0x72657365ull

static void seq_reset(ftab_gen *g)
{
    population p;

    random_population(g, &p);
    random_traffic(g, &p, 40000);
}

static void seq_after_reset(ftab_gen *g)
{
    population p;
    uint64_t c;
    uint64_t m;
    unsigned i;

    random_population(g, &p);
    ftab_gen_commit(g, 0, g->start);

    /* The first slot of each kind after the sweep */
    ftab_gen_datagram(g, 0, ftab_slot_at(g->start, 0), p.flow[48], ORIG, 4,
                      "first port 0 slot after the init sweep");
    ftab_gen_tcp(g, 1, ftab_slot_at(g->start, 1), p.flow[0], RESP, ACK,
                 AUTO, AUTO, 0, "first port 1 slot after the init sweep");
    m = ftab_gen_host(g, FTAB_OP_QUERY, p.flow[1], NULL, 0, 0, 0,
                      ftab_slot_at(g->start, ARD_SLOT_MAINT),
                      "first maintenance slot after the init sweep");

    /* Every flow from both sides, and queries */
    c = round_at(g, g->start + 6);
    for (i = 0; i < p.count; i++) {
        const ftab_flow *f = &g->flows[p.flow[i]];

        if (f->key.proto == ARD_PROTO_TCP)
            ftab_gen_tcp(g, 0, c, p.flow[i], RESP, ACK, AUTO, AUTO, 0,
                         "answer after the reset");
        else
            ftab_gen_datagram(g, 0, c, p.flow[i], RESP, 4,
                              "answer after the reset");
        touch(g, 1, c + 1, p.flow[i], ORIG, "packet after the reset");
        c += 3;
    }
    for (i = 0; i < p.count; i += 4)
        m = ftab_gen_host(g, FTAB_OP_QUERY, p.flow[i], NULL, 0, 0, 0, m,
                          "query after the reset");
    ftab_ref_finish(m + 60);
}

/* The microsecond time across its wrap: a SYN+ACK in the last
 * microsecond and the ACK in the first, entries that reach their timeout
 * at the wrap or after it, long timeouts and scanner steps on both sides
 * of the wrap. Cycle w is the first of microsecond 0. */

#define EDGE_SHORT ARD_TIMEOUT_MIN_US
#define EDGE_LONG 3000u
#define EDGE_LAST_LIVE 999u
#define EDGE_LEAD (EDGE_LONG - EDGE_LAST_LIVE + 4u)
#define EDGE_PAIRS 12
#define EDGE_HOST_RULE 70u

static void edge_timeouts(ftab_cfg *cfg)
{
    cfg->timeouts[ARD_ST_SYN_SENT - 1] = EDGE_SHORT;
    cfg->timeouts[ARD_ST_SYN_RECV - 1] = EDGE_SHORT;
    cfg->timeouts[ARD_ST_UDP_NEW - 1] = EDGE_SHORT;
    cfg->timeouts[ARD_ST_UDP_REPLIED - 1] = ARD_TIMEOUT_MAX_US;
    cfg->timeouts[ARD_ST_ICMP_NEW - 1] = 0x80000000u;
    cfg->timeouts[ARD_ST_ICMP_REPLIED - 1] = 0x7FFFFFFFu;
}

/* Fail the sequence when a case does not land where it must */
static void edge_at(const ftab_gen *g, uint64_t want, uint64_t got,
                    uint32_t us)
{
    if (got != want || ftab_gen_now(g, got) != us)
        ftab_ref_bad_stimulus("time wrap case meant for cycle %llu at time "
                              "0x%08x took cycle %llu at time 0x%08x",
                              (unsigned long long)want, (unsigned)us,
                              (unsigned long long)got,
                              (unsigned)ftab_gen_now(g, got));
}

static uint64_t edge_host(ftab_gen *g, unsigned kind, int flow,
                          unsigned state, uint32_t timeout, uint64_t at,
                          uint32_t us, const char *note)
{
    uint64_t slot = ftab_gen_host(g, kind, flow, NULL, state, timeout,
                                  EDGE_HOST_RULE, at, note);

    edge_at(g, ftab_slot_at(at, ARD_SLOT_MAINT), slot, us);
    return slot;
}

static void edge_datagram(ftab_gen *g, uint64_t c, int flow, unsigned from,
                          const char *note)
{
    edge_at(g, c,
            ftab_gen_datagram(g, (unsigned)(c % 3), c, flow, from, 10, note),
            ftab_gen_now(g, c));
}

static void edge_tcp(ftab_gen *g, uint64_t c, int flow, unsigned from,
                     unsigned flags, const char *note)
{
    edge_at(g, c,
            ftab_gen_tcp(g, (unsigned)(c % 3), c, flow, from, flags, AUTO,
                         AUTO, 0, note),
            ftab_gen_now(g, c));
}

/* Find a UDP key whose table-0 bucket is the given one */
static int edge_flow_in(ftab_gen *g, unsigned bucket)
{
    ard_flow_key key;
    unsigned buckets[ARD_FT_TABLES];
    unsigned tries;

    for (tries = 0; tries < 200000; tries++) {
        ftab_keys_random(0, ARD_PROTO_UDP, &g->rand, &key);
        ftab_ref_buckets(&key, g->cfg.salt0, g->cfg.salt1, buckets);
        if (buckets[0] == bucket)
            return ftab_gen_flow(g, &key);
    }
    ftab_ref_bad_stimulus("no key found for bucket %u", bucket);
    return ftab_gen_flow(g, &key);
}

/* Find the first scanner step at or after a cycle, and a flow in the
 * bucket it visits */
static uint64_t edge_scan(ftab_gen *g, uint64_t after, int *flow)
{
    uint64_t x = ftab_slot_at(after, ARD_SLOT_MAINT);

    while (ftab_gen_scan_index(g, x) < 0)
        x += 3;
    *flow = edge_flow_in(g, (unsigned)ftab_gen_scan_index(g, x));
    return x;
}

/* What the two operations of a pair across the wrap do */
enum {
    PAIR_HANDSHAKE,  /* SYN+ACK, then the originator's ACK */
    PAIR_REFRESH,    /* reply at the timeout, then a datagram */
    PAIR_AT_TIMEOUT, /* SYN+ACK at the timeout of SYN_SENT, then the ACK */
    PAIR_FIRST,      /* first datagram, then the reply */
    PAIR_HOST        /* host insert, then data */
};

static void seq_time_edges(ftab_gen *g)
{
    /* Pairs across the wrap: the first operation in the last
     * microsecond, the second in the first, as cycle offsets from w. The
     * host insert at w - 1 is queued with the other host commands. */
    static const struct {
        int first;
        int second;
        unsigned role;
    } pairs[EDGE_PAIRS] = {
        {-2, 0, PAIR_HANDSHAKE},   {-3, 1, PAIR_REFRESH},
        {-5, 4, PAIR_AT_TIMEOUT},  {-6, 6, PAIR_HANDSHAKE},
        {-8, 7, PAIR_REFRESH},     {-9, 9, PAIR_FIRST},
        {-11, 10, PAIR_HANDSHAKE}, {-12, 12, PAIR_HANDSHAKE},
        {-14, 13, PAIR_FIRST},     {-15, 15, PAIR_HANDSHAKE},
        {-17, 16, PAIR_HANDSHAKE}, {-1, 3, PAIR_HOST}};
    int rv[EDGE_PAIRS];
    int refresh[EDGE_PAIRS];
    int first[EDGE_PAIRS];
    int at_edge;
    int edge_live[2];
    int edge_dead[2];
    int late[5];
    int exact[4];
    int lasting[4];
    int shortly[2];
    int late_host[2];
    int host_tcp;
    int echo;
    int scan_kept;
    int scan_removed;
    int scan_young;
    uint64_t w;
    uint64_t c;
    uint64_t m;
    uint64_t x[3];
    unsigned i;
    static const uint32_t lasting_timeouts[4] = {
        ARD_TIMEOUT_MAX_US, 0x80000001u, 0x80000000u, 0x7FFFFFFFu};

    /* Make the flows and their rules. The scanner cases take their keys
     * later and fall under the UDP rule at the end. */
    for (i = 0; i < EDGE_PAIRS; i++) {
        rv[i] = refresh[i] = first[i] = -1;
        if (pairs[i].role == PAIR_HANDSHAKE) {
            rv[i] = new_flow(g, i & 1, ARD_PROTO_TCP);
            flow_rules(g, rv[i], ARD_ACT_CREATE, ARD_ACT_CHECK);
        } else if (pairs[i].role == PAIR_REFRESH) {
            refresh[i] = new_flow(g, 0, ARD_PROTO_UDP);
            flow_rules(g, refresh[i], ARD_ACT_CREATE, ARD_ACT_CHECK);
        } else if (pairs[i].role == PAIR_FIRST) {
            first[i] = new_flow(g, 1, ARD_PROTO_UDP);
            flow_rules(g, first[i], ARD_ACT_CREATE, ARD_ACT_CHECK);
        }
    }
    for (i = 0; i < 2; i++) {
        edge_live[i] = new_flow(g, i, ARD_PROTO_UDP);
        edge_dead[i] = new_flow(g, i, ARD_PROTO_UDP);
        flow_rules(g, edge_live[i], ARD_ACT_CREATE, ARD_ACT_CHECK);
        flow_rules(g, edge_dead[i], ARD_ACT_CREATE, ARD_ACT_CHECK);
    }
    for (i = 0; i < 5; i++) {
        late[i] = new_flow(g, i & 1, ARD_PROTO_UDP);
        flow_rules(g, late[i], ARD_ACT_CREATE, ARD_ACT_CHECK);
    }
    for (i = 0; i < 4; i++) {
        exact[i] = new_flow(g, i & 1, ARD_PROTO_UDP);
        lasting[i] = new_flow(g, i & 1, ARD_PROTO_UDP);
        flow_rules(g, exact[i], ARD_ACT_CHECK, ARD_ACT_CHECK);
        flow_rules(g, lasting[i], ARD_ACT_CHECK, ARD_ACT_CHECK);
    }
    for (i = 0; i < 2; i++) {
        shortly[i] = new_flow(g, 0, ARD_PROTO_UDP);
        late_host[i] = new_flow(g, 1, ARD_PROTO_UDP);
        flow_rules(g, shortly[i], ARD_ACT_CHECK, ARD_ACT_CHECK);
        flow_rules(g, late_host[i], ARD_ACT_CHECK, ARD_ACT_CHECK);
    }
    host_tcp = new_flow(g, 0, ARD_PROTO_TCP);
    flow_rules(g, host_tcp, ARD_ACT_CHECK, ARD_ACT_CHECK);
    at_edge = new_flow(g, 0, ARD_PROTO_TCP);
    flow_rules(g, at_edge, ARD_ACT_CREATE, ARD_ACT_CHECK);
    echo = new_flow(g, 0, ARD_PROTO_ICMP);
    flow_rules(g, echo, ARD_ACT_CREATE, ARD_ACT_CHECK);
    ftab_gen_rule_proto(g, ARD_PROTO_UDP, ARD_ACT_CREATE);
    ftab_gen_commit(g, 0, g->start + 3);
    w = ftab_gen_us_cycle(g, 0);

    /* Queue the host commands first and in time order, because each one
     * moves the scanner steps after it */
    m = ftab_gen_us_cycle(g, EDGE_LAST_LIVE - EDGE_LONG);
    for (i = 0; i < 4; i++)
        m = edge_host(g, FTAB_OP_INSERT, exact[i], ARD_ST_UDP_NEW,
                      EDGE_LONG, m, EDGE_LAST_LIVE - EDGE_LONG,
                      "insert, expires at its timeout after the wrap") +
            FTAB_HOST_SPACING;
    for (i = 0; i < 4; i++)
        ftab_gen_host(g, FTAB_OP_INSERT, lasting[i], NULL, ARD_ST_UDP_NEW,
                      lasting_timeouts[i], EDGE_HOST_RULE, m,
                      "insert with a long timeout");
    m = ftab_gen_us_cycle(g, 0u - EDGE_SHORT - 1);
    for (i = 0; i < 2; i++)
        m = edge_host(g, FTAB_OP_INSERT, shortly[i], ARD_ST_UDP_NEW,
                      EDGE_SHORT, m, 0u - EDGE_SHORT - 1,
                      "insert, expires at the wrap") + FTAB_HOST_SPACING;
    m = ftab_gen_us_cycle(g, 0u - 1);
    for (i = 0; i < 2; i++)
        m = edge_host(g, FTAB_OP_INSERT, late_host[i], ARD_ST_UDP_NEW,
                      EDGE_SHORT, m, 0u - 1,
                      "insert in the last microsecond") + FTAB_HOST_SPACING;
    edge_host(g, FTAB_OP_QUERY, shortly[1], 0, 0, w - 49, 0u - 1,
              "query at its timeout in the last microsecond");
    edge_host(g, FTAB_OP_INSERT, host_tcp, ARD_ST_ESTABLISHED, EDGE_SHORT,
              w - 1, 0u - 1, "insert in the last slot before the wrap");
    edge_host(g, FTAB_OP_QUERY, shortly[0], 0, 0, w + 47, 0,
              "query one microsecond past its timeout, after the wrap");
    m = w + 95;
    for (i = 0; i < 4; i++)
        m = edge_host(g, FTAB_OP_QUERY, lasting[i], 0, 0, m, 0,
                      "query of a long timeout after the wrap") +
            FTAB_HOST_SPACING;

    /* Pick one scanner step in the last microsecond, at the timeout of
     * the entry it visits, and two after the wrap */
    x[0] = edge_scan(g, w - 150, &scan_kept);
    x[1] = edge_scan(g, w + 320, &scan_removed);
    x[2] = edge_scan(g, x[1] + 1, &scan_young);

    /* Query at the timeouts after the wrap */
    m = ftab_gen_us_cycle(g, EDGE_LAST_LIVE);
    edge_host(g, FTAB_OP_QUERY, late_host[0], 0, 0, m, EDGE_LAST_LIVE,
              "query at the timeout after the wrap");
    edge_host(g, FTAB_OP_QUERY, exact[0], 0, 0, m + 48, EDGE_LAST_LIVE,
              "query at the long timeout after the wrap");
    m = ftab_gen_us_cycle(g, EDGE_LAST_LIVE + 1);
    edge_host(g, FTAB_OP_QUERY, late_host[1], 0, 0, m, EDGE_LAST_LIVE + 1,
              "query one microsecond past the timeout");
    edge_host(g, FTAB_OP_QUERY, exact[1], 0, 0, m + 48, EDGE_LAST_LIVE + 1,
              "query one microsecond past the long timeout");
    m = ftab_gen_us_cycle(g, EDGE_LAST_LIVE + 12);
    for (i = 0; i < 4; i++)
        m = ftab_gen_host(g, FTAB_OP_QUERY, lasting[i], NULL, 0, 0, 0, m,
                          "query of a long timeout after the sweeps") + 1;
    for (i = 0; i < 2; i++)
        m = ftab_gen_host(g, FTAB_OP_QUERY, shortly[i], NULL, 0, 0, 0, m,
                          "query after the sweeps") + 1;

    /* Create entries that reach their timeout at the wrap */
    c = ftab_gen_us_cycle(g, 0u - EDGE_SHORT - 1);
    for (i = 0; i < EDGE_PAIRS; i++) {
        if (refresh[i] >= 0) {
            edge_datagram(g, c, refresh[i], ORIG, "create");
            c += 3;
        }
    }
    for (i = 0; i < 2; i++) {
        edge_datagram(g, c, edge_live[i], ORIG, "create");
        edge_datagram(g, c + 1, edge_dead[i], ORIG, "create");
        c += 3;
    }
    edge_tcp(g, c, at_edge, ORIG, SYN, "SYN, answered at its timeout");
    edge_datagram(g, c + 1, echo, ORIG, "echo request, timeout 2^31");
    edge_datagram(g, c + 3, scan_kept, ORIG, "create, scanned at its timeout");
    edge_datagram(g, c + 4, scan_removed, ORIG,
                  "create, scanned past its timeout");

    /* Open the handshakes three microseconds before the wrap */
    c = ftab_gen_us_cycle(g, 0u - 3);
    for (i = 0; i < EDGE_PAIRS; i++) {
        if (rv[i] >= 0 && pairs[i].role == PAIR_HANDSHAKE) {
            edge_tcp(g, c, rv[i], ORIG, SYN, "SYN");
            c += 3;
        }
    }

    /* Create entries early in the last two microseconds */
    c = ftab_gen_us_cycle(g, 0u - 2) + 30;
    edge_datagram(g, c, late[3], ORIG, "create two microseconds before");
    edge_datagram(g, c + 1, late[4], ORIG, "create two microseconds before");
    c = ftab_gen_us_cycle(g, 0u - 1) + 30;
    for (i = 0; i < 3; i++)
        edge_datagram(g, c + 3 * i, late[i], ORIG,
                      "create in the last microsecond");
    edge_datagram(g, c + 10, scan_young, ORIG,
                  "create in the last microsecond, scanned after the wrap");

    /* Check that the scanner keeps an entry at its timeout */
    edge_datagram(g, x[0] + 1, scan_kept, RESP,
                  "reply after the scanner step at the timeout");

    /* Reply on entries at their timeout in the last microsecond */
    edge_datagram(g, w - 21, edge_live[0], RESP,
                  "reply at the timeout, last microsecond");
    edge_datagram(g, w - 20, edge_live[1], RESP,
                  "reply at the timeout, last microsecond");

    /* Send the pairs in time order */
    {
        /* Sort the offsets from w */
        int order[2 * EDGE_PAIRS];
        unsigned count = 0;
        unsigned a;
        unsigned b;

        for (i = 0; i < EDGE_PAIRS; i++) {
            order[count++] = pairs[i].first;
            order[count++] = pairs[i].second;
        }
        for (a = 1; a < count; a++) {
            for (b = a; b > 0 && order[b - 1] > order[b]; b--) {
                int t = order[b];

                order[b] = order[b - 1];
                order[b - 1] = t;
            }
        }
        for (a = 0; a < count; a++) {
            uint64_t at = w + (uint64_t)(int64_t)order[a];

            for (i = 0; i < EDGE_PAIRS; i++) {
                int is_first = pairs[i].first == order[a];

                if (!is_first && pairs[i].second != order[a])
                    continue;
                switch (pairs[i].role) {
                case PAIR_HANDSHAKE:
                    if (is_first)
                        edge_tcp(g, at, rv[i], RESP, SYN | ACK,
                                 "SYN+ACK in the last microsecond");
                    else
                        edge_tcp(g, at, rv[i], ORIG, ACK,
                                 "ACK in the first microsecond, must hit");
                    break;
                case PAIR_REFRESH:
                    if (is_first)
                        edge_datagram(g, at, refresh[i], RESP,
                                      "reply at the timeout, refreshes SEEN");
                    else
                        edge_datagram(g, at, refresh[i], ORIG,
                                      "datagram after the wrap, needs the "
                                      "refreshed SEEN");
                    break;
                case PAIR_AT_TIMEOUT:
                    if (is_first)
                        edge_tcp(g, at, at_edge, RESP, SYN | ACK,
                                 "SYN+ACK at the timeout of SYN_SENT");
                    else
                        edge_tcp(g, at, at_edge, ORIG, ACK,
                                 "ACK after the wrap, must hit");
                    break;
                case PAIR_HOST:
                    if (!is_first)
                        edge_tcp(g, at, host_tcp, ORIG, ACK | PSH,
                                 "data after a host insert in the last "
                                 "slot");
                    break;
                default:
                    if (is_first)
                        edge_datagram(g, at, first[i], ORIG,
                                      "first datagram in the last "
                                      "microsecond");
                    else
                        edge_datagram(g, at, first[i], RESP,
                                      "reply in the first microsecond");
                    break;
                }
            }
        }
    }

    /* Reply on entries one microsecond past their timeout */
    edge_datagram(g, w + 19, edge_dead[0], RESP,
                  "reply one microsecond past the timeout");
    edge_datagram(g, w + 21, edge_dead[1], RESP,
                  "reply one microsecond past the timeout");

    /* Answer right after the scanner steps past the wrap */
    edge_datagram(g, x[1] + 1, scan_removed, RESP,
                  "reply after the scanner step past the timeout");
    edge_datagram(g, x[2] + 1, scan_young, RESP,
                  "reply after the scanner step, one microsecond old");

    /* Reach long timeouts and established flows after the wrap */
    c = ftab_gen_us_cycle(g, 5);
    edge_datagram(g, c, echo, RESP, "echo reply after the wrap");
    for (i = 0; i < 4; i++)
        edge_datagram(g, c + 1 + 3 * i, lasting[i], RESP,
                      "reply on a long timeout after the wrap");
    c += 15;
    for (i = 0; i < EDGE_PAIRS; i++) {
        if (rv[i] >= 0 && pairs[i].role == PAIR_HANDSHAKE) {
            edge_tcp(g, c, rv[i], RESP, ACK | PSH, "data after the wrap");
            c += 3;
        }
    }

    /* Check expiry after the wrap, exactly at the timeout, for entries
     * seen in the last two microseconds and for EDGE_LONG */
    c = ftab_gen_us_cycle(g, EDGE_LAST_LIVE - 1) + 30;
    edge_datagram(g, c, late[3], RESP, "reply at the timeout");
    edge_datagram(g, ftab_gen_us_cycle(g, EDGE_LAST_LIVE) + 30, late[4],
                  RESP, "reply one microsecond past the timeout");
    c = ftab_gen_us_cycle(g, EDGE_LAST_LIVE) + 60;
    edge_datagram(g, c, late[0], RESP, "reply at the timeout");
    edge_datagram(g, c + 1, exact[2], RESP, "reply at the long timeout");
    c = ftab_gen_us_cycle(g, EDGE_LAST_LIVE + 1);
    edge_datagram(g, c - 2, late[2], RESP,
                  "reply that refreshes SEEN at the timeout");
    edge_datagram(g, c, late[2], ORIG,
                  "datagram one microsecond later, needs the refreshed SEEN");
    edge_datagram(g, c + 1, late[1], RESP,
                  "reply one microsecond past the timeout");
    edge_datagram(g, c + 3, exact[3], RESP,
                  "reply one microsecond past the long timeout");

    /* Reach the long timeouts again at the end */
    c = ftab_gen_us_cycle(g, EDGE_LAST_LIVE + 14);
    edge_datagram(g, c, echo, ORIG, "echo request at the end");
    for (i = 0; i < 4; i++)
        edge_datagram(g, c + 1 + 3 * i, lasting[i], ORIG,
                      "datagram on a long timeout at the end");
    c += 15;
    for (i = 0; i < EDGE_PAIRS; i++) {
        if (rv[i] >= 0 && pairs[i].role == PAIR_HANDSHAKE) {
            edge_tcp(g, c, rv[i], ORIG, ACK | PSH, "data at the end");
            c += 3;
        }
    }
    ftab_ref_finish(c + 100);
}

const ftab_seq ftab_sequences[] = {
    {"basic", 0x62617369ull, NULL, seq_basic, 0, 0, 0, 0},
    {"random", 0x72616e64ull, proxy_timing, seq_random, 0, 0, 1, 0},
    {"adjacent", 0x61646a61ull, NULL, seq_adjacent, 0, 0, 0, 0},
    {"bucket", 0x6275636bull, NULL, seq_bucket, 0, 0, 0, 0},
    {"wrap", 0x77726170ull, NULL, seq_wrap, 0, 0, 0, 0},
    {"host", 0x686f7374ull, NULL, seq_host, 0, 0, 0, 0},
    {"flush", 0x666c7573ull, NULL, seq_flush, 0, 0, 0, 0},
    {"flush_near", 0x666c6e72ull, NULL, seq_flush_near, 0, 0, 0, 0},
    {"expiry", 0x65787069ull, short_timeouts, seq_expiry, 0, 0, 0, 0},
    {"scan", 0x7363616eull, short_timeouts, seq_scan, 0, 0, 0, 0},
    {"reset", RESET_SEED, proxy_timing, seq_reset, 25000, 0, 0, 0},
    {"after_reset", RESET_SEED, NULL, seq_after_reset, 0, 0, 0, 0},
    {"short", 0x73686f72ull, proxy_timing, seq_short, 0, 0, 1, 0},

    /* Run only when named */
    {"proxy_free", 0x70667265ull, proxy_timing, seq_proxy_free, 0, 0, 1, 1},

    /* Sequences that run the time across its wrap. All but the first
     * repeat a sequence above, with the wrap the given number of
     * microseconds after the first operation. */
    {"time_edges", 0x65646765ull, edge_timeouts, seq_time_edges, 0, EDGE_LEAD, 0, 0},
    {"expiry_time_wrap", 0x65787069ull, short_timeouts, seq_expiry, 0, 3, 0, 0},
    {"scan_time_wrap", 0x7363616eull, short_timeouts, seq_scan, 0, 3, 0, 0},
    {"adjacent_time_wrap", 0x61646a61ull, NULL, seq_adjacent, 0, 3, 0, 0},
    {"bucket_time_wrap", 0x6275636bull, NULL, seq_bucket, 0, 8, 0, 0},
    {"host_time_wrap", 0x686f7374ull, NULL, seq_host, 0, 5, 0, 0},
    {"flush_time_wrap", 0x666c7573ull, NULL, seq_flush, 0, 50, 0, 0},
    {"random_time_wrap", 0x72616e64ull, proxy_timing, seq_random, 0, 160, 0, 0},
};

const unsigned ftab_sequence_count =
    sizeof(ftab_sequences) / sizeof(ftab_sequences[0]);
