/* Flow keys, hashes, TCP states and flow-table operations */

#include <string.h>

#include "ard_flow.h"

typedef ard_window window;

/* Hashes */

static uint32_t crc_reflected(const uint8_t *data, unsigned len,
                              uint32_t poly)
{
    uint32_t crc = 0xffffffffu;
    unsigned i;
    unsigned b;

    for (i = 0; i < len; i++) {
        crc ^= data[i];
        for (b = 0; b < 8; b++)
            crc = (crc >> 1) ^ ((crc & 1) ? poly : 0);
    }
    return crc ^ 0xffffffffu;
}

uint32_t ard_crc32(const uint8_t *data, unsigned len)
{
    return crc_reflected(data, len, 0xedb88320u);
}

uint32_t ard_crc32c(const uint8_t *data, unsigned len)
{
    return crc_reflected(data, len, 0x82f63b78u);
}

void ard_buckets(const uint8_t *bytes, uint32_t salt0, uint32_t salt1,
                 unsigned *bucket)
{
    uint32_t m1 = ard_crc32(bytes, 38) + salt0;
    uint32_t m2 = ard_crc32c(bytes, 38) + salt1;

    bucket[0] = m1 & (ARD_FT_BUCKETS - 1);
    bucket[1] = (m1 >> 16) & (ARD_FT_BUCKETS - 1);
    bucket[2] = m2 & (ARD_FT_BUCKETS - 1);
    bucket[3] = (m2 >> 16) & (ARD_FT_BUCKETS - 1);
}

/* Canonical keys */

static int icmp_echo(unsigned fam, unsigned proto, unsigned dport)
{
    unsigned type = dport >> 8;

    if (fam == 0 && proto == ARD_PROTO_ICMP)
        return type == 8 || type == 0;
    if (fam == 1 && proto == ARD_PROTO_ICMPV6)
        return type == 128 || type == 129;
    return 0;
}

/* Order the endpoints {address, port}, build the 38 key bytes and
 * return the side */
static unsigned canonical(unsigned fam, const uint8_t *src, const uint8_t *dst,
                          unsigned sport, unsigned dport, unsigned proto,
                          uint8_t *bytes)
{
    uint32_t vec[ARD_WORDS(304)];
    unsigned side;
    int order;
    unsigned i;

    if (icmp_echo(fam, proto, dport))
        dport = sport;
    order = memcmp(src, dst, 16);
    side = (order > 0 || (order == 0 && sport > dport)) ? 1 : 0;

    memset(vec, 0, sizeof(vec));
    ard_bits_put(vec, ARD_CK_FAM_LSB, 1, fam & 1);
    ard_bits_put_be(vec, ARD_CK_LOADDR_LSB, side ? dst : src, 16);
    ard_bits_put_be(vec, ARD_CK_HIADDR_LSB, side ? src : dst, 16);
    ard_bits_put(vec, ARD_CK_LOPORT_LSB, 16, side ? dport : sport);
    ard_bits_put(vec, ARD_CK_HIPORT_LSB, 16, side ? sport : dport);
    ard_bits_put(vec, ARD_CK_PROTO_LSB, 8, proto & 0xff);
    for (i = 0; i < 38; i++)
        bytes[i] = (uint8_t)ard_bits_get(vec, 8 * i, 8);
    return side;
}

unsigned ard_canon_flow_key(const ard_flow_key *key, uint8_t *bytes)
{
    return canonical(key->fam & 1, key->src, key->dst, key->sport, key->dport,
                     key->proto, bytes);
}

unsigned ard_canon_packet(const ard_key *key, uint8_t *bytes)
{
    return canonical(key->fam, key->src, key->dst, key->sport, key->dport,
                     key->proto, bytes);
}

/* Entry layout */

static void put_window(uint32_t *vec, unsigned lsb, const window *w)
{
    ard_bits_put(vec, lsb + ARD_WR_END_LSB, 32, w->end);
    ard_bits_put(vec, lsb + ARD_WR_MAXEND_LSB, 32, w->maxend);
    ard_bits_put(vec, lsb + ARD_WR_MAXWIN_LSB, 32, w->maxwin);
    ard_bits_put(vec, lsb + ARD_WR_SCALE_LSB, 4, w->scale);
    ard_bits_put(vec, lsb + ARD_WR_UNKNOWN_LSB, 1, w->unknown);
    ard_bits_put(vec, lsb + ARD_WR_FIN_LSB, 1, w->fin);
    ard_bits_put(vec, lsb + ARD_WR_FINACK_LSB, 1, w->finack);
    ard_bits_put(vec, lsb + ARD_WR_FINEND_LSB, 32, w->finend);
}

void ard_flow_entry_pack(const ard_flow_entry *entry, uint32_t *vec)
{
    unsigned i;

    memset(vec, 0, 4 * ARD_WORDS(ARD_FE_W));
    ard_bits_put(vec, ARD_FE_VALID_LSB, 1, entry->valid);
    for (i = 0; i < 38; i++) {
        unsigned width = 8 * i + 8 <= ARD_CANON_W ? 8 : ARD_CANON_W - 8 * i;

        ard_bits_put(vec, ARD_FE_KEY_LSB + 8 * i, width, entry->key[i]);
        if (8 * i + 8 > ARD_CANON_W)
            break;
    }
    ard_bits_put(vec, ARD_FE_STATE_LSB, 4, entry->state);
    ard_bits_put(vec, ARD_FE_ORIG_LSB, 1, entry->orig);
    ard_bits_put(vec, ARD_FE_HOST_LSB, 1, entry->host);
    ard_bits_put(vec, ARD_FE_FMARK_LSB, 1, entry->fmark);
    ard_bits_put(vec, ARD_FE_RULE_LSB, 13, entry->rule);
    ard_bits_put(vec, ARD_FE_GEN_LSB, 2, entry->gen);
    ard_bits_put(vec, ARD_FE_SEEN_LSB, 32, entry->seen);
    ard_bits_put(vec, ARD_FE_TMO_LSB, 32, entry->tmo);
    put_window(vec, ARD_FE_WR0_LSB, &entry->wr[0]);
    put_window(vec, ARD_FE_WR1_LSB, &entry->wr[1]);
    ard_bits_put(vec, ARD_FE_PXY_LSB, 1, entry->pxy);
    ard_bits_put(vec, ARD_FE_DELTA_LSB, 32, entry->delta);
    ard_bits_put(vec, ARD_FE_MSSC_LSB, 2, entry->mssc);
    ard_bits_put(vec, ARD_FE_CWS_LSB, 4, entry->cws);
    ard_bits_put(vec, ARD_FE_SENT_LSB, 32, entry->sent);
}

void ard_desc_pack(const ard_desc *desc, uint32_t *vec)
{
    memset(vec, 0, 4 * ARD_WORDS(ARD_DS_W));
    ard_bits_put(vec, ARD_DS_KIND_LSB, 3, desc->kind);
    ard_bits_put(vec, ARD_DS_FAM_LSB, 1, desc->fam);
    ard_bits_put(vec, ARD_DS_NVLAN_LSB, 2, desc->nvlan);
    ard_bits_put_be(vec, ARD_DS_SRC_LSB, desc->src, 16);
    ard_bits_put_be(vec, ARD_DS_DST_LSB, desc->dst, 16);
    ard_bits_put(vec, ARD_DS_SPORT_LSB, 16, desc->sport);
    ard_bits_put(vec, ARD_DS_DPORT_LSB, 16, desc->dport);
    ard_bits_put(vec, ARD_DS_SEQA_LSB, 32, desc->seq_a);
    ard_bits_put(vec, ARD_DS_ACKA_LSB, 32, desc->ack_a);
    ard_bits_put(vec, ARD_DS_WINA_LSB, 16, desc->win_a);
    ard_bits_put(vec, ARD_DS_SEQB_LSB, 32, desc->seq_b);
    ard_bits_put(vec, ARD_DS_ACKB_LSB, 32, desc->ack_b);
    ard_bits_put(vec, ARD_DS_WINB_LSB, 16, desc->win_b);
    ard_bits_put(vec, ARD_DS_MSS_LSB, 16, desc->mss);
    ard_bits_put(vec, ARD_DS_WS_LSB, 4, desc->ws);
}

void ard_verdict_pack(unsigned fwd, unsigned reason, unsigned rule,
                      unsigned state, int mark, const ard_xlate *xlate,
                      uint32_t *vec)
{
    memset(vec, 0, 4 * ARD_WORDS(ARD_VD_W));
    ard_bits_put(vec, ARD_VD_FWD_LSB, 1, fwd & 1);
    ard_bits_put(vec, ARD_VD_RSN_LSB, 4, reason);
    ard_bits_put(vec, ARD_VD_RULE_LSB, 13, rule);
    ard_bits_put(vec, ARD_VD_STATE_LSB, 4, state);
    ard_bits_put(vec, ARD_VD_MARK_LSB, 1, mark ? 1 : 0);
    if (xlate && xlate->valid) {
        ard_bits_put(vec, ARD_VD_XLATE_LSB, 1, 1);
        ard_bits_put(vec, ARD_VD_XSEL_LSB, 1, xlate->sel);
        ard_bits_put(vec, ARD_VD_XOFF_LSB, 8, xlate->off);
        ard_bits_put(vec, ARD_VD_XVAL_LSB, 32, xlate->value);
        ard_bits_put(vec, ARD_VD_XCSUM_LSB, 16, xlate->csum);
    }
}

/* One's-complement sum with the end-around carry folded in */
static uint32_t ones_fold(uint32_t sum)
{
    while (sum >> 16)
        sum = (sum & 0xffff) + (sum >> 16);
    return sum;
}

uint16_t ard_csum_update(uint16_t hc, uint32_t old_value, uint32_t new_value)
{
    uint32_t sum = (uint32_t)(~hc & 0xffff);

    sum += ~old_value >> 16 & 0xffff;
    sum += ~old_value & 0xffff;
    sum += new_value >> 16;
    sum += new_value & 0xffff;
    return (uint16_t)~ones_fold(sum);
}

/* TCP window tracking */

#define FLAG(seg, bit) (((seg)->flags >> (bit)) & 1)

static uint32_t seg_end(const ard_tcp_seg *seg)
{
    return seg->seq + seg->paylen + FLAG(seg, ARD_TCP_SYN) +
           FLAG(seg, ARD_TCP_FIN);
}

static uint32_t seg_window(const ard_tcp_seg *seg, const window *sender)
{
    if (FLAG(seg, ARD_TCP_SYN))
        return seg->win;
    return (uint32_t)seg->win << sender->scale;
}

static uint32_t seg_ack(const ard_tcp_seg *seg, const window *receiver)
{
    return FLAG(seg, ARD_TCP_ACK) ? seg->ack : receiver->end;
}

unsigned ard_tcp_checks(const window *sender, const window *receiver,
                        const ard_tcp_seg *seg)
{
    uint32_t end = seg_end(seg);
    uint32_t ack = seg_ack(seg, receiver);
    uint32_t max_window = sender->maxwin ? sender->maxwin : 66000;
    unsigned pass = 0;

    if (sender->unknown || (int32_t)(seg->seq - sender->maxend) <= 0)
        pass |= 1;
    if (sender->unknown || receiver->unknown ||
        (int32_t)(end - (sender->end - receiver->maxwin)) >= 0)
        pass |= 2;
    if (receiver->unknown || (int32_t)(ack - receiver->end) <= 0)
        pass |= 4;
    if (receiver->unknown || sender->unknown ||
        (int32_t)(ack - (receiver->end - max_window)) >= 0)
        pass |= 8;
    return pass;
}

static void fill(window *sender, const ard_tcp_seg *seg)
{
    uint32_t wins = seg_window(seg, sender);

    sender->end = seg_end(seg);
    sender->maxwin = wins > 1 ? wins : 1;
    sender->maxend = sender->end + sender->maxwin;
    sender->unknown = 0;
    if (FLAG(seg, ARD_TCP_SYN))
        sender->scale = seg->wsok ? seg->wscale : 0;
}

/* Update on accept; wins is the scaled window before any fill */
static void update(window *sender, window *receiver, const ard_tcp_seg *seg,
                   uint32_t wins)
{
    uint32_t end = seg_end(seg);
    uint32_t ack = seg_ack(seg, receiver);

    if (wins > sender->maxwin)
        sender->maxwin = wins;
    if ((int32_t)(end - sender->end) > 0)
        sender->end = end;
    if (FLAG(seg, ARD_TCP_ACK) && (int32_t)((ack + wins) - receiver->maxend) > 0)
        receiver->maxend = ack + wins;
}

/* An acknowledgment compared with a record's END counts as met while
 * that record is unknown, so a host-inserted entry can finish its
 * handshake */
static int acks_end(const ard_tcp_seg *seg, const window *record)
{
    return record->unknown || seg->ack == record->end;
}

static void set_state(ard_flow_entry *entry, unsigned state,
                      const uint32_t *timeouts)
{
    if (entry->state != state) {
        entry->state = state;
        entry->tmo = timeouts[state - 1];
    }
}

/* FIN and FIN acknowledgment bookkeeping of ESTABLISHED and CLOSING */
static void track_close(ard_flow_entry *entry, window *sender,
                        window *receiver, const ard_tcp_seg *seg,
                        const uint32_t *timeouts)
{
    unsigned state = entry->state;

    if (FLAG(seg, ARD_TCP_FIN)) {
        sender->fin = 1;
        sender->finend = seg_end(seg);
        state = ARD_ST_CLOSING;
    }
    if (FLAG(seg, ARD_TCP_ACK) && receiver->fin &&
        (int32_t)(seg->ack - receiver->finend) >= 0)
        receiver->finack = 1;
    if (sender->fin && sender->finack && receiver->fin && receiver->finack)
        state = ARD_ST_CLOSED;
    set_state(entry, state, timeouts);
}

unsigned ard_tcp_step(ard_flow_entry *entry, unsigned side, unsigned action,
                      const ard_tcp_seg *seg, const uint32_t *timeouts)
{
    window *sender = &entry->wr[side & 1];
    window *receiver = &entry->wr[(side & 1) ^ 1];
    const window *originator = &entry->wr[entry->orig & 1];
    unsigned syn = FLAG(seg, ARD_TCP_SYN);
    unsigned ack = FLAG(seg, ARD_TCP_ACK);
    unsigned rst = FLAG(seg, ARD_TCP_RST);
    unsigned fin = FLAG(seg, ARD_TCP_FIN);
    int lone_syn = syn && !ack && !rst && !fin;
    int syn_ack = syn && ack && !rst && !fin;
    int from_orig = (side & 1) == (entry->orig & 1);
    unsigned pass = ard_tcp_checks(sender, receiver, seg);
    /* A packet that fills its own record is accepted without checks */
    int in_window = sender->unknown || pass == 15;
    int rst_in_window = (pass & 3) == 3;
    uint32_t wins = seg_window(seg, sender);

    switch (entry->state) {
    case ARD_ST_SYN_SENT:
        if (rst) {
            if (from_orig || (ack && acks_end(seg, originator)))
                return ARD_TCP_REMOVE;
            return ARD_TCP_REJECT;
        }
        if (from_orig && lone_syn) {
            fill(sender, seg);
            update(sender, receiver, seg, wins);
            return ARD_TCP_ACCEPT;
        }
        if (!from_orig && syn_ack && acks_end(seg, originator)) {
            fill(sender, seg);
            update(sender, receiver, seg, wins);
            set_state(entry, ARD_ST_SYN_RECV, timeouts);
            return ARD_TCP_ACCEPT;
        }
        return ARD_TCP_REJECT;

    case ARD_ST_SYN_RECV:
        if (rst)
            return rst_in_window ? ARD_TCP_REMOVE : ARD_TCP_REJECT;
        if (from_orig && ack && !syn && in_window && acks_end(seg, receiver)) {
            if (sender->unknown)
                fill(sender, seg);
            update(sender, receiver, seg, wins);
            set_state(entry, ARD_ST_ESTABLISHED, timeouts);
            track_close(entry, sender, receiver, seg, timeouts);
            return ARD_TCP_ACCEPT;
        }
        /* A retransmission leaves a filled record as it is, but an
         * unknown one is filled like any other first packet of a side */
        if ((from_orig && lone_syn) ||
            (!from_orig && syn_ack && acks_end(seg, originator))) {
            if (sender->unknown)
                fill(sender, seg);
            update(sender, receiver, seg, wins);
            return ARD_TCP_ACCEPT;
        }
        return ARD_TCP_REJECT;

    case ARD_ST_ESTABLISHED:
    case ARD_ST_CLOSING:
        if (syn)
            return ARD_TCP_REJECT;
        if (rst)
            return rst_in_window ? ARD_TCP_REMOVE : ARD_TCP_REJECT;
        if (!in_window)
            return ARD_TCP_REJECT;
        if (sender->unknown)
            fill(sender, seg);
        update(sender, receiver, seg, wins);
        track_close(entry, sender, receiver, seg, timeouts);
        return ARD_TCP_ACCEPT;

    case ARD_ST_CLOSED:
        if (lone_syn)
            return action == ARD_ACT_CREATE ? ARD_TCP_RESTART : ARD_TCP_REJECT;
        if (rst)
            return rst_in_window ? ARD_TCP_REMOVE : ARD_TCP_REJECT;
        if (!in_window)
            return ARD_TCP_REJECT;
        if (sender->unknown)
            fill(sender, seg);
        update(sender, receiver, seg, wins);
        return ARD_TCP_ACCEPT;

    default:
        return ARD_TCP_REJECT;
    }
}

/* Liveness and lookup */

int ard_ftab_live(const ard_flow_entry *e, const ard_flow_op *op)
{
    if (!e->valid)
        return 0;
    if ((uint32_t)(op->now_us - e->seen) > e->tmo)
        return 0;
    return !(e->rule == op->frule && e->fmark != op->fmark);
}

typedef struct lookup {
    uint8_t key[38];
    unsigned side;
    unsigned bucket[ARD_FT_TABLES];
    int hit;
    unsigned table;
    unsigned way;
} lookup;

static void find(const ard_ftab *t, const ard_flow_op *op, lookup *l)
{
    unsigned table;
    unsigned way;

    l->side = ard_canon_packet(&op->key, l->key);
    ard_buckets(l->key, op->salt0, op->salt1, l->bucket);
    l->hit = 0;
    for (table = 0; table < ARD_FT_TABLES; table++) {
        for (way = 0; way < ARD_FT_WAYS; way++) {
            const ard_flow_entry *e = &t->entry[table][l->bucket[table]][way];

            if (ard_ftab_live(e, op) &&
                memcmp(e->key, l->key, sizeof(l->key)) == 0) {
                l->hit = 1;
                l->table = table;
                l->way = way;
                return;
            }
        }
    }
}

/* Choose a way for a new entry; returns 0 when the table is full */
static int place(const ard_ftab *t, const ard_flow_op *op, lookup *l)
{
    unsigned best = ARD_FT_TABLES;
    unsigned best_live = ARD_FT_WAYS;
    unsigned table;
    unsigned way;

    for (table = 0; table < ARD_FT_TABLES; table++) {
        unsigned count = 0;

        for (way = 0; way < ARD_FT_WAYS; way++)
            count += ard_ftab_live(&t->entry[table][l->bucket[table]][way], op);
        if (count < best_live) {
            best_live = count;
            best = table;
        }
    }
    if (best == ARD_FT_TABLES)
        return 0;
    for (way = 0; way < ARD_FT_WAYS; way++) {
        if (!ard_ftab_live(&t->entry[best][l->bucket[best]][way], op))
            break;
    }
    l->table = best;
    l->way = way;
    return 1;
}

static ard_flow_entry *slot_of(ard_ftab *t, const lookup *l)
{
    return &t->entry[l->table][l->bucket[l->table]][l->way];
}

/* New entries */

static void host_entry(ard_flow_entry *e, const lookup *l,
                       const ard_flow_op *op)
{
    memset(e, 0, sizeof(*e));
    e->valid = 1;
    memcpy(e->key, l->key, sizeof(e->key));
    e->state = op->host_state;
    e->orig = l->side;
    e->host = 1;
    e->fmark = op->fmark;
    e->rule = op->host_rule;
    e->gen = op->policy_gen;
    e->seen = op->now_us;
    e->tmo = op->host_timeout_us;
    e->wr[0].unknown = 1;
    e->wr[0].scale = ARD_WR_HOST_SCALE;
    e->wr[1].unknown = 1;
    e->wr[1].scale = ARD_WR_HOST_SCALE;
}

static ard_tcp_seg segment(const ard_key *key)
{
    ard_tcp_seg seg;

    seg.seq = key->seq;
    seg.ack = key->ack;
    seg.flags = key->flags;
    seg.win = key->win;
    seg.paylen = key->paylen;
    seg.wscale = key->wscale;
    seg.wsok = key->wsok;
    return seg;
}

/* Cookie unit */

void ard_flow_op_cookie(ard_flow_op *op, const ard_cookie_keys *keys)
{
    const ard_key *key = &op->key;
    struct ard_cookie_in in;
    unsigned step = ard_cookie_step(op->now_us);

    op->ck_keyed = keys->valid != 0;
    op->ck_cookie = 0;
    op->ck_ok = 0;
    op->ck_mss = 0;
    op->ck_ws = 0;
    if (key->exc != ARD_EXC_NONE || key->proto != ARD_PROTO_TCP || key->frag)
        return;

    memset(&in, 0, sizeof(in));
    in.fam = (int)key->fam;
    memcpy(in.caddr, key->src, 16);
    memcpy(in.saddr, key->dst, 16);
    in.cport = key->sport;
    in.sport = key->dport;

    /* SYN mode makes the cookie of this SYN */
    if (FLAG(key, ARD_TCP_SYN) && !FLAG(key, ARD_TCP_ACK)) {
        in.isn = key->seq;
        in.step = step;
        in.mssc = ard_cookie_mss_class(op->px_mss, (int)key->mssok, key->mss);
        in.ws = key->wsok ? key->wscale : ARD_CK_WS_NONE;
        op->ck_cookie = ard_cookie_make(keys->key[keys->current],
                                        keys->current, &in);
        op->ck_mss = op->px_mss[in.mssc];
        op->ck_ws = in.ws;
        return;
    }

    /* ACK mode checks the cookie that ACK - 1 carries */
    op->ck_cookie = key->ack - 1;
    in.isn = key->seq - 1;
    op->ck_ok = (unsigned)ard_cookie_valid(keys, op->ck_cookie, step, &in,
                                           NULL);
    op->ck_mss = op->px_mss[(op->ck_cookie & ARD_CK_MSSC_MASK) >>
                            ARD_CK_MSSC_SHIFT];
    op->ck_ws = op->ck_cookie & ARD_CK_WS_MASK;
}

/* Entry created by a packet (row 8 and the CLOSED restart) */
static void packet_entry(ard_flow_entry *e, const lookup *l,
                         const ard_flow_op *op)
{
    const ard_key *key = &op->key;
    unsigned state;

    if (key->proto == ARD_PROTO_TCP)
        state = ARD_ST_SYN_SENT;
    else if (key->proto == ARD_PROTO_UDP)
        state = ARD_ST_UDP_NEW;
    else
        state = ARD_ST_ICMP_NEW;

    memset(e, 0, sizeof(*e));
    e->valid = 1;
    memcpy(e->key, l->key, sizeof(e->key));
    e->state = state;
    e->orig = l->side;
    e->fmark = op->fmark;
    e->rule = op->cls.rule;
    e->gen = op->policy_gen;
    e->seen = op->now_us;
    e->tmo = op->timeouts[ARD_TIMEOUT_INDEX(state)];
    if (state == ARD_ST_SYN_SENT) {
        ard_tcp_seg seg = segment(key);
        ard_window *sender = &e->wr[l->side];
        uint32_t end = seg.seq + seg.paylen + 1 + FLAG(key, ARD_TCP_FIN);

        sender->end = end;
        sender->maxwin = seg.win > 1 ? seg.win : 1;
        sender->maxend = end + sender->maxwin;
        sender->scale = seg.wsok ? seg.wscale : 0;
        e->wr[l->side ^ 1].unknown = 1;
    }
}

/* Protocols */

static int icmp_echo_type(const ard_key *key, int request_only)
{
    unsigned type = key->dport >> 8;

    if (key->fam == 0 && key->proto == ARD_PROTO_ICMP)
        return type == ARD_ICMP_ECHO_REQUEST ||
               (!request_only && type == ARD_ICMP_ECHO_REPLY);
    if (key->fam == 1 && key->proto == ARD_PROTO_ICMPV6)
        return type == ARD_ICMPV6_ECHO_REQUEST ||
               (!request_only && type == ARD_ICMPV6_ECHO_REPLY);
    return 0;
}

static int can_create(const ard_key *key)
{
    if (key->proto == ARD_PROTO_TCP)
        return FLAG(key, ARD_TCP_SYN) && !FLAG(key, ARD_TCP_ACK) &&
               !FLAG(key, ARD_TCP_RST) && !FLAG(key, ARD_TCP_FIN);
    if (key->proto == ARD_PROTO_UDP)
        return 1;
    return icmp_echo_type(key, 1);
}

/* Row 3: fragments and protocols without flow state */
static int stateless(const ard_key *key)
{
    if (key->frag)
        return 1;
    if (key->proto == ARD_PROTO_TCP || key->proto == ARD_PROTO_UDP)
        return 0;
    return !icmp_echo_type(key, 0);
}

int ard_ftab_insert_fits(const ard_key *key, unsigned state,
                         uint32_t timeout_us)
{
    if (timeout_us < ARD_TIMEOUT_MIN_US || timeout_us > ARD_TIMEOUT_MAX_US)
        return 0;
    if (key->proto == ARD_PROTO_TCP)
        return state >= ARD_ST_SYN_SENT && state <= ARD_ST_CLOSED;
    if (key->proto == ARD_PROTO_UDP)
        return state == ARD_ST_UDP_NEW || state == ARD_ST_UDP_REPLIED;

    /* An ICMP key must be an echo message of its own family */
    if (icmp_echo_type(key, 0))
        return state == ARD_ST_ICMP_NEW || state == ARD_ST_ICMP_REPLIED;
    return 0;
}

/* Results */

static void pulse(ard_flow_op_result *res, unsigned index)
{
    res->stat |= 1u << index;
}

static void set_verdict(ard_flow_op_result *res, unsigned fwd,
                        unsigned reason, unsigned rule, unsigned state)
{
    res->fwd = fwd & 1;
    res->reason = reason;
    res->rule = rule;
    res->state = state;
}

static void note_place(ard_flow_op_result *res, const lookup *l)
{
    res->placed = 1;
    res->table = l->table;
    res->bucket = l->bucket[l->table];
    res->way = l->way;
}

static void note_key(ard_flow_op_result *res, const lookup *l)
{
    res->keyed = 1;
    memcpy(res->canon, l->key, sizeof(res->canon));
    res->side = l->side;
    memcpy(res->candidate, l->bucket, sizeof(res->candidate));
}

/* The completion of an insert carries no entry fields, and a failed
 * query or delete none either */
static void host_result(ard_flow_op_result *res, unsigned status,
                        const ard_flow_entry *e, const ard_flow_op *op)
{
    res->host_valid = 1;
    res->status = status;
    res->host_state = e ? e->state : 0;
    res->age_us = e ? op->now_us - e->seen : 0;
    res->host_rule = e ? e->rule : ARD_RULE_NONE;
    res->timeout_us = e ? e->tmo : 0;
}

/* Packets */

/* SYN proxy */

/* Action as the rows see it: PROXY before the first key apply, and the
 * unassigned codes 5 to 7, act as DENY */
static unsigned rows_action(const ard_flow_op *op)
{
    unsigned action = op->cls.action;

    if (action == ARD_ACT_PROXY && !op->ck_keyed)
        return ARD_ACT_DENY;
    if (action > ARD_ACT_PROXY)
        return ARD_ACT_DENY;
    return action;
}

static int lone_syn(const ard_key *key)
{
    return FLAG(key, ARD_TCP_SYN) && !FLAG(key, ARD_TCP_ACK) &&
           !FLAG(key, ARD_TCP_RST) && !FLAG(key, ARD_TCP_FIN);
}

static int cookie_ack(const ard_key *key)
{
    return FLAG(key, ARD_TCP_ACK) && !FLAG(key, ARD_TCP_SYN) &&
           !FLAG(key, ARD_TCP_RST) && !FLAG(key, ARD_TCP_FIN);
}

static unsigned adv_wscale(const ard_flow_op *op)
{
    return op->px_adv_wscale > 14 ? 14 : op->px_adv_wscale;
}

static uint16_t clamp16(uint32_t value)
{
    return (uint16_t)(value > 0xffff ? 0xffff : value);
}

/* Start a descriptor with the trigger's endpoints */
static void mark(ard_flow_op_result *res, const ard_key *key, unsigned kind)
{
    ard_desc *d = &res->desc;

    memset(d, 0, sizeof(*d));
    d->kind = kind;
    d->ws = ARD_CK_WS_NONE;
    d->fam = key->fam;
    d->nvlan = key->nvlan;
    memcpy(d->src, key->src, 16);
    memcpy(d->dst, key->dst, 16);
    d->sport = key->sport;
    d->dport = key->dport;
    res->mark = 1;
}

/* A cookie RST goes out only PX_RST_GAP slot cycles after the last one
 * sent */
static int rst_gap_open(ard_ftab *t, const ard_flow_op *op)
{
    if (t->rst_sent && op->cycle - t->rst_cycle < op->px_rst_gap)
        return 0;
    t->rst_sent = 1;
    t->rst_cycle = op->cycle;
    return 1;
}

static void cookie_rst(ard_ftab *t, const ard_flow_op *op,
                       ard_flow_op_result *res)
{
    if (!rst_gap_open(t, op)) {
        pulse(res, ARD_STAT_PX_RST_SUPP);
        return;
    }
    pulse(res, ARD_STAT_PX_RST_SENT);
    mark(res, &op->key, ARD_DK_RST_REPLY);
    res->desc.seq_a = op->key.ack;
}

/* The two frames of P8 and P11 from S's SYN and ACK; c_rec is C's record
 * before the packet */
static void estab_frames(ard_flow_op_result *res, const ard_flow_op *op,
                         const ard_window *c_rec, uint32_t delta,
                         unsigned cws)
{
    const ard_key *key = &op->key;

    mark(res, key, ARD_DK_ESTAB);
    res->desc.seq_a = c_rec->end;
    res->desc.ack_a = key->seq + 1;
    res->desc.win_a = clamp16(c_rec->maxwin >> c_rec->scale);
    res->desc.seq_b = key->seq - delta + 1;
    res->desc.ack_b = c_rec->end;
    res->desc.win_b = cws != ARD_CK_WS_NONE
                          ? (uint16_t)(key->win >> adv_wscale(op))
                          : key->win;
}

static void syn_frame(ard_flow_op_result *res, const ard_flow_op *op,
                      const ard_flow_entry *e, unsigned mss)
{
    const ard_window *c_rec = &e->wr[e->orig];

    mark(res, &op->key, ARD_DK_SYN);
    res->desc.seq_b = c_rec->end - 1;
    res->desc.win_b = clamp16(c_rec->maxwin >> c_rec->scale);
    res->desc.mss = (uint16_t)mss;
    res->desc.ws = e->cws;
}

/* Entry of P2 for a valid cookie ACK */
static void proxy_entry(ard_flow_entry *e, const lookup *l,
                        const ard_flow_op *op)
{
    const ard_key *key = &op->key;
    uint32_t cookie = op->ck_cookie;
    unsigned cws = cookie & ARD_CK_WS_MASK;
    unsigned shift = cws == ARD_CK_WS_NONE ? 0 : cws;
    ard_window *c_rec = &e->wr[l->side];

    memset(e, 0, sizeof(*e));
    e->valid = 1;
    memcpy(e->key, l->key, sizeof(e->key));
    e->state = ARD_ST_PROXY_SYN_SENT;
    e->orig = l->side;
    e->fmark = op->fmark;
    e->rule = op->cls.rule;
    e->gen = op->policy_gen;
    e->seen = op->now_us;
    e->sent = op->now_us;
    e->tmo = op->timeouts[ARD_TIMEOUT_INDEX(ARD_ST_PROXY_SYN_SENT)];
    e->pxy = 1;
    e->delta = cookie;
    e->mssc = (cookie & ARD_CK_MSSC_MASK) >> ARD_CK_MSSC_SHIFT;
    e->cws = cws;
    c_rec->end = key->seq;
    c_rec->maxend = key->seq;
    c_rec->maxwin = (uint32_t)key->win << shift;
    c_rec->scale = shift;
    e->wr[l->side ^ 1].unknown = 1;
}

/* Rows P1 to P4: a miss, or a CLOSED entry hit by a lone SYN */
static void proxy_open(ard_ftab *t, const ard_flow_op *op, lookup *l,
                       ard_flow_entry *e, ard_flow_op_result *res)
{
    const ard_key *key = &op->key;
    unsigned rule = op->cls.rule;

    /* P1: answer with a cookie */
    if (lone_syn(key)) {
        if (e) {
            e->valid = 0;
            pulse(res, ARD_STAT_REMOVE);
            res->removed = 1;
        }
        pulse(res, ARD_STAT_COOKIE_SENT);
        mark(res, key, ARD_DK_COOKIE);
        res->desc.seq_a = op->ck_cookie;
        res->desc.ack_a = key->seq + 1;
        res->desc.mss = (uint16_t)op->px_adv_mss;
        res->desc.ws = key->wsok ? adv_wscale(op) : ARD_CK_WS_NONE;
        set_verdict(res, 0, ARD_RSN_PROXY, rule, 0);
        return;
    }

    /* P2 and P3: a cookie ACK */
    if (cookie_ack(key) && op->ck_ok) {
        if (!place(t, op, l)) {
            pulse(res, ARD_STAT_COLLISION);
            set_verdict(res, 0, ARD_RSN_COLLISION, rule, 0);
            return;
        }
        e = slot_of(t, l);
        proxy_entry(e, l, op);
        pulse(res, ARD_STAT_INSERT);
        pulse(res, ARD_STAT_COOKIE_VALID);
        res->inserted = 1;
        note_place(res, l);
        syn_frame(res, op, e, op->ck_mss);
        set_verdict(res, 0, ARD_RSN_PROXY, rule, e->state);
        return;
    }
    if (cookie_ack(key)) {
        pulse(res, ARD_STAT_COOKIE_BAD);
        cookie_rst(t, op, res);
        set_verdict(res, 0, ARD_RSN_COOKIE, rule, 0);
        return;
    }

    /* P4 */
    set_verdict(res, 0, ARD_RSN_NO_ENTRY, rule, 0);
}

/* Rows P5 to P11 on a hit of a PXY entry; returns 0 for P12, which the
 * state machine handles with the translated numbers */
static int proxy_hit(const ard_flow_op *op, const lookup *l,
                     ard_flow_entry *e, int revalidate, int responder_stale,
                     ard_flow_op_result *res)
{
    const ard_key *key = &op->key;
    unsigned rule = op->cls.rule;
    int from_client = l->side == e->orig;
    unsigned syn = FLAG(key, ARD_TCP_SYN);
    unsigned ack = FLAG(key, ARD_TCP_ACK);
    unsigned rst = FLAG(key, ARD_TCP_RST);
    ard_window c_rec = e->wr[e->orig];

    if (e->state == ARD_ST_PROXY_SYN_SENT && from_client) {
        /* P5: retransmitted cookie ACK */
        if (cookie_ack(key) && key->seq == c_rec.end &&
            key->ack == e->delta + 1 && key->paylen == 0) {
            e->seen = op->now_us;
            if (revalidate)
                e->gen = op->policy_gen;
            res->revalidated = revalidate;
            if ((int64_t)(int32_t)(op->now_us - e->sent) >=
                (int64_t)op->px_resend) {
                e->sent = op->now_us;
                syn_frame(res, op, e, op->px_mss[e->mssc & 3]);
            }
            set_verdict(res, 0, ARD_RSN_PROXY, rule, e->state);
            return 1;
        }

        /* P6 and P7 */
        if (rst) {
            e->valid = 0;
            pulse(res, ARD_STAT_REMOVE);
            res->removed = 1;
            set_verdict(res, 0, ARD_RSN_PROXY, rule, 0);
            return 1;
        }
        set_verdict(res, 0, ARD_RSN_PROXY, rule, e->state);
        return 1;
    }

    if (e->state == ARD_ST_PROXY_SYN_SENT) {
        /* P8: the server's SYN and ACK open the connection */
        if (syn && ack && !rst && key->ack == c_rec.end) {
            ard_tcp_seg seg = segment(key);
            ard_window *s_rec = &e->wr[l->side];
            ard_window *c_live = &e->wr[e->orig];
            uint32_t cookie = e->delta;
            uint32_t wins = seg_window(&seg, s_rec);

            fill(s_rec, &seg);
            update(s_rec, c_live, &seg, wins);
            set_state(e, ARD_ST_ESTABLISHED, op->timeouts);
            e->delta = key->seq - cookie;
            if (!responder_stale)
                e->seen = op->now_us;
            if (e->cws != ARD_CK_WS_NONE &&
                (!key->wsok || key->wscale != adv_wscale(op)))
                pulse(res, ARD_STAT_WS_MISMATCH);
            pulse(res, ARD_STAT_PX_ESTAB);
            estab_frames(res, op, &c_rec, e->delta, e->cws);
            set_verdict(res, 0, ARD_RSN_PROXY, rule, e->state);
            return 1;
        }

        /* P9 and P10 */
        if (rst) {
            uint32_t cookie = e->delta;

            e->valid = 0;
            pulse(res, ARD_STAT_REMOVE);
            pulse(res, ARD_STAT_PX_RST_SENT);
            res->removed = 1;
            mark(res, key, ARD_DK_RST_FWD);
            res->desc.seq_b = cookie + 1;
            set_verdict(res, 0, ARD_RSN_PROXY, rule, 0);
            return 1;
        }
        set_verdict(res, 0, ARD_RSN_PROXY, rule, e->state);
        return 1;
    }

    /* P11: a repeated SYN and ACK from S send both frames again */
    if (!from_client && syn && ack && !rst &&
        (e->state == ARD_ST_ESTABLISHED || e->state == ARD_ST_CLOSING ||
         e->state == ARD_ST_CLOSED)) {
        estab_frames(res, op, &c_rec, e->delta, e->cws);
        set_verdict(res, 0, ARD_RSN_PROXY, rule, e->state);
        return 1;
    }
    return 0;
}

/* P12: the number that tracking and forwarding use. C's acknowledgment
 * is taken into S's numbers for tracking, and S's sequence number is
 * tracked as it is, so each record stays in its own side's numbers. */
static void proxy_translate(const ard_flow_op *op, const lookup *l,
                            const ard_flow_entry *e, ard_tcp_seg *seg,
                            ard_xlate *x)
{
    const ard_key *key = &op->key;

    memset(x, 0, sizeof(*x));
    x->off = key->l4off;
    if (l->side == e->orig) {
        if (!FLAG(key, ARD_TCP_ACK))
            return;
        seg->ack = key->ack + e->delta;
        x->valid = 1;
        x->sel = 1;
        x->value = seg->ack;
        x->csum = ard_csum_update(key->csum, key->ack, x->value);
        return;
    }
    x->valid = 1;
    x->sel = 0;
    x->value = key->seq - e->delta;
    x->csum = ard_csum_update(key->csum, key->seq, x->value);
}

/* Rows 4 to 9: a packet that reaches the flow table */
static void flow_packet(ard_ftab *t, const ard_flow_op *op, lookup *l,
                        ard_flow_op_result *res)
{
    const ard_key *key = &op->key;
    unsigned action = rows_action(op);
    unsigned rule = op->cls.rule;
    unsigned deny_reason = op->cls.match ? ARD_RSN_DENY_RULE : ARD_RSN_DEFAULT;
    unsigned fwd_reason =
        action == ARD_ACT_ALLOW ? ARD_RSN_FWD_RULE : ARD_RSN_FWD_FLOW;
    int responder_stale = 0;
    int revalidate = 0;
    ard_flow_entry *e = NULL;

    res->hit = l->hit;
    if (l->hit) {
        e = slot_of(t, l);
        note_place(res, l);
    }

    /* Row 4: stale generation */
    if (e && e->gen != op->policy_gen) {
        if (l->side == e->orig) {
            if (action == ARD_ACT_CREATE || action == ARD_ACT_PROXY ||
                (action == ARD_ACT_CHECK && e->host)) {
                revalidate = 1;
            } else {
                e->valid = 0;
                pulse(res, ARD_STAT_REMOVE);
                res->removed = 1;
                set_verdict(res, 0, ARD_RSN_REVALIDATE, rule, 0);
                return;
            }
        } else {
            responder_stale = 1;
        }
    }

    /* Row 5: deny */
    if (action == ARD_ACT_DENY) {
        set_verdict(res, 0, deny_reason, rule, e ? e->state : 0);
        return;
    }

    /* Rows P1 to P11 of the SYN proxy */
    if (key->proto == ARD_PROTO_TCP) {
        if (action == ARD_ACT_PROXY &&
            (!e || (e->state == ARD_ST_CLOSED && lone_syn(key)))) {
            proxy_open(t, op, l, e, res);
            return;
        }
        if (e && e->pxy &&
            proxy_hit(op, l, e, revalidate, responder_stale, res))
            return;
    }

    /* Rows 6 and 7: a hit runs the state machine */
    if (e) {
        ard_flow_entry next = *e;
        ard_xlate xlate;
        unsigned outcome;

        memset(&xlate, 0, sizeof(xlate));
        if (key->proto == ARD_PROTO_TCP) {
            ard_tcp_seg seg = segment(key);

            if (e->pxy)
                proxy_translate(op, l, e, &seg, &xlate);
            outcome =
                ard_tcp_step(&next, l->side, action, &seg, op->timeouts);
        } else {
            unsigned replied = key->proto == ARD_PROTO_UDP
                                   ? ARD_ST_UDP_REPLIED
                                   : ARD_ST_ICMP_REPLIED;

            outcome = ARD_TCP_ACCEPT;
            if (l->side != next.orig && next.state == replied - 1) {
                next.state = replied;
                next.tmo = op->timeouts[ARD_TIMEOUT_INDEX(replied)];
            }
        }

        switch (outcome) {
        case ARD_TCP_RESTART:
            packet_entry(e, l, op);
            res->revalidated = revalidate;
            set_verdict(res, 1, ARD_RSN_FWD_FLOW, rule, e->state);
            return;
        case ARD_TCP_REMOVE:
            e->valid = 0;
            pulse(res, ARD_STAT_REMOVE);
            res->removed = 1;
            res->xlate = xlate;
            set_verdict(res, 1, fwd_reason, rule, 0);
            return;
        case ARD_TCP_REJECT:
            pulse(res, ARD_STAT_OUT_OF_STATE);
            if (action == ARD_ACT_ALLOW) {
                res->xlate = xlate;
                set_verdict(res, 1, ARD_RSN_FWD_RULE, rule, e->state);
            } else {
                set_verdict(res, 0, ARD_RSN_OUT_OF_STATE, rule, e->state);
            }
            return;
        default:
            break;
        }

        /* Accept: a stale responder changes neither SEEN nor GEN */
        if (!responder_stale) {
            next.seen = op->now_us;
            if (revalidate)
                next.gen = op->policy_gen;
        }
        *e = next;
        res->revalidated = revalidate;
        res->xlate = xlate;
        set_verdict(res, 1, fwd_reason, rule, e->state);
        return;
    }

    /* Rows 6, 8 and 9: misses; PROXY creates UDP and ICMP entries as
     * CREATE does */
    if (action == ARD_ACT_ALLOW) {
        set_verdict(res, 1, ARD_RSN_FWD_RULE, rule, 0);
        return;
    }
    if ((action == ARD_ACT_CREATE || action == ARD_ACT_PROXY) &&
        can_create(key)) {
        if (!place(t, op, l)) {
            pulse(res, ARD_STAT_COLLISION);
            set_verdict(res, op->collision_action & 1, ARD_RSN_COLLISION,
                        rule, 0);
            return;
        }
        e = slot_of(t, l);
        packet_entry(e, l, op);
        pulse(res, ARD_STAT_INSERT);
        res->inserted = 1;
        note_place(res, l);
        set_verdict(res, 1, ARD_RSN_FWD_FLOW, rule, e->state);
        return;
    }

    /* Row 9 tells a client with a valid cookie to reconnect */
    if (key->proto == ARD_PROTO_TCP && cookie_ack(key) && op->ck_ok)
        cookie_rst(t, op, res);
    set_verdict(res, 0, ARD_RSN_NO_ENTRY, rule, 0);
}

/* Rows 1 to 3, then the flow table */
static void packet_op(ard_ftab *t, const ard_flow_op *op,
                      ard_flow_op_result *res)
{
    const ard_key *key = &op->key;
    lookup l;

    res->verdict_valid = 1;
    res->port = op->port;
    res->seq = key->pseq;
    if (key->exc == ARD_EXC_NONE && !stateless(key)) {
        l.side = ard_canon_packet(key, l.key);
        ard_buckets(l.key, op->salt0, op->salt1, l.bucket);
        note_key(res, &l);
    }

    if (key->exc != ARD_EXC_NONE) {
        pulse(res, ARD_STAT_EXCEPTION);
        set_verdict(res, (op->exc_action >> key->exc) & 1, ARD_RSN_EXCEPTION,
                    ARD_RULE_NONE, 0);
        return;
    }
    if (!op->policy_valid) {
        set_verdict(res, op->nopolicy_action & 1, ARD_RSN_NO_POLICY,
                    ARD_RULE_NONE, 0);
        return;
    }
    if (stateless(key)) {
        if (rows_action(op) == ARD_ACT_DENY)
            set_verdict(res, 0,
                        op->cls.match ? ARD_RSN_DENY_RULE : ARD_RSN_DEFAULT,
                        op->cls.rule, 0);
        else
            set_verdict(res, 1, ARD_RSN_FWD_STATELESS, op->cls.rule, 0);
        return;
    }

    find(t, op, &l);
    flow_packet(t, op, &l, res);
}

/* Scanner step: REMOVE grows by every entry the step reclaims */
static void scan_op(ard_ftab *t, const ard_flow_op *op,
                    ard_flow_op_result *res)
{
    unsigned table;
    unsigned way;

    for (table = 0; table < ARD_FT_TABLES; table++) {
        for (way = 0; way < ARD_FT_WAYS; way++) {
            ard_flow_entry *e = &t->entry[table][op->scan][way];

            if (!e->valid)
                continue;
            if (!ard_ftab_live(e, op)) {
                e->valid = 0;
                res->removed++;
                continue;
            }
            e->fmark = op->fmark;
            if (e->gen != op->policy_gen)
                e->gen = (op->policy_gen - 1) & 3;
        }
    }
    if (res->removed)
        pulse(res, ARD_STAT_REMOVE);
}

/* Host flow commands */

static void insert_op(ard_ftab *t, const ard_flow_op *op,
                      ard_flow_op_result *res)
{
    unsigned status;
    lookup l;

    find(t, op, &l);
    note_key(res, &l);
    res->hit = l.hit;

    /* An insert keeps a proxied entry's fields and records */
    if (l.hit && slot_of(t, &l)->pxy) {
        ard_flow_entry *e = slot_of(t, &l);

        e->state = op->host_state;
        e->tmo = op->host_timeout_us;
        e->rule = op->host_rule;
        e->host = 1;
        note_place(res, &l);
        host_result(res, ARD_CS_EXISTS, NULL, op);
        return;
    }
    if (l.hit) {
        status = ARD_CS_EXISTS;
    } else if (place(t, op, &l)) {
        status = ARD_CS_DONE;
        pulse(res, ARD_STAT_INSERT);
        res->inserted = 1;
    } else {
        host_result(res, ARD_CS_TABLE_FULL, NULL, op);
        return;
    }
    host_entry(slot_of(t, &l), &l, op);
    note_place(res, &l);
    host_result(res, status, NULL, op);
}

static void lookup_op(ard_ftab *t, const ard_flow_op *op, int remove,
                      ard_flow_op_result *res)
{
    ard_flow_entry *e;
    lookup l;

    find(t, op, &l);
    note_key(res, &l);
    res->hit = l.hit;
    if (!l.hit) {
        host_result(res, ARD_CS_NOT_FOUND, NULL, op);
        return;
    }
    e = slot_of(t, &l);
    note_place(res, &l);
    host_result(res, ARD_CS_DONE, e, op);
    if (remove) {
        e->valid = 0;
        pulse(res, ARD_STAT_REMOVE);
        res->removed = 1;
    }
}

void ard_ftab_execute(ard_ftab *t, const ard_flow_op *op,
                      ard_flow_op_result *res)
{
    memset(res, 0, sizeof(*res));
    res->rule = ARD_RULE_NONE;
    res->host_rule = ARD_RULE_NONE;

    switch (op->kind) {
    case ARD_OP_PKT:
        packet_op(t, op, res);
        break;
    case ARD_OP_SCAN:
        scan_op(t, op, res);
        break;
    case ARD_OP_INSERT:
        insert_op(t, op, res);
        break;
    case ARD_OP_QUERY:
        lookup_op(t, op, 0, res);
        break;
    case ARD_OP_DELETE:
        lookup_op(t, op, 1, res);
        break;
    default:
        /* A flush changes only the stamps of later slots */
        break;
    }
}

/* Operation checks */

int ard_ftab_op_fits(const ard_flow_op *op)
{
    const ard_key *key = &op->key;
    unsigned i;

    if (op->kind > ARD_OP_FLUSH || op->port > 1 || op->epoch > 1 ||
        op->fmark > 1 || op->frule > ARD_RULE_NONE ||
        op->scan >= ARD_FT_BUCKETS)
        return 0;
    if (op->host_state > 15 || op->host_rule > ARD_RULE_NONE)
        return 0;
    if (key->exc > 15 || key->fam > 1 || key->frag > 1 || key->wscale > 15 ||
        key->wsok > 1 || key->pseq >= ARD_RING_DEPTH)
        return 0;
    if (op->cls.match > 1 || op->cls.action > 7 ||
        op->cls.rule > ARD_RULE_NONE)
        return 0;
    if (key->mssok > 1 || key->l4off > 0xff ||
        key->nvlan > 2)
        return 0;
    if (op->ck_keyed > 1 || op->ck_ok > 1 || op->ck_mss > 0xffff ||
        op->ck_ws > 15)
        return 0;
    if (op->px_adv_mss > 0xffff || op->px_adv_wscale > 15 ||
        op->px_rst_gap > 0xffff)
        return 0;
    if (op->policy_valid > 1 || op->policy_gen > 3)
        return 0;
    if (op->nopolicy_action > 1 || op->collision_action > 1 ||
        op->exc_action > ARD_EXC_ACTION_MASK)
        return 0;
    for (i = 0; i < ARD_NUM_TIMEOUTS; i++) {
        if (op->timeouts[i] < ARD_TIMEOUT_MIN_US ||
            op->timeouts[i] > ARD_TIMEOUT_MAX_US)
            return 0;
    }

    /* An insert that the command check refuses never reaches the table */
    if (op->kind == ARD_OP_INSERT &&
        !ard_ftab_insert_fits(key, op->host_state, op->host_timeout_us))
        return 0;
    return 1;
}

/* Inspection */

int ard_ftab_find(const ard_ftab *t, const ard_flow_op *op,
                  unsigned *place_table, unsigned *bucket, unsigned *way)
{
    lookup l;

    find(t, op, &l);
    if (!l.hit)
        return 0;
    *place_table = l.table;
    *bucket = l.bucket[l.table];
    *way = l.way;
    return 1;
}

unsigned ard_ftab_live_count(const ard_ftab *t, const ard_flow_op *op)
{
    unsigned count = 0;
    unsigned table;
    unsigned bucket;
    unsigned way;

    for (table = 0; table < ARD_FT_TABLES; table++)
        for (bucket = 0; bucket < ARD_FT_BUCKETS; bucket++)
            for (way = 0; way < ARD_FT_WAYS; way++)
                count += ard_ftab_live(&t->entry[table][bucket][way], op);
    return count;
}

void ard_flow_op_init(ard_flow_op *op)
{
    static const uint32_t reset_timeouts[ARD_NUM_TIMEOUTS] = {
        ARD_TIMEOUT_RESET_SYN_SENT,  ARD_TIMEOUT_RESET_SYN_RECV,
        ARD_TIMEOUT_RESET_ESTABLISHED, ARD_TIMEOUT_RESET_CLOSING,
        ARD_TIMEOUT_RESET_CLOSED,    ARD_TIMEOUT_RESET_UDP_NEW,
        ARD_TIMEOUT_RESET_UDP_REPLIED, ARD_TIMEOUT_RESET_ICMP_NEW,
        ARD_TIMEOUT_RESET_ICMP_REPLIED, ARD_TIMEOUT_RESET_PROXY_SYN_SENT};

    memset(op, 0, sizeof(*op));
    op->kind = ARD_OP_NONE;
    op->frule = ARD_RULE_NONE;
    op->cls.rule = ARD_RULE_NONE;
    op->salt0 = ARD_SALT0_RESET;
    op->salt1 = ARD_SALT1_RESET;
    memcpy(op->timeouts, reset_timeouts, sizeof(reset_timeouts));
    op->px_mss[0] = ARD_PX_MSS_RESET0;
    op->px_mss[1] = ARD_PX_MSS_RESET1;
    op->px_mss[2] = ARD_PX_MSS_RESET2;
    op->px_mss[3] = ARD_PX_MSS_RESET3;
    op->px_adv_mss = ARD_PX_ADV_RESET & ARD_PX_ADV_MSS_MASK;
    op->px_adv_wscale =
        (ARD_PX_ADV_RESET & ARD_PX_ADV_WSCALE_MASK) >> ARD_PX_ADV_WSCALE_SHIFT;
    op->px_rst_gap = ARD_PX_RST_GAP_RESET;
    op->px_resend = ARD_PX_RESEND_RESET;
}
