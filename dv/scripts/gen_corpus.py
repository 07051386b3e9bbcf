#!/usr/bin/env python3
"""Build the hub frame corpora as hex files for the top-level testbench.

Ethernet frames are built with scapy and carry their FCS from zlib.crc32.
Link frames and control blocks carry the link CRC-32 and CRC-16 from zlib and
binascii, so the testbench checks its own checksum code against them.
"""

import argparse
import binascii
import random
import struct
import zlib
from pathlib import Path

from scapy.all import ARP, IP, UDP, TCP, Dot1Q, Ether, ICMP, IPv6, Raw

TAG_MAGIC = b"\xa5\x5a"
FIRST_ID = 0x10000000
NUM_PORTS = 11
STORED_MIN = 60
STORED_MAX = 1518

K_END_LAST = 0xFD
K_END_MORE = 0xF7
K_ABORT = 0xFE


def station(port, index):
    return "02:00:00:00:%02x:%02x" % (port, index)


def fcs(data):
    return struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


# The identifier sits in the last six bytes, because the payload of an IP or
# ARP frame has no room for it right after the EtherType.
def finish(frame, frame_id, length):
    raw = bytes(frame)
    tail = TAG_MAGIC + struct.pack(">I", frame_id)
    fill = max(length - len(raw) - len(tail), 0)
    body = raw + bytes((frame_id + i) & 0xFF for i in range(fill)) + tail
    return body


# PTPv2 Sync of 44 bytes: header, then the origin timestamp
def ptp_sync(port, sequence):
    header = struct.pack(">BBHBBHq", 0x00, 0x02, 44, 0, 0, 0x0200, 0)
    header += bytes(4) + bytes.fromhex("020000fffe0000%02x" % port) + struct.pack(">H", 1)
    header += struct.pack(">HBb", sequence, 0, -3)
    return header + struct.pack(">HIi", 0, 1000 + sequence, 500)[:10]


def ethernet_frames(rng):
    frames = []
    frame_id = FIRST_ID
    for n in range(96):
        port = rng.randrange(NUM_PORTS)
        target = rng.randrange(NUM_PORTS)
        while target == port:
            target = rng.randrange(NUM_PORTS)
        source = station(port, rng.randrange(4))
        kind = n % 8
        if kind == 0:
            head = Ether(dst="ff:ff:ff:ff:ff:ff", src=source) / ARP(op=1, psrc="10.0.0.%d" % (port + 1),
                                                                      pdst="10.0.0.%d" % (target + 1))
        elif kind == 1:
            head = Ether(dst=station(target, 0), src=source) / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(
                sport=319, dport=319)
        elif kind == 2:
            head = Ether(dst=station(target, 1), src=source) / Dot1Q(vlan=1, prio=rng.randrange(6)) / IP(
                dst="10.1.2.3") / TCP(dport=502, flags="PA")
        elif kind == 3:
            head = Ether(dst=station(target, 2), src=source) / IPv6(dst="fd00::1") / UDP(dport=2222)
        elif kind == 4:
            head = Ether(dst="01:1b:19:00:00:00", src=source, type=0x88F7) / Raw(ptp_sync(port, n))
        elif kind == 5:
            head = Ether(dst=station(target, 3), src=source) / Dot1Q(vlan=1, prio=3) / IP(dst="10.9.9.9") / ICMP()
        elif kind == 6:
            head = Ether(dst="ff:ff:ff:ff:ff:ff", src=source) / Dot1Q(vlan=1, prio=0) / IP(dst="255.255.255.255") / UDP(
                sport=68, dport=67)
        else:
            head = Ether(dst=station(target, 0), src=source, type=0x88B5)
        length = rng.choice([STORED_MIN, STORED_MIN + 1, 64, 127, 128, 129, 255, 256, 257,
                             rng.randrange(STORED_MIN, STORED_MAX + 1), STORED_MAX])
        body = finish(head, frame_id, length)
        assert STORED_MIN <= len(body) <= STORED_MAX + 4, len(body)
        if len(body) > STORED_MAX:
            body = body[: STORED_MAX - 6] + body[-6:]
        frames.append((port, body))
        frame_id += 1
    return frames


def link_frames(rng):
    lines = []
    for n in range(48):
        express = rng.randrange(2)
        tclass = rng.randrange(8)
        seq = rng.randrange(4096)
        frag = rng.randrange(32)
        first = 1 if frag == 0 else 0
        header = (express << 27) | (tclass << 24) | (seq << 12) | (frag << 7) | (first << 6)
        payload = bytes(rng.randrange(256) for _ in range(rng.choice([0, 1, 4, 63, 64, 128, 255, 256])))
        term = rng.choice([K_END_LAST, K_END_MORE, K_ABORT])
        covered = struct.pack(">I", header) + payload
        crc = zlib.crc32(covered + bytes([term])) & 0xFFFFFFFF
        lines.append("L %s %02x %08x" % (covered.hex(), term, crc))
    for n in range(48):
        body = bytes(rng.randrange(256) for _ in range(4))
        check = binascii.crc_hqx(body, 0xFFFF)
        lines.append("C %s %04x" % (body.hex(), check))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=str(Path(__file__).resolve().parents[1] / "tests" / "cases" / "hub"))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    with open(out / "eth_frames.hex", "w") as handle:
        for port, body in ethernet_frames(rng):
            handle.write("%d %s %s\n" % (port, body.hex(), fcs(body).hex()))
    with open(out / "link_checks.hex", "w") as handle:
        handle.write("\n".join(link_frames(rng)) + "\n")


if __name__ == "__main__":
    main()
