#!/usr/bin/env python3
"""UDP frames of four rules, each rule with its own frame length."""

import random

from scapy.all import UDP, Raw

from tbcase import ether, frame_bytes, ip_layer, output_dir, write_pcap

SEED = 13
FRAMES = 3000

# Source network, entry port and frame length of the traffic of each rule
RULES = (
    ("10.5", 0, 64),
    ("10.6", 0, 128),
    ("10.7", 0, 100),
    ("192.0.2", 1, 200),
)


def frame(rng, rule):
    network, side, size = RULES[rule]
    if side == 0:
        src = "%s.%d.%d" % (network, rng.randrange(256), rng.randrange(1, 255))
        dst = "198.18.%d.%d" % (rng.randrange(256), rng.randrange(1, 255))
    else:
        src = "%s.%d" % (network, rng.randrange(1, 255))
        dst = "10.5.%d.%d" % (rng.randrange(256), rng.randrange(1, 255))
    packet = ether(side) / ip_layer(src, dst) / \
        UDP(sport=rng.randrange(1024, 65536), dport=rng.randrange(1, 65536))
    pad = max(0, size - len(packet))
    return frame_bytes(packet / Raw(bytes(pad)), size)


def main():
    folder = output_dir()
    rng = random.Random(SEED)
    frames = [frame(rng, rule) for rule in range(len(RULES))]
    frames += [frame(rng, rng.choice((0, 1, 3))) for _ in range(FRAMES)]
    write_pcap(folder, "cntsweep.pcap", frames)


if __name__ == "__main__":
    main()
