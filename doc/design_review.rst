Design review
=============

The architecture was reviewed before design work by working concrete cases
through it against the requirements. Each row below is a fault shown by such
a case, with the fix now in the design and the test or run that covers
it. Rows 12 to 16 come from a second review of the fixed design. Row 17 is
a limit that was recorded rather than fixed. Rows 18 to 22 come from a
review of the later change that shares the spare pipe slots among tokens,
CPU packets and maintenance, and returns stash entries to the ways.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - A 64-byte Ethernet, IPv4 and UDP frame was marked TRUNCATED because
       the UDP window ran past byte 63. A TCP header at bytes 236 to 255 was
       marked HDR_BEYOND_256 for the same reason, and a transition near the
       packet end waited for bytes that never arrive.
     - High
     - Only the bytes a transition uses are checked and waited for. Other
       window bytes read as zero.
     - Parser unit tests frame64, hdr_256, hdr_cross_256 and
       end_at_packet_end.
   * - 2
     - With 64-byte five-header frames on both channels, contexts held from
       start of packet needed 15 against 12, and a 16-transition packet at
       a reorder head let about 20 packets finish behind it against 16
       entries.
     - High
     - 24 contexts, separate from the 12 loop slots, and a loop slot held
       only during transitions. Reorder queues of 32 entries.
     - Top-level tests line_rate_64 and tunnel_rate_64 (no stall beyond
       pacing). Parser unit test throughput. Top-level deep_then_burst (a
       deep packet followed by a burst of 64-byte packets on one channel).
   * - 3
     - An IPv6 header needs 40 bytes but a transition extracted at most 32,
       and IPv4 with IHL 6 lost its option bytes.
     - High
     - Sixteen extract operations per transition over bytes 0 to 63 past
       the base. Operations past the header length are skipped, so options
       are extracted only when present.
     - Parser unit tests tunnel, ipv4_options and tcp_options. Top-level
       tunnel_rate tests, with Scapy dissecting the outputs.
   * - 4
     - A program change alters a stage's key layout while packets of both
       epochs are in the pipe, and one of them uses an entry built for the
       other program.
     - High
     - Exact and ternary entries carry an epoch mask. New entries go in for
       the shadow epoch, and old ones are deleted after release.
     - Exact unit test of epoch masks. Murphi model exact_move. Top-level
       key_layout_change.
   * - 5
     - Inserts streamed faster than the insertion engine completes them
       under full traffic lost a command. Read tokens could leave the pipe
       with no room for their data.
     - High
     - Command credits per stage and reserved response entries. A command
       takes effect at completion and returns a tagged status. Maintenance
       first took precedence in the reserved slot, which row 19 replaces.
     - Configuration unit tests token_credits and read_token_burst. Exact
       unit tests of streamed commands. Top-level insert_stream, whose
       AXI4-Lite pace may not exceed the completion rate.
   * - 6
     - A 10,000-byte frame against a 9,216-byte limit had already started
       to leave, so it could not be dropped and left cut but looking good.
     - Medium
     - The front end ends the frame at the limit with the error flag on its
       last beat in both builds and counts it as OVERSIZE.
     - Front-end unit tests oversize_default and oversize_small. Top-level
       input_errors.
   * - 7
     - A commit right after a polynomial write let new-epoch packets hash
       with partly computed constants and miss present keys.
     - Medium
     - A commit is refused with SLVERR while a constant engine is busy.
       The busy bit is in the commit status register.
     - Configuration unit test commit_after_polynomial_write. Top-level
       slverr. Murphi model epoch (BusyFromAccept).
   * - 8
     - A slow CPU injection of a 1,518-byte packet sent cut-through held
       channel 0's output for hundreds of cycles.
     - Medium
     - CPU packets are sent store-and-forward. Channels are not held by
       them.
     - Output unit test cpu_merge. Top-level cpu_slow.
   * - 9
     - The first loop cycle of a parser engine held a 256-byte select, the
       ternary compare and the encode, about 4 ns against 3.125 ns.
     - High
     - The second cycle forms the next 32-byte window, and the base add is
       9 bits. If the loop still fails timing, an engine interleaves three
       packets in a three-cycle loop.
     - Not closed: synthesis of one engine was tried twice and did not finish
       within 30 minutes (known issue).
   * - 10
     - A 16-transition packet with entry contention took up to 177 cycles
       against the 160-cycle target.
     - High
     - Stateful index read beside the instruction read, one-cycle crossbar,
       meter multiply after the read, 11-cycle stages (15 for LPM), first
       output beat from the first 64 compacted bytes. The budget is 151.
     - Latency checked on every packet of the top-level tests against 160
       cycles.
   * - 11
     - Egress VXLAN-over-IPv6 encapsulation of 64-byte packets with the
       output held emitted 112 header bytes against a 42-byte reservation
       and overran the output buffer.
     - High
     - The reservation at parse end adds the epoch's header growth. A header
       beyond its reservation is dropped with EMIT_OVERFLOW.
     - Output unit test credits and deparser unit tests of 320 and 321-byte
       headers and reserved rows. The egress encapsulation test with the
       output held has no test yet.
   * - 12
     - A 1,518-byte frame at 100 Gb/s entered the pipe before its last beat,
       so byte counters and meters used a partial length.
     - High
     - A packet stays at its reorder queue head until its last beat has
       arrived, so its length is known at pipe entry.
     - Reorder unit tests random_order and random_order_slow_pop. SymbiYosys
       reorder proof (pop_complete, bounded at 13 cycles).
   * - 13
     - A slow CPU packet whose parse ended early still sent header beats,
       which wrote the freed context of another packet.
     - High
     - Every header beat carries its source and sequence number, and a
       context accepts only beats of its owner.
     - Parser unit test late_beat.
   * - 14
     - After a key or hash change, entries live in both epochs gave false
       hits or misses.
     - High
     - Shadow writes of a stage's exact key slices or hash are refused while
       an exact entry of the stage is live in the shadow epoch or its
       insertion engine has work. Software narrows masks with modify
       commands first.
     - Configuration unit test exact_live_lock. Murphi model exact_move
       (ShadowWriteRule counterexamples).
   * - 15
     - Round-robin service let CPU injection take the channels' line-rate
       slots.
     - Medium
     - The CPU queue is served only in the reserved slot or when neither
       channel head is ready.
     - Reorder unit tests cpu_starvation_rule and
       fairness_and_one_in_sixteen.
   * - 16
     - The split between header and payload of a packet that fails its
       parse was undefined.
     - Medium
     - Any parse failure sets the parse end offset to zero and clears the
       PHV valid bits, so the packet leaves exactly as received.
     - Parser unit tests of failed parses (truncated, ipv4_ihl_low, depth)
       check parse end 0 and a cleared PHV. Output unit test punt_drop.
   * - 17
     - Both channels of 64-byte frames with seven or more headers each
       (Ethernet, five MPLS labels, IPv4) need more than six transitions per
       cycle.
     - Limit
     - None. The traffic is held back at the front end, and the limit is
       recorded in the specification. Parsing several headers per
       transition is later work.
     - No test. The limit is stated in the specification.
   * - 18
     - A table near 92% full with a full stash. Every delete started full
       four-move searches for all 8 stash entries, about 968 slots per
       delete or 13,800 cycles on spare slots alone, so 5,000 deletes took
       about 69 M cycles and queued commands waited behind them.
     - High
     - Each stash entry keeps its four bucket indices. A freed bucket is
       compared with them in one cycle, and a matching entry returns with
       one copy write. Full searches for stash entries run only while the
       command queue is empty, and a new command abandons one before its
       first write.
     - Exact unit tests stash_return and churn_seed_21. Top-level
       hitless_update (a known failure, see the README).
   * - 19
     - Maintenance came first in the reserved slot, and an engine has work
       for most of a churn, so tokens and CPU packets starved. Separate 1 in
       16 guarantees per class instead would leave packets 14/16 x 320 =
       280 M slots/s against 297.6 M at 64 bytes.
     - High
     - One guaranteed slot in 16 and every slot that no channel head takes
       are shared by the waiting side classes (CPU, tokens, maintenance) in
       one round-robin order. Packets keep 300 M slots/s, and no waiting
       class goes more than 48 cycles without a slot, which an assertion
       in the arbiter checks.
     - Reorder unit tests side_classes_saturated and
       spare_slots_against_reference. Top-level spare_slots_64 and
       spare_slots_65, which fail by a few cycles of pacing lag (see the
       README).
   * - 20
     - A delete for stage 2 followed in the next slot by a read token of
       stage 2's way 0. The engine read all four ways in the token's slot,
       so way 0 got two requests and the token read the wrong row, or the
       engine reported NOT_FOUND. The same collision on a move's copy write
       dropped the copy and lost the key.
     - High
     - The engine uses only slots that carry neither a packet nor a token
       for its own stage's exact table.
     - Exact unit test slot_sharing, in both orders. The top-level test is
       not written, because the model does not place entries in the ways.
   * - 21
     - New-epoch ternary entries for stage 2 were queued behind stage 2's
       busy engine, and the commit after them flipped at once. The first
       new-epoch packet reached stage 2 before its entries and missed a key
       present before and after the change.
     - Medium
     - A commit is a barrier in the token queue. It takes effect once every
       earlier token has issued and every earlier exact command has
       completed, and ``COMMIT_STATUS.PENDING`` reads 1 until then. A token
       that waits for one stage's credit no longer holds back tokens of
       other stages.
     - Configuration unit tests commit_barrier, commit_pending_rules and
       tokens_pass_blocked_stage. Top-level commit_barrier (a known
       failure on a scoreboard report, with no new-epoch miss).
   * - 22
     - A key-layout change of an exact table with 5,000 keys needs 10,000
       entries side by side against 8,192 ways and 8 stash places, so about
       2,600 inserts failed and those keys missed after the commit.
     - Medium
     - The specification limits a key-layout change to a table at most
       about 45% full.
     - Top-level key_layout_change under the limit. The test above it
       (key_layout_over, under make top-full) has not been run.
