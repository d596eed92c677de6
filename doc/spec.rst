Dentex-PP specification
=======================

Dentex-PP is a programmable packet-processing pipeline for two 100G Ethernet
channels. Every packet is stored whole in its channel's packet buffer, while
a copy of its first 256 bytes is parsed by one of six table-driven parser
engines into a 2,048-bit packet header vector (PHV). The PHVs of each channel
are put back into arrival order and enter one match-action pipe that takes
one slot per cycle. After the last stage the deparser builds the new header
bytes from the PHV, and the output unit joins them with the rest of the
packet from the packet buffer.

The parse graph, the keys, the actions, the tables and the emit order are
loaded at run time and can change under full traffic. Every packet is
processed under exactly one program, and a table update never makes a key
that is present before and after the update miss.

Two builds are made from the same units. ``dtx_ingress_top`` has eight
stages and hands headers and forwarding metadata to a traffic manager.
``dtx_egress_top`` has four stages, adds tunnel encapsulation and mirror
truncation, and drives two MAC streams. The ports are listed in
doc/interface.rst and the registers in doc/registers.rst.

Architecture
------------

::

   channel 0, channel 1, CPU injection (AXI4-Stream)
                    |
                front end ------------ packet buffers --------+
                    |                                         |
                  parser (6 engines, 24 contexts)             |
                    |                                         |
            reorder and PHV assembly      AXI4-Lite           |
                    |                         |               |
                pipe entry <-- tokens -- configuration        |
                    |                         ^               |
                  stages ---- responses ------+               |
                    |                                         |
                 deparser                                     |
                    |                                         |
                  output <------------------------------------+
                    |
   channel 0, channel 1, punt (AXI4-Stream)

.. list-table:: Units
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Function
   * - Front end
     - One instance per source (channel 0, channel 1, CPU). Admits packets,
       assigns sequence numbers and epochs, stores packets in the packet
       buffer and copies header beats to the parser.
   * - Parser
     - Six engines with two loop slots and four packet contexts each. They
       share a 256-entry state table.
   * - Reorder and pipe entry
     - A 32-entry reorder queue per source, and the arbiter that emits one
       slot per cycle.
   * - Checksum pre-sum
     - Sums the covered containers of each checksum unit at pipe entry.
   * - Match-action stages
     - Eight (ingress) or four (egress). Each has a key crossbar, four hash
       units, an exact-match table with its insertion engine, an action
       engine and stateful memory. Ingress stage 1 adds LPM, and ingress
       stages 2 and 3 add a ternary table.
   * - Deparser
     - Emits the header bytes from the PHV and updates checksums.
   * - Output
     - One rejoin engine per source, the header buffers and the header
       credits.
   * - Configuration
     - AXI4-Lite slave, shadow banks, token queue, responses, commit and
       epoch release, counters.

Clock, reset and initialization
-------------------------------

The block has one clock, ``clk_i`` (320 MHz, 3.125 ns period), for the
pipeline and the AXI4-Lite port. It has one active-low reset, ``rst_ni``,
which is asserted asynchronously and released through a reset synchronizer.
Because there is one clock domain there is exactly one reset, and no part of
the block can be reset alone.

A reset discards every packet in flight, every partly received frame, every
queued token and every response. It returns all registers to the values in
doc/registers.rst, sets the active epoch to 0, and restarts the sequence
numbers of every source at 0 and the pipe-entry timestamp at 0. After the
reset is released, every unit clears its table memories (exact ways and
stash, ternary, LPM, stateful arrays, counters, meters and the parser state
table) in a hardware init sequence of at most 8,192 cycles, and
``STATUS.INIT_DONE`` is set when all units have finished. Neither
configuration bank holds a program after reset. Every state-table entry is
invalid, every other banked word reads as zero, and the global words hold a
parse start of zero, a first table of 0xFF and a header growth of zero.

.. list-table:: Ports during and after reset
   :header-rows: 1
   :widths: 30 30 40

   * - Ports
     - While reset is asserted
     - After reset is released
   * - ``s_axis_tready_o``, ``s_cpu_tready_o``
     - Low
     - Low until ``STATUS.INIT_DONE``, ``STATUS.COMMITTED`` and
       ``CONTROL.ENABLE`` are all set, then as described in Flow control.
   * - ``m_axis_tvalid_o``, ``m_punt_tvalid_o``
     - Low
     - Low until a packet leaves.
   * - ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_arready_o``
     - Low
     - Transfers are accepted from the first cycle in which the
       synchronized reset is released.
   * - ``s_axil_bvalid_o``, ``s_axil_rvalid_o``
     - Low
     - High only for transfers accepted after reset.
   * - Data and sideband outputs
     - No meaning
     - Meaningful only while their valid is asserted.

No port accepts a transfer while the logic behind it is in reset. A transfer
that you offer in the first cycle after ``rst_ni`` rises waits with its ready
low until the synchronizer releases the logic, and it is never lost. Table
commands written during the init sequence wait in the token queue.

The block has no packet timeout. If a MAC, the traffic manager or the CPU is
reset without the block, it must end any frame it has started, because the
block takes every beat after a start of packet as part of that frame.
Likewise a source that was in the middle of a frame when the block was reset
must not resume that frame, because its remaining beats would be taken as a
new frame.

Rates and latency
-----------------

.. list-table:: Rates
   :header-rows: 1
   :widths: 40 25 35

   * - Load
     - Value
     - Provision
   * - 64-byte frames on both channels
     - 297.6 Mpps
     - 93% of 320 M slots per second
   * - 65-byte frames at 100 Gb/s
     - 294 M beats/s per channel
     - One 512-bit beat per cycle per channel
   * - Nine-header VXLAN-over-IPv6 packets at line rate
     - About 1.4 G transitions/s
     - 4.4 transitions per cycle against six engines
   * - Parser contexts, 64-byte frames with five headers
     - 0.93 x (4 + 10 + 2) = 15 held
     - 24 contexts
   * - Loop slots, nine-header packets at line rate
     - 0.50 x 18 = 9 held
     - 12 loop slots
   * - Slots kept for tokens, CPU packets and maintenance
     - 1 in 16
     - Packets keep 300 M slots per second

The latency target is 160 cycles from the first input beat of a packet to
the first output beat of the same packet.

.. list-table:: Latency budget
   :header-rows: 1
   :widths: 70 30

   * - Section
     - Cycles
   * - Front end and context allocation
     - 4
   * - Parse, 4 + 2 per transition (16 transitions)
     - up to 36
   * - PHV completion, reorder and pipe entry, uncontended
     - 4
   * - Pipe entry contention (round robin and reserved slot)
     - up to 3
   * - Stages, 11 each and 16 for the LPM stage (ingress)
     - 93
   * - Deparser
     - 7
   * - Output rejoin to first beat
     - 5
   * - Total, 16 transitions
     - 152

A stage of 11 cycles is spent as one cycle for the crossbar, two for the
hash, three for the table read and compare, one for result select, one for
the stateful operand and the meter refill, one for the stateful compute,
one for the ALUs and one for the output. The instruction and stateful reads
are addressed from result select, so they add no cycle of their own. The
LPM stage spends eight cycles from its first table read to its result
instead of three, so it takes 16 cycles. The egress build has four stages
and a wide margin. The first output beat leaves as soon as the first 64
header bytes are compacted.

A packet enters the pipe only after its last beat has arrived (see Slots and
ordering). At 100 Gb/s the last beat of a 1,518-byte frame arrives about 38
cycles after its first, before a 16-transition parse ends, so the
160-cycle target holds for frames of up to 1,518 bytes. A longer frame adds
the time its tail takes to arrive beyond that point, and a frame longer than
about 1,900 bytes exceeds 160 cycles.

Slots and ordering
------------------

The pipe entry arbiter emits exactly one slot per cycle. A slot carries a
packet's PHV and metadata, a configuration token, or nothing. A slot never
waits once it has entered the pipe, and no stage has a stall input.

Candidates are the heads of the three reorder queues (channel 0, channel 1,
CPU), the token offered by the configuration unit, and the maintenance
requests of the stages' insertion engines. The two channel heads are served
round robin and take every slot except those given to the side classes
below.

The CPU queue, the token queue and maintenance are the three side classes.
The CPU class waits while the CPU head is valid, the token class while a
token is offered, and the maintenance class while any stage raises a
maintenance request. The side classes share these slots:

* every 16th cycle (the reserved slot), when at least one of them waits,
* every cycle in which neither channel head is ready.

Both kinds of slot go to the waiting side classes in one round-robin order
(CPU, token, maintenance), starting after the class that was served last.
A maintenance grant is an empty slot, which every insertion engine can use.
When no side class waits, the reserved slot goes to the channels, and when
nothing waits at all the slot is empty.

With both channels saturated and every side class waiting, the channels
keep 15 slots in 16 (300 M slots per second) and each side class gets one
slot in 48. A side class that waits for 48 consecutive cycles is served in
one of them. CPU injection takes a slot from a ready channel head only in
the reserved slot, so it never takes a channel's line-rate slot.

Each packet carries its source, a 16-bit sequence number of its source and a
one-bit epoch, all given at admission. The reorder queue of a source holds
32 entries, and a finished parse is written at index sequence mod 32. A
packet becomes its queue's head only when both its parse result and its last
beat have arrived, so its length is known when it enters the pipe. Byte
counters and meters therefore always see the whole packet.

Packets of one source enter the pipe in sequence order and leave the output
in the same order. Packets of different sources have no order relative to
each other, except that CPU packets merged into a channel stream go in at
packet boundaries.

Every memory that a slot touches is read and written at one fixed position
within its stage, and a token writes the memory at that same position. A
packet ahead of a token therefore never sees the token's write, and a packet
behind it always does. Hitless updates rest on this rule. Exact-match
commands are the exception, because they take effect when the insertion
engine completes them (see Exact match).

Front end
---------

The front end has one instance per source. Each instance accepts 512-bit
AXI4-Stream beats, writes every byte of the packet into its packet buffer,
and copies bytes 0 to 255 to the parser context that it took at the start of
the packet. The channel buffers hold 32 KiB each (512 rows of 64 bytes) and
the CPU buffer holds 16 KiB (256 rows). Every packet starts on a new row and
takes ceil(length / 64) consecutive rows, wrapping at the end of the buffer.

A start of packet is admitted only when all of these hold:

* admission is enabled (``STATUS.INIT_DONE``, ``STATUS.COMMITTED`` and
  ``CONTROL.ENABLE`` are set),
* a parser context is free,
* the source has fewer than 32 packets admitted and not yet taken from its
  reorder queue,
* the output has 5 header rows (320 bytes) free for the source,
* the packet buffer has a free row.

Until then ``tready`` stays low on the first beat. At admission the packet
gets the next sequence number of its source (from 0 after reset, wrapping at
65,536) and the active epoch. Within a packet ``tready`` falls only when the
packet buffer is full. Clearing ``CONTROL.ENABLE`` stops admission at the
next start of packet.

Each source has a frame limit register (default and maximum 9,216 bytes). A
frame longer than its limit is ended at the limit, and the rest of the input
frame is accepted and discarded. The packet is marked oversize and errored,
is processed normally, and leaves with the error flag on its last beat in
both builds. An error flag on the last input beat marks the packet errored
in the same way. A frame shorter than 14 bytes is a runt. It fails its parse
with reason RUNT whatever the program does, and its transition count is the
one that the program made.

Parser
------

Engines and contexts
~~~~~~~~~~~~~~~~~~~~

The parser has six engines. Each engine has two loop slots and alternates
between them every cycle, so its two-cycle transition loop still completes
one transition per cycle. Each engine also has four packet contexts, 24 in
all. A context holds a packet's 256-byte header region and its PHV builder
from the start of the packet until its PHV is written to the reorder queue.
A packet holds a loop slot only from its first transition to its last. The
front end gives each packet the free context of the least loaded engine.

The front end tags every header beat with its source and sequence number,
and a context accepts only beats of the packet that owns it. A late beat of
a packet whose parse ended early therefore cannot write a context that has
been given to another packet.

Program
~~~~~~~

The parse graph is held in the state table. Its 256 entries each have a
ternary side (``parse_tcam_entry_t``) and a RAM side (``parse_action_t``).
The parse start word (``parse_start_t``) gives the first state and the first
four match fields. Both are double-banked, and a packet uses the bank of its
epoch throughout its parse. The bit layouts are in doc/interface.rst.

.. list-table:: RAM side of a state-table entry
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ``end_code``
     - 0 continue, 1 accept, 2 reject. Code 3 is treated as reject.
   * - ``reject_reason``
     - Reason code of a reject (16 to 31 are set aside for it).
   * - ``next_state``
     - State of the next transition.
   * - ``length``
     - Header length, a constant or taken from a field (below).
   * - ``min_length``
     - Smallest legal header length.
   * - ``next_match``
     - Four match fields of the next transition, each an enable and a window
       offset of 0 to 31.
   * - ``extract``
     - Sixteen extract operations, each an enable, a destination container
       and a source offset of 0 to 63 past the base.

Transition
~~~~~~~~~~

A parse starts at base offset B = 0 with the state and match fields of the
parse start word. A transition at base B works on a 32-byte window whose
byte w is packet byte B + w. Window bytes past byte 255 or past the end of
the packet read as zero, and so does window byte 32.

#. Each enabled match field f reads the big-endian 16-bit value of window
   bytes ``offset`` and ``offset + 1``. A disabled field reads as zero.
#. The key ``{fields[3], fields[2], fields[1], fields[0], state}`` is looked
   up in the ternary side. The lowest-index valid entry with
   ``(key & care) == value`` wins.
#. The header length L is computed from the RAM side of the winning entry.
#. The checks below are made.
#. The extract operations are applied.
#. On continue, B advances by L and the next state and match fields are
   taken. On accept, the parse ends with parse end offset B + L.

The header length is ``add`` when ``from_field`` is clear. Otherwise v is the
big-endian 16-bit value of window bytes ``field_offset`` and
``field_offset + 1``, and L = (((v & ``field_mask``) >> ``field_shift``) <<
``scale_shift``) + ``add``, saturated at 511. The IPv4 header length, for
example, uses mask 0x0F00, shift 8, scale 2 and add 0.

An extract operation whose source lies inside the header (offset + width <=
L) copies width bytes, starting at packet byte B + offset, into its
container in big-endian order and sets the container's valid bit. Width is
the container's width (1, 2 or 4 bytes). Other operations are skipped, which
is how optional fields such as IPv4 and TCP options are extracted only when
present. Operations are applied in index order, and a later operation or
transition overwrites an earlier one. An operation whose container index is
112 or more is ignored. Extract sources are read from the header region
directly, not from the window.

Used bytes and waiting
~~~~~~~~~~~~~~~~~~~~~~

Only the bytes that a transition uses are checked and waited for. They are:

* the two bytes of each enabled match field (B + offset and B + offset + 1),
* the two bytes of the length field when ``from_field`` is set,
* the source bytes of every extract operation that is applied,
* the header end byte B + L - 1 when L > 0.

On a state-table miss there is no entry, so only the match-field bytes are
used. A transition waits until its context has received every byte that it
uses, or until the end of the packet is known. Parsing therefore starts with
the first beat.

Order of checks
~~~~~~~~~~~~~~~

A parse ends with accept or with the first failing check, in this order:

#. A used byte at index 256 or above gives HDR_BEYOND_256. A header that
   ends exactly at byte 256 (B + L = 256) is legal, and the payload starts
   there.
#. A used byte at or past the packet length gives TRUNCATED.
#. L below ``min_length``, or L = 0 on a continue, gives BAD_LENGTH.
#. A state-table miss gives NO_MATCH.
#. A 17th transition gives TOO_DEEP. It is detected before its lookup, so a
   packet whose 16th transition continues fails with TOO_DEEP.
#. A reject end code gives the entry's ``reject_reason``.

Checks 1 to 3 need the winning entry, so on a miss only checks 1 and 2 are
made on the match-field bytes before NO_MATCH.

Result
~~~~~~

An accepted parse gives the PHV, the parse end offset (0 to 256) and the
number of transitions made (1 to 16). Any failure sets the parse-fail flag
and the reason, sets the parse end offset to zero and clears every PHV valid
bit, so the packet leaves exactly as it was received. The transition count
of a failed parse includes the failing transition, and a TOO_DEEP parse
reports 16. The punt mask bit of the reason chooses punt, otherwise the
packet is dropped. A failed packet still travels the whole pipe as a slot so
that it is counted and its buffer rows are freed, but no stage looks up or
updates state for it.

Loop timing
~~~~~~~~~~~

Each half of the two-cycle transition loop must close on its own at 320 MHz.
The first cycle starts at the loop slot register. It selects the match fields
from the registered window, compares the key with every entry of both banks
of the state table, takes the match vector of the packet's epoch and encodes
the lowest matching index, which is registered as the address of the RAM
side. The second cycle starts at the RAM output. It selects the length field,
masks, shifts and scales it, checks the header end against byte 256 and the
bytes received, adds the length to the base and forms the next window from
the header region. The checks compare the scaled field with limits formed
from the base and the constant part of the length, so only one add lies
between the shifters and the window shifter.

The slacks below are post-synthesis figures (Yosys with ABC's area script,
OpenSTA without wires). "Buffered" is after OpenROAD's ``repair_design``,
which buffers the high-fanout nets that Yosys leaves alone. The path groups
end at the RAM-side address and enable pins (cycle one) and at the loop slot
register (cycle two).

.. list-table:: Post-synthesis setup slack of the loop at 320 MHz (ps)
   :header-rows: 1

   * - Block
     - Half
     - WC
     - WC buffered
     - BC
     - BC buffered
   * - ``parser_engine``
     - Cycle one
     - +1408
     - +1607
     - +1829
     - +1912
   * - ``parser_engine``
     - Cycle two
     - +1420
     - +1420
     - +2198
     - +2198

You synthesize one engine with its state table by
``ABC_AREA=1 make synth-parser_engine`` and then time the
two halves with the following command, which writes ``loop_*.rpt`` next to
the other reports::

   make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk \
     WORK_HOME=$PWD/build/syn/parser_engine DESIGN_NAME=dtx_parser \
     DESIGN_NICKNAME=parser_engine run RUN_SCRIPT=$PWD/syn/parser_loop.tcl

The area script of ABC is used because the speed script did not finish within
an hour on the 425,000 gates of one engine with its state table.

PHV and metadata
----------------

The PHV has 112 containers, each with a valid bit.

.. list-table:: Containers
   :header-rows: 1
   :widths: 25 25 25 25

   * - Class
     - Container index
     - Width
     - PHV bytes
   * - c8
     - 0 to 31
     - 8 bits
     - 0 to 31
   * - c16
     - 32 to 79
     - 16 bits
     - 32 to 127
   * - c32
     - 80 to 111
     - 32 bits
     - 128 to 255

In the PHV byte view used by the key crossbar, container c8[i] is byte i,
c16[i] is bytes 32 + 2i and 33 + 2i, and c32[i] is bytes 128 + 4i to
131 + 4i, each container most significant byte first.

Intrinsic metadata (``meta_t``) travels beside the PHV. It is 32 bytes, byte
0 being the most significant.

.. list-table:: Metadata bytes
   :header-rows: 1
   :widths: 15 25 60

   * - Bytes
     - Field
     - Value at pipe entry
   * - 0
     - ``egress_port``
     - From the first-beat sideband (egress build), else 0.
   * - 1
     - ``egress_queue``
     - As ``egress_port``.
   * - 2
     - ``mirror_session``
     - As ``egress_port``.
   * - 3
     - ``next_table``
     - The first table of the packet's epoch.
   * - 4
     - ``reason`` in bits 5:0
     - Reason of a failed parse, else 0.
   * - 5
     - Flags: bits 7:6 ``src``, 5 ``epoch``, 4 ``drop``, 3 ``punt``,
       2 ``parse_fail``, 1 ``rx_error``, 0 ``oversize``
     - As set by the front end and the parser.
   * - 6
     - ``out_channel`` in bit 0
     - The packet's own channel, or the CPU packet's ``out_channel``.
   * - 7
     - ``transitions``
     - Transitions made by the parser.
   * - 8 to 9
     - ``parse_end``
     - Parse end offset, 0 after a failure.
   * - 10 to 11
     - ``pkt_len``
     - Packet length in bytes after any oversize cut.
   * - 12 to 13
     - ``trunc_len``
     - Zero.
   * - 14 to 15
     - ``seq``
     - Sequence number.
   * - 16 to 19
     - ``timestamp``
     - Free-running cycle count at pipe entry.
   * - 20 to 27
     - ``csum_presum``, unit 3 in bytes 20 to 21 down to unit 0 in bytes
       26 to 27
     - Pre-sums of the checksum units.
   * - 28 to 31
     - ``scratch``
     - Zero.

Unused bits read as zero. Multi-byte fields are big-endian.

Match-action stages
-------------------

Stage pipeline
~~~~~~~~~~~~~~

.. list-table:: Positions within a stage (cycles after the slot enters)
   :header-rows: 1
   :widths: 20 80

   * - Position
     - Work
   * - 0
     - Key crossbar
   * - 1 to 2
     - Hash
   * - 3 to 5
     - Table read and compare. The exact ways and stash are read or written
       at position 3 only.
   * - 6
     - Result select. The ternary result arrives here. The selected action
       id reads the metadata slice of the instruction, and the stateful
       index reads the meters.
   * - 7
     - Stateful operand select and meter refill. The ALU slices of the
       instruction and the register and counter arrays are read.
   * - 8
     - Stateful compute
   * - 9
     - ALUs, with the registered stateful result
   * - 10
     - Next-table predicate and output register

In the LPM stage the LPM result arrives at position 11, and the work of
positions 6 to 10 moves to positions 11 to 15. All units of a stage are
padded to the stage's latency.

Table selection
~~~~~~~~~~~~~~~

The upper nibble of a table id names the stage and the lower nibble the
table kind (0 exact, 1 ternary, 2 LPM IPv4, 3 LPM IPv6). A stage processes a
packet slot only when the packet's parse has not failed, ``next_table``
names this stage, the stage has a table of that kind, and the table's
``enable`` bit is set in the packet's epoch. Otherwise the slot passes
unchanged, ``next_table`` included. A packet whose ``next_table`` names an
earlier stage, a stage that does not exist, or 0xFF passes every remaining
stage unchanged. Tokens act only in the stage they name, and empty slots
pass.

A packet that an action drops or punts is still processed by later stages.
Only a failed parse skips lookups and state updates.

.. list-table:: Stage features
   :header-rows: 1
   :widths: 30 70

   * - Build and stage
     - Tables
   * - Ingress stage 0 and stages 4 to 7
     - Exact, stateful
   * - Ingress stage 1
     - Exact, LPM IPv4 and IPv6, stateful
   * - Ingress stages 2 and 3
     - Exact, ternary, stateful
   * - Egress stages 0 to 3
     - Exact, stateful

Key crossbar
~~~~~~~~~~~~

Each table of a stage has its own 64-byte key, built in one cycle by 64 byte
selectors that are double-banked. Selector values 0 to 255 take a PHV byte,
256 to 287 take metadata bytes 0 to 31, and any other value gives zero. The
crossbar reads the PHV and metadata as they enter the stage. Key byte 0 is
the most significant byte of the 512-bit key.

.. list-table:: Key bytes used by each table kind
   :header-rows: 1
   :widths: 40 60

   * - Table kind
     - Key bytes
   * - Exact
     - 0 to 15 (128 bits)
   * - Ternary
     - 0 to 19 (160 bits)
   * - LPM IPv4
     - 0 to 3 (the address)
   * - LPM IPv6
     - 0 to 7 (the top 64 address bits)

Hash
~~~~

Each stage has four CRC-32 units, each with a polynomial and a 64-bit byte
mask in each bank. Unit h computes

   h(x) = M(x) x^32 mod P(x)

where M is the 512-bit key, taken from key byte 0 and its most significant
bit first, with every byte whose ``byte_mask`` bit is zero read as zero. Bit
i of ``byte_mask`` covers key byte i. P is the polynomial in normal form, so
bit i of ``polynomial`` is the coefficient of x^i and x^32 is implied. The
initial value is zero, and there is no reflection and no final inversion.

The insertion engine hashes only the 128-bit exact key. So that lookups and
inserts agree, the stage zeroes key bytes 16 to 63 at the hash input when the
applied table is the exact table. Hash operands and hash-based stateful
indices of a packet that applies the exact table therefore cover key bytes 0
to 15 only. For ternary and LPM tables they cover all 64 key bytes.

The hashes are used in three places. Exact way i is indexed by bits 10:0 of
hash i. An ALU operand can take a hash (low bits). A table can take its
stateful index from a hash (low bits).

Writing a polynomial or mask to a bank starts a constant engine for that
bank, which computes the folding constants for up to 512 cycles. While it
runs, a commit is refused, and exact commands to the stage wait in the token
queue.

Exact match
~~~~~~~~~~~

Each stage has 8,192 exact entries as four ways of 2,048, with way i indexed
by hash i, plus an 8-entry stash. An entry (``exact_entry_t``) holds a
128-bit key, an action id, 64 bits of action data and a two-bit epoch mask.
Bit e of the mask makes the entry live in epoch e, and a mask of zero marks
a free place.

A lookup reads the four ways and the stash in the same slot. It hits when a
way entry at its hash index, or a stash entry, has the packet's key and bit
e of its mask set for the packet's epoch e. Two hits are legal, because an
entry can sit in two places during a move, and they carry the same result.
A hit gives the entry's action id and data. A miss gives the table's default
action and data from the packet's epoch bank.

Insertion commands
~~~~~~~~~~~~~~~~~~

Each stage has one insertion engine, which is the only writer of its exact
table. It takes insert, delete and modify commands from tokens into an
8-entry command queue. The configuration unit sends such a token only
against one of the stage's eight command credits, and the credit returns
when the command completes. Commands of one stage complete in arrival order.
A command takes effect when the engine completes it, not when its token
passes, and it returns a response with the token's tag, its status and zero
data.

The engine reads or writes its ways only in a slot that carries neither a
packet that looks up this stage's exact table nor a token for it (a command
or an ``EXACT_READ``). A way RAM therefore never gets two requests in one
slot, and a read token always returns the row that it names. The engine
raises a maintenance request while it has a command queued or running. An
insert first finds a complete cuckoo path by a breadth-first search of at
most four moves, reading all four ways at once in each free slot. It then
carries out the moves from the free end back to the new key. Each move
writes the entry to its new place before the next write overwrites the old
place, so a key present before and after the insert is found in every slot.
If no path exists, the entry goes to the stash. The first insert that goes
to the stash counts as the first failure for the occupancy figure.

.. list-table:: Command results
   :header-rows: 1
   :widths: 15 85

   * - Command
     - Result, first matching row wins
   * - Insert
     - Mask 00 gives BAD_COMMAND. An entry with the key and a mask that
       overlaps the given mask gives EXISTS. Mask 11 while the two banks hash
       the stage differently gives HASH_MISMATCH. Otherwise the positions
       are computed with the hash of the epoch that the mask names (bank 0
       for mask 11), and the entry is placed at a free way (OK), through a
       cuckoo path (OK), in the stash (STASHED), or not at all (FULL).
   * - Delete
     - Mask 00 gives NOT_FOUND. Mask 11 while the banks hash differently
       gives HASH_MISMATCH. Otherwise the key is looked for at the positions
       given by the hash of the epoch that the mask names, and every entry
       with the key whose mask overlaps the given mask is cleared (OK), or
       NOT_FOUND when there is none.
   * - Modify
     - As delete, except that every such entry takes the given action id,
       action data and mask in place (OK).

"The banks hash the stage differently" means that any polynomial or byte
mask of the stage differs between bank 0 and bank 1.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - Done. Also returned by every read token.
   * - 1
     - STASHED
     - Inserted in the stash.
   * - 2
     - FULL
     - No path and the stash is full. Nothing changed.
   * - 3
     - NOT_FOUND
     - No entry matched. Nothing changed.
   * - 4
     - EXISTS
     - The key is already live in a named epoch. Nothing changed.
   * - 5
     - HASH_MISMATCH
     - An entry would be live in both epochs while the banks hash
       differently. Nothing changed.
   * - 6
     - BAD_COMMAND
     - Insert with mask 00. Nothing changed.

Stash return
~~~~~~~~~~~~

Entries go back from the stash to the ways when room appears. Each stash
entry keeps its four rows, one per way, computed with the hash of the bank
that its mask names when it is stashed (bank 0 for mask 11). A modify of a
stash entry keeps them. They stay correct because a mask can change banks
only between 11 and 10, which needs both banks to hash alike, and because a
bank whose epoch has a live entry cannot be rewritten.

A delete frees a way place in the slot of its write. The engine compares
the freed row with the kept row of that way of every stash entry in that
cycle. The lowest-numbered matching stash entry is written into the freed
place by the delete's own write, which replaces the deleted entry, and the
stash copy is cleared in the next cycle. A lookup in between finds the
entry in both places with one result. A return therefore costs no way slot
beyond the delete's own read and write.

A place can also open without matching a kept row, for example when a
delete frees the other row of an occupant. Whenever the command queue is
empty and a way has been written since the last sweep, the engine sweeps
the stash in index order. For each stash entry it runs the search of an
insert, rooted at the kept rows, and if a path exists it carries out the
moves, writes the entry into its kept row and then clears the stash copy.
A failed search leaves the entry where it is. Such a refill returns no
response and counts as work neither for the commit barrier nor for the
shadow-bank write check, because every entry that it moves is live in the
epoch whose bank placed it. Like a command, it uses every slot in which the
ways are free, but it raises no maintenance request of its own.

A command that arrives while a refill is still searching abandons the
search before any write. The engine first lets the search's hash requests
in flight return (at most seven cycles), then starts the command. A refill
that has found its path completes it first (at most four moves and the copy
write). The sweep resumes at the same stash entry when the queue is empty
again.

Command rate
~~~~~~~~~~~~

When every packet looks up the table, the engine gets only the spare slots
that the pipe entry arbiter gives to tokens and maintenance. The rate below was measured with
one slot in 16 for tokens and maintenance together, taken in turn, and a
lookup in every other slot (20 M spare slots per second at 320 MHz, against
22.4 M left by 64-byte frames on both channels). The table was first filled
to the first FULL status, so that it stays above the first-failure occupancy
with the stash full, and then took inserts of new keys alternating with
deletes of present keys.

.. list-table:: Sustained command rate
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Occupancy during the run
     - 7,925 entries (96.7%) at the start, 7,858 (95.9%) at the end
   * - Commands completed
     - 20,000 (10,000 inserts, 10,000 deletes) in 6,362,862 cycles
   * - Commands per spare slot
     - 0.050
   * - Commands per second at 320 MHz
     - 1.01 million
   * - Stash entries returned during the churn
     - 34, all on deletes
   * - Stash entries returned by refill once the churn ended
     - 8
   * - Inserts that returned FULL
     - 67
   * - Test
     - ``churn_seed_21`` of the exact-match unit testbench (``make unit``)

A delete needs two way slots and its token one spare slot. Inserts take
most of the rest, because at this occupancy a new key often needs a search
of several levels, and an insert that ends FULL has searched every level.
No refill ran during the churn, because a token was waiting for every spare
slot that maintenance did not take. Once the commands ended, the next sweep
moved all 8 stash entries into the ways. At 64-byte line rate the rate scales
with the spare slots to about 1.1 million commands per second. While CPU
packets also wait for the side slots, tokens and maintenance get one slot in
48 each instead of one in 32, and the rate falls by a third. The
10,000 commands of a hitless update therefore take about 10 ms at this
occupancy.

Changing a key or hash
~~~~~~~~~~~~~~~~~~~~~~

Entries live in both epochs are correct only while both banks build the
exact key and hash it alike. A write of a stage's exact key slices
(``CFG_XBAR`` index 0 or 1) or of its hash configuration (``CFG_HASH``) to
the shadow bank is therefore refused while any exact entry of that stage is
live in the shadow epoch or the stage's insertion engine has work. You
change the key layout or the hash of a populated table in these steps:

#. Narrow every entry of the stage to the active epoch with modify
   commands.
#. Write the new key slices or hash configuration to the shadow bank, and
   wait for ``COMMIT_STATUS.ENGINE_BUSY`` to clear.
#. Insert the new entries with the shadow epoch's mask.
#. Commit, and wait until the old bank has drained.
#. Delete the old entries by their old epoch's mask.
#. Copy the new key and hash configuration into the now idle bank, then
   widen the new entries to mask 11 with modify commands.

From step 3 to step 5 every key has an old and a new entry, so the table
must hold twice its keys. A key-layout or hash change of a populated exact
table is therefore limited to tables at most about 45% full. At that limit,
3,686 keys need 7,372 entries, 90% of the 8,192 way places, which is the
occupancy that inserts reach before their first failure. The 8 stash places
are not counted on. A table of 5,000 keys would need 10,000 entries against
8,200 places, so at least 1,800 inserts of step 3 would return FULL and
those keys would miss after the commit.

A ternary key change follows the same steps with ternary writes, but the
hardware does not check it. LPM records carry no epoch. An action id that
an LPM record, or an entry live in both epochs, refers to keeps its meaning
across a commit, and a new meaning takes a new action id.

Ternary match
~~~~~~~~~~~~~

Ingress stages 2 and 3 each have a ternary table of 512 entries. An entry
(``ternary_entry_t``) holds a 160-bit value, a 160-bit care mask, a valid
bit, a two-bit epoch mask, an action id and 64 bits of action data. The key
is key bytes 0 to 19, key byte 0 being the most significant. An entry hits
when it is valid, bit e of its epoch mask is set for the packet's epoch e,
and ``(key & care) == (value & care)``. A care bit of 1 compares, and value
bits whose care bit is 0 are ignored. The lowest-index hit wins, and a miss
gives the table's default. The result arrives at position 6.

A ``TERNARY_WRITE`` token writes a whole entry, action included, in one
slot, and a ``TERNARY_READ`` token returns the entry as stored. After init
every entry is zero and therefore invalid.

LPM
~~~

Ingress stage 1 holds the LPM unit. Table kind 2 looks up an IPv4 address
in key bytes 0 to 3, and table kind 3 looks up the top 64 bits of an IPv6
address in key bytes 0 to 7. Both give a 12-bit next hop, which indexes
4,096 next-hop records of an action id and 64 bits of action data. Next hop
0 means no route, so the lookup misses and gives the table's default, and
record 0 is never used by a lookup. The result arrives at position 11.

IPv4 uses the segment-table scheme of "A Fast IP Routing Lookup Scheme for
Gigabit Switching Routers" (Section III). The segment table has 65,536
16-bit entries indexed by address bits 31:16, stored as 8,192 rows of eight.
Bit 15 of an entry is the pointer flag.

* With the flag clear, bits 11:0 hold the next hop.
* With the flag set, bits 14:11 hold k - 1 and bits 10:0 a block of 128
  entries in the next-hop pool. The segment's next-hop array has 2^k
  entries (k from 1 to 16).

The pool index is the block base (block x 128) with its low k bits replaced
by the next k address bits (bits 15 down to 16 - k). There is no adder, so an
array always starts on a block boundary, and an array larger than a block
must start at a multiple of its own size. The pool holds 262,144 12-bit next
hops in 8,192 rows of 32. A lookup takes at most three SRAM reads (segment,
pool and record).

IPv6 prefixes up to /64 use a multibit trie of eight levels with 8-bit
strides. Level 0 is the root of 256 entries, held in flip-flops and indexed
by key byte 0. Levels 1 to 7 each have their own RAM of 8,192 entries, which
is 32 nodes of 256 entries. A trie entry holds a 5-bit child node (0 for
none) and a 12-bit next hop. When the entry read at level L has a nonzero
child c, level L + 1 is read at entry c x 256 + b, where b is key byte
L + 1. The lookup
keeps the next hop of the deepest entry that it reads, even when that next
hop is 0. Entries are leaf-pushed, so you must store in every entry the
next hop of the longest prefix that covers it. Node 0 of levels 1 to 7 is
never reached by a lookup.

You build a route change in free space and publish it with one token write
of a segment row or a trie entry. Segment and pool writes replace a whole
row, because the SRAM macros have no write mask, so you must keep a copy of
every row that you write. A lookup reads each memory at one fixed position,
so it sees the complete old or the complete new result for its address,
never a mix. An IPv4 route of length p up to 16 covers 2^(16 - p) segment
entries, so a /8 spans 32 rows. Such a change switches each address at the
write of its own row, and an IPv6 change that spans several root entries
switches each address at the write of its own entry. Space that an update
frees can be reused once a later read token to the
stage has returned, because every packet that could still read it was ahead
of that token.

Table configuration
~~~~~~~~~~~~~~~~~~~

Each table of each stage has a double-banked ``table_cfg_t`` word.

.. list-table:: Table configuration
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ``enable``
     - The table exists for packets of this epoch. A disabled table passes
       the slot unchanged.
   * - ``default_action``, ``default_data``
     - Result of a miss.
   * - ``sf_index_src``
     - Stateful index source: 0 none, 1 action data, 2 hash, 3 none.
   * - ``sf_hash``
     - Hash unit of a hash index.
   * - ``sf_data_lsb``
     - Lowest action-data bit of a data index.

Action instructions
~~~~~~~~~~~~~~~~~~~

The table result (or the default on a miss) gives a 5-bit action id and 64
bits of action data. The action id selects one of 32 instructions in the
stage's double-banked instruction memory. An instruction has eight slices.
Slices 0 to 6 hold 16 ALU instructions each, slice s driving containers 16s
to 16s + 15. Slice 7 holds the metadata instruction, which also carries the
stateful operation and the next-table predicate.

Every ALU reads the PHV and metadata as they entered the stage, so the ALUs
act in parallel. The operand is cut to the width of the destination
container.

.. list-table:: ALU operations
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Operation
     - Result
   * - 0
     - NOP
     - Container unchanged.
   * - 1
     - SET
     - Container = operand, valid set.
   * - 2 to 6
     - ADD, SUB, AND, OR, XOR
     - Container = container op operand, modulo the width. Valid unchanged.
   * - 7, 8
     - SHL, SHR
     - Container shifted by operand bits 4:0, zero filled. Valid unchanged.
   * - 9
     - SET_VALID
     - Valid set, value unchanged.
   * - 10
     - CLR_VALID
     - Valid cleared, value unchanged.

Codes 11 to 15 act as NOP.

.. list-table:: Operand sources
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Source
     - Operand
   * - 0
     - IMM
     - ``imm``, zero-extended.
   * - 1
     - DATA
     - Container-width bytes of action data from byte ``select[2:0]``.
       Action data byte 0 is bits 63:56, and bytes past 7 read as zero.
   * - 2
     - CONTAINER
     - Container ``select`` of the same size class (for a c16 destination,
       c16[select]). An index past the class reads zero.
   * - 3
     - HASH
     - Hash ``select[1:0]``.
   * - 4
     - META
     - Container-width metadata bytes from byte ``select[4:0]``, big-endian.
       Bytes past 31 read as zero.
   * - 5
     - STATEFUL
     - The stage's stateful result.

Codes 6 and 7 read zero.

The metadata instruction has five field operations. Each one, when
enabled, writes its field from its ``imm`` or, with ``from_data`` set, from
action data bytes starting at ``data_byte``. The fields are ``egress_port``,
``egress_queue`` and ``mirror_session`` (8 bits each), ``trunc_len`` (16
bits) and the low 16 bits of ``scratch``. The disposition sets the drop
flag (1) or the punt flag (2) and writes ``reason``, and 0 leaves both
alone. A later disposition overwrites the reason.

The next table is chosen on the PHV after the ALUs. The predicate gives true
or false, and ``next_table`` becomes ``next_true`` or ``next_false``.

.. list-table:: Next-table predicates
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Kind
     - True when
   * - 0
     - ALWAYS
     - Always.
   * - 1
     - CONTAINER_BIT
     - Bit ``bit_index`` of ``container`` is set (bits past the width read
       zero).
   * - 2
     - VALID_BIT
     - The valid bit of ``container`` is set.
   * - 3
     - COMPARE
     - The container value, zero-extended to 32 bits, compares true against
       ``imm`` (unsigned).

Compare codes are 0 EQ, 1 NE, 2 LT, 3 GE, 4 GT and 5 LE. Codes 6 and 7 give
false.

Stateful memory
~~~~~~~~~~~~~~~

Each stage has a register array of 4,096 x 64 bits, 4,096 counters of a
64-bit packet count and a 64-bit byte count, and 1,024 RFC 2698 two-rate
three-color meters. The applied table's ``sf_index_src`` gives the index.

.. list-table:: Stateful index sources
   :header-rows: 1
   :widths: 10 15 75

   * - Code
     - Source
     - Index
   * - 0, 3
     - NONE
     - No access. The operation is not executed and the result is 0.
   * - 1
     - DATA
     - Action data shifted right by ``sf_data_lsb``, low 12 bits (10 for a
       meter).
   * - 2
     - HASH
     - Hash ``sf_hash``, low 12 bits (10 for a meter).

The metadata instruction holds the operation (``sf_instr_t``), whose 64-bit
operand is chosen by ``src`` and ``select``.

.. list-table:: Stateful operand sources
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Source
     - Operand
   * - 0
     - IMM
     - ``select``, zero-extended.
   * - 1
     - DATA
     - The 64-bit action data.
   * - 2
     - CONTAINER
     - Container ``select`` (0 to 111), zero-extended. An index past 111
       reads zero.
   * - 3
     - HASH
     - Hash ``select[1:0]``, zero-extended.
   * - 4
     - META
     - Eight metadata bytes from byte ``select[4:0]``, big-endian. Bytes
       past 31 read as zero.

Codes 5 to 7 read zero.

.. list-table:: Stateful operations
   :header-rows: 1
   :widths: 10 18 44 28

   * - Code
     - Operation
     - Effect
     - Result
   * - 0
     - NOP
     - None.
     - 0
   * - 1
     - REG_READ
     - None.
     - Register value.
   * - 2
     - REG_WRITE
     - Register = operand.
     - New register value.
   * - 3
     - REG_ADD
     - Register = register + operand, modulo 2^64.
     - New register value.
   * - 4, 5
     - REG_MIN, REG_MAX
     - Register = unsigned minimum or maximum of register and operand.
     - New register value.
   * - 6
     - REG_CWRITE
     - Register = operand if the register is zero, else unchanged.
     - New register value.
   * - 7
     - COUNT
     - Packet count + 1, byte count + ``pkt_len``.
     - New packet count.
   * - 8
     - METER
     - Color-blind meter execution.
     - Color in bits 1:0.
   * - 9
     - METER_AWARE
     - Color-aware meter execution. The input color is operand bits 1:0
       (0 green, 1 yellow, 2 or 3 red).
     - Color in bits 1:0.

Codes 10 to 15 act as NOP. Colors are 0 green, 1 yellow and 2 red, and the
result bits above the color are zero. The result is available to the ALUs
as the STATEFUL operand.

Every operation is a one-cycle read-modify-write at position 8, forwarded
to the following packets, so back-to-back packets on one index see each
other's updates exactly as in serial execution. A packet ahead of a write
token never sees the token's write, and a packet behind it always does.
The meters are read two cycles ahead of the compute, at position 6, and
multiply their refills at position 7, so the compute adds, compares and
subtracts only. A meter updated one cycle before needs no multiply,
because its refill is the rate itself. The register and counter arrays
are read at position 7. The result is registered at the end of position 8,
and the ALUs use it at position 9.

A meter entry (``meter_entry_t``) holds the rates ``cir`` and ``pir`` in
bytes per cycle (unsigned 8.16 fixed point), the bursts ``cbs`` and ``pbs``
in bytes, the bucket levels ``tc`` and ``tp`` in bytes (24.16 fixed point)
and ``last``, the time of its last execution. A rate of 10 Gb/s, for
example, is 3.90625 bytes per cycle at 320 MHz, stored as 256,000. A meter
execution for a packet of B bytes (``pkt_len``) at time t (the slot's
``timestamp``) works as follows:

#. elapsed = (t - ``last``) mod 2^32.
#. Tc = min(``tc`` + ``cir`` x elapsed, ``cbs`` x 2^16) and
   Tp = min(``tp`` + ``pir`` x elapsed, ``pbs`` x 2^16).
#. If Tp < B x 2^16 the color is red. Otherwise, if Tc < B x 2^16, the
   color is yellow and Tp is reduced by B x 2^16. Otherwise the color is
   green and Tc and Tp are both reduced by B x 2^16.
#. Tc and Tp are stored as ``tc`` and ``tp``, and t as ``last``. This is
   done after every execution, whatever the color.

In color-aware mode a red input gives red, and a yellow input is treated as
if Tc < B x 2^16, so it gives yellow at best. Because elapsed wraps at 2^32,
a meter that is idle for 2^32 cycles (about 13.4 s) or longer refills less
than its idle time would give. A ``METER_WRITE`` token stores the entry as
given, and a ``METER_READ`` token returns it as stored. After init every
meter, register and counter is zero.

Deparser
--------

Emit program
~~~~~~~~~~~~

The emit program lists up to 112 container references in wire order, in two
double-banked slices of 64 positions. Positions 112 to 127 and references to
containers 112 and above are ignored. The header is built from every
position whose reference is valid and whose container is valid in the PHV,
each container most significant byte first. The packet that leaves is the
header followed by the original packet bytes from ``parse_end`` to the end.
VLAN and MPLS push and pop are valid-bit changes on containers that the emit
program lists. A failed parse has no valid container and a parse end of
zero, so it leaves as received.

The header may not exceed 320 bytes, nor the header rows reserved for the
packet (see Flow control and header credits). A longer header sets the drop
flag, clears the punt flag and sets reason EMIT_OVERFLOW. No header is
emitted and the parse end becomes zero, so the frame leaves as received
with its drop flag set.

Checksum units
~~~~~~~~~~~~~~

Four checksum units per build each update one checksum field, which must be
a 16-bit container. Unit u has a double-banked ``csum_cfg_t`` word with a
mode, the field container, a covered bit per container and an odd bit per
container. At pipe entry, the pre-sum S_old of unit u is the 16-bit
one's-complement sum (as in RFC 1071) of the covered valid containers. At
the deparser, S_new is the same sum over the PHV leaving the last stage.
Every unit reads that PHV, so no unit sees another unit's result. A unit
acts only when its mode is not OFF and its field container is valid.

.. list-table:: Checksum modes
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Mode
     - New field value
   * - 0
     - OFF
     - Unchanged.
   * - 1
     - INCREMENTAL
     - ~(~field + ~S_old + S_new), one's-complement sums (RFC 1624,
       equation 3).
   * - 2
     - RECOMPUTE
     - ~S_new. The covered set must not include the field.
   * - 3
     - UDP
     - As INCREMENTAL, except that a field of 0 stays 0 and a result of 0
       becomes 0xFFFF.

You set the odd bit of a covered container that starts on an odd byte of
the checksummed data, and the container then contributes byte-swapped. An
8-bit container contributes its value shifted left by 8, or its value alone
when odd. A 32-bit container contributes its two 16-bit halves. TTL
decrement is an ALU subtract.

Output
------

The output unit has one rejoin engine per source. Each engine takes its
packets in sequence order, sends the new header bytes, then streams the
packet buffer from the parse end offset, realigned to the new header length,
and frees the buffer rows as it reads them. Because a packet enters the pipe
only after its last beat has arrived, a channel engine never waits for
packet bytes. The CPU engine works store-and-forward, so a slow injection
cannot hold a channel's output. CPU packets are merged into the stream named
by their ``out_channel`` at packet boundaries.

.. list-table:: Outputs of each build
   :header-rows: 1
   :widths: 20 40 40

   * - Packet
     - Ingress build
     - Egress build
   * - Forwarded
     - Traffic-manager stream ``out_channel``, with ``tm_user_t``.
     - MAC stream ``out_channel``, cut to ``trunc_len`` when it is nonzero
       and shorter than the packet.
   * - Drop flag set, punt flag clear
     - Delivered on its traffic-manager stream with ``drop`` set.
     - Discarded.
   * - Punt flag set
     - Punt stream only.
     - Punt stream only, with the same bytes it would have had on its MAC
       stream.
   * - Errored (input error or oversize)
     - Error flag on the last beat.
     - Error flag on the last beat.

The ingress build ignores ``trunc_len``. The packet and reason counters are
described in doc/registers.rst.

Configuration
-------------

Banked state
~~~~~~~~~~~~

The parser state table and parse start, the key crossbars, the hash
configuration, the instruction memories, the table configuration, the emit
program, the checksum configuration, the first table and the header growth
are double-banked. Each packet uses the bank of its own epoch in every unit.
You write only the shadow bank, through the staging words and
``CFG_WRITE`` (doc/registers.rst). A write to the active bank, to the
shadow bank while it drains, or to any bank while a commit is pending,
returns SLVERR and is dropped.

The tables (exact, ternary, LPM, stateful arrays, counters and meters) have
one copy shared by both epochs and change only through tokens.

Commit and release
~~~~~~~~~~~~~~~~~~

A commit flips the active epoch. Every packet whose start is admitted after
the commit takes effect uses the new bank, on all sources at once. A counter
per epoch adds one at each admission and subtracts one when the packet
leaves the deparser, which is the last unit that reads banked state. The old
bank is released, and becomes writable as the shadow bank, when its counter
is zero. Because every banked lookup uses the packet's own epoch, a packet
sees exactly one program even when a commit falls while an engine works on a
deep packet.

A write to ``COMMIT`` requests a commit. The request is checked when the
write executes, and it is refused with SLVERR, changing nothing, when any of
these holds:

* the shadow bank is draining (``COMMIT_STATUS.DRAINING``),
* a hash constant engine is busy (``COMMIT_STATUS.ENGINE_BUSY``),
* an earlier commit is still pending (``COMMIT_STATUS.PENDING``).

An accepted commit is a barrier in the token queue. It takes effect in the
first cycle in which every token queued before the ``COMMIT`` write has
issued into the pipe and every exact command issued before it has
completed, which is when its stage returns the command credit. Until then
``COMMIT_STATUS.PENDING`` reads 1, tokens queued after the commit wait
behind it, and every ``CFG_WRITE`` is refused with SLVERR to keep the bank
that is about to become active unchanged. When no token is queued and no
command is outstanding, the commit takes effect in the cycle in which the
write executes, and ``PENDING`` is never seen set.

The draining and busy conditions are checked only at the write. Neither can
arise while a commit is pending, because the shadow bank admits no packet
and no ``CFG_WRITE`` can start a hash constant engine, so an accepted commit
always takes effect once its barrier clears. A token write lands at its
memory's fixed position as it passes, ahead of every packet admitted after
the commit, and an exact command has completed. Every packet of the new
epoch therefore sees every table change that software queued before the
commit. The first commit that takes effect also enables admission.

Tokens and responses
~~~~~~~~~~~~~~~~~~~~

A token carries a stage, an operation, a tag, a 24-bit address and 512 bits
of data. Software builds it in the staging words and ``TOKEN_ADDR`` and
queues it by writing ``TOKEN_CMD``. The queue holds 16 tokens. The issue
conditions, the response buffer and its registers are described in
doc/registers.rst, and the address and data layouts in doc/interface.rst.

Tokens of one stage issue in queue order. Tokens of different stages are
independent. A token that waits for its stage's command credit or for a
response entry holds back only the later tokens of its own stage. Among the
stages whose oldest token can issue, the token that was queued first is
offered to the pipe entry. One token is offered at a time, and an offered
token stays offered until the pipe entry takes it.

A write token (ternary, LPM, register, counter, meter) changes its memory at
the memory's fixed position as it passes, and returns nothing. A read token
collects its data at that position and returns it, with status OK, when it
leaves the pipe. An exact command returns its status from the stage when it
completes. A token sent to a stage that lacks the unit it names
has no effect, and the data of such a read is not defined.

Reason codes
------------

The punt mask resets to zero, so by default every failed parse is dropped.

.. list-table:: Reason codes
   :header-rows: 1
   :widths: 10 22 40 28

   * - Code
     - Name
     - Raised when
     - Disposition
   * - 0
     - NONE
     - No reason.
     - None
   * - 1
     - RUNT
     - Frame shorter than 14 bytes.
     - Punt mask, default drop
   * - 2
     - OVERSIZE
     - Frame longer than its limit. Counted only.
     - Forwarded with error flag
   * - 3
     - RX_ERROR
     - Input error flag. Counted only.
     - Forwarded with error flag
   * - 4
     - HDR_BEYOND_256
     - Parse check 1.
     - Punt mask, default drop
   * - 5
     - TRUNCATED
     - Parse check 2.
     - Punt mask, default drop
   * - 6
     - BAD_LENGTH
     - Parse check 3.
     - Punt mask, default drop
   * - 7
     - NO_MATCH
     - Parse check 4.
     - Punt mask, default drop
   * - 8
     - TOO_DEEP
     - Parse check 5.
     - Punt mask, default drop
   * - 9
     - EMIT_OVERFLOW
     - Emitted header too long.
     - Always drop
   * - 16 to 31
     - Parser reject
     - Reject end code.
     - Punt mask, default drop
   * - 32 to 63
     - Action
     - Action disposition.
     - Drop or punt as the action sets

Codes 10 to 15 are unused. The punt mask applies to every failed parse
whatever its code.

Flow control and header credits
-------------------------------

Output backpressure never stalls the stages. The front end is the only place
where traffic is held back, and the output buffers hold everything in
flight, so every admitted packet finishes its stages exactly once and every
stateful update happens exactly once.

The output keeps header rows of 64 bytes for each source. Each admitted
packet reserves 5 rows (320 bytes). When its parse ends, the reservation
shrinks to min(5, ceil((``parse_end`` + growth) / 64)) rows, where growth is
the header growth of the packet's epoch, a banked value that you write with
the program. A failed parse keeps no rows. The deparser returns the rows
that the emitted header does not use. A header longer than its reserved rows
is dropped with EMIT_OVERFLOW, so the header buffer cannot overflow.

When an output stream is held back, its rejoin engines stop, the packet
buffers of their sources fill, and those front ends stop admitting. A held
punt stream holds back every source that punts to it.

Limits
------

* The parser completes at most six transitions per cycle. Traffic that needs
  more is held back at the front end. Both channels of 64-byte frames with
  seven or more headers each (for example Ethernet, five MPLS labels and
  IPv4) need 0.93 x 7 = 6.5 transitions per cycle and are held back.
* A parse makes at most 16 transitions and reads only the first 256 bytes.
* An emitted header is at most 320 bytes.
* A frame is at most 9,216 bytes.
* A key-layout or hash change of a populated exact table holds old and new
  entries side by side, so the table must be at most about 45% full (about
  3,700 entries of 8,192 ways and 8 stash places). Inserts past that point
  can fail with FULL.
* The latency target holds for frames of up to 1,518 bytes.

Recirculation, resubmission, several headers per transition, learning
digests, in-band telemetry and SECDED on the table memories are not
provided.

Results
-------

.. list-table:: Measured results
   :header-rows: 1
   :widths: 45 20 35

   * - Figure
     - Target
     - Result
   * - Line rate, both channels, 64 to 1,518 bytes, deepest tunnel graph
     - No pipeline drop
     - To be measured (``make test``)
   * - Start of packet in to start of packet out
     - 160 cycles
     - To be measured (``make test``)
   * - Parser swap, 10,000 exact inserts and deletes and 2,000 route changes
       under full traffic
     - No packet in two epochs, no miss, no loss
     - To be measured (``make test``)
   * - Cuckoo occupancy at the first insert that goes to the stash, fixed
       seeds
     - 90%
     - To be measured (``make test``)
   * - Line and branch coverage
     - 90%
     - To be measured (``make coverage``)
   * - Formal proofs of ordering, forwarding and epoch release
     - Pass
     - To be measured (``make formal``)
   * - Mutants caught
     - 30, at most two waived
     - To be measured (``make mutants``)
   * - Protocol models
     - No error
     - To be measured (``make model``)
   * - Setup and hold slack at 320 MHz, ASAP7
     - Not negative
     - To be measured (``make synth``, ``make pnr``)
