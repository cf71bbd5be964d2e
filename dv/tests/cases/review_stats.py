#!/usr/bin/env python3
"""UDP frames in pairs, one per port, for coincident log discards.

Frame 2i enters port 0 and frame 2i + 1 port 1. The test sends each pair
in one cycle before any policy is committed, so every frame is dropped
with reason NO_POLICY and yields a log record.
"""

from scapy.all import UDP, Raw

from tbcase import NO_POLICY, ether, frame_bytes, ip_layer, output_dir
from tbcase import write_pcap

PAIRS = 40


def build():
    frames = []
    for index in range(PAIRS):
        for port in (0, 1):
            client = "10.61.%d.%d" % (port, index + 1)
            server = "192.0.2.%d" % (61 + port)
            frames.append(frame_bytes(
                ether(port) / ip_layer(client, server, NO_POLICY) /
                UDP(sport=20000 + index, dport=4000 + port) /
                Raw(bytes(18))))
    return frames


if __name__ == "__main__":
    write_pcap(output_dir(), "review_stats.pcap", build())
