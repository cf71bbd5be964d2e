#!/usr/bin/env python3
"""UDP frames of an allow and a deny rule on both ports, and frame heads
that the long-frame test extends to 64 KiB and 16 MiB."""

import random

from scapy.all import UDP, Raw

from tbcase import ether, frame_bytes, ip_layer, output_dir, write_pcap

SEED = 17
FRAMES = 400
HEAD_BYTES = 128

# Source network of each rule, as in bigframe.rules
NETWORKS = ("10.8", "10.9")


def frame(rng, side, rule, size):
    src = "%s.%d.%d" % (NETWORKS[rule], rng.randrange(256),
                        rng.randrange(1, 255))
    dst = "198.18.%d.%d" % (rng.randrange(256), rng.randrange(1, 255))
    packet = ether(side) / ip_layer(src, dst) / \
        UDP(sport=rng.randrange(1024, 65536), dport=rng.randrange(1, 65536))
    pad = max(0, size - len(packet))
    return frame_bytes(packet / Raw(bytes(pad)), size)


def main():
    folder = output_dir()
    rng = random.Random(SEED)
    frames = [frame(rng, rng.randrange(2), rng.randrange(2),
                    rng.randrange(64, 1519)) for _ in range(FRAMES)]
    write_pcap(folder, "bigframe.pcap", frames)

    # Heads in the order port 0 allow, port 0 deny, port 1 allow, port 1
    # deny. The IP total length covers the head alone, so the bytes that
    # the test appends are Ethernet padding.
    heads = [frame(rng, side, rule, HEAD_BYTES)
             for side in range(2) for rule in range(2)]
    write_pcap(folder, "bigframe_heads.pcap", heads)


if __name__ == "__main__":
    main()
