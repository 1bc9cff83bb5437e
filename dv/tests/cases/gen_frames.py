#!/usr/bin/env python3
# ============================================================================
# gen_frames.py
# Ethernet and PTP stimulus frames for the top-level tests
# ============================================================================

import argparse
import random
import struct
import zlib
from pathlib import Path

from scapy.all import IP, UDP, Ether, Raw
from scapy.contrib.ptp_v2 import PTP

# ============================================================================
# Frame kinds and sizes
# ============================================================================

KIND_UDP = 0
KIND_SYNC = 1
KIND_FOLLOW_UP = 2
KIND_DELAY_REQ = 3
KIND_PDELAY_REQ = 4

PTP_MESSAGE = {
    KIND_SYNC: 0x0,
    KIND_FOLLOW_UP: 0x8,
    KIND_DELAY_REQ: 0x1,
    KIND_PDELAY_REQ: 0x2,
}

PTP_GROUP = "01:1b:19:00:00:00"
PTP_PEER_GROUP = "01:80:c2:00:00:0e"
FCS_BYTES = 4
MIN_FRAME = 64
TAG_OFFSET = 42

FIXED_SIZES = [(64, 32), (65, 32), (1518, 16), (9216, 4)]
ODD_SIZES = [127, 128, 129, 191, 192, 576, 1500, 2047, 2048, 2049, 4096, 9000, 9215]
MIXED_COUNT = 64
PTP_COUNT = 8


def with_fcs(payload):
    """Pad to the minimum frame and append the Ethernet FCS."""
    body = bytes(payload)
    if len(body) < MIN_FRAME - FCS_BYTES:
        body += bytes(MIN_FRAME - FCS_BYTES - len(body))
    return body + struct.pack("<I", zlib.crc32(body) & 0xFFFFFFFF)


def udp_frame(length, rng, index):
    """IPv4/UDP frame of exactly length bytes with a zeroed tag field."""
    room = length - 14 - 20 - 8 - FCS_BYTES
    pattern = bytes(rng.getrandbits(8) for _ in range(min(room - 4, 64)))
    filler = (pattern * (room // max(len(pattern), 1) + 1))[: room - 4] if room > 4 else b""
    packet = (
        Ether(src="02:00:00:00:%02x:%02x" % (index >> 8 & 0xFF, index & 0xFF), dst="02:00:00:00:ff:01")
        / IP(src="10.%d.%d.1" % (index >> 8 & 0xFF, index & 0xFF), dst="10.255.0.1", id=index & 0xFFFF)
        / UDP(sport=1024 + index, dport=4791, chksum=0)
        / Raw(bytes(4) + filler)
    )
    frame = with_fcs(packet)
    assert len(frame) == length, (len(frame), length)
    assert frame[TAG_OFFSET : TAG_OFFSET + 4] == bytes(4)
    return frame


def ptp_frame(kind, sequence, over_udp):
    """PTP event or general message, over Ethernet or IPv4/UDP."""
    message = PTP_MESSAGE[kind]
    ptp = PTP(messageType=message, sequenceId=sequence, domainNumber=0,
              clockIdentity=0x0200_00FF_FE00_0001, portNumber=1)
    if message in (0x0, 0x1, 0x2):
        ptp.originTimestamp_seconds = 1_700_000_000 + sequence
        ptp.originTimestamp_nanoseconds = (sequence * 125_000_000) % 1_000_000_000
    else:
        ptp.preciseOriginTimestamp_seconds = 1_700_000_000 + sequence
        ptp.preciseOriginTimestamp_nanoseconds = (sequence * 125_000_000) % 1_000_000_000
    body = bytes(ptp)
    # Pdelay_Req carries ten reserved bytes after its timestamp
    if kind == KIND_PDELAY_REQ:
        body = body[:2] + struct.pack(">H", 54) + body[4:] + bytes(10)
    if over_udp:
        port = 319 if message in (0x0, 0x1, 0x2) else 320
        packet = (
            Ether(src="02:00:00:00:00:01", dst="01:00:5e:00:01:81")
            / IP(src="10.0.0.1", dst="224.0.1.129", ttl=1)
            / UDP(sport=port, dport=port, chksum=0)
            / Raw(body)
        )
    else:
        group = PTP_PEER_GROUP if kind == KIND_PDELAY_REQ else PTP_GROUP
        packet = Ether(src="02:00:00:00:00:01", dst=group, type=0x88F7) / Raw(body)
    return with_fcs(packet)


# ============================================================================
# Output
# ============================================================================


def beats_of(frame):
    """64-byte beats as hex words, byte 0 in the least significant position."""
    words = []
    for start in range(0, len(frame), 64):
        chunk = frame[start : start + 64]
        words.append("%0128x" % int.from_bytes(chunk, "little"))
    return words


def build(seed):
    rng = random.Random(seed)
    frames = []
    index = 1
    for length, count in FIXED_SIZES:
        for _ in range(count):
            frames.append((KIND_UDP, udp_frame(length, rng, index)))
            index += 1
    for length in ODD_SIZES:
        frames.append((KIND_UDP, udp_frame(length, rng, index)))
        index += 1
    for _ in range(MIXED_COUNT):
        roll = rng.random()
        if roll < 0.5:
            length = rng.randint(64, 256)
        elif roll < 0.85:
            length = rng.randint(257, 1518)
        else:
            length = rng.randint(1519, 9216)
        frames.append((KIND_UDP, udp_frame(length, rng, index)))
        index += 1
    for kind in (KIND_SYNC, KIND_FOLLOW_UP, KIND_DELAY_REQ, KIND_PDELAY_REQ):
        for sequence in range(PTP_COUNT):
            frames.append((kind, ptp_frame(kind, sequence, over_udp=sequence % 2 == 1)))
    return frames


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--out", type=Path, default=Path(__file__).with_name("frames.hex"))
    args = parser.parse_args()

    frames = build(args.seed)
    with args.out.open("w") as out:
        out.write("# written by dv/tests/cases/gen_frames.py --seed %d\n" % args.seed)
        for kind, frame in frames:
            out.write("%d %d %s\n" % (kind, len(frame), " ".join(beats_of(frame))))
    print("%d frames written to %s" % (len(frames), args.out))


if __name__ == "__main__":
    main()
