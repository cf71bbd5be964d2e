#!/usr/bin/env python3
"""Connections that a revalidating commit keeps, revokes or removes.

review_reval_a.pcap runs under review_reval_a.rules: a host-inserted
connection (client 10.78.0.1) and a connection opened by its SYN (client
10.78.0.2) under check and create rules, and one (client 10.77.0.1) that
the next policy denies. review_reval_b.rules is then committed with
revalidation. review_reval_server.pcap holds server segments of the denied
connection, sent before its client talks again, and review_reval_b.pcap
the segments that follow. review_reval_c.pcap opens two new connections
once the first policy is live again.
"""

from tbcase import NO_ENTRY, REVALIDATE, TcpConversation, output_dir
from tbcase import write_pcap


def build():
    host = TcpConversation("10.78.0.1", "192.0.2.78", 48100, 443, 0,
                           client_seq=0x61000000, server_seq=0x62000000)
    opened = TcpConversation("10.78.0.2", "192.0.2.78", 48101, 443, 0)
    denied = TcpConversation("10.77.0.1", "192.0.2.77", 48000, 80, 0)

    # Send both ways before the commit
    host.send(0, "PA", bytes(200))
    host.send(1, "PA", bytes(400))
    opened.handshake()
    opened.send(0, "PA", bytes(100))
    denied.handshake()
    denied.send(0, "PA", bytes(100))
    denied.send(1, "PA", bytes(500))
    before = host.frames + opened.frames + denied.frames

    # Send only the denied connection's server after the commit
    denied.frames = []
    for _ in range(4):
        denied.send(1, "PA", bytes(100))
    server = denied.frames

    # Then send every client
    host.frames = []
    opened.frames = []
    denied.frames = []
    host.send(0, "PA", bytes(200))
    host.send(1, "PA", bytes(300))
    opened.send(0, "PA", bytes(100), expect=REVALIDATE)
    opened.send(1, "A", expect=NO_ENTRY)
    denied.send(0, "A", expect=REVALIDATE)
    denied.send(1, "PA", bytes(100), expect=NO_ENTRY)
    after = host.frames + opened.frames + denied.frames

    # Open new clients under the first policy again
    late = [TcpConversation("10.77.0.5", "192.0.2.77", 48005, 80, 0),
            TcpConversation("10.78.0.3", "192.0.2.78", 48102, 443, 0)]
    for conv in late:
        conv.send(0, "S")
    return before, server, after, late[0].frames + late[1].frames


if __name__ == "__main__":
    folder = output_dir()
    before, server, after, late = build()
    write_pcap(folder, "review_reval_a.pcap", before)
    write_pcap(folder, "review_reval_server.pcap", server)
    write_pcap(folder, "review_reval_b.pcap", after)
    write_pcap(folder, "review_reval_c.pcap", late)
