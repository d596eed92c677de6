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

Every test in CI runs on fixed seeds with assertions on. The top-level tests and eight of the twelve unit testbenches also start from random initial state (`--x-initial unique`); the exact, hash, front-end and output testbenches do not yet.

## Measured results

Each figure names the make target that measured it. Top-level figures come from the ingress build with the data-center and tunnel programs, both channels paced at 100 Gb/s by the testbench's MAC models.

| figure | target | measured | by |
| --- | --- | --- | --- |
| line rate, 64-byte frames, both channels | no pipeline drop, no tready stall beyond pacing | 100.02 Gb/s offered per channel, 0 stall cycles, all 2,400 packets out | `make top` (line_rate_64) |
| line rate, 1,518-byte frames, both channels | as above | 100.23 Gb/s per channel, 0 stall cycles | `make top` (line_rate_1518) |
| line rate, tunnel program, 64 and 1,518 bytes | as above | 0 stall cycles at both sizes | `make top` (tunnel_rate_64, tunnel_rate_1518) |
| start of packet in to start of packet out | 160 cycles | maximum 139 (64 bytes), 143 (1,518 bytes), 142 and 143 (tunnel) | `make top` |
| latency of channel 0 with slow CPU injection | 160 cycles | maximum 158 | `make top` (cpu_slow) |
| cuckoo occupancy at the first insert that goes to the stash | 90% | 95.97%, 95.97% and 95.56% on fixed seeds 11, 12 and 13 | `make unit` (exact testbench) |
| parser transitions per cycle, six engines | 6 | 6.016 | `make unit` (parser testbench, throughput) |

The hitless-update target under full-rate traffic (a parser swap, 10,000 exact inserts and deletes and 2,000 route changes in one run) is not measured yet. Its parts run separately: commits under traffic (`make top`, commit_traffic and commit_deep), streamed inserts (`make top`, insert_stream, and the exact testbench), and 2,000 route changes under a lookup every cycle (`make unit`, LPM testbench).

Synthesis on ASAP7 at 320 MHz (3.125 ns) has been run unit by unit with `make synth` (syn/run.sh), outside CI. The slacks are after synthesis only, with ideal clocks and no wires, so they are not sign-off figures.

| block | cells | worst setup slack, slow corner | worst setup slack, fast corner | hold, slow and fast |
| --- | --- | --- | --- | --- |
| one stage (`dtx_stage`, exact table only) | 989,559 | +1.03 ns | +1.15 ns | +0.07 ns, +0.02 ns |
| deparser (`dtx_deparser`) | 730,713 | +0.64 ns | +1.44 ns | +0.07 ns, +0.03 ns |
| output unit (`dtx_output`) | 297,827 | -0.99 ns before and +0.71 ns after `repair_design` | +0.99 ns | +0.08 ns, +0.02 ns |


## Known issues

Each line is a test that fails, a target that is missed, or a feature not yet built, with its reason.

- `programs` (top-level) fails on its deep16 part: 16-transition packets on both channels need more than the parser's six transitions per cycle, so packets queue and reach up to 174 cycles against 160. It is listed in dv/tests/known_failures.txt and does not fail CI.
- Frames longer than about 1,900 bytes exceed 160 cycles of latency, because a packet enters the pipe only once its last beat has arrived (so its length is known to the counters and meters).
- Synthesis of one parser engine at 320 MHz was tried twice and did not finish within 30 minutes (ABC on the state-table TCAM), so whether the two-cycle loop closes is not known.
- The whole ingress and egress builds have not been synthesized or timed, the parser has no synthesis result, and `make pnr` does not exist yet. Each synthesized block is far above the 40,000 cells at which layout has to run at reduced sizes, and no reduced sizes have been chosen.
- On the raw output-unit netlist the header-buffer read row (`hdr_row_q` in dtx_output_rejoin) drives 97 macro address pins from one cell and fails 320 MHz by 0.99 ns. It passes after `repair_design`, but the RTL has no per-bank copy of the row yet.
- The stateful meter color reaches the ALUs combinationally in the same cycle, and the stateful update at position 8 follows the instruction RAM through the operand select. Both paths are untimed.
- No top-level test covers the ternary, LPM or stateful units, because the reference model does not model them yet. They are tested in their unit testbenches and through the stage testbench.
- The egress build is linted and elaborated but has no top-level test.
- No test yet changes a populated table's key layout under full traffic, runs the combined hitless-update target, or sends a deep packet followed by a burst of 64-byte packets on one channel.
- Coverage (`make coverage`) is not built.
- The reorder proof is bounded at 13 cycles and the stateful proofs at 13 and 12; the epoch-release proof is unbounded. Formal is not in CI.
- Mutants (`make mutants`): 24 of the 30 rows are caught by their unit testbenches. M04, M20 and M24 (a loop bound one past the last index) and M26 (a search-store size) survive and are believed equivalent, which has not been proved with eqy. M14 (a stateful counter write-enable reset value) and M29 (an LPM read-pipeline reset value) survive and need a test. Mutants are therefore not in CI.
- Tokens are issued only in the reserved 1-in-16 slot, and a token waiting for a credit holds back every token behind it.
- Entries placed in the exact-match stash are never moved back to the ways.
- The insert_stream test is limited by the AXI4-Lite rate and may not issue commands faster than the insertion engine completes them.
- The CI run takes longer than the ten-minute aim, mostly in the unit and top-level builds.

