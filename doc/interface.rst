Coloane-ACL interface specification
===================================

Coloane-ACL takes one lookup key per clock from a packet parser, searches up
to 32K rules held in a forest of endpoint-cutting trees and merged rule
buckets, and returns the best matching rule and its action record at a fixed
latency. Host software changes the tables through a command ring in its own
memory while traffic runs. Two generations of the per-generation table fields
let a change be written in the background and switched on by one ``COMMIT``.

This document is what the block shows at its ports and registers. It is the
reference for the testbench and the reference model, and it is written so
that neither needs the RTL. Where this text and the RTL disagree, the RTL is
wrong until this text is changed.

Build parameters
----------------

===================  =======  ==========  ==========================================
Parameter            Default  Range       Meaning
===================  =======  ==========  ==========================================
``PROFILE``          ipv4     min, ipv4,  Key layout, chosen by the file list
                              ipv6        (``rtl/cla_<profile>.f``)
``NUM_TREES``        4        1 to 8      Tree pipelines
``NODE_STAGES``      12       4 to 20     Node levels per tree
``BUCKET_STAGES``    8        2 to 16     Rule slots per merged bucket
``OVF_ENTRIES``      256      0 to 512    Overflow rules (the bank is not built yet)
===================  =======  ==========  ==========================================

Fixed sizes: 4,096 internal node words per tree (``NODES_PER_TREE``), 8,192
leaf words per tree, 49,152 rule slots in all, 8,192 action records.

The number of merged buckets per tree is
``BUCKETS = 49152 / (NUM_TREES * BUCKET_STAGES)`` (1,536 in the default
build). The depth of node level ``L`` is 4, 32 and 128 for levels 0, 1 and 2,
and ``(4096 - 164) / (NODE_STAGES - 3)`` (integer division) for every deeper
level, for example 436 with 12 levels and 231 with 20.

Key layouts
~~~~~~~~~~~

A key is the concatenation of the layout's fields, field 0 in the low bits.

=======  ================================================  =========
Layout   Fields (width in bits, match type)                Key width
=======  ================================================  =========
min      DA 32 prefix, DP 16 range                         48
ipv4     SA 32 prefix, DA 32 prefix, proto 8 value-mask,   112
         SP 16 range, DP 16 range, flags 8 value-mask
ipv6     SA 128 prefix, DA 128 prefix, proto 8 value-mask, 296
         SP 16 range, DP 16 range
=======  ================================================  =========

``FIELD_MAX_W`` is the widest field of the layout (32, 32 and 128). Field
ids used in node words count from 0 in the order above.

Ports
-----

There is one clock, ``i_clk`` (600 MHz target), and one synchronous
active-low reset, ``i_rst_n``. The whole block is one reset domain. AXI
signals keep their standard meaning and every valid/ready pair follows the
AXI rules (valid never waits for ready, and payload is stable while valid is
held).

==================  ===  ======  ===========================================
Port                Dir  Width   Meaning
==================  ===  ======  ===========================================
``i_clk``           in   1       Clock
``i_rst_n``         in   1       Synchronous reset, active low
``i_key_tvalid``    in   1       Key stream (AXI4-Stream slave)
``o_key_tready``    out  1
``i_key_tdata``     in   512     Header vector
``i_key_tuser``     in   51      ``[2:0]`` profile id, ``[18:3]`` packet
                                 length in bytes, ``[50:19]`` flow tag
``o_res_tvalid``    out  1       Result stream (AXI4-Stream master)
``i_res_tready``    in   1
``o_res_tdata``     out  192     Result word, see `Results`_
``o_axi_*``         out          128-bit AXI4 master to host memory, see
``i_axi_*``         in           `Host memory port`_
``i_csr_*``         in           32-bit AXI4-Lite slave, 12-bit address, see
``o_csr_*``         out          `Registers`_
``o_irq``           out  1       Interrupt, level, active high
==================  ===  ======  ===========================================

Host memory port
~~~~~~~~~~~~~~~~

The AXI4 master has a 64-bit address and 128-bit data. It uses one ID (0)
for reads and one ID (0) for writes, INCR bursts of 16-byte beats
(``AxSIZE = 4``) and full write strobes. It issues reads of 8 beats (one
descriptor) and writes of 1 beat (a completion) or 4 beats (readback data).
A readback block that crosses a 4 KB boundary is written as two bursts,
because a burst may not cross it.
Several reads and writes may be outstanding. Ports: ``o_axi_awid`` (4),
``o_axi_awaddr`` (64), ``o_axi_awlen`` (8), ``o_axi_awsize`` (3),
``o_axi_awburst`` (2), ``o_axi_awvalid``, ``i_axi_awready``,
``o_axi_wdata`` (128), ``o_axi_wstrb`` (16), ``o_axi_wlast``,
``o_axi_wvalid``, ``i_axi_wready``, ``i_axi_bid`` (4), ``i_axi_bresp`` (2),
``i_axi_bvalid``, ``o_axi_bready``, ``o_axi_arid`` (4), ``o_axi_araddr``
(64), ``o_axi_arlen`` (8), ``o_axi_arsize`` (3), ``o_axi_arburst`` (2),
``o_axi_arvalid``, ``i_axi_arready``, ``i_axi_rid`` (4), ``i_axi_rdata``
(128), ``i_axi_rresp`` (2), ``i_axi_rlast``, ``i_axi_rvalid``,
``o_axi_rready``.

A response of SLVERR or DECERR on any beat of a read, or on a write response,
is an AXI error (see `Errors and halts`_).

CSR port
~~~~~~~~

``i_csr_awvalid``, ``o_csr_awready``, ``i_csr_awaddr`` (12),
``i_csr_wvalid``, ``o_csr_wready``, ``i_csr_wdata`` (32), ``i_csr_wstrb``
(4), ``o_csr_bvalid``, ``i_csr_bready``, ``o_csr_bresp`` (2),
``i_csr_arvalid``, ``o_csr_arready``, ``i_csr_araddr`` (12),
``o_csr_rvalid``, ``i_csr_rready``, ``o_csr_rdata`` (32), ``o_csr_rresp``
(2). Addresses are byte addresses of 32-bit registers. Write strobes are
honoured per byte. An access to an unmapped or not word-aligned address
answers SLVERR and changes nothing. A write to a read-only register is ignored and answers
OKAY.

Lookups
-------

Key stream
~~~~~~~~~~

A key is accepted in a cycle where ``i_key_tvalid`` and ``o_key_tready`` are
both high. Each transfer is one key; ``TLAST`` is not used. The profile id
selects one of eight key profiles (see `Key profiles`_), which build the key
from the header vector. Bit ``i`` of the header vector is ``i_key_tdata[i]``.

``o_key_tready`` is low:

* while ``i_rst_n`` is low and until the memory clear after reset has ended
  (``STATUS.CLEAR_DONE``);
* when the block holds no free result credit (results held by a stalled
  consumer, see `Throughput and latency`_);
* in forced update slots (see `Update share`_).

Otherwise it is high, whether or not a key is offered.

Key profiles
~~~~~~~~~~~~

Profile ``p`` has one register per layout field ``f``. The field value is
the header bits ``[OFFSET +: WIDTH]``, zero-extended, then cut to the layout
field's width (its low bits are kept). Header bits at positions 512 and above
read as zero. ``WIDTH = 0`` gives a zero field. Registers of fields beyond
the layout's field count exist and are ignored. After reset every profile is
the identity: field ``f`` takes ``WIDTH`` equal to its layout width and
``OFFSET`` equal to its offset in the key, so the header vector's low bits
are the key. A profile write takes effect for keys accepted from the second
cycle after the write response; keys in between may see either value.

Results
~~~~~~~

Exactly one result leaves for every accepted key, in key order.

=============  ========  ====================================================
Bits           Field     Meaning
=============  ========  ====================================================
``[0]``        match     A rule matched and no error occurred
``[1]``        error     An uncorrectable or malformed table word was met
``[2]``        gen       Generation the key was stamped with
``[7:3]``      reserved  Zero
``[23:8]``     rule_id   Rule id of the best rule, zero without a match
``[31:24]``    reserved  Zero
``[63:32]``    flow_tag  Flow tag of the key
``[127:64]``   action    Action record (see below)
``[167:128]``  hit       Hit count; zero in this release, because the
                         counters are not built yet
``[191:168]``  reserved  Zero
=============  ========  ====================================================

The action record is:

* on a match, action record ``A`` where ``A`` is the action index of the
  best rule;
* on a miss, action record ``DEFAULT_ACTION``;
* on an error, the value of ``FAIL_ACTION_HI:FAIL_ACTION_LO``; ``match`` and
  ``rule_id`` are then zero.

An uncorrectable action record read for a match or a miss is an error too.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

The lookup pipeline never stalls. With the consumer ready, a key accepted in
cycle ``t`` has its result presented (``o_res_tvalid`` high) in cycle
``t + LATENCY``, the same for every key, where

``LATENCY = 3 * NODE_STAGES + BUCKET_STAGES + 16``

(60 in the default build, 92 with 20 levels and 16 stages). ``BUILD1``
reports it. With keys offered on every cycle and the consumer always ready,
``o_key_tready`` stays high, except in forced update slots while a host
operation waits, and ``o_res_tvalid`` is high on every cycle once the first
result has arrived.

When the consumer holds ``i_res_tready`` low, results wait in a FIFO of
``RESULT_FIFO_DEPTH`` entries, the next power of two at or above
``LATENCY + 4``. The block holds one credit per FIFO entry. A key takes a
credit when it is accepted and gives it back in the cycle after its result
leaves. No result is ever dropped.

Search structure
----------------

Each of the ``NUM_TREES`` trees finds at most one candidate rule for a key;
the best candidate over all trees is the result. The structure follows
"Fast Packet Classification using Recursive Endpoint-Cutting and Bucket
Compression on FPGA" (sections 3 and 4) with the no-op levels of "Set Pruning
Segment Trees for Packet Classification" (sections III and V).

Tree walk
~~~~~~~~~

A key stamped with generation ``g`` starts at tree ``t``'s root register
``ROOT[t][g]``:

* ``valid = 0``: the tree has no candidate (a tree miss).
* ``is_leaf = 1``: ``index`` is a leaf index, and the walk goes to that leaf.
* otherwise the walk starts at internal node (``level``, ``index``).

At internal node (``L``, ``i``) of tree ``t``, the content word ``NODE[t][L][i]``
and the base word ``BASE[t][g][L][i]`` are read. For each cut ``c`` below
``cuts`` the cut bit is ``b_c = key.field[field_id[c]] > endpoint[c]``, an
unsigned compare with the key field zero-extended to ``FIELD_MAX_W`` bits.
The child number is ``n = b_0 + 2*b_1 + 4*b_2`` (cuts beyond ``cuts`` count as
zero). The child's type is ``child_type[n]``:

* empty: the tree has no candidate;
* internal: the next node is at level ``node_level`` and index
  ``node_index + k``, where ``k`` is the number of children ``m < n`` whose
  type is internal;
* leaf: the leaf index is ``leaf_base + k``, where ``k`` is the number of
  children ``m < n`` whose type is leaf.

Children of one type therefore sit contiguously, in child-number order, at
their base. A node's internal children may sit at any deeper level, and the
levels in between pass the lookup through untouched (no-op levels).

The leaf word ``LEAF[t][j]`` names a merged bucket ``bucket`` and a
``slot_mask``. Slot ``s`` of the bucket is ``SLOT[t][s][bucket]``. It is a
candidate when ``slot_mask[s]`` is set, bit ``s`` of the visibility word
``VIS[t][g][bucket]`` is set, the slot's ``valid`` bit is set and every
field matches:

* prefix with value ``v`` and length ``len``: the top ``len`` bits of the
  key field equal the top ``len`` bits of ``v``; a length above the field
  width acts as the field width; length 0 matches everything;
* range with ``low`` and ``high``: ``low <= key field <= high``, unsigned;
* value-mask with ``value`` and ``mask``: ``(key field & mask) == (value & mask)``.

The best rule is the candidate with the lowest ``{prio, rule_id}`` (a lower
priority number wins, a lower rule id breaks a tie) over every slot of every
tree. If two trees offer the same ``{prio, rule_id}``, the lower tree number
supplies the action index.

Malformed tables
~~~~~~~~~~~~~~~~

Each of the following turns the lookup into an error result (fail-closed
action, ``error = 1``), counts in ``ECC_UNCORR_CNT``, raises
``INT_STATUS.ECC_UNCORR`` and writes an error-log entry with code
``LOOKUP_BAD``:

* a root register that names an internal node at a level at or above
  ``NODE_STAGES`` or an index at or above that level's depth;
* a reached node whose ``cuts`` is 0, or whose used ``field_id`` is at or
  above the layout's field count;
* a selected child of type 3 (reserved);
* a selected internal child when the node is at the last level, or whose
  ``node_level`` is not above the node's level, or is at or above
  ``NODE_STAGES``;
* a selected internal child whose index (``node_index + k``, computed
  without wrap) is at or above the depth of ``node_level``;
* a selected leaf child whose index is at or above 8,192;
* a leaf word whose ``bucket`` is at or above ``BUCKETS``.

An uncorrectable node, base, leaf, slot or visibility word met by a lookup
does the same with code ``LOOKUP_ECC``, and an uncorrectable action record
with code ``ACTION_ECC``. A word that is uncorrectable is reported as
``LOOKUP_ECC`` even if its content also looks malformed. A slot or visibility word is
met only when its stage is selected by the leaf's mask (visibility is met
whenever the tree reaches a leaf). A corrected single-bit error changes
nothing in the result and counts in ``ECC_CORR_CNT``, once per lookup.

Table words
-----------

Every table word in SRAM carries SECDED check bits, added by the block when
it writes the word and checked on every read. The host sends and receives
data bits only. The code is described in :doc:`ecc`. Bit 0 of every word
below is its least significant bit, and fields are listed from bit 0 up.

Node content (``NODE``, shared by both generations, ``27 + 3*FIELD_MAX_W``
bits):

==========================================  ===============  ==============
Bits                                        Field            Meaning
==========================================  ===============  ==============
``[1:0]``                                   cuts             1 to 3
``[4:2]``, ``[7:5]``, ``[10:8]``            field_id[0..2]   Field of cut c
``[12:11]`` ... ``[26:25]``                 child_type[0..7] 0 empty,
                                                             1 internal,
                                                             2 leaf,
                                                             3 reserved
``[27 + c*FIELD_MAX_W +: FIELD_MAX_W]``     endpoint[c]
==========================================  ===============  ==============

Child base (``BASE``, one word per generation, 30 bits): ``[4:0]``
node_level, ``[16:5]`` node_index, ``[29:17]`` leaf_base.

Leaf (``LEAF``, shared, 32 bits): ``[15:0]`` bucket, ``[31:16]`` slot_mask
(bit ``s`` selects stage ``s``; bits at or above ``BUCKET_STAGES`` are
ignored).

Root register (``ROOT``, per generation, in flops, no check bits, 20 bits):
``[12:0]`` index, ``[17:13]`` level, ``[18]`` is_leaf, ``[19]`` valid.
Reset value 0 (invalid).

Rule slot (``SLOT``, shared): for each layout field ``f`` in order, the
first operand ``A`` (prefix value, range low or value) of the field's width,
then the second operand ``B`` (prefix length, range high or mask). A prefix
length is ``ceil(log2(w+1))`` bits wide (6 for 32-bit fields, 8 for 128-bit
fields); the other ``B`` operands are as wide as the field. After the fields
follow ``prio`` (16), ``rule_id`` (16), ``action`` (13, the action index) and
``valid`` (1).

=======  =========  ======================
Layout   Slot bits  prio, rule_id, action, valid at
=======  =========  ======================
min      116        70, 86, 102, 115
ipv4     218        172, 188, 204, 217
ipv6     398        352, 368, 384, 397
=======  =========  ======================

Visibility (``VIS``, per generation, ``BUCKET_STAGES`` bits): bit ``s``
makes slot ``s`` of the bucket visible in that generation.

Action record (``ACTION``, shared, 64 bits): opaque to the block and returned
in the result.

Counter pair (``COUNTER``, 88 bits, not built yet): ``[39:0]`` packets,
``[87:40]`` bytes.

Overflow entry (``OVF``, not built yet): a slot word plus one visibility bit
per generation.

Generations
-----------

The block holds the current generation ``C`` (0 after reset, shown in
``GEN``). Every accepted key is stamped with ``C`` when it enters the search,
and the result carries the stamp. ``LIVE[g]`` counts the keys stamped ``g``
whose results have not left the result port; results held by a stalled
consumer still count. ``N`` is the other generation, ``not C``.

Per-generation storage of generation ``g``: ``ROOT[*][g]``, ``BASE[*][g]``,
``VIS[*][g]`` (and the overflow visibility bit ``g``). Everything else is
shared. A write of generation ``g`` cannot reach the other generation's
storage.

The write interlock: a table write of any kind, shared or per-generation, is
applied only while ``LIVE[N]`` is zero. Shared words become unreachable to
the old generation only once it has drained, so they wait too. Reads do not
wait for the interlock.

A descriptor that writes per-generation storage carries a generation tag,
which must equal ``N``. A tag equal to ``C`` is refused with status
``LIVE_GEN`` and halts the ring (a write to ``C`` would wait for ever, since
new keys keep ``LIVE[C]`` above zero). The check uses the generation that is
current when the descriptor executes, so it takes every earlier ``COMMIT`` of
the ring into account. The tag of a shared-only write is ignored.

``COMMIT`` waits until every earlier descriptor's table operation has been
applied, then sets ``C`` to ``N`` between two key slots. A key stamped before
that point finishes on the old generation, and a key stamped after it uses
the new one. Two ``COMMIT`` descriptors in a row are legal; the results'
``gen`` bit then does not show the first one. Keys accepted at the key port
in the three cycles before the switch may be stamped with either generation,
because stamping happens inside the block: a checker must accept for each key
any generation in force between its acceptance and its result, and must see
generations change only in key order.

The host's cycle is: write generation ``N`` (new shared words only where no
generation can reach them), ``COMMIT``, then bring the old generation's
fields up to date once it has drained.

Update share
~~~~~~~~~~~~

Table operations are applied in free cycles of the target SRAM: cycles
without a key, and cycles in which the key at that SRAM does not use it (a
no-op level, a masked bucket stage). While a host operation waits (in the
engine, on the interlock or at a table), the block also lowers
``o_key_tready`` for one cycle in every ``UPD_SHARE`` cycles (``UPD_SHARE =
0`` never forces a slot). After a ``COMMIT`` the next write waits for the
old generation to drain (about ``LATENCY`` cycles) and then for a free cycle,
so the longest gap between landed writes is about ``LATENCY + UPD_SHARE``.
With keys in 119 of every 120 cycles and ``UPD_SHARE = 32`` (the reset
value) at least one table write lands every 130 cycles in every shipped
build.

Command ring
------------

The host places 128-byte descriptors in a ring of ``CMD_SIZE`` entries at
``CMD_BASE`` (128-byte aligned) and writes the producer index ``CMD_PROD``
(the doorbell). The engine executes descriptors in ring order from
``CMD_CONS`` while ``CTRL.RING_EN`` is set, the ring is not halted and
``CMD_CONS != CMD_PROD``. It fetches several descriptors ahead. For every
executed descriptor it writes one 16-byte completion into the completion ring
(``CPL_SIZE`` entries at ``CPL_BASE``, 16-byte aligned) at ``CPL_PROD``,
in ring order, and advances ``CPL_PROD`` once the write response is OKAY.
``INT_STATUS.CPL`` is set then. The engine never lets the completion ring
hold more than ``CPL_SIZE - 1`` completions (``CPL_PROD`` one behind
``CPL_CONS`` means full), and waits while it is full. Indices wrap from
``SIZE - 1`` to 0.

The engine fetches nothing before ``STATUS.CLEAR_DONE``. A doorbell may be
written at any time; the engine picks it up at the latest after the
descriptors already being fetched.

Descriptor
~~~~~~~~~~

Bits ``[127:0]`` of a descriptor are the header (byte 0 holds bits
``[7:0]``). Bits ``[639:128]`` are data A (512 bits) and bits ``[703:640]``
are data B (64 bits); the rest is reserved and ignored. Data A carries shared
words and data B carries per-generation words, each in the low bits.

=============  ===========  ==============================================
Bits           Field        Meaning
=============  ===========  ==============================================
``[7:0]``      opcode       See the table below
``[10:8]``     tree         Tree number
``[11]``       gen          Generation tag of per-generation writes
``[12]``       write_a      Write the shared word (data A)
``[13]``       write_b      Write the per-generation word (data B)
``[14]``       clear        ``CTR_RD``: clear after reading
``[15]``       reserved
``[19:16]``    table        ``TBL_RD``: table code
``[24:20]``    stage        Node level or bucket stage
``[31:25]``    reserved
``[47:32]``    index        Word index in its table
``[63:48]``    reserved
``[127:64]``   rdbk_addr    ``TBL_RD``: host address of the 64-byte
                            readback block, 16-byte aligned
=============  ===========  ==============================================

=======  ============  =========================================================
Code     Opcode        Operation
=======  ============  =========================================================
0x00     ``NOP``       Nothing; completes with OK
0x01     ``NODE_WR``   ``write_a``: ``NODE[tree][stage][index]`` from data A.
                       ``write_b``: ``BASE[tree][gen][stage][index]`` from data B.
0x02     ``LEAF_WR``   ``LEAF[tree][index]`` from data A
0x03     ``RULE_WR``   ``write_a``: ``SLOT[tree][stage][index]`` from data A.
                       ``write_b``: ``VIS[tree][gen][index]`` from data B.
0x04     ``ROOT_WR``   ``ROOT[tree][gen]`` from data B
0x05     ``OVF_WR``    Overflow entry; not built, completes with ``NOT_BUILT``
0x06     ``ACT_WR``    ``ACTION[index]`` from data A
0x07     ``COMMIT``    Switch generations
0x08     ``CTR_RD``    Counter read; not built, completes with ``NOT_BUILT``
0x09     ``TBL_RD``    Read one table word into the readback block
=======  ============  =========================================================

Where both ``write_a`` and ``write_b`` are set, both words are written in the
same cycle. ``NODE_WR`` and ``RULE_WR`` with neither flag set are refused
with ``RANGE``. The flags are ignored for ``LEAF_WR``, ``ACT_WR`` (data A)
and ``ROOT_WR`` (data B). Data fields are written as given: the engine checks
addresses, not table content, and content that breaks the tree is found by
the lookups (see `Malformed tables`_).

``TBL_RD`` table codes: 0 ``NODE`` (tree, stage, index), 1 ``BASE`` (tree,
gen, stage, index), 2 ``LEAF`` (tree, index), 3 ``ROOT`` (tree, gen), 4
``SLOT`` (tree, stage, index), 5 ``VIS`` (tree, gen, index), 6 ``ACTION``
(index), 7 ``OVF`` and 8 ``COUNTER`` (not built, ``NOT_BUILT``). Other
codes are refused with ``RANGE``. The readback block holds the corrected data
bits of the table word (as wide as that table's data, for example
``BUCKET_STAGES`` bits for ``VIS``) in its low bits and zeros above; the
completion follows it and carries the ECC flags of the read. The data of an
uncorrectable word is undefined. A readback of an
uncorrectable word is not an error of the descriptor: it completes with OK and
``ecc_uncorrectable`` set, counts in ``ECC_UNCORR_CNT`` and writes an error-log
entry with code ``READ_ECC``.

The checks run in this order: ``OPCODE``, ``NOT_BUILT``, ``RANGE``,
``LIVE_GEN``. Address checks (status ``RANGE``): tree at or above ``NUM_TREES``; a node
level at or above ``NODE_STAGES`` or an index at or above its depth; a leaf
index at or above 8,192; a bucket stage at or above ``BUCKET_STAGES`` (where the stage addresses a
word: ``RULE_WR`` with ``write_a`` and ``TBL_RD`` of ``SLOT``); a
bucket at or above ``BUCKETS``; an action index at or above 8,192; a readback
address that is not 16-byte aligned.

Completion
~~~~~~~~~~

=============  ==================  ========================================
Bits           Field               Meaning
=============  ==================  ========================================
``[15:0]``     desc_index          Ring index of the descriptor
``[23:16]``    opcode              Its opcode
``[31:24]``    status              See below
``[32]``       ecc_corrected       ``TBL_RD``: a bit was corrected and the
                                   word is not uncorrectable
``[33]``       ecc_uncorrectable   ``TBL_RD``: the word is uncorrectable
``[39:34]``    reserved            Zero
``[79:40]``    packets             ``CTR_RD`` sum (not built yet, zero)
``[127:80]``   bytes               ``CTR_RD`` sum (not built yet, zero)
=============  ==================  ========================================

======  =============  ==================================================
Status  Name           Meaning
======  =============  ==================================================
0x00    ``OK``         Executed
0x01    ``OPCODE``     Unknown opcode, not executed
0x02    ``RANGE``      Address or field out of range, not executed
0x03    ``LIVE_GEN``   Per-generation write tagged with ``C``, not executed
0x04    ``NOT_BUILT``  Operation of a unit not in this release, not executed
======  =============  ==================================================

Errors and halts
~~~~~~~~~~~~~~~~

A descriptor with status ``OPCODE``, ``RANGE`` or ``LIVE_GEN`` is not
executed. Its completion is written with that status, the error log records
it, ``INT_STATUS.HALT`` is raised and the ring halts. ``NOT_BUILT``
completes without a halt.

On every halt the engine discards the descriptors it has fetched but not
executed. ``STATUS.HALT_CODE`` keeps the first cause until the ``RESUME``
that restarts the ring clears it; a later error during the halt is still
logged. ``CMD_CONS`` then holds the index of the first descriptor not
executed: the failed one for a descriptor error or a fetch error. The host
restarts the ring by optionally writing ``CMD_CONS`` (writable only while
halted or while ``RING_EN`` is clear) and then writing ``CTRL.RESUME``. The
engine fetches again from memory at ``CMD_CONS``, so a rewritten descriptor
is seen. To retry a corrected descriptor, the host leaves ``CMD_CONS``; to
skip the failed one, it writes ``CMD_CONS + 1``.

An AXI error on a descriptor fetch halts the ring with nothing of that
descriptor executed and no completion written for it. ``STATUS.HALT_CODE`` is
``FETCH_AXI`` and the error log records it.

An AXI error on a completion write or a readback write happens after the
descriptor has executed. The engine keeps every executed descriptor's
completion (and readback data) until its write response is OKAY, in a queue
of at most four entries; it executes no descriptor while the queue is full.
On the error it halts, executes nothing more, waits for the outstanding write
responses, and sets ``STATUS.HALT_CODE`` to ``CPL_AXI`` or ``RDBK_AXI``.
The oldest kept completion is shown in ``SAVED_CPL0`` to ``SAVED_CPL3``.
``CTRL.RESUME`` takes effect once the outstanding write responses are in.
The engine then writes every kept completion again at its own ring slot,
oldest first (with its readback data), and continues at ``CMD_CONS``, the
descriptor after the last executed one. A kept completion keeps the ring address it was
given when its descriptor executed, so a change of ``CPL_BASE`` during the
halt does not move it. A ``COMMIT`` or a read therefore
never runs twice and a completion is never lost. If ``CMD_CONS`` is written
during such a halt, the kept completions are still written first.

Clearing ``CTRL.RING_EN`` stops fetching new descriptors and discards those
fetched but not executed; an operation already handed to the tables finishes
and counts as executed. It does not discard the completion queue. The engine
does nothing while ``CMD_SIZE`` or ``CPL_SIZE`` is below 2.

Registers
---------

All registers are 32 bits. Reserved bits read as zero. Counters are 32-bit
saturating unless stated otherwise, and a write of any value clears them.

=======  ===================  ====  ======================  ==========================================
Offset   Name                 Type  Reset                   Fields
=======  ===================  ====  ======================  ==========================================
0x000    ``ID``               RO    0x434C4131              Block id
0x004    ``BUILD0``           RO    build                   ``[3:0]`` NUM_TREES, ``[12:8]`` NODE_STAGES,
                                                            ``[20:16]`` BUCKET_STAGES, ``[25:24]``
                                                            profile (0 min, 1 ipv4, 2 ipv6)
0x008    ``BUILD1``           RO    build                   ``[9:0]`` OVF_ENTRIES, ``[23:16]`` LATENCY
0x00C    ``BUILD2``           RO    build                   ``[15:0]`` BUCKETS, ``[31:16]``
                                                            RESULT_FIFO_DEPTH
0x010    ``CTRL``             RW    0                       ``[0]`` RING_EN, ``[1]`` RESUME (write 1,
                                                            reads 0)
0x014    ``STATUS``           RO    0                       ``[0]`` CLEAR_DONE, ``[1]`` HALTED,
                                                            ``[2]`` BUSY, ``[15:8]`` HALT_CODE
0x018    ``INT_STATUS``       W1C   0                       ``[0]`` HALT, ``[1]`` CPL, ``[2]`` ECC_CORR,
                                                            ``[3]`` ECC_UNCORR, ``[4]`` LOG_OVF,
                                                            ``[5]`` CLEAR_DONE
0x01C    ``INT_ENABLE``       RW    0                       Same bits; ``o_irq`` is the OR of
                                                            ``INT_STATUS & INT_ENABLE``
0x020    ``CMD_BASE_LO``      RW    0                       ``[31:7]``; ``[6:0]`` read as zero
0x024    ``CMD_BASE_HI``      RW    0
0x028    ``CMD_SIZE``         RW    0                       ``[15:0]`` entries, 2 or more
0x02C    ``CMD_PROD``         RW    0                       ``[15:0]`` doorbell
0x030    ``CMD_CONS``         RW    0                       ``[15:0]``, see `Errors and halts`_
0x034    ``CPL_BASE_LO``      RW    0                       ``[31:4]``; ``[3:0]`` read as zero
0x038    ``CPL_BASE_HI``      RW    0
0x03C    ``CPL_SIZE``         RW    0                       ``[15:0]`` entries, 2 or more
0x040    ``CPL_PROD``         RW    0                       ``[15:0]``; writable while RING_EN is
                                                            clear
0x044    ``CPL_CONS``         RW    0                       ``[15:0]``
0x048    ``UPD_SHARE``        RW    32                      ``[15:0]``
0x04C    ``DEFAULT_ACTION``   RW    0                       ``[12:0]`` action index of a miss
0x050    ``FAIL_ACTION_LO``   RW    0                       Fail-closed action record ``[31:0]``
0x054    ``FAIL_ACTION_HI``   RW    0                       Fail-closed action record ``[63:32]``
0x058    ``FAIL_COUNTER``     RW    0                       ``[12:0]`` counter index of errors
0x05C    ``ECC_INJECT``       RW    0                       ``[1:0]`` 1 single, 2 double; see below
0x060    ``GEN``              RO    0                       ``[0]`` C
0x064    ``LIVE0``            RO    0                       ``[15:0]`` LIVE[0]
0x068    ``LIVE1``            RO    0                       ``[15:0]`` LIVE[1]
0x06C    ``ERR_LOG_STATUS``   RO    0                       ``[4:0]`` entries held, ``[31]``
                                                            OVERFLOW (write 1 to clear)
0x070    ``ERR_LOG_LO``       RO    0                       Oldest entry ``[31:0]``
0x074    ``ERR_LOG_HI``       RO    0                       Oldest entry ``[63:32]``; the read
                                                            removes the entry
0x078    ``ECC_CORR_CNT``     RC    0                       Lookups and reads with a corrected bit
0x07C    ``ECC_UNCORR_CNT``   RC    0                       Lookups and reads with an uncorrectable
                                                            or malformed word
0x080    ``LOOKUP_CNT_LO``    RC    0                       64-bit count of results; a read of
0x084    ``LOOKUP_CNT_HI``    RC    0                       ``_LO`` latches ``_HI``
0x088    ``HIT_CNT_LO``       RC    0                       Results with match set
0x08C    ``HIT_CNT_HI``       RC    0
0x090    ``MISS_CNT_LO``      RC    0                       Results with match clear
0x094    ``MISS_CNT_HI``      RC    0
0x0A0    ``SAVED_CPL0..3``    RO    0                       Oldest kept completion, bits
 ..0x0AC                                                    ``[32*i +: 32]``
0x400    ``PROFILE[p][f]``    RW    identity                At ``0x400 + 0x20*p + 4*f``:
 ..0x4FC                                                    ``[8:0]`` OFFSET, ``[23:16]`` WIDTH
=======  ===================  ====  ======================  ==========================================

``RC`` registers are read-only counters that a write of any value clears; a
write to either half of a 64-bit count clears all of it, and an event in the
cycle of the clear still counts. A read of a ``_LO`` half latches the
``_HI`` half, which a later read of ``_HI`` returns. ``BUSY`` is set while
work is held anywhere in the engine or the ring runs with ``CMD_CONS`` not
equal to ``CMD_PROD``. ``SAVED_CPL`` reads zero while no completion is kept.
The lookup, hit and miss counts count results as they are formed, before the
result FIFO, so they may run ahead of the result port by the FIFO's content.

``ECC_INJECT`` is a test aid: the next ``NODE_WR``, ``LEAF_WR``,
``RULE_WR`` or ``ACT_WR`` that the engine executes stores every word it
writes with data bit 0 flipped (1) or data bits 0 and 1 flipped (2), after
the check bits are computed, and the register returns to 0. A write of 3 is
stored as 0. Root registers have no check bits, and ``ROOT_WR`` and reads
leave the register armed.

Error log
~~~~~~~~~

The error log is a 16-entry FIFO of 64-bit entries. When it is full a new
entry is dropped and ``OVERFLOW`` is set, with ``INT_STATUS.LOG_OVF``.

=============  ==========  ================================================
Bits           Field       Meaning
=============  ==========  ================================================
``[7:0]``      code        See below
``[11:8]``     tree        Tree of the failed word or descriptor
``[15:12]``    table       Table code
``[20:16]``    stage       Level or bucket stage
``[23:21]``    reserved
``[39:24]``    index       Word index
``[55:40]``    desc_index  Descriptor index (descriptor and AXI errors)
``[63:56]``    reserved
=============  ==========  ================================================

Codes: 0x01 ``DESC_OPCODE``, 0x02 ``DESC_RANGE``, 0x03 ``DESC_LIVE_GEN``,
0x06 ``FETCH_AXI``, 0x07 ``CPL_AXI``, 0x08 ``RDBK_AXI``, 0x10 ``LOOKUP_ECC``,
0x11 ``LOOKUP_BAD``, 0x12 ``ACTION_ECC``, 0x20 ``READ_ECC``. ``NOT_BUILT``
completions are not logged. A descriptor entry carries the tree and table it
addresses. AXI error entries carry only the code and ``desc_index``, and only
the first AXI error of a halt is logged. Lookup entries carry the tree of the
lowest-numbered tree with an error and zero in the table, stage and index
fields; an ``ACTION_ECC`` entry carries tree 0. At most one entry is added
per cycle. When an engine entry and a lookup entry meet, the engine entry is
logged first and the lookup entry waits one cycle; a further lookup entry
that arrives while one waits is dropped and sets ``OVERFLOW``.

``STATUS.HALT_CODE`` holds the log code of the halt's cause.

Reset and memory clear
----------------------

While ``i_rst_n`` is low, every register takes its reset value, ``C`` is 0,
every root is invalid, and no port accepts a transfer: ``o_key_tready``,
``o_csr_awready``, ``o_csr_wready``, ``o_csr_arready``, ``o_res_tvalid``,
``o_axi_awvalid``, ``o_axi_wvalid`` and ``o_axi_arvalid`` are low.

In the first cycle after reset the CSR port answers. Every table unit clears
its SRAMs to zero data with good check bits, all in parallel; this takes
8,192 cycles plus a few. ``STATUS.CLEAR_DONE`` and ``INT_STATUS.CLEAR_DONE``
are set when it ends. Until then the key port is not ready and the engine
fetches nothing. A reset in mid-traffic drops every key in flight and every
result not yet delivered, every descriptor not yet completed, and every table
content.

Concurrent requests
-------------------

============================================  ================================================
Requests that meet                            Outcome
============================================  ================================================
Host write and lookup on one word             The write lands in a cycle where the SRAM has no
                                              lookup, and only while the other generation has
                                              no key in flight. A lookup of the current
                                              generation may see the old or the new word of a
                                              shared table; the host keeps such words out of
                                              the current generation's reach.
Write and ``COMMIT``                          In ring order. ``COMMIT`` waits for every earlier
                                              write to land, and later writes wait for the
                                              ``COMMIT`` and then for the interlock.
Two operations to one table unit              Applied in ring order.
Operations to different units                 Applied in ring order (the engine issues one
                                              operation at a time to the tables).
Profile or ``DEFAULT_ACTION`` write and keys  Takes effect within two cycles; the order with
                                              keys in flight is free.
``FAIL_ACTION`` write and error results       Same as above.
Doorbell and fetch                            The new producer index is used from the next
                                              fetch decision.
Completion ring full and executed descriptor  The engine waits before executing.
``CMD_CONS`` write while running              Ignored.
Host write and scrub, two hits on one         Not in this release (no scrubber, no counters).
counter, read-and-clear and hits
Error log full and new entry                  The entry is dropped and ``OVERFLOW`` set.
============================================  ================================================

Not built in this release
-------------------------

The overflow bank (``OVF_WR``), the counters (``CTR_RD``, the hit count) and
the scrubber are not built. Their rules, which the later units must follow,
are kept here so the reference model can be extended:

* Overflow entries will carry SECDED check bits in flops, be corrected in the
  compare pipeline, fail closed when uncorrectable and be scrubbed.
* Counters will be two single-port copies taking alternate cycles, with
  forwarding of repeated hits, host reads that return the sum of the copies,
  and read-and-clear that is atomic against hits (every hit lands in exactly
  one host read).
* The scrubber will use natural gaps only, never force a slot, and will
  never write back over a word the host has written since its read. When a
  counter scrub waits for a gap of the other parity, the block will hold the
  key port for the cycle after a natural gap.
