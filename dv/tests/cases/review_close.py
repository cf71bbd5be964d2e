#!/usr/bin/env python3
"""Closes in every order, a reset, and a reconnect from the same port.

Four files are sent one after another, with flow queries in between:
review_close_a.pcap closes or resets four connections, review_close_b.pcap
sends late segments to them, review_close_c.pcap reopens the first one from
the same client port and review_close_d.pcap completes that handshake.
Expected reasons refer to review_close.rules.
"""

from tbcase import NO_ENTRY, OUT_OF_STATE, TcpConversation, output_dir
from tbcase import write_pcap

SERVER = "192.0.2.91"


def build():
    files = {"a": [], "b": [], "c": [], "d": []}

    # Close both sides at once, the FINs and the final ACKs each in
    # adjacent slots
    crossing = TcpConversation("10.91.0.1", SERVER, 47000, 80, 0,
                               client_seq=0x10000000, server_seq=0x20000000)
    crossing.handshake(scale=3)
    crossing.send(0, "PA", bytes(100))
    crossing.send(1, "PA", bytes(300))
    client_fin = crossing.next_seq[0]
    server_fin = crossing.next_seq[1]
    crossing.send(0, "FA")
    crossing.send(1, "FA", ack=client_fin, adjacent=True)
    crossing.send(0, "A")
    crossing.send(1, "A", adjacent=True)
    files["a"] += crossing.frames

    # Close from the client first
    client_first = TcpConversation("10.91.0.2", SERVER, 47001, 80, 0)
    client_first.handshake()
    client_first.send(0, "PA", bytes(50))
    client_first.send(0, "FA")
    client_first.send(1, "A")
    client_first.send(1, "FA")
    client_first.send(0, "A")
    files["a"] += client_first.frames

    # Close from the server first
    server_first = TcpConversation("10.91.0.3", SERVER, 47002, 80, 0)
    server_first.handshake()
    server_first.send(1, "PA", bytes(70))
    server_first.send(1, "FA")
    server_first.send(0, "A")
    server_first.send(0, "FA")
    server_first.send(1, "A")
    files["a"] += server_first.frames

    # Reset from the client in window
    reset = TcpConversation("10.91.0.4", SERVER, 47003, 80, 0)
    reset.handshake()
    reset.send(1, "PA", bytes(30))
    reset.send(0, "R")
    files["a"] += reset.frames

    # Send late segments. A retransmitted FIN and the final ACK pass on
    # the closed entry, a lone SYN from the server side is refused, and
    # the reset connection has no entry left.
    for conv in (crossing, client_first, reset):
        conv.frames = []
    crossing.send(1, "FA", seq=server_fin, ack=client_fin)
    crossing.send(0, "A")
    client_first.send(1, "S", seq=0x55555555, expect=OUT_OF_STATE)
    reset.send(1, "PA", bytes(30), expect=NO_ENTRY)
    files["b"] += crossing.frames + client_first.frames + reset.frames

    # Reconnect the crossing client at once from the same port
    again = TcpConversation("10.91.0.1", SERVER, 47000, 80, 0,
                            client_seq=0x30000000, server_seq=0x40000000)
    again.send(0, "S")
    files["c"] += again.frames
    again.frames = []
    again.send(1, "SA")
    again.send(0, "A")
    again.send(0, "PA", bytes(60))
    again.send(1, "PA", bytes(60))
    files["d"] += again.frames
    return files


if __name__ == "__main__":
    folder = output_dir()
    for name, frames in build().items():
        write_pcap(folder, "review_close_%s.pcap" % name, frames)
