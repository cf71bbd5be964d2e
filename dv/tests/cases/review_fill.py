#!/usr/bin/env python3
"""Lone SYNs of distinct random connections, for the placement test.

27,852 connections fill the 32,768 flow entries to 85 %. Clients and
servers are drawn from 10.0.0.0/8 and 172.16.0.0/12 with random ports, and
the frames alternate between the two ports. Expected reasons are left to
the model, because a SYN that finds its four buckets full is a collision.
"""

import ipaddress
import random

from scapy.all import TCP

from tbcase import ether, frame_bytes, ip_layer, output_dir, write_pcap

CONNECTIONS = 27852
SEED = 85


def build():
    pick = random.Random(SEED)
    seen = set()
    frames = []
    while len(frames) < CONNECTIONS:
        src = (10 << 24) | pick.getrandbits(24)
        dst = (172 << 24) | (16 << 16) | pick.getrandbits(20)
        sport = pick.randrange(1024, 65536)
        dport = pick.randrange(1, 65536)
        if (src, dst, sport, dport) in seen:
            continue
        seen.add((src, dst, sport, dport))
        frames.append(frame_bytes(
            ether(len(frames) % 2) /
            ip_layer(str(ipaddress.IPv4Address(src)),
                     str(ipaddress.IPv4Address(dst))) /
            TCP(sport=sport, dport=dport, flags="S",
                seq=pick.getrandbits(32))))
        if len(frames) % 5000 == 0:
            print("%d frames built" % len(frames))
    return frames


if __name__ == "__main__":
    write_pcap(output_dir(), "review_fill.pcap", build())
