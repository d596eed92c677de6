# Dentex-PP

Dentex-PP is a programmable packet-processing pipeline in SystemVerilog for two 100G Ethernet channels on 512-bit AXI4-Stream. A table-driven parser with six engines fills a 2,048-bit packet header vector (PHV), match-action stages with exact, ternary, LPM and stateful memories and VLIW action engines rewrite it, and a deparser rebuilds the header, which the output unit joins with the payload from the packet buffer. Parse graphs, keys, actions, emit programs and tables load at run time through a 32-bit AXI4-Lite port, and a program change takes effect with an epoch commit that never lets a packet see two programs. The design targets 320 MHz on ASAP7 with one clock.

```
 ch0 AXI-S ─┐                                                                          ┌─ ch0 out AXI-S
 ch1 AXI-S ─┼─ front end ─ parser ─ reorder ─ pipe ─ stages 0..N-1 ─ deparser ─ output ┼─ ch1 out AXI-S
 CPU inject ┘  packet      6 engines,  and PHV   entry  (crossbar, hash, exact,         rejoin  └─ CPU punt AXI-S
               buffers     24 contexts assembly   ▲     ternary, LPM, action,   ▲
                  │                               │     stateful)               │
                  └──────────────────── packet bytes ───────────────────────────┘
 AXI4-Lite ── configuration: registers, shadow banks, token queue, commit barrier and release
```

## Builds

| build | top module | stages | outputs |
| --- | --- | --- | --- |
| ingress | `dtx_ingress_top` | 8 (LPM in stage 1, ternary in stages 2 and 3) | two traffic-manager streams with forwarding metadata on `tuser`, CPU punt |
| egress | `dtx_egress_top` | 4 | two MAC streams with drop discard and mirror truncation, CPU punt |

Both builds instantiate the same units through `dtx_core`. The specification is in doc/spec.rst, the ports and encodings in doc/interface.rst, the registers in doc/registers.rst and the synthesis flow in doc/synthesis.rst. The C register header is sw/dtx_regs.h.

## Features

Each feature names a top-level test of its build that exercises it (`make top`, which CI runs).

| feature | build | top-level tests |
| --- | --- | --- |
| Two 512-bit AXI4-Stream channels and a CPU injection stream, 32 KiB of packet buffer per channel and 16 KiB for the CPU | both | `smoke`, `cpu_slow`, `egress_smoke` |
| Table-driven parser: six engines, each interleaving two packets through a two-cycle state-table loop, 24 contexts, a 256-entry double-banked state table with four 16-bit match fields, scaled header lengths, up to 16 extractions per transition, at most 16 transitions | both | `programs`, `tunnel_rate_64`, `hdr_end_256`, `hdr_cross_256`, `mpls_five` |
| Reason codes for malformed, truncated and over-long headers with a drop or punt choice per reason | both | `input_errors`, `ipv4_ihl_low`, `hdr_cross_256`, `egress_input_errors` |
| Per-source reorder queues that restore arrival order across the engines | both | `line_rate_64`, `commit_stalled_deep` |
| 2,048-bit PHV of 32 8-bit, 48 16-bit and 32 32-bit containers with valid bits | both | every test |
| Key crossbar and four CRC-32 hashes with programmable polynomials | both | `programs`, `acl_epochs` |
| 8K-entry four-way cuckoo exact match with an 8-entry stash and a hardware insertion engine that copies each entry before deleting its old place, and returns stash entries to the ways | both | `insert_stream`, `token_race`, `programs` |
| 512-entry ternary ACL with priority and epoch masks (ingress stages 2 and 3) | ingress | `acl_epochs`, `ingress_tables`, `random_ingress` |
| LPM: IPv4 segment table and next-hop pool, IPv6 trie of 8-bit strides to /64, published by one pointer write | ingress | `lpm_routes`, `lpm_swap_inflight`, `random_ingress` |
| Stateful memory: 4K x 64-bit registers with forwarding between back-to-back packets, 64-bit packet and byte counters, RFC 2698 meters | ingress | `register_program`, `register_same_index`, `counters_traffic`, `meter_colors` |
| VLIW action engine with one ALU per container and predicated next-table selection | both | `ingress_tables`, `egress_smoke` |
| Deparser with a double-banked emit program, VLAN and MPLS push and pop, TTL decrement with incremental IPv4 checksum update, full recompute for new outer IPv4 headers | both | `programs`, `mpls_five`, `egress_smoke` |
| VXLAN over IPv4 and IPv6 encapsulation from action data | egress | `egress_smoke`, `egress_rate_64`, `egress_overflow` |
| Mirror truncation, drop discard with per-reason counters, punt to the CPU | egress | `egress_truncate`, `egress_drop`, `egress_punt`, `egress_punt_cut` |
| Output rejoin: cut-through for channels, store-and-forward for CPU packets, header credits, EMIT_OVERFLOW drop | both | `backpressure`, `cpu_slow`, `egress_backpressure`, `egress_overflow` |
| Configuration over AXI4-Lite: double-banked shadow programs, epoch commits that wait behind earlier tokens and commands, release of the old bank when its last packet leaves, a 16-deep token queue in per-stage order | both | `commit_traffic`, `commit_deep`, `slverr`, `token_race` |
| Spare pipe slots shared round-robin by CPU packets, tokens and insertion-engine maintenance | both | `cpu_slow`, `insert_stream` (and the reorder unit testbench) |
| Reset in mid-traffic and an access in the first cycle after reset | both | `reset_traffic`, `first_cycle`, `egress_reset_traffic`, `egress_first_cycle` |

## Repository

| folder | contents |
| --- | --- |
| rtl/ | RTL by unit, shared packages, primitive wrappers, file lists `ingress.f` and `egress.f` |
| dv/ | unit testbenches (dv/unit), reference model (dv/model), top-level testbench for both builds (dv/tb), test programs, packets and their generators (dv/tests), mutant table (dv/mutants) |
| formal/ | SymbiYosys proofs and the eqy proofs of equivalent mutants |
| model/ | Murphi models of the epoch protocol and the exact-match move protocol |
| doc/ | specification, interface, registers, design review, protocol models, synthesis |
| syn/ | synthesis configuration, constraints, timing and summary scripts |
| sw/ | C register header |

## Running the tests

You need Verilator 5.052, slang, Yosys with `read_slang`, eqy, Python 3 with Scapy, and GNU make. ccache is used when it is installed. The test command is:

```
make -j4 lint elab unit top && make mutants-ci
```

CI runs it through `.ci/run`, which first installs ccache and Scapy (in a virtual environment under `build/`), runs the first four targets side by side, each into its own log under `build/ci`, prints the time of each step, and ends with the total of passed and failed tests.

| target | what it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on both builds; waivers with their reasons are in rtl/lint/verilator.vlt |
| `test` | every unit testbench (`make unit`) and the top-level regressions of both builds (`make top`), with Scapy dissecting the outputs |
| `elab` | Yosys `read_slang` of each build, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `mutants-ci` | the mutant rows of every unit whose rows are all resolved (every unit except lpm), each on a copy of the RTL against its testbench or eqy proof |
| `top-full` | every top-level test, with all line-rate sizes and more random seeds (not in CI) |
| `mutants` | every row of dv/mutants/mutants.tsv (not in CI); `mutants-check` reports rows whose line moved or is gone |
| `formal` | SymbiYosys proofs of reordering, epoch release and stateful forwarding (not in CI) |
| `model` | the Murphi models (not in CI) |
| `synth`, `synth-UNIT` | synthesis and timing of each unit on ASAP7 (not in CI, see doc/synthesis.rst) |

Every test in CI runs on fixed seeds with assertions on, and every unit testbench and both top-level testbenches start from random initial state (`--x-initial unique`) with a seed per run.

## Measured results

Each figure names the make target and test that measured it. Top-level figures have both channels paced at 100 Gb/s by the testbench's MAC models.

| figure | target | measured | by |
| --- | --- | --- | --- |
| line rate, 64-byte frames, both channels, ingress | no pipeline drop, no tready stall beyond pacing | 100.02 Gb/s per channel, 0 stall cycles, 2,400 packets | `make top` (line_rate_64) |
| line rate, 65-byte frames, ingress data-center, tunnel and full eight-stage programs | as above | 99.97 Gb/s per channel, 0 stall cycles on each | `make top` (line_rate_65, tunnel_rate_65, full_rate_65) |
| line rate, 1,518-byte frames, ingress data-center and tunnel programs | as above | 100.23 Gb/s per channel, 0 stall cycles | `make top` (line_rate_1518, tunnel_rate_1518) |
| line rate, egress VXLAN program, 64, 65 and 1,518 bytes | as above | 100.02, 100.00 and 100.25 Gb/s per channel, 0 stall cycles | `make top` (egress_rate_64, egress_rate_65, egress_rate_1518) |
| start of packet in to start of packet out, ingress | 160 cycles | maximum 139 (64 bytes), 141 (65 bytes), 144 (tunnel, 65 bytes), 136 (full program, 65 bytes) | `make top` |
| start of packet in to start of packet out, egress | 160 cycles | maximum 87 (64 bytes), 85 (65 bytes), 92 (1,518 bytes) | `make top` |
| latency of channel 0 with slow CPU injection | 160 cycles | maximum 158 | `make top` (cpu_slow) |
| cuckoo occupancy at the first insert that goes to the stash | 90% | 95.97%, 95.97% and 95.56% on fixed seeds 11, 12 and 13 | `make unit` (exact testbench) |
| exact-match commands under churn at 96% occupancy with the stash full and one spare slot in 16 | none stated | 1.01 M commands per second per stage, 0 misses in 5,963,648 lookups | `make unit` (exact testbench, churn_seed_21) |
| longest wait of CPU, token and maintenance slots with every class waiting and both channels saturated | 48 cycles | 47, 47 and 47 cycles, channels keep 93.75% of slots | `make unit` (reorder testbench, side_classes_saturated) |
| parser transitions per cycle, six engines | 6 | 6.016 | `make unit` (parser testbench, throughput) |

HITLESS_RESULTS

### Synthesis

Synthesis on ASAP7 at 320 MHz (3.125 ns) runs unit by unit with `make synth-UNIT` (syn/run.sh), outside CI, because Yosys needs about 3.4 KB per cell and the ingress build is of the order of ten million cells, more than a 24 GB machine holds. The slacks are after synthesis only, with ideal clocks and no wires, so they are not sign-off figures. Raw is the netlist as synthesized, buffered is after `repair_design`.

SYNTH_TABLE

## Known issues

Each line is a test that fails, a target that is missed, a check that was not run, or a feature not yet built, with its reason.

KNOWN_ISSUES
