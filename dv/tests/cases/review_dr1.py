#!/usr/bin/env python3
"""Connections opened under a create rule and answered under an allow rule.

The first file holds each SYN and its SYN+ACK, the second the client's ACK
and data in both directions. Each IPv4 answer takes the slot after the
segment it answers. Expected reasons refer to review_dr1.rules.
"""

from tbcase import FWD_FLOW, FWD_RULE, TcpConversation, output_dir, write_pcap


def build():
    opening = []
    data = []

    # Open over IPv4 with the SYN+ACK in the slot after the SYN
    conv = TcpConversation("10.11.0.1", "192.0.2.11", 40001, 80, 0)
    conv.send(0, "S")
    conv.send(1, "SA", expect=FWD_RULE, adjacent=True)
    opening += conv.frames
    conv.frames = []
    conv.send(0, "A")
    conv.send(0, "PA", bytes(200))
    conv.send(1, "PA", bytes(600), expect=FWD_RULE, adjacent=True)
    conv.send(0, "A")
    data += conv.frames

    # Open over IPv6 with window scaling and a later SYN+ACK
    conv = TcpConversation("2001:db8:11::1", "2001:db8:110::1", 40002, 443,
                           0)
    conv.send(0, "S", options=[("WScale", 5)])
    conv.send(1, "SA", options=[("WScale", 5)], expect=FWD_RULE)
    opening += conv.frames
    conv.frames = []
    conv.send(0, "A")
    conv.send(0, "PA", bytes(300))
    conv.send(1, "PA", bytes(1200), expect=FWD_RULE)
    conv.send(1, "PA", bytes(100), expect=FWD_RULE)
    conv.send(0, "A")
    data += conv.frames
    return opening, data


if __name__ == "__main__":
    folder = output_dir()
    opening, data = build()
    write_pcap(folder, "review_dr1_open.pcap", opening)
    write_pcap(folder, "review_dr1_data.pcap", data)
