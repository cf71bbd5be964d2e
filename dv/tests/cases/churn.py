#!/usr/bin/env python3
"""Lone SYNs and RSTs of random connections, for the collision run.

The first 27,852 SYNs fill the 32,768 flow entries to 85 %. Each churn
step then sends an RST from the client of a random held connection,
which removes its SYN_SENT entry, and a SYN of a new connection, so the
occupancy stays at 85 %. A connection's frames all enter one port, so
its RST never overtakes its SYN. The step count is the first argument
after the folder (100,000 by default).
"""

import ipaddress
import os
import random
import sys

from scapy.all import TCP

from tbcase import ether, frame_bytes, ip_layer, write_pcap

CONNECTIONS = 27852
STEPS = 100000
SEED = 86


class Connections:
    """Distinct random client and server endpoints, one port each."""

    def __init__(self, seed):
        self.pick = random.Random(seed)
        self.seen = set()
        self.held = ([], [])

    def new(self, port):
        while True:
            src = (10 << 24) | self.pick.getrandbits(24)
            dst = (172 << 24) | (16 << 16) | self.pick.getrandbits(20)
            sport = self.pick.randrange(1024, 65536)
            dport = self.pick.randrange(1, 65536)
            if (src, dst, sport, dport) not in self.seen:
                break
        self.seen.add((src, dst, sport, dport))
        connection = (src, dst, sport, dport, self.pick.getrandbits(32))
        self.held[port].append(connection)
        return segment(port, connection, "S")

    def close(self, port):
        held = self.held[port]
        victim = self.pick.randrange(len(held))
        held[victim], held[-1] = held[-1], held[victim]
        return segment(port, held.pop(), "R")


def segment(port, connection, flags):
    src, dst, sport, dport, seq = connection
    return frame_bytes(
        ether(port) /
        ip_layer(str(ipaddress.IPv4Address(src)),
                 str(ipaddress.IPv4Address(dst))) /
        TCP(sport=sport, dport=dport, flags=flags,
            seq=seq + 1 if flags == "R" else seq))


def build(steps):
    connections = Connections(SEED)
    frames = [connections.new(index % 2) for index in range(CONNECTIONS)]
    print("%d fill frames built" % len(frames))

    # Alternate the ports: two RSTs, then two SYNs
    for step in range(0, steps, 2):
        for port in (0, 1):
            frames.append(connections.close(port))
        for port in (0, 1):
            frames.append(connections.new(port))
        if (step + 2) % 20000 == 0:
            print("%d churn steps built" % (step + 2))
    return frames


if __name__ == "__main__":
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: churn.py OUTDIR [STEPS]")
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    steps = int(sys.argv[2]) if len(sys.argv) == 3 else STEPS
    write_pcap(folder, "churn.pcap", build(steps))
