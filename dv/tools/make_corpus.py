#!/usr/bin/env python3
"""Build the malformed-header corpus for the MAC receive port with scapy."""

import argparse
import os
import struct
import sys

from scapy.all import ARP, ICMP, IP, TCP, UDP, Dot1Q, Ether, Raw
from scapy.layers.inet6 import (ICMPv6EchoRequest, IPv6, IPv6ExtHdrDestOpt,
                                IPv6ExtHdrFragment, IPv6ExtHdrHopByHop,
                                IPv6ExtHdrSegmentRouting)

SCRIPT = "dv/tools/make_corpus.py"
INITIATOR_MAC = "02:00:00:00:00:01"
BLOCK_MAC = "02:00:00:00:00:02"
INITIATOR_V4 = "192.0.2.2"
BLOCK_V4 = "192.0.2.1"
INITIATOR_V6 = "2001:db8::2"
BLOCK_V6 = "2001:db8::1"
VLAN_ID = 100
TS_OPTION = [("NOP", None), ("NOP", None), ("Timestamp", (0, 0))]

# what the block must do with each frame
EXPECTATIONS = {
    "drop": "dropped and counted under the given reason",
    "drop_silent": "dropped without any answer",
    "firmware": "copied to the firmware receive ring",
    "ack": "answered with an ACK and dropped",
    "challenge_ack": "answered with a challenge ACK (RFC 5961) and dropped",
    "accepted": "accepted by the connection; a pure ACK changes nothing visible",
    "reset": "takes the connection down with an event to firmware",
}


class Case:
    def __init__(self, name, expect, frame, reason="-", bind="none", seq="none", ack="none",
                 ts="none", note=""):
        if expect not in EXPECTATIONS:
            raise ValueError(expect)
        self.name = name
        self.expect = expect
        self.frame = bytes(frame)
        self.reason = reason
        self.bind = bind
        self.seq = seq
        self.ack = ack
        self.ts = ts
        self.note = note


def pad(frame):
    data = bytes(frame)
    return data + bytes(max(0, 60 - len(data)))


def v4(tcp, **ip_fields):
    return Ether(src=INITIATOR_MAC, dst=BLOCK_MAC) / IP(src=INITIATOR_V4, dst=BLOCK_V4,
                                                        **ip_fields) / tcp


def v6(*layers, tagged=True):
    frame = Ether(src=INITIATOR_MAC, dst=BLOCK_MAC)
    if tagged:
        frame = frame / Dot1Q(vlan=VLAN_ID)
    frame = frame / IPv6(src=INITIATOR_V6, dst=BLOCK_V6)
    for layer in layers:
        frame = frame / layer
    return frame


def tcp(flags="A", payload=b"", options=None, sport=40001, dport=3260, **fields):
    segment = TCP(sport=sport, dport=dport, flags=flags, seq=0, ack=0, window=512,
                  options=TS_OPTION if options is None else options, **fields)
    return segment / Raw(payload) if payload else segment


def tcp_offset(data):
    """Offset of the TCP header in a frame without IPv6 extension headers."""
    offset = 14
    ethertype = struct.unpack_from("!H", data, 12)[0]
    if ethertype == 0x8100:
        offset = 18
        ethertype = struct.unpack_from("!H", data, 16)[0]
    if ethertype == 0x0800:
        return offset + (data[offset] & 0x0F) * 4
    return offset + 40


def with_tcp_checksum_broken(frame):
    """The frame with its TCP checksum off by one."""
    data = bytearray(pad(frame))
    offset = tcp_offset(data)
    checksum = struct.unpack_from("!H", data, offset + 16)[0]
    struct.pack_into("!H", data, offset + 16, (checksum + 1) & 0xFFFF)
    return bytes(data)


def cases():
    result = []
    add = result.append

    # Truncated and runt frames
    full = pad(v4(tcp()))
    add(Case("runt_ethernet_header", "drop", full[:10], "DROP_RUNT",
             note="10 bytes, the Ethernet header cut short"))
    add(Case("runt_ip_header", "drop", full[:30], "DROP_RUNT",
             note="30 bytes, the IPv4 header cut short"))
    add(Case("runt_59_bytes", "drop", bytes(v4(tcp(options=[]), flags="DF"))[:54] + bytes(5),
             "DROP_RUNT", note="59 bytes, one short of the minimum"))
    add(Case("ipv4_header_past_frame", "drop",
             pad(Ether(src=INITIATOR_MAC, dst=BLOCK_MAC) /
                 IP(src=INITIATOR_V4, dst=BLOCK_V4, ihl=15, len=100, options=[], proto=6))[:60],
             "DROP_BAD_HEADER", note="IHL 15 and total length 100 in a 60-byte frame"))
    add(Case("tcp_header_past_ip_end", "drop",
             pad(bytes(Ether(src=INITIATOR_MAC, dst=BLOCK_MAC) /
                       IP(src=INITIATOR_V4, dst=BLOCK_V4, len=32, proto=6) /
                       Raw(bytes(tcp(options=[]))[:12]))),
             "DROP_BAD_HEADER", note="IPv4 length leaves 12 bytes for the TCP header"))
    ipv6_short = bytearray(pad(v6(tcp())))
    struct.pack_into("!H", ipv6_short, 18 + 4, 400)
    add(Case("ipv6_payload_past_frame", "drop", bytes(ipv6_short), "DROP_BAD_HEADER",
             note="IPv6 payload length 400 in a short frame"))
    add(Case("oversize_9023_bytes", "drop",
             bytes(v4(tcp(payload=bytes(9023 - 66)))), "DROP_OVERSIZE",
             note="9,023 bytes, one over the largest frame"))

    # Checksums
    add(Case("bad_ipv4_checksum", "drop", pad(v4(tcp(), chksum=0x1234)), "DROP_IP_CHECKSUM"))
    add(Case("bad_tcp_checksum_ipv4", "drop", with_tcp_checksum_broken(v4(tcp(payload=b"x" * 16))),
             "DROP_TCP_CHECKSUM"))
    add(Case("bad_tcp_checksum_ipv6", "drop", with_tcp_checksum_broken(v6(tcp(sport=40002))),
             "DROP_TCP_CHECKSUM"))

    # IP versions, lengths and fragments
    bad_version = bytearray(pad(v4(tcp())))
    bad_version[14] = 0x55
    add(Case("ipv4_version_5", "drop", bytes(bad_version), "DROP_BAD_HEADER",
             note="version field 5 under ethertype 0x0800"))
    add(Case("ipv4_ihl_4", "drop", pad(v4(tcp(), ihl=4)), "DROP_BAD_HEADER"))
    add(Case("ipv4_fragment_more_fragments", "drop", pad(v4(tcp(), flags="MF")), "DROP_FRAGMENT"))
    add(Case("ipv4_fragment_offset", "drop", pad(v4(Raw(b"y" * 24), frag=185, proto=6)),
             "DROP_FRAGMENT", note="a later fragment, offset 1480 bytes"))
    add(Case("ipv6_fragment_header", "drop",
             pad(v6(IPv6ExtHdrFragment(offset=0, m=1, id=7), tcp(sport=40002))), "DROP_FRAGMENT"))

    # TCP header and options
    add(Case("tcp_data_offset_4", "drop", pad(v4(tcp(options=[], dataofs=4))), "DROP_BAD_HEADER"))
    add(Case("tcp_data_offset_past_ip_end", "drop", pad(v4(tcp(options=[], dataofs=15))),
             "DROP_BAD_HEADER", note="data offset 15 with a 20-byte segment"))
    zero_length = bytearray(pad(v4(tcp(options=[("NOP", None), ("NOP", None), ("NOP", None),
                                                ("NOP", None)] + TS_OPTION))))
    zero_length[14 + 20 + 20] = 30
    zero_length[14 + 20 + 21] = 0
    add(Case("tcp_option_zero_length", "drop",
             fix_tcp_checksum(bytes(zero_length)), "DROP_BAD_HEADER",
             note="kind 30 with a length byte of 0, checksum valid"))
    past = bytearray(pad(v4(tcp(options=TS_OPTION))))
    past[14 + 20 + 20 + 3] = 40
    add(Case("tcp_option_length_past_header", "drop", fix_tcp_checksum(bytes(past)),
             "DROP_BAD_HEADER", note="timestamp option claiming 40 bytes in a 12-byte option space"))
    missing = bytearray(pad(v4(tcp(options=[("NOP", None), ("NOP", None), ("NOP", None),
                                            ("NOP", None)]))))
    missing[14 + 20 + 23] = 30
    add(Case("tcp_option_length_missing", "drop", fix_tcp_checksum(bytes(missing)),
             "DROP_BAD_HEADER", note="kind 30 in the last byte of the option space"))

    # Frames with no offloaded connection
    add(Case("arp_request", "firmware",
             pad(Ether(src=INITIATOR_MAC, dst="ff:ff:ff:ff:ff:ff") /
                 ARP(op=1, hwsrc=INITIATOR_MAC, psrc=INITIATOR_V4, pdst=BLOCK_V4))))
    add(Case("icmp_echo_request", "firmware",
             pad(Ether(src=INITIATOR_MAC, dst=BLOCK_MAC) / IP(src=INITIATOR_V4, dst=BLOCK_V4) /
                 ICMP(id=1, seq=1) / Raw(b"ping"))))
    add(Case("icmpv6_echo_request", "firmware",
             pad(v6(ICMPv6EchoRequest(id=1, seq=1, data=b"ping")))))
    add(Case("udp_datagram", "firmware",
             pad(Ether(src=INITIATOR_MAC, dst=BLOCK_MAC) / IP(src=INITIATOR_V4, dst=BLOCK_V4) /
                 UDP(sport=5000, dport=3260) / Raw(b"udp"))))
    add(Case("tcp_unknown_port", "firmware", pad(v4(tcp(dport=3261))),
             note="a port no connection uses"))
    add(Case("syn_new_connection", "firmware",
             pad(v4(tcp(flags="S", sport=40100, options=[("MSS", 1460)] + TS_OPTION))),
             note="an unknown 4-tuple asking to connect"))
    add(Case("ipv6_routing_segments_left", "firmware",
             pad(v6(IPv6ExtHdrSegmentRouting(segleft=1, lastentry=0, addresses=["2001:db8::9"]),
                    tcp(sport=40002))),
             note="the block is not the final destination (RFC 8200, section 4.4)"))
    add(Case("vlan_tag_on_untagged_connection", "firmware",
             pad(Ether(src=INITIATOR_MAC, dst=BLOCK_MAC) / Dot1Q(vlan=5) /
                 IP(src=INITIATOR_V4, dst=BLOCK_V4) / tcp()),
             bind="v4", seq="exact", ack="current", ts="current",
             note="the IPv4 connection's 4-tuple with a tag it does not use"))

    # Accepted headers on a live connection
    add(Case("ack_ipv4", "accepted", pad(v4(tcp())), bind="v4", seq="exact", ack="current",
             ts="current", note="control case"))
    add(Case("ack_ipv4_options", "accepted",
             pad(v4(tcp(), options=[b"\x94\x04\x00\x00", b"\x01\x01\x01\x00"])), bind="v4",
             seq="exact", ack="current", ts="current", note="router alert and NOPs, IHL 7"))
    add(Case("ack_tcp_unknown_option", "accepted",
             pad(v4(tcp(options=[(253, b"\x12\x34\x56\x78")] + TS_OPTION))), bind="v4",
             seq="exact", ack="current", ts="current", note="experimental kind 253, skipped"))
    add(Case("ack_tcp_options_40_bytes_nop_tail", "accepted",
             pad(v4(tcp(options=TS_OPTION + [("NOP", None)] * 28))), bind="v4", seq="exact",
             ack="current", ts="current", note="timestamp then NOPs up to the last option byte"))
    add(Case("ack_tcp_options_40_bytes_timestamp_first", "accepted",
             pad(v4(tcp(options=[("Timestamp", (0, 0))] + [("NOP", None)] * 30))), bind="v4",
             seq="exact", ack="current", ts="current",
             note="timestamp in the first option byte, then NOPs up to the last"))
    add(Case("ack_tcp_options_40_bytes_timestamp_tail", "accepted",
             pad(v4(tcp(options=[("NOP", None)] * 28 + TS_OPTION))), bind="v4", seq="exact",
             ack="current", ts="current", note="timestamp ending on the last option byte"))
    add(Case("ack_vlan_ipv6", "accepted", pad(v6(tcp(sport=40002))), bind="v6", seq="exact",
             ack="current", ts="current", note="control case for the tagged IPv6 connection"))
    add(Case("ack_ipv6_hop_by_hop", "accepted",
             pad(v6(IPv6ExtHdrHopByHop(), tcp(sport=40002))), bind="v6", seq="exact",
             ack="current", ts="current"))
    add(Case("ack_ipv6_routing_segments_left_0", "accepted",
             pad(v6(IPv6ExtHdrSegmentRouting(segleft=0, lastentry=0, addresses=["2001:db8::9"]),
                    tcp(sport=40002))), bind="v6", seq="exact", ack="current", ts="current"))
    add(Case("ack_ipv6_destination_options", "accepted",
             pad(v6(IPv6ExtHdrDestOpt(), tcp(sport=40002))), bind="v6", seq="exact",
             ack="current", ts="current"))
    add(Case("ack_ipv6_three_extension_headers", "accepted",
             pad(v6(IPv6ExtHdrHopByHop(), IPv6ExtHdrDestOpt(),
                    IPv6ExtHdrSegmentRouting(segleft=0, lastentry=0, addresses=["2001:db8::1"]),
                    tcp(sport=40002))),
             bind="v6", seq="exact", ack="current", ts="current"))

    # Sequence checks (RFC 5961 and RFC 7323)
    add(Case("data_outside_window", "ack", pad(v4(tcp(flags="PA", payload=b"z" * 100))),
             "DROP_OUT_OF_WINDOW", bind="v4", seq="ahead", ack="current", ts="current"))
    add(Case("ack_above_snd_max", "ack", pad(v4(tcp())), "DROP_OUT_OF_WINDOW", bind="v4",
             seq="exact", ack="ahead", ts="current"))
    add(Case("ack_without_timestamp", "drop_silent", pad(v4(tcp(options=[]))), "DROP_PAWS",
             bind="v4", seq="exact", ack="current", note="timestamps were agreed"))
    add(Case("paws_old_timestamp", "ack", pad(v4(tcp())), "DROP_PAWS", bind="v4", seq="exact",
             ack="current", ts="old"))
    add(Case("rst_outside_window", "drop_silent", pad(v4(tcp(flags="R", options=[]))),
             "DROP_OUT_OF_WINDOW", bind="v4", seq="behind"))
    add(Case("rst_inside_window", "challenge_ack", pad(v4(tcp(flags="R", options=[]))),
             bind="v4", seq="inside"))
    add(Case("syn_inside_window", "challenge_ack", pad(v4(tcp(flags="S"))), bind="v4",
             seq="inside", ts="current"))
    add(Case("syn_outside_window", "challenge_ack", pad(v4(tcp(flags="S"))), bind="v4",
             seq="behind", ts="current", note="not acceptable, so answered with an ACK"))
    add(Case("rst_exact", "reset", pad(v4(tcp(flags="R", options=[]))), bind="v4", seq="exact",
             note="apply last: the connection goes down"))
    return result


def fix_tcp_checksum(data):
    """Recompute the TCP checksum of an untagged IPv4 frame after a raw edit."""
    data = bytearray(data)
    ihl = (data[14] & 0x0F) * 4
    total = struct.unpack_from("!H", data, 16)[0]
    start = 14 + ihl
    segment = data[start:14 + total]
    segment[16:18] = b"\x00\x00"
    pseudo = bytes(data[26:34]) + struct.pack("!BBH", 0, 6, len(segment))
    words = pseudo + bytes(segment) + (b"\x00" if len(segment) % 2 else b"")
    total_sum = sum(struct.unpack("!%dH" % (len(words) // 2), words))
    while total_sum >> 16:
        total_sum = (total_sum & 0xFFFF) + (total_sum >> 16)
    struct.pack_into("!H", data, start + 16, ~total_sum & 0xFFFF)
    return bytes(data)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    dv_root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    parser.add_argument("--out", default=os.path.join(dv_root, "tests", "cases", "corpus",
                                                      "corpus.txt"))
    args = parser.parse_args()

    corpus = cases()
    names = [case.name for case in corpus]
    if len(set(names)) != len(names):
        sys.exit("make_corpus: duplicate case names")
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"# Generated by {SCRIPT} with scapy; do not edit, run the script again.\n")
        out.write("# case NAME EXPECT REASON BIND SEQ ACK TS, then note and frame lines.\n")
        for key, meaning in EXPECTATIONS.items():
            out.write(f"# expect {key}: {meaning}\n")
        out.write("# bind v4 or v6 takes addresses, ports, sequence numbers and timestamps from a live\n")
        out.write("# connection: seq exact (its snd_nxt), inside (in the window), behind or ahead\n")
        out.write("# (far outside it); ack current (its rcv_nxt) or ahead; ts current or old.\n")
        for case in corpus:
            out.write(f"case {case.name} {case.expect} {case.reason} {case.bind} {case.seq} "
                      f"{case.ack} {case.ts}\n")
            if case.note:
                out.write(f"note {case.note}\n")
            out.write(f"frame {case.frame.hex()}\n")
    print(f"make_corpus: {len(corpus)} cases written to {args.out}")


if __name__ == "__main__":
    main()
