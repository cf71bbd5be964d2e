#!/usr/bin/env python3
"""One UDP request whose entry the ageing test watches expire."""

from scapy.all import UDP, Raw

from tbcase import FWD_FLOW, ether, frame_bytes, ip_layer, output_dir
from tbcase import write_pcap

if __name__ == "__main__":
    frame = frame_bytes(ether(0) / ip_layer("10.5.0.1", "10.6.0.1", FWD_FLOW)
                        / UDP(sport=1000, dport=2000) / Raw(bytes(16)))
    write_pcap(output_dir(), "ageing.pcap", [frame])
