#!/usr/bin/env python3
"""Minimum-size UDP frames on both ports, for bursts past line rate."""

import random

from scapy.all import UDP

from tbcase import ether, frame_bytes, ip_layer, output_dir, write_pcap

SEED = 11
FRAMES = 160


def main():
    folder = output_dir()
    rng = random.Random(SEED)
    frames = []
    for index in range(FRAMES):
        client = "10.8.%d.%d" % (rng.randrange(256), rng.randrange(1, 255))
        server = "192.0.2.%d" % rng.randrange(1, 255)
        cport = rng.randrange(1024, 65536)
        side = index % 2
        src, dst = (client, server) if side == 0 else (server, client)
        sport, dport = (cport, 53) if side == 0 else (53, cport)
        frames.append(frame_bytes(ether(side) / ip_layer(src, dst) /
                                  UDP(sport=sport, dport=dport)))
    write_pcap(folder, "overrun.pcap", frames)


if __name__ == "__main__":
    main()
