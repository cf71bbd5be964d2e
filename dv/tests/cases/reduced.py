#!/usr/bin/env python3
"""Traffic for the reduced RFC tables."""

from scapy.all import ICMP, Raw

from tbcase import DEFAULT, DENY_RULE, FWD_RULE, FWD_STATELESS, ether
from tbcase import frame_bytes, ip_layer, output_dir, write_pcap

# Source, destination, echo identifier (None for protocol 0) and reason.
# Only ICMP echo replies and protocol 0 are sent, with identifiers below
# 16, because their phase-0 indices then fit tables of 16 entries.
PACKETS = [
    ("10.1.0.1", "10.2.0.1", 2, DENY_RULE),
    ("10.2.0.1", "10.1.0.1", 9, FWD_RULE),
    ("10.1.0.7", "10.2.0.3", None, FWD_STATELESS),
    ("10.9.0.5", "10.1.0.1", 9, DENY_RULE),
    ("10.1.0.1", "10.2.0.1", 14, DEFAULT),
    ("10.2.0.8", "10.1.0.2", 4, FWD_RULE),
    ("10.1.0.3", "10.9.0.5", 13, FWD_RULE),
    ("10.9.3.1", "10.2.0.1", 0, DENY_RULE),
    ("10.2.0.1", "10.1.0.4", 15, DEFAULT),
    ("10.1.0.9", "10.2.0.9", None, FWD_STATELESS),
]


def packet_frame(port, src, dst, ident, reason, size):
    """One frame entering the given port."""
    if ident is None:
        layer = ip_layer(src, dst, reason, proto=0) / Raw(bytes(26))
    else:
        layer = ip_layer(src, dst, reason) / ICMP(type=0, id=ident, seq=1)
    return frame_bytes(ether(port) / layer, size)


if __name__ == "__main__":
    frames = []
    for round_index, size in enumerate((64, 200, 90)):
        for index, (src, dst, ident, reason) in enumerate(PACKETS):
            port = (index + round_index) % 2
            frames.append(packet_frame(port, src, dst, ident, reason, size))
    write_pcap(output_dir(), "reduced.pcap", frames)
