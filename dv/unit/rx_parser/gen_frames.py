#!/usr/bin/env python3
"""Write the receive parser's test frames and their expected outcomes.

Frames are built with Scapy. The transport header, its checksum and the
CRC-32 trailer are built here from the interface specification, and every
expected outcome comes from classify(), a model of the receive checks
written from the specification's drop table.

Usage: gen_frames.py [output file]
"""

import random
import struct
import sys
import zlib

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

SEED = 20261220
OUTPUT = "dv/tests/cases/rx_parser/frames.txt"

LOCAL_MAC = "02:00:00:00:00:01"
PEER_MAC = "02:00:00:00:00:02"
LOCAL_IPV4 = "10.0.0.1"
PEER_IPV4 = "10.0.0.2"
LOCAL_IPV6 = "fd00::1"
PEER_IPV6 = "fd00::2"
UDP_PORT = 0x4744
BEAT = 64
CELLS = 1024

# Drop reasons in order of precedence
REASONS = [
    "MAC_ERR", "RUNT", "ETHERTYPE", "DST_MAC", "DST_IP", "IPV4_HDR", "IPV4_CSUM",
    "IPV4_FRAG", "IPV6_NEXT", "UDP_PORT", "LENGTH", "VERSION", "OPCODE", "HDR_CSUM",
    "CRC", "QPN_RANGE", "BUF_FULL",
]
DROP = {name: code for code, name in enumerate(REASONS)}
COUNTED_PACKET = 17
PACKET_OR_FULL = 18

# Opcodes
OP_SEND_FIRST, OP_SEND_ONLY_IMM = 0x00, 0x05
OP_WRITE_FIRST, OP_WRITE_ONLY, OP_WRITE_ONLY_IMM = 0x06, 0x0A, 0x0B
OP_READ_REQ, OP_READ_RESP, OP_CMP_SWAP, OP_FETCH_ADD = 0x0C, 0x0D, 0x0E, 0x0F
OP_ATOMIC_RESP, OP_ACK, OP_CNP = 0x10, 0x11, 0x12
IMM_OPCODES = (0x03, 0x05, 0x09, 0x0B)


def ext_bytes(opcode):
    if opcode <= OP_SEND_ONLY_IMM:
        size = 8
    elif opcode <= OP_WRITE_ONLY_IMM:
        size = 16
    elif opcode in (OP_READ_REQ, OP_ACK):
        size = 24
    elif opcode == OP_READ_RESP:
        size = 8
    elif opcode in (OP_CMP_SWAP, OP_FETCH_ADD):
        size = 32
    elif opcode == OP_ATOMIC_RESP:
        size = 12
    else:
        size = 0
    return size + (4 if opcode in IMM_OPCODES else 0)


def has_payload(opcode):
    return opcode <= OP_READ_RESP and opcode != OP_READ_REQ


def ones_sum(data):
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def transport(rng, opcode, qpn, psn, oldest, ack_req=0, solicited=0, version=1,
              bad_csum=False):
    flags = (ack_req << 7) | (solicited << 6) | version
    ext = bytes(rng.getrandbits(8) for _ in range(ext_bytes(opcode)))
    header = bytearray(struct.pack(">BBHII I", opcode, flags, 0, qpn, psn, oldest)) + ext
    csum = ~ones_sum(header) & 0xFFFF
    if bad_csum:
        csum ^= 1 << rng.randrange(16)
    header[2:4] = struct.pack(">H", csum)
    return bytes(header)


def frame_bytes(rng, tp, payload, ipv6=False, vlan=False, dst_mac=LOCAL_MAC, ecn=2,
                bad_crc=False, ip_fields=None, udp_fields=None, ethertype=None):
    crc = zlib.crc32(tp + payload)
    if bad_crc:
        crc ^= 1 << rng.randrange(32)
    body = Raw(tp + payload + struct.pack("<I", crc))
    udp = UDP(**{"sport": 0xC000 + rng.randrange(256), "dport": UDP_PORT, "chksum": 0,
                 **(udp_fields or {})})
    if ipv6:
        ip = IPv6(**{"src": PEER_IPV6, "dst": LOCAL_IPV6, "nh": 17, "hlim": 64,
                     "tc": (0x28 << 2) | ecn, **(ip_fields or {})})
    else:
        ip = IP(**{"src": PEER_IPV4, "dst": LOCAL_IPV4, "flags": "DF", "ttl": 64, "proto": 17,
                   "tos": (0x28 << 2) | ecn, "id": 0, **(ip_fields or {})})
    if vlan:
        packet = Ether(dst=dst_mac, src=PEER_MAC) / Dot1Q(vlan=rng.randrange(4096), prio=3) / ip / udp / body
    else:
        packet = Ether(dst=dst_mac, src=PEER_MAC) / ip / udp / body
    data = bytearray(bytes(packet))
    if ethertype is not None:
        offset = 16 if vlan else 12
        data[offset:offset + 2] = struct.pack(">H", ethertype)
    return bytes(data)


def field16(data, offset):
    if offset + 2 > len(data):
        return 0
    return (data[offset] << 8) | data[offset + 1]


def classify(data, tuser, cfg):
    """Return (reason or None, event fields or None, frame accepted as events)."""
    length = len(data)
    flags = set()
    if tuser:
        flags.add("MAC_ERR")
    padded = data + bytes(256)
    vlan = field16(padded, 12) == 0x8100
    l2 = 18 if vlan else 14
    ethertype = field16(padded, 16 if vlan else 12)
    ipv4 = ethertype == 0x0800
    ipv6 = ethertype == 0x86DD
    if not (ipv4 or ipv6):
        flags.add("ETHERTYPE")
    if length < l2 or (ipv4 and length < l2 + 44) or (ipv6 and length < l2 + 64):
        flags.add("RUNT")
    ip_len = 0
    if ipv4:
        ip_len = field16(padded, l2 + 2)
    elif ipv6:
        ip_len = 40 + field16(padded, l2 + 4)
    if (ipv4 or ipv6) and length < l2 + ip_len:
        flags.add("RUNT")
    if (ipv4 or ipv6) and length > l2 + ip_len:
        flags.add("LENGTH")
    if padded[0:6] != cfg["mac"]:
        flags.add("DST_MAC")
    if ipv4:
        l4 = l2 + 20
        if padded[l2 + 16:l2 + 20] != cfg["ipv4"]:
            flags.add("DST_IP")
        if padded[l2] >> 4 != 4 or padded[l2] & 15 != 5 or padded[l2 + 9] != 17:
            flags.add("IPV4_HDR")
        if ones_sum(padded[l2:l2 + 20]) != 0xFFFF:
            flags.add("IPV4_CSUM")
        if padded[l2 + 6] & 0x20 or field16(padded, l2 + 6) & 0x1FFF:
            flags.add("IPV4_FRAG")
        ip_payload = ip_len - 20
    else:
        l4 = l2 + 40
        if ipv6 and padded[l2 + 24:l2 + 40] != cfg["ipv6"]:
            flags.add("DST_IP")
        if ipv6 and (padded[l2] >> 4 != 6 or padded[l2 + 6] != 17):
            flags.add("IPV6_NEXT")
        ip_payload = ip_len - 40
    if field16(padded, l4 + 2) != cfg["port"]:
        flags.add("UDP_PORT")
    udp_len = field16(padded, l4 + 4)
    tp = l4 + 8
    opcode = padded[tp]
    ext = ext_bytes(opcode)
    pay_len = udp_len - 28 - ext
    if (ipv4 or ipv6) and (udp_len != (ip_payload & 0xFFFF) or pay_len < 0 or pay_len > 4096
                           or (not has_payload(opcode) and pay_len != 0)):
        flags.add("LENGTH")
    if padded[tp + 1] & 15 != 1:
        flags.add("VERSION")
    if opcode > OP_CNP:
        flags.add("OPCODE")
    if ones_sum(padded[tp:tp + 16 + ext]) != 0xFFFF:
        flags.add("HDR_CSUM")
    crc_region = data[tp:length - 4]
    crc_good = length >= tp + 4 and zlib.crc32(crc_region) == struct.unpack("<I", padded[length - 4:length])[0]
    if not crc_good:
        flags.add("CRC")
    if field16(padded, tp + 4) != 0:
        flags.add("QPN_RANGE")
    reason = None
    for name in REASONS:
        if name in flags:
            reason = name
            break

    # The headers pass when nothing but the end of the frame is wrong. Such a
    # frame is delivered as events unless it ended within its first two beats
    # with a length error, which is known before its verdict.
    end_only = {"MAC_ERR", "RUNT", "LENGTH", "CRC"}
    header_flags = flags - end_only
    length_flags = {"RUNT", "LENGTH"} & flags
    header_length_bad = (ipv4 or ipv6) and (
        udp_len != (ip_payload & 0xFFFF) or pay_len < 0 or pay_len > 4096
        or (not has_payload(opcode) and pay_len != 0))
    beats = (length + BEAT - 1) // BEAT
    if header_flags or header_length_bad or length < l2 or (length_flags and beats <= 2):
        return reason, None
    exp_len = l2 + ip_len
    pay_start = tp + 16 + ext
    event = {
        "opcode": opcode,
        "qpn": field16(padded, tp + 6),
        "psn": int.from_bytes(padded[tp + 9:tp + 12], "big"),
        "oldest": int.from_bytes(padded[tp + 13:tp + 16], "big"),
        "ack_req": padded[tp + 1] >> 7,
        "solicited": (padded[tp + 1] >> 6) & 1,
        "ecn_ce": int((padded[l2 + 1] & 3 if ipv4 else (padded[l2 + 1] >> 4) & 3) == 3),
        "pay_offset": pay_start % BEAT,
        "pay_len": pay_len,
        "crc_ok": int(crc_good and not length_flags),
        "mac_ok": int(not tuser),
        "ext": int.from_bytes(padded[tp + 16:tp + 16 + ext] + bytes(32 - ext), "big"),
        "two": exp_len > 3 * BEAT,
        "payload": bytes(padded[pay_start:pay_start + pay_len]),
        "cells": max(1, (pay_start % BEAT + pay_len + BEAT - 1) // BEAT),
    }
    return reason, event


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.count = 0
        self.reasons = set()
        self.widths = set()
        self.cfg = {
            "mac": bytes.fromhex(LOCAL_MAC.replace(":", "")),
            "ipv4": bytes([10, 0, 0, 1]),
            "ipv6": bytes.fromhex("fd000000000000000000000000000001"),
            "port": UDP_PORT,
        }

    def command(self, text):
        self.lines.append(text)

    def frame(self, data, tuser=0, gap=0, either_full=False):
        reason, event = classify(data, tuser, self.cfg)
        code = COUNTED_PACKET if reason is None else DROP[reason]
        if either_full and event is not None and reason is None:
            code = PACKET_OR_FULL
            self.reasons.add(DROP["BUF_FULL"])
        self.reasons.add(code)
        beats = max(1, (len(data) + BEAT - 1) // BEAT)
        self.widths.add(len(data) - (beats - 1) * BEAT)
        kind = 0 if event is None else (2 if event["two"] else 1)
        self.lines.append(f"frame {self.count} {beats} {tuser} {gap} {code} {kind}")
        for beat in range(beats):
            chunk = data[beat * BEAT:(beat + 1) * BEAT]
            keep = (1 << len(chunk)) - 1
            # Bytes past tkeep carry noise that the parser must ignore
            full = chunk + bytes(self.rng.getrandbits(8) for _ in range(BEAT - len(chunk)))
            self.lines.append(f"{keep:016x} {int.from_bytes(full, 'little'):0128x}")
        if event is not None:
            self.lines.append(
                "event {opcode:x} {qpn:x} {psn:x} {oldest:x} {ack_req} {solicited} {ecn_ce} "
                "{pay_offset} {pay_len} {crc_ok} {mac_ok} {cells} {ext:064x}".format(**event))
        self.count += 1
        return reason, event


def random_packet(rng, writer, opcode=None, pay_len=None, ipv6=None, vlan=None, gap=0,
                  tuser=0, **kwargs):
    if opcode is None:
        opcode = rng.choice([0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07, 0x08, 0x09,
                             0x0A, 0x0B, 0x0D])
    if pay_len is None:
        pay_len = rng.randrange(4097) if has_payload(opcode) else 0
    if ipv6 is None:
        ipv6 = rng.random() < 0.5
    if vlan is None:
        vlan = rng.random() < 0.3
    tp_kwargs = {key: kwargs.pop(key) for key in ("version", "bad_csum", "ack_req", "solicited")
                 if key in kwargs}
    tp = transport(rng, opcode, kwargs.pop("qpn", rng.randrange(1 << 16)),
                   rng.randrange(1 << 24), rng.randrange(1 << 24), **tp_kwargs)
    payload = bytes(rng.getrandbits(8) for _ in range(pay_len))
    either_full = kwargs.pop("either_full", False)
    data = frame_bytes(rng, tp, payload, ipv6=ipv6, vlan=vlan, **kwargs)
    return writer.frame(data, tuser=tuser, gap=gap, either_full=either_full)


def header_length(ipv6, vlan, opcode):
    return (18 if vlan else 14) + (40 if ipv6 else 20) + 8 + 16 + ext_bytes(opcode)


def main():
    output = sys.argv[1] if len(sys.argv) > 1 else OUTPUT
    rng = random.Random(SEED)
    writer = Writer(rng)
    writer.command("config {} {:08x} {} {:04x}".format(
        LOCAL_MAC.replace(":", ""), 0x0A000001, "fd000000000000000000000000000001", UDP_PORT))

    # Every opcode over both IP versions, with and without a tag
    writer.command("mode 100 0 0")
    for ipv6 in (False, True):
        for vlan in (False, True):
            for opcode in range(OP_CNP + 1):
                pay_len = rng.choice([0, 1, 7, 64, 200]) if has_payload(opcode) else 0
                random_packet(rng, writer, opcode, pay_len, ipv6, vlan, gap=rng.randrange(3),
                              ack_req=rng.randrange(2), solicited=rng.randrange(2),
                              ecn=rng.choice([0, 1, 2, 3]))

    # Every last-beat width, for each header combination
    for ipv6 in (False, True):
        for vlan in (False, True):
            opcode = OP_WRITE_ONLY
            base = header_length(ipv6, vlan, opcode) + 4
            for width in range(1, BEAT + 1):
                pay_len = (width - base) % BEAT + BEAT * rng.randrange(3)
                random_packet(rng, writer, opcode, pay_len, ipv6, vlan)

    # Payload length boundaries and a random sample
    boundaries = [0, 1, 2, 3, 4, 5, 63, 64, 65, 127, 128, 129, 191, 192, 193, 1023, 1024,
                  1025, 2048, 4094, 4095, 4096]
    for pay_len in boundaries:
        random_packet(rng, writer, rng.choice([0x04, 0x0A, 0x0D]), pay_len,
                      gap=rng.randrange(2))
    for _ in range(40):
        random_packet(rng, writer, pay_len=rng.randrange(4097))

    # Back-to-back short frames at full rate: two-beat frames, then CNPs
    writer.command("mode 100 0 0")
    writer.command("rate begin")
    for _ in range(64):
        random_packet(rng, writer, opcode=rng.choice([0x04, 0x0A, 0x11, 0x0C]),
                      pay_len=0, ipv6=False, vlan=False)
    writer.command("rate end")
    writer.command("rate begin")
    for _ in range(32):
        random_packet(rng, writer, opcode=OP_CNP, pay_len=0, ipv6=False, vlan=False)
    writer.command("rate end")

    # Back-to-back frames of mixed sizes at full rate
    writer.command("rate begin")
    for _ in range(48):
        random_packet(rng, writer, pay_len=rng.choice([0, 20, 100, 300, 1000, 4096]))
    writer.command("rate end")

    # Every drop reason
    random_packet(rng, writer, pay_len=100, tuser=1)
    random_packet(rng, writer, pay_len=3000, tuser=1)
    random_packet(rng, writer, pay_len=10, tuser=1, dst_mac="02:00:00:00:00:09")
    random_packet(rng, writer, opcode=OP_CNP, pay_len=0, ipv6=False, vlan=False, tuser=1)
    random_packet(rng, writer, opcode=OP_WRITE_ONLY, pay_len=40, ipv6=False, vlan=True, tuser=1)
    for keep in (10, 30, 60, 70, 100, 150):
        tp = transport(rng, OP_WRITE_ONLY, 5, 1, 1)
        data = frame_bytes(rng, tp, bytes(200), ipv6=keep > 90)
        writer.frame(data[:keep])
    for cut in (3, 5, 9, 40):
        tp = transport(rng, OP_WRITE_ONLY, 6, 2, 2)
        data = frame_bytes(rng, tp, bytes(rng.getrandbits(8) for _ in range(4000)),
                           ipv6=rng.random() < 0.5)
        writer.frame(data[:cut * BEAT - rng.randrange(20)])
    tp = transport(rng, OP_SEND_ONLY_IMM, 7, 3, 3)
    data = frame_bytes(rng, tp, bytes(150))
    writer.frame(data[:len(data) - 2])

    # Frames that end exactly where their IP length says, inside the headers
    for ipv6, vlan in ((False, False), (True, False), (False, True), (True, True)):
        l2 = 18 if vlan else 14
        tp = transport(rng, OP_WRITE_ONLY, 10, 6, 6)
        data = bytearray(frame_bytes(rng, tp, bytes(8), ipv6=ipv6, vlan=vlan))
        for cut in (l2, l2 + (40 if ipv6 else 20), l2 + (40 if ipv6 else 20) + 8):
            frame = bytearray(data[:cut])
            if cut > l2:
                if ipv6:
                    frame[l2 + 4:l2 + 6] = struct.pack(">H", cut - l2 - 40)
                else:
                    frame[l2 + 2:l2 + 4] = struct.pack(">H", cut - l2)
                    frame[l2 + 10:l2 + 12] = bytes(2)
                    frame[l2 + 10:l2 + 12] = struct.pack(">H", ~ones_sum(frame[l2:l2 + 20]) & 0xFFFF)
            writer.frame(bytes(frame))
            writer.frame(bytes(frame[:-1]))
    random_packet(rng, writer, pay_len=50, ethertype=0x88B5)
    random_packet(rng, writer, pay_len=50, vlan=True, ethertype=0x8100)
    random_packet(rng, writer, pay_len=500, vlan=False, ipv6=False, ethertype=0x0806)
    random_packet(rng, writer, pay_len=50, dst_mac="02:00:00:00:00:03")
    random_packet(rng, writer, pay_len=50, dst_mac="ff:ff:ff:ff:ff:ff")
    random_packet(rng, writer, pay_len=900, dst_mac="03:00:00:00:00:01")
    random_packet(rng, writer, pay_len=50, ipv6=False, ip_fields={"dst": "10.0.0.3"})
    random_packet(rng, writer, pay_len=50, ipv6=True, ip_fields={"dst": "fd00::3"})
    random_packet(rng, writer, pay_len=50, ipv6=False, ip_fields={"version": 5})
    random_packet(rng, writer, pay_len=50, ipv6=False, ip_fields={"proto": 6})
    random_packet(rng, writer, pay_len=50, ipv6=False, ip_fields={"chksum": 0x1234})
    random_packet(rng, writer, pay_len=2000, ipv6=False, ip_fields={"chksum": 0x0001})
    random_packet(rng, writer, pay_len=50, ipv6=False, ip_fields={"flags": "MF"})
    random_packet(rng, writer, pay_len=50, ipv6=False, ip_fields={"frag": 3, "flags": 0})
    random_packet(rng, writer, pay_len=50, ipv6=True, ip_fields={"nh": 6})
    random_packet(rng, writer, pay_len=50, ipv6=True, ip_fields={"version": 4})
    random_packet(rng, writer, pay_len=50, ipv6=False, udp_fields={"dport": 4791})
    random_packet(rng, writer, pay_len=700, ipv6=True, udp_fields={"dport": 4791})
    random_packet(rng, writer, pay_len=50, ipv6=False, udp_fields={"len": 50})
    random_packet(rng, writer, pay_len=50, ipv6=True, udp_fields={"len": 120})
    random_packet(rng, writer, opcode=OP_CNP, pay_len=8, ipv6=False)
    random_packet(rng, writer, opcode=OP_READ_REQ, pay_len=16, ipv6=True)
    random_packet(rng, writer, opcode=0x04, pay_len=4097, ipv6=False)
    random_packet(rng, writer, opcode=0x0A, pay_len=4100, ipv6=True, vlan=True)
    for extra in (1, 30, 64, 200):
        tp = transport(rng, OP_WRITE_ONLY, 8, 4, 4)
        data = frame_bytes(rng, tp, bytes(rng.getrandbits(8) for _ in range(rng.choice([10, 400]))))
        writer.frame(data + bytes(rng.getrandbits(8) for _ in range(extra)))
    random_packet(rng, writer, pay_len=50, version=2)
    random_packet(rng, writer, pay_len=2500, version=0)
    for opcode in (0x13, 0x80, 0xFF):
        random_packet(rng, writer, opcode=opcode, pay_len=0)
    random_packet(rng, writer, pay_len=50, bad_csum=True)
    random_packet(rng, writer, pay_len=3000, bad_csum=True)
    random_packet(rng, writer, opcode=OP_ACK, pay_len=0, bad_csum=True)
    for pay_len in (0, 30, 150, 4096):
        random_packet(rng, writer, opcode=0x0A, pay_len=pay_len, bad_crc=True)

    # Change one byte after the base header. In a payload only the CRC fails, while in the
    # extension of a response without payload the header checksum fails first.
    for opcode, pay_len in ((OP_READ_RESP, 200), (OP_READ_RESP, 40), (OP_ATOMIC_RESP, 0),
                            (OP_ACK, 0)):
        tp = transport(rng, opcode, 11, 7, 0)
        data = bytearray(frame_bytes(rng, tp, bytes(rng.getrandbits(8) for _ in range(pay_len))))
        start = len(data) - 4 - pay_len - (len(tp) - 16 if pay_len == 0 else 0)
        data[start + rng.randrange(len(data) - 4 - start)] ^= 0x5A
        writer.frame(bytes(data))
    random_packet(rng, writer, pay_len=50, qpn=0x10000)
    random_packet(rng, writer, pay_len=1000, qpn=0xFFFFFF)
    random_packet(rng, writer, pay_len=50, qpn=0x10000, bad_crc=True)
    random_packet(rng, writer, pay_len=50, qpn=0xFFFF)

    # Random gaps in tvalid and back pressure on the events
    writer.command("mode 40 30 0")
    for _ in range(60):
        random_packet(rng, writer, pay_len=rng.choice([0, 10, 100, 1000, rng.randrange(4097)]),
                      tuser=int(rng.random() < 0.05), bad_crc=rng.random() < 0.05,
                      gap=rng.randrange(4))
    writer.command("mode 10 0 0")
    for _ in range(40):
        random_packet(rng, writer, pay_len=rng.choice([0, 16, 120, 250]))
    writer.command("mode 100 0 0")

    # Hold every cell until the buffer is full, then release it
    writer.command("drain")
    writer.command("mode 100 0 1")
    for _ in range(24):
        random_packet(rng, writer, opcode=0x0A, pay_len=4096, either_full=True)
    for pay_len in (2000, 1000, 500, 200, 100, 30, 10, 10, 10, 10, 0, 0):
        random_packet(rng, writer, opcode=0x0A, pay_len=pay_len, either_full=True)
    writer.command("expect_full")
    writer.command("release")
    writer.command("mode 100 0 0")
    for _ in range(4):
        random_packet(rng, writer, opcode=0x0A, pay_len=4096)

    # Reset in the middle of frames, then frames from the first cycle after it
    for cut_beats, wait in ((1, 0), (3, 2), (30, 5)):
        tp = transport(rng, OP_WRITE_ONLY, 9, 5, 5)
        data = frame_bytes(rng, tp, bytes(rng.getrandbits(8) for _ in range(3000)))
        writer.command(f"reset {cut_beats} {wait}")
        writer.frame(data[:cut_beats * BEAT])
        writer.frame(data[cut_beats * BEAT:])
        random_packet(rng, writer, pay_len=rng.randrange(300))
        random_packet(rng, writer, pay_len=rng.randrange(4097))

    # Clear ENABLE on beat 3 of a 64-beat frame, which must still be taken whole
    writer.command("pause 3 40")
    random_packet(rng, writer, opcode=OP_WRITE_ONLY, pay_len=4000, ipv6=False, vlan=False)
    random_packet(rng, writer, pay_len=300)

    writer.command("done")

    missing = set(range(len(REASONS))) - writer.reasons
    if missing:
        sys.exit(f"error: no frame for reasons {sorted(missing)}")
    if writer.widths != set(range(1, BEAT + 1)):
        sys.exit(f"error: last-beat widths missing: {sorted(set(range(1, BEAT + 1)) - writer.widths)}")

    with open(output, "w") as out:
        out.write(f"# Written by dv/unit/rx_parser/gen_frames.py (seed {SEED}); do not edit\n")
        out.write("\n".join(writer.lines) + "\n")
    print(f"gen_frames: {writer.count} frames written to {output}")


if __name__ == "__main__":
    main()
