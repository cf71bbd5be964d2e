/* Flow keys, hashes and the TCP state machine */

#include <string.h>

#include "ard_model.h"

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

    bucket[0] = m1 & 0x3ff;
    bucket[1] = (m1 >> 16) & 0x3ff;
    bucket[2] = m2 & 0x3ff;
    bucket[3] = (m2 >> 16) & 0x3ff;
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
            if (from_orig || (ack && seg->ack == originator->end))
                return ARD_TCP_REMOVE;
            return ARD_TCP_REJECT;
        }
        if (from_orig && lone_syn) {
            fill(sender, seg);
            update(sender, receiver, seg, wins);
            return ARD_TCP_ACCEPT;
        }
        if (!from_orig && syn_ack && seg->ack == originator->end) {
            fill(sender, seg);
            update(sender, receiver, seg, wins);
            set_state(entry, ARD_ST_SYN_RECV, timeouts);
            return ARD_TCP_ACCEPT;
        }
        return ARD_TCP_REJECT;

    case ARD_ST_SYN_RECV:
        if (rst)
            return rst_in_window ? ARD_TCP_REMOVE : ARD_TCP_REJECT;
        if (from_orig && ack && !syn && in_window &&
            seg->ack == receiver->end) {
            if (sender->unknown)
                fill(sender, seg);
            update(sender, receiver, seg, wins);
            set_state(entry, ARD_ST_ESTABLISHED, timeouts);
            track_close(entry, sender, receiver, seg, timeouts);
            return ARD_TCP_ACCEPT;
        }
        if ((from_orig && lone_syn) ||
            (!from_orig && syn_ack && seg->ack == originator->end)) {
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
