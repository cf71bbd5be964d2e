#!/usr/bin/env python3
"""One UDP request whose entry is left to expire with a 1 ms timeout."""

from scapy.all import UDP, Raw

from tbcase import FWD_FLOW, ether, frame_bytes, ip_layer, output_dir
from tbcase import write_pcap

if __name__ == "__main__":
    frame = frame_bytes(ether(0) / ip_layer("10.56.0.1", "192.0.2.56",
                                            FWD_FLOW) /
                        UDP(sport=6000, dport=7000) / Raw(bytes(18)))
    write_pcap(output_dir(), "review_idle.pcap", [frame])
