#!/usr/bin/env python3
# ============================================================================
# gen_cls_frames.py
# Header variety frames for the classifier tests
# ============================================================================

"""Write the classifier's frame library: one frame a line, as its name, its
length and its 64-byte beats in hex with byte 0 in the least significant
position."""

import argparse
import random
from pathlib import Path

from scapy.all import (
    ARP,
    IP,
    UDP,
    TCP,
    Dot1AD,
    Dot1Q,
    Ether,
    IPOption_NOP,
    IPv6,
    IPv6ExtHdrHopByHop,
    Raw,
)
from scapy.contrib.mpls import MPLS
from scapy.contrib.ptp_v2 import PTP

from gen_frames import FCS_BYTES, beats_of, with_fcs

# ============================================================================
# Constants
# ============================================================================

TPIDS = (0x8100, 0x88A8, 0x9100)
PTP_EVENT_PORT = 319
PTP_GENERAL_PORT = 320
ETH_PTP = 0x88F7
HOST = "02:00:00:00:00:01"
ROUTER = "02:00:00:00:00:fe"


def sized(packet, length, rng):
    """Frame of exactly length bytes: payload bytes added, then the FCS."""
    body = bytes(packet)
    room = length - FCS_BYTES - len(body)
    if room > 0:
        body += bytes(rng.getrandbits(8) for _ in range(room))
    return with_fcs(body)


# ============================================================================
# Layer 2
# ============================================================================


def tagged(tags, ethertype):
    """Ethernet header with the given (tpid, pcp, dei, vid) tags in order."""
    first = tags[0][0] if tags else ethertype
    frame = Ether(dst=ROUTER, src=HOST, type=first)
    for index, (_, pcp, dei, vid) in enumerate(tags):
        following = tags[index + 1][0] if index + 1 < len(tags) else ethertype
        frame = frame / Dot1Q(prio=pcp, id=dei, vlan=vid, type=following)
    return frame


def random_tag(rng, tpid=None):
    return (tpid if tpid is not None else rng.choice(TPIDS), rng.randrange(8), rng.randrange(2),
            rng.choice((0, 1, 100, 200, 0x123, 0xABC, 4094, 4095, rng.randrange(4096))))


def tag_sets(rng):
    """Untagged, every TPID alone, and every TPID pair."""
    sets = [[]]
    sets += [[random_tag(rng, tpid)] for tpid in TPIDS]
    sets += [[random_tag(rng, outer), random_tag(rng, inner)] for outer in TPIDS for inner in TPIDS]
    return sets


# ============================================================================
# Layer 3 and above
# ============================================================================


def ipv4(dscp, ecn=0, options=0, flags=0, frag=0, proto=None):
    header = IP(src="10.0.0.1", dst="10.1.0.1", tos=(dscp << 2) | ecn, flags=flags, frag=frag)
    if options:
        header.options = [IPOption_NOP()] * (4 * options)
    if proto is not None:
        header.proto = proto
    return header


def ipv6(dscp, ecn=0, nh=None):
    header = IPv6(src="2001:db8::1", dst="2001:db8::2", tc=(dscp << 2) | ecn)
    if nh is not None:
        header.nh = nh
    return header


def ptp_message(message_type, transport=0, sequence=0):
    return PTP(transportSpecific=transport, messageType=message_type, sequenceId=sequence,
               clockIdentity=0x0200_00FF_FE00_0001, portNumber=1)


def udp(dport, sport=None):
    return UDP(sport=sport if sport is not None else dport, dport=dport, chksum=0)


# ============================================================================
# Library
# ============================================================================


def build(seed):
    rng = random.Random(seed)
    frames = []

    def add(name, frame):
        frames.append((name, bytes(frame)))

    # Plain IPv4 and IPv6 under every tag arrangement, every DSCP once
    for tags in tag_sets(rng):
        label = "t%d" % len(tags)
        for _ in range(3):
            dscp = rng.randrange(64)
            length = rng.choice((64, 65, 128, 200, 1518))
            add("ipv4_udp_" + label, sized(tagged(tags, 0x0800) / ipv4(dscp, rng.randrange(4))
                                          / udp(rng.randrange(1024, 65536)), length, rng))
        dscp = rng.randrange(64)
        add("ipv6_udp_" + label, sized(tagged(tags, 0x86DD) / ipv6(dscp, rng.randrange(4))
                                       / udp(4791), 128, rng))
        add("arp_" + label, with_fcs(tagged(tags, 0x0806) / ARP(hwsrc=HOST, psrc="10.0.0.1",
                                                                 pdst="10.0.0.2")))
    for dscp in range(64):
        if dscp % 2 == 0:
            add("ipv4_dscp", sized(tagged([], 0x0800) / ipv4(dscp) / udp(5000), 64, rng))
        else:
            add("ipv6_dscp", sized(tagged([], 0x86DD) / ipv6(dscp) / udp(5000), 96, rng))

    # Every PCP and DEI under one tag
    for pcp in range(8):
        for dei in range(2):
            tag = (rng.choice(TPIDS), pcp, dei, rng.randrange(4096))
            add("pcp_dei", sized(tagged([tag], 0x0800) / ipv4(rng.randrange(64)) / udp(6000), 64, rng))

    # Three tags: the third TPID stands where the EtherType is read
    tags = [random_tag(rng) for _ in range(3)]
    add("three_tags", sized(tagged(tags, 0x0800) / ipv4(46) / udp(PTP_EVENT_PORT)
                            / ptp_message(0), 128, rng))

    # IPv4 options push the UDP header out
    for options in (1, 2, 5, 10):
        for dport in (PTP_EVENT_PORT, 5000):
            packet = tagged([random_tag(rng)], 0x0800) / ipv4(rng.randrange(64), options=options)
            packet = packet / udp(dport) / ptp_message(rng.randrange(16))
            add("ipv4_options", with_fcs(packet))

    # Fragments are never PTP
    for flags, frag in ((1, 0), (0, 185), (1, 1)):
        packet = tagged([], 0x0800) / ipv4(rng.randrange(64), flags=flags, frag=frag, proto=17)
        add("ipv4_fragment", with_fcs(packet / Raw(bytes(udp(PTP_EVENT_PORT)) + bytes(ptp_message(0)))))

    # UDP that is not PTP, and PTP ports under other protocols
    add("ipv4_udp_other", with_fcs(tagged([], 0x0800) / ipv4(10) / udp(318) / ptp_message(0)))
    add("ipv4_udp_source", with_fcs(tagged([], 0x0800) / ipv4(10) / UDP(sport=319, dport=1319)))
    add("ipv4_tcp_319", with_fcs(tagged([], 0x0800) / ipv4(12) / TCP(sport=319, dport=319)))
    add("ipv6_hop_by_hop", with_fcs(tagged([], 0x86DD) / ipv6(20) / IPv6ExtHdrHopByHop()
                                    / udp(PTP_EVENT_PORT) / ptp_message(0)))

    # MPLS, one and two labels, every TC
    for tc in range(8):
        labels = MPLS(label=rng.randrange(16, 1 << 20), cos=tc, s=1, ttl=64)
        if tc % 2:
            labels = MPLS(label=rng.randrange(16, 1 << 20), cos=tc, s=0, ttl=64) / \
                     MPLS(label=rng.randrange(16, 1 << 20), cos=rng.randrange(8), s=1, ttl=64)
        ethertype = 0x8847 if tc < 6 else 0x8848
        tags = [] if tc < 4 else [random_tag(rng)]
        packet = tagged(tags, ethertype) / labels / ipv4(rng.randrange(64)) / udp(PTP_EVENT_PORT)
        add("mpls", sized(packet / ptp_message(0), 128, rng))

    # PTP of every message type over Ethernet, UDP/IPv4 and UDP/IPv6
    for message_type in range(16):
        transport = rng.randrange(16)
        port = PTP_EVENT_PORT if message_type < 8 else PTP_GENERAL_PORT
        tags = [] if message_type % 3 == 0 else [random_tag(rng)]
        ptp = ptp_message(message_type, transport, message_type)
        add("ptp_eth", with_fcs(tagged(tags, ETH_PTP) / ptp))
        add("ptp_udp4", with_fcs(tagged(tags, 0x0800) / ipv4(rng.randrange(64)) / udp(port) / ptp))
        add("ptp_udp6", with_fcs(tagged(tags, 0x86DD) / ipv6(rng.randrange(64)) / udp(port) / ptp))
    for message_type in (0, 1, 8, 9):
        ptp = ptp_message(message_type, 0, 100 + message_type)
        other = PTP_GENERAL_PORT if message_type < 8 else PTP_EVENT_PORT
        add("ptp_udp4_other_port", with_fcs(tagged([], 0x0800) / ipv4(0) / udp(other) / ptp))
        add("ptp_eth_qinq", with_fcs(tagged([random_tag(rng), random_tag(rng)], ETH_PTP) / ptp))

    # Malformed headers
    add("ipv4_ihl_small", with_fcs(tagged([], 0x0800) / Raw(b"\x44\x84" + bytes(38))))
    add("ipv4_bad_version", with_fcs(tagged([], 0x0800) / Raw(b"\x65\xb8" + bytes(38))))
    add("ipv6_bad_version", with_fcs(tagged([], 0x86DD) / Raw(b"\x4b\x80" + bytes(58))))
    add("ipv4_ihl_15_short", bytes(tagged([], 0x0800) / Raw(b"\x4f\x28" + bytes(2) + b"\x00\x00\x00\x00"
                                                           + b"\x40\x11" + bytes(14))))

    # Truncated copies of full frames, cut inside each header
    truncated = [
        ("cut_tag", tagged([random_tag(rng)], 0x0800) / ipv4(18) / udp(319) / ptp_message(0),
         (12, 13, 14, 15, 16, 17)),
        ("cut_inner_tag", tagged([random_tag(rng), random_tag(rng)], 0x0800) / ipv4(18) / udp(319),
         (18, 19, 20, 21, 22)),
        ("cut_ipv4", tagged([], 0x0800) / ipv4(34) / udp(319) / ptp_message(0),
         (14, 15, 16, 20, 21, 22, 23, 24, 36, 37, 38, 42, 43)),
        ("cut_ipv4_options", tagged([], 0x0800) / ipv4(34, options=3) / udp(319) / ptp_message(0),
         (40, 46, 48, 49, 50, 54, 55)),
        ("cut_ipv6", tagged([], 0x86DD) / ipv6(40) / udp(319) / ptp_message(0),
         (14, 15, 16, 19, 20, 21, 54, 56, 57, 62, 63)),
        ("cut_mpls", tagged([], 0x8847) / MPLS(label=77, cos=5, s=1) / ipv4(4),
         (14, 15, 16, 17, 18)),
        ("cut_ptp_eth", tagged([random_tag(rng)], ETH_PTP) / ptp_message(0), (18, 19)),
    ]
    for name, packet, cuts in truncated:
        body = bytes(packet)
        for cut in cuts:
            add(name, body[:cut])

    # Runts
    base = bytes(tagged([], 0x0800) / ipv4(1) / udp(319))
    for length in range(1, 14):
        add("runt", base[:length])

    # Lengths at the beat edges
    for length in (14, 15, 63, 64, 65, 127, 128, 129, 191, 192, 193, 1517, 1518, 9215, 9216):
        packet = tagged([random_tag(rng)], 0x0800) / ipv4(rng.randrange(64)) / udp(7000)
        if length < 46:
            add("edge_len", bytes(packet)[:length])
        else:
            add("edge_len", sized(packet, length, rng))
    return frames


# ============================================================================
# Output
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2027)
    parser.add_argument("--out", type=Path, default=Path(__file__).with_name("cls_frames.hex"))
    args = parser.parse_args()

    frames = build(args.seed)
    with args.out.open("w") as out:
        out.write("# generated by dv/tests/cases/gen_cls_frames.py --seed %d\n" % args.seed)
        for name, frame in frames:
            out.write("%s %d %s\n" % (name, len(frame), " ".join(beats_of(frame))))
    print("%d frames written to %s" % (len(frames), args.out))


if __name__ == "__main__":
    main()
