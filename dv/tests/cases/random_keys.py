#!/usr/bin/env python3
"""Random packets over a few address pools, for random rule sets."""

import random

from scapy.all import ICMP, IP, TCP, UDP, ICMPv6EchoRequest, IPv6, Raw

from tbcase import ether, frame_bytes, output_dir, write_pcap

SEED = 3
COUNT = 2500

# The rule generator of the test draws its prefixes from the same pools
V4_POOLS = ("10.0.0.0", "10.20.0.0", "172.16.4.0", "192.0.2.0",
            "198.51.100.0", "203.0.113.0")
V6_POOLS = ("2001:db8::", "2001:db8:ab::", "2001:db8:ab:cd::", "fd00::")
PORTS = (0, 22, 53, 80, 123, 443, 1024, 8080, 65535)
PROTOS = (6, 6, 17, 17, 1, 47, 50)


def v4_address(rng):
    base = [int(x) for x in rng.choice(V4_POOLS).split(".")]
    host = rng.getrandbits(12)
    base[2] |= host >> 8
    base[3] = host & 0xFF
    return "%d.%d.%d.%d" % tuple(base)


def v6_address(rng):
    prefix = rng.choice(V6_POOLS).rstrip(":")
    return "%s:%x:%x::%x" % (prefix, rng.getrandbits(8), rng.getrandbits(16),
                            rng.getrandbits(16))


def port(rng):
    return rng.choice(PORTS) if rng.random() < 0.5 else rng.getrandbits(16)


def packet(rng):
    side = rng.getrandbits(1)
    v6 = rng.random() < 0.4
    if v6:
        src, dst = v6_address(rng), v6_address(rng)
        proto = rng.choice(PROTOS[:4] + (58,))
        head = ether(side) / IPv6(src=src, dst=dst)
    else:
        src, dst = v4_address(rng), v4_address(rng)
        proto = rng.choice(PROTOS)
        frag = rng.choice((0,) * 9 + (rng.randrange(1, 100),))
        head = ether(side) / IP(src=src, dst=dst, frag=frag)
        if frag:
            head.proto = proto
            return head / Raw(bytes(rng.randrange(8, 120)))
    if proto == 6:
        flags = rng.choice(("S", "SA", "A", "PA", "R", "RA", "FA"))
        layer = TCP(sport=port(rng), dport=port(rng), flags=flags,
                    seq=rng.getrandbits(32), ack=rng.getrandbits(32))
    elif proto == 17:
        layer = UDP(sport=port(rng), dport=port(rng))
    elif proto == 1:
        layer = ICMP(type=rng.choice((0, 3, 8, 11)), id=rng.getrandbits(16))
    elif proto == 58:
        layer = ICMPv6EchoRequest(id=rng.getrandbits(16))
    else:
        if v6:
            head.nh = proto
        else:
            head.proto = proto
        layer = Raw(bytes(8))
    return head / layer / Raw(bytes(rng.randrange(0, 200)))


def main():
    rng = random.Random(SEED)
    frames = [frame_bytes(packet(rng)) for _ in range(COUNT)]
    write_pcap(output_dir(), "random_keys.pcap", frames)


if __name__ == "__main__":
    main()
