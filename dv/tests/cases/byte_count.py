#!/usr/bin/env python3
"""UDP frames of every last-beat size on both ports, and the link-meter
fillers and SYNs of the byte count test."""

import random

from scapy.all import IP, TCP, UDP, Dot1Q, IPv6, Raw

from tbcase import ether, output_dir, write_pcap

SEED = 29
BEAT = 64

# Destination ports of the rules, as t_byte_count.c builds them
PORT_CLASS_BASE = (5000, 5100)
SHARED_CLASS_BASE = 5200
METER_PORT = 7000
SERVER = "192.0.2.10"
SERVER_PORT = 80

# Every length from 60 to 191 bytes gives last beats of 1 to 64 bytes in
# frames of one to three beats, and the longer frames add more beats
SHORT_LENGTHS = range(60, 192)
JUMBO_LENGTHS = (9000, 9153, 9216)


def last_beat(length):
    return (length - 1) % BEAT + 1


def headers(rng, port, length, dport):
    """Ethernet, tags, IP and UDP of a frame that fits the length"""
    while True:
        tags = rng.choice((0, 0, 1, 2))
        family = rng.choice((4, 4, 6))
        size = 14 + 4 * tags + (20 if family == 4 else 40) + 8
        if size <= length:
            break
    head = ether(port)
    for tag in range(tags):
        head = head / Dot1Q(vlan=100 + tag)
    if family == 4:
        src = "10.%d.%d.%d" % (20 + port, rng.randrange(256),
                               rng.randrange(1, 255))
        dst = "198.18.%d.%d" % (rng.randrange(256), rng.randrange(1, 255))
        layer = IP(src=src, dst=dst)
    else:
        src = "2001:db8:%x::%x" % (20 + port, rng.randrange(1, 65535))
        dst = "2001:db8:ff::%x" % rng.randrange(1, 65535)
        layer = IPv6(src=src, dst=dst)
    return head / layer / UDP(sport=rng.randrange(1024, 65536), dport=dport), \
        size


def udp_frame(rng, port, length, dport):
    """Frame of length bytes. About half the frames, picked at random, end
    their IP packet at a random point and carry random Ethernet padding
    after it, so that the IP length is usually shorter than the frame."""
    packet, size = headers(rng, port, length, dport)
    room = length - size
    payload = room if rng.randrange(2) else rng.randrange(room + 1)
    data = bytes(packet / Raw(rng.randbytes(payload)))
    data += rng.randbytes(length - len(data))
    assert len(data) == length
    return data


def syn_frame(rng, port, client):
    """Lone SYN to the PROXY rule's server, padded to 60 bytes"""
    packet = ether(port) / IP(src="10.%d.0.%d" % (30 + port, client),
                              dst=SERVER) / \
        TCP(sport=20000 + client, dport=SERVER_PORT, flags="S",
            seq=rng.randrange(1 << 32), window=64240,
            options=[("MSS", 1460)])
    data = bytes(packet)
    return data + bytes(max(0, 60 - len(data)))


def long_lengths(rng, low, high):
    """One length of low to high full beats ahead of each last-beat size"""
    return [BEAT * rng.randint(low, high) + size for size in range(1, BEAT + 1)]


def meter_length(output, size):
    """Filler of each output in the round of one last-beat size"""
    if output == 0 and size >= 60:
        return size
    return BEAT * (1 + (size + output) % 2) + size


def main():
    folder = output_dir()
    rng = random.Random(SEED)

    # Frames of each port to the rules of that port
    frames = []
    for port in range(2):
        lengths = list(SHORT_LENGTHS) + long_lengths(rng, 3, 23) + \
            list(JUMBO_LENGTHS)
        for length in lengths:
            dport = PORT_CLASS_BASE[port] + last_beat(length)
            frames.append(udp_frame(rng, port, length, dport))
    write_pcap(folder, "byte_count_port.pcap", frames)

    # Pairs of frames of one length, one per port, to the shared rules
    frames = []
    for length in list(SHORT_LENGTHS) + long_lengths(rng, 3, 10):
        dport = SHARED_CLASS_BASE + last_beat(length)
        frames += [udp_frame(rng, port, length, dport) for port in range(2)]
    write_pcap(folder, "byte_count_shared.pcap", frames)

    # Per last-beat size, the fillers of outputs 0 and 1, then the SYN
    # whose cookie leaves on output 0 (from port 1) and on output 1
    frames = []
    for size in range(1, BEAT + 1):
        frames += [udp_frame(rng, output, meter_length(output, size),
                             METER_PORT) for output in range(2)]
        frames += [syn_frame(rng, 1 - output, size) for output in range(2)]
    write_pcap(folder, "byte_count_meter.pcap", frames)


if __name__ == "__main__":
    main()
