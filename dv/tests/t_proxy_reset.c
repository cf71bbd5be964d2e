/* Resets with generated frames queued */

#include <stdio.h>
#include <string.h>

#include "tb_check.h"
#include "tb_gen.h"
#include "tb_ref.h"

#define PR_MAX_RULES 8
#define PR_MAX_FRAME 2048
#define PR_QUEUED 5
#define PR_SLOW_BEATS 30
#define PR_SLOW_GAP 9
#define PR_BURST_FRAMES 6
#define PR_BURST_LEN 1024
#define PR_SMALL_LEN 200
#define PR_SMALL_GAP 30
#define PR_TRAFFIC_CYCLES 1200
#define PR_POLL_LIMIT 3000
#define PR_QUIET_UNTIL 200
#define PR_GEN_WAIT 20000

/* Rules of proxy.rules */
#define PR_RULE_PROXY6 1
#define PR_RULE_COUNT 4

/* Client port: clients send on port 0, the server answers on port 1 */
#define PR_CLIENT_PORT 0
#define PR_SERVER_PORT 1
#define PR_COOKIE_OUTPUT 1
#define PR_SERVER_OUTPUT 0

/* Settings held off their reset values when the reset comes */
#define PR_ADV ((5u << 16) | 1380u)
#define PR_HOPS 0x3E3Du
#define PR_RST_GAP 900u
#define PR_RESEND 2000u
#define PR_LINK_RATE 0x1C00u
#define PR_SLACK1 1200u
#define PR_PROXY_TIMEOUT 9000u

static const unsigned reset_lengths[] = {1, 2, 3, 8};

/* Reset values that the specification gives */
static const struct {
    const char *name;
    uint32_t addr;
    uint32_t value;
} proxy_resets[] = {
    {"PX_KEY[0]", ARD_REG_PX_KEY(0), 0},
    {"PX_KEY[1]", ARD_REG_PX_KEY(1), 0},
    {"PX_KEY[2]", ARD_REG_PX_KEY(2), 0},
    {"PX_KEY[3]", ARD_REG_PX_KEY(3), 0},
    {"PX_STATUS", ARD_REG_PX_STATUS, 0},
    {"PX_MSS[0]", ARD_REG_PX_MSS(0), 536},
    {"PX_MSS[1]", ARD_REG_PX_MSS(1), 1220},
    {"PX_MSS[2]", ARD_REG_PX_MSS(2), 1440},
    {"PX_MSS[3]", ARD_REG_PX_MSS(3), 1460},
    {"PX_ADV", ARD_REG_PX_ADV, 0x000705B4},
    {"PX_HOPS", ARD_REG_PX_HOPS, 0x4040},
    {"PX_RST_GAP", ARD_REG_PX_RST_GAP, 450},
    {"PX_RESEND", ARD_REG_PX_RESEND, 1000000},
    {"LINK_RATE[0]", ARD_REG_LINK_RATE(0), 0x1BC7},
    {"LINK_RATE[1]", ARD_REG_LINK_RATE(1), 0x1BC7},
    {"LINK_SLACK[0]", ARD_REG_LINK_SLACK(0), 1536},
    {"LINK_SLACK[1]", ARD_REG_LINK_SLACK(1), 1536},
    {"TIMEOUT[9]", ARD_REG_TIMEOUT(9), 5000000},
};

/* One TCP segment or UDP datagram */
typedef struct pr_seg {
    unsigned fam;
    unsigned proto;
    uint8_t src[16];
    uint8_t dst[16];
    uint16_t sport;
    uint16_t dport;
    uint32_t seq;
    uint32_t ack;
    unsigned flags;
    uint16_t win;
    unsigned mss;
    unsigned ws;
    unsigned paylen;
} pr_seg;

/* One proxied connection, in each side's own numbers */
typedef struct pr_conn {
    uint8_t client[16];
    uint8_t server[16];
    uint16_t cport;
    uint16_t sport;
    uint32_t isn_c;
    uint32_t isn_s;
    uint32_t cookie;
} pr_conn;

static ard_rule rules[PR_MAX_RULES];
static unsigned rule_count;

/* Frame building */

static void put16(uint8_t *p, unsigned v)
{
    p[0] = (uint8_t)(v >> 8);
    p[1] = (uint8_t)v;
}

static void put32(uint8_t *p, uint32_t v)
{
    put16(p, v >> 16);
    put16(p + 2, v & 0xFFFF);
}

static uint32_t add_bytes(const uint8_t *data, unsigned len, uint32_t sum)
{
    for (unsigned i = 0; i + 1 < len; i += 2) {
        sum += (uint32_t)data[i] << 8 | data[i + 1];
    }
    if (len & 1) {
        sum += (uint32_t)data[len - 1] << 8;
    }
    return sum;
}

static uint16_t fold(uint32_t sum)
{
    while (sum >> 16) {
        sum = (sum & 0xFFFF) + (sum >> 16);
    }
    return (uint16_t)~sum;
}

static unsigned build_frame(const pr_seg *seg, int port, uint8_t *frame)
{
    unsigned alen = seg->fam ? 16 : 4;
    unsigned optlen = 0;
    unsigned hdr;
    unsigned l4len;
    unsigned l3 = 14;
    unsigned l4;
    uint32_t sum;
    unsigned len;

    memset(frame, 0, PR_MAX_FRAME);

    /* Write the Ethernet header */
    frame[0] = 0x02;
    frame[5] = (uint8_t)(port == 0 ? 2 : 1);
    frame[6] = 0x02;
    frame[11] = (uint8_t)(port == 0 ? 1 : 2);
    put16(frame + 12, seg->fam ? 0x86DD : 0x0800);

    /* Place the TCP options */
    if (seg->proto == ARD_PROTO_TCP) {
        uint8_t *opt = frame + l3 + (seg->fam ? 40 : 20) + 20;

        if (seg->mss != 0) {
            opt[optlen++] = 2;
            opt[optlen++] = 4;
            put16(opt + optlen, seg->mss);
            optlen += 2;
        }
        if (seg->ws != 15) {
            opt[optlen++] = 1;
            opt[optlen++] = 3;
            opt[optlen++] = 3;
            opt[optlen++] = (uint8_t)seg->ws;
        }
        hdr = 20 + optlen;
    } else {
        hdr = 8;
    }
    l4len = hdr + seg->paylen;

    /* Write the IP header */
    if (seg->fam) {
        put32(frame + l3, 0x60000000u);
        put16(frame + l3 + 4, l4len);
        frame[l3 + 6] = (uint8_t)seg->proto;
        frame[l3 + 7] = 64;
        memcpy(frame + l3 + 8, seg->src, 16);
        memcpy(frame + l3 + 24, seg->dst, 16);
        l4 = l3 + 40;
    } else {
        frame[l3] = 0x45;
        put16(frame + l3 + 2, 20 + l4len);
        put16(frame + l3 + 6, 0x4000);
        frame[l3 + 8] = 64;
        frame[l3 + 9] = (uint8_t)seg->proto;
        memcpy(frame + l3 + 12, seg->src, 4);
        memcpy(frame + l3 + 16, seg->dst, 4);
        put16(frame + l3 + 10, fold(add_bytes(frame + l3, 20, 0)));
        l4 = l3 + 20;
    }

    /* Write the transport header and payload */
    put16(frame + l4, seg->sport);
    put16(frame + l4 + 2, seg->dport);
    if (seg->proto == ARD_PROTO_TCP) {
        put32(frame + l4 + 4, seg->seq);
        put32(frame + l4 + 8, seg->ack);
        frame[l4 + 12] = (uint8_t)((5 + optlen / 4) << 4);
        frame[l4 + 13] = (uint8_t)seg->flags;
        put16(frame + l4 + 14, seg->win);
    } else {
        put16(frame + l4 + 4, l4len);
    }
    for (unsigned i = 0; i < seg->paylen; i++) {
        frame[l4 + hdr + i] = (uint8_t)tb_rand();
    }

    /* Sum the pseudo-header and the segment */
    sum = add_bytes(seg->src, alen, 0);
    sum = add_bytes(seg->dst, alen, sum);
    sum += seg->proto + l4len;
    sum = add_bytes(frame + l4, l4len, sum);
    put16(frame + l4 + (seg->proto == ARD_PROTO_TCP ? 16 : 6), fold(sum));

    len = l4 + l4len;
    return len < 60 ? 60 : len;
}

/* Segments of a connection and forwarded traffic */

static void conn_init(pr_conn *conn, unsigned id)
{
    static const uint8_t client_net[6] = {0x20, 0x01, 0x0D, 0xB8, 0x00, 0x03};
    static const uint8_t server_net[6] = {0x20, 0x01, 0x0D, 0xB8, 0x03, 0x00};

    memset(conn, 0, sizeof *conn);
    memcpy(conn->client, client_net, sizeof client_net);
    memcpy(conn->server, server_net, sizeof server_net);
    conn->client[14] = (uint8_t)(id >> 8);
    conn->client[15] = (uint8_t)id;
    conn->server[15] = 1;
    conn->cport = (uint16_t)(20000 + id);
    conn->sport = 443;
    conn->isn_c = (uint32_t)tb_rand();
    conn->isn_s = (uint32_t)tb_rand();
}

static void conn_seg(const pr_conn *conn, int from_server, unsigned flags,
                     pr_seg *seg)
{
    memset(seg, 0, sizeof *seg);
    seg->fam = 1;
    seg->proto = ARD_PROTO_TCP;
    memcpy(seg->src, from_server ? conn->server : conn->client, 16);
    memcpy(seg->dst, from_server ? conn->client : conn->server, 16);
    seg->sport = from_server ? conn->sport : conn->cport;
    seg->dport = from_server ? conn->cport : conn->sport;
    seg->flags = flags;
    seg->win = 65535;
    seg->ws = 15;
}

static tb_pkt *send_seg(const pr_seg *seg, int port)
{
    uint8_t frame[PR_MAX_FRAME];
    unsigned len = build_frame(seg, port, frame);

    return tb_send(port, frame, len, 0, NULL);
}

static void conn_key(const pr_conn *conn, ard_flow_key *key)
{
    memset(key, 0, sizeof *key);
    key->fam = 1;
    key->proto = ARD_PROTO_TCP;
    memcpy(key->src, conn->client, 16);
    memcpy(key->dst, conn->server, 16);
    key->sport = conn->cport;
    key->dport = conn->sport;
}

/* UDP frame of a given length, which the allow rule forwards */
static unsigned udp_frame(int port, unsigned len, uint8_t *frame)
{
    pr_seg seg;

    memset(&seg, 0, sizeof seg);
    seg.proto = ARD_PROTO_UDP;
    put32(seg.src, port == 0 ? 0x0A140001u : 0x0A150001u);
    put32(seg.dst, port == 0 ? 0x0A150001u : 0x0A140001u);
    seg.sport = 5000;
    seg.dport = 6000;
    seg.paylen = len - 14 - 20 - 8;
    return build_frame(&seg, port, frame);
}

/* Wait for the packet's first beat to reach the end of its delay line */
static int wait_resolved(const tb_pkt *pkt)
{
    if (pkt == NULL) {
        return 0;
    }
    while (!pkt->resolved) {
        tb_wait(4);
    }
    return 1;
}

static int expect_kind(const char *what, const tb_pkt *pkt, unsigned kind)
{
    if (!wait_resolved(pkt)) {
        tb_fail("%s was not sent", what);
        return 0;
    }
    return tb_expect_u32(what, pkt->result.desc.kind, kind);
}

static void query_state(const char *what, const ard_flow_key *key,
                        unsigned status, unsigned state)
{
    ard_flow_rsp rtl;
    ard_flow_rsp mdl;

    memset(&rtl, 0, sizeof rtl);
    memset(&mdl, 0, sizeof mdl);
    ard_flow_query(tb_rtl(), key, &rtl);
    ard_flow_query(tb_mdl(), key, &mdl);
    tb_expect_same_rsp(what, &rtl, &mdl, 1);
    tb_expect_u32(what, rtl.status, status);
    if (status == ARD_CS_DONE) {
        tb_expect_u32(what, rtl.state, state);
    }
}

static void stat_both(const char *what, unsigned index, uint32_t expected)
{
    uint32_t rtl = 0;
    uint32_t mdl = 0;

    tb_reg_read(ARD_REG_STAT(index), &rtl);
    ard_reg_read(tb_mdl_now(), ARD_REG_STAT(index), &mdl);
    tb_expect_u32(what, rtl, expected);
    tb_expect_u32(what, mdl, expected);
}

/* Policy and a key, as after every reset */
static void proxy_start(void)
{
    uint32_t status = 0;

    tb_wait_init_done();
    tb_load_policy(rules, rule_count, 0);
    for (unsigned j = 0; j < ARD_PX_KEY_WORDS; j++) {
        tb_write_both(ARD_REG_PX_KEY(j), (uint32_t)tb_rand());
    }
    tb_write_both(ARD_REG_PX_KEY_APPLY, 1);
    status = tb_check_reg("PX_STATUS", ARD_REG_PX_STATUS, ~0u);
    tb_expect_u32("PX_STATUS after the first apply", status,
                  ARD_PX_STATUS_KEY0_VALID);
}

/* Client SYN and its cookie ACK, leaving the entry in PROXY_SYN_SENT */
static int open_half(pr_conn *conn)
{
    pr_seg seg;
    const tb_pkt *pkt;

    conn_seg(conn, 0, 0x02, &seg);
    seg.seq = conn->isn_c;
    seg.mss = 1460;
    seg.ws = 7;
    pkt = send_seg(&seg, PR_CLIENT_PORT);
    if (!expect_kind("client SYN answered with a cookie", pkt,
                     ARD_DK_COOKIE)) {
        return 0;
    }
    conn->cookie = pkt->result.desc.seq_a;

    conn_seg(conn, 0, 0x10, &seg);
    seg.seq = conn->isn_c + 1;
    seg.ack = conn->cookie + 1;
    pkt = send_seg(&seg, PR_CLIENT_PORT);
    return expect_kind("cookie ACK passed on as a SYN to the server", pkt,
                       ARD_DK_SYN);
}

/* Cookie ACK with random numbers, which draws an RST under the gap */
static const tb_pkt *send_forged(unsigned id)
{
    pr_conn conn;
    pr_seg seg;

    conn_init(&conn, id);
    conn_seg(&conn, 0, 0x10, &seg);
    seg.seq = (uint32_t)tb_rand();
    seg.ack = (uint32_t)tb_rand();
    return send_seg(&seg, PR_CLIENT_PORT);
}

/* Whole handshake and data both ways, every frame against the model */
static void fresh_handshake(unsigned id)
{
    pr_conn conn;
    pr_seg seg;
    const tb_pkt *pkt;
    ard_flow_key key;

    /* Draw the first cookie RST since the reset */
    expect_kind("forged cookie ACK after the reset answered with an RST",
                send_forged(id + 1), ARD_DK_RST_REPLY);

    conn_init(&conn, id);
    conn_key(&conn, &key);
    if (!open_half(&conn)) {
        return;
    }

    /* Answer as the server */
    conn_seg(&conn, 1, 0x12, &seg);
    seg.seq = conn.isn_s;
    seg.ack = conn.isn_c + 1;
    seg.mss = 1460;
    seg.ws = 5;
    pkt = send_seg(&seg, PR_SERVER_PORT);
    if (!expect_kind("server SYN+ACK answered both ways", pkt,
                     ARD_DK_ESTAB)) {
        return;
    }

    /* Send data both ways */
    conn_seg(&conn, 1, 0x18, &seg);
    seg.seq = conn.isn_s + 1;
    seg.ack = conn.isn_c + 1;
    seg.paylen = 100;
    pkt = send_seg(&seg, PR_SERVER_PORT);
    if (wait_resolved(pkt)) {
        tb_expect_u32("server data forwarded", pkt->result.fwd, 1);
        tb_expect_u32("server data translated", pkt->result.xlate.valid, 1);
    }
    conn_seg(&conn, 0, 0x18, &seg);
    seg.seq = conn.isn_c + 1;
    seg.ack = conn.cookie + 101;
    seg.paylen = 40;
    pkt = send_seg(&seg, PR_CLIENT_PORT);
    if (wait_resolved(pkt)) {
        tb_expect_u32("client data forwarded", pkt->result.fwd, 1);
        tb_expect_u32("client data translated", pkt->result.xlate.valid, 1);
    }

    tb_drain();
    tb_check_marks();
    tb_gen_finish(PR_GEN_WAIT);
    query_state("fresh connection", &key, ARD_CS_DONE, ARD_ST_ESTABLISHED);
    stat_both("PX_ESTAB after the fresh handshake", ARD_STAT_PX_ESTAB, 1);
    stat_both("PX_RST_SENT after the fresh handshake", ARD_STAT_PX_RST_SENT,
              1);
    stat_both("PX_RST_SUPP after the fresh handshake", ARD_STAT_PX_RST_SUPP,
              0);
    tb_check_stats();
    tb_check_counters((const unsigned[]){0, 1, 2, 3}, PR_RULE_COUNT);
}

/* Registers that a reset must restore, off their reset values */
static void change_settings(void)
{
    tb_write_both(ARD_REG_PX_MSS(0), 600);
    tb_write_both(ARD_REG_PX_MSS(1), 1000);
    tb_write_both(ARD_REG_PX_MSS(2), 1300);
    tb_write_both(ARD_REG_PX_MSS(3), 1400);
    tb_write_both(ARD_REG_PX_ADV, PR_ADV);
    tb_write_both(ARD_REG_PX_HOPS, PR_HOPS);
    tb_write_both(ARD_REG_PX_RST_GAP, PR_RST_GAP);
    tb_write_both(ARD_REG_PX_RESEND, PR_RESEND);
    tb_write_both(ARD_REG_LINK_RATE(0), PR_LINK_RATE);
    tb_write_both(ARD_REG_LINK_RATE(1), PR_LINK_RATE);
    tb_write_both(ARD_REG_TIMEOUT(9), PR_PROXY_TIMEOUT);
}

/* Forwarded traffic: on port 0 frames whose beats are spread over about
 * 300 cycles, so that one is always leaving; on port 1 a burst above
 * line rate that fills the link meter, then small frames with gaps in
 * which generated frames fit */
static int64_t start_traffic(void)
{
    uint8_t frame[PR_MAX_FRAME];
    unsigned gaps[PR_SLOW_BEATS];
    unsigned len;
    int64_t burst_start;
    int64_t until;

    for (unsigned k = 0; k < PR_SLOW_BEATS; k++) {
        gaps[k] = k == 0 ? 0 : PR_SLOW_GAP;
    }
    len = udp_frame(0, PR_SLOW_BEATS * ARD_BEAT_BYTES, frame);
    until = tb_now() + PR_TRAFFIC_CYCLES;
    while (tb_port_next_start(0) < until) {
        tb_send(0, frame, len, 0, gaps);
    }

    len = udp_frame(1, PR_BURST_LEN, frame);
    burst_start = tb_port_next_start(1);
    for (unsigned i = 0; i < PR_BURST_FRAMES; i++) {
        tb_send_burst(1, frame, len);
    }
    len = udp_frame(1, PR_SMALL_LEN, frame);
    memset(gaps, 0, sizeof gaps);
    gaps[0] = PR_SMALL_GAP;
    while (tb_port_next_start(1) < until) {
        tb_send(1, frame, len, 0, gaps);
    }
    return burst_start;
}

/* Packets of a port with a beat in the delay line */
static unsigned in_delay_line(int port)
{
    unsigned count = 0;

    for (const tb_pkt *pkt = tb_port_packets(port); pkt != NULL;
         pkt = pkt->next) {
        if (pkt->driven > pkt->checked) {
            count++;
        }
    }
    return count;
}

/* Every register of the proxy at its reset value, and no proxy event */
static void check_reset_values(void)
{
    for (unsigned i = 0; i < sizeof proxy_resets / sizeof proxy_resets[0];
         i++) {
        uint32_t value = tb_check_reg(proxy_resets[i].name,
                                      proxy_resets[i].addr, ~0u);

        tb_expect_u32(proxy_resets[i].name, value, proxy_resets[i].value);
    }
    for (unsigned i = ARD_STAT_COOKIE_SENT; i <= ARD_STAT_GEN_DROP1; i++) {
        char what[48];

        snprintf(what, sizeof what, "STAT %u after the reset", i);
        stat_both(what, i, 0);
    }
    tb_check_reg("CTRL", ARD_REG_CTRL, ~0u);
    tb_check_reg("NOPOLICY_ACTION", ARD_REG_NOPOLICY_ACTION, ~0u);
}

/* A frame on each port and a read or a write, all accepted at cycle 1.
 * The write lets packets through while no policy is loaded. */
static void first_cycle_access(int write)
{
    uint8_t frame[PR_MAX_FRAME];

    tb_bus_plain(1);
    for (int port = 0; port < TB_PORTS; port++) {
        unsigned len = udp_frame(port, 64 + 40 * (unsigned)port, frame);

        tb_send_at(port, frame, len, 0, 1);
    }
    if (write) {
        tb_write_both(ARD_REG_NOPOLICY_ACTION, ARD_NOPOLICY_FWD);
    } else {
        tb_check_reg("PX_STATUS", ARD_REG_PX_STATUS, ~0u);
    }
    tb_expect_u32(write ? "first write accepted at cycle"
                        : "first read accepted at cycle",
                  (uint32_t)tb_last_accept(), 1);
    tb_bus_plain(0);
}

static void reset_round(unsigned round, unsigned length)
{
    pr_conn pending;
    ard_flow_key pending_key;
    pr_seg seg;
    int64_t burst_start;
    int64_t deadline;
    unsigned queued;
    unsigned predicted;
    uint64_t seen;
    unsigned server_predicted;
    uint64_t server_seen;
    unsigned open_beats;
    unsigned cut_beats;
    int write = length % 2 == 0;
    uint64_t packets = 0;
    uint64_t bytes = 0;

    tb_info("round %u: reset of %u cycles with cookies queued on m_axis%d",
            round, length, PR_COOKIE_OUTPUT);
    tb_extend_budget(200000);

    /* Hold the generated frames of both outputs */
    tb_drain();
    change_settings();
    tb_write_both(ARD_REG_LINK_SLACK(PR_COOKIE_OUTPUT), 0);
    tb_write_both(ARD_REG_LINK_SLACK(PR_SERVER_OUTPUT), 0);
    predicted = ard_model_gen_count(tb_model(), PR_COOKIE_OUTPUT);
    seen = tb_gen_seen(PR_COOKIE_OUTPUT);
    server_predicted = ard_model_gen_count(tb_model(), PR_SERVER_OUTPUT);
    server_seen = tb_gen_seen(PR_SERVER_OUTPUT);

    /* Take one connection to PROXY_SYN_SENT */
    conn_init(&pending, 100 * round);
    conn_key(&pending, &pending_key);
    if (!open_half(&pending)) {
        return;
    }
    query_state("connection in mid-handshake", &pending_key, ARD_CS_DONE,
                ARD_ST_PROXY_SYN_SENT);

    /* Queue more cookies behind its own */
    for (unsigned i = 1; i <= PR_QUEUED; i++) {
        pr_conn conn;
        const tb_pkt *pkt;

        conn_init(&conn, 100 * round + i);
        conn_seg(&conn, 0, 0x02, &seg);
        seg.seq = conn.isn_c;
        seg.mss = 1440;
        seg.ws = 7;
        pkt = send_seg(&seg, PR_CLIENT_PORT);
        if (i == PR_QUEUED) {
            expect_kind("last queued SYN answered with a cookie", pkt,
                        ARD_DK_COOKIE);
        }
    }
    expect_kind("forged cookie ACK answered with an RST",
                send_forged(100 * round + 40), ARD_DK_RST_REPLY);
    queued = ard_model_gen_count(tb_model(), PR_COOKIE_OUTPUT) - predicted;
    tb_expect_u32("frames predicted for the held output", queued,
                  PR_QUEUED + 2);
    tb_expect_u32("generated frames seen on the held output",
                  (uint32_t)(tb_gen_seen(PR_COOKIE_OUTPUT) - seen), 0);
    tb_expect_u32("SYNs to the server predicted",
                  ard_model_gen_count(tb_model(), PR_SERVER_OUTPUT) -
                      server_predicted,
                  1);

    /* Release the output behind a full link meter */
    burst_start = start_traffic();
    tb_wait_until(burst_start + TB_LATENCY + 8);
    tb_write_both(ARD_REG_LINK_SLACK(PR_COOKIE_OUTPUT), PR_SLACK1);
    if (tb_gen_seen(PR_COOKIE_OUTPUT) != seen ||
        tb_gen_open(PR_COOKIE_OUTPUT) != 0) {
        tb_fail("a cookie left during the slack write, before the meter "
                "drained");
    }

    /* Reset in the first beat of the first cookie */
    deadline = tb_now() + PR_POLL_LIMIT;
    while (tb_gen_open(PR_COOKIE_OUTPUT) == 0 && tb_now() < deadline) {
        tb_wait(1);
    }
    open_beats = tb_gen_open(PR_COOKIE_OUTPUT);
    cut_beats = tb_output_open(0);
    if (open_beats == 0) {
        tb_fail("no cookie started on m_axis%d within %d cycles",
                PR_COOKIE_OUTPUT, PR_POLL_LIMIT);
    }
    if (cut_beats == 0) {
        tb_fail("no forwarded frame was leaving m_axis0 at the reset");
    }
    tb_expect_u32("SYNs to the server sent before the reset",
                  (uint32_t)(tb_gen_seen(PR_SERVER_OUTPUT) - server_seen), 0);
    tb_info("round %u: reset at cycle %lld, a cookie on m_axis%d after %u "
            "beat, %llu more frames queued, a SYN to the server queued on "
            "m_axis%d, a forwarded frame on m_axis0 after %u of %u beats, "
            "%u and %u packets in the delay lines",
            round, (long long)tb_now(), PR_COOKIE_OUTPUT, open_beats,
            (unsigned long long)(queued - 1 -
                                 (tb_gen_seen(PR_COOKIE_OUTPUT) - seen)),
            PR_SERVER_OUTPUT, cut_beats, PR_SLOW_BEATS, in_delay_line(0),
            in_delay_line(1));
    tb_reset(length);

    /* Take transfers in cycle 1 and read the registers */
    first_cycle_access(write);
    check_reset_values();

    /* Check the outputs stayed quiet */
    tb_wait_until(PR_QUIET_UNTIL);
    for (int port = 0; port < TB_PORTS; port++) {
        char what[64];

        snprintf(what, sizeof what, "first valid cycle of m_axis%d", port);
        tb_expect_u32(what, (uint32_t)tb_first_valid(port),
                      write ? 1 + TB_LATENCY : (uint32_t)-1);
    }

    /* Look for the pending connection and the counts */
    tb_wait_init_done();
    query_state("connection in mid-handshake after the reset", &pending_key,
                ARD_CS_NOT_FOUND, 0);
    ard_cnt_read(tb_rtl(), PR_RULE_PROXY6, &packets, &bytes);
    tb_expect_u32("proxy rule packets after the reset", (uint32_t)packets,
                  0);
    tb_expect_u32("proxy rule bytes after the reset", (uint32_t)bytes, 0);
    tb_drain();
    tb_check_stats();

    /* Open a new connection */
    proxy_start();
    fresh_handshake(100 * round + 50);
}

TB_TEST(proxy_reset)
{
    tb_set_budget(400000);
    rule_count = tb_read_rules("proxy.rules", rules, PR_MAX_RULES);
    if (rule_count != PR_RULE_COUNT) {
        tb_fail("proxy.rules: %u rules, expected %u", rule_count,
                PR_RULE_COUNT);
        return;
    }
    proxy_start();
    for (unsigned i = 0; i < sizeof reset_lengths / sizeof reset_lengths[0];
         i++) {
        reset_round(i + 1, reset_lengths[i]);
    }
}
