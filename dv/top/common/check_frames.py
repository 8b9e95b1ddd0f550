#!/usr/bin/env python3
"""Parse every captured frame with Scapy and check its lengths, checksums and CRC-32 trailer."""

import sys
import zlib

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether

UDP_PORT = 0x4744
EXTENSION = [8, 8, 8, 12, 8, 12, 16, 16, 16, 20, 16, 20, 24, 8, 32, 32, 12, 24, 0]
NO_PAYLOAD = {0x0C, 0x0E, 0x0F, 0x10, 0x11, 0x12}


def ones_sum(data):
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def check_frame(raw):
    """Return a list of faults of one frame."""
    faults = []
    frame = Ether(raw)
    layer = frame.payload
    if isinstance(layer, Dot1Q):
        layer = layer.payload
    if isinstance(layer, IP):
        header = bytes(layer)[:20]
        if layer.version != 4 or layer.ihl != 5 or layer.proto != 17:
            faults.append("IPv4 version, IHL or protocol")
        if ones_sum(header) != 0xFFFF:
            faults.append("IPv4 header checksum")
        if layer.flags != "DF" or layer.frag != 0:
            faults.append("IPv4 flags or fragment offset")
        if (layer.tos & 3) != 2:
            faults.append("IPv4 ECN is not ECT(0)")
        ip_end = len(raw) - len(bytes(layer)) + layer.len
    elif isinstance(layer, IPv6):
        if layer.nh != 17:
            faults.append("IPv6 next header")
        if (layer.tc & 3) != 2:
            faults.append("IPv6 ECN is not ECT(0)")
        ip_end = len(raw) - len(bytes(layer)) + 40 + layer.plen
    else:
        return ["neither IPv4 nor IPv6"]
    if ip_end != len(raw):
        faults.append(f"IP length ends at {ip_end}, frame has {len(raw)} bytes")
    udp = layer.payload
    if not isinstance(udp, UDP):
        return faults + ["no UDP header"]
    if udp.dport != UDP_PORT or udp.chksum != 0:
        faults.append("UDP port or checksum")
    transport = bytes(udp.payload)
    if udp.len != 8 + len(transport):
        faults.append("UDP length")
    opcode = transport[0]
    if opcode >= len(EXTENSION):
        return faults + [f"opcode 0x{opcode:02x}"]
    header_len = 16 + EXTENSION[opcode]
    payload_len = len(transport) - header_len - 4
    if payload_len < 0 or payload_len > 4096 or (opcode in NO_PAYLOAD and payload_len != 0):
        faults.append(f"payload of {payload_len} bytes for opcode 0x{opcode:02x}")
    if transport[1] & 0x0F != 1:
        faults.append("transport version")
    if ones_sum(transport[:header_len]) != 0xFFFF:
        faults.append("transport header checksum")
    crc = zlib.crc32(transport[:-4])
    if crc != int.from_bytes(transport[-4:], "little"):
        faults.append("CRC-32 trailer")
    return faults


def main():
    path = sys.argv[1]
    passed = failed = 0
    print(f"check_frames: reading {path}", flush=True)
    with open(path) as capture:
        for number, line in enumerate(capture, 1):
            engine, cycle, data = line.split()
            faults = check_frame(bytes.fromhex(data))
            if faults:
                failed += 1
                if failed <= 20:
                    print(f"ERROR: frame {number} of engine {engine} at cycle {cycle}: "
                          + ", ".join(faults))
            else:
                passed += 1
            if number % 2000 == 0:
                print(f"check_frames: {number} frames checked", flush=True)
    print(f"check_frames: {passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
