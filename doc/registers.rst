Registers
=========

Software reaches Dentex-PP through a 32-bit AXI4-Lite slave with a 16-bit
byte address. The configuration unit behind it holds the control and status
registers, sixteen staging words, the token queue, the response buffer and
the packet counters. Banked configuration (parser tables, crossbar, hash,
instructions, table defaults, emit program, checksums and the global words)
is written through the staging words and the ``CFG_WRITE`` register, and
tables are changed through tokens. The C header ``sw/dtx_regs.h`` holds the
same addresses and field positions as ``rtl/pkg/dtx_reg_pkg.sv``.

Bus behaviour
-------------

The port accepts transfers from the first cycle after reset and never while
reset is asserted. The write address and write data channels are
independent and can arrive in either order or together. One write and one
read can be outstanding at a time, and a write and a read proceed in
parallel.

A read is executed in the cycle after its address is accepted and its data
is presented in the cycle after that. A write is executed in the cycle
after both its address and data have been accepted, and its response is
presented in the cycle after that. The low two address bits are ignored.
Storage registers honour ``WSTRB`` byte by byte. Command registers
(``COMMIT``, ``CFG_WRITE``, ``TOKEN_CMD``, ``RESP_POP``) act on the whole
data word whatever the strobes.

A write to a read-only register, and any access to an address that is not
listed below, returns SLVERR and has no effect (reads return zero). Reads
of command registers return zero with OKAY. A refused command returns
SLVERR and is dropped. An accepted one returns OKAY.

A reset in the middle of a transfer discards it. No response is presented
for it after reset, and a write that had not executed does not take effect.

Register summary
----------------

=========  =====================  ======  ================
Address    Name                   Access  Reset
=========  =====================  ======  ================
0x0000     ID                     RO      0x4454_5850
0x0004     BUILD                  RO      build dependent
0x0008     CONTROL                RW      0x0000_0000
0x000C     STATUS                 RO      0x0000_0000 [#]_
0x0010     COMMIT                 WO      
0x0014     COMMIT_STATUS          RO      0x0000_0000
0x0018     INFLIGHT0              RO      0x0000_0000
0x001C     INFLIGHT1              RO      0x0000_0000
0x0020     FRAME_LIMIT0           RW      0x0000_2400
0x0024     FRAME_LIMIT1           RW      0x0000_2400
0x0028     FRAME_LIMIT_CPU        RW      0x0000_2400
0x0030     PUNT_MASK_LO           RW      0x0000_0000
0x0034     PUNT_MASK_HI           RW      0x0000_0000
0x0040     CFG_WRITE              WO      
0x0050     TOKEN_ADDR             RW      0x0000_0000
0x0054     TOKEN_CMD              WO      
0x0058     TOKEN_STATUS           RO      0x0000_0000
0x0060     RESP_STATUS            RO      0x0000_0000
0x0064     RESP_POP               WO      
0x0080     RESP_DATA0..15         RO      0x0000_0000
0x0100     STAGING0..15           RW      0x0000_0000
0x0200     PKT_IN0..2             RO      0x0000_0000
0x0210     PKT_OUT0..2            RO      0x0000_0000
0x0400     DROP_COUNT0..63        RO      0x0000_0000
0x0500     PUNT_COUNT0..63        RO      0x0000_0000
0x0600     PARSE_ERROR_COUNT0..63 RO      0x0000_0000
=========  =====================  ======  ================

.. [#] ``STATUS.INIT_DONE`` follows the hardware init sequence.

Arrays are placed at four-byte steps from their base. Source 0 is channel 0,
source 1 is channel 1 and source 2 is the CPU port. Reason codes are those
of the shared package (1 RUNT, 2 OVERSIZE, 3 RX_ERROR, 4 HDR_BEYOND_256,
5 TRUNCATED, 6 BAD_LENGTH, 7 NO_MATCH, 8 TOO_DEEP, 9 EMIT_OVERFLOW, 16 to 31
parser reject codes, 32 to 63 action codes).

Register fields
---------------

Bits not listed read as zero and are ignored on writes.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Register
     - Bits
     - Meaning
   * - BUILD
     - 7:0
     - Number of match-action stages.
   * - BUILD
     - 8
     - Build, 0 ingress and 1 egress.
   * - CONTROL
     - 0
     - ENABLE. Admission starts when ENABLE is set, the hardware init
       sequence has ended and the first commit has been made. Clearing it
       stops admission at the next start of packet.
   * - STATUS
     - 0
     - INIT_DONE, every unit has finished clearing its memories.
   * - STATUS
     - 1
     - COMMITTED, a commit has taken effect since reset.
   * - STATUS
     - 2
     - TOKEN_FULL, the token queue holds 16 tokens.
   * - STATUS
     - 3
     - RESP_VALID, the response buffer is not empty.
   * - COMMIT
     - 31:0
     - Any write requests a commit (see Commit).
   * - COMMIT_STATUS
     - 0
     - ACTIVE_EPOCH, the bank used by packets admitted from now on.
   * - COMMIT_STATUS
     - 1
     - DRAINING, the shadow bank still has packets in flight, or a commit
       was accepted in the last four cycles.
   * - COMMIT_STATUS
     - 2
     - ENGINE_BUSY, a hash constant engine is busy, or a ``CFG_HASH`` write
       was accepted in the last eight cycles.
   * - COMMIT_STATUS
     - 3
     - DONE_ONCE, same as ``STATUS.COMMITTED``.
   * - COMMIT_STATUS
     - 4
     - PENDING, an accepted commit waits for the tokens and exact commands
       queued before it. ACTIVE_EPOCH still shows the old epoch.
   * - INFLIGHT0, INFLIGHT1
     - 15:0
     - Packets of epoch 0 or 1 admitted and not yet out of the deparser.
   * - FRAME_LIMITn
     - 13:0
     - Longest frame of the source in bytes. A written value above 9,216
       is stored as 9,216.
   * - PUNT_MASK_LO, PUNT_MASK_HI
     - 31:0
     - One bit per reason code (HI bit 0 is reason 32). A failed parse with
       its reason bit set is punted, otherwise it is dropped.
   * - CFG_WRITE
     - 31
     - Bank.
   * - CFG_WRITE
     - 29:24
     - Target (table below).
   * - CFG_WRITE
     - 19:16
     - Stage, for the staged targets.
   * - CFG_WRITE
     - 15:0
     - Index.
   * - TOKEN_ADDR
     - 23:0
     - Address field of the next token.
   * - TOKEN_CMD
     - 27:24
     - Stage.
   * - TOKEN_CMD
     - 19:16
     - Operation (``token_op_e``).
   * - TOKEN_CMD
     - 7:0
     - Tag, returned with the response.
   * - TOKEN_STATUS
     - 4:0
     - Tokens in the queue, 0 to 16.
   * - TOKEN_STATUS
     - 8
     - Token queue full.
   * - TOKEN_STATUS
     - 20:16
     - Response entries reserved for read tokens in the pipe.
   * - TOKEN_STATUS
     - 28:24
     - Responses waiting in the buffer.
   * - RESP_STATUS
     - 31
     - Valid. The other fields are zero when the buffer is empty.
   * - RESP_STATUS
     - 27:24
     - Stage of the oldest response.
   * - RESP_STATUS
     - 19:16
     - Status (``status_e``). Read tokens return OK.
   * - RESP_STATUS
     - 7:0
     - Tag.
   * - RESP_POP
     - 31:0
     - Any write removes the oldest response.
   * - RESP_DATAn
     - 31:0
     - Bits 32n+31 to 32n of the oldest response's data, zero when empty.
   * - STAGINGn
     - 31:0
     - Bits 32n+31 to 32n of the configuration word. The same words also
       form the data of the next token.
   * - Counters
     - 31:0
     - Event count, wrapping at 2\ :sup:`32`. Counters clear only at reset.

Counters
--------

Packet counters count admissions per source (``PKT_IN``) and packets
leaving the deparser per source (``PKT_OUT``). At the deparser exit a
packet with its drop flag set increments ``DROP_COUNT`` at its reason, and
a packet with its punt flag set increments ``PUNT_COUNT`` at its reason.
``PARSE_ERROR_COUNT`` counts failed parses at their reason. Its entry 2
counts oversize frames, and its entry 3 counts frames with an input error
that are not oversize, whether or not their parse failed.

A read includes every event presented at the unit's ports before the
cycle in which the read address is accepted, and none presented in that
cycle or later. The in-flight counts follow the same rule.

Banked configuration writes
---------------------------

A write to ``CFG_WRITE`` sends the sixteen staging words as one 512-bit
configuration write to (bank, target, stage, index) in the next cycle.
Units take one configuration write per cycle, so a ``CFG_WRITE`` never
waits. Data of a structure is placed from bit 0 of staging word 0.

=================  ======  ============  ===============================
Target             Code    Staged        Valid index
=================  ======  ============  ===============================
CFG_GLOBAL         0       no            0 parse start, 1 first table,
                                         2 header growth
CFG_PARSE_TCAM     1       no            0 to 255
CFG_PARSE_ACTION   2       no            0 to 255
CFG_XBAR           3       yes           0 to 7 (kind x 2 + slice)
CFG_HASH           4       yes           0 to 3
CFG_TABLE          5       yes           0 to 3 (table kind)
CFG_ACTION         6       yes           0 to 255 (action x 8 + slice)
CFG_EMIT           7       no            0 to 1
CFG_CSUM           8       no            0 to 3
=================  ======  ============  ===============================

The stage field is ignored for targets that are not staged. A
``CFG_GLOBAL`` write also updates the bank registers seen by the front
end, pipe entry, output unit and deparser. After reset both banks hold a
parse start of zero, a first table of 0xFF (no table) and a header growth
of zero.

The write is refused with SLVERR, and nothing is written, when any of
these holds:

* the bank is the active epoch,
* the shadow bank is draining (``COMMIT_STATUS.DRAINING``),
* a commit is pending (``COMMIT_STATUS.PENDING``),
* the target code is not in the table, the stage is not below the number
  of stages for a staged target, or the index is out of range,
* the target is ``CFG_HASH``, or ``CFG_XBAR`` with index 0 or 1 (the exact
  key slices), and that stage has an exact entry live in the written bank,
  has a busy insertion engine, or has a command token issued to it that
  has not completed.

Commit
------

A write to ``COMMIT`` requests a commit. It is refused with SLVERR, and
nothing changes, when ``COMMIT_STATUS`` shows DRAINING, ENGINE_BUSY or
PENDING as the write executes. Note that a commit written right after a
``CFG_HASH`` write is refused even before the stage reports busy, because
the unit counts the engine as busy for eight cycles after every accepted
hash write.

An accepted commit takes effect once every token queued before it has
issued and every exact command issued before it has completed. It then
flips ``ACTIVE_EPOCH``, clears PENDING and sets DRAINING for the old bank.
While PENDING is set, ``CFG_WRITE`` is refused with SLVERR, and tokens
queued after the commit wait behind it. When the queue holds no token and no
command is outstanding, the commit takes effect as the write executes and
PENDING is never set.

You commit in these steps:

#. Poll ``COMMIT_STATUS`` until bits 1 (DRAINING) and 2 (ENGINE_BUSY) are
   clear.
#. Write ``COMMIT``. An OKAY response means that the commit was accepted,
   not that it has taken effect.
#. Poll ``COMMIT_STATUS`` until bit 4 (PENDING) reads 0. Every packet whose
   start is admitted after the read that returns 0 uses the new bank, and
   the same read shows the new ``ACTIVE_EPOCH``.

Pop responses while you poll. A stage completes its next exact command only
after the status of the previous one has left the stage, so a full response
buffer that is never emptied keeps the commit pending.

The first commit that takes effect sets ``STATUS.COMMITTED``. Because
neither bank holds a program after reset, you write the shadow bank (bank 1
after reset) and commit before you set ``CONTROL.ENABLE``.

Tokens and responses
--------------------

To issue a token you place its data in staging words 0 to 7 and its
address in ``TOKEN_ADDR``, then write ``TOKEN_CMD``. The token is queued,
and ``TOKEN_CMD`` is refused with SLVERR when the queue holds 16 tokens,
when the stage is not below the number of stages, or when the operation
code is 15.

Tokens leave the queue in order, and only after the init sequence has
ended. An insert, delete or modify command leaves only when its stage has
one of its eight command credits free. The credit returns when the stage
completes the command. A read token leaves only when an entry of the
16-entry response buffer can be reserved for it, because read data leaving
the pipe cannot be held back. Other tokens leave without a condition.
Tokens of one stage leave in queue order, and a token that waits for room
holds back only the later tokens of its own stage. Tokens of other stages
pass it, the oldest first. Tokens queued after a pending commit leave only
after the commit has taken effect.

The response buffer holds command statuses from the stages and read
results from the pipe, in order of arrival. ``RESP_STATUS`` and
``RESP_DATA`` show the oldest response, and ``RESP_POP`` removes it
(SLVERR when the buffer is empty). A stage's response waits in the stage
while the buffer is full, and it cannot take the last free entry while a
read token waits at the head of the queue.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A write and a read execute in the same cycle on the same register
     - The read returns the value from before the write.
   * - ``RESP_POP`` and a read of ``RESP_STATUS`` or ``RESP_DATA`` execute
       in the same cycle
     - The read shows the response that is being removed.
   * - A counter read while the counter is updated
     - The read follows the rule in Counters and never returns a partly
       updated value.
   * - ``COMMIT`` while the shadow bank drains
     - SLVERR, the epoch does not change.
   * - ``COMMIT`` within four cycles of an accepted commit
     - SLVERR, the old bank counts as draining while admissions that
       sampled the old epoch reach the counters.
   * - ``COMMIT`` after a ``CFG_HASH`` write, before the stage reports busy
     - SLVERR.
   * - ``COMMIT`` while a commit is pending
     - SLVERR. The pending commit is unchanged.
   * - ``COMMIT`` behind queued tokens for a stage whose engine is busy
     - OKAY, and PENDING reads 1 until those tokens have issued and the
       stage has completed every command issued before the commit.
   * - ``CFG_WRITE`` while a commit is pending
     - SLVERR, nothing is written.
   * - ``TOKEN_CMD`` while a commit is pending
     - Queued if there is room. The token issues after the commit has taken
       effect.
   * - ``CFG_WRITE`` to the active bank, or to the shadow bank while it drains
     - SLVERR, nothing is written.
   * - ``CFG_WRITE`` while the token queue is full
     - Executed normally. Configuration writes do not use the token queue.
   * - ``TOKEN_CMD`` while the queue is full
     - SLVERR and the token is dropped, even when a token leaves the queue
       in the same cycle.
   * - ``RESP_POP`` while the buffer is empty
     - SLVERR.
   * - Tokens written during the init sequence
     - Queued, issued after it ends.

Port timing that the unit relies on
-----------------------------------

The unit counts an admission in the epoch carried on ``admit_epoch_i``.
An admission must reach ``admit_i`` no later than three cycles after the
cycle in which the front end sampled ``active_epoch_o``. A stage must raise
``hash_busy_o`` no later than six cycles after the cycle in which it
receives the ``CFG_HASH`` write. The guard windows above cover exactly
these delays.
