#!/usr/bin/env python3
"""RST+ACK segments that the MAC flags as damaged, on live connections.

review_macerr_open.pcap opens two connections. review_macerr_rst.pcap holds
the first connection's in-window RST+ACK three times (the test sends them
damaged, the third one of two beats), a server segment and the RST+ACK
once more. review_macerr_after.pcap holds a server segment that must find
no entry, then a damaged RST+ACK of two beats on the second connection,
whose error comes one cycle too late to keep it from the flow table.
Expected reasons refer to review_macerr.rules.
"""

from tbcase import EXCEPTION, NO_ENTRY, TcpConversation, output_dir
from tbcase import write_pcap

TWO_BEATS = 100


def pad_last(conv, size):
    """Pad the latest frame with zeros after its IP packet."""
    conv.frames[-1] += bytes(size - len(conv.frames[-1]))


def build():
    first = TcpConversation("10.66.0.1", "192.0.2.66", 46000, 80, 0)
    second = TcpConversation("10.66.0.2", "192.0.2.66", 46001, 80, 0)
    for conv in (first, second):
        conv.handshake()
        conv.send(0, "PA", bytes(40))
        conv.send(1, "PA", bytes(40))
        conv.send(0, "A")
    opening = first.frames + second.frames

    first.frames = []
    first.send(0, "RA", expect=EXCEPTION)
    first.send(0, "RA", expect=EXCEPTION)
    first.send(0, "RA", expect=EXCEPTION)
    pad_last(first, TWO_BEATS)
    first.send(1, "PA", bytes(20))
    first.send(0, "RA")
    reset = first.frames

    first.frames = []
    second.frames = []
    first.send(1, "PA", bytes(20), expect=NO_ENTRY)
    second.send(0, "RA")
    pad_last(second, TWO_BEATS)
    second.send(1, "PA", bytes(20), expect=NO_ENTRY)
    return opening, reset, first.frames + second.frames


if __name__ == "__main__":
    folder = output_dir()
    opening, reset, after = build()
    write_pcap(folder, "review_macerr_open.pcap", opening)
    write_pcap(folder, "review_macerr_rst.pcap", reset)
    write_pcap(folder, "review_macerr_after.pcap", after)
