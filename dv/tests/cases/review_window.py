#!/usr/bin/env python3
"""Data on a host-inserted connection that negotiated window scale 7.

The host inserts the entry, so no handshake is sent. Every window field is
512, which means 65,536 bytes at scale 7, and both directions send well
beyond 512 bytes ahead of the last acknowledgment. The client's sequence
numbers wrap through zero and the server's cross 2^31. Expected reasons
refer to review_window.rules.
"""

from tbcase import OUT_OF_STATE, TcpConversation, output_dir, write_pcap

WINDOW = 512
SEGMENT = 1000
BURST = 12


def build():
    conv = TcpConversation("10.33.0.1", "192.0.2.33", 45000, 443, 0,
                           client_seq=0xFFFFD000, server_seq=0x7FFFE000)

    # Fill each side's record with its first segment
    conv.send(0, "PA", bytes(SEGMENT), window=WINDOW)
    conv.send(1, "A", window=WINDOW)

    # Run the client 12,000 bytes ahead of the server's acknowledgment,
    # then send one segment near the far edge of the scaled window
    acked = conv.next_seq[0]
    for _ in range(BURST):
        conv.send(0, "PA", bytes(SEGMENT), window=WINDOW)
    conv.send(0, "PA", bytes(100), window=WINDOW,
              seq=(acked + 60000) % (1 << 32))
    conv.send(1, "A", window=WINDOW)

    # Do the same from the server
    for _ in range(BURST):
        conv.send(1, "PA", bytes(SEGMENT), window=WINDOW)
    conv.send(0, "A", window=WINDOW)

    # Send one segment far outside any window, then carry on
    far = (conv.next_seq[0] + 0x20000000) % (1 << 32)
    conv.send(0, "PA", bytes(100), window=WINDOW, seq=far,
              expect=OUT_OF_STATE)
    conv.send(0, "PA", bytes(SEGMENT), window=WINDOW)
    conv.send(1, "A", window=WINDOW)
    return conv.frames


if __name__ == "__main__":
    write_pcap(output_dir(), "review_window.pcap", build())
