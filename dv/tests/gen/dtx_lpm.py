"""LPM table images: IPv4 segment table and next-hop pool, IPv6 trie in 8-bit strides."""

import ipaddress

import dtx_layout as L

SEGMENT_ROW = 8
POOL_ROW = 32
POOL_BLOCK = 128
POOL_BLOCKS = 2048
TRIE_NODES = 32


def best_match(routes, address, bits):
    """Longest route of routes {(prefix, length): hop} that covers address, or 0."""
    best_length, best_hop = -1, 0
    for (prefix, length), hop in routes.items():
        shift = bits - length
        if length > best_length and (address >> shift) == (prefix >> shift):
            best_length, best_hop = length, hop
    return best_hop


class Ipv4Image:
    """Segment entries and pool arrays that answer routes {(prefix, length): next hop}."""

    def __init__(self, routes, start_block=0):
        self.routes = dict(routes)
        self.segments = {}
        self.pool = {}
        self.block = start_block
        short = {key: hop for key, hop in self.routes.items() if key[1] <= 16}
        long_routes = {key: hop for key, hop in self.routes.items() if key[1] > 16}

        # Segments that a route of length 16 or less covers get its next hop
        touched = set()
        for prefix, length in short:
            first = prefix >> 16
            touched.update(range(first, first + (1 << (16 - length))))
        for segment in sorted(touched):
            self.segments[segment] = best_match(short, segment << 16, 32) & 0xFFF

        # Segments holding longer routes point at an array sized by their longest prefix
        by_segment = {}
        for prefix, length in long_routes:
            by_segment.setdefault(prefix >> 16, []).append(length)
        for segment in sorted(by_segment):
            k = max(by_segment[segment]) - 16
            base = self.allocate(k)
            covering = {key: hop for key, hop in self.routes.items()
                        if key[1] <= 16 + k and (key[1] <= 16 or key[0] >> 16 == segment)}
            for offset in range(1 << k):
                address = (segment << 16) | (offset << (16 - k))
                self.pool[base + offset] = best_match(covering, address, 32)
            block = base // POOL_BLOCK
            self.segments[segment] = (1 << 15) | ((k - 1) << 11) | block

    def allocate(self, k):
        """Start an array of 2^k entries on a block boundary, aligned to its own size."""
        blocks = max(1, (1 << k) // POOL_BLOCK)
        start = -(-self.block // blocks) * blocks
        if start + blocks > POOL_BLOCKS:
            raise RuntimeError("next-hop pool full")
        self.block = start + blocks
        return start * POOL_BLOCK

    def segment_rows(self):
        rows = {}
        for segment, entry in self.segments.items():
            rows.setdefault(segment // SEGMENT_ROW, [0] * SEGMENT_ROW)[segment % SEGMENT_ROW] = entry
        return {row: L.pack_array(16, entries) for row, entries in rows.items()}

    def pool_rows(self):
        rows = {}
        for index, hop in self.pool.items():
            rows.setdefault(index // POOL_ROW, [0] * POOL_ROW)[index % POOL_ROW] = hop
        return {row: L.pack_array(12, entries) for row, entries in rows.items()}


class Ipv6Image:
    """Leaf-pushed trie of eight levels, routes {(prefix of 64 bits, length): next hop}."""

    def __init__(self, routes):
        self.routes = dict(routes)
        self.entries = {}
        self.next_node = [1] * 8
        self.fill(0, 0, 0, 0)

    def fill(self, level, node, path, path_bits):
        """Write the 256 entries of one node whose address bits above it are path."""
        for byte in range(256):
            prefix = (path << 8) | byte
            bits = path_bits + 8
            covering = {key: hop for key, hop in self.routes.items() if key[1] <= bits}
            hop = best_match(covering, prefix << (64 - bits), 64)
            deeper = [key for key in self.routes if key[1] > bits
                      and key[0] >> (64 - bits) == prefix]
            child = 0
            if deeper and level < 7:
                child = self.next_node[level + 1]
                if child >= TRIE_NODES:
                    raise RuntimeError(f"trie level {level + 1} full")
                self.next_node[level + 1] += 1
                self.fill(level + 1, child, prefix, bits)
            if child or hop:
                self.entries[(level, node * 256 + byte if level else byte)] = (child, hop)


def ipv4_routes(text_routes):
    """Parse {"a.b.c.d/len": hop} into {(prefix, length): hop}."""
    routes = {}
    for text, hop in text_routes.items():
        network = ipaddress.IPv4Network(text)
        routes[(int(network.network_address), network.prefixlen)] = hop
    return routes


def ipv6_routes(text_routes):
    routes = {}
    for text, hop in text_routes.items():
        network = ipaddress.IPv6Network(text)
        if network.prefixlen > 64:
            raise ValueError(f"{text} is longer than /64")
        routes[(int(network.network_address) >> 64, network.prefixlen)] = hop
    return routes


def image_tokens(stage, v4, v6, records, old_v4=None, old_v6=None):
    """LPM_WRITE tokens as (addr, data), writing only what differs from the old images.

    Pool rows and trie children go ahead of the segment rows and parents that point at them,
    so a lookup never follows a pointer into space that is not yet written.
    """
    tokens = []
    for hop, (action_id, action_data) in sorted(records.items()):
        tokens.append((L.lpm_addr(L.LPM_RECORD, hop), L.lpm_record(action_id, action_data)))
    if v4 is not None:
        old_pool = old_v4.pool_rows() if old_v4 else {}
        old_segments = old_v4.segment_rows() if old_v4 else {}
        for row, data in sorted(v4.pool_rows().items()):
            if old_pool.get(row) != data:
                tokens.append((L.lpm_addr(L.LPM_POOL, row), data))
        new_segments = v4.segment_rows()
        for row in sorted(set(new_segments) | set(old_segments)):
            data = new_segments.get(row, 0)
            if old_segments.get(row, 0) != data:
                tokens.append((L.lpm_addr(L.LPM_SEGMENT, row), data))
    if v6 is not None:
        old_entries = old_v6.entries if old_v6 else {}
        for level, index in sorted(set(v6.entries) | set(old_entries), key=lambda e: (-e[0], e[1])):
            child, hop = v6.entries.get((level, index), (0, 0))
            if old_entries.get((level, index), (0, 0)) != (child, hop):
                tokens.append((L.lpm_addr(L.LPM_TRIE0 + level, index), L.trie_entry(child, hop)))
    return [(stage, L.TOK_LPM_WRITE, addr, data) for addr, data in tokens]
