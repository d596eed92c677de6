#!/usr/bin/env python3
"""Scapy check of egress output packets."""

import argparse
import json
import os
import struct
import sys

from scapy.all import IP, UDP, VXLAN, Dot1Q, Ether, IPv6, Raw
from scapy.utils import checksum

STREAM_PUNT = 2
VLAN_TYPE = 0x8100
MPLS_TYPE = 0x8847
IPV4_TYPE = 0x0800
IPV6_TYPE = 0x86DD
MPLS_DEPTH = 3
VXLAN_PORT = 4789


class Unexpected(Exception):
    """A frame that the program must not send on this stream."""


def etype_at(data, offset):
    return struct.unpack("!H", data[offset:offset + 2])[0]


def walk(data):
    """Return (tagged, labels, L3 offset, L3 type, rejected reason) of an input frame."""
    etype = etype_at(data, 12)
    offset = 14
    tagged = False
    if etype == VLAN_TYPE:
        tagged = True
        etype = etype_at(data, offset + 2)
        offset += 4
    labels = 0
    if etype == MPLS_TYPE:
        while True:
            bottom = data[offset + 2] & 0x01
            labels += 1
            offset += 4
            if bottom:
                version = data[offset] >> 4
                etype = {4: IPV4_TYPE, 6: IPV6_TYPE}.get(version, 0)
                break
            if labels == MPLS_DEPTH:
                return tagged, labels, offset, 0, "mpls_depth"
    if etype == IPV4_TYPE and data[offset] != 0x45:
        return tagged, labels, offset, etype, "ip_options"
    return tagged, labels, offset, etype, None


def ipv4_checksum_ok(header):
    return checksum(bytes(header)) == 0


def decrement_ttl(data, offset):
    """Decrement an IPv4 TTL and sum the header afresh."""
    frame = bytearray(data)
    frame[offset + 8] = (frame[offset + 8] - 1) & 0xFF
    frame[offset + 10:offset + 12] = b"\x00\x00"
    frame[offset + 10:offset + 12] = struct.pack("!H", checksum(bytes(frame[offset:offset + 20])))
    return bytes(frame)


def expected_frame(data, port, session, flows):
    """Return (stream kind, bytes, reason) that the egress program gives an input frame."""
    reasons = flows["reasons"]
    tagged, labels, offset, etype, rejected = walk(data)
    if rejected == "mpls_depth":
        return "punt", data, reasons["mpls_depth"]
    if rejected:
        raise Unexpected(f"parser reject {rejected} must be dropped")

    kind = flows["ports"].get(str(port), "forward")
    inner_ipv4 = etype == IPV4_TYPE
    if kind in ("vxlan4", "vxlan6"):
        tunnel = flows["tunnels"][str(port)]
        inner = decrement_ttl(data, offset) if inner_ipv4 else data
        outer = Ether(dst=tunnel["dmac"], src=tunnel["smac"])
        if kind == "vxlan4":
            outer = outer / IP(src=tunnel["src"], dst=tunnel["dst"], ttl=flows["outer_ttl"], id=0,
                               flags="DF", proto=17)
        else:
            outer = outer / IPv6(src=tunnel["src"], dst=tunnel["dst"], hlim=flows["outer_ttl"],
                                 nh=17)
        outer = outer / UDP(sport=tunnel["sport"], dport=VXLAN_PORT, chksum=0)
        frame = bytes(outer / VXLAN(flags=0x08, vni=tunnel["vni"]) / Raw(inner))
    elif kind == "vlan_push":
        tci = flows["vlan_push_tci"]
        tag = Dot1Q(prio=tci >> 13, id=(tci >> 12) & 1, vlan=tci & 0xFFF, type=etype_at(data, 12))
        frame = data[:12] + struct.pack("!H", VLAN_TYPE) + bytes(tag)[:4] + data[14:]
    elif kind == "vlan_pop":
        if not tagged:
            raise Unexpected("VLAN pop of an untagged frame")
        frame = data[:12] + data[16:18] + data[18:]
    elif kind == "mpls_push":
        if tagged or labels:
            raise Unexpected("MPLS push is sent only untagged, unlabelled frames")
        push = flows["mpls_push"]
        word = (push["label"] << 12) | (1 << 8) | push["ttl"]
        frame = data[:12] + struct.pack("!HI", MPLS_TYPE, word) + data[14:]
    elif kind in ("mpls_pop", "mpls_php"):
        if tagged or not labels:
            raise Unexpected("MPLS pop is sent only untagged, labelled frames")
        frame = data[:14] + data[18:]
        if kind == "mpls_php":
            frame = frame[:12] + struct.pack("!H", IPV4_TYPE) + frame[14:]
    elif kind == "route":
        if not inner_ipv4:
            raise Unexpected("route is sent only IPv4 frames")
        if data[offset + 8] <= 1:
            raise Unexpected("TTL expiry must be dropped")
        frame = bytes.fromhex(flows["next_hop"].replace(":", "")) + data[0:6] + data[12:]
        frame = decrement_ttl(frame, offset)
    elif kind == "drop":
        raise Unexpected("port-down frame must be dropped")
    else:
        frame = data

    limit = flows["truncate"].get(str(session), 0)
    if limit and len(frame) > limit:
        frame = frame[:limit]
    if kind == "punt":
        return "punt", frame, reasons["to_cpu"]
    return "mac", frame, 0


def dissect(out, port, flows):
    """Check the headers of a whole output frame on their own; return the failures."""
    failures = []
    frame = Ether(out)
    kind = flows["ports"].get(str(port), "forward")
    if kind in ("vxlan4", "vxlan6"):
        tunnel = flows["tunnels"][str(port)]
        outer = frame.payload
        if kind == "vxlan4":
            if not isinstance(outer, IP):
                return ["no outer IPv4 header"]
            if outer.len != len(out) - 14:
                failures.append(f"outer IPv4 length {outer.len} for {len(out) - 14} bytes")
            if not ipv4_checksum_ok(out[14:34]):
                failures.append(f"outer IPv4 checksum {outer.chksum:#06x} is wrong")
            if outer.ttl != flows["outer_ttl"] or outer.src != tunnel["src"]:
                failures.append("outer IPv4 TTL or source")
        else:
            if not isinstance(outer, IPv6):
                return ["no outer IPv6 header"]
            if outer.plen != len(out) - 54:
                failures.append(f"outer IPv6 payload length {outer.plen} for {len(out) - 54} bytes")
            if outer.hlim != flows["outer_ttl"]:
                failures.append("outer IPv6 hop limit")
        udp = outer.payload
        if not isinstance(udp, UDP) or udp.dport != VXLAN_PORT:
            return failures + ["no outer UDP header to the VXLAN port"]
        if udp.len != len(bytes(udp)):
            failures.append(f"UDP length {udp.len} for {len(bytes(udp))} bytes")
        if udp.chksum != 0:
            failures.append(f"outer UDP checksum {udp.chksum:#06x}, expected zero")
        vxlan = udp.payload
        if not isinstance(vxlan, VXLAN) or vxlan.vni != tunnel["vni"] or not vxlan.flags & 0x08:
            return failures + ["VXLAN header"]
        inner = bytes(vxlan.payload)
    else:
        inner = out

    # Every IPv4 header that leaves, inner or not, must sum to zero
    _, _, offset, etype, rejected = walk(inner)
    if not rejected and etype == IPV4_TYPE:
        if not ipv4_checksum_ok(inner[offset:offset + 20]):
            failures.append("inner IPv4 checksum is wrong")
    return failures


def check_record(fields, flows):
    stream, src, port, session = int(fields[3]), int(fields[4]), int(fields[6]), int(fields[8])
    reason = int(fields[11])
    data, out = bytes.fromhex(fields[14]), bytes.fromhex(fields[15])
    try:
        kind, frame, expected_reason = expected_frame(data, port, session, flows)
    except Unexpected as error:
        return [f"left on stream {stream}, but {error}"]
    failures = []
    if (kind == "punt") != (stream == STREAM_PUNT):
        failures.append(f"stream {stream}, expected {kind}")
    if kind == "punt" and reason != expected_reason:
        failures.append(f"punt reason {reason}, expected {expected_reason}")
    if kind == "mac" and src < 2 and stream != src:
        failures.append(f"channel {src} frame left on stream {stream}")
    if out != frame:
        where = next((i for i in range(min(len(out), len(frame))) if out[i] != frame[i]),
                     min(len(out), len(frame)))
        failures.append(f"{len(out)} bytes, expected {len(frame)}, first difference at byte {where}")
    limit = flows["truncate"].get(str(session), 0)
    cut = limit and len(out) == limit
    if not failures and not cut:
        failures += dissect(out, port if walk(data)[4] is None else 0, flows)
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps", nargs="+", help="output packet dumps of the testbench")
    parser.add_argument("--cases", default=os.path.join(os.path.dirname(__file__), "..", "tests",
                                                        "cases"))
    args = parser.parse_args()

    flows_by_program = {}
    passed = failed = 0
    for path in args.dumps:
        checked = 0
        truncated = 0
        with open(path, encoding="ascii") as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 16 or fields[0] != "out":
                    continue
                program = fields[2]
                if program not in flows_by_program:
                    with open(os.path.join(args.cases, f"{program}.flows.json"),
                              encoding="ascii") as flows_file:
                        flows_by_program[program] = json.load(flows_file)
                flows = flows_by_program[program]
                checked += 1
                limit = flows["truncate"].get(fields[8], 0)
                if limit and len(fields[15]) // 2 == limit:
                    truncated += 1
                failures = check_record(fields, flows)
                if failures:
                    failed += 1
                    print(f"FAIL {fields[1]} {program} {fields[13]} src {fields[4]} seq {fields[5]}: "
                          + "; ".join(failures))
                else:
                    passed += 1
        print(f"scapy_check_egress: {path}: {checked} packets checked, {truncated} of them cut "
              "by a mirror session and compared without header dissection")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
