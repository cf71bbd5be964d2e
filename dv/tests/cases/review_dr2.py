#!/usr/bin/env python3
"""Packets that two or three overlay rules and an RFC rule all match.

The test sets overlay slots 3, 9 and 12 as review_dr2.rules describes.
Each group below names the rule that must decide it.
"""

from scapy.all import TCP

from tbcase import DEFAULT, DENY_RULE, FWD_RULE, ether, frame_bytes
from tbcase import ip_layer, output_dir, write_pcap

# Source address, destination port and expected reason of each group
GROUPS = (
    ("10.22.9.1", 9000, DENY_RULE),   # slot 9 beats 3, 12 and rule 100
    ("10.22.9.1", 80, FWD_RULE),      # rule 100 beats slot 3
    ("10.99.0.1", 80, FWD_RULE),      # slot 3 alone
    ("10.22.5.1", 9050, DENY_RULE),   # slot 9 beats rule 5 at equal rank
    ("10.22.4.1", 9050, FWD_RULE),    # rule 4 beats slot 9
)
PER_GROUP = 3


def build():
    frames = []
    for copy in range(PER_GROUP):
        for index, (source, dport, expect) in enumerate(GROUPS):
            port = (copy + index) % 2
            frames.append(frame_bytes(
                ether(port) / ip_layer(source, "192.0.2.7", expect) /
                TCP(sport=41000 + copy, dport=dport, flags="A",
                    seq=1000 * copy, ack=1)))
        # Add a packet that no rule matches, for the default action
        frames.append(frame_bytes(
            ether(0) / ip_layer("10.99.0.1", "198.51.100.1", DEFAULT) /
            TCP(sport=41000 + copy, dport=80, flags="A")))
    return frames


if __name__ == "__main__":
    write_pcap(output_dir(), "review_dr2.pcap", build())
