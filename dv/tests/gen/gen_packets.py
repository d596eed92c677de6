#!/usr/bin/env python3
"""Test packet generator (Scapy)."""

import argparse
import ipaddress
import json
import os
import random
import sys

from scapy.all import (ARP, GRE, ICMP, IP, TCP, UDP, VXLAN, Dot1AD, Dot1Q, Ether, IPv6,
                       Raw)
from scapy.contrib.mpls import MPLS

SCRIPT = "dv/tests/gen/gen_packets.py"
ROUTER_MAC = "02:00:00:00:00:fe"
HOST_MAC = "02:99:00:00:00:01"
LINE_RATE_SIZES = [64, 65, 128, 512, 1518]


def payload(length, seed):
    return Raw(bytes((seed * 31 + i * 7) & 0xFF for i in range(max(length, 0))))


def padded(frame, size, seed=0, strict=False):
    """Grow a frame to size bytes with payload; a longer frame is kept, or refused if strict."""
    short = size - len(bytes(frame))
    if short < 0:
        return None if strict else frame
    return frame / payload(short, seed) if short else frame


def l4(kind, rng, sport=None):
    sport = sport or rng.randrange(1024, 65535)
    if kind == "tcp":
        return TCP(sport=sport, dport=443, flags="PA", seq=rng.randrange(1 << 32))
    if kind == "tcp_options":
        return TCP(sport=sport, dport=80, flags="S",
                   options=[("MSS", 1460), ("NOP", None), ("WScale", 7), ("SAckOK", b"")])
    if kind == "icmp":
        return ICMP(type=8, id=rng.randrange(65536), seq=1)
    return UDP(sport=sport, dport=53)


def datacenter_like(flows, rng, enterprise):
    packets = []
    routes = list(flows["routes"].items())
    l2 = list(flows["l2"].items())
    nat = list(flows.get("nat", {}).items())
    outer = Dot1Q(vlan=20) if enterprise else Dot1AD(vlan=20)
    tags = [[], [Dot1Q(vlan=10)], [outer, Dot1Q(vlan=30)]]

    # Routed IPv4 through every VLAN depth and L4 kind
    for index, (dst, _) in enumerate(routes):
        stack = tags[index % 3]
        kind = ["udp", "tcp", "tcp_options", "icmp" if enterprise else "udp"][index % 4]
        src = nat[index % len(nat)][0] if nat and index % 2 else "10.9.0.1"
        frame = Ether(dst=ROUTER_MAC, src=HOST_MAC)
        for tag in stack:
            frame = frame / tag
        frame = frame / IP(src=src, dst=dst, ttl=64 - index) / l4(kind, rng)
        packets.append((f"route{index}", padded(frame, 80 + 13 * index, index)))

    # IPv4 options, TTL expiry and a missing route
    dst = routes[0][0]
    packets.append(("ihl6", padded(Ether(dst=ROUTER_MAC) / IP(dst=dst, options=[b"\x01" * 4]) /
                                   UDP(), 90)))
    packets.append(("ihl15", padded(Ether(dst=ROUTER_MAC) / IP(dst=dst, options=[b"\x01" * 40]) /
                                    UDP(), 120)))
    packets.append(("ttl1", padded(Ether(dst=ROUTER_MAC) / IP(dst=dst, ttl=1) / UDP(), 64)))
    packets.append(("noroute", padded(Ether(dst=ROUTER_MAC) / IP(dst="198.51.100.9") / TCP(),
                                      64)))

    # Bridged frames
    for index, (mac, _) in enumerate(l2[:6]):
        frame = Ether(dst=mac, src=HOST_MAC)
        for tag in tags[index % 3]:
            frame = frame / tag
        frame = frame / IP(src="10.200.0.1", dst="10.200.0.2") / UDP(sport=1000 + index)
        packets.append((f"bridge{index}", padded(frame, 64 + 100 * index, index)))
    packets.append(("flood", padded(Ether(dst="02:77:00:00:00:01") / IP() / UDP(), 64)))
    packets.append(("arp", padded(Ether(dst="ff:ff:ff:ff:ff:ff") /
                                  ARP(psrc="10.0.0.1", pdst="10.0.0.2"), 64)))
    packets.append(("rarp", padded(Ether(dst="ff:ff:ff:ff:ff:ff", type=0x8035) /
                                   ARP(op=3), 64)))
    packets.append(("l2only", padded(Ether(dst=l2[0][0], type=0x88B5) / payload(50, 3), 64)))

    # Malformed and rejected frames
    packets.append(("vlan3", padded(Ether(dst=l2[0][0]) / Dot1Q(vlan=1) / Dot1Q(vlan=2) /
                                    Dot1Q(vlan=3) / IP() / UDP(), 80)))
    bad = bytearray(bytes(padded(Ether(dst=ROUTER_MAC) / IP(dst=dst) / UDP(), 64)))
    bad[14] = 0x44
    packets.append(("ihl4", bad))
    packets.append(("truncated", bytes(Ether(dst=ROUTER_MAC) / IP(dst=dst) / TCP())[:44]))
    packets.append(("runt", bytes(Ether(dst=ROUTER_MAC))[:10]))
    packets.append(("ipv5", bytes(Ether(dst=ROUTER_MAC) / IP(dst=dst, version=5) / UDP() /
                                  payload(30, 1))))

    if enterprise:
        for index, (dst6, _) in enumerate(list(flows["routes6"].items())[:6]):
            address = ":".join(dst6[i:i + 4] for i in range(0, 32, 4))
            frame = Ether(dst=ROUTER_MAC)
            for tag in tags[index % 2]:
                frame = frame / tag
            frame = frame / IPv6(src="2001:db8:99::1", dst=address, hlim=64 - index)
            frame = frame / l4(["udp", "tcp"][index % 2], rng)
            packets.append((f"route6_{index}", padded(frame, 90 + 7 * index, index)))
        packets.append(("hlim1", padded(Ether(dst=ROUTER_MAC) / IPv6(
            dst=":".join(list(flows["routes6"])[0][i:i + 4] for i in range(0, 32, 4)),
            hlim=1) / UDP(), 80)))
        packets.append(("tcp_doff10", padded(Ether(dst=ROUTER_MAC) / IP(dst=dst) /
                                             TCP(dataofs=10) / payload(20, 2), 94)))
    else:
        vxlan = (Ether(dst=l2[1][0]) / IP(dst="10.3.0.1") / UDP(sport=5000, dport=4789) /
                 VXLAN(vni=77) / Ether(dst="02:66:00:00:00:01") / IP() / TCP())
        packets.append(("vxlan", padded(vxlan, 128)))
        nvgre = (Ether(dst=l2[2][0]) / IP(dst="10.3.0.2") /
                 GRE(key_present=1, proto=0x6558, key=0x123456) / Ether(dst="02:66:00:00:00:02") /
                 IP() / UDP())
        packets.append(("nvgre", padded(nvgre, 128)))
        packets.append(("ipv6_l2", padded(Ether(dst=l2[3][0]) / IPv6() / UDP(), 80)))
    return packets


def provider(flows, rng):
    packets = []
    labels = list(flows["labels"].items())
    fecs = list(flows["fecs"].items())
    for index, (name, spec) in enumerate(labels):
        label = int(name.rstrip("s"))
        bottom = name.endswith("s")
        inner6 = spec["kind"] == "php6" or (spec["kind"] == "swap" and index % 3 == 0)
        inner = (IPv6(dst="2001:db8::5", hlim=40) if inner6 else
                 IP(dst="10.50.0.1", ttl=40)) / UDP(sport=2000 + index)
        stack = [MPLS(label=label, s=1 if bottom else 0, ttl=30 + index)]
        if not bottom:
            depth = 1 + index % 4
            for extra in range(depth):
                stack.append(MPLS(label=600 + extra, s=1 if extra == depth - 1 else 0, ttl=9))
        frame = Ether(dst=ROUTER_MAC, src=HOST_MAC, type=0x8847)
        for entry in stack:
            frame = frame / entry
        packets.append((f"label{index}", padded(frame / inner, 64 + 11 * index, index)))
    for index, (dst, _) in enumerate(fecs[:6]):
        frame = Ether(dst=ROUTER_MAC) / IP(src="10.0.0.1", dst=dst, ttl=10 + index) / UDP()
        packets.append((f"fec{index}", padded(frame, 64 + 40 * index, index)))
    for index, (src6, _) in enumerate(list(flows["fecs6"].items())[:4]):
        address = ":".join(src6[i:i + 4] for i in range(0, 32, 4))
        frame = Ether(dst=ROUTER_MAC) / IPv6(src=address, dst="2001:db8::1") / UDP()
        packets.append((f"fec6_{index}", padded(frame, 80 + 40 * index, index)))
    packets.append(("fec_ttl1", padded(Ether(dst=ROUTER_MAC) / IP(dst=fecs[0][0], ttl=1) / UDP(),
                                       64)))
    packets.append(("nofec", padded(Ether(dst=ROUTER_MAC) / IP(dst="192.0.2.99") / UDP(), 64)))
    frame = Ether(dst=ROUTER_MAC, type=0x8847)
    for depth in range(5):
        frame = frame / MPLS(label=1000, s=1 if depth == 4 else 0, ttl=7)
    packets.append(("mpls5", padded(frame / IP(dst="10.1.1.1") / UDP(), 100)))
    frame = Ether(dst=ROUTER_MAC, type=0x8847)
    for depth in range(6):
        frame = frame / MPLS(label=1000 + depth, s=1 if depth == 5 else 0)
    packets.append(("mpls6", padded(frame / IP() / UDP(), 100)))
    packets.append(("unknown_label", padded(Ether(dst=ROUTER_MAC, type=0x8847) /
                                            MPLS(label=77, s=1) / IP() / UDP(), 64)))
    return packets


def tunnel_frame(flows, index, outer6, outer_vlan, inner_vlan, inner6, inner_tcp, size,
                 strict=False):
    vnis = list(flows["vnis"])
    routes = list(flows["inner_routes"])
    frame = Ether(dst="02:aa:00:00:00:01", src=HOST_MAC)
    if outer_vlan:
        frame = frame / Dot1Q(vlan=100 + index)
    if outer6:
        frame = frame / IPv6(src="2001:db8:1::1", dst="2001:db8:2::2")
    else:
        frame = frame / IP(src="10.0.0.1", dst="10.0.0.2")
    frame = frame / UDP(sport=49152 + index, dport=4789) / VXLAN(vni=int(vnis[index % len(vnis)]))
    frame = frame / Ether(dst="02:bb:00:00:00:02", src="02:bb:00:00:00:03")
    if inner_vlan:
        frame = frame / Dot1Q(vlan=200 + index)
    if inner6:
        frame = frame / IPv6(src="2001:db8:9::1", dst="2001:db8:9::2", hlim=33)
    else:
        frame = frame / IP(src="192.0.2.200", dst=routes[index % len(routes)], ttl=33 + index)
    frame = frame / (TCP(sport=1000 + index, dport=80) if inner_tcp else UDP(sport=1000 + index))
    return padded(frame, size, index, strict)


def tunnel(flows, rng):
    packets = []
    for index in range(16):
        frame = tunnel_frame(flows, index, outer6=index % 2 == 0, outer_vlan=index % 4 < 2,
                             inner_vlan=index % 3 != 2, inner6=index % 5 == 4,
                             inner_tcp=index % 2 == 0, size=200 + 20 * index)
        packets.append((f"vxlan{index}", frame))
    packets.append(("plain", padded(Ether(dst="02:aa:00:00:00:01") / IP() / UDP(), 64)))
    packets.append(("outer_ihl6", padded(Ether() / IP(options=[b"\x01" * 4]) / UDP(), 80)))
    bad = tunnel_frame(flows, 1, True, True, True, False, True, 200)
    raw = bytearray(bytes(bad))
    raw[14 + 4 + 40 + 8 + 8 + 14 + 4 + 20 + 12] = 0x60
    packets.append(("inner_doff6", raw))
    return packets


def deep16(flows, rng):
    packets = []
    macs = list(flows["l2"])
    for depth in range(16):
        frame = Ether(dst=macs[depth % len(macs)], src=HOST_MAC)
        for tag in range(depth):
            frame = frame / Dot1Q(vlan=tag + 1)
        frame = frame / IP(dst="10.0.0.1") / UDP()
        packets.append((f"vlans{depth}", padded(frame, 64 + 4 * depth + 20, depth)))
    return packets


def route_addresses(routes, v6=False):
    """First and last address of every route, and the addresses just outside it."""
    addresses = []
    for text in routes:
        network = ipaddress.ip_network(text)
        first, last = int(network.network_address), int(network.broadcast_address)
        top = (1 << (128 if v6 else 32)) - 1
        for value in (first, last, first - 1, last + 1, (first + last) // 2):
            if 0 <= value <= top:
                addresses.append(str(ipaddress.ip_address(value)))
    return addresses


def dcfull_routed(dst, size, index, src="10.6.0.1", ttl=64, kind="udp", sport=None):
    frame = Ether(dst=ROUTER_MAC, src=HOST_MAC)
    if ":" in dst:
        frame = frame / IPv6(src="2001:db8:99::1", dst=dst, hlim=ttl)
    else:
        frame = frame / IP(src=src, dst=dst, ttl=ttl)
    if kind == "tcp":
        frame = frame / TCP(sport=sport or 1000 + index, dport=443)
    elif kind == "ssh":
        frame = frame / TCP(sport=sport or 1000 + index, dport=22)
    else:
        frame = frame / UDP(sport=sport or 2000 + index, dport=53 if kind == "dns" else 9000)
    return padded(frame, size, index)


def dcfull(flows, rng):
    packets = []
    for index, dst in enumerate(route_addresses(flows["routes4"])):
        packets.append((f"v4_{dst}", dcfull_routed(dst, 64 + 7 * index, index,
                                                   kind=["udp", "tcp"][index % 2])))
    for index, dst in enumerate(route_addresses(flows["routes6"], True)):
        packets.append((f"v6_{dst}", dcfull_routed(dst, 80 + 5 * index, index)))
    packets.append(("ttl1", dcfull_routed("10.1.5.1", 64, 1, ttl=1)))
    packets.append(("hlim1", dcfull_routed("2001:db8:1::9", 90, 2, ttl=1)))
    packets.append(("ttl0", dcfull_routed("10.1.5.1", 64, 3, ttl=0)))
    packets.append(("dns_permit", dcfull_routed("10.1.5.2", 70, 4, src="10.9.1.5", kind="dns")))
    packets.append(("src_deny", dcfull_routed("10.1.5.3", 70, 5, src="10.9.2.1")))
    packets.append(("ssh_deny", dcfull_routed("10.2.0.4", 70, 6, src="10.5.0.1", kind="ssh")))
    packets.append(("web_punt", dcfull_routed("10.1.200.9", 70, 7, src="10.5.0.1", kind="tcp")))
    packets.append(("web_udp", dcfull_routed("10.1.200.9", 70, 8, src="10.5.0.1")))
    packets.append(("epoch_rule", dcfull_routed("10.1.5.4", 70, 9, src="10.8.0.7")))
    packets.append(("dns_deny", dcfull_routed("10.1.5.5", 70, 10, src="10.5.0.2", kind="dns")))
    packets.append(("qos5", dcfull_routed("10.3.7.9", 100, 11)))
    packets.append(("qos4", dcfull_routed("10.3.1.1", 100, 12)))
    for src in flows["metered"]:
        for color in range(3):
            packets.append((f"meter_{src}_{color}", dcfull_routed("10.1.5.6", 200 + 300 * color,
                                                                  13, src=src,
                                                                  sport=4000 + color)))
    for index, dst in enumerate(flows["registers"]):
        packets.append((f"register_{dst}", dcfull_routed(dst, 64 + 20 * index, 14 + index,
                                                         sport=5000 + 37 * index)))
    for index, mac in enumerate(flows["l2"]):
        frame = Ether(dst=mac, src=HOST_MAC) / IP(src="10.7.0.1", dst="10.200.0.2") / UDP()
        packets.append((f"bridge{index}", padded(frame, 64 + 50 * index, index)))
    packets.append(("flood", padded(Ether(dst="02:77:00:00:00:01") / IPv6() / UDP(), 80)))
    packets.append(("arp", padded(Ether(dst="ff:ff:ff:ff:ff:ff") /
                                  ARP(psrc="10.0.0.1", pdst="10.0.0.2"), 64)))
    packets.append(("vlan_routed", padded(Ether(dst=ROUTER_MAC) / Dot1Q(vlan=10) /
                                          IP(dst="10.2.1.1") / UDP(), 80)))
    return packets


def dcfull_routes(flows, key, v6_key=None):
    packets = []
    for index, dst in enumerate(route_addresses(flows[key])):
        packets.append((f"v4_{dst}", dcfull_routed(dst, 64 + (index % 8) * 9, index)))
    if v6_key:
        for index, dst in enumerate(route_addresses(flows[v6_key], True)):
            packets.append((f"v6_{dst}", dcfull_routed(dst, 80 + (index % 8) * 9, index)))
    return packets


def edge_frames():
    """Header ends at, before and past byte 256."""
    frames = []
    for name, length, size in (("end_256", 242, 300), ("end_at_packet_end", 242, 256),
                               ("end_255", 241, 300), ("cross_257", 243, 300),
                               ("cross_at_packet_end", 243, 256), ("cross_far", 255, 400),
                               ("short_64", 60, 128), ("short_4", 4, 64)):
        header = bytes([0x11, length]) + bytes((7 * i) & 0xFF for i in range(2, 256))
        frame = bytes(Ether(dst="02:10:00:00:00:01", src=HOST_MAC, type=0x88B5)) + header
        frame = frame[:size] + bytes(max(0, size - len(frame)))
        frames.append((name, frame))
    return frames


def ihl_frames():
    """IPv4 with IHL 0 to 6 towards the data-center router."""
    frames = []
    for ihl in range(7):
        options = [b"\x01" * 4] if ihl == 6 else []
        frame = bytearray(bytes(padded(Ether(dst=ROUTER_MAC, src=HOST_MAC) /
                                       IP(dst="10.1.0.5", options=options) / UDP(), 90)))
        if ihl < 5:
            frame[14] = 0x40 | ihl
        frames.append((f"ihl{ihl}", frame))
    return frames


def mpls_five(flows):
    """Five-label stacks topped by every label kind, six-label stacks, and pushes on IP."""
    frames = []
    for name, spec in flows["labels"].items():
        if name.endswith("s"):
            continue
        frame = Ether(dst=ROUTER_MAC, src=HOST_MAC, type=0x8847) / MPLS(label=int(name), s=0,
                                                                          ttl=20)
        for depth in range(4):
            frame = frame / MPLS(label=700 + depth, s=1 if depth == 3 else 0, ttl=9)
        frames.append((f"five_{name}_{spec['kind']}", padded(frame / IP(dst="10.1.1.1") / UDP(),
                                                             120)))
        frame = Ether(dst=ROUTER_MAC, type=0x8847) / MPLS(label=int(name), s=0)
        for depth in range(5):
            frame = frame / MPLS(label=800 + depth, s=1 if depth == 4 else 0)
        frames.append((f"six_{name}", padded(frame / IP() / UDP(), 120)))
    for index, dst in enumerate(list(flows["fecs"])[:4]):
        frames.append((f"push_{dst}", padded(Ether(dst=ROUTER_MAC) / IP(dst=dst, ttl=9) / UDP(),
                                             90 + index)))
    return frames


def line_rate(name, flows, rng, size):
    """Deepest frames of the program that fit the size."""
    frames = []
    for index in range(16):
        if name == "tunnel":
            for outer6, outer_vlan, inner_vlan, inner6 in ((True, True, True, False),
                                                          (True, False, False, False),
                                                          (False, False, False, False)):
                frame = tunnel_frame(flows, index, outer6, outer_vlan, inner_vlan, inner6,
                                     True, size, strict=True)
                if frame is not None:
                    break
            if frame is None:
                frame = padded(Ether(dst="02:aa:00:00:00:01") / Dot1Q(vlan=5) /
                               IP(src="10.0.0.1", dst="10.0.0.2") / UDP(dport=4789 + index), size,
                               index, strict=True)
        else:
            routes = list(flows["routes"])
            frame = padded(Ether(dst=ROUTER_MAC, src=HOST_MAC) / Dot1Q(vlan=10) /
                           IP(dst=routes[index % len(routes)], ttl=64) /
                           UDP(sport=3000 + index), size, index)
        frames.append((f"size{size}_{index}", frame))
    return frames


def write(path, frames, title):
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"# Generated by {SCRIPT}, do not edit\n# {title}\n")
        for name, frame in frames:
            handle.write(f"pkt {name} {bytes(frame).hex()}\n")
    print(f"gen_packets: {len(frames)} frames -> {os.path.relpath(path)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default=os.path.join(os.path.dirname(__file__), "..", "cases"))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    builders = {"datacenter": lambda f, r: datacenter_like(f, r, False),
                "enterprise": lambda f, r: datacenter_like(f, r, True),
                "provider": provider, "tunnel": tunnel, "deep16": deep16, "dcfull": dcfull}
    for name, build in builders.items():
        with open(os.path.join(args.cases, f"{name}.flows.json"), encoding="ascii") as handle:
            flows = json.load(handle)
        rng = random.Random(f"{args.seed}-{name}")
        write(os.path.join(args.cases, f"{name}.pkts"), build(flows, rng),
              f"directed frames of the {name} program")
        if name in ("datacenter", "tunnel"):
            for size in LINE_RATE_SIZES:
                write(os.path.join(args.cases, f"{name}_{size}.pkts"),
                      line_rate(name, flows, rng, size),
                      f"{size}-byte frames of the {name} program")
        if name == "provider":
            write(os.path.join(args.cases, "mpls_five.pkts"), mpls_five(flows),
                  "five and six stacked MPLS labels of the provider program")
        if name == "dcfull":
            write(os.path.join(args.cases, "dcfull_routes.pkts"),
                  dcfull_routes(flows, "extra_routes4", "extra_routes6"),
                  "frames at the edges of the route-test routes")
            frames = []
            for index, dst in enumerate(["10.1.5.1", "10.1.130.7", "10.1.200.8", "10.2.3.4",
                                         "172.16.9.9", "192.168.1.77", "10.3.7.200",
                                         "10.3.0.9", "10.1.9.1", "10.1.9.2"]):
                src = "10.7.0.1" if index == 3 else "10.6.0.1"
                frames.append((f"size65_{index}", dcfull_routed(dst, 65, index, src=src)))
            write(os.path.join(args.cases, "dcfull_65.pkts"), frames,
                  "65-byte routed frames of the dcfull program")
            write(os.path.join(args.cases, "dcfull_short.pkts"),
                  dcfull_routes(flows, "short_routes4"), "frames at the edges of routes /0 to /7")
    write(os.path.join(args.cases, "edge.pkts"), edge_frames(),
          "header ends around byte 256")
    write(os.path.join(args.cases, "ihl.pkts"), ihl_frames(), "IPv4 header lengths 0 to 6")
    return 0


if __name__ == "__main__":
    sys.exit(main())
