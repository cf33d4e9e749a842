Coloane-ACL interface specification
===================================

Coloane-ACL takes one lookup key per clock from a packet parser, searches up
to 32K rules held in a forest of endpoint-cutting trees, merged rule
buckets and an overflow bank, and returns the best matching rule, its action
record and its hit count at a fixed latency. Host software changes the tables through a command ring in its own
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
``OVF_ENTRIES``      256      0 to 512    Overflow bank entries (0 removes the bank)
===================  =======  ==========  ==========================================

Fixed sizes: 4,096 internal node words per tree (``NODES_PER_TREE``), 8,192
leaf words per tree, 49,152 rule slots in all, 8,192 action records and
8,192 counter pairs.

The number of merged buckets per tree is
``BUCKETS = 49152 / (NUM_TREES * BUCKET_STAGES)`` (1,536 in the default
build). The depth of node level ``L`` is 4, 32 and 128 for levels 0, 1 and 2,
and ``(4096 - 164) / (NODE_STAGES - 3)`` (integer division) for every deeper
level, for example 436 with 12 levels and 231 with 20.

Key layouts
~~~~~~~~~~~

A key is the concatenation of the layout's fields, field 0 in the low bits.

=======  ====================================================  =========
Layout   Fields (width in bits, match type)                    Key width
=======  ====================================================  =========
min      DA 32 prefix, DP 16 range                             48
ipv4     SA 32 prefix, DA 32 prefix, proto 8 value-mask,       112
         SP 16 range, DP 16 range, flags 8 value-mask
ipv6     SA 128 prefix, DA 128 prefix, proto 8 value-mask,     296
         SP 16 range, DP 16 range
=======  ====================================================  =========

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
honoured per byte: a byte whose strobe is low keeps its bits, and a bit that
acts when written with 1 (``CTRL.RESUME``, the bits of ``INT_STATUS`` and
``ERR_LOG_STATUS.OVERFLOW``) acts only when the strobe of its byte is high.
For example, a write of 0x00000003 to ``CTRL`` with strobes 0b1110 neither
changes ``RING_EN`` nor resumes the ring. An access to an unmapped or not
word-aligned address answers SLVERR and changes nothing. A write to a
read-only register is ignored and answers OKAY, and so is a write to
``CMD_CONS`` or ``CPL_PROD`` at a time when the register is not writable
(see `Registers`_).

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
are the key. A profile write taken at edge ``w`` (``o_csr_awready`` and
``o_csr_wready`` high) applies to keys accepted from edge ``w + 2`` on, and
keys accepted up to edge ``w + 1`` use the old value.

Results
~~~~~~~

Exactly one result leaves for every accepted key, in key order.

=============  ========  ====================================================
Bits           Field     Meaning
=============  ========  ====================================================
``[0]``        match     A rule matched and the search and action read had
                         no error
``[1]``        error     An uncorrectable or malformed table word was met
``[2]``        gen       Generation the key was stamped with
``[7:3]``      reserved  Zero
``[23:8]``     rule_id   Rule id of the best rule, zero without a match
``[31:24]``    reserved  Zero
``[63:32]``    flow_tag  Flow tag of the key
``[127:64]``   action    Action record (see below)
``[167:128]``  hit       Packet count of the lookup's own counter copy
                         after this hit (see `Counters`_)
``[191:168]``  reserved  Zero
=============  ========  ====================================================

The action record is:

* on a match, action record ``A`` where ``A`` is the action index of the
  best rule;
* on a miss, action record ``DEFAULT_ACTION``;
* on an error, the value of ``FAIL_ACTION_HI:FAIL_ACTION_LO``; ``match`` and
  ``rule_id`` are then zero.

An uncorrectable action record read for a match or a miss is an error too.
An uncorrectable counter word is the one error that leaves the search result
alone: ``error`` is set, while ``match``, ``rule_id`` and ``action`` keep
their values (see `Counters`_).

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

The lookup pipeline never stalls. With the consumer ready, a key accepted in
cycle ``t`` has its result presented (``o_res_tvalid`` high) in cycle
``t + LATENCY``, the same for every key, where

``LATENCY = 3 * NODE_STAGES + BUCKET_STAGES + 20``

(64 in the default build, 96 with 20 levels and 16 stages). ``BUILD1``
reports it. With keys offered on every cycle and the consumer always ready,
``o_key_tready`` stays high, except in forced update slots while a host
operation waits, and ``o_res_tvalid`` is high on every cycle once the first
result has arrived.

When the consumer holds ``i_res_tready`` low, results wait in a FIFO of
``RESULT_FIFO_DEPTH`` entries, the next power of two at or above
``LATENCY + 4`` (128 in every shipped build). The block holds one credit per FIFO entry. A key takes a
credit when it is accepted and gives it back in the cycle after its result
leaves. No result is ever dropped.

Search structure
----------------

Each of the ``NUM_TREES`` trees finds at most one candidate rule for a key,
and so does the overflow bank; the best candidate over all trees and the
bank is the result. The structure follows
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
supplies the action index. Within one bucket the lower stage supplies the
action index.

Overflow bank
~~~~~~~~~~~~~

The bank holds ``OVF_ENTRIES`` rules in flops, each a slot word (the
``SLOT`` format) with one visibility bit per generation, ``OVF_VIS[g][e]``.
A key stamped ``g`` sees entry ``e`` when ``OVF_VIS[g][e]`` and the slot's
``valid`` bit are set, and the entry is a candidate when every field
matches, exactly as for a bucket slot. The bank's candidate is the lowest
``{prio, rule_id}`` over its candidates, the lower entry number breaking an
exact tie. It competes with the trees' candidates as one more tree after the
last one, so on an exact ``{prio, rule_id}`` tie every tree wins over the
bank. With ``OVF_ENTRIES = 0`` the bank never has a candidate.

Every entry and every visibility bit carries SECDED check bits. A single-bit
error is corrected before the compare and changes nothing in the result. An
uncorrectable entry or visibility bit turns every lookup of a generation in
which the entry is visible into an error result with code ``LOOKUP_ECC``
(an uncorrectable visibility bit counts as set). Entries that are not
visible in the key's generation do not affect it. A corrected word of an
entry visible in the key's generation counts the lookup as corrected, whether
the slot's ``valid`` bit is set or not. Each entry compares from a corrected
copy of its slot word that follows the stored word one cycle behind. A flop
upset of a stored slot word is therefore corrected from the next cycle on,
and a key that meets the entry in the very cycle of the upset gets the result
of the word as it was before the upset. Visibility words are corrected in the
cycle that compares, so an upset of one is corrected at once.

Malformed tables
~~~~~~~~~~~~~~~~

Each of the following turns the lookup into an error result (fail-closed
action, ``error = 1``, counted on ``FAIL_COUNTER``), counts in
``ECC_UNCORR_CNT``, raises ``INT_STATUS.ECC_UNCORR`` and writes an error-log
entry with code ``LOOKUP_BAD``:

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

An uncorrectable root, node, base, leaf, slot, visibility or overflow word
met by a lookup does the same with code ``LOOKUP_ECC``, and an uncorrectable
action record with code ``ACTION_ECC``. A word that is uncorrectable is
reported as ``LOOKUP_ECC`` even if its content also looks malformed. A slot
or visibility word is met only when its stage is selected by the leaf's mask
(visibility is met whenever the tree reaches a leaf). A corrected single-bit
error changes nothing in the result, counts in ``ECC_CORR_CNT`` once per
lookup (unless the lookup also met an uncorrectable or malformed word) and
writes a ``LOOKUP_CORR`` entry (see `Error log`_). The log entry
and the per-table counts name the first uncorrectable or malformed word the
lookup met (in the lowest-numbered tree that had one, the bank after the
trees), else the first corrected one. Among words read together, an
uncorrectable word comes before a malformed one, a node's content before its
base, a bucket's VIS word before its slots, and an overflow entry's slot word
before its visibility bits.

The location of a malformed word is the root (table ``ROOT``, stage and index
0) for a bad root; the node content (``NODE``) for ``cuts = 0``, a used
``field_id`` out of range, a reserved child or an internal child at the last
level; the base (``BASE``) for a bad ``node_level``, an internal index out of
range or a leaf index out of range; and the leaf (``LEAF``, stage 0, the leaf
index) for a bucket out of range. Its syndrome is zero. Slots are located by
bucket stage and bucket, ``VIS`` words by stage 0 and bucket. A node's
content and base are read together, so a lookup can meet a corrected word and
a failing one at the same node; it then reports the failing one.

Counters
--------

Every lookup counts exactly once, in counter pair ``i`` where ``i`` is the
action index of the best rule on a match, ``DEFAULT_ACTION`` on a miss, and
``FAIL_COUNTER`` when the result is an error of the search or of the action
read. The packet count goes up by one and the byte count by the key's packet
length (``TUSER[18:3]``). Both wrap at their width (40 and 48 bits).

Each pair is kept in two copies, A and B, and a lookup updates only one of
them. Rising edge 0 is the first rising edge of ``i_clk`` at which
``i_rst_n`` is sampled high. A key accepted at edge ``c`` counts in copy A
when ``c`` is even and in copy B when ``c`` is odd. The result's ``hit`` field
is the packet count of that copy after this hit, so it is not the total. The
total of a counter is the sum of both copies, which ``CTR_RD`` returns.

``CTR_RD ctr=i clear=c`` reads both copies of pair ``i`` and returns the sum
in the completion. With ``clear = 1`` both copies are set to zero as they are
read. The read and clear of a copy take effect at one point in that copy's
stream of hits, so every hit is counted exactly once: either in the sum that
a ``CTR_RD`` returns or in the counter after it. Hits of keys in flight while
the ``CTR_RD`` executes may fall on either side, and the two copies may be
read at different points. Reads do not wait for the write interlock. A
``CTR_RD`` needs a free slot of each copy. The update share forces a pair of
adjacent slots while it waits, and the forced pair reaches the counters with
the keys (see `Update share`_). A ``CTR_RD`` with no earlier operation
outstanding offers its completion write within ``UPD_SHARE + LATENCY + 16``
cycles of the last beat of its descriptor fetch, even when keys arrive on
every cycle. With ``UPD_SHARE = 0`` it waits for gaps of both parities in the key stream.

An uncorrectable counter word met by a lookup restarts that copy from this
hit (packet count 1, byte count the packet length), returns ``hit = 1``, sets
the result's ``error`` bit without changing ``match``, ``rule_id`` or
``action``, and writes a ``COUNTER_ECC`` log entry. A ``CTR_RD`` that finds an
uncorrectable copy adds zero for that copy, writes it to zero and completes
with ``ecc_uncorrectable`` set and one ``READ_ECC`` log entry (stage 2),
counted once in ``ECC_UNCORR_CNT`` and ``ECC_UNCORR_T``, whether one copy or
both were uncorrectable. A corrected copy is written back corrected in both cases. A ``COUNTER_ECC`` lookup counts in
``ECC_UNCORR_CNT``. A ``TBL_RD`` of one copy is a read-modify-write with no
change: a corrected word is written back corrected and an uncorrectable one
is left as it is.

The memory clear after reset sets every pair of both copies to zero.

Table words
-----------

Every table word in SRAM carries SECDED check bits, added by the block when
it writes the word and checked on every read. The host sends and receives
data bits only. The code is described in "Error correction code". Bit 0 of every word
below is its least significant bit, and fields are listed from bit 0 up.

Node content (``NODE``, shared by both generations, ``27 + 3*FIELD_MAX_W``
bits):

==========================================  ================  ==============
Bits                                        Field             Meaning
==========================================  ================  ==============
``[1:0]``                                   cuts              1 to 3
``[4:2]``, ``[7:5]``, ``[10:8]``            field_id[0..2]    Field of cut c
``[12:11]`` ... ``[26:25]``                 child_type[0..7]  0 empty,
                                                              1 internal,
                                                              2 leaf,
                                                              3 reserved
``[27 + c*FIELD_MAX_W +: FIELD_MAX_W]``     endpoint[c]
==========================================  ================  ==============

Child base (``BASE``, one word per generation, 30 bits): ``[4:0]``
node_level, ``[16:5]`` node_index, ``[29:17]`` leaf_base.

Leaf (``LEAF``, shared, 32 bits): ``[15:0]`` bucket, ``[31:16]`` slot_mask
(bit ``s`` selects stage ``s``; bits at or above ``BUCKET_STAGES`` are
ignored).

Root register (``ROOT``, per generation, in flops with check bits like every
other word, 20 bits): ``[12:0]`` index, ``[17:13]`` level, ``[18]`` is_leaf,
``[19]`` valid. Reset value 0 (invalid).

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

Counter pair (``COUNTER``, two copies, 88 bits): ``[39:0]`` packets,
``[87:40]`` bytes.

Overflow entry (``OVF``, in flops): a slot word (shared) and one visibility
bit per generation (per-generation storage), each with its own check bits.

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
applied, then sets ``C`` to ``N`` between two key slots. A counter read
(``CTR_RD``, or ``TBL_RD`` of a counter copy) does not hold it back: while a
counter read waits for its free slots, a ``COMMIT`` and the writes behind it
go ahead, up to three operations past one counter read. A key stamped before
the switch finishes on the old generation, and a key stamped after it uses
the new one. Two ``COMMIT`` descriptors in a row are legal; the results'
``gen`` bit then does not show the first one. Keys accepted at the key port
in the three cycles before the switch may be stamped with either generation,
because stamping happens inside the block: a checker must accept for each key
any generation in force between its acceptance and its result, and must see
generations change only in key order.

A counter read that a ``COMMIT`` has passed still reads each copy in a free
slot of that copy, so its sum counts every hit that reached the copy before
that slot, including hits of keys stamped with the new generation. Counters
belong to no generation, and each hit is still counted exactly once, in the
returned sum or in the counter after the read. The completion of the
``COMMIT`` is written after the read's, so ``GEN`` and the ``gen`` bit of the
results can show the new generation before that completion arrives.

The host's cycle is: write generation ``N`` (new shared words only where no
generation can reach them), ``COMMIT``, then bring the old generation's
fields up to date once it has drained.

A slot whose bit in ``VIS[t][C][b]`` is clear, and an overflow entry whose
``OVF_VIS[C][e]`` is clear, take no part in the lookups of generation ``C``,
so the host may write them while ``C`` runs. An incremental insert therefore
writes the slot or entry first and then the visibility of ``N``, and a delete
clears the visibility of ``N``, commits, and frees the slot once the old
generation has drained.

Update share
~~~~~~~~~~~~

Table operations are applied in free cycles of the target SRAM: cycles
without a key, and cycles in which the key at that SRAM does not use it (a
no-op level, a masked bucket stage). The overflow bank, in flops, takes an
operation in any cycle. A counter copy is free in a slot without a key that
has that copy's parity (see `Counters`_). While a host operation waits (in
the engine, on the interlock or at a table), the block also lowers
``o_key_tready`` for one cycle in every ``UPD_SHARE`` cycles, or for two
adjacent cycles when the waiting operation is a counter read (``UPD_SHARE =
0`` never forces a slot). Scrub operations never force a slot, with one
exception: when a counter scrub waits for a free slot of one copy and the key
stream has a natural gap (an edge at which no key is accepted) of the other
parity, ``o_key_tready`` is held low at the next edge. After a ``COMMIT`` the next write waits for the
old generation to drain (about ``LATENCY`` cycles) and then for a free cycle,
so the longest gap between landed writes is about ``LATENCY + UPD_SHARE``.
A counter read ahead of the ``COMMIT`` does not add to it, because the drain
starts while the read waits. With keys in 119 of every 120 cycles and
``UPD_SHARE = 32`` (the reset value) at least one table write lands every 130
cycles in every shipped build, with or without counter reads in the ring.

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
Completions keep ring order even where operations overlap: the completion of
a write or ``COMMIT`` that went ahead of a counter read is written after the
read's. On an AXI error on the read's completion, those later completions are
kept with it and written again on ``RESUME``. Their operations have run once
and do not run again.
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
0x05     ``OVF_WR``    ``write_a``: slot word of entry ``index`` from data A.
                       ``write_b``: ``OVF_VIS[gen][index]`` from bit 0 of data B.
0x06     ``ACT_WR``    ``ACTION[index]`` from data A
0x07     ``COMMIT``    Switch generations
0x08     ``CTR_RD``    Sum of both copies of counter pair ``index``, cleared
                       when ``clear`` is set (see `Counters`_)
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
(index), 7 ``OVF`` (index) and 8 ``COUNTER`` (stage, index). Other
codes are refused with ``RANGE``. An ``OVF`` readback holds the slot word
in its low bits, ``OVF_VIS[0]`` at bit ``SLOT_W`` and ``OVF_VIS[1]`` at bit
``SLOT_W + 1``. A ``COUNTER`` readback reads copy A (stage 0) or copy B
(stage 1) of one pair without changing it. The readback block holds the corrected data
bits of the table word (as wide as that table's data, for example
``BUCKET_STAGES`` bits for ``VIS``) in its low bits and zeros above; the
completion follows it and carries the ECC flags of the read. The data of an
uncorrectable word is undefined. A readback of an
uncorrectable word is not an error of the descriptor: it completes with OK and
``ecc_uncorrectable`` set, counts in ``ECC_UNCORR_CNT`` and writes an error-log
entry with code ``READ_ECC``. A readback with a corrected bit counts in
``ECC_CORR_CNT`` and writes a ``READ_CORR`` entry.

The checks run in this order: ``OPCODE``, ``RANGE``, ``LIVE_GEN``. Address checks (status ``RANGE``): tree at or above ``NUM_TREES``; a node
level at or above ``NODE_STAGES`` or an index at or above its depth; a leaf
index at or above 8,192; a bucket stage at or above ``BUCKET_STAGES`` (where the stage addresses a
word: ``RULE_WR`` with ``write_a`` and ``TBL_RD`` of ``SLOT``); a
bucket at or above ``BUCKETS``; an action or counter index at or above 8,192;
an overflow entry at or above ``OVF_ENTRIES`` (so every ``OVF_WR`` and
overflow readback is refused when ``OVF_ENTRIES`` is 0); a counter readback
stage above 1; ``OVF_WR`` with neither ``write_a`` nor ``write_b``; a readback
address that is not 16-byte aligned.

Completion
~~~~~~~~~~

=============  ==================  ========================================
Bits           Field               Meaning
=============  ==================  ========================================
``[15:0]``     desc_index          Ring index of the descriptor
``[23:16]``    opcode              Its opcode
``[31:24]``    status              See below
``[32]``       ecc_corrected       ``TBL_RD`` or ``CTR_RD`` (either copy):
                                   a bit was corrected and the word is not
                                   uncorrectable
``[33]``       ecc_uncorrectable   ``TBL_RD`` or ``CTR_RD`` (either copy):
                                   the word is uncorrectable
``[39:34]``    reserved            Zero
``[79:40]``    packets             ``CTR_RD`` sum of packets, else zero
``[127:80]``   bytes               ``CTR_RD`` sum of bytes, else zero
=============  ==================  ========================================

======  =============  ==================================================
Status  Name           Meaning
======  =============  ==================================================
0x00    ``OK``         Executed
0x01    ``OPCODE``     Unknown opcode, not executed
0x02    ``RANGE``      Address or field out of range, not executed
0x03    ``LIVE_GEN``   Per-generation write tagged with ``C``, not executed
0x04    ``RESERVED``   Not used (was an operation of a unit not built)
======  =============  ==================================================

Errors and halts
~~~~~~~~~~~~~~~~

A descriptor with status ``OPCODE``, ``RANGE`` or ``LIVE_GEN`` is not
executed. Its completion is written with that status, the error log records
it, ``INT_STATUS.HALT`` is raised and the ring halts.

On every halt the engine discards the descriptors it has fetched but not
executed. ``STATUS.HALT_CODE`` keeps the first cause until the ``RESUME``
that restarts the ring clears it; a later error during the halt is still
logged. This includes an AXI error on a descriptor fetch that the halt
discarded, while the ring is halted, within the rule that only the first
AXI error of a halt is logged. An error on a discarded fetch that arrives
after the ``RESUME``, or on a fetch discarded by clearing ``RING_EN``
without a halt, is not logged, because the descriptor is fetched again. ``CMD_CONS`` then holds the index of the first descriptor not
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

========  ===================  ====  ======================  ==========================================
Offset    Name                 Type  Reset                   Fields
========  ===================  ====  ======================  ==========================================
0x000     ``ID``               RO    0x434C4131              Block id
0x004     ``BUILD0``           RO    build                   ``[3:0]`` NUM_TREES, ``[12:8]`` NODE_STAGES,
                                                             ``[20:16]`` BUCKET_STAGES, ``[25:24]``
                                                             profile (0 min, 1 ipv4, 2 ipv6)
0x008     ``BUILD1``           RO    build                   ``[9:0]`` OVF_ENTRIES, ``[23:16]`` LATENCY
0x00C     ``BUILD2``           RO    build                   ``[15:0]`` BUCKETS, ``[31:16]``
                                                             RESULT_FIFO_DEPTH
0x010     ``CTRL``             RW    0                       ``[0]`` RING_EN, ``[1]`` RESUME (write 1,
                                                             reads 0)
0x014     ``STATUS``           RO    0                       ``[0]`` CLEAR_DONE, ``[1]`` HALTED,
                                                             ``[2]`` BUSY, ``[15:8]`` HALT_CODE
0x018     ``INT_STATUS``       W1C   0                       ``[0]`` HALT, ``[1]`` CPL, ``[2]`` ECC_CORR,
                                                             ``[3]`` ECC_UNCORR, ``[4]`` LOG_OVF,
                                                             ``[5]`` CLEAR_DONE, ``[6]`` LOG
0x01C     ``INT_ENABLE``       RW    0                       Same bits; ``o_irq`` is the OR of
                                                             ``INT_STATUS & INT_ENABLE``
0x020     ``CMD_BASE_LO``      RW    0                       ``[31:7]``; ``[6:0]`` read as zero
0x024     ``CMD_BASE_HI``      RW    0
0x028     ``CMD_SIZE``         RW    0                       ``[15:0]`` entries, 2 or more
0x02C     ``CMD_PROD``         RW    0                       ``[15:0]`` doorbell
0x030     ``CMD_CONS``         RW    0                       ``[15:0]``, see `Errors and halts`_
0x034     ``CPL_BASE_LO``      RW    0                       ``[31:4]``; ``[3:0]`` read as zero
0x038     ``CPL_BASE_HI``      RW    0
0x03C     ``CPL_SIZE``         RW    0                       ``[15:0]`` entries, 2 or more
0x040     ``CPL_PROD``         RW    0                       ``[15:0]``; writable while RING_EN is
                                                             clear
0x044     ``CPL_CONS``         RW    0                       ``[15:0]``
0x048     ``UPD_SHARE``        RW    32                      ``[15:0]``
0x04C     ``DEFAULT_ACTION``   RW    0                       ``[12:0]`` action index of a miss
0x050     ``FAIL_ACTION_LO``   RW    0                       Fail-closed action record ``[31:0]``
0x054     ``FAIL_ACTION_HI``   RW    0                       Fail-closed action record ``[63:32]``
0x058     ``FAIL_COUNTER``     RW    0                       ``[12:0]`` counter index of errors
0x05C     ``ECC_INJECT``       RW    0                       ``[1:0]`` 1 single, 2 double; see below
0x060     ``GEN``              RO    0                       ``[0]`` C
0x064     ``LIVE0``            RO    0                       ``[15:0]`` LIVE[0]
0x068     ``LIVE1``            RO    0                       ``[15:0]`` LIVE[1]
0x06C     ``ERR_LOG_STATUS``   RO    0                       ``[4:0]`` entries held, ``[31]``
                                                             OVERFLOW (write 1 to clear)
0x070     ``ERR_LOG_LO``       RO    0                       Oldest entry ``[31:0]``
0x074     ``ERR_LOG_HI``       RO    0                       Oldest entry ``[63:32]``; the read
                                                             removes the entry
0x078     ``ECC_CORR_CNT``     RC    0                       Lookups and reads with a corrected bit
0x07C     ``ECC_UNCORR_CNT``   RC    0                       Lookups and reads with an uncorrectable
                                                             or malformed word
0x080     ``LOOKUP_CNT_LO``    RC    0                       64-bit count of results; a read of
0x084     ``LOOKUP_CNT_HI``    RC    0                       ``_LO`` latches ``_HI``
0x088     ``HIT_CNT_LO``       RC    0                       Results with match set
0x08C     ``HIT_CNT_HI``       RC    0
0x090     ``MISS_CNT_LO``      RC    0                       Results with match clear
0x094     ``MISS_CNT_HI``      RC    0
0x0A0     ``SAVED_CPL0..3``    RO    0                       Oldest kept completion, bits
 ..0x0AC                                                     ``[32*i +: 32]``
0x0B0     ``SCRUB_CTRL``       RW    0                       ``[0]`` ENABLE, ``[31:16]`` INTERVAL
0x0B4     ``SCRUB_PASS``       RC    0                       Completed scrub passes
0x0B8     ``SCRUB_POS``        RO    0                       Next word to scrub: ``[15:0]`` index,
                                                             ``[20:16]`` stage, ``[21]`` gen,
                                                             ``[27:24]`` tree, ``[31:28]`` table
0x100     ``ECC_CORR_T[k]``    RC    0                       At ``0x100 + 8*k`` for table code ``k``
 ..0x140                                                     (0 to 8): words of table ``k`` reported
                                                             corrected
0x104     ``ECC_UNCORR_T[k]``  RC    0                       At ``0x104 + 8*k``: words of table ``k``
 ..0x144                                                     reported uncorrectable
0x400     ``PROFILE[p][f]``    RW    identity                At ``0x400 + 0x20*p + 4*f``:
 ..0x4FC                                                     ``[8:0]`` OFFSET, ``[23:16]`` WIDTH
========  ===================  ====  ======================  ==========================================

``RC`` registers are read-only counters that a write of any value clears; a
write to either half of a 64-bit count clears all of it, and an event in the
cycle of the clear still counts. The exact cycles of the lookup, hit and miss
counts are given in `Event counts`_. ``BUSY`` is set while
work is held anywhere in the engine or the ring runs with ``CMD_CONS`` not
equal to ``CMD_PROD``. After a halt, ``BUSY`` stays set only while
completion or readback writes wait for their responses, descriptor fetches
already issued are still returning, or a ``COMMIT`` already handed to the
tables has not completed, so a ``STATUS`` read that shows ``HALTED`` with
none of these outstanding shows ``BUSY`` clear. Kept completions alone do
not hold ``BUSY``.
``SAVED_CPL`` reads zero while no completion is kept.
``INT_STATUS.LOG`` is set whenever an entry enters the error log.
``ECC_CORR`` (``ECC_UNCORR``) is raised by every lookup or read counted in
``ECC_CORR_CNT`` (``ECC_UNCORR_CNT``) and by every scrub report of a
corrected (uncorrectable) word.
``ECC_CORR_T`` and ``ECC_UNCORR_T`` count every report of a word, whether a
lookup, a readback or a scrub made it; a lookup reports at most one word (see
`Malformed tables`_). A malformed tree is not an ECC error and counts in
neither.

``ECC_INJECT`` is a test aid: the next ``NODE_WR``, ``LEAF_WR``,
``RULE_WR``, ``ROOT_WR``, ``OVF_WR``, ``ACT_WR`` or ``CTR_RD`` that the
engine executes stores every word it writes with stored bit 0 flipped (1) or
stored bits 0 and 1 flipped (2), after the check bits are computed, and the
register returns to 0. Stored bits count the data bits first and then the
check bits, so a one-bit word (an overflow visibility bit) has its data bit
and its first check bit flipped by a double injection. A ``CTR_RD`` writes
both copies of its pair this way. A write of 3 is stored as 0. ``TBL_RD``,
``NOP`` and ``COMMIT`` leave the register armed.

Event counts
~~~~~~~~~~~~

``LOOKUP_CNT`` counts every result, ``HIT_CNT`` the results with ``match``
set and ``MISS_CNT`` those with ``match`` clear, error results included.
Each is 64 bits wide, carries from ``_LO`` into ``_HI`` and wraps to zero
after 2^64 - 1. A result is counted as it is formed, ahead of the result
FIFO: the result of a key accepted at edge ``c`` is counted at edge
``c + LATENCY - 1``, whether or not the consumer is ready. With the FIFO
empty this is the edge before the one at which the result can first be taken
at the result port. While the consumer holds results back, the counts run
ahead of the port by the FIFO's content.

A register access acts on a count at the edge after its handshake. A write
is taken at an edge at which ``o_csr_awready`` and ``o_csr_wready`` are high
(they are always high together). A write to the ``_LO`` or ``_HI`` half of a
count, with any data and any strobes, taken at edge ``w`` clears the whole
count at edge ``w + 1``, which is also the edge that raises
``o_csr_bvalid``:

* every result counted at edge ``w`` or earlier is cleared;
* a result counted at edge ``w + 1`` is kept (the count is 1 after that edge);
* the latched high half (below) is set to zero.

A read of ``_LO`` taken at edge ``r`` (``o_csr_arready`` high) returns the
low half of the count as it stands after edge ``r``, which includes every
result counted at edge ``r`` or earlier. At edge ``r + 1`` it latches the
high half of that same value, and every later read of ``_HI`` returns the
latched half until the next ``_LO`` read or clear. When a ``_LO`` read and a
clear of the same count are taken at the same edge, the read returns the
value before the clear and its latch wins, so the two halves read belong
together.

For example, with ``LATENCY = 64`` a key accepted at edge 100 is counted at
edge 163. A clear written at edge 162 keeps it (the count reads 1 if no
other result came), a clear written at edge 163 removes it, and a ``_LO`` read
taken at edge 163 includes it.

Error log
~~~~~~~~~

The error log is a 16-entry FIFO of 64-bit entries. When it is full a new
entry is dropped and ``OVERFLOW`` is set, with ``INT_STATUS.LOG_OVF``.

=============  ==========  ================================================
Bits           Field       Meaning
=============  ==========  ================================================
``[7:0]``      code        See below
``[11:8]``     tree        Tree of the word or descriptor (``NUM_TREES`` for
                           the overflow bank)
``[15:12]``    table       Table code
``[20:16]``    stage       Level, bucket stage or counter copy
``[21]``       gen         Generation of a per-generation word
``[23:22]``    reserved
``[39:24]``    index       Word index
``[55:40]``    desc_index  Descriptor index (descriptor, AXI and readback
                           entries)
``[63:56]``    syndrome    Syndrome of the word's lowest failing segment
=============  ==========  ================================================

=====  =================  ===================================================
Code   Name               Source and meaning
=====  =================  ===================================================
0x01   ``DESC_OPCODE``    Engine: descriptor refused
0x02   ``DESC_RANGE``     Engine: descriptor refused
0x03   ``DESC_LIVE_GEN``  Engine: descriptor refused
0x06   ``FETCH_AXI``      Engine: AXI error on a descriptor fetch
0x07   ``CPL_AXI``        Engine: AXI error on a completion write
0x08   ``RDBK_AXI``       Engine: AXI error on a readback write
0x10   ``LOOKUP_ECC``     Lookup: uncorrectable search word
0x11   ``LOOKUP_BAD``     Lookup: malformed tree
0x12   ``ACTION_ECC``     Lookup: uncorrectable action record
0x13   ``LOOKUP_CORR``    Lookup: corrected word
0x14   ``COUNTER_ECC``    Lookup: uncorrectable counter word
0x20   ``READ_ECC``       Readback or ``CTR_RD``: uncorrectable word
0x21   ``READ_CORR``      Readback or ``CTR_RD``: corrected word
0x30   ``SCRUB_CORR``     Scrubber: word corrected and written back
0x31   ``SCRUB_ECC``      Scrubber: uncorrectable word, left as it is
=====  =================  ===================================================

A descriptor entry carries the descriptor's tree, stage and index, its gen
for a per-generation table, and the table it addresses (``NODE`` or ``SLOT``
when ``write_a`` is set). AXI error entries carry only the code and ``desc_index``, and only the first AXI error of a
halt is logged. Every ECC entry carries the location of its word: tree,
table, stage (the level, the bucket stage, or the counter copy with 2 for a
``CTR_RD``), ``gen`` for the per-generation tables (``BASE``, ``ROOT``,
``VIS``, and an overflow entry met by a lookup, whose key's generation it
gives), index and syndrome. A scrub of an overflow entry checks the slot word
and both visibility bits as one word and reports generation 0. A readback of
an overflow entry is reported as a scrub of it is, with stage and
generation 0. Readback entries also carry ``desc_index``. Action and counter entries carry
tree 0, and overflow entries tree ``NUM_TREES``. A lookup
adds at most one entry, chosen in this order: search error, action error,
counter error, corrected word. Entries of corrected words (``LOOKUP_CORR``,
``READ_CORR``, ``SCRUB_CORR``) are added only while the log holds fewer than
8 entries, so that a hot word with a single-bit error cannot fill the log
ahead of uncorrectable errors.

Entries come from three sources: the command engine, the lookups and the
scrubber. At most one entry enters the log per cycle, in this order: the
engine's entry, a waiting lookup entry, a new lookup entry, a waiting scrub
entry, a new scrub entry. A lookup or scrub entry that is not taken in its
cycle waits in a holding register of its own source, which holds one entry.
An entry is dropped, and sets ``OVERFLOW`` and ``INT_STATUS.LOG_OVF``, when:

* its source's holding register is taken and does not empty in that cycle;
* it is a corrected entry whose turn comes while the log holds 8 or more
  entries (it still uses that cycle's turn);
* its turn comes while the log holds 16 entries.

For example, if the engine, a lookup and the scrubber each report in one
cycle, the engine's entry enters in that cycle, the lookup entry in the
next and the scrub entry in the one after, unless newer lookup entries keep
coming. A second lookup entry in the next cycle takes the holding register as
the first one leaves it.


``STATUS.HALT_CODE`` holds the log code of the halt's cause.

Scrubbing
---------

The scrubber reads every table word in the background, corrects single-bit
errors in place and reports what it finds. It runs while
``SCRUB_CTRL.ENABLE`` is set and the memory clear has ended. Clearing
``ENABLE`` stops it after the scrub it has already offered; setting it again
continues from the word shown in ``SCRUB_POS``. A reset starts the next pass
from the first word.

Each table unit has its own walk through its words, and the walks run side
by side with at most one scrub in flight per unit. The scrubber offers at
most one scrub per cycle, taking the units in turn, and two offers are at
least ``SCRUB_CTRL.INTERVAL`` cycles apart (0 and 1 both allow one per
cycle). A unit's finished scrub is also handed back in turn, within
``NUM_UNITS`` cycles of its return, so every walk moves at the rate of its
own memory's free cycles whatever the other units do. A pass covers, in this order within each unit:

=================  ========================================================
Unit               Words
=================  ========================================================
Tree ``t``         ``NODE`` level 0 to ``NODE_STAGES - 1``, index 0 up;
                   ``BASE`` of generation 0 in the same order, then of
                   generation 1; ``LEAF`` 0 to 8,191; ``ROOT[t][0]``,
                   ``ROOT[t][1]``
Bucket unit ``t``  ``SLOT`` stage 0 to ``BUCKET_STAGES - 1``, bucket 0 up;
                   ``VIS`` of generation 0, then of generation 1
Actions            ``ACTION`` 0 to 8,191
Counters           Copy A, pairs 0 to 8,191, then copy B
Overflow bank      Entries 0 to ``OVF_ENTRIES - 1`` (slot word and both
                   visibility bits)
=================  ========================================================

The pass ends when every unit has finished its walk. ``SCRUB_PASS`` then
counts one, and every unit starts again at its first word, so a unit with
few words waits for the longest one.

A scrub reads its word in a free cycle of that word's memory, exactly like a
host read, and if it corrected a bit it writes the corrected word back in
the next free cycle. The unit holds the scrub in its access register from
the read to the write-back, so no host write to that unit lands in between.
An uncorrectable word is never written back. A scrub never forces a key
slot, with one exception for the counters: while a counter scrub waits for a
free slot of copy ``p`` and a key edge of the other parity passes with no
key accepted, ``o_key_tready`` is held low at the next edge, which has
parity ``p``.

Host operations go first. A scrub is sent to a unit only when no host
operation is ready to go there, and a host operation for a unit that holds a
scrub not yet read cancels that scrub. The scrubber offers a cancelled word
again later, so a pass still covers it. Scrubs do not wait for the write
interlock, because they never change a word's data.

A scrub that finds a corrected word writes a ``SCRUB_CORR`` log entry, one
that finds an uncorrectable word a ``SCRUB_ECC`` entry (the uncorrectable
one when a word has both), with the tree, table, stage, generation, index
and syndrome of the word. Both count in the per-table counts
``ECC_CORR_T`` and ``ECC_UNCORR_T`` and raise ``INT_STATUS.ECC_CORR`` or
``ECC_UNCORR``; they do not count in ``ECC_CORR_CNT`` or
``ECC_UNCORR_CNT``. The tree field is the tree for tree and bucket words,
``NUM_TREES`` for the overflow bank (as in lookup entries) and zero for
actions and counters. The bank scrubs an entry (slot word and both
visibility bits) as one word, so its entries carry generation 0 and the
syndrome of the lowest failing segment of the entry.

``SCRUB_POS`` shows the word offered to the tables, or when none waits the
word that the scrubber will offer next.

In the default build the longest walk is a tree's, 20,458 words (4,088
node words, 8,176 base words, 8,192 leaves and 2 roots), and 168,104 words
are scrubbed in all. With no keys a pass is bounded by the round trip of a
scrub at a tree unit, about 9 cycles, and takes about 190,000 cycles
(0.32 ms at 600 MHz). With keys in 119 of every 120 cycles each memory has
one free cycle in 120, so a pass takes about 20,458 x 120 = 2,455,000
cycles (4.1 ms). No-op levels and masked bucket stages shorten both.

Reset and memory clear
----------------------

While ``i_rst_n`` is low, every register takes its reset value, ``C`` is 0,
every root is invalid, and no port accepts a transfer: ``o_key_tready``,
``o_csr_awready``, ``o_csr_wready``, ``o_csr_arready``, ``o_res_tvalid``,
``o_axi_awvalid``, ``o_axi_wvalid`` and ``o_axi_arvalid`` are low.
``i_rst_n`` is the reset of the host memory port and of the CSR port: their
far sides must be reset with it, so that no response to a request made
before the reset arrives after it.

The CSR port answers from the first cycle after reset: it can take a request
from edge 0 on (edge 0 as defined in `Counters`_). Every table unit clears
its SRAMs (and the overflow bank its entries) to zero data with good check
bits, all in parallel. This takes one cycle per word of the build's deepest
memory plus a few: 8,192 cycles plus a few on the default build, and 24,576
plus a few on the ``min`` corner build, whose bucket memories have 24,576
words. ``STATUS.CLEAR_DONE`` and ``INT_STATUS.CLEAR_DONE``
are set when it ends. Until then the key port is not ready and the engine
fetches nothing. A reset in mid-traffic drops every key in flight and every
result not yet delivered, every descriptor not yet completed, and every table
content.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 44 48

   * - Requests that meet
     - Outcome
   * - Host write and lookup on one word
     - The write lands in a cycle where the SRAM has no
       lookup, and only while the other generation has
       no key in flight. A lookup of the current
       generation may see the old or the new word of a
       shared table; the host keeps such words out of
       the current generation's reach.
   * - Write and ``COMMIT``
     - In ring order. ``COMMIT`` waits for every earlier
       write to land, and later writes wait for the
       ``COMMIT`` and then for the interlock.
   * - Two operations to one table unit
     - Applied in ring order.
   * - Operations to different units
     - Applied in ring order, except that writes and
       ``COMMIT`` may pass a counter read (next row).
       A table read waits until every earlier
       operation has completed.
   * - ``CTR_RD`` and a later ``COMMIT`` or write
     - Up to three later writes and ``COMMIT``\ s may
       take effect before the counter read. Their
       completions follow the read's, in ring order,
       each exactly once. The read's sum may include
       hits of keys of the new generation.
   * - Profile write and keys
     - See `Key profiles`_.
   * - ``DEFAULT_ACTION``, ``FAIL_ACTION`` or
       ``FAIL_COUNTER`` write and results
     - A write taken at edge ``w`` applies to keys
       accepted from edge ``w + 2`` on and to no result
       counted at edge ``w`` or earlier; results in
       between may show either value.
   * - Doorbell and fetch
     - The new producer index is used from the next
       fetch decision.
   * - Completion ring full and executed descriptor
     - The engine waits before executing.
   * - ``CMD_CONS`` write while running
     - Ignored.
   * - Host write and scrub of one word
     - The host write lands either before the scrub
       reads the word (the scrub then checks and keeps
       the host's word) or after the scrub's write-back
       (the host's word replaces it). The host's data
       always survives.
   * - Host operation and a waiting scrub
       at one unit
     - A scrub that has not read its word yet is
       dropped and issued again later; one that has
       read finishes first (one more free cycle).
   * - Overflow write and lookups
     - The write lands in any cycle. Every lookup sees
       each entry whole, either before or after the
       write; the host keeps changed shared words out
       of the current generation's reach.
   * - Two hits on one counter
     - Both count, in the copy of each key's parity,
       whatever their distance.
   * - ``CTR_RD`` and hits on the same pair
     - Each hit is counted once, in the returned sum
       or in the counter after the read; keys in flight
       during the read may fall on either side.
   * - Error log full and new entry
     - The entry is dropped and ``OVERFLOW`` set.
   * - Clear of a lookup, hit or miss count and a
       result counted near it
     - The result is kept when it is counted at the
       edge after the write's handshake, see
       `Event counts`_.
   * - ``_LO`` read and clear of one count at one
       edge
     - The read returns the value before the clear and
       latches its high half.
