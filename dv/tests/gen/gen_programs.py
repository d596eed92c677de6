#!/usr/bin/env python3
"""Test program generator."""

import argparse
import json
import os
import random
import sys

import dtx_layout as L

SCRIPT = "dv/tests/gen/gen_programs.py"

HASH_POLYNOMIALS = [0x04C11DB7, 0x1EDC6F41, 0x741B8CD7, 0x814141AB]
ROUTER_MAC = "02:00:00:00:00:fe"

# Action reasons
REASON_TTL = L.RSN_ACTION_FIRST + 0
REASON_NO_ROUTE = L.RSN_ACTION_FIRST + 1

# Parser reject reasons
REJECT_VLAN_DEPTH = L.RSN_REJECT_FIRST + 0
REJECT_IP_VERSION = L.RSN_REJECT_FIRST + 1
REJECT_TCP_OPTIONS = L.RSN_REJECT_FIRST + 2
REJECT_MPLS_DEPTH = L.RSN_REJECT_FIRST + 3
REJECT_INNER_FORMAT = L.RSN_REJECT_FIRST + 4

ETH_TYPES = {"ipv4": 0x0800, "ipv6": 0x86DD, "vlan": 0x8100, "qinq": 0x88A8, "arp": 0x0806,
             "rarp": 0x8035, "mpls": 0x8847, "teb": 0x6558}


def mac_bytes(text):
    return [int(part, 16) for part in text.split(":")]


class Program:
    """Parser program, stage tables, emit order and checksums of one test program."""

    def __init__(self, name):
        self.name = name
        self.containers = {}
        self.free = {1: list(range(0, L.C16_BASE)), 2: list(range(L.C16_BASE, L.C32_BASE)),
                     4: list(range(L.C32_BASE, L.NUM_CONTAINERS))}
        self.states = {}
        self.selects = {}
        self.headers = {}
        self.entries = []
        self.start_state = None
        self.emit = []
        self.checksums = []
        self.tables = {}
        self.actions = {}
        self.exact_entries = []
        self.first_table = L.TABLE_END
        self.hdr_growth = 0
        self.punt_reasons = [L.RSN_NO_MATCH, REASON_NO_ROUTE]
        self.flows = {}

    # Containers and headers
    def alloc(self, name, width):
        if name in self.containers:
            return self.containers[name]
        if not self.free[width]:
            raise RuntimeError(f"{self.name}: out of {8 * width}-bit containers at {name}")
        index = self.free[width].pop(0)
        self.containers[name] = index
        return index

    def c(self, name):
        return self.containers[name]

    def header(self, name, layout, select, length, min_length=0):
        """Declare a header: layout is a list of (field, offset, width) in wire order."""
        extracts = []
        for field, offset, width in layout:
            container = self.alloc(f"{name}.{field}", width)
            extracts.append((container, offset))
            self.emit.append(container)
        self.states[name] = len(self.states) + 1
        self.selects[name] = select
        self.headers[name] = {"extracts": extracts, "length": length, "min": min_length}

    def edge(self, state, matches, target=None, accept=False, reject=None):
        """Add a transition out of state; matches maps select index to (value, care)."""
        self.entries.append((state, matches, target, accept, reject))

    # Stage side
    def action(self, stage, name, alu=None, port=None, queue=None, session=None,
               disposition=L.DISP_NONE, reason=0, pred=None):
        actions = self.actions.setdefault(stage, {})
        actions[name] = {"id": len(actions), "alu": alu or {}, "port": port, "queue": queue,
                         "session": session, "disposition": disposition, "reason": reason,
                         "pred": pred if pred is not None else L.next_pred()}
        return actions[name]["id"]

    def exact_table(self, stage, key, default, default_data=0):
        """Key is a list of crossbar selectors for key bytes 0 to 15."""
        self.tables[stage] = {"key": key, "default": default, "data": default_data}

    def entry(self, stage, key_bytes, action, data=0, mask=3):
        self.exact_entries.append((stage, key_bytes, self.actions[stage][action]["id"], data,
                                   mask))

    def key_of(self, *fields):
        selectors = []
        for field in fields:
            if isinstance(field, tuple):
                name, first, count = field
            else:
                name, first, count = field, 0, None
            if name.startswith("meta."):
                selectors.append(L.XBAR_META_BASE + int(name[5:]))
                continue
            container = self.c(name)
            width = L.container_width(container)
            count = width - first if count is None else count
            base = L.phv_byte(container)
            selectors.extend(base + first + i for i in range(count))
        if len(selectors) > 16:
            raise ValueError("exact key longer than 16 bytes")
        return selectors

    # Encoding
    def parse_lines(self, bank):
        lines = []
        start = self.selects[self.start_state]
        lines.append(cfg_line(bank, L.CFG_GLOBAL, 0, L.GLOBAL_PARSE_START,
                              L.parse_start(self.states[self.start_state], start)))
        lines.append(cfg_line(bank, L.CFG_GLOBAL, 0, L.GLOBAL_FIRST_TABLE, self.first_table))
        lines.append(cfg_line(bank, L.CFG_GLOBAL, 0, L.GLOBAL_HDR_GROWTH, self.hdr_growth))
        for index, (state, matches, target, accept, reject) in enumerate(self.entries):
            header = self.headers[state]
            values = [0, 0, 0, 0]
            cares = [0, 0, 0, 0]
            for field, (value, care) in matches.items():
                values[field] = value & care
                cares[field] = care
            if reject is not None:
                end_code, next_state, next_match = L.PARSE_REJECT, 0, []
            elif accept:
                end_code, next_state, next_match = L.PARSE_ACCEPT, 0, []
            else:
                end_code = L.PARSE_CONTINUE
                next_state = self.states[target]
                next_match = self.selects[target]
            action = L.parse_action(end_code, reject or 0, next_state, header["length"],
                                    header["min"], next_match, header["extracts"])
            lines.append(cfg_line(bank, L.CFG_PARSE_TCAM, 0, index,
                                  L.parse_tcam(self.states[state], values, cares)))
            lines.append(cfg_line(bank, L.CFG_PARSE_ACTION, 0, index, action))
        return lines

    def stage_lines(self, bank):
        lines = []
        for stage in range(8):
            for unit, polynomial in enumerate(HASH_POLYNOMIALS):
                lines.append(cfg_line(bank, L.CFG_HASH, stage, unit,
                                      L.hash_cfg(polynomial, (1 << 64) - 1)))
        for stage, table in sorted(self.tables.items()):
            selectors = table["key"] + [L.XBAR_ZERO] * (64 - len(table["key"]))
            for part in range(2):
                lines.append(cfg_line(bank, L.CFG_XBAR, stage, L.TABLE_EXACT * 2 + part,
                                      L.xbar_slice(selectors[32 * part:32 * part + 32])))
            default = self.actions[stage][table["default"]]["id"]
            lines.append(cfg_line(bank, L.CFG_TABLE, stage, L.TABLE_EXACT,
                                  L.table_cfg(1, default, table["data"])))
        for stage, actions in sorted(self.actions.items()):
            for action in actions.values():
                instrs = [L.alu_instr("nop", "imm", 0, 0)] * L.NUM_CONTAINERS
                for name, (op, src, select, imm) in action["alu"].items():
                    if src == "container":
                        select = self.c(select) - container_base(self.c(select))
                    instrs[self.c(name)] = L.alu_instr(op, src, select, imm)
                for part in range(7):
                    words = instrs[16 * part:16 * part + 16]
                    lines.append(cfg_line(bank, L.CFG_ACTION, stage, action["id"] * 8 + part,
                                          L.pack_array(30, words)))
                meta = L.meta_instr(action["pred"], action["disposition"], action["reason"],
                                    meta_spec(action["port"]), meta_spec(action["queue"]),
                                    meta_spec(action["session"]))
                lines.append(cfg_line(bank, L.CFG_ACTION, stage, action["id"] * 8 + 7, meta))
        return lines

    def deparse_lines(self, bank):
        lines = []
        if len(self.emit) > L.NUM_CONTAINERS:
            raise ValueError("emit program longer than 112 references")
        for part in range(2):
            lines.append(cfg_line(bank, L.CFG_EMIT, 0, part,
                                  L.emit_slice(self.emit[64 * part:64 * part + 64])))
        units = self.checksums + [None] * (4 - len(self.checksums))
        for unit, spec in enumerate(units):
            if spec is None:
                word = L.csum_cfg(L.CSUM_OFF, 0, [])
            else:
                mode, field, covered = spec
                word = L.csum_cfg(mode, self.c(field), [self.c(name) for name in covered])
            lines.append(cfg_line(bank, L.CFG_CSUM, 0, unit, word))
        return lines

    def token_lines(self):
        lines = []
        for tag, (stage, key_bytes, action_id, data, mask) in enumerate(self.exact_entries):
            entry = L.exact_entry(mask, action_id, data, L.key_value(key_bytes))
            lines.append(token_line(stage, L.TOK_EXACT_INSERT, (tag + 1) & 0xFF, 0, entry))
        return lines

    def register_lines(self):
        mask = sum(1 << reason for reason in self.punt_reasons)
        return [f"reg {L.REG_PUNT_MASK_LO:04x} {mask & 0xFFFFFFFF:08x}",
                f"reg {L.REG_PUNT_MASK_HI:04x} {mask >> 32:08x}"]


def container_base(index):
    if index < L.C16_BASE:
        return 0
    if index < L.C32_BASE:
        return L.C16_BASE
    return L.C32_BASE


def meta_spec(spec):
    if spec is None:
        return 0
    kind, value = spec
    return L.meta_op(data_byte=value) if kind == "data" else L.meta_op(value=value)


def cfg_line(bank, target, stage, index, data):
    return f"cfg {bank} {target} {stage} {index} {data:0128x}"


def token_line(stage, op, tag, addr, data):
    return f"tok {stage} {op} {tag} {addr:06x} {data:064x}"


# Header layouts: (field, offset, width in bytes)
ETH = [("dmac_hi", 0, 4), ("dmac_lo", 4, 2), ("smac_hi", 6, 4), ("smac_lo", 10, 2),
       ("etype", 12, 2)]
ETH16 = [("dmac_0", 0, 2), ("dmac_1", 2, 2), ("dmac_2", 4, 2), ("smac_0", 6, 2),
         ("smac_1", 8, 2), ("smac_2", 10, 2), ("etype", 12, 2)]
VLAN = [("tci", 0, 2), ("type", 2, 2)]
IPV4 = ([("vihl", 0, 4), ("idfrag", 4, 4), ("ttl_proto", 8, 2), ("csum", 10, 2),
         ("src", 12, 4), ("dst", 16, 4)] + [(f"opt{i}", 20 + 4 * i, 4) for i in range(10)])
IPV4_PLAIN = IPV4[:6]
IPV6 = ([("vtf", 0, 4), ("plen", 4, 2), ("nh", 6, 1), ("hl", 7, 1)]
        + [(f"src{i}", 8 + 4 * i, 4) for i in range(4)]
        + [(f"dst{i}", 24 + 4 * i, 4) for i in range(4)])
TCP = ([("ports", 0, 4), ("seq", 4, 4), ("ack", 8, 4), ("flags", 12, 2), ("window", 14, 2),
        ("csum", 16, 2), ("urg", 18, 2)] + [(f"opt{i}", 20 + 4 * i, 4) for i in range(8)])
TCP_PLAIN = TCP[:7]
UDP = [("sport", 0, 2), ("dport", 2, 2), ("len", 4, 2), ("csum", 6, 2)]
ICMP = [("type_code", 0, 2), ("csum", 2, 2), ("rest_hi", 4, 2), ("rest_lo", 6, 2)]
ARP = ([("htype", 0, 2), ("ptype", 2, 2), ("hlen", 4, 1), ("plen", 5, 1), ("op", 6, 2)]
       + [(f"word{i}", 8 + 2 * i, 2) for i in range(10)])
GRE = [("flags", 0, 2), ("proto", 2, 2)]
NVGRE = [("key_hi", 0, 2), ("key_lo", 2, 2)]
VXLAN = [("flags", 0, 2), ("rsvd", 2, 2), ("vni_hi", 4, 2), ("vni_lo", 6, 2)]
MPLS = [("label", 0, 4)]

IPV4_LENGTH = L.hdr_length(field_offset=0, mask=0x0F00, shift=8, scale=2)
TCP_LENGTH = L.hdr_length(field_offset=12, mask=0xF000, shift=12, scale=2)

# Select fields: IPv4 protocol and version, IPv6 next header, ports
SEL_ETH = [12]
SEL_VLAN = [2]
SEL_IPV4 = [9, 0]
SEL_IPV6 = [6]
SEL_TCP = [12]
SEL_UDP = [2]
SEL_GRE = [0, 2]
SEL_MPLS = [2, 4]

FULL = 0xFFFF
HIGH_BYTE = 0xFF00


def ip_edges(prog, ipv4, ipv6, l4):
    """IPv4 and IPv6 edges to the L4 headers that the program parses."""
    for proto, target in l4:
        prog.edge(ipv4, {0: (proto << 8, HIGH_BYTE), 1: (0x4000, 0xF000)}, target)
    prog.edge(ipv4, {1: (0x4000, 0xF000)}, accept=True)
    prog.edge(ipv4, {}, reject=REJECT_IP_VERSION)
    if ipv6:
        for proto, target in l4:
            prog.edge(ipv6, {0: (proto << 8, HIGH_BYTE)}, target)
        prog.edge(ipv6, {}, accept=True)


def tcp_edges(prog, tcp, options):
    """Reject data offsets whose options exceed the extracted option words."""
    for offset in range(6 + options, 16):
        prog.edge(tcp, {0: (offset << 12, 0xF000)}, reject=REJECT_TCP_OPTIONS)
    prog.edge(tcp, {}, accept=True)


def l2_l3_pipeline(prog, rng, ipv6, nat):
    """Stage tables shared by the data-center and enterprise programs."""
    router = mac_bytes(ROUTER_MAC)
    ipv4_valid = L.next_pred(L.PRED_VALID_BIT, prog.c("ipv4.vihl"), next_true=0x10,
                             next_false=0x20 if ipv6 else 0x40)
    to_vlan = L.next_pred(next_true=0x40)
    prog.first_table = 0x00

    # Stage 0: L2 on the destination MAC
    prog.action(0, "to_l3", pred=ipv4_valid)
    prog.action(0, "l2_forward", port=("data", 6), pred=to_vlan)
    prog.action(0, "flood", port=("imm", 0xFF), pred=to_vlan)
    prog.exact_table(0, prog.key_of("eth.dmac_hi", "eth.dmac_lo"), "flood")
    prog.entry(0, router, "to_l3")
    l2 = {}
    for index in range(12):
        mac = [0x02, 0x10, 0x00, 0x00, index >> 8, index & 0xFF]
        port = 1 + rng.randrange(6)
        prog.entry(0, mac, "l2_forward", port << 8)
        l2[":".join(f"{b:02x}" for b in mac)] = port

    # Stage 1: IPv4 routes with TTL decrement
    ttl_check = L.next_pred(L.PRED_COMPARE, prog.c("ipv4.ttl_proto"), compare="lt", imm=0x0100,
                            next_true=0x70, next_false=0x30 if nat else 0x40)
    route_alu = {"eth.dmac_hi": ("set", "data", 0, 0), "eth.dmac_lo": ("set", "data", 4, 0),
                 "eth.smac_hi": ("set", "container", "eth.dmac_hi", 0),
                 "eth.smac_lo": ("set", "container", "eth.dmac_lo", 0),
                 "ipv4.ttl_proto": ("sub", "imm", 0, 0x0100)}
    prog.action(1, "route", alu=route_alu, port=("data", 6), queue=("data", 7), pred=ttl_check)
    prog.action(1, "no_route", disposition=L.DISP_PUNT, reason=REASON_NO_ROUTE)
    prog.exact_table(1, prog.key_of("ipv4.dst"), "no_route")
    routes = {}
    for index in range(16):
        dst = [10, 1 + index % 4, index, 1 + rng.randrange(250)]
        nexthop = [0x02, 0x20, 0x00, 0x00, 0x00, index]
        port, queue = 1 + rng.randrange(6), rng.randrange(8)
        data = int.from_bytes(bytes(nexthop + [port, queue]), "big")
        prog.entry(1, dst, "route", data)
        routes[".".join(map(str, dst))] = {"nexthop": ":".join(f"{b:02x}" for b in nexthop),
                                           "port": port, "queue": queue}

    # Stage 2: IPv6 routes with hop-limit decrement
    routes6 = {}
    if ipv6:
        hl_check = L.next_pred(L.PRED_COMPARE, prog.c("ipv6.hl"), compare="eq", imm=0,
                               next_true=0x70, next_false=0x40)
        route6_alu = dict(route_alu)
        del route6_alu["ipv4.ttl_proto"]
        route6_alu["ipv6.hl"] = ("sub", "imm", 0, 1)
        prog.action(2, "route6", alu=route6_alu, port=("data", 6), queue=("data", 7),
                    pred=hl_check)
        prog.action(2, "no_route6", disposition=L.DISP_PUNT, reason=REASON_NO_ROUTE)
        prog.exact_table(2, prog.key_of("ipv6.dst0", "ipv6.dst1", "ipv6.dst2", "ipv6.dst3"),
                         "no_route6")
        for index in range(8):
            dst = [0x20, 0x01, 0x0d, 0xb8, 0, index] + [0] * 9 + [1 + rng.randrange(250)]
            nexthop = [0x02, 0x30, 0x00, 0x00, 0x00, index]
            port, queue = 1 + rng.randrange(6), rng.randrange(8)
            prog.entry(2, dst, "route6", int.from_bytes(bytes(nexthop + [port, queue]), "big"))
            routes6[bytes(dst).hex()] = {"nexthop": ":".join(f"{b:02x}" for b in nexthop),
                                         "port": port, "queue": queue}

    # Stage 3: source NAT with L4 checksum updates
    nat_map = {}
    if nat:
        prog.action(3, "snat", alu={"ipv4.src": ("set", "data", 0, 0)}, pred=to_vlan)
        prog.action(3, "keep", pred=to_vlan)
        prog.exact_table(3, prog.key_of("ipv4.src"), "keep")
        for index in range(4):
            src = [192, 168, 1, 10 + index]
            new = [100, 64, 0, 10 + index]
            prog.entry(3, src, "snat", int.from_bytes(bytes(new + [0] * 4), "big"))
            nat_map[".".join(map(str, src))] = ".".join(map(str, new))

    # Stage 4: split tagged from untagged frames
    tagged = L.next_pred(L.PRED_VALID_BIT, prog.c("vlan0.tci"), next_true=0x60,
                         next_false=0x50)
    prog.action(4, "classify", pred=tagged)
    prog.exact_table(4, [], "classify")

    # Stages 5 and 6: VLAN push, pop and swap by egress port
    push = {"eth.etype": ("set", "imm", 0, 0x8100), "push.tci": ("set", "data", 0, 0),
            "push.type": ("set", "container", "eth.etype", 0)}
    prog.action(5, "push", alu=push)
    prog.action(5, "keep")
    prog.exact_table(5, prog.key_of("meta.0"), "keep")
    prog.action(6, "push", alu=dict(push, **{"eth.etype": ("set", "imm", 0, 0x88A8)}))
    prog.action(6, "pop", alu={"eth.etype": ("set", "container", "vlan0.type", 0),
                               "vlan0.tci": ("clr_valid", "imm", 0, 0),
                               "vlan0.type": ("clr_valid", "imm", 0, 0)})
    prog.action(6, "swap", alu={"vlan0.tci": ("set", "data", 0, 0)})
    prog.action(6, "keep")
    prog.exact_table(6, prog.key_of("meta.0"), "keep")
    vlan_ports = {1: ("push", 101), 2: ("pop", 0), 3: ("swap", 303)}
    for port, (kind, vid) in vlan_ports.items():
        if kind == "push":
            prog.entry(5, [port], "push", vid << 48)
        prog.entry(6, [port], kind, vid << 48)

    # Stage 7: TTL expired
    prog.action(7, "ttl_expired", disposition=L.DISP_DROP, reason=REASON_TTL)
    prog.exact_table(7, [], "ttl_expired")

    prog.hdr_growth = 8
    prog.flows.update({"router_mac": ROUTER_MAC, "l2": l2, "routes": routes,
                       "routes6": routes6, "nat": nat_map,
                       "vlan_ports": {str(p): list(v) for p, v in vlan_ports.items()}})


def ipv4_checksums(prog, prefix="ipv4"):
    covered = [f"{prefix}.{field}" for field, _, _ in IPV4 if field != "csum"
               and f"{prefix}.{field}" in prog.containers]
    return (L.CSUM_INCREMENTAL, f"{prefix}.csum", covered)


def data_center(rng):
    prog = Program("datacenter")
    prog.header("eth", ETH, SEL_ETH, L.hdr_length(14), 14)
    prog.header("push", VLAN, [], L.hdr_length(4))
    prog.header("vlan0", VLAN, SEL_VLAN, L.hdr_length(4), 4)
    prog.header("vlan1", VLAN, SEL_VLAN, L.hdr_length(4), 4)
    prog.header("arp", ARP, [], L.hdr_length(28), 28)
    prog.header("ipv4", IPV4, SEL_IPV4, IPV4_LENGTH, 20)
    prog.header("gre", GRE, SEL_GRE, L.hdr_length(4), 4)
    prog.header("nvgre", NVGRE, [], L.hdr_length(4), 4)
    prog.header("tcp", TCP, SEL_TCP, TCP_LENGTH, 20)
    prog.header("udp", UDP, SEL_UDP, L.hdr_length(8), 8)
    prog.header("vxlan", VXLAN, [], L.hdr_length(8), 8)
    prog.header("inner", ETH16, [], L.hdr_length(14), 14)
    prog.start_state = "eth"

    for name, target in (("ipv4", "ipv4"), ("vlan", "vlan0"), ("qinq", "vlan0"),
                         ("arp", "arp"), ("rarp", "arp")):
        prog.edge("eth", {0: (ETH_TYPES[name], FULL)}, target)
    prog.edge("eth", {}, accept=True)
    for vlan, inner in (("vlan0", "vlan1"), ("vlan1", None)):
        if inner:
            prog.edge(vlan, {0: (0x8100, FULL)}, inner)
        else:
            prog.edge(vlan, {0: (0x8100, FULL)}, reject=REJECT_VLAN_DEPTH)
        prog.edge(vlan, {0: (ETH_TYPES["ipv4"], FULL)}, "ipv4")
        prog.edge(vlan, {0: (ETH_TYPES["arp"], FULL)}, "arp")
        prog.edge(vlan, {}, accept=True)
    prog.edge("arp", {}, accept=True)
    ip_edges(prog, "ipv4", None, [(6, "tcp"), (17, "udp"), (47, "gre")])
    tcp_edges(prog, "tcp", 8)
    prog.edge("udp", {0: (4789, FULL)}, "vxlan")
    prog.edge("udp", {}, accept=True)
    prog.edge("gre", {0: (0x2000, 0xB000), 1: (ETH_TYPES["teb"], FULL)}, "nvgre")
    prog.edge("gre", {}, accept=True)
    prog.edge("nvgre", {}, "inner")
    prog.edge("vxlan", {}, "inner")
    prog.edge("inner", {}, accept=True)

    prog.checksums = [ipv4_checksums(prog)]
    l2_l3_pipeline(prog, rng, ipv6=False, nat=False)
    return prog


def enterprise(rng):
    prog = Program("enterprise")
    prog.header("eth", ETH, SEL_ETH, L.hdr_length(14), 14)
    prog.header("push", VLAN, [], L.hdr_length(4))
    prog.header("vlan0", VLAN, SEL_VLAN, L.hdr_length(4), 4)
    prog.header("vlan1", VLAN, SEL_VLAN, L.hdr_length(4), 4)
    prog.header("arp", ARP, [], L.hdr_length(28), 28)
    prog.header("ipv4", IPV4, SEL_IPV4, IPV4_LENGTH, 20)
    prog.header("ipv6", IPV6, SEL_IPV6, L.hdr_length(40), 40)
    prog.header("tcp", TCP[:11], SEL_TCP, TCP_LENGTH, 20)
    prog.header("udp", UDP, [], L.hdr_length(8), 8)
    prog.header("icmp", ICMP, [], L.hdr_length(8), 8)
    prog.start_state = "eth"

    for name, target in (("ipv4", "ipv4"), ("ipv6", "ipv6"), ("vlan", "vlan0"),
                         ("arp", "arp"), ("rarp", "arp")):
        prog.edge("eth", {0: (ETH_TYPES[name], FULL)}, target)
    prog.edge("eth", {}, accept=True)
    for vlan, inner in (("vlan0", "vlan1"), ("vlan1", None)):
        if inner:
            prog.edge(vlan, {0: (0x8100, FULL)}, inner)
        else:
            prog.edge(vlan, {0: (0x8100, FULL)}, reject=REJECT_VLAN_DEPTH)
        for name in ("ipv4", "ipv6", "arp"):
            prog.edge(vlan, {0: (ETH_TYPES[name], FULL)}, name)
        prog.edge(vlan, {}, accept=True)
    prog.edge("arp", {}, accept=True)
    ip_edges(prog, "ipv4", "ipv6", [(6, "tcp"), (17, "udp"), (1, "icmp")])
    tcp_edges(prog, "tcp", 4)
    prog.edge("udp", {}, accept=True)
    prog.edge("icmp", {}, accept=True)

    pseudo = ["ipv4.src", "ipv4.dst"]
    prog.checksums = [ipv4_checksums(prog), (L.CSUM_UDP, "udp.csum", pseudo),
                      (L.CSUM_INCREMENTAL, "tcp.csum", pseudo)]
    l2_l3_pipeline(prog, rng, ipv6=True, nat=True)
    return prog


def service_provider(rng):
    prog = Program("provider")
    prog.header("eth", ETH, SEL_ETH, L.hdr_length(14), 14)
    prog.header("mpls_new", MPLS, [], L.hdr_length(4))
    for depth in range(5):
        prog.header(f"mpls{depth}", MPLS, SEL_MPLS, L.hdr_length(4), 4)
    prog.header("ipv4", IPV4, SEL_IPV4, IPV4_LENGTH, 20)
    prog.header("ipv6", IPV6, [], L.hdr_length(40), 40)
    prog.start_state = "eth"

    prog.edge("eth", {0: (ETH_TYPES["mpls"], FULL)}, "mpls0")
    prog.edge("eth", {0: (ETH_TYPES["ipv4"], FULL)}, "ipv4")
    prog.edge("eth", {0: (ETH_TYPES["ipv6"], FULL)}, "ipv6")
    prog.edge("eth", {}, accept=True)
    for depth in range(5):
        state = f"mpls{depth}"
        if depth < 4:
            prog.edge(state, {0: (0x0000, 0x0100)}, f"mpls{depth + 1}")
        else:
            prog.edge(state, {0: (0x0000, 0x0100)}, reject=REJECT_MPLS_DEPTH)
        prog.edge(state, {0: (0x0100, 0x0100), 1: (0x4000, 0xF000)}, "ipv4")
        prog.edge(state, {0: (0x0100, 0x0100), 1: (0x6000, 0xF000)}, "ipv6")
        prog.edge(state, {}, accept=True)
    prog.edge("ipv4", {1: (0x4000, 0xF000)}, accept=True)
    prog.edge("ipv4", {}, reject=REJECT_IP_VERSION)
    prog.edge("ipv6", {}, accept=True)
    prog.checksums = [ipv4_checksums(prog)]
    prog.first_table = 0x00
    prog.hdr_growth = 4

    # Stage 0: labelled or not
    prog.action(0, "classify", pred=L.next_pred(L.PRED_VALID_BIT, prog.c("mpls0.label"),
                                                next_true=0x10, next_false=0x20))
    prog.exact_table(0, [], "classify")

    # Stage 1: label swap with TTL decrement, pop, penultimate hop pop
    prog.action(1, "swap", alu={"mpls0.label": ("sub", "data", 0, 0)}, port=("data", 6))
    prog.action(1, "pop", alu={"mpls0.label": ("clr_valid", "imm", 0, 0)}, port=("data", 6))
    prog.action(1, "php4", alu={"mpls0.label": ("clr_valid", "imm", 0, 0),
                                "eth.etype": ("set", "imm", 0, 0x0800)}, port=("data", 6))
    prog.action(1, "php6", alu={"mpls0.label": ("clr_valid", "imm", 0, 0),
                                "eth.etype": ("set", "imm", 0, 0x86DD)}, port=("data", 6))
    prog.action(1, "unknown_label", disposition=L.DISP_DROP, reason=REASON_NO_ROUTE)
    prog.exact_table(1, prog.key_of(("mpls0.label", 0, 3)), "unknown_label")
    labels = {}
    for index in range(16):
        label = 1000 + 16 * index
        bottom = index % 2
        if bottom:
            kind = ["swap", "php4", "php6"][(index // 2) % 3]
        else:
            kind = ["swap", "pop"][(index // 2) % 2]
        port = 1 + rng.randrange(6)
        key = [(label >> 12) & 0xFF, (label >> 4) & 0xFF, ((label & 0xF) << 4) | bottom]
        if kind == "swap":
            new_label = 5000 + index
            delta = ((((label - new_label) << 12) + 1) & 0xFFFFFFFF) << 32
            prog.entry(1, key, "swap", delta | (port << 8))
            labels[str(label) + ("s" if bottom else "")] = {"kind": kind, "port": port,
                                                            "new": new_label}
        else:
            prog.entry(1, key, kind, port << 8)
            labels[str(label) + ("s" if bottom else "")] = {"kind": kind, "port": port}

    # Stage 2: IPv4 or IPv6
    prog.action(2, "classify", pred=L.next_pred(L.PRED_VALID_BIT, prog.c("ipv4.vihl"),
                                                next_true=0x30, next_false=0x40))
    prog.exact_table(2, [], "classify")

    # Stages 3 and 4: push a label onto IP by FEC
    ttl_check = L.next_pred(L.PRED_COMPARE, prog.c("ipv4.ttl_proto"), compare="lt", imm=0x0100,
                            next_true=0x70, next_false=L.TABLE_END)
    prog.action(3, "push", alu={"mpls_new.label": ("set", "data", 0, 0),
                                "eth.etype": ("set", "imm", 0, 0x8847),
                                "ipv4.ttl_proto": ("sub", "imm", 0, 0x0100)},
                port=("data", 6), pred=ttl_check)
    prog.action(3, "no_route", disposition=L.DISP_PUNT, reason=REASON_NO_ROUTE)
    prog.exact_table(3, prog.key_of("ipv4.dst"), "no_route")
    prog.action(4, "push", alu={"mpls_new.label": ("set", "data", 0, 0),
                                "eth.etype": ("set", "imm", 0, 0x8847)}, port=("data", 6))
    prog.action(4, "no_route", disposition=L.DISP_PUNT, reason=REASON_NO_ROUTE)
    prog.exact_table(4, prog.key_of("ipv6.src0", "ipv6.src1", "ipv6.src2", "ipv6.src3"),
                     "no_route")
    fecs, fecs6 = {}, {}
    for index in range(12):
        label = 20000 + index
        port = 1 + rng.randrange(6)
        entry = (label << 12) | (1 << 8) | 64
        dst = [172, 16, index, 1 + rng.randrange(250)]
        prog.entry(3, dst, "push", (entry << 32) | (port << 8))
        fecs[".".join(map(str, dst))] = {"label": label, "port": port}
        src6 = [0x20, 0x01, 0x0d, 0xb8, 0xff, index] + [0] * 9 + [1 + rng.randrange(250)]
        prog.entry(4, src6, "push", (entry << 32) | (port << 8))
        fecs6[bytes(src6).hex()] = {"label": label, "port": port}

    # Stage 7: TTL expired
    prog.action(7, "ttl_expired", disposition=L.DISP_DROP, reason=REASON_TTL)
    prog.exact_table(7, [], "ttl_expired")
    prog.flows.update({"labels": labels, "fecs": fecs, "fecs6": fecs6})
    return prog


def tunnel(rng):
    prog = Program("tunnel")
    prog.header("eth", ETH, SEL_ETH, L.hdr_length(14), 14)
    prog.header("vlan0", VLAN, SEL_VLAN, L.hdr_length(4), 4)
    prog.header("ipv4", IPV4_PLAIN, SEL_IPV4, L.hdr_length(20), 20)
    prog.header("ipv6", IPV6, SEL_IPV6, L.hdr_length(40), 40)
    prog.header("udp", UDP, SEL_UDP, L.hdr_length(8), 8)
    prog.header("vxlan", VXLAN, [], L.hdr_length(8), 8)
    prog.header("inner", ETH16, SEL_ETH, L.hdr_length(14), 14)
    prog.header("ivlan", VLAN, SEL_VLAN, L.hdr_length(4), 4)
    prog.header("iipv4", IPV4_PLAIN, SEL_IPV4, L.hdr_length(20), 20)
    prog.header("iipv6", IPV6, SEL_IPV6, L.hdr_length(40), 40)
    prog.header("itcp", TCP_PLAIN, SEL_TCP, L.hdr_length(20), 20)
    prog.header("iudp", UDP, [], L.hdr_length(8), 8)
    prog.start_state = "eth"

    # Outer headers: options are not carried, so IHL must be five
    prog.edge("eth", {0: (ETH_TYPES["vlan"], FULL)}, "vlan0")
    prog.edge("eth", {0: (ETH_TYPES["ipv4"], FULL)}, "ipv4")
    prog.edge("eth", {0: (ETH_TYPES["ipv6"], FULL)}, "ipv6")
    prog.edge("eth", {}, accept=True)
    prog.edge("vlan0", {0: (ETH_TYPES["ipv4"], FULL)}, "ipv4")
    prog.edge("vlan0", {0: (ETH_TYPES["ipv6"], FULL)}, "ipv6")
    prog.edge("vlan0", {}, accept=True)
    prog.edge("ipv4", {0: (0x1100, HIGH_BYTE), 1: (0x4500, HIGH_BYTE)}, "udp")
    prog.edge("ipv4", {1: (0x4500, HIGH_BYTE)}, accept=True)
    prog.edge("ipv4", {}, reject=REJECT_INNER_FORMAT)
    prog.edge("ipv6", {0: (0x1100, HIGH_BYTE)}, "udp")
    prog.edge("ipv6", {}, accept=True)
    prog.edge("udp", {0: (4789, FULL)}, "vxlan")
    prog.edge("udp", {}, accept=True)
    prog.edge("vxlan", {}, "inner")
    prog.edge("inner", {0: (ETH_TYPES["vlan"], FULL)}, "ivlan")
    prog.edge("inner", {0: (ETH_TYPES["ipv4"], FULL)}, "iipv4")
    prog.edge("inner", {0: (ETH_TYPES["ipv6"], FULL)}, "iipv6")
    prog.edge("inner", {}, accept=True)
    prog.edge("ivlan", {0: (ETH_TYPES["ipv4"], FULL)}, "iipv4")
    prog.edge("ivlan", {0: (ETH_TYPES["ipv6"], FULL)}, "iipv6")
    prog.edge("ivlan", {}, accept=True)
    for ip in ("iipv4", "iipv6"):
        version = {1: (0x4500, HIGH_BYTE)} if ip == "iipv4" else {}
        prog.edge(ip, {**version, 0: (0x0600, HIGH_BYTE)}, "itcp")
        prog.edge(ip, {**version, 0: (0x1100, HIGH_BYTE)}, "iudp")
        if ip == "iipv4":
            prog.edge(ip, version, accept=True)
            prog.edge(ip, {}, reject=REJECT_INNER_FORMAT)
        else:
            prog.edge(ip, {}, accept=True)
    prog.edge("itcp", {0: (0x5000, 0xF000)}, accept=True)
    prog.edge("itcp", {}, reject=REJECT_INNER_FORMAT)
    prog.edge("iudp", {}, accept=True)

    # The inner IPv4 header sums to 0xFFFF before and after its own update, so the outer UDP
    # checksum only needs the inner MAC addresses.
    inner_macs = [f"inner.{field}" for field, _, _ in ETH16[:6]]
    prog.checksums = [ipv4_checksums(prog), ipv4_checksums(prog, "iipv4"),
                      (L.CSUM_UDP, "udp.csum", inner_macs)]
    prog.first_table = 0x00
    prog.hdr_growth = 0

    # Stage 0: tunnelled or not
    prog.action(0, "classify", pred=L.next_pred(L.PRED_VALID_BIT, prog.c("vxlan.flags"),
                                                next_true=0x10, next_false=0x30))
    prog.exact_table(0, [], "classify")

    # Stage 1: VNI to port, queue and mirror session
    inner_v4 = L.next_pred(L.PRED_VALID_BIT, prog.c("iipv4.vihl"), next_true=0x20)
    prog.action(1, "vni", port=("data", 5), queue=("data", 6), session=("data", 7),
                pred=inner_v4)
    prog.action(1, "unknown_vni", disposition=L.DISP_DROP, reason=REASON_NO_ROUTE)
    prog.exact_table(1, prog.key_of("vxlan.vni_hi", ("vxlan.vni_lo", 0, 1)), "unknown_vni")
    vnis = {}
    for index in range(8):
        vni = 0x1000 + 17 * index
        port, queue, session = 1 + rng.randrange(6), rng.randrange(8), rng.randrange(4)
        prog.entry(1, [vni >> 16, (vni >> 8) & 0xFF, vni & 0xFF], "vni",
                   (port << 16) | (queue << 8) | session)
        vnis[str(vni)] = {"port": port, "queue": queue, "session": session}

    # Stage 2: inner IPv4 route with TTL decrement
    route = {"inner.dmac_0": ("set", "data", 0, 0), "inner.dmac_1": ("set", "data", 2, 0),
             "inner.dmac_2": ("set", "data", 4, 0),
             "inner.smac_0": ("set", "container", "inner.dmac_0", 0),
             "inner.smac_1": ("set", "container", "inner.dmac_1", 0),
             "inner.smac_2": ("set", "container", "inner.dmac_2", 0),
             "iipv4.ttl_proto": ("sub", "imm", 0, 0x0100)}
    prog.action(2, "route", alu=route)
    prog.action(2, "keep")
    prog.exact_table(2, prog.key_of("iipv4.dst"), "keep")
    inner_routes = {}
    for index in range(8):
        dst = [192, 0, 2, 1 + 16 * index]
        nexthop = [0x02, 0x40, 0x00, 0x00, 0x00, index]
        prog.entry(2, dst, "route", int.from_bytes(bytes(nexthop + [0, 0]), "big"))
        inner_routes[".".join(map(str, dst))] = ":".join(f"{b:02x}" for b in nexthop)

    # Stage 3: outer L2 for untunnelled frames
    prog.action(3, "l2_forward", port=("data", 6))
    prog.action(3, "flood", port=("imm", 0xFF))
    prog.exact_table(3, prog.key_of("eth.dmac_hi", "eth.dmac_lo"), "flood")
    prog.flows.update({"vnis": vnis, "inner_routes": inner_routes})
    return prog


def deep_vlan(rng):
    prog = Program("deep16")
    prog.header("eth", ETH, SEL_ETH, L.hdr_length(14), 14)
    for depth in range(14):
        prog.header(f"vlan{depth}", VLAN, SEL_VLAN, L.hdr_length(4), 4)
    prog.header("ipv4", IPV4_PLAIN, [], L.hdr_length(20), 20)
    prog.start_state = "eth"
    prog.edge("eth", {0: (0x8100, FULL)}, "vlan0")
    prog.edge("eth", {0: (0x0800, FULL)}, "ipv4")
    prog.edge("eth", {}, accept=True)
    for depth in range(14):
        state = f"vlan{depth}"
        if depth < 13:
            prog.edge(state, {0: (0x8100, FULL)}, f"vlan{depth + 1}")
        else:
            prog.edge(state, {0: (0x8100, FULL)}, "vlan13")
        prog.edge(state, {0: (0x0800, FULL)}, "ipv4")
        prog.edge(state, {}, accept=True)
    prog.edge("ipv4", {}, accept=True)
    prog.checksums = [ipv4_checksums(prog)]
    prog.first_table = 0x00
    prog.action(0, "l2_forward", port=("data", 6))
    prog.action(0, "flood", port=("imm", 0xFF))
    prog.exact_table(0, prog.key_of("eth.dmac_hi", "eth.dmac_lo"), "flood")
    l2 = {}
    for index in range(4):
        mac = [0x02, 0x50, 0, 0, 0, index]
        port = 1 + rng.randrange(6)
        prog.entry(0, mac, "l2_forward", port << 8)
        l2[":".join(f"{b:02x}" for b in mac)] = port
    prog.flows["l2"] = l2
    return prog


PROGRAMS = {"datacenter": data_center, "provider": service_provider, "enterprise": enterprise,
            "tunnel": tunnel, "deep16": deep_vlan}


def write_program(prog, folder, bank):
    path = os.path.join(folder, f"{prog.name}.prog")
    lines = [f"# Generated by {SCRIPT}, do not edit",
             f"# program {prog.name}: {len(prog.entries)} parser entries, "
             f"{len(prog.exact_entries)} exact entries"]
    lines += prog.parse_lines(bank) + prog.stage_lines(bank) + prog.deparse_lines(bank)
    lines += prog.register_lines() + prog.token_lines()
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    flows = dict(prog.flows, program=prog.name, containers=prog.containers,
                 generated_by=SCRIPT)
    with open(os.path.join(folder, f"{prog.name}.flows.json"), "w", encoding="ascii") as handle:
        json.dump(flows, handle, indent=1, sort_keys=True)
        handle.write("\n")
    return path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "cases"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bank", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name, build in PROGRAMS.items():
        rng = random.Random(f"{args.seed}-{name}")
        prog = build(rng)
        path = write_program(prog, args.out, args.bank)
        used = {w: sum(1 for c in prog.containers.values() if L.container_width(c) == w)
                for w in (1, 2, 4)}
        print(f"gen_programs: {name}: {len(prog.entries)} parser entries, "
              f"{len(prog.exact_entries)} exact entries, containers c8 {used[1]} "
              f"c16 {used[2]} c32 {used[4]}, emit {len(prog.emit)} -> {os.path.relpath(path)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
