#!/usr/bin/env python3
"""Egress program and packet generator (Scapy)."""

import argparse
import json
import os
import sys

from scapy.all import IP, TCP, UDP, Dot1Q, Ether, IPv6, Raw
from scapy.contrib.mpls import MPLS

import dtx_layout as L
import gen_programs as G

SCRIPT = "dv/tests/gen/gen_egress.py"
EGRESS_STAGES = 4
HOST_MAC = "02:99:00:00:00:01"
NEXT_HOP_MAC = "02:88:00:00:00:01"

# Action reasons
REASON_TTL = L.RSN_ACTION_FIRST + 0
REASON_PORT_DOWN = L.RSN_ACTION_FIRST + 2
REASON_TO_CPU = L.RSN_ACTION_FIRST + 3

# Parser reject reasons
REJECT_IP_OPTIONS = L.RSN_REJECT_FIRST + 0
REJECT_MPLS_DEPTH = L.RSN_REJECT_FIRST + 1

# Outer headers are never parsed, so their containers are laid out for the actions
OUTER_IPV4 = [("vtos", 0, 2), ("tlen", 2, 2), ("id", 4, 2), ("frag", 6, 2), ("ttl_proto", 8, 2),
              ("csum", 10, 2), ("src", 12, 4), ("dst", 16, 4)]
OUTER_IPV6 = ([("vtf_hi", 0, 2), ("vtf_lo", 2, 2), ("plen", 4, 2), ("nh", 6, 1), ("hl", 7, 1)]
              + [(f"src{i}", 8 + 4 * i, 4) for i in range(4)]
              + [(f"dst{i}", 24 + 4 * i, 4) for i in range(4)])

# Metadata bytes read by the actions and keys
META_PORT = 0
META_SESSION = 2
META_PKT_LEN = 10

# Egress ports and what each does
PORT_KINDS = {1: "vxlan4", 2: "vxlan6", 3: "vlan_push", 4: "vlan_pop", 5: "mpls_push",
              6: "mpls_pop", 7: "mpls_php", 8: "route", 9: "drop", 10: "punt"}
TUNNELS = {1: {"smac": "02:e0:00:00:00:01", "dmac": "02:e0:00:00:01:01", "vni": 0x012345,
               "sport": 0xC001, "src": "198.51.100.1", "dst": "203.0.113.7"},
           2: {"smac": "02:e0:00:00:00:02", "dmac": "02:e0:00:00:01:02", "vni": 0x0ABCDE,
               "sport": 0xC002, "src": "2001:db8:0:e0::11", "dst": "2001:db8:0:e1::22"}}
VLAN_PUSH_TCI = 0x2064
MPLS_PUSH = {"label": 30001, "ttl": 64}
TRUNCATE = {1: 128, 2: 64, 3: 200}
OUTER_TTL = 64
VXLAN_PORT = 4789
GROWTH = 70
TIGHT_GROWTH = 4


class EgressProgram(G.Program):
    """Program whose actions may also set the truncation length."""

    def action(self, stage, name, alu=None, port=None, queue=None, session=None,
               disposition=L.DISP_NONE, reason=0, pred=None, trunc=None):
        action_id = super().action(stage, name, alu, port, queue, session, disposition, reason,
                                   pred)
        self.actions[stage][name]["trunc"] = trunc
        return action_id

    def stage_lines(self, bank):
        lines = []
        for stage in range(EGRESS_STAGES):
            for unit, polynomial in enumerate(G.HASH_POLYNOMIALS):
                lines.append(G.cfg_line(bank, L.CFG_HASH, stage, unit,
                                        L.hash_cfg(polynomial, (1 << 64) - 1)))
        for stage, table in sorted(self.tables.items()):
            selectors = table["key"] + [L.XBAR_ZERO] * (64 - len(table["key"]))
            for part in range(2):
                lines.append(G.cfg_line(bank, L.CFG_XBAR, stage, L.TABLE_EXACT * 2 + part,
                                        L.xbar_slice(selectors[32 * part:32 * part + 32])))
            default = self.actions[stage][table["default"]]["id"]
            lines.append(G.cfg_line(bank, L.CFG_TABLE, stage, L.TABLE_EXACT,
                                    L.table_cfg(1, default, table["data"])))
        for stage, actions in sorted(self.actions.items()):
            for action in actions.values():
                instrs = [L.alu_instr("nop", "imm", 0, 0)] * L.NUM_CONTAINERS
                for name, (op, src, select, imm) in action["alu"].items():
                    if src == "container":
                        select = self.c(select) - G.container_base(self.c(select))
                    instrs[self.c(name)] = L.alu_instr(op, src, select, imm)
                for part in range(7):
                    words = instrs[16 * part:16 * part + 16]
                    lines.append(G.cfg_line(bank, L.CFG_ACTION, stage, action["id"] * 8 + part,
                                            L.pack_array(30, words)))
                meta = L.meta_instr(action["pred"], action["disposition"], action["reason"],
                                    G.meta_spec(action["port"]), G.meta_spec(action["queue"]),
                                    G.meta_spec(action["session"]),
                                    G.meta_spec(action["trunc"]))
                lines.append(G.cfg_line(bank, L.CFG_ACTION, stage, action["id"] * 8 + 7, meta))
        return lines


def mac_words(text):
    octets = G.mac_bytes(text)
    return [(octets[i] << 8) | octets[i + 1] for i in range(0, 6, 2)]


def ip_bytes(text):
    return [int(part) for part in text.split(".")]


def ip6_words(text):
    import ipaddress
    value = int(ipaddress.IPv6Address(text))
    return [(value >> (96 - 32 * i)) & 0xFFFFFFFF for i in range(4)]


def outer_ethernet(tunnel, etype):
    alu = {}
    for prefix, mac in (("dmac", tunnel["dmac"]), ("smac", tunnel["smac"])):
        for index, word in enumerate(mac_words(mac)):
            alu[f"oeth.{prefix}_{index}"] = ("set", "imm", 0, word)
    alu["oeth.etype"] = ("set", "imm", 0, etype)
    return alu


def outer_udp_vxlan(tunnel):
    vni = tunnel["vni"]
    return {"oudp.sport": ("set", "imm", 0, tunnel["sport"]),
            "oudp.dport": ("set", "imm", 0, VXLAN_PORT),
            "oudp.len": ("set", "meta", META_PKT_LEN, 0),
            "oudp.csum": ("set", "imm", 0, 0),
            "vxlan.flags": ("set", "imm", 0, 0x0800),
            "vxlan.rsvd": ("set", "imm", 0, 0),
            "vxlan.vni_hi": ("set", "imm", 0, vni >> 8),
            "vxlan.vni_lo": ("set", "imm", 0, (vni & 0xFF) << 8),
            "ipv4.ttl_proto": ("sub", "imm", 0, 0x0100)}


def build(growth, name):
    prog = EgressProgram(name)
    prog.header("oeth", G.ETH16, [], L.hdr_length(14))
    prog.header("oip4", OUTER_IPV4, [], L.hdr_length(20))
    prog.header("oip6", OUTER_IPV6, [], L.hdr_length(40))
    prog.header("oudp", G.UDP, [], L.hdr_length(8))
    prog.header("vxlan", G.VXLAN, [], L.hdr_length(8))
    prog.header("eth", G.ETH, G.SEL_ETH, L.hdr_length(14), 14)
    prog.header("push", G.VLAN, [], L.hdr_length(4))
    prog.header("vlan0", G.VLAN, G.SEL_VLAN, L.hdr_length(4), 4)
    prog.header("mpls_new", G.MPLS, [], L.hdr_length(4))
    for depth in range(3):
        prog.header(f"mpls{depth}", G.MPLS, G.SEL_MPLS, L.hdr_length(4), 4)
    prog.header("ipv4", G.IPV4_PLAIN, G.SEL_IPV4, L.hdr_length(20), 20)
    prog.header("ipv6", G.IPV6, [], L.hdr_length(40), 40)
    prog.start_state = "eth"

    # Parse graph: Ethernet, one VLAN tag, up to three labels, IPv4 without options or IPv6
    for state in ("eth", "vlan0"):
        if state == "eth":
            prog.edge(state, {0: (G.ETH_TYPES["vlan"], G.FULL)}, "vlan0")
        prog.edge(state, {0: (G.ETH_TYPES["mpls"], G.FULL)}, "mpls0")
        prog.edge(state, {0: (G.ETH_TYPES["ipv4"], G.FULL)}, "ipv4")
        prog.edge(state, {0: (G.ETH_TYPES["ipv6"], G.FULL)}, "ipv6")
        prog.edge(state, {}, accept=True)
    for depth in range(3):
        state = f"mpls{depth}"
        if depth < 2:
            prog.edge(state, {0: (0x0000, 0x0100)}, f"mpls{depth + 1}")
        else:
            prog.edge(state, {0: (0x0000, 0x0100)}, reject=REJECT_MPLS_DEPTH)
        prog.edge(state, {0: (0x0100, 0x0100), 1: (0x4000, 0xF000)}, "ipv4")
        prog.edge(state, {0: (0x0100, 0x0100), 1: (0x6000, 0xF000)}, "ipv6")
        prog.edge(state, {}, accept=True)
    prog.edge("ipv4", {1: (0x4500, G.HIGH_BYTE)}, accept=True)
    prog.edge("ipv4", {}, reject=REJECT_IP_OPTIONS)
    prog.edge("ipv6", {}, accept=True)

    # Checksums: the outer IPv4 header is summed afresh, the inner one updated
    outer = [f"oip4.{field}" for field, _, _ in OUTER_IPV4 if field != "csum"]
    prog.checksums = [(L.CSUM_RECOMPUTE, "oip4.csum", outer), G.ipv4_checksums(prog)]
    prog.first_table = 0x00
    prog.hdr_growth = growth
    prog.punt_reasons = [REJECT_MPLS_DEPTH]

    # Stage 0: the egress port chooses the rewrite
    lengths = L.next_pred(next_true=0x10)
    mirror = L.next_pred(next_true=0x30)
    ttl_check = L.next_pred(L.PRED_COMPARE, prog.c("ipv4.ttl_proto"), compare="lt", imm=0x0100,
                            next_true=0x20, next_false=0x30)
    vxlan4 = TUNNELS[1]
    alu = outer_ethernet(vxlan4, G.ETH_TYPES["ipv4"])
    alu.update({"oip4.vtos": ("set", "imm", 0, 0x4500),
                "oip4.tlen": ("set", "meta", META_PKT_LEN, 0),
                "oip4.id": ("set", "imm", 0, 0),
                "oip4.frag": ("set", "imm", 0, 0x4000),
                "oip4.ttl_proto": ("set", "imm", 0, (OUTER_TTL << 8) | 17),
                "oip4.csum": ("set", "imm", 0, 0),
                "oip4.src": ("set", "data", 0, 0),
                "oip4.dst": ("set", "data", 4, 0)})
    alu.update(outer_udp_vxlan(vxlan4))
    prog.action(0, "vxlan4", alu=alu, pred=lengths)
    vxlan6 = TUNNELS[2]
    src6, dst6 = ip6_words(vxlan6["src"]), ip6_words(vxlan6["dst"])
    if any(word >> 16 for word in src6[1:] + dst6[1:]):
        raise ValueError("outer IPv6 words past the first must fit an immediate")
    alu = outer_ethernet(vxlan6, G.ETH_TYPES["ipv6"])
    alu.update({"oip6.vtf_hi": ("set", "imm", 0, 0x6000),
                "oip6.vtf_lo": ("set", "imm", 0, 0),
                "oip6.plen": ("set", "meta", META_PKT_LEN, 0),
                "oip6.nh": ("set", "imm", 0, 17),
                "oip6.hl": ("set", "imm", 0, OUTER_TTL),
                "oip6.src0": ("set", "data", 0, 0),
                "oip6.dst0": ("set", "data", 4, 0)})
    for index in range(1, 4):
        alu[f"oip6.src{index}"] = ("set", "imm", 0, src6[index])
        alu[f"oip6.dst{index}"] = ("set", "imm", 0, dst6[index])
    alu.update(outer_udp_vxlan(vxlan6))
    prog.action(0, "vxlan6", alu=alu, pred=lengths)
    prog.action(0, "vlan_push", alu={"eth.etype": ("set", "imm", 0, G.ETH_TYPES["vlan"]),
                                     "push.tci": ("set", "data", 0, 0),
                                     "push.type": ("set", "container", "eth.etype", 0)},
                pred=mirror)
    prog.action(0, "vlan_pop", alu={"eth.etype": ("set", "container", "vlan0.type", 0),
                                    "vlan0.tci": ("clr_valid", "imm", 0, 0),
                                    "vlan0.type": ("clr_valid", "imm", 0, 0)}, pred=mirror)
    prog.action(0, "mpls_push", alu={"mpls_new.label": ("set", "data", 0, 0),
                                     "eth.etype": ("set", "imm", 0, G.ETH_TYPES["mpls"])},
                pred=mirror)
    prog.action(0, "mpls_pop", alu={"mpls0.label": ("clr_valid", "imm", 0, 0)}, pred=mirror)
    prog.action(0, "mpls_php", alu={"mpls0.label": ("clr_valid", "imm", 0, 0),
                                    "eth.etype": ("set", "imm", 0, G.ETH_TYPES["ipv4"])},
                pred=mirror)
    prog.action(0, "route", alu={"eth.dmac_hi": ("set", "data", 0, 0),
                                 "eth.dmac_lo": ("set", "data", 4, 0),
                                 "eth.smac_hi": ("set", "container", "eth.dmac_hi", 0),
                                 "eth.smac_lo": ("set", "container", "eth.dmac_lo", 0),
                                 "ipv4.ttl_proto": ("sub", "imm", 0, 0x0100)}, pred=ttl_check)
    prog.action(0, "drop", disposition=L.DISP_DROP, reason=REASON_PORT_DOWN)
    prog.action(0, "punt", disposition=L.DISP_PUNT, reason=REASON_TO_CPU, pred=mirror)
    prog.action(0, "forward", pred=mirror)
    prog.exact_table(0, prog.key_of(f"meta.{META_PORT}"), "forward")
    next_hop = G.mac_bytes(NEXT_HOP_MAC)
    entry_data = {
        "vxlan4": int.from_bytes(bytes(ip_bytes(vxlan4["src"]) + ip_bytes(vxlan4["dst"])), "big"),
        "vxlan6": (src6[0] << 32) | dst6[0],
        "vlan_push": VLAN_PUSH_TCI << 48,
        "mpls_push": ((MPLS_PUSH["label"] << 12) | (1 << 8) | MPLS_PUSH["ttl"]) << 32,
        "route": int.from_bytes(bytes(next_hop + [0, 0]), "big")}
    for port, kind in PORT_KINDS.items():
        prog.entry(0, [port], kind, entry_data.get(kind, 0))

    # Stage 1: outer lengths from the packet length
    prog.action(1, "lengths", alu={"oip4.tlen": ("add", "imm", 0, 20 + 8 + 8),
                                   "oip6.plen": ("add", "imm", 0, 8 + 8),
                                   "oudp.len": ("add", "imm", 0, 8 + 8)}, pred=mirror)
    prog.exact_table(1, [], "lengths")

    # Stage 2: TTL expired
    prog.action(2, "ttl_expired", disposition=L.DISP_DROP, reason=REASON_TTL)
    prog.exact_table(2, [], "ttl_expired")

    # Stage 3: mirror truncation by session
    prog.action(3, "truncate", trunc=("data", 0))
    prog.action(3, "keep")
    prog.exact_table(3, prog.key_of(f"meta.{META_SESSION}"), "keep")
    for session, length in TRUNCATE.items():
        prog.entry(3, [session], "truncate", length << 48)

    prog.flows.update({"ports": {str(p): k for p, k in PORT_KINDS.items()},
                       "tunnels": {str(p): t for p, t in TUNNELS.items()},
                       "vlan_push_tci": VLAN_PUSH_TCI, "mpls_push": MPLS_PUSH,
                       "next_hop": NEXT_HOP_MAC, "truncate": {str(s): n for s, n in
                                                              TRUNCATE.items()},
                       "outer_ttl": OUTER_TTL, "growth": growth,
                       "reasons": {"ttl": REASON_TTL, "port_down": REASON_PORT_DOWN,
                                   "to_cpu": REASON_TO_CPU, "ip_options": REJECT_IP_OPTIONS,
                                   "mpls_depth": REJECT_MPLS_DEPTH}})
    return prog


# Packets. A frame's name starts with its sideband, p<port>q<queue>m<session>, which the
# testbench drives on the first beat.

def payload(length, seed):
    return Raw(bytes((seed * 29 + i * 11) & 0xFF for i in range(max(length, 0))))


def padded(frame, size, seed=0):
    short = size - len(bytes(frame))
    if short < 0:
        raise ValueError(f"frame of {len(bytes(frame))} bytes does not fit {size}")
    return frame / payload(short, seed) if short else frame


def label(port, name, session=0, queue=None):
    queue = port % 8 if queue is None else queue
    return f"p{port}q{queue}m{session}_{name}"


def inner(index, kind="udp4", vlan=False, ttl=64):
    frame = Ether(dst="02:10:00:00:00:%02x" % (index & 0xFF), src=HOST_MAC)
    if vlan:
        frame = frame / Dot1Q(vlan=10 + index)
    if kind.endswith("6"):
        frame = frame / IPv6(src="2001:db8:5::1", dst="2001:db8:6::%x" % (index + 1), hlim=ttl)
    else:
        frame = frame / IP(src="10.1.0.1", dst="10.2.0.%d" % (1 + index % 250), ttl=ttl,
                           id=index)
    if kind.startswith("tcp"):
        return frame / TCP(sport=1024 + index, dport=80, flags="PA")
    return frame / UDP(sport=2048 + index, dport=53)


def mpls_frame(index, depth, ipv6=False):
    frame = Ether(dst="02:10:00:00:01:%02x" % index, src=HOST_MAC, type=0x8847)
    for level in range(depth):
        frame = frame / MPLS(label=500 + 10 * index + level, s=1 if level == depth - 1 else 0,
                             ttl=20 + level)
    ip = IPv6(dst="2001:db8:7::1", hlim=9) if ipv6 else IP(dst="10.7.0.1", ttl=9)
    return frame / ip / UDP(sport=3000 + index)


def directed():
    frames = []
    kinds = ["udp4", "tcp4", "udp6", "tcp6"]

    # Tunnel encapsulation over IPv4 and IPv6
    for port in (1, 2):
        for index in range(8):
            kind = kinds[index % 4]
            frame = padded(inner(index, kind, vlan=index % 3 == 1, ttl=64 - index),
                           64 + 37 * index, index)
            frames.append((label(port, f"{PORT_KINDS[port]}_{index}"), frame))

    # VLAN and MPLS rewrites
    for index in range(4):
        frames.append((label(3, f"vlan_push_{index}"),
                       padded(inner(index, kinds[index % 4]), 64 + 50 * index, index)))
        frames.append((label(4, f"vlan_pop_{index}"),
                       padded(inner(index, kinds[index % 4], vlan=True), 68 + 50 * index, index)))
        frames.append((label(5, f"mpls_push_{index}"),
                       padded(inner(index, "udp4" if index % 2 else "tcp4"), 64 + 60 * index,
                              index)))
        frames.append((label(6, f"mpls_pop_{index}"),
                       padded(mpls_frame(index, 2 + index % 2, ipv6=index == 3), 80 + 30 * index,
                              index)))
        frames.append((label(7, f"mpls_php_{index}"),
                       padded(mpls_frame(index, 1), 72 + 30 * index, index)))

    # Routed with TTL decrement, and a TTL that expires
    for index in range(6):
        frames.append((label(8, f"route_{index}"),
                       padded(inner(index, "tcp4" if index % 2 else "udp4", vlan=index % 3 == 2,
                                    ttl=2 + 40 * index), 64 + 90 * index, index)))
    frames.append((label(8, "ttl1"), padded(inner(1, "udp4", ttl=1), 64)))

    # Unchanged, dropped and punted
    for index in range(4):
        frames.append((label(0, f"forward_{index}"),
                       padded(inner(index, kinds[index % 4], vlan=index % 2 == 1),
                              64 + 100 * index, index)))
        frames.append((label(9, f"port_down_{index}"), padded(inner(index), 64 + 20 * index)))
        frames.append((label(10, f"punt_{index}"),
                       padded(inner(index, kinds[index % 4]), 64 + 30 * index, index)))

    # Mirror copies cut by session, around each truncation length
    for session, length in TRUNCATE.items():
        for offset, port in ((-1, 0), (0, 3), (1, 1), (60, 2)):
            size = max(64, length + offset)
            frames.append((label(port, f"mirror{session}_{size}", session),
                           padded(inner(session, "udp4"), size, session)))
        size = length + 200
        frames.append((label(10, f"punt_cut{session}_{size}", session),
                       padded(inner(session, "udp4"), size, session)))

    # Rejected parses
    frames.append((label(0, "ihl6"), padded(Ether(dst="02:10:00:00:00:01") /
                                            IP(options=[b"\x01" * 4]) / UDP(), 80)))
    frames.append((label(1, "ihl6_tunnel"), padded(Ether(dst="02:10:00:00:00:02") /
                                                   IP(options=[b"\x01" * 4]) / UDP(), 96)))
    frames.append((label(0, "mpls4"), padded(mpls_frame(5, 4), 100)))
    return frames


def line_rate(size):
    """VXLAN frames of one size: over IPv4 only where IPv6 outgrows the output beat rate."""
    frames = []
    for index in range(16):
        port = 1 if size < 128 or index % 2 == 0 else 2
        kind = "tcp4" if index % 2 else "udp4"
        frame = padded(inner(index, kind, vlan=index % 4 == 3), size, index)
        frames.append((label(port, f"size{size}_{index}"), frame))
    return frames


def write_packets(path, frames, title):
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"# Generated by {SCRIPT}, do not edit\n# {title}\n")
        for name, frame in frames:
            handle.write(f"pkt {name} {bytes(frame).hex()}\n")
    print(f"gen_egress: {len(frames)} frames -> {os.path.relpath(path)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "cases"))
    parser.add_argument("--bank", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    G.SCRIPT = SCRIPT
    for name, growth in (("egress", GROWTH), ("egress_tight", TIGHT_GROWTH)):
        prog = build(growth, name)
        path = G.write_program(prog, args.out, args.bank)
        print(f"gen_egress: {name}: {len(prog.entries)} parser entries, "
              f"{len(prog.exact_entries)} exact entries, emit {len(prog.emit)}, growth {growth} "
              f"-> {os.path.relpath(path)}")
    write_packets(os.path.join(args.out, "egress.pkts"), directed(),
                  "directed frames of the egress program")
    for size in (64, 65, 1518):
        write_packets(os.path.join(args.out, f"egress_{size}.pkts"), line_rate(size),
                      f"{size}-byte VXLAN frames of the egress program")
    return 0


if __name__ == "__main__":
    sys.exit(main())
