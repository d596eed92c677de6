Protocol models
===============

Hitless operation rests on two protocols. The epoch protocol lets a commit
change the parser, crossbar, hash, instruction and emit programs while packets
of the old program are still in flight. The move protocol lets the insertion
engine rearrange an exact-match table while packets look it up in every
cycle. Both were model-checked in Murphi before their RTL was written. The
models live in ``model/`` and are checked with Rumur.

Running the models
------------------

You need the Debian package ``rumur`` and gcc. ``make model`` checks both
models. To check one, give its name to the script::

    model/run.sh epoch
    model/run.sh exact_move

The script generates the verifier, compiles it with ``gcc -O2 -mcx16``, runs
it and prints its progress every ten seconds. It fails on any error, on a
missing tool and on a run longer than five minutes. Builds and logs go to
``$BUILD_DIR`` (default ``/tmp/dtx-model``). The error trace of a failing run
is in ``<name>.log`` there.

Each model has a set of boolean constants, one per design choice. The default
value is the design. You can set a constant on the command line to reproduce
the counterexample that shows why the choice was made::

    model/run.sh epoch BusyFromAccept=false
    model/run.sh exact_move ShadowWriteRule=1

Such a run is expected to fail. ``make model`` runs only the defaults.

The verifier runs two threads (set ``MODEL_THREADS`` to change this), which
was faster than eight on the machine measured. The results below are from
that machine with two threads.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time
     - result
   * - ``epoch``
     - 1,219,168
     - 6,258,664
     - 51 to 63 s
     - no error, liveness proved
   * - ``exact_move``
     - 4,129,225
     - 8,258,674
     - 167 s
     - no error
   * - ``exact_move CheckLiveness=true``
     - 4,129,225
     - not reported
     - stopped at 450 s
     - no error in the search, liveness not proved

The ``exact_move`` runs were measured while other jobs kept the machine at
a load of about 27 on 8 cores, which slows the verifier about twice. The
liveness run of ``exact_move`` ended its search without error, but its
liveness pass proved about 1,500 of 4 million constraints per second and was
stopped, so liveness is not proved for the model with stash return. Progress
of commands still rests on the rank check, which asserts that every free
slot brings the running command closer to completion.

Epoch model
-----------

``model/epoch.m`` is a message model. Every unit is a small state machine and
every step is one message or one local action. A unit that receives a
message that its state does not expect stops the check with an error.

.. list-table::
   :header-rows: 1

   * - unit
     - state and messages
   * - front end
     - one epoch register shared by both channels, per-channel sequence
       numbers and reorder reservations. Admits a packet only after the first
       commit, with a free context and a free reorder entry.
   * - parser
     - two contexts (a scalarset, so contexts are interchangeable). A context
       ends its parse at any time, which makes parses end out of order.
   * - reorder
     - channel 0 has two entries and channel 1 one. A write to a full entry is
       an error.
   * - pipe
     - one stage and the deparser, each reading banked state.
   * - in-flight counters
     - one per epoch, incremented at admission, decremented by an exit message
       from the deparser. An exit message for a counter at zero is an error.
   * - configuration unit
     - takes one AXI4-Lite request at a time (bank write or commit) and
       answers OKAY or SLVERR. A response without a request is an error.
   * - constant engine
     - started by an accepted polynomial write, writes its bank in two steps.

Every bank has a version number that a write increments. A packet records the
version of its bank at admission, and every read of banked state checks that
the packet reads its own epoch's bank at that version.

The model checks these properties:

- A packet reads exactly one bank from parser to deparser, and that bank does
  not change while the packet is in flight.
- No bank is written (by software or by the constant engine) while a packet
  of its epoch is in flight.
- A commit is refused while a packet of the old epoch is in flight or the
  constant engine is busy. The check uses the packets themselves, not the
  counter.
- The counter of each epoch equals its packets in flight plus a pending exit
  message.
- Packets leave in channel order.
- From every state, a state is reachable in which the old bank is released
  and the engine is idle (a Rumur liveness property). Deadlock detection is
  on as well.

Decisions
~~~~~~~~~

These choices were made while writing the model. Each is a requirement on
the RTL.

- The epoch register is one register read by both channel front ends and the
  CPU front end. A commit and an admission in the same cycle give the packet
  the old epoch, and the packet is counted in the old epoch's counter in that
  same cycle.
- The counter is incremented in the cycle that tags the packet, not when the
  parser starts or ends.
- The counter is decremented only after the deparser's last read of banked
  state (emit program and checksum configuration). The decrement can arrive
  later, which only delays release.
- The busy bit of the constant engine is set by the polynomial write that
  starts it, in the cycle the write is accepted, not when the engine begins.
- A bank write is refused when its bank is active or its counter is not zero.
  Draining is read from the counter, so no separate draining flag can go
  stale.
- A new polynomial write while the engine runs restarts the engine. The
  configuration unit takes no further bank write until the engine has taken
  the start.
- Traffic is admitted only after the first commit, as the architecture
  states.

Findings
~~~~~~~~

The design passes every check. Turning a choice off gives the counterexamples
below. Each is a directed test for the RTL testbench. Bank A is the bank
active after the first commit and bank B the other one.

.. list-table::
   :header-rows: 1

   * - constant set to false
     - stimulus
     - expected
   * - ``BusyFromAccept``
     - Write a polynomial to the shadow bank and commit in the next cycle.
     - The commit returns SLVERR and the engine busy bit of the commit status
       register is set from the cycle the write is accepted. A commit after
       busy clears succeeds.
   * - ``CommitChecksBusy``
     - Write a polynomial to the shadow bank, commit while the engine runs,
       then send a packet.
     - The commit returns SLVERR. No packet is tagged with the new epoch
       until a later commit succeeds.
   * - ``CountAtAdmission``
     - Commit (A active), send one channel 0 packet and hold it in its parser
       context with a deep header, commit again (B active), then write bank A.
     - The second commit succeeds. The write to bank A returns SLVERR while
       the packet is in its context, and the packet leaves with the program
       of bank A.
   * - ``DecrementAfterDeparser``
     - As above, but hold the packet so that the write to bank A arrives while
       the packet is in the deparser.
     - The write returns SLVERR until the packet has left the deparser.
   * - ``ReadPacketEpoch``
     - Commit (A active), send two channel 0 packets, the first with a deep
       header. Commit again (B active) while the first packet is still
       parsing.
     - Both packets are parsed, matched and emitted with program A, and
       leave in order. Packets admitted after the second commit use
       program B. This is the required case of a commit while an engine is
       stalled on a deep packet.
   * - ``WriteChecksDrain``
     - Commit (A active), send a packet into the pipe, commit again
       (B active) and write bank A.
     - The write returns SLVERR until the packet has left the deparser.

With ``CommitChecksDrain=false`` the model passes (2,323,296 states). The
drain check on commit therefore does not protect the banks. The write check
does. A commit while the old bank drains would re-activate a bank that
software could not have written since the last commit, so a successful commit
would no longer mean that the bank software wrote is now active. The check
stays for that reason.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- The CPU injection port. It takes its epoch from the same register as the
  channels, so it adds no new case.
- The output rejoin engines and the packet buffers, which read no banked
  state.
- Parse errors, drops and punts. A failed packet travels the whole pipe and
  passes the deparser, so it is counted like any other packet.
- Timing. Units move one message at a time, which covers every interleaving
  of the lockstep pipe and more.
- Reset, and the timing of the AXI4-Lite port.
- Long sequences. Sequence numbers and bank versions count modulo 2. A
  changed version is still caught, because every bank write is checked
  against the packets in flight when it happens.

Exact-match move model
----------------------

``model/exact_move.m`` models one exact-match stage at its table position,
cycle by cycle. Every memory that a slot touches is read or written at that
one position, so the model needs only that position. In each cycle the slot
there carries a packet for this stage, a command token, or nothing. Only an
empty slot is free for the insertion engine's way reads and writes. Stash
writes need no free slot. There are no stalls and no bypasses.

.. list-table::
   :header-rows: 1

   * - part
     - size
   * - ways
     - 2, of 2 buckets each
   * - stash
     - 1 entry
   * - keys
     - 3 (0, 1 and 2)
   * - epoch mask
     - 2 bits (01, 10 or 11 for a live entry)
   * - hash programs
     - 2, one held in each bank and changed by a shadow key or hash write
   * - command queue
     - 1 entry, with 1 credit
   * - token delay
     - 1 cycle from issue to the table position
   * - cuckoo path
     - at most one move
   * - stash return
     - on a delete and by refill

The two hash programs place the keys as follows. Program 0 puts every key in
bucket 0 of way 0, so inserts collide from the second key on.

.. list-table::
   :header-rows: 1

   * - program
     - key 0
     - key 1
     - key 2
   * - 0
     - way 0 bucket 0, way 1 bucket 0
     - way 0 bucket 0, way 1 bucket 1
     - way 0 bucket 0, way 1 bucket 1
   * - 1
     - way 0 bucket 1, way 1 bucket 1
     - way 0 bucket 1, way 1 bucket 0
     - way 0 bucket 0, way 1 bucket 0

Software issues three kinds of command: insert (key and mask), delete (key and
the epoch of the entry it means) and modify (key, epoch, and a new mask that
either narrows the entry to that epoch or widens it to both). The engine takes
a command from the queue and then uses free slots:

- One search slot per level. Level 0 reads the new key's places in all ways
  and the stash. Level 1 reads the other place of each occupant.
- One slot per table write. A move writes the occupant to its new place
  before the new key overwrites the old place.
- A key with no path goes to the stash (status STASHED), or fails with FULL
  when the stash is full. The stash entry keeps its bucket in each way,
  computed with the program of the lowest epoch in its mask.
- A delete that frees a way place compares its bucket with the kept buckets.
  A matching stash entry is written over the deleted entry, and the stash
  copy is cleared in a later cycle.
- While the queue is empty and the engine idle, it starts a refill of a
  stash entry: a search rooted at the kept buckets, with one move at most,
  then the moves, the copy write and the stash clear. A refill returns no
  status. A token that reaches the queue while the refill searches abandons
  it.

A reference model of the commands runs beside the table and changes only
when a command completes. The model checks these properties:

- Every lookup, of every key in every epoch, returns the entry that the
  reference holds before the running command or the one it holds after it.
  A key present before and after the command is therefore always found, and
  a key absent before and after is never found. This is checked after every
  table write, program change and completion.
- Two hits of one lookup are the same entry (key and mask).
- Every status agrees with the reference (for example, NOT_FOUND only for a
  key that the reference does not hold in that epoch).
- No token reaches a full command queue, so no command is lost. The credits
  plus the queued and travelling tokens always equal the queue depth, and
  every issued command is queued, running or on its way.
- Each free slot strictly lowers the number of slots that the running command
  still needs, so the engine makes progress. With ``CheckLiveness=true`` Rumur
  also proves that from every state a state with no outstanding command is
  reachable.
- Every stash entry's kept buckets equal the buckets that its bank gives for
  its key, after every write and program change.
- Nothing is lost or duplicated. Whenever the engine goes idle (a command
  completes, a refill ends or is abandoned), every key live in an epoch has
  exactly one entry for that epoch and no other key has one. No key ever has
  more than two copies. Lookups between a copy write and its stash clear are
  checked like all others.

The model also reports cover points, all hit in the default run: a move under
way, an entry in the stash, entries live in both epochs, both epochs live
while the banks hash differently, a stash entry returning on a delete, a
lookup between a copy write and its stash clear, a refill moving an
occupant, a command abandoning a refill, and a shadow write allowed while a
refill searches.

Decisions
~~~~~~~~~

- An entry (key, action id, action data and mask) is written whole in one
  write of one way, so a lookup reads either the old or the new entry and can
  never see a half-written one. The model has no action data. An entry's
  result is its key and mask.
- A lookup is checked for every key and epoch at once instead of through the
  key carried by a packet, because a lookup reads all ways and the stash at
  the one table position in one cycle. A packet slot only withholds the slot
  from the engine.
- The engine is the only writer of its table, so a search result cannot go
  stale through the table. It can go stale through a hash program change,
  which the model allows at any time.
- An insert computes its places with the hash program of the lowest epoch in
  its mask. An occupant moves to a place computed with the lowest epoch in
  its own mask.
- A key can have two entries with disjoint masks. A polynomial change that
  keeps the key needs this, because the new entry for the shadow epoch has
  the same key as the old one. An insert fails with EXISTS if the key already
  has an entry live in any epoch of its mask.
- Delete and modify name the epoch of the entry they mean and find it with
  that epoch's hash.
- An insert with mask 11 fails with HASH_MISMATCH while the two banks hash the
  table differently. A modify that widens a mask fails the same way (see the
  findings).
- A lookup compares the stash in the cycle that it reads the ways, so it
  sees the stash and the ways as one snapshot. A return writes the way copy
  first and clears the stash copy in a later cycle, and a lookup in between
  finds the entry twice with one result.
- A stash entry keeps its buckets from the insert that stashed it, and a
  modify keeps them too. The model checks that they never go stale: a
  modify moves an entry between position banks only between masks 11 and
  10, which needs alike banks, and the shadow write rule protects every
  bank in which a stash entry is live.
- A return on a delete uses the delete's own write, so it costs no extra way
  slot. When several stash entries keep the freed bucket, one returns.
- Refills are not work for the shadow write rule. Every entry that a refill
  reads or moves is live in the epoch of the bank that placed it, so the
  rule already refuses a write that would move it. The model allows shadow
  writes during refills and finds no error.
- A refill is abandoned only while it searches. Once it has planned a write
  it finishes, which takes at most the moves of one path and the copy write.
- The engine owns a way slot only when the slot carries no packet and no
  token of its stage. The model does not model read tokens, so the RAM port
  conflict that this avoids is covered by the ``slot_sharing`` unit test.
- A credit returns when the engine takes a command from the queue. The model
  returns it in the same cycle, which is earlier than the RTL and so the
  harder case for overflow.
- Commands complete in order, so the model counts them instead of carrying
  tags.
- Commits are left to the epoch model. Here either bank can receive a key or
  hash write, subject to the refusal rule, which covers more cases than a
  commit sequence allows.

Findings
~~~~~~~~

The design passes. The counterexamples below come from turning one choice
off. Keys and places refer to the tables above. Bank 0 is the shadow bank in
the hash-write cases. In the RTL testbench, the reference model picks keys
whose CRC places collide the same way, and the test sends lookups of the
named keys in every packet slot while the commands run. The two stash-return
cases are the ``stash_return`` test of the exact-match unit testbench. Its
bank 1 hashes one key byte per way, so that the test can give keys the same
rows, and it checks every copy of the named keys with read tokens.

.. list-table::
   :header-rows: 1

   * - constant
     - stimulus
     - expected
   * - ``CopyBeforeDelete=false``
     - With program 0, insert key 0 (mask 01), key 1 (mask 01), then key 1
       (mask 10). The last insert moves key 0 from way 0 to way 1.
     - Every lookup of key 0 in epoch 0 hits during the move, and the second
       key 1 entry ends in way 0 bucket 0.
   * - ``UseCredits=false``
     - Issue three inserts back to back while the stage gets no free slot.
     - The third token waits in the configuration unit until a credit
       returns. Every command returns exactly one status, in order.
   * - ``ModifyChecksHash=false``
     - Insert key 0 (mask 10), write a new polynomial to bank 0, then modify
       key 0 (epoch 1) to mask 11.
     - The modify returns HASH_MISMATCH and the mask stays 10. Without the
       check, lookups of key 0 in epoch 0 miss.
   * - ``ShadowWriteRule=0``
     - Insert key 0 (mask 01), then write a new polynomial to bank 0.
     - The write returns SLVERR. Without the refusal, lookups of key 0 in
       epoch 0 miss after the commit. An entry with mask 11 fails the same
       way.
   * - ``ShadowWriteRule=1``
     - Insert key 0 (mask 10) and write a new polynomial to bank 1 between
       the insert's search and its write.
     - The write returns SLVERR while the insert runs. Without the refusal,
       the entry is placed by the old polynomial and lookups of key 0 in
       epoch 1 miss.
   * - ``ClearAfterCopy=false``
     - With program 0, insert key 2 (mask 10), key 1 (mask 01) and key 1
       (mask 10), which is stashed. Delete key 1 in epoch 0. Its place (way 1
       bucket 1) is a kept bucket of the stashed entry, which returns there.
     - Lookups of key 1 in epoch 1 hit in every slot. Clearing the stash
       copy before the way copy is written makes them miss for a cycle.
   * - ``AbandonBeforeWrite=false``
     - With program 0, insert key 0 (mask 01), key 0 (mask 10), key 1 (mask
       01) and key 1 (mask 10), which is stashed. Delete key 0 in epoch 1.
       The refill of key 1 moves key 0 (mask 01) from way 0 to way 1, and a
       new insert arrives after that copy write.
     - The refill completes before the insert starts, and key 0 has one
       entry. Abandoning the refill after its first write leaves two
       copies of key 0, so a later delete leaves a stale entry.

Shadow key and hash writes
~~~~~~~~~~~~~~~~~~~~~~~~~~

An entry that is live in the shadow epoch (mask 11, or an old entry not yet
deleted after release) sits at places computed with the shadow bank's hash.
A shadow key or hash write moves those places, so the entry gives false
misses once the bank is committed. A later delete that looks for it with the
new hash returns NOT_FOUND and leaves the entry in the table, where it gives
false hits if the old hash or key layout comes back. The same holds for an
insert that has computed its places and not yet written them.

The rule is therefore this. A shadow key or hash write to a table's bank
returns SLVERR while any entry of that table is live in the shadow epoch or
its insertion engine has work (a command running, queued or on its way).
Software first narrows masks with modify commands and deletes the entries of
the released epoch. The engine must keep a count of live entries per epoch,
stash included, for this check.

The model shows both parts of the rule are needed (``ShadowWriteRule=0`` and
``1`` fail) and that the rule is sufficient at this size, but only together
with the hash check on a widening modify. With ``ModifyChecksHash=false`` the
rule holds and a widened entry still misses. With ``ShadowWriteRule=3`` (work
meaning only a running command) the model also passes, because a queued
command computes its places when it runs. The simpler rule is kept.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Four ways and paths of several moves. A table of two ways of two buckets
  has no path longer than one move. The copy-before-delete order of a longer
  path is the same step repeated from the free end.
- More than one stash entry, the sweep order and the choice among several
  stash entries that keep one bucket. With one stash entry the model tries a
  refill whenever the engine is idle and the queue empty, instead of only
  after a way write as the RTL does. This adds refills and removes none.
- Action data, read tokens and their response entries, and other stages.
- The key layout as separate from the hash. A key layout change moves a key's
  places as a polynomial change does, and can also map another flow onto a
  stored key. The same rule prevents both.
- The arbiter's reserved slot. Packets may take any number of slots in a row
  in the model. Progress is checked per free slot, and the reserved slot
  guarantees one free slot in every 16 while the engine has work.
- A queue deeper than one entry. With ``QueueDepth=2`` the check had seen
  18.8 million states, with 3 million still queued, when it reached the
  five-minute limit.
