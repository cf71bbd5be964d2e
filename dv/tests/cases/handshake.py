#!/usr/bin/env python3
"""TCP handshakes, closes and resets across the two ports.

Expected reasons refer to the rules in handshake.rules.
"""

from tbcase import (
    NO_ENTRY,
    OUT_OF_STATE,
    TcpConversation,
    output_dir,
    write_pcap,
)


def build():
    frames = []

    # SYN+ACK in the slot after the SYN, close started by the client, then
    # a repeated FIN and ACK while closed
    conv = TcpConversation("10.2.0.1", "192.0.2.1", 33000, 80, 0)
    conv.handshake(scale=4, adjacent=True)
    conv.send(0, "PA", bytes(100))
    conv.send(1, "PA", bytes(1400))
    conv.send(0, "A")
    conv.send(0, "FA")
    conv.send(1, "A")
    conv.send(1, "FA")
    fin_seq = conv.next_seq[1] - 1
    conv.send(0, "A")
    conv.send(1, "FA", seq=fin_seq)
    conv.send(0, "A")
    frames += conv.frames

    # IPv6, close started by the server
    conv = TcpConversation("2001:db8:2::1", "2001:db8:200::1", 33001, 443, 0)
    conv.handshake(adjacent=True)
    conv.send(0, "PA", bytes(500))
    conv.send(1, "PA", bytes(700))
    conv.send(1, "FA")
    conv.send(0, "A")
    conv.send(0, "FA")
    conv.send(1, "A")
    frames += conv.frames

    # Simultaneous close: each FIN leaves before the other is seen
    conv = TcpConversation("10.2.0.2", "192.0.2.2", 33002, 80, 0)
    conv.handshake(scale=0)
    conv.send(0, "PA", bytes(10))
    client_fin = conv.next_seq[0]
    conv.send(0, "FA")
    conv.send(1, "FA", ack=client_fin, adjacent=True)
    conv.send(0, "A")
    conv.send(1, "A")
    frames += conv.frames

    # Reset from the client, then the server talks to a removed entry
    conv = TcpConversation("10.2.0.3", "192.0.2.3", 33003, 80, 0)
    conv.handshake()
    conv.send(0, "PA", bytes(30))
    conv.send(0, "R")
    conv.send(1, "PA", bytes(30), expect=NO_ENTRY)
    frames += conv.frames

    # Out-of-window data and reset are refused, the flow lives on
    conv = TcpConversation("10.2.0.4", "192.0.2.4", 33004, 80, 0)
    conv.handshake()
    far = (conv.next_seq[0] + 10000000) % (1 << 32)
    conv.send(0, "PA", bytes(20), seq=far, expect=OUT_OF_STATE)
    conv.send(0, "R", seq=far, expect=OUT_OF_STATE)
    conv.send(0, "PA", bytes(20))
    conv.send(1, "A")
    frames += conv.frames

    # Sequence numbers that wrap inside the window
    conv = TcpConversation("10.2.0.5", "192.0.2.5", 33005, 80, 0,
                           client_seq=0xFFFFFF00, server_seq=0xFFFFFFF0)
    conv.handshake(scale=1, adjacent=True)
    conv.send(0, "PA", bytes(400))
    conv.send(1, "PA", bytes(60))
    conv.send(0, "PA", bytes(400))
    conv.send(1, "A")
    conv.send(0, "FA")
    conv.send(1, "FA")
    conv.send(0, "A")
    frames += conv.frames

    # Retransmitted SYN and SYN+ACK, IPv6
    conv = TcpConversation("2001:db8:2::6", "2001:db8:200::6", 33006, 443, 0)
    conv.send(0, "S")
    isn = conv.next_seq[0] - 1
    conv.send(0, "S", seq=isn)
    conv.send(1, "SA")
    conv.send(1, "SA", seq=conv.next_seq[1] - 1)
    conv.send(0, "A")
    conv.send(0, "PA", bytes(64))
    frames += conv.frames

    # Out-of-state segments: data before the SYN+ACK, a SYN+ACK with a
    # wrong acknowledgment, and a SYN on an established flow
    conv = TcpConversation("10.2.0.7", "192.0.2.7", 33007, 80, 0)
    conv.send(0, "S")
    conv.send(1, "PA", bytes(10), seq=conv.next_seq[1] + 1,
              expect=OUT_OF_STATE)
    conv.send(1, "SA", ack=12345, seq=conv.next_seq[1], expect=OUT_OF_STATE)
    conv.send(1, "SA")
    conv.send(0, "A")
    conv.send(0, "S", seq=conv.next_seq[0], expect=OUT_OF_STATE)
    conv.send(0, "PA", bytes(10))
    frames += conv.frames
    return frames


if __name__ == "__main__":
    write_pcap(output_dir(), "handshake.pcap", build())
