#!/usr/bin/env python3
"""Scapy check of output packets."""

import argparse
import copy
import ipaddress
import json
import os
import struct
import sys

from scapy.all import ICMP, IP, TCP, UDP, Ether, IPv6, Raw
from scapy.utils import checksum

STREAM_PUNT = 2
REASON_RUNT = 1
REASON_TRUNCATED = 5
REASON_BAD_LENGTH = 6
REASON_TOO_DEEP = 8
REASON_HDR_BEYOND_256 = 4
REASON_TTL = 32
REASON_NO_ROUTE = 33
REJECT_VLAN_DEPTH = 16
REJECT_IP_VERSION = 17
REJECT_TCP_OPTIONS = 18
REJECT_MPLS_DEPTH = 19
REJECT_INNER_FORMAT = 20
PUNT_REASONS = {7, REASON_NO_ROUTE}
VLAN_TYPES = {"datacenter": (0x8100, 0x88A8), "enterprise": (0x8100,), "tunnel": (0x8100,),
              "deep16": (0x8100,)}
TCP_OPTION_LIMIT = {"datacenter": 8, "enterprise": 4}


class Malformed(Exception):
    """Input that the program's parser must reject, with its reason."""

    def __init__(self, reason):
        super().__init__(reason)
        self.reason = reason


def mac(data):
    return ":".join(f"{b:02x}" for b in data)


def mac_bytes(text):
    return bytes(int(part, 16) for part in text.split(":"))


def need(data, length, reason=REASON_TRUNCATED):
    if len(data) < length:
        raise Malformed(reason)


def split_l2(data, program, limit=16):
    """Return (tags, ethertype, offset of the L3 header)."""
    need(data, 14)
    etype = struct.unpack("!H", data[12:14])[0]
    offset, tags = 14, []
    while etype in VLAN_TYPES[program] and len(tags) < limit:
        need(data, offset + 4)
        tags.append((etype, struct.unpack("!H", data[offset:offset + 2])[0]))
        etype = struct.unpack("!H", data[offset + 2:offset + 4])[0]
        offset += 4
    return tags, etype, offset


def ipv4_header(data, offset, strict_ihl=False):
    need(data, offset + 20 if len(data) > offset + 9 else offset + 10)
    version, ihl = data[offset] >> 4, data[offset] & 0xF
    if version != 4:
        raise Malformed(REJECT_IP_VERSION)
    if strict_ihl and ihl != 5:
        raise Malformed(REJECT_INNER_FORMAT)
    if ihl < 5:
        raise Malformed(REASON_BAD_LENGTH)
    need(data, offset + 4 * ihl)
    return 4 * ihl, data[offset + 9]


def set_ipv4_checksum(frame, offset):
    length = 4 * (frame[offset] & 0xF)
    frame[offset + 10:offset + 12] = b"\x00\x00"
    frame[offset + 10:offset + 12] = struct.pack("!H", checksum(bytes(frame[offset:offset + length])))


def fix_l4_checksum(frame, l3_offset):
    """Recompute a UDP or TCP checksum with Scapy, keeping a zero UDP checksum."""
    packet = Ether(bytes(frame))
    layer = packet.getlayer(IP) or packet.getlayer(IPv6)
    if layer is None:
        return frame
    for kind in (UDP, TCP):
        l4 = packet.getlayer(kind)
        if l4 is None:
            continue
        if kind is UDP and l4.chksum == 0:
            return frame
        del l4.chksum
        return bytearray(bytes(packet))
    return frame


def check_checksums(packet, failures):
    """Every IPv4, UDP and TCP checksum in the frame must verify."""
    layer = packet
    depth = 0
    while layer is not None and not isinstance(layer, (Raw,)):
        if isinstance(layer, IP):
            header = bytes(layer)[:4 * layer.ihl]
            if checksum(header) != 0:
                failures.append(f"IPv4 checksum {layer.chksum:#06x} wrong at depth {depth}")
        if isinstance(layer, (UDP, TCP)) and not (isinstance(layer, UDP) and layer.chksum == 0):
            copy = layer.underlayer.copy()
            stored = layer.chksum
            inner = copy.getlayer(type(layer))
            del inner.chksum
            fresh = type(copy)(bytes(copy)).getlayer(type(layer)).chksum
            if fresh != stored:
                failures.append(f"{layer.name} checksum {stored:#06x}, expected {fresh:#06x}")
        layer = layer.payload if layer.payload else None
        depth += 1


def walk_l4(data, offset, proto, program):
    """Check the L4 header that the program parses."""
    if proto == 6 and program in TCP_OPTION_LIMIT:
        need(data, offset + 13)
        doff = data[offset + 12] >> 4
        if doff > 5 + TCP_OPTION_LIMIT[program]:
            raise Malformed(REJECT_TCP_OPTIONS)
        need(data, offset + 4 * doff)
    elif proto == 17:
        need(data, offset + 8)


class Expectation:
    def __init__(self, frame):
        self.frame = bytearray(frame)
        self.port = 0
        self.queue = 0
        self.session = 0
        self.drop = 0
        self.punt = 0
        self.reason = 0
        self.fields = []
        self.choices = []
        self.metered = False
        self.register = False


def vlan_edit(expect, flows, tags):
    spec = flows["vlan_ports"].get(str(expect.port))
    if spec is None:
        return
    kind, vid = spec
    frame = expect.frame
    if kind == "push":
        old = frame[12:14]
        tpid = b"\x88\xa8" if tags else b"\x81\x00"
        expect.frame = frame[:12] + tpid + struct.pack("!H", vid) + old + frame[14:]
        expect.fields.append(f"pushed VLAN {vid}")
    elif tags and kind == "pop":
        expect.frame = frame[:12] + frame[16:18] + frame[18:]
        expect.fields.append("popped VLAN")
    elif tags and kind == "swap":
        frame[14:16] = struct.pack("!H", vid)
        expect.fields.append(f"swapped VLAN to {vid}")


def expect_routed(data, flows, program):
    """Data-center and enterprise programs."""
    expect = Expectation(data)
    frame = expect.frame
    tags, etype, offset = split_l2(data, program)
    if len(tags) > 2:
        raise Malformed(REJECT_VLAN_DEPTH)
    dmac = mac(data[0:6])
    if etype == 0x0800:
        ihl, proto = ipv4_header(data, offset)
        walk_l4(data, offset + ihl, proto, program)
        if proto == 47 and program == "datacenter":
            need(data, offset + ihl + 4)
            flags, gre_type = struct.unpack("!HH", data[offset + ihl:offset + ihl + 4])
            if flags & 0xB000 == 0x2000 and gre_type == 0x6558:
                need(data, offset + ihl + 8 + 14)
        if proto == 17 and program == "datacenter":
            if struct.unpack("!H", data[offset + ihl + 2:offset + ihl + 4])[0] == 4789:
                need(data, offset + ihl + 16 + 14)
        if proto == 1 and program == "enterprise":
            need(data, offset + ihl + 8)
    elif etype == 0x86DD and program == "enterprise":
        need(data, offset + 40)
        walk_l4(data, offset + 40, data[offset + 6], program)
    elif etype in (0x0806, 0x8035):
        need(data, offset + 28)

    routed = dmac == flows["router_mac"]
    if routed and etype == 0x0800:
        dst = ".".join(str(b) for b in data[offset + 16:offset + 20])
        route = flows["routes"].get(dst)
        if route is None:
            expect.punt, expect.reason = 1, REASON_NO_ROUTE
            return expect
        frame[0:6] = mac_bytes(route["nexthop"])
        frame[6:12] = data[0:6]
        frame[offset + 8] = (frame[offset + 8] - 1) & 0xFF
        expect.port, expect.queue = route["port"], route["queue"]
        expect.fields.append(f"TTL {data[offset + 8]} -> {frame[offset + 8]}")
        src = ".".join(str(b) for b in data[offset + 12:offset + 16])
        if src in flows.get("nat", {}):
            frame[offset + 12:offset + 16] = bytes(int(x) for x in flows["nat"][src].split("."))
            expect.fields.append(f"source NAT {src}")
        set_ipv4_checksum(frame, offset)
        if src in flows.get("nat", {}):
            expect.frame = fix_l4_checksum(frame, offset)
        if frame[offset + 8] == 0:
            expect.drop, expect.reason = 1, REASON_TTL
            return expect
    elif routed and etype == 0x86DD and program == "enterprise":
        route = flows["routes6"].get(bytes(data[offset + 24:offset + 40]).hex())
        if route is None:
            expect.punt, expect.reason = 1, REASON_NO_ROUTE
            return expect
        frame[0:6] = mac_bytes(route["nexthop"])
        frame[6:12] = data[0:6]
        frame[offset + 7] = (frame[offset + 7] - 1) & 0xFF
        expect.port, expect.queue = route["port"], route["queue"]
        if frame[offset + 7] == 0:
            expect.drop, expect.reason = 1, REASON_TTL
            return expect
    elif routed and program == "enterprise":
        expect.punt, expect.reason = 1, REASON_NO_ROUTE
        return expect
    elif routed:
        expect.port = 0xFF
    else:
        expect.port = flows["l2"].get(dmac, 0xFF)
    vlan_edit(expect, flows, tags)
    return expect


def expect_provider(data, flows, program):
    expect = Expectation(data)
    frame = expect.frame
    need(data, 14)
    etype = struct.unpack("!H", data[12:14])[0]
    if etype == 0x8847:
        offset, depth = 14, 0
        while True:
            need(data, offset + 6)
            depth += 1
            if data[offset + 2] & 1:
                break
            if depth == 5:
                raise Malformed(REJECT_MPLS_DEPTH)
            offset += 4
        inner = offset + 4
        if data[inner] >> 4 == 4:
            ipv4_header(data, inner)
        elif data[inner] >> 4 == 6:
            need(data, inner + 40)
        word = struct.unpack("!I", data[14:18])[0]
        label, bottom = word >> 12, word >> 8 & 1
        spec = flows["labels"].get(str(label) + ("s" if bottom else ""))
        if spec is None or (word >> 9) & 7:
            expect.drop, expect.reason = 1, REASON_NO_ROUTE
            return expect
        expect.port = spec["port"]
        if spec["kind"] == "swap":
            new_word = (spec["new"] << 12) | (word & 0xFFF)
            new_word = (new_word - 1) & 0xFFFFFFFF
            frame[14:18] = struct.pack("!I", new_word)
            expect.fields.append(f"label {label} -> {spec['new']}, TTL {word & 0xFF} -> {new_word & 0xFF}")
        else:
            expect.frame = frame[:14] + frame[18:]
            if spec["kind"] == "php4":
                expect.frame[12:14] = b"\x08\x00"
            elif spec["kind"] == "php6":
                expect.frame[12:14] = b"\x86\xdd"
            expect.fields.append(f"{spec['kind']} label {label}")
        return expect
    if etype == 0x0800:
        ipv4_header(data, 14)
        dst = ".".join(str(b) for b in data[30:34])
        fec = flows["fecs"].get(dst)
        if fec is None:
            expect.punt, expect.reason = 1, REASON_NO_ROUTE
            return expect
        frame[22] = (frame[22] - 1) & 0xFF
        set_ipv4_checksum(frame, 14)
        entry = struct.pack("!I", (fec["label"] << 12) | (1 << 8) | 64)
        expect.frame = frame[:12] + b"\x88\x47" + entry + frame[14:]
        expect.port = fec["port"]
        expect.fields.append(f"pushed label {fec['label']}")
        if frame[22] == 0:
            expect.drop, expect.reason = 1, REASON_TTL
        return expect
    if etype == 0x86DD:
        need(data, 54)
        fec = flows["fecs6"].get(bytes(data[22:38]).hex())
        if fec is None:
            expect.punt, expect.reason = 1, REASON_NO_ROUTE
            return expect
        entry = struct.pack("!I", (fec["label"] << 12) | (1 << 8) | 64)
        expect.frame = frame[:12] + b"\x88\x47" + entry + frame[14:]
        expect.port = fec["port"]
        return expect
    expect.punt, expect.reason = 1, REASON_NO_ROUTE
    return expect


def expect_tunnel(data, flows, program):
    expect = Expectation(data)
    frame = expect.frame
    tags, etype, offset = split_l2(data, program, 1)
    vxlan = None
    if etype == 0x0800:
        ihl, proto = ipv4_header(data, offset)
        if ihl != 20:
            raise Malformed(REJECT_INNER_FORMAT)
        l4 = offset + 20
    elif etype == 0x86DD:
        need(data, offset + 40)
        proto, l4 = data[offset + 6], offset + 40
    else:
        proto, l4 = None, offset
    if proto == 17:
        need(data, l4 + 8)
        if struct.unpack("!H", data[l4 + 2:l4 + 4])[0] == 4789:
            need(data, l4 + 16 + 14)
            vxlan = l4 + 8
    if vxlan is None:
        expect.port = flows.get("l2", {}).get(mac(data[0:6]), 0xFF)
        return expect
    inner = vxlan + 8
    inner_tags, inner_type, inner_l3 = split_l2(data[inner:], program, 1)
    inner_l3 += inner
    if inner_type == 0x0800:
        ipv4_header(data, inner_l3, strict_ihl=True)
        if data[inner_l3 + 9] == 6:
            need(data, inner_l3 + 33)
            if data[inner_l3 + 32] >> 4 != 5:
                raise Malformed(REJECT_INNER_FORMAT)
    elif inner_type == 0x86DD:
        need(data, inner_l3 + 40)
    vni = struct.unpack("!I", data[vxlan + 4:vxlan + 8])[0] >> 8
    spec = flows["vnis"].get(str(vni))
    if spec is None:
        expect.drop, expect.reason = 1, REASON_NO_ROUTE
        return expect
    expect.port, expect.queue, expect.session = spec["port"], spec["queue"], spec["session"]
    if inner_type == 0x0800:
        dst = ".".join(str(b) for b in data[inner_l3 + 16:inner_l3 + 20])
        nexthop = flows["inner_routes"].get(dst)
        if nexthop is not None:
            frame[inner:inner + 6] = mac_bytes(nexthop)
            frame[inner + 6:inner + 12] = data[inner:inner + 6]
            frame[inner_l3 + 8] = (frame[inner_l3 + 8] - 1) & 0xFF
            set_ipv4_checksum(frame, inner_l3)
            expect.fields.append(f"inner TTL {data[inner_l3 + 8]} -> {frame[inner_l3 + 8]}")
            udp_sum = struct.unpack("!H", data[l4 + 6:l4 + 8])[0]
            if udp_sum:
                packet = Ether(bytes(frame))
                del packet[UDP].chksum
                expect.frame = bytearray(bytes(packet))
    return expect


def expect_deep(data, flows, program):
    expect = Expectation(data)
    tags, etype, offset = split_l2(data, program)
    if len(tags) > 14 or (len(tags) == 14 and etype == 0x8100):
        raise Malformed(REASON_TOO_DEEP)
    if len(tags) == 14 and etype == 0x0800:
        need(data, offset + 20)
    expect.port = flows["l2"].get(mac(data[0:6]), 0xFF)
    return expect


REASON_ACL_DENY = 34
REASON_ACL_PUNT = 35
REASON_METER_RED = 36
ROUTE_SETS = {"dcfull": (), "dcfull_routes": ("extra_routes4", "extra_routes6"),
              "dcfull_short": ("short_routes4",)}


def longest_match(routes, address):
    """Next hop of the longest route in {"prefix/len": hop} that covers address, or 0."""
    best, hop = -1, 0
    for text, next_hop in routes.items():
        network = ipaddress.ip_network(text)
        if address in network and network.prefixlen > best:
            best, hop = network.prefixlen, next_hop
    return hop


def field_match(data, offset, width, value, care):
    return int.from_bytes(data[offset:offset + width], "big") & care == value & care


def acl_outcomes(data, l3, flows):
    """Possible ACL results: the first rule live in both epochs, or each epoch's first rule."""
    ihl = 4 * (data[l3] & 0xF)
    l4 = l3 + ihl
    proto = data[l3 + 9]
    fields = {"ipv4.vihl": (l3, 1), "ipv4.src": (l3 + 12, 4), "ipv4.dst": (l3 + 16, 4),
              "ipv4.ttl_proto": (l3 + 8, 2)}
    if proto == 6:
        fields["tcp.ports"] = (l4, 4)
    if proto == 17:
        fields["udp.sport"] = (l4, 2)
        fields["udp.dport"] = (l4 + 2, 2)
    outcomes = {}
    for epoch in (0, 1):
        outcomes[epoch] = "permit"
        for _, action, mask, rule in flows["acl"]:
            if not mask >> epoch & 1:
                continue
            hit = True
            for name, (value, care) in rule.items():
                if name not in fields:
                    hit = hit and care == 0
                    continue
                offset, width = fields[name]
                hit = hit and field_match(data, offset, width, value, care)
            if hit:
                outcomes[epoch] = action
                break
    return set(outcomes.values())


def expect_dcfull(data, flows, program):
    """Data-center program with LPM routes, ACL, QoS, meters and registers."""
    expect = Expectation(data)
    frame = expect.frame
    tags, etype, offset = split_l2(data, "datacenter")
    if len(tags) > 2:
        raise Malformed(REJECT_VLAN_DEPTH)
    if etype == 0x0800:
        ihl, proto = ipv4_header(data, offset)
        if proto == 6:
            need(data, offset + ihl + 13)
            doff = data[offset + ihl + 12] >> 4
            if doff > 9:
                raise Malformed(REJECT_TCP_OPTIONS)
            need(data, offset + ihl + 4 * doff)
        elif proto == 17:
            need(data, offset + ihl + 8)
    elif etype == 0x86DD:
        need(data, offset + 40)
        if data[offset + 6] == 6:
            need(data, offset + 40 + 13)
            doff = data[offset + 40 + 12] >> 4
            if doff > 9:
                raise Malformed(REJECT_TCP_OPTIONS)
            need(data, offset + 40 + 4 * doff)
        elif data[offset + 6] == 17:
            need(data, offset + 48)
    elif etype == 0x0806:
        need(data, offset + 28)
    dmac = mac(data[0:6])
    if dmac != flows["router_mac"]:
        expect.port = flows["l2"].get(dmac, 0xFF)
        if etype == 0x0800:
            # Bridged IPv4 still passes the meters and registers
            src = ".".join(str(b) for b in data[offset + 12:offset + 16])
            dst = ".".join(str(b) for b in data[offset + 16:offset + 20])
            expect.choices = [("permit", None)]
            expect.metered = src in flows["metered"]
            expect.register = dst in flows["registers"]
        return expect
    if etype not in (0x0800, 0x86DD):
        expect.punt, expect.reason = 1, REASON_NO_ROUTE
        return expect
    routes = dict(flows["routes4" if etype == 0x0800 else "routes6"])
    for key in ROUTE_SETS[program]:
        if key.endswith("4") == (etype == 0x0800):
            routes.update(flows[key])
    if etype == 0x0800:
        address = ipaddress.ip_address(bytes(data[offset + 16:offset + 20]))
    else:
        address = ipaddress.ip_address(bytes(data[offset + 24:offset + 32]) + bytes(8))
    hop = longest_match(routes, address)
    if hop == 0:
        expect.punt, expect.reason = 1, REASON_NO_ROUTE
        return expect
    frame[0:6] = bytes([0x02, 0x20, 0, 0, hop >> 8, hop & 0xFF])
    frame[6:12] = data[0:6]
    expect.port, expect.queue = 1 + hop % 6, hop % 8
    if etype == 0x86DD:
        frame[offset + 7] = (frame[offset + 7] - 1) & 0xFF
        if frame[offset + 7] == 0:
            expect.drop, expect.reason = 1, REASON_TTL
        return expect
    frame[offset + 8] = (frame[offset + 8] - 1) & 0xFF
    set_ipv4_checksum(frame, offset)
    if frame[offset + 8] == 0:
        expect.drop, expect.reason = 1, REASON_TTL
        return expect
    outcomes = acl_outcomes(frame, offset, flows)
    expect.choices = [(action, None) for action in sorted(outcomes)]
    expect.base_queue = expect.queue
    dst = int.from_bytes(data[offset + 16:offset + 20], "big")
    for (value, care), queue, session in flows["qos"]:
        if dst & care == value:
            expect.queue, expect.session = queue, session
            break
    src = ".".join(str(b) for b in data[offset + 12:offset + 16])
    expect.metered = src in flows["metered"]
    expect.register = ".".join(str(b) for b in data[offset + 16:offset + 20]) in flows["registers"]
    return expect


def expect_edge(data, flows, program):
    """Ethernet then a type-length header whose second byte is its length."""
    expect = Expectation(data)
    expect.port = 3
    need(data, 14)
    if struct.unpack("!H", data[12:14])[0] != 0x88B5:
        return expect
    length = data[15] if len(data) > 15 else 0
    if 14 + max(length, 2) > 256:
        raise Malformed(REASON_HDR_BEYOND_256)
    need(data, 14 + max(length, 2))
    if length < 4:
        raise Malformed(REASON_BAD_LENGTH)
    header = data[14:16] + (data[18:22] if length >= 8 else b"") + (
        data[74:78] if length >= 64 else b"")
    expect.frame = bytearray(data[:14] + header + data[14 + length:])
    return expect


EXPECTERS = {"datacenter": expect_routed, "enterprise": expect_routed,
             "provider": expect_provider, "tunnel": expect_tunnel, "deep16": expect_deep,
             "dcfull": expect_dcfull, "dcfull_routes": expect_dcfull,
             "dcfull_short": expect_dcfull, "edge": expect_edge}


def candidates(expect):
    """Outcomes that depend on the epoch or on stateful memory, each as an expectation."""
    if not expect.choices:
        return [expect]
    options = []
    for action, _ in expect.choices:
        if action in ("deny", "punt"):
            option = copy.deepcopy(expect)
            option.queue, option.session = expect.base_queue, 0
            if action == "deny":
                option.drop, option.reason = 1, REASON_ACL_DENY
            else:
                option.punt, option.reason = 1, REASON_ACL_PUNT
            options.append(option)
            continue
        colors = ["green", "yellow", "red"] if expect.metered else ["green"]
        for color in colors:
            option = copy.deepcopy(expect)
            if color == "yellow":
                option.queue = 7
            elif color == "red":
                option.drop, option.reason = 1, REASON_METER_RED
            options.append(option)
    return options


def compare(expect, stream, port, queue, session, drop, punt, reason, out):
    failures = []
    if punt != expect.punt or (stream == STREAM_PUNT) != bool(expect.punt):
        failures.append(f"punt {punt} on stream {stream}, expected punt {expect.punt}")
    if drop != expect.drop and not expect.punt:
        failures.append(f"drop {drop}, expected {expect.drop}")
    if (expect.drop or expect.punt) and reason != expect.reason:
        failures.append(f"reason {reason}, expected {expect.reason}")
    failed_parse = getattr(expect, "parse_fail", False)
    if not expect.punt and not failed_parse:
        for label, actual, wanted in (("port", int(port), expect.port),
                                      ("queue", int(queue), expect.queue),
                                      ("session", int(session), expect.session)):
            if actual != wanted:
                failures.append(f"egress {label} {actual}, expected {wanted}")
    wanted = bytearray(expect.frame)
    if expect.register and not expect.punt and len(out) >= 12 and len(wanted) >= 12:
        # The low source MAC bytes carry the register value, which the model checks
        wanted[10:12] = out[10:12]
    if bytes(wanted) != out:
        for index in range(min(len(out), len(wanted))):
            if out[index] != wanted[index]:
                failures.append(f"byte {index} is {out[index]:#04x}, expected "
                                f"{wanted[index]:#04x} ({', '.join(expect.fields)})")
                break
        if len(out) != len(wanted):
            failures.append(f"length {len(out)}, expected {len(wanted)}")
    if not failed_parse and len(out) >= 14:
        check_checksums(Ether(out), failures)
    return failures


def check_record(fields, flows_by_program):
    (_, test, program, stream, src, seq, port, queue, session, drop, punt, reason, error, name,
     in_hex, out_hex) = fields
    data, out = bytes.fromhex(in_hex), bytes.fromhex(out_hex)
    flows = flows_by_program[program]
    try:
        if len(data) < 14:
            raise Malformed(REASON_RUNT)
        expect = EXPECTERS[program](data, flows, program)
    except Malformed as error_case:
        expect = Expectation(data)
        expect.reason = error_case.reason
        expect.punt = int(error_case.reason in PUNT_REASONS)
        expect.drop = 1 - expect.punt
        expect.fields.append(f"left unchanged, reason {error_case.reason}")
        expect.parse_fail = True

    stream, drop, punt, reason = int(stream), int(drop), int(punt), int(reason)
    failures = []
    for option in candidates(expect):
        failures = compare(option, stream, port, queue, session, drop, punt, reason, out)
        if not failures:
            break
    return name, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps", nargs="+", help="output packet dumps of the testbench")
    parser.add_argument("--cases", default=os.path.join(os.path.dirname(__file__), "..", "tests",
                                                        "cases"))
    parser.add_argument("--limit", type=int, default=0, help="records per dump, 0 for all")
    args = parser.parse_args()

    flows_by_program = {}
    for name in EXPECTERS:
        source = "dcfull" if name.startswith("dcfull") else name
        with open(os.path.join(args.cases, f"{source}.flows.json"), encoding="ascii") as handle:
            flows_by_program[name] = json.load(handle)

    passed = failed = 0
    for path in args.dumps:
        checked = 0
        with open(path, encoding="ascii") as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 16 or fields[0] != "out":
                    continue
                if args.limit and checked >= args.limit:
                    break
                checked += 1
                name, failures = check_record(fields, flows_by_program)
                if failures:
                    failed += 1
                    print(f"FAIL {fields[1]} {fields[2]} {name} seq {fields[5]}: "
                          + "; ".join(failures))
                else:
                    passed += 1
        print(f"scapy_check: {path}: {checked} packets checked")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
