#!/usr/bin/env python3
"""Writes the scapy frame sets of the top-level tests (ptp.pcap, link_local.pcap, vlan.pcap) beside this script."""

import os
import struct

from scapy.all import Dot1AD, Dot1Q, Ether, IP, IPv6, LLC, Raw, STP, UDP, wrpcap

HERE = os.path.dirname(os.path.abspath(__file__))
STATION = "02:00:00:00:40:{:02x}"
PTP_MULTICAST = "01:1b:19:00:00:00"
PTP_PEER_MULTICAST = "01:80:c2:00:00:0e"
LLDP_MULTICAST = "01:80:c2:00:00:0e"
STP_MULTICAST = "01:80:c2:00:00:00"
ETHERTYPE_PTP = 0x88F7
ETHERTYPE_LLDP = 0x88CC
ETHERTYPE_ECPRI = 0xAEFE


def ptp_message(message_type, sequence, clock_identity=0x0200000000000040):
    # common header and a ten-byte timestamp body: Sync, Delay_Req and Follow_Up are 44 bytes
    length = 44
    header = struct.pack(
        ">BBHBBHqIQHHBb",
        message_type & 0x0F,
        2,
        length,
        0,
        0,
        0x0200 if message_type == 0 else 0,
        0,
        0,
        clock_identity,
        1,
        sequence,
        {0: 0, 1: 1, 8: 2}.get(message_type, 5),
        0 if message_type != 1 else 0x7F,
    )
    body = struct.pack(">HIL", 0, 1700000000, 123456789)
    return header + body


def peer_delay_request(sequence):
    # Pdelay_Req is 54 bytes: timestamp and ten reserved bytes
    header = struct.pack(">BBHBBHqIQHHBb", 2, 2, 54, 0, 0, 0, 0, 0, 0x0200000000000041, 1, sequence, 5, 0x7F)
    return header + bytes(20)


def lldp_payload():
    chassis = struct.pack(">H", (1 << 9) | 7) + bytes([4]) + bytes.fromhex("020000004003")
    port = struct.pack(">H", (2 << 9) | 2) + bytes([7]) + b"3"
    ttl = struct.pack(">H", (3 << 9) | 2) + struct.pack(">H", 120)
    end = struct.pack(">H", 0)
    return chassis + port + ttl + end


def ecpri_payload(size, message_type=3):
    # revision 1, no concatenation, generic data transfer: pc_id and seq_id, then data
    body = struct.pack(">II", 0x00000001, 0x00000000) + bytes((i * 7) & 0xFF for i in range(size - 8))
    return struct.pack(">BBH", 0x10, message_type, len(body)) + body


def ptp_frames():
    return [
        Ether(dst=PTP_MULTICAST, src=STATION.format(1), type=ETHERTYPE_PTP) / Raw(ptp_message(0, 1)),
        Ether(dst="01:00:5e:00:01:81", src=STATION.format(2))
        / IP(src="10.0.0.2", dst="224.0.1.129", ttl=1)
        / UDP(sport=319, dport=319)
        / Raw(ptp_message(1, 2)),
        Ether(dst="33:33:00:00:01:81", src=STATION.format(3))
        / IPv6(src="fe80::3", dst="ff0e::181", hlim=1)
        / UDP(sport=320, dport=320)
        / Raw(ptp_message(8, 3)),
        Ether(dst=PTP_PEER_MULTICAST, src=STATION.format(4), type=ETHERTYPE_PTP) / Raw(peer_delay_request(4)),
        Ether(dst=PTP_MULTICAST, src=STATION.format(5)) / Dot1Q(vlan=1, prio=7, type=ETHERTYPE_PTP) / Raw(ptp_message(0, 5)),
    ]


def link_local_frames():
    return [
        Ether(dst=STP_MULTICAST, src=STATION.format(6)) / LLC() / STP(rootid=32768, bridgeid=32768),
        Ether(dst=LLDP_MULTICAST, src=STATION.format(7), type=ETHERTYPE_LLDP) / Raw(lldp_payload()),
    ]


def vlan_frames():
    return [
        Ether(dst="ff:ff:ff:ff:ff:ff", src=STATION.format(8))
        / Dot1AD(vlan=100, prio=2)
        / Dot1Q(vlan=30, prio=4)
        / IP(src="10.0.1.8", dst="10.0.1.255")
        / UDP(sport=50000, dport=50001)
        / Raw(bytes(range(40))),
        Ether(dst="ff:ff:ff:ff:ff:ff", src=STATION.format(9))
        / Dot1Q(vlan=0, prio=6)
        / IP(src="10.0.1.9", dst="10.0.1.255")
        / UDP(sport=50000, dport=50001)
        / Raw(bytes(18)),
        Ether(dst="ff:ff:ff:ff:ff:ff", src=STATION.format(10), type=ETHERTYPE_ECPRI) / Raw(ecpri_payload(64)),
        Ether(dst="ff:ff:ff:ff:ff:ff", src=STATION.format(11))
        / Dot1Q(vlan=10, prio=7, id=1, type=ETHERTYPE_ECPRI)
        / Raw(ecpri_payload(200)),
    ]


def pad(frames):
    # bring every frame to the 60-byte minimum without FCS
    return [Ether(bytes(f) + bytes(max(0, 60 - len(bytes(f))))) for f in frames]


def main():
    wrpcap(os.path.join(HERE, "ptp.pcap"), pad(ptp_frames()))
    wrpcap(os.path.join(HERE, "link_local.pcap"), pad(link_local_frames()))
    wrpcap(os.path.join(HERE, "vlan.pcap"), pad(vlan_frames()))


if __name__ == "__main__":
    main()
