Dentex-PP interface
===================

Dentex-PP is delivered as two top-level modules, ``dtx_ingress_top`` and
``dtx_egress_top``. They have the same ports, except that the channel input
sideband and the channel output sideband differ. All types come from the
package ``dtx_pkg``. Every port is synchronous to ``clk_i``, and what the
ports do during and after reset is given in doc/spec.rst (Clock, reset and
initialization). The register map is in doc/registers.rst.

In the tables below, a packed array ``[1:0][W-1:0]`` holds channel c in bits
``W*c + W-1`` to ``W*c``.

Ports
-----

.. list-table:: Ports of dtx_ingress_top
   :header-rows: 1
   :widths: 26 8 24 42

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - Clock, 320 MHz.
   * - ``rst_ni``
     - in
     - ``logic``
     - Asynchronous reset, active low.
   * - ``s_axis_tdata_i``
     - in
     - ``logic [1:0][511:0]``
     - Channel input data.
   * - ``s_axis_tkeep_i``
     - in
     - ``logic [1:0][63:0]``
     - Channel input byte enables.
   * - ``s_axis_tlast_i``
     - in
     - ``logic [1:0]``
     - Last beat of a frame.
   * - ``s_axis_tuser_i``
     - in
     - ``logic [1:0]``
     - Input error flag, sampled on the last beat.
   * - ``s_axis_tvalid_i``
     - in
     - ``logic [1:0]``
     - Channel input valid.
   * - ``s_axis_tready_o``
     - out
     - ``logic [1:0]``
     - Channel input ready.
   * - ``s_cpu_tdata_i``
     - in
     - ``logic [511:0]``
     - CPU injection data.
   * - ``s_cpu_tkeep_i``
     - in
     - ``logic [63:0]``
     - CPU injection byte enables.
   * - ``s_cpu_tlast_i``
     - in
     - ``logic``
     - Last beat of a frame.
   * - ``s_cpu_tuser_i``
     - in
     - ``cpu_user_t``
     - CPU injection sideband.
   * - ``s_cpu_tvalid_i``
     - in
     - ``logic``
     - CPU injection valid.
   * - ``s_cpu_tready_o``
     - out
     - ``logic``
     - CPU injection ready.
   * - ``m_axis_tdata_o``
     - out
     - ``logic [1:0][511:0]``
     - Traffic-manager stream data.
   * - ``m_axis_tkeep_o``
     - out
     - ``logic [1:0][63:0]``
     - Traffic-manager stream byte enables.
   * - ``m_axis_tlast_o``
     - out
     - ``logic [1:0]``
     - Last beat of a packet.
   * - ``m_axis_tuser_o``
     - out
     - ``tm_user_t [1:0]``
     - Traffic-manager sideband.
   * - ``m_axis_tvalid_o``
     - out
     - ``logic [1:0]``
     - Traffic-manager stream valid.
   * - ``m_axis_tready_i``
     - in
     - ``logic [1:0]``
     - Traffic-manager stream ready.
   * - ``m_punt_tdata_o``
     - out
     - ``logic [511:0]``
     - Punt stream data.
   * - ``m_punt_tkeep_o``
     - out
     - ``logic [63:0]``
     - Punt stream byte enables.
   * - ``m_punt_tlast_o``
     - out
     - ``logic``
     - Last beat of a packet.
   * - ``m_punt_tuser_o``
     - out
     - ``punt_user_t``
     - Punt sideband.
   * - ``m_punt_tvalid_o``
     - out
     - ``logic``
     - Punt stream valid.
   * - ``m_punt_tready_i``
     - in
     - ``logic``
     - Punt stream ready.
   * - ``s_axil_awaddr_i``
     - in
     - ``logic [15:0]``
     - Write address (bytes).
   * - ``s_axil_awvalid_i``
     - in
     - ``logic``
     - Write address valid.
   * - ``s_axil_awready_o``
     - out
     - ``logic``
     - Write address ready.
   * - ``s_axil_wdata_i``
     - in
     - ``logic [31:0]``
     - Write data.
   * - ``s_axil_wstrb_i``
     - in
     - ``logic [3:0]``
     - Write strobes.
   * - ``s_axil_wvalid_i``
     - in
     - ``logic``
     - Write data valid.
   * - ``s_axil_wready_o``
     - out
     - ``logic``
     - Write data ready.
   * - ``s_axil_bresp_o``
     - out
     - ``logic [1:0]``
     - Write response.
   * - ``s_axil_bvalid_o``
     - out
     - ``logic``
     - Write response valid.
   * - ``s_axil_bready_i``
     - in
     - ``logic``
     - Write response ready.
   * - ``s_axil_araddr_i``
     - in
     - ``logic [15:0]``
     - Read address (bytes).
   * - ``s_axil_arvalid_i``
     - in
     - ``logic``
     - Read address valid.
   * - ``s_axil_arready_o``
     - out
     - ``logic``
     - Read address ready.
   * - ``s_axil_rdata_o``
     - out
     - ``logic [31:0]``
     - Read data.
   * - ``s_axil_rresp_o``
     - out
     - ``logic [1:0]``
     - Read response.
   * - ``s_axil_rvalid_o``
     - out
     - ``logic``
     - Read data valid.
   * - ``s_axil_rready_i``
     - in
     - ``logic``
     - Read data ready.

.. list-table:: Ports of dtx_egress_top that differ
   :header-rows: 1
   :widths: 26 8 24 42

   * - Port
     - Dir
     - Type
     - Description
   * - ``s_axis_tuser_i``
     - in
     - ``tm_user_t [1:0]``
     - Sideband from the traffic manager.
   * - ``m_axis_tuser_o``
     - out
     - ``logic [1:0]``
     - Error flag on the last beat of each MAC stream.

In the egress build the ``m_axis`` ports drive the two MAC streams.

Streams
-------

Every stream follows AXI4-Stream. A beat moves in a cycle in which both
``tvalid`` and ``tready`` are high, and a source must hold a beat stable
until it moves. Byte 0 of a frame is ``tdata[7:0]``, and byte k of a beat is
``tdata[8k+7:8k]``. ``tkeep`` is contiguous from bit 0. Every beat but the
last carries 64 bytes, and the last beat carries 1 to 64 bytes. The block
obeys these rules on its outputs and requires them on its inputs.

Sideband fields named "first beat" below are sampled or valid on the first
beat of a frame, and the error flag on the last beat. A one-beat frame
carries both. On other beats these fields have no meaning.

Channel input sideband
~~~~~~~~~~~~~~~~~~~~~~

In the ingress build, ``s_axis_tuser_i[c]`` is the error flag of channel c,
sampled on the last beat. In the egress build, ``s_axis_tuser_i[c]`` is a
``tm_user_t`` (table below) of which the block samples only these fields:

* ``egress_port``, ``egress_queue`` and ``mirror_session`` on the first
  beat, which become the packet's metadata bytes 0 to 2,
* ``error`` on the last beat.

The other fields are ignored.

CPU sideband
~~~~~~~~~~~~

.. list-table:: cpu_user_t (2 bits)
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - 1
     - ``out_channel``
     - First beat. Output channel of the injected packet.
   * - 0
     - ``error``
     - Last beat. Input error flag.

Traffic-manager sideband
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: tm_user_t (99 bits)
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - 98:67
     - ``timestamp``
     - First beat. Pipe-entry cycle count.
   * - 66:51
     - ``length``
     - First beat. Length of the packet as it leaves, in bytes.
   * - 50:49
     - ``src``
     - First beat. Source of the packet (0 channel 0, 1 channel 1, 2 CPU),
       which tells channel and CPU sequence numbers apart.
   * - 48:33
     - ``seq``
     - First beat. Sequence number of the packet's source.
   * - 32
     - ``epoch``
     - First beat. Epoch of the packet.
   * - 31:24
     - ``mirror_session``
     - First beat. Metadata byte 2.
   * - 23:16
     - ``egress_queue``
     - First beat. Metadata byte 1.
   * - 15:8
     - ``egress_port``
     - First beat. Metadata byte 0.
   * - 7:2
     - ``reason``
     - First beat. Reason code, 0 when none.
   * - 1
     - ``drop``
     - First beat. The packet is dropped.
   * - 0
     - ``error``
     - Last beat. Input error or oversize.

Punt sideband
~~~~~~~~~~~~~

.. list-table:: punt_user_t (41 bits)
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - 40:25
     - ``length``
     - First beat. Length of the punted packet in bytes.
   * - 24:9
     - ``seq``
     - First beat. Sequence number of the packet's source.
   * - 8:7
     - ``src``
     - First beat. Source, 0 channel 0, 1 channel 1, 2 CPU.
   * - 6:1
     - ``reason``
     - First beat. Punt reason.
   * - 0
     - ``error``
     - Last beat. Input error or oversize.

AXI4-Lite
---------

The configuration port is an AXI4-Lite slave with a 16-bit byte address and
32-bit data. It has no protection signals, and it returns OKAY (``2'b00``)
or SLVERR (``2'b10``), never DECERR. Its transfer rules, latencies, strobes
and error responses are given in doc/registers.rst (Bus behaviour).

Configuration words
-------------------

A banked configuration word is up to 512 bits. You place it in the sixteen
staging words, bit 0 of the structure in bit 0 of staging word 0, and write
``CFG_WRITE`` with the bank, target, stage and index. Bits above a
structure's width are ignored. The tables below give each structure's bits,
most significant field first, as in the package. Field meanings are in
doc/spec.rst.

Global words (CFG_GLOBAL)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Index
     - Bits
     - Content
   * - 0
     - 31:0
     - ``parse_start_t``: ``state`` in 31:24, match field i in bits
       6i+5:6i (``match_field_t``).
   * - 1
     - 7:0
     - First table id.
   * - 2
     - 8:0
     - Header growth in bytes.

.. list-table:: match_field_t (6 bits)
   :header-rows: 1
   :widths: 20 30 50

   * - Bits
     - Field
     - Meaning
   * - 5
     - ``enable``
     - Field in use.
   * - 4:0
     - ``offset``
     - Window offset of the first byte.

Parser state table (CFG_PARSE_TCAM, CFG_PARSE_ACTION)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Index 0 to 255 is the entry number. The ternary side is one word per entry.

.. list-table:: parse_tcam_entry_t (145 bits)
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 144
     - ``valid``
     - Entry takes part in lookups.
   * - 143:72
     - ``value``
     - ``parse_key_t`` to match.
   * - 71:0
     - ``care``
     - ``parse_key_t``, a set bit is compared.

.. list-table:: parse_key_t (72 bits)
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 71:56
     - ``fields[3]``
   * - 55:40
     - ``fields[2]``
   * - 39:24
     - ``fields[1]``
   * - 23:8
     - ``fields[0]``
   * - 7:0
     - ``state``

.. list-table:: parse_action_t (315 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Content
   * - 314:313
     - ``end_code``
     - 0 continue, 1 accept, 2 reject.
   * - 312:307
     - ``reject_reason``
     - Reason code.
   * - 306:299
     - ``next_state``
     - State.
   * - 298:261
     - ``length``
     - ``hdr_length_t``.
   * - 260:252
     - ``min_length``
     - Bytes.
   * - 251:248
     - ``match_pad``
     - Ignored.
   * - 247:224
     - ``next_match``
     - Match field i in bits 224+6i+5 to 224+6i.
   * - 223:0
     - ``extract``
     - Extract operation i in bits 14i+13 to 14i.

.. list-table:: hdr_length_t (38 bits, relative to bit 261)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 37
     - ``from_field``
     - Length comes from a window field.
   * - 36:32
     - ``field_offset``
     - Window offset of the 16-bit field.
   * - 31:16
     - ``field_mask``
     - Mask applied to the field.
   * - 15:12
     - ``field_shift``
     - Right shift after the mask.
   * - 11:9
     - ``scale_shift``
     - Left shift after that.
   * - 8:0
     - ``add``
     - Constant added, or the length itself.

.. list-table:: extract_op_t (14 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 13
     - ``enable``
     - Operation in use.
   * - 12:6
     - ``container``
     - Destination container, 0 to 111.
   * - 5:0
     - ``offset``
     - Source offset past the base, 0 to 63.

Key crossbar (CFG_XBAR)
~~~~~~~~~~~~~~~~~~~~~~~

Index ``kind * 2 + s`` holds slice s of table kind ``kind`` (0 exact, 1
ternary, 2 LPM IPv4, 3 LPM IPv6). A slice (``xbar_slice_t``, 288 bits) holds
32 selectors of 9 bits. Selector j, in bits 9j+8 to 9j, fills key byte
32s + j.

Hash (CFG_HASH)
~~~~~~~~~~~~~~~

Index 0 to 3 is the hash unit.

.. list-table:: hash_cfg_t (96 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 95:64
     - ``polynomial``
     - Bit i is the coefficient of x^i. x^32 is implied.
   * - 63:0
     - ``byte_mask``
     - Bit i covers key byte i.

Table configuration (CFG_TABLE)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Index 0 to 3 is the table kind.

.. list-table:: table_cfg_t (80 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Content
   * - 79
     - ``enable``
     - Table present.
   * - 78:74
     - ``default_action``
     - Action id of a miss.
   * - 73:10
     - ``default_data``
     - Action data of a miss.
   * - 9:8
     - ``sf_index_src``
     - 0 none, 1 action data, 2 hash.
   * - 7:6
     - ``sf_hash``
     - Hash unit.
   * - 5:0
     - ``sf_data_lsb``
     - Action-data bit.

Instructions (CFG_ACTION)
~~~~~~~~~~~~~~~~~~~~~~~~~

Index ``action * 8 + s`` holds slice s of action ``action`` (0 to 31).
Slices 0 to 6 are ``alu_slice_t`` (480 bits). ALU j of slice s, in bits
30j+29 to 30j, drives container 16s + j. Slice 7 is ``meta_instr_t``.

.. list-table:: alu_instr_t (30 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Content
   * - 29:26
     - ``op``
     - ALU operation.
   * - 25:23
     - ``src``
     - Operand source.
   * - 22:16
     - ``select``
     - Operand select.
   * - 15:0
     - ``imm``
     - Immediate.

.. list-table:: meta_instr_t (192 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Content
   * - 191:127
     - ``next``
     - ``next_pred_t``.
   * - 126:113
     - ``stateful``
     - ``sf_instr_t``: ``op`` in 126:123, ``src`` in 122:120, ``select``
       in 119:113.
   * - 112:111
     - ``disposition``
     - 0 none, 1 drop, 2 punt.
   * - 110:105
     - ``reason``
     - Reason code of the disposition.
   * - 104:84
     - ``egress_port``
     - ``meta_op_t``.
   * - 83:63
     - ``egress_queue``
     - ``meta_op_t``.
   * - 62:42
     - ``mirror_session``
     - ``meta_op_t``.
   * - 41:21
     - ``trunc_len``
     - ``meta_op_t``.
   * - 20:0
     - ``scratch``
     - ``meta_op_t``.

.. list-table:: meta_op_t (21 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 20
     - ``enable``
     - Write the field.
   * - 19
     - ``from_data``
     - Take the value from action data.
   * - 18:16
     - ``data_byte``
     - First action-data byte.
   * - 15:0
     - ``imm``
     - Value when ``from_data`` is clear.

.. list-table:: next_pred_t (65 bits, relative to bit 127)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 64:63
     - ``kind``
     - Predicate kind.
   * - 62:56
     - ``container``
     - Container tested.
   * - 55:51
     - ``bit_index``
     - Bit tested.
   * - 50:48
     - ``compare``
     - Comparison.
   * - 47:16
     - ``imm``
     - Comparison value.
   * - 15:8
     - ``next_true``
     - Table id when true.
   * - 7:0
     - ``next_false``
     - Table id when false.

Emit program (CFG_EMIT)
~~~~~~~~~~~~~~~~~~~~~~~

Index s (0 or 1) holds emit positions 64s to 64s + 63 as ``emit_slice_t``
(512 bits). Position 64s + j is in bits 8j+7 to 8j, with ``valid`` in bit
8j+7 and the container in bits 8j+6 to 8j.

Checksums (CFG_CSUM)
~~~~~~~~~~~~~~~~~~~~

Index 0 to 3 is the checksum unit.

.. list-table:: csum_cfg_t (233 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 232:231
     - ``mode``
     - 0 off, 1 incremental, 2 recompute, 3 UDP.
   * - 230:224
     - ``field``
     - Checksum container.
   * - 223:112
     - ``covered``
     - Bit 112 + c covers container c.
   * - 111:0
     - ``odd``
     - Bit c marks container c as odd-aligned.

Tokens
------

You issue a token by writing its data to staging words 0 to 15 (token data
bits 511 to 0, word 0 holding bits 31 to 0), its address to ``TOKEN_ADDR``,
then its stage, operation and tag to ``TOKEN_CMD``. Operation code 15 is
refused.

Tokens of one stage reach the pipe in the order in which you queue them. A
token of another stage can pass a token that waits for its stage's command
credit or for a response entry (doc/registers.rst, Tokens and responses). A
commit is a barrier in this order. Tokens queued before an accepted
``COMMIT`` write reach the pipe, and their exact commands complete, before
the commit takes effect, and tokens queued after it reach the pipe only
after it has taken effect. A ``COMMIT`` write that returns OKAY has been
accepted but may still be pending. You read ``COMMIT_STATUS`` until bit 4
(PENDING) is 0 before you rely on the new epoch, and you pop responses while
you wait.

.. list-table:: Token operations
   :header-rows: 1
   :widths: 8 22 35 35

   * - Code
     - Operation
     - Address and data
     - Response
   * - 0
     - NOP
     - Ignored.
     - None.
   * - 1
     - EXACT_INSERT
     - Data bits 198:0 hold the ``exact_entry_t``. Address ignored.
     - Status at completion, data zero.
   * - 2
     - EXACT_DELETE
     - As insert. Only ``key`` and ``epoch_mask`` are used.
     - Status at completion, data zero.
   * - 3
     - EXACT_MODIFY
     - As insert.
     - Status at completion, data zero.
   * - 4
     - EXACT_READ
     - Address bits 13:11 select way 0 to 3, or 4 for the stash. Bits 10:0
       are the index (0 to 7 in the stash). Way values 5 to 7 are reserved.
     - OK, data bits 198:0 hold the entry, other bits zero.
   * - 5, 6
     - TERNARY_WRITE, TERNARY_READ
     - Address bits 8:0 are the entry index. Data bits 391:0 hold the
       ``ternary_entry_t``.
     - OK, data bits 391:0 hold the entry.
   * - 7, 8
     - LPM_WRITE, LPM_READ
     - Address bits 23:20 select the memory and bits 12:0 are the index
       (LPM memories below).
     - OK, data holds the row or entry.
   * - 9, 10
     - REG_WRITE, REG_READ
     - Address bits 11:0 are the register index. Data bits 63:0 are the
       value.
     - OK, data bits 63:0 hold the value.
   * - 11, 12
     - COUNTER_WRITE, COUNTER_READ
     - Address bits 11:0 are the counter index. Data bits 127:64 are the
       packet count and bits 63:0 the byte count.
     - OK, data bits 127:0 as written.
   * - 13, 14
     - METER_WRITE, METER_READ
     - Address bits 9:0 are the meter index. Data bits 207:0 hold the
       ``meter_entry_t``.
     - OK, data bits 207:0 hold the entry.

Write tokens return no response. Address and data bits above those named
are ignored, and the data bits of a read response above those named are
zero.

.. list-table:: exact_entry_t (199 bits)
   :header-rows: 1
   :widths: 20 20 20 40

   * - Bits
     - Staging word bits
     - Field
     - Meaning
   * - 198:197
     - word 6, 6:5
     - ``epoch_mask``
     - Bit e set means live in epoch e.
   * - 196:192
     - word 6, 4:0
     - ``action_id``
     - Action id.
   * - 191:128
     - words 5 and 4
     - ``action_data``
     - Action data, byte 0 in bits 191:184.
   * - 127:0
     - words 3 to 0
     - ``key``
     - Key, key byte 0 in bits 127:120.

.. list-table:: ternary_entry_t (392 bits)
   :header-rows: 1
   :widths: 20 20 20 40

   * - Bits
     - Staging word bits
     - Field
     - Meaning
   * - 391
     - word 12, 7
     - ``valid``
     - Entry takes part in lookups.
   * - 390:389
     - word 12, 6:5
     - ``epoch_mask``
     - Bit e set means live in epoch e.
   * - 388:384
     - word 12, 4:0
     - ``action_id``
     - Action id.
   * - 383:320
     - words 11 and 10
     - ``action_data``
     - Action data, byte 0 in bits 383:376.
   * - 319:160
     - words 9 to 5
     - ``value``
     - Value, key byte 0 in bits 319:312.
   * - 159:0
     - words 4 to 0
     - ``care``
     - A set bit is compared, key byte 0 in bits 159:152.

.. list-table:: LPM memories
   :header-rows: 1
   :widths: 10 18 36 36

   * - Select
     - Memory
     - Index
     - Data
   * - 0
     - Segment row
     - Row 0 to 8,191, which is address bits 31:19.
     - Bits 127:0. The entry of address bits 18:16 = j is in bits
       16j+15 to 16j.
   * - 1
     - Pool row
     - Row 0 to 8,191, which is pool index bits 17:5.
     - Bits 383:0. The next hop of pool index bits 4:0 = j is in bits
       12j+11 to 12j.
   * - 2
     - Record
     - Next hop 0 to 4,095 in bits 11:0.
     - Bits 68:0, ``lpm_record_t``.
   * - 8
     - Trie level 0
     - Key byte 0 in bits 7:0.
     - Bits 16:0, ``trie_entry_t``.
   * - 9 to 15
     - Trie levels 1 to 7
     - Node x 256 + key byte, 0 to 8,191.
     - Bits 16:0, ``trie_entry_t``.

Selects 3 to 7 are reserved. A write to them has no effect, and the data of
a read is not defined. A segment or pool write replaces the whole row.

.. list-table:: segment_entry_t (16 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 15
     - ``is_pointer``
     - Pointer flag.
   * - 14:11
     - ``offset_length_m1``
     - Flag set. Offset length k, stored as k - 1.
   * - 10:0
     - ``block``
     - Flag set. Pool block of 128 entries.
   * - 14:12
     - ``reserved``
     - Flag clear. Ignored.
   * - 11:0
     - ``next_hop``
     - Flag clear. Next hop, 0 for no route.

.. list-table:: lpm_record_t (69 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 68:64
     - ``action_id``
     - Action id.
   * - 63:0
     - ``action_data``
     - Action data, byte 0 in bits 63:56.

.. list-table:: trie_entry_t (17 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 16:12
     - ``child``
     - Child node in the next level, 0 for none.
   * - 11:0
     - ``next_hop``
     - Best next hop so far, 0 for no route.

.. list-table:: meter_entry_t (208 bits)
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 207:176
     - ``last``
     - Timestamp of the last execution.
   * - 175:136
     - ``tp``
     - Peak bucket level, bytes in 24.16 fixed point.
   * - 135:96
     - ``tc``
     - Committed bucket level, bytes in 24.16 fixed point.
   * - 95:72
     - ``pbs``
     - Peak burst in bytes.
   * - 71:48
     - ``cbs``
     - Committed burst in bytes.
   * - 47:24
     - ``pir``
     - Peak rate, bytes per cycle in 8.16 fixed point.
   * - 23:0
     - ``cir``
     - Committed rate, bytes per cycle in 8.16 fixed point.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - An AXI4-Lite read and write of one register execute in the same
       cycle.
     - The read returns the value from before the write. The other
       register-level cases are listed in doc/registers.rst (Requests that
       meet).
   * - A token and a packet on one table, register, counter or meter entry.
     - A packet ahead of the token in the pipe never sees the token's write,
       and a packet behind it always does. A read token returns the value
       after every packet ahead of it and before every packet behind it.
   * - An exact command and a packet that looks up its key.
     - A packet ahead of the command's token sees the old contents. A packet
       that enters the pipe after the command's response has reached the
       response buffer sees the new contents. A packet in between sees
       either, never a mix. Other keys are found as before in every slot.
   * - An exact read token and a running command or stash refill.
     - The read returns each place as it is before or after any write of the
       engine. The order is free. Between a return's way write and its stash
       clear, the entry can be read both in its way and in the stash.
   * - An exact read token of the stash after a STASHED response.
     - The entry can have returned to a way, on a later delete or by a
       refill while the engine had no command. Its kept row in each way is
       the row given by the hash of the bank that its mask names.
   * - Two commands on one key of one stage.
     - Completed in arrival order. Each status reflects every earlier
       command.
   * - Back-to-back packets on one register, counter or meter index.
     - The result is that of serial execution in pipe order.
   * - A counter register read over AXI4-Lite while the counter is
       updated.
     - As the Counters rule of doc/registers.rst. No partly updated value is
       returned.
   * - A commit while a packet start is admitted.
     - A packet admitted from the acceptance of the ``COMMIT`` write until
       the commit has taken effect may carry either epoch. The commit has
       taken effect by the write's response when PENDING was never set, and
       otherwise by the response of the first ``COMMIT_STATUS`` read that
       returns PENDING 0. Every later packet carries the new epoch, and
       every packet admitted before the acceptance carries the old one.
   * - A commit while the shadow bank drains, while a hash constant engine
       is busy, or while an earlier commit is pending.
     - SLVERR. The epoch does not change.
   * - Table tokens queued for a stage whose insertion engine is busy, then
       a commit.
     - The commit stays pending until the tokens have issued and the
       stage's earlier commands have completed. Every packet of the new
       epoch sees every one of those changes.
   * - Two tokens of different stages, the older waiting for a command
       credit or a response entry.
     - The younger may reach the pipe first. Tokens of one stage keep
       their queue order, so a read token and a command of one stage never
       pass each other.
   * - A ``CFG_WRITE`` to the active bank, or to the shadow bank while it
       drains.
     - SLVERR, and nothing is written.
   * - A ``CFG_HASH`` write, or a ``CFG_XBAR`` write of index 0 or 1, while
       an exact entry of that stage is live in the written bank or the
       stage's insertion engine has work.
     - SLVERR, and nothing is written. Work means a command queued, running
       or on its way. A stash refill is not work.
   * - An LPM segment row or trie entry write during an in-flight lookup.
     - The lookup gives the complete old or the complete new result for its
       address, never a mix. A route that spans several segment rows
       switches each address at the write of its own row.
   * - Two tokens on one ternary entry, LPM row or stateful index.
     - Applied in queue order. A read returns every earlier write.
   * - Starts of packet on both channels and the CPU port in one cycle.
     - Each source is admitted on its own conditions. The order between
       sources is free.
