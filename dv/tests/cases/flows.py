#!/usr/bin/env python3
"""IPv4 and IPv6 conversations on both ports, for the rule-set test.

Expected reasons refer to the rules in flows.rules.
"""

from scapy.all import (
    ARP,
    GRE,
    ICMP,
    IP,
    TCP,
    UDP,
    Dot1AD,
    Dot1Q,
    ICMPv6EchoReply,
    ICMPv6EchoRequest,
    IPOption_RR,
    IPv6,
    IPv6ExtHdrDestOpt,
    IPv6ExtHdrHopByHop,
    Raw,
)

from tbcase import (
    DENY_RULE,
    EXCEPTION,
    FWD_FLOW,
    FWD_RULE,
    FWD_STATELESS,
    NO_ENTRY,
    TcpConversation,
    ether,
    frame_bytes,
    ip_layer,
    output_dir,
    write_pcap,
)


def udp(port, src, dst, sport, dport, size, expect, vlan=None):
    head = ether(port)
    if vlan is not None:
        head = head / Dot1Q(vlan=vlan)
    payload = bytes(i % 251 for i in range(size))
    return frame_bytes(head / ip_layer(src, dst, expect) /
                       UDP(sport=sport, dport=dport) / Raw(payload))


def build():
    frames = []

    # IPv4 web connection from port 0, closed by the client
    web = TcpConversation("10.1.0.5", "192.0.2.10", 40000, 80, 0)
    web.handshake(scale=7)
    web.send(0, "PA", b"GET / HTTP/1.1\r\n\r\n")
    web.send(1, "PA", bytes(300))
    web.send(0, "A")
    web.send(0, "FA")
    web.send(1, "A")
    web.send(1, "FA")
    web.send(0, "A")
    frames += web.frames

    # IPv4 DNS exchange from port 0
    frames.append(udp(0, "10.1.0.6", "192.0.2.53", 5353, 53, 40, FWD_FLOW))
    frames.append(udp(1, "192.0.2.53", "10.1.0.6", 53, 5353, 120, FWD_FLOW))
    frames.append(udp(0, "10.1.0.6", "192.0.2.53", 5353, 53, 40, FWD_FLOW))

    # IPv4 ping from port 0
    frames.append(frame_bytes(
        ether(0) / ip_layer("10.1.0.7", "192.0.2.1", FWD_FLOW) /
        ICMP(type=8, id=77, seq=1) / Raw(bytes(32))))
    frames.append(frame_bytes(
        ether(1) / ip_layer("192.0.2.1", "10.1.0.7", FWD_FLOW) /
        ICMP(type=0, id=77, seq=1) / Raw(bytes(32))))

    # IPv6 TLS connection from port 0, reset by the server
    tls = TcpConversation("2001:db8:1::5", "2001:db8:100::10", 41000, 443, 0)
    tls.handshake()
    tls.send(0, "PA", bytes(200))
    tls.send(1, "PA", bytes(900))
    tls.send(1, "R")
    tls.send(0, "PA", bytes(20), expect=NO_ENTRY)
    frames += tls.frames

    # IPv6 UDP from port 0 through extension headers
    frames.append(frame_bytes(
        ether(0) / ip_layer("2001:db8:1::6", "2001:db8:100::20", FWD_FLOW) /
        IPv6ExtHdrHopByHop() / IPv6ExtHdrDestOpt() /
        UDP(sport=6000, dport=5001) / Raw(bytes(64))))
    frames.append(udp(1, "2001:db8:100::20", "2001:db8:1::6", 5001, 6000, 64,
                      FWD_FLOW))

    # ICMPv6 echo from port 0
    frames.append(frame_bytes(
        ether(0) / ip_layer("2001:db8:1::7", "2001:db8:100::1", FWD_FLOW) /
        ICMPv6EchoRequest(id=9, seq=1)))
    frames.append(frame_bytes(
        ether(1) / ip_layer("2001:db8:100::1", "2001:db8:1::7", FWD_FLOW) /
        ICMPv6EchoReply(id=9, seq=1)))

    # IPv4 SSH opened from port 1 on a VLAN, closed by the server
    ssh = TcpConversation("192.0.2.20", "10.1.0.9", 50000, 22, 1, vlan=12)
    ssh.handshake(scale=2)
    ssh.send(0, "PA", bytes(48))
    ssh.send(1, "PA", bytes(48))
    ssh.send(1, "FA")
    ssh.send(0, "A")
    ssh.send(0, "FA")
    ssh.send(1, "A")
    frames += ssh.frames

    # UDP from port 1 with no create rule, then its answer
    frames.append(udp(1, "192.0.2.30", "10.1.0.10", 7000, 7001, 10, NO_ENTRY))
    frames.append(udp(0, "10.1.0.10", "192.0.2.30", 7001, 7000, 10, NO_ENTRY))

    # Telnet denied, UDP allowed without state, single and double tags
    frames.append(frame_bytes(
        ether(0) / ip_layer("10.1.0.11", "192.0.2.10", DENY_RULE) /
        TCP(dport=23, flags="S")))
    frames.append(udp(0, "10.1.0.12", "198.51.100.5", 1234, 8080, 100,
                      FWD_RULE, vlan=5))
    frames.append(frame_bytes(
        ether(0) / Dot1AD(vlan=100) / Dot1Q(vlan=200) /
        ip_layer("10.1.0.12", "198.51.100.5", FWD_RULE) /
        UDP(sport=1234, dport=8081) / Raw(bytes(30))))

    # Stateless protocols: GRE, ICMP unreachable, a non-first fragment,
    # and a header with options
    frames.append(frame_bytes(
        ether(0) / ip_layer("10.1.0.13", "192.0.2.99", FWD_STATELESS) /
        GRE() / Raw(bytes(40))))
    frames.append(frame_bytes(
        ether(1) / ip_layer("192.0.2.99", "10.1.0.13", FWD_STATELESS) /
        ICMP(type=3, code=1) / Raw(bytes(28))))
    frames.append(frame_bytes(
        ether(0) / ip_layer("10.1.0.14", "192.0.2.10", FWD_STATELESS,
                            proto=17, frag=100) / Raw(bytes(80))))
    frames.append(frame_bytes(
        ether(0) / ip_layer("10.1.0.15", "192.0.2.53", FWD_FLOW,
                            options=[IPOption_RR(routers=["0.0.0.0"])]) /
        UDP(sport=5454, dport=53) / Raw(bytes(20))))

    # Not IP at all
    frames.append(frame_bytes(ether(0) / ARP(psrc="10.1.0.1",
                                             pdst="10.1.0.2")))
    return frames


if __name__ == "__main__":
    write_pcap(output_dir(), "flows.pcap", build())
