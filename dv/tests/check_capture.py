#!/usr/bin/env python3
# =============================================================================
# check_capture.py: stripped retransmissions checked with Scapy
# =============================================================================
"""Reads a capture of frame pairs, each an ingress TCP segment followed by
the frame that left for it, and checks that the second is the first with its
payload removed and its lengths and checksums rewritten."""

import sys

from scapy.all import IP, IPv6, TCP, Ether, Padding, PcapReader, raw

SAME_TCP_FIELDS = ("sport", "dport", "seq", "ack", "dataofs", "flags", "window", "urgptr")


def network_layer(frame):
    if IP in frame:
        return frame[IP]
    if IPv6 in frame:
        return frame[IPv6]
    return None


def tcp_payload_bytes(segment):
    data = raw(segment.payload)
    if Padding in segment:
        data = data[: len(data) - len(raw(segment[Padding]))]
    return len(data)


def recomputed(frame, layer, field):
    copy = frame.copy()
    delattr(copy[layer], field)
    return getattr(Ether(raw(copy))[layer], field)


def check_pair(index, original, stripped):
    errors = []
    before = network_layer(original)
    after = network_layer(stripped)
    if before is None or after is None or TCP not in original or TCP not in stripped:
        return [f"pair {index}: not a TCP frame in IPv4 or IPv6"]
    if bytes(original)[:12] != bytes(stripped)[:12]:
        errors.append(f"pair {index}: Ethernet addresses changed")
    tcp_before = original[TCP]
    tcp_after = stripped[TCP]
    for field in SAME_TCP_FIELDS:
        if getattr(tcp_before, field) != getattr(tcp_after, field):
            errors.append(f"pair {index}: TCP {field} changed")
    if tcp_before.options != tcp_after.options:
        errors.append(f"pair {index}: TCP options changed")
    if tcp_payload_bytes(tcp_before) == 0:
        errors.append(f"pair {index}: the ingress segment has no payload")
    if tcp_payload_bytes(tcp_after) != 0:
        errors.append(f"pair {index}: {tcp_payload_bytes(tcp_after)} payload bytes left")
    header = 4 * tcp_after.dataofs
    if isinstance(after, IP):
        if (before.src, before.dst, before.ttl, before.id) != (after.src, after.dst, after.ttl, after.id):
            errors.append(f"pair {index}: IPv4 header fields changed")
        if after.len != 4 * after.ihl + header:
            errors.append(f"pair {index}: IPv4 total length {after.len}, header bytes {4 * after.ihl + header}")
        if after.chksum != recomputed(stripped, IP, "chksum"):
            errors.append(f"pair {index}: IPv4 header checksum {after.chksum:#06x} is wrong")
    else:
        if (before.src, before.dst, before.hlim) != (after.src, after.dst, after.hlim):
            errors.append(f"pair {index}: IPv6 header fields changed")
        if after.plen != len(raw(after.payload)) - len(raw(tcp_after)) + header:
            errors.append(f"pair {index}: IPv6 payload length {after.plen} is wrong")
    if tcp_after.chksum != recomputed(stripped, TCP, "chksum"):
        errors.append(f"pair {index}: TCP checksum {tcp_after.chksum:#06x} is wrong")
    return errors


def main():
    if len(sys.argv) != 2:
        print("usage: check_capture.py CAPTURE")
        return 2
    frames = [Ether(raw(packet)) for packet in PcapReader(sys.argv[1])]
    if not frames or len(frames) % 2:
        print(f"FAIL {len(frames)} frames, expected pairs")
        return 1
    errors = []
    for index in range(len(frames) // 2):
        errors += check_pair(index, frames[2 * index], frames[2 * index + 1])
    for line in errors:
        print(f"FAIL {line}")
    if errors:
        return 1
    print(f"PASS {len(frames) // 2} pairs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
