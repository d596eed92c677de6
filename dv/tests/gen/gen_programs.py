#!/usr/bin/env python3
"""Test program generator."""

import argparse
import json
import os
import random
import sys

import dtx_layout as L
import dtx_lpm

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
        self.other_tables = {}
        self.table_tokens = []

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
               disposition=L.DISP_NONE, reason=0, pred=None, stateful=None):
        actions = self.actions.setdefault(stage, {})
        actions[name] = {"id": len(actions), "alu": alu or {}, "port": port, "queue": queue,
                         "session": session, "disposition": disposition, "reason": reason,
                         "pred": pred if pred is not None else L.next_pred(),
                         "stateful": stateful}
        return actions[name]["id"]

    def exact_table(self, stage, key, default, default_data=0, index=(0, 0, 0)):
        """Key is a list of crossbar selectors for key bytes 0 to 15."""
        self.tables[stage] = {"key": key, "default": default, "data": default_data,
                              "index": index}

    def table(self, stage, kind, key, default, default_data=0, index=(0, 0, 0)):
        """A ternary or LPM table; index is (source, hash unit, data lsb) of the stateful index."""
        self.other_tables[(stage, kind)] = {"key": key, "default": default, "data": default_data,
                                            "index": index}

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
        tables = [((stage, L.TABLE_EXACT), table) for stage, table in self.tables.items()]
        for (stage, kind), table in sorted(tables + list(self.other_tables.items())):
            selectors = table["key"] + [L.XBAR_ZERO] * (64 - len(table["key"]))
            for part in range(2):
                lines.append(cfg_line(bank, L.CFG_XBAR, stage, kind * 2 + part,
                                      L.xbar_slice(selectors[32 * part:32 * part + 32])))
            default = self.actions[stage][table["default"]]["id"]
            source, unit, lsb = table.get("index", (0, 0, 0))
            lines.append(cfg_line(bank, L.CFG_TABLE, stage, kind,
                                  L.table_cfg(1, default, table["data"], source, unit, lsb)))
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
                stateful = 0
                if action["stateful"]:
                    op, src, select = action["stateful"]
                    if src == "container":
                        select = self.c(select)
                    stateful = L.sf_instr(op, src, select)
                meta = L.meta_instr(action["pred"], action["disposition"], action["reason"],
                                    meta_spec(action["port"]), meta_spec(action["queue"]),
                                    meta_spec(action["session"]), stateful=stateful)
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
        for stage, op, addr, data in self.table_tokens:
            lines.append(token_line(stage, op, 0, addr, data))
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


# Data-center program with LPM routing, ternary ACLs and stateful memory
REASON_ACL_DENY = L.RSN_ACTION_FIRST + 2
REASON_ACL_PUNT = L.RSN_ACTION_FIRST + 3
REASON_METER_RED = L.RSN_ACTION_FIRST + 4
STAGE_LPM = 1
STAGE_COUNT = 4
STAGE_METER = 5
STAGE_REGISTER = 7

# Routes: prefix to (next hop, next-hop MAC low byte, port, queue)
FULL_ROUTES4 = {"10.1.0.0/16": 1, "10.1.128.0/17": 2, "10.1.200.0/24": 3, "10.2.0.0/15": 4,
                "172.16.0.0/12": 5, "192.168.1.0/24": 6, "10.3.0.0/16": 7, "10.3.7.0/25": 8}
FULL_ROUTES6 = {"2001:db8:1::/48": 20, "2001:db8:2::/47": 21, "3000::/8": 22}

# Extra routes of the route tests: every length from /8 to /32 in its own segments, with the
# lengths above 16 nested in one segment, and IPv6 routes at and between stride boundaries
EXTRA_ROUTES4 = dict([(f"20.{256 >> (p - 8)}.0.0/{p}", 32 + p) for p in range(9, 17)]
                     + [("20.0.0.0/8", 40)]
                     + [(f"30.0.{0 if p <= 24 else 5}.0/{p}", 32 + p) for p in range(17, 33)])
EXTRA_ROUTES4.update({"40.0.0.0/9": 70, "40.128.0.0/9": 71, "41.0.0.0/15": 72,
                      "41.1.255.0/24": 73, "41.2.0.0/24": 74})
SHORT_ROUTES4 = dict([("0.0.0.0/0", 80)] + [(f"{128 >> (i - 1) if i else 0}.0.0.0/{i}", 80 + i)
                                             for i in range(1, 8)])
EXTRA_ROUTES6 = {"2600::/8": 90, "2401::/16": 91, "2402:100::/24": 92, "2403:100:200::/40": 93,
                 "2403:100:200:300::/56": 94, "2403:100:200:300::/64": 95, "2410::/12": 96,
                 "2420:10::/33": 97, "2440:10:8000::/47": 98, "2430:10:8000:fe::/63": 99,
                 "2450:1:2:3::/64": 100}

# ACL rules of stage 2, lowest index first: (name, action, epoch mask, fields)
ACL_RULES = [
    ("ttl_zero", "ttl_expired", 3, {"ipv4.vihl": (0x40, 0xF0), "ipv4.ttl_proto": (0x0000, 0xFF00)}),
    ("dns_permit", "permit", 3, {"ipv4.vihl": (0x40, 0xF0), "ipv4.src": (0x0A090100, 0xFFFFFF00),
                                 "ipv4.ttl_proto": (17, 0xFF), "udp.dport": (53, 0xFFFF)}),
    ("src_deny", "deny", 3, {"ipv4.vihl": (0x40, 0xF0), "ipv4.src": (0x0A090000, 0xFFFF0000)}),
    ("ssh_deny", "deny", 3, {"ipv4.vihl": (0x40, 0xF0), "ipv4.ttl_proto": (6, 0xFF),
                             "tcp.ports": (22, 0xFFFF)}),
    ("web_punt", "punt", 3, {"ipv4.vihl": (0x40, 0xF0), "ipv4.dst": (0x0A01C800, 0xFFFFFF00),
                             "ipv4.ttl_proto": (6, 0xFF)}),
    ("epoch0_deny", "deny", 1, {"ipv4.vihl": (0x40, 0xF0), "ipv4.src": (0x0A080000, 0xFFFFFF00)}),
    ("epoch1_punt", "punt", 2, {"ipv4.vihl": (0x40, 0xF0), "ipv4.src": (0x0A080000, 0xFFFFFF00)}),
    ("dns_deny", "deny", 3, {"ipv4.vihl": (0x40, 0xF0), "ipv4.ttl_proto": (17, 0xFF),
                             "udp.dport": (53, 0xFFFF)}),
]
ACL_KEY = [("ipv4.vihl", 0, 1), "ipv4.src", "ipv4.dst", "ipv4.ttl_proto", "tcp.ports",
           "udp.sport", "udp.dport"]

# QoS rules of stage 3: (destination prefix as value and care, queue, mirror session)
QOS_RULES = [((0x0A030700, 0xFFFFFF00), 5, 2), ((0x0A030000, 0xFFFF0000), 4, 1)]
QOS_KEY = ["ipv4.src", "ipv4.dst"]

# Metered sources: source address to (meter index, colour-aware)
METERED = {"10.7.0.1": (1, False), "10.7.0.2": (2, False), "10.7.0.3": (3, False),
           "10.7.0.4": (4, True), "10.7.0.5": (5, False)}

# Register flows: destination to (operation, operand source, select, register index)
REGISTER_FLOWS = {"10.1.9.1": ("reg_add", "imm", 1, 7), "10.1.9.2": ("reg_max", "container",
                                                                      "udp.sport", 8),
                  "10.1.9.3": ("reg_min", "container", "udp.sport", 9),
                  "10.1.9.4": ("reg_write", "container", "udp.sport", 10),
                  "10.1.9.5": ("reg_cwrite", "container", "udp.sport", 11),
                  "10.1.9.6": ("reg_read", "imm", 0, 10),
                  "10.1.9.7": ("reg_add", "meta", 10, 12)}


def ternary_key(prog, layout, fields):
    """Value and care of a 160-bit ternary key laid out as the crossbar builds it."""
    value = care = 0
    position = 0
    for field in layout:
        name, first, count = field if isinstance(field, tuple) else (field, 0, None)
        width = L.container_width(prog.c(name))
        count = width - first if count is None else count
        field_value, field_care = fields.get(name, (0, 0))
        shift = 8 * (20 - position - count)
        value |= (field_value & ((1 << (8 * count)) - 1)) << shift
        care |= (field_care & ((1 << (8 * count)) - 1)) << shift
        position += count
    return value & care, care


def ip_address(text):
    return int.from_bytes(bytes(int(x) for x in text.split(".")), "big")


def datacenter_full(rng):
    prog = Program("dcfull")
    prog.header("eth", ETH, SEL_ETH, L.hdr_length(14), 14)
    prog.header("push", VLAN, [], L.hdr_length(4))
    prog.header("vlan0", VLAN, SEL_VLAN, L.hdr_length(4), 4)
    prog.header("vlan1", VLAN, SEL_VLAN, L.hdr_length(4), 4)
    prog.header("arp", ARP, [], L.hdr_length(28), 28)
    prog.header("ipv4", IPV4, SEL_IPV4, IPV4_LENGTH, 20)
    prog.header("ipv6", IPV6, SEL_IPV6, L.hdr_length(40), 40)
    prog.header("tcp", TCP[:11], SEL_TCP, TCP_LENGTH, 20)
    prog.header("udp", UDP, [], L.hdr_length(8), 8)
    prog.start_state = "eth"
    for name, target in (("ipv4", "ipv4"), ("ipv6", "ipv6"), ("vlan", "vlan0"),
                         ("qinq", "vlan0"), ("arp", "arp")):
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
    ip_edges(prog, "ipv4", "ipv6", [(6, "tcp"), (17, "udp")])
    tcp_edges(prog, "tcp", 4)
    prog.edge("udp", {}, accept=True)
    color = prog.alloc("meter.color", 1)
    prog.checksums = [ipv4_checksums(prog)]
    prog.first_table = 0x00
    prog.hdr_growth = 0
    ipv4_valid = L.next_pred(L.PRED_VALID_BIT, prog.c("ipv4.vihl"), next_true=0x12,
                             next_false=0x13)

    # Stage 0: L2 on the destination MAC
    router = mac_bytes(ROUTER_MAC)
    prog.action(0, "to_l3", pred=ipv4_valid)
    prog.action(0, "l2_forward", port=("data", 6), pred=L.next_pred(next_true=0x40))
    prog.action(0, "flood", port=("imm", 0xFF), pred=L.next_pred(next_true=0x40))
    prog.exact_table(0, prog.key_of("eth.dmac_hi", "eth.dmac_lo"), "flood")
    prog.entry(0, router, "to_l3")
    l2 = {}
    for index in range(8):
        mac = [0x02, 0x10, 0x00, 0x00, 0x00, index]
        port = 1 + rng.randrange(6)
        prog.entry(0, mac, "l2_forward", port << 8)
        l2[":".join(f"{b:02x}" for b in mac)] = port

    # Stage 1: LPM routes of both families; IPv4 TTL expiry is an ACL rule
    route_alu = {"eth.dmac_hi": ("set", "data", 0, 0), "eth.dmac_lo": ("set", "data", 4, 0),
                 "eth.smac_hi": ("set", "container", "eth.dmac_hi", 0),
                 "eth.smac_lo": ("set", "container", "eth.dmac_lo", 0)}
    route = prog.action(1, "route", alu=dict(route_alu, **{"ipv4.ttl_proto": ("sub", "imm", 0,
                                                                              0x0100)}),
                        port=("data", 6), queue=("data", 7), pred=L.next_pred(next_true=0x21))
    hl_check = L.next_pred(L.PRED_COMPARE, prog.c("ipv6.hl"), compare="eq", imm=0,
                           next_true=0x30, next_false=0x40)
    route6 = prog.action(1, "route6", alu=dict(route_alu, **{"ipv6.hl": ("sub", "imm", 0, 1)}),
                         port=("data", 6), queue=("data", 7), pred=hl_check)
    prog.action(1, "no_route", disposition=L.DISP_PUNT, reason=REASON_NO_ROUTE)
    prog.table(1, L.TABLE_LPM4, prog.key_of("ipv4.dst"), "no_route")
    prog.table(1, L.TABLE_LPM6, prog.key_of("ipv6.dst0", "ipv6.dst1"), "no_route")

    def record(hop, action_id):
        port, queue = 1 + hop % 6, hop % 8
        return action_id, int.from_bytes(bytes([0x02, 0x20, 0, 0, hop >> 8, hop & 0xFF,
                                                port, queue]), "big")

    hops = sorted(set(FULL_ROUTES4.values()) | set(EXTRA_ROUTES4.values())
                  | set(SHORT_ROUTES4.values()))
    hops6 = sorted(set(FULL_ROUTES6.values()) | set(EXTRA_ROUTES6.values()))
    records = {hop: record(hop, route) for hop in hops}
    records.update({hop: record(hop, route6) for hop in hops6})
    v4 = dtx_lpm.Ipv4Image(dtx_lpm.ipv4_routes(FULL_ROUTES4))
    v6 = dtx_lpm.Ipv6Image(dtx_lpm.ipv6_routes(FULL_ROUTES6))
    prog.table_tokens += dtx_lpm.image_tokens(STAGE_LPM, v4, v6, records)

    # Stage 2: ACL with TTL expiry, permit, deny, punt and epoch-specific rules
    prog.action(2, "permit", pred=L.next_pred(next_true=0x31))
    prog.action(2, "deny", disposition=L.DISP_DROP, reason=REASON_ACL_DENY)
    prog.action(2, "punt", disposition=L.DISP_PUNT, reason=REASON_ACL_PUNT)
    prog.action(2, "ttl_expired", disposition=L.DISP_DROP, reason=REASON_TTL)
    prog.table(2, L.TABLE_TERNARY, prog.key_of(*ACL_KEY[:1]) + key_bytes(prog, ACL_KEY[1:]),
               "permit")
    for index, (name, action, mask, fields) in enumerate(ACL_RULES):
        value, care = ternary_key(prog, ACL_KEY, fields)
        entry = L.ternary_entry(1, mask, prog.actions[2][action]["id"], 0, value, care)
        prog.table_tokens.append((2, L.TOK_TERNARY_WRITE, index, entry))

    # Stage 3: QoS on addresses; IPv6 hop-limit expiry in the exact table
    prog.action(3, "qos", queue=("data", 7), session=("data", 6), pred=L.next_pred(next_true=0x40))
    prog.action(3, "keep", pred=L.next_pred(next_true=0x40))
    prog.action(3, "hl_expired", disposition=L.DISP_DROP, reason=REASON_TTL)
    prog.table(3, L.TABLE_TERNARY, key_bytes(prog, QOS_KEY), "keep")
    prog.exact_table(3, [], "hl_expired")
    for index, ((dst, dst_care), queue, session) in enumerate(QOS_RULES):
        value, care = ternary_key(prog, QOS_KEY, {"ipv4.dst": (dst, dst_care)})
        entry = L.ternary_entry(1, 3, prog.actions[3]["qos"]["id"], (session << 8) | queue,
                                value, care)
        prog.table_tokens.append((3, L.TOK_TERNARY_WRITE, 10 + index, entry))

    # Stage 4: packet and byte counters per egress port
    ipv4_on = L.next_pred(L.PRED_VALID_BIT, prog.c("ipv4.vihl"), next_true=0x50)
    prog.action(4, "count", stateful=("count", "imm", 0), pred=ipv4_on)
    prog.exact_table(4, prog.key_of("meta.0"), "count", index=(L.SF_INDEX_DATA, 0, 0))
    for port in list(range(1, 7)) + [0xFF]:
        prog.entry(4, [port], "count", 0x100 + port)

    # Stage 5: meters by source address, the colour going to a container
    to_color = L.next_pred(next_true=0x60)
    prog.action(5, "meter", alu={"meter.color": ("set", "stateful", 0, 0)},
                stateful=("meter", "imm", 0), pred=to_color)
    prog.action(5, "meter_aware", alu={"meter.color": ("set", "stateful", 0, 0)},
                stateful=("meter_aware", "container", "udp.sport"), pred=to_color)
    prog.action(5, "unmetered", pred=L.next_pred(next_true=0x70))
    prog.exact_table(5, prog.key_of("ipv4.src"), "unmetered", index=(L.SF_INDEX_DATA, 0, 0))
    for src, (meter, aware) in METERED.items():
        prog.entry(5, list(ip_address(src).to_bytes(4, "big")),
                   "meter_aware" if aware else "meter", meter)

    # Stage 6: act on the colour
    prog.action(6, "green", pred=L.next_pred(next_true=0x70))
    prog.action(6, "yellow", queue=("imm", 7), pred=L.next_pred(next_true=0x70))
    prog.action(6, "red", disposition=L.DISP_DROP, reason=REASON_METER_RED,
                pred=L.next_pred(next_true=0x70))
    prog.exact_table(6, [L.phv_byte(color)], "green")
    prog.entry(6, [1], "yellow")
    prog.entry(6, [2], "red")

    # Stage 7: register programs, the new value going to the low source MAC bytes
    prog.exact_table(7, prog.key_of("ipv4.dst"), "none", index=(L.SF_INDEX_DATA, 0, 0))
    prog.action(7, "none")
    for dst, (op, src, select, register) in REGISTER_FLOWS.items():
        name = f"{op}_{src}"
        if name not in prog.actions[7]:
            prog.action(7, name, alu={"eth.smac_lo": ("set", "stateful", 0, 0)},
                        stateful=(op, src, select))
        prog.entry(7, list(ip_address(dst).to_bytes(4, "big")), name, register)

    # Meters start from rates that the meter test overrides
    for meter in range(1, 6):
        entry = L.meter_entry(cir=256000, pir=512000, cbs=3000, pbs=6000)
        prog.table_tokens.append((STAGE_METER, L.TOK_METER_WRITE, meter, entry))

    prog.punt_reasons = [L.RSN_NO_MATCH]
    prog.flows.update({"router_mac": ROUTER_MAC, "l2": l2, "routes4": FULL_ROUTES4,
                       "routes6": FULL_ROUTES6, "extra_routes4": EXTRA_ROUTES4,
                       "short_routes4": SHORT_ROUTES4, "extra_routes6": EXTRA_ROUTES6,
                       "records": {str(h): [r[0], r[1]] for h, r in records.items()},
                       "acl": [[n, a, m, {k: list(v) for k, v in f.items()}]
                               for n, a, m, f in ACL_RULES],
                       "qos": [[list(d), q, m] for d, q, m in QOS_RULES],
                       "metered": {k: list(v) for k, v in METERED.items()},
                       "registers": {k: list(v) for k, v in REGISTER_FLOWS.items()}})
    return prog


def header_edge(rng):
    """A type-length header after Ethernet, to place the header end around byte 256."""
    prog = Program("edge")
    prog.header("eth", ETH, SEL_ETH, L.hdr_length(14), 14)
    tlv = [("type_len", 0, 2), ("word", 4, 4), ("far", 60, 4)]
    prog.header("tlv", tlv, [], L.hdr_length(field_offset=0, mask=0x00FF), 4)
    prog.start_state = "eth"
    prog.edge("eth", {0: (0x88B5, FULL)}, "tlv")
    prog.edge("eth", {}, accept=True)
    prog.edge("tlv", {}, accept=True)
    prog.first_table = 0x00
    prog.action(0, "forward", port=("imm", 3))
    prog.exact_table(0, [], "forward")
    prog.punt_reasons = [L.RSN_NO_MATCH]
    return prog


def key_bytes(prog, layout):
    selectors = []
    for field in layout:
        name, first, count = field if isinstance(field, tuple) else (field, 0, None)
        width = L.container_width(prog.c(name))
        count = width - first if count is None else count
        base = L.phv_byte(prog.c(name))
        selectors.extend(base + first + i for i in range(count))
    return selectors


def route_update(base_routes4, new_routes4, base_routes6, new_routes6):
    """Tokens that take the data-center tables from the base routes to base plus new routes."""
    old_v4 = dtx_lpm.Ipv4Image(dtx_lpm.ipv4_routes(base_routes4))
    old_v6 = dtx_lpm.Ipv6Image(dtx_lpm.ipv6_routes(base_routes6))
    v4 = dtx_lpm.Ipv4Image(dtx_lpm.ipv4_routes({**base_routes4, **new_routes4}))
    v6 = dtx_lpm.Ipv6Image(dtx_lpm.ipv6_routes({**base_routes6, **new_routes6}))
    return dtx_lpm.image_tokens(STAGE_LPM, v4, v6, {}, old_v4, old_v6)


PROGRAMS = {"datacenter": data_center, "provider": service_provider, "enterprise": enterprise,
            "tunnel": tunnel, "deep16": deep_vlan, "dcfull": datacenter_full,
            "edge": header_edge}


# Route swap under traffic: 10.1.128.0/17 and 10.1.200.0/24 move to other next hops in a copy
# of the segment row's arrays, published by one segment row write
SWAP_ROUTES4 = {"10.1.128.0/17": 6, "10.1.200.0/24": 7}


def route_files(folder):
    """Token files of the route tests, each marked generated."""
    files = {
        "dcfull_routes": route_update(FULL_ROUTES4, EXTRA_ROUTES4, FULL_ROUTES6, EXTRA_ROUTES6),
        "dcfull_short": route_update(FULL_ROUTES4, SHORT_ROUTES4, FULL_ROUTES6, {}),
    }
    base = dtx_lpm.Ipv4Image(dtx_lpm.ipv4_routes(FULL_ROUTES4))
    alternate = dtx_lpm.Ipv4Image(dtx_lpm.ipv4_routes({**FULL_ROUTES4, **SWAP_ROUTES4}),
                                  start_block=base.block)
    row = 0x0A01 // dtx_lpm.SEGMENT_ROW
    segments = range(row * dtx_lpm.SEGMENT_ROW, (row + 1) * dtx_lpm.SEGMENT_ROW)
    used = set()
    for segment in segments:
        entry = alternate.segments.get(segment, 0)
        if entry >> 15:
            k = ((entry >> 11) & 0xF) + 1
            start = (entry & 0x7FF) * dtx_lpm.POOL_BLOCK
            used.update(index // dtx_lpm.POOL_ROW for index in range(start, start + (1 << k)))
    tokens = [(STAGE_LPM, L.TOK_LPM_WRITE, L.lpm_addr(L.LPM_POOL, r), data)
              for r, data in sorted(alternate.pool_rows().items()) if r in used]
    tokens.append((STAGE_LPM, L.TOK_LPM_WRITE, L.lpm_addr(L.LPM_SEGMENT, row),
                   alternate.segment_rows()[row]))
    tokens.append((STAGE_LPM, L.TOK_LPM_WRITE, L.lpm_addr(L.LPM_SEGMENT, row),
                   base.segment_rows()[row]))
    files["dcfull_swap"] = tokens
    for name, tokens in files.items():
        lines = [f"# Generated by {SCRIPT}, do not edit", f"# {name}: {len(tokens)} tokens"]
        lines += [token_line(stage, op, 0, addr, data) for stage, op, addr, data in tokens]
        with open(os.path.join(folder, f"{name}.prog"), "w", encoding="ascii") as handle:
            handle.write("\n".join(lines) + "\n")
        print(f"gen_programs: {name}: {len(tokens)} tokens")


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
    route_files(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
