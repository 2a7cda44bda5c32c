#!/usr/bin/env python3
# =============================================================================
# check_streams.py: benign streams by tshark, flow IDs by zlib
# =============================================================================
"""Checks a testbench capture against the reference model's results.

Usage: check_streams.py CAPTURE EXPECT

CAPTURE is a pcap of the ingress frames in arrival order. EXPECT holds
"S <key> <dir> <hex>" per benign TCP stream direction, the bytes that the
model scanned from stream offset 0 ("-" for none), and "I <flow id> <key>"
per flow ID that the block wrote in a hit block, event or record, with the
41-byte key where the record holds one ("-" otherwise).

tshark's TCP stream follow reconstructs every stream of the capture, and
each benign direction must equal the model's bytes. Every flow ID must be
zlib's crc32 of a key of the capture, and of its own key where one is given.
Exits 1 on any difference and on a missing tool.
"""

import ipaddress
import re
import shutil
import subprocess
import sys
import zlib

from scapy.all import IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPv6, PcapReader

FOLLOW_NODE = re.compile(r'^Node ([01]): \[?([0-9A-Fa-f:.]+)\]?:(\d+)$')


# -----------------------------------------------------------------------------
# Canonical key
# -----------------------------------------------------------------------------

def endpoint(address, port):
    packed = ipaddress.ip_address(address).packed
    return packed.rjust(16, b'\x00') + port.to_bytes(2, 'big')


def make_key(version, source, destination, proto, vlans=(0, 0)):
    """Key bytes of the interface specification with every field selected,
    and the direction of a frame from source to destination."""
    direction = 1 if source > destination else 0
    low, high = (destination, source) if direction else (source, destination)
    tags = (vlans[0] << 12 | vlans[1]).to_bytes(3, 'big')
    key = bytes([version]) + low[:16] + high[:16] + low[16:] + high[16:] + bytes([proto]) + tags
    return key, direction


def frame_key(frame):
    vlans = []
    layer = frame.payload
    while isinstance(layer, (Dot1Q, Dot1AD)):
        vlans.append(layer.vlan)
        layer = layer.payload
    if not isinstance(layer, (IP, IPv6)):
        return None
    l4 = layer.payload
    if not isinstance(l4, (TCP, UDP)):
        return None
    outer = vlans[0] if vlans else 0
    inner = vlans[1] if len(vlans) > 1 else 0
    proto = 6 if isinstance(l4, TCP) else 17
    version = 4 if isinstance(layer, IP) else 6
    return make_key(version, endpoint(layer.src, l4.sport), endpoint(layer.dst, l4.dport),
                    proto, (outer, inner))[0]


# -----------------------------------------------------------------------------
# tshark
# -----------------------------------------------------------------------------

def follow_streams(capture):
    """Returns {(key, dir): bytes} for every TCP stream of the capture."""
    fields = subprocess.run(['tshark', '-r', capture, '-T', 'fields', '-e', 'tcp.stream'],
                            capture_output=True, text=True, check=True).stdout
    numbers = sorted({int(v) for v in fields.split() if v.strip().isdigit()})
    command = ['tshark', '-r', capture, '-q']
    for number in numbers:
        command += ['-z', 'follow,tcp,raw,%d' % number]
    output = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    streams = {}
    nodes = {}
    data = {0: bytearray(), 1: bytearray()}

    def close():
        if len(nodes) == 2:
            version = 6 if ':' in nodes[0][0] else 4
            key, direction = make_key(version, endpoint(*nodes[0]), endpoint(*nodes[1]), 6)
            streams[(key, direction)] = bytes(data[0])
            streams[(key, 1 - direction)] = bytes(data[1])

    for line in output.splitlines():
        if line.startswith('Follow:'):
            nodes, data = {}, {0: bytearray(), 1: bytearray()}
            continue
        match = FOLLOW_NODE.match(line)
        if match:
            nodes[int(match.group(1))] = (match.group(2), int(match.group(3)))
            continue
        if line.startswith('====='):
            close()
            nodes = {}
            continue
        text = line.strip()
        if len(nodes) == 2 and text and re.fullmatch(r'[0-9a-fA-F]+', text):
            data[1 if line.startswith('\t') else 0] += bytes.fromhex(text)
    return streams


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

def main():
    if len(sys.argv) != 3:
        print('usage: check_streams.py CAPTURE EXPECT')
        return 1
    capture, expect = sys.argv[1], sys.argv[2]
    if shutil.which('tshark') is None:
        print('check_streams: tshark not found, streams not checked')
        return 1

    keys = set()
    for frame in PcapReader(capture):
        key = frame_key(Ether(bytes(frame)))
        if key is not None:
            keys.add(key)
    known_ids = {zlib.crc32(key) for key in keys}

    wanted = []
    flow_ids = []
    with open(expect) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] == 'S':
                data = b'' if words[3] == '-' else bytes.fromhex(words[3])
                wanted.append((bytes.fromhex(words[1]), int(words[2]), data))
            elif words and words[0] == 'I':
                flow_ids.append((int(words[1], 16), None if words[2] == '-' else
                                 bytes.fromhex(words[2])))

    errors = 0
    followed = follow_streams(capture)
    for key, direction, data in wanted:
        got = followed.get((key, direction))
        if got is None and not data:
            continue
        if got != data:
            errors += 1
            if errors <= 20:
                print('check_streams: flow %08x dir %d: tshark %s bytes, model %d bytes%s' % (
                    zlib.crc32(key), direction, 'no' if got is None else len(got), len(data),
                    '' if got is None or len(got) != len(data) else ', contents differ'))
    id_errors = 0
    for flow_id, key in flow_ids:
        if flow_id not in known_ids or (key is not None and zlib.crc32(key) != flow_id):
            id_errors += 1
            if id_errors <= 20:
                print('check_streams: flow ID %08x is not the crc32 of %s' % (
                    flow_id, 'any key of the capture' if key is None else 'its key'))
    print('check_streams: %d of %d benign stream directions equal to tshark, '
          '%d of %d flow IDs equal to crc32' % (len(wanted) - errors, len(wanted),
                                                len(flow_ids) - id_errors, len(flow_ids)))
    return 1 if errors or id_errors or not wanted or not flow_ids else 0


if __name__ == '__main__':
    sys.exit(main())
