#!/usr/bin/env python3
import sys

from scapy.layers.inet import IP, UDP, TCP, ICMP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Dot1AD, Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import wrpcap


def stream_mac(number):
    return "02:00:00:00:%02x:%02x" % (number >> 8, number & 0xFF)


def payload(index, size):
    return Raw(bytes((index * 7 + k) & 0xFF for k in range(size)))


def frames():
    source = "02:00:00:00:20:01"
    out = []
    for index in range(4):
        out.append(Ether(dst=stream_mac(1), src=source) / IP(dst="10.0.0.1") / UDP(sport=9000 + index, dport=9000) / payload(index, 40 + 97 * index))
        out.append(Ether(dst=stream_mac(2), src=source) / ARP(op=1, pdst="10.0.0.%d" % index))
        out.append(Ether(dst=stream_mac(3), src=source) / Dot1Q(vlan=100, prio=index) / IP(dst="10.0.1.1") / TCP(sport=80, dport=2000 + index) / payload(index, 200))
        out.append(Ether(dst=stream_mac(4), src=source) / Dot1AD(vlan=200) / Dot1Q(vlan=7) / IPv6(dst="fd00::1") / UDP(sport=9001, dport=9001) / payload(index, 300))
        out.append(Ether(dst=stream_mac(5), src=source) / Dot1Q(vlan=0, prio=6) / IP(dst="10.0.2.1") / ICMP() / payload(index, 64))
        out.append(Ether(dst=stream_mac(6), src=source) / IPv6(dst="fd00::6") / UDP(sport=9002, dport=9002) / payload(index, 20))
        out.append(Ether(dst=stream_mac(10), src=source) / IP(dst="10.0.3.1") / UDP(sport=9003, dport=9003) / payload(index, 100))
    # pad to the 60-byte minimum that a sender adds before the FCS
    return [f if len(f) >= 60 else Ether(bytes(f) + bytes(60 - len(f))) for f in out]


if __name__ == "__main__":
    wrpcap(sys.argv[1], frames())
