# Dentex-PP

Dentex-PP is a programmable packet-processing pipeline in SystemVerilog for two 100G Ethernet channels on 512-bit AXI4-Stream. A table-driven parser with six engines fills a 2,048-bit packet header vector (PHV), match-action stages with exact-match tables and VLIW action engines rewrite it, and a deparser rebuilds the header, which the output unit joins with the payload from the packet buffer. Parse graphs, keys, actions, emit programs and tables load at run time through a 32-bit AXI4-Lite port, and a program change takes effect with an epoch commit that never lets a packet see two programs. The design targets 320 MHz on ASAP7 with one clock.

```
 ch0 AXI-S ─┐                                                                          ┌─ ch0 out AXI-S
 ch1 AXI-S ─┼─ front end ─ parser ─ reorder ─ pipe ─ stages 0..N-1 ─ deparser ─ output ┼─ ch1 out AXI-S
 CPU inject ┘  packet      6 engines,  and PHV   entry  (crossbar, hash,                rejoin  └─ CPU punt AXI-S
               buffers     24 contexts assembly         exact match, action)    ▲
                  │                                                             │
                  └──────────────────── packet bytes ───────────────────────────┘
 AXI4-Lite ── configuration: registers, shadow banks, token queue, commit and release
```

## Builds

| build | top module | stages | outputs |
| --- | --- | --- | --- |
| ingress | `dtx_ingress_top` | 8 | two traffic-manager streams with forwarding metadata on `tuser`, CPU punt |
| egress | `dtx_egress_top` | 4 | two MAC streams, CPU punt |

Both builds instantiate the same units through `dtx_core`. The specification is in doc/spec.rst, the ports and encodings in doc/interface.rst and the registers in doc/registers.rst. The C register header is sw/dtx_regs.h.

## Features

- Three inputs: two 512-bit AXI4-Stream channels and a CPU injection stream, with 32 KiB of packet buffer per channel and 16 KiB for the CPU.
- Table-driven parser: six engines, each interleaving two packets through a two-cycle state-table loop, 24 packet contexts, a 256-entry double-banked state table with four 16-bit match fields, header lengths from a scaled field, up to 16 extractions per transition, at most 16 transitions per parse, and reason codes for malformed, truncated and over-long headers with a drop or punt choice per reason.
- Per-source reorder queues that restore arrival order across the engines and hold a packet until its last beat has arrived, so its length is known in the pipe.
- A 2,048-bit PHV of 32 8-bit, 48 16-bit and 32 32-bit containers with valid bits, and 32 bytes of intrinsic metadata.
- Match-action stages: a 64-byte key crossbar, four CRC-32 hashes with programmable polynomials (fold and Barrett reduction), an 8K-entry four-way cuckoo exact-match table with an 8-entry stash and a hardware insertion engine that copies each entry before deleting its old place, a 512-entry ternary table (ingress stages 2 and 3), an LPM unit with the IPv4 segment table and an IPv6 trie of 8-bit strides (ingress stage 1), a VLIW action engine with one ALU per container and predicated next-table selection, and stateful memory (4K x 64-bit registers, 64-bit packet and byte counters, 1,024 RFC 2698 meters) with forwarding between back-to-back packets.
- Deparser with a double-banked emit program, VLAN and MPLS push and pop by valid bits, and four checksum units (incremental RFC 1624 update, full recompute, UDP zero rule).
- Output rejoin per source: cut-through for channels, store-and-forward for CPU packets, header credits that bound the output buffer, and a CPU punt stream.
- Configuration over AXI4-Lite: double-banked shadow programs, epoch commits at the front end, release of the old bank when its last packet leaves the deparser, a 16-deep token queue for table updates with command credits and reserved responses.

## Repository

| folder | contents |
| --- | --- |
| rtl/ | RTL by unit, shared packages, primitive wrappers, file lists `ingress.f` and `egress.f` |
| dv/ | unit testbenches (dv/unit), reference model (dv/model), top-level testbench (dv/tb), test programs and packets (dv/tests/cases), mutant table (dv/mutants) |
| formal/ | SymbiYosys proofs |
| model/ | Murphi models of the epoch protocol and the exact-match move protocol |
| doc/ | specification, interface, registers, design review, protocol models |
| syn/ | synthesis configuration |
| sw/ | C register header |

## Running the tests

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with Scapy, and GNU make. The test command, which CI runs through `.ci/run` after it installs Scapy into a virtual environment under `build/`, is:

```
make lint && make -j4 test elab
```

| target | what it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on both builds; waivers with their reasons are in rtl/lint/verilator.vlt |
| `test` | every unit testbench (`make unit`) and the top-level regression on the ingress build (`make top`), with Scapy dissecting the outputs |
| `elab` | Yosys `read_slang` of each build, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `top-full` | every top-level test, with all line-rate sizes and four random seeds (not in CI) |
| `formal` | SymbiYosys proofs of reordering and epoch release with their Verilator runs (not in CI) |
| `mutants` | the 30 one-line faults of dv/mutants/mutants.tsv against their unit testbenches (not in CI) |
| `model` | the Murphi models (not in CI) |

Unit testbenches and top-level tests take a seed; every test in CI runs on fixed seeds with random initial state (`--x-initial unique`) and assertions on.

RESULTS_PLACEHOLDER

## Known issues

KNOWN_PLACEHOLDER
