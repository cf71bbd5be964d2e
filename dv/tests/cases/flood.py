#!/usr/bin/env python3
"""SYN flood whose keys share all four candidate buckets."""

import random
import zlib

from scapy.all import TCP, UDP

from tbcase import ether, frame_bytes, ip_layer, output_dir, write_pcap

SEED = 9
FLOOD = 48
BACKGROUND = 400
HASH_BITS = 26
KEY_BYTES = 38
PROTO_TCP = 6


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0x82F63B78 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def canonical(client, cport, server, sport):
    """Canonical IPv4 key with the client as the low endpoint."""
    low = (client << 96, cport)
    high = (server << 96, sport)
    assert low <= high
    key = (low[0] << 1) | (high[0] << 129) | (low[1] << 257)
    key |= (high[1] << 273) | (PROTO_TCP << 289)
    return key.to_bytes(KEY_BYTES, "little")


def hashes(data):
    mask = (1 << HASH_BITS) - 1
    return (zlib.crc32(data) & mask) | ((crc32c(data) & mask) << HASH_BITS)


def fields(bits):
    """Client 10.x.y.z, client port, server 192.0.2.w and server port from
    64 free bits."""
    client = (10 << 24) | (bits & 0xFFFFFF)
    cport = (bits >> 24) & 0xFFFF
    server = (192 << 24) | (0 << 16) | (2 << 8) | ((bits >> 40) & 0xFF)
    sport = (bits >> 48) & 0xFFFF
    return client, cport, server, sport


def key_of(bits):
    return canonical(*fields(bits))


# Both hashes are CRC-32 variants and so affine in the key bits. The low 26
# bits of each hash fix all four bucket indices for given salts, so keys
# that differ from a base key by a change in the null space of those 52
# hash bits, over 64 free client and server bits, share every bucket.
def null_space(base):
    """Free-bit changes that keep both hashes, as 64-bit masks."""
    reference = hashes(key_of(base))
    rows = []
    for bit in range(64):
        rows.append((hashes(key_of(base ^ (1 << bit))) ^ reference, 1 << bit))

    # Row-reduce the hash columns, keeping track of the free-bit mixes
    basis = []
    pivots = []
    for column, mix in rows:
        for pivot, (p_column, p_mix) in zip(pivots, basis):
            if column >> pivot & 1:
                column ^= p_column
                mix ^= p_mix
        if column:
            pivots.append(column.bit_length() - 1)
            basis.append((column, mix))
        else:
            yield mix


def address(value):
    return ".".join(str(value >> s & 0xFF) for s in (24, 16, 8, 0))


def main():
    rng = random.Random(SEED)
    base = rng.getrandbits(64)
    reference = hashes(key_of(base))
    changes = list(null_space(base))
    frames = []
    used = set()
    while len(frames) < FLOOD:
        bits = base
        for change in changes:
            if rng.getrandbits(1):
                bits ^= change
        if bits in used:
            continue
        used.add(bits)
        assert hashes(key_of(bits)) == reference
        client, cport, server, sport = fields(bits)
        frames.append(frame_bytes(
            ether(0) / ip_layer(address(client), address(server)) /
            TCP(sport=cport, dport=sport, flags="S", seq=rng.getrandbits(32),
                window=1024)))
    write_pcap(output_dir(), "flood.pcap", frames)

    # Ordinary traffic for the other port while the flood runs
    background = []
    for _ in range(BACKGROUND):
        background.append(frame_bytes(
            ether(1) / ip_layer("192.0.2.%d" % rng.randrange(1, 255),
                                "10.9.%d.%d" % (rng.randrange(256),
                                                rng.randrange(1, 255))) /
            UDP(sport=rng.randrange(1024, 65536), dport=53)))
    write_pcap(output_dir(), "flood_background.pcap", background)


if __name__ == "__main__":
    main()
