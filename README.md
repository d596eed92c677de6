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

### Hitless updates

The requirements' third target, measured on the ingress build with both channels at line rate on the full data-center program (`dcfull`, with LPM, ACL and stateful stages) and a parser swap to a program that also parses an MPLS label (`dcfull_mpls`).

| run | updates during the run | traffic | result | by |
| --- | --- | --- | --- | --- |
| full counts | 20 parser swaps by commit, 6,000 exact inserts, 4,000 deletes and 1,000 modifies, 2,000 IPv4 and IPv6 route changes, in 496,053 cycles | 125,944 packets, 0 stall cycles, no late frame, latency maximum 158 | fails with 439 scoreboard errors: the 40 printed are table-version order reports, and the other 399 were counted without their kind (see Known issues) | `make top-full` (hitless_update_full) |
| CI version | 4 parser swaps, 240 inserts, 160 deletes, 100 modifies, 64 route changes in 22,509 cycles | 5,840 packets, 100.0 Gb/s per channel, 0 stall cycles, latency maximum 155 | fails with 24 errors, every one a table-version order report; nothing lost or late, and every output matches its own epoch's prediction | `make top` (hitless_update) |
| commit barrier | 4 commits behind queued route and table writes | 2,885 packets, 0 stall cycles | PENDING seen on every commit, longest request to flip 78 cycles, no new-epoch miss; 3 table-version reports | `make top` (commit_barrier) |
| key-layout change | 309 keys moved to a new key layout with old and new entries side by side (618 at the peak) | 8,302 packets, 0 stall cycles | no FULL status, no miss, passes | `make top` (key_layout_change) |
| deep packet then a burst | a 14-VLAN packet followed by 600 64-byte packets on each channel | 100.03 Gb/s, 0 stall cycles | latency maximum 156, passes | `make top` (deep_then_burst) |
| spare slots | CPU frames, read tokens and exact inserts all waiting at 64 and 65 bytes | longest CPU wait 31 and 30 cycles, read-token turnaround 220 cycles including the pipe | channels fall up to 4 cycles behind pacing (see Known issues) | `make top` (spare_slots_64, spare_slots_65) |

### Synthesis

Synthesis on ASAP7 at 320 MHz (3.125 ns) runs unit by unit with `make synth-UNIT` (syn/run.sh), outside CI, because Yosys needs about 3.4 KB per cell and the ingress build is of the order of ten million cells, more than a 24 GB machine holds. The slacks are after synthesis only, with ideal clocks and no wires, so they are not sign-off figures. Raw is the netlist as synthesized, buffered is after `repair_design`.

| unit | make target | cells | area (µm²) | WC setup, raw and buffered | BC setup, raw | hold, WC and BC |
| --- | --- | --- | --- | --- | --- | --- |
| parser, one engine with its state table | `ABC_AREA=1 make synth-parser_engine` | 677,630 | 94,788 | +1.32 ns, +1.32 ns | +1.83 ns | +0.07 ns, +0.03 ns |
| parser state table with one search port | `ABC_AREA=1 make synth-parser_table_port` | 392,301 | 54,780 | +0.54 ns, +0.54 ns | +0.91 ns | +0.10 ns, +0.05 ns |
| front end, one channel with its 32 KiB buffer | `make synth-frontend` | 7,979 | 9,722 | +0.77 ns, +0.77 ns | +1.03 ns | +0.08 ns, +0.04 ns |
| reorder queues, pipe entry and checksum pre-sum | `make synth-entry` | 190,002 | 38,482 | -0.42 ns, not obtained | +1.14 ns | +0.07 ns, +0.03 ns |
| output unit | `make synth-output` | 296,092 | 66,829 | +0.74 ns, +0.74 ns | +1.01 ns | +0.08 ns, +0.03 ns |

The state table's worst path runs from the search-key input (0.94 ns input budget) through both banks' compare and the priority encoder to the index output (0.94 ns output budget). In the engine the worst path is from the RAM-side bank register to the extraction gather enables. The two halves of the transition loop, timed on the same netlist with syn/parser_loop.tcl, have +1.41 ns (cycle one, raw) and +1.42 ns (cycle two) at the slow corner and +1.83 ns and +2.20 ns at the fast corner, so the two-cycle loop closes at 320 MHz in one engine. The configuration unit, the three stage kinds, the deparser and the six-engine parser have no result with the current RTL (see Known issues). Cells include the RAM macros.

## Known issues

Each line is a test that fails, a target that is missed, a check that was not run, or a feature not yet built, with its reason.

- `programs` (top-level) fails on its deep16 part: 16-transition packets on both channels need more than the parser's six transitions per cycle, so packets queue and reach up to 174 cycles against 160. It is listed in dv/tests/known_failures.txt and does not fail CI.
- `hitless_update`, `hitless_update_full` and `commit_barrier` (top-level) fail on scoreboard reports that one channel's packets saw pending LPM row or trie writes out of order, while every output of the CI runs matches its own epoch's prediction and nothing is lost or late. The likely cause is the scoreboard's choice of table version for punted outputs, which are checked ahead of held ones, but it has not been traced. The kind of 399 of the 439 errors of the full run is not known. All three are listed in dv/tests/known_failures.txt.
- `spare_slots_64` and `spare_slots_65` (top-level) fail: with CPU frames, read tokens and exact inserts all waiting, the channels fall up to 4 cycles (64 bytes) and 2.5 cycles (65 bytes) behind 100 Gb/s pacing. The likely cause is that the shared 1-in-16 slot leaves the channels 93.75% of the slots against the 93% that 64-byte frames need, a margin too small to absorb the pacing jitter, but this has not been traced. Listed in dv/tests/known_failures.txt.
- No top-level test reads exact entries with tokens beside running commands for the same stage, because the model does not place entries in the ways. The exact unit testbench covers both orders (slot_sharing). `key_layout_over` (a key-layout change above the 45% limit, expecting FULL) and `key_layout_change_full` are under `make top-full` and have not been run. The Scapy check does not run on the hitless tests, `commit_stalled_deep` (two programs in flight), `lpm_swap_inflight` and `random_ingress` (routes that its route list does not hold), or the input-error tests (no output dump); the model checks their outputs.
- Frames longer than about 1,900 bytes exceed 160 cycles of latency, because a packet enters the pipe only once its last beat has arrived (so its length is known to the counters and meters).
- The six-engine parser (`make synth-parser`) has not been synthesized: only one engine with its state table and the state table with one search port have results. With six engines the state table has six search ports, and its timing there is not known.
- `make synth` has no result with the current RTL for `synth-config`, `synth-stage-exact`, `synth-stage-lpm`, `synth-stage-ternary` and `synth-deparser`, because the runs did not finish on the shared machine. The last stage figure (a stage with the exact table only, flat, before the stateful restructure) was 989,559 cells at +1.03 ns, and the deparser's was 730,713 cells at +0.64 ns. The whole ingress and egress builds have not been synthesized.
- The entry unit (reorder queues, pipe entry, checksum pre-sum) fails 320 MHz by 0.42 ns at the slow corner on the raw netlist (`make synth-entry`): the read index of a reorder queue's tail array drives 52 loads through one inverter, and it needs a register copy per slice of the array. Its buffered figure was not obtained.
- Five connections between the front end and the output unit (`admit`, `credit_ready`, `buf_read` with its row, `buf_free`, `buf_read_data`) have logic on both sides of the unit boundary, so the unit figures do not cover those paths (doc/synthesis.rst). The boundary check has been run only on the front end, the output unit and the parser slices.
- The output-unit figure was measured before the header rows were rotated onto the buffer banks once for all three sources, a change that is expected to remove about 30,000 cells and has not been synthesized.
- The stateful restructure (registered operand and meter color) was timed only on a slice of `dtx_stateful` with scripts outside the repository: +0.77 ns at the slow corner after `repair_design` (-0.29 ns raw, from unbuffered high-fanout nets). No stage with the new stateful memory has a synthesis result.
- `make pnr` does not exist yet, no reduced layout sizes have been chosen, and no gate-level test has been run.
- Egress VXLAN-over-IPv6 encapsulation of 64-byte frames needs about 1.4 output beats per cycle, more than one 512-bit output stream carries, so the egress line-rate tests at 64 and 65 bytes use VXLAN over IPv4. The outer UDP checksum of VXLAN is sent as zero, because a checksum unit sums containers and cannot cover the payload.
- The reference model applies register, counter and meter write tokens at once, so the tests issue them only while no traffic touches those entries. A meter executed on a punted packet cannot be checked, because the punt sideband carries no timestamp, and no test does so. The specification does not say what an unextracted container holds, and the programs' keys avoid depending on it.
- Mutants: M29 (an LPM read-pipeline reset value) and M33 (a parser wait count one byte short) survive and are not resolved, so `make mutants` fails and the lpm and parser rows are left out of `make mutants-ci`. M14 (a stateful counter write-enable reset value that acts only while the init sequence overrides every counter write) and M26 (a search-store size) are waived with their reasons in dv/mutants/mutants.tsv. M07, M10 and M18 left the table because their lines were rewritten (header rotation in the output unit, shared spare slots, the commit barrier), and M31 to M33 were drawn to take their places.
- The epoch-release proof (`make formal`) has not been rerun since the token queue was changed for per-stage order and the commit barrier. The stateful proofs pass at depths 14 and 13 and the reorder proof at depth 13. Formal is not in CI.
- The liveness run of the exact-match move model (`make model`) was stopped at 450 s after stash return was added, so liveness is not proved for that model. Its safety run passes in 167 s on a loaded machine, close to the five-minute limit.
- Coverage (`make coverage`) is not built.
- The CI run takes far longer than the ten-minute aim. A rehearsal of `.ci/run` on a clean clone with 8 cores, run beside three synthesis jobs, took 313 s for lint, 642 s for the unit testbenches, 1,149 s for the 57 top-level tests of both builds and 1,395 s for elab, side by side, and then about ten minutes for `mutants-ci`. Elab (Yosys reading and flattening each whole build) and the top-level simulations are the longest steps.
