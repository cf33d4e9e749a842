Coloane-ACL architecture
========================

Coloane-ACL classifies one key per clock against up to 32K rules and returns,
at a fixed latency, the best matching rule, its action record and its hit
count. The rules
live in single-port SRAMs along a pipeline of decision trees and merged rule
buckets built by recursive endpoint cutting ("Fast Packet Classification
using Recursive Endpoint-Cutting and Bucket Compression on FPGA", sections 3
and 4), with the no-op levels and parallel pipelines of "Set Pruning Segment
Trees for Packet Classification" (sections III and V). Host software changes
the tables through a command ring while traffic runs, and two generations of
the per-generation fields let a change be written in the background and
switched on by one ``COMMIT``.

This page explains the design to a new colleague. The port-level behaviour is
in the page "Coloane-ACL interface specification", the SECDED code in "Error
correction code", and the review findings in "Design review".

Block diagram
-------------

::

   parser AXI4-Stream                                          result stream
     |                                                              ^
   cla_key --> cla_gen --+--> cla_tree[0] ---> cla_bkt[0] ---+--> cla_res
                         |    ...               ...          |   (actions,
                         +--> cla_tree[N-1] -> cla_bkt[N-1] -+    FIFO)
                         +--> cla_ovf (bank, delay) ---------+     | ^
     key pipe (one delay line, tapped by every level and stage)   cla_ctr
   host AXI4 <--> cla_upd --ops--> cla_gen --access bus--> every table unit
                  cla_ecc (scrubber) --scrub ops--^
   host AXI4-Lite <--> cla_csr (profiles, counts, error log, interrupts)

There is one clock and one synchronous reset. Nothing in the lookup path
stalls: a key enters only when ``cla_gen`` holds a credit for its result, so
the result FIFO cannot overflow, and every accepted key leaves after the same
number of cycles when the FIFO is empty.

Lookup pipeline
---------------

Counting from the cycle a key is accepted at the port:

.. list-table::
   :header-rows: 1
   :widths: 53 11 17

   * - Step
     - Default
       build
     - 20 levels,
       16 stages
   * - Input register, profile, field extract (``cla_key``)
     - 3
     - 3
   * - Generation stamp (``cla_gen``)
     - 1
     - 1
   * - Root select (``cla_tree``)
     - 1
     - 1
   * - Node levels, three cycles each
     - 36
     - 60
   * - Leaf read and correction
     - 2
     - 2
   * - Bucket stages, one cycle apart, four cycles each
     - 11
     - 19
   * - Resolve across trees and the bank (``cla_res``)
     - 2
     - 2
   * - Action read and correction
     - 2
     - 2
   * - Counter read, correction and add (``cla_ctr``)
     - 4
     - 4
   * - Result FIFO and output register
     - 2
     - 2
   * - Total (``LATENCY = 3 * NODE_STAGES + BUCKET_STAGES
       + 20``), against the limits of 80 and 125
     - 64
     - 96

The plan counted 63 cycles for the default build. The root select has its
own cycle here so that level 0 reads its SRAM straight from a register, and
the counter takes four cycles instead of three so that the 48-bit add is
split over two.

Timing rules
~~~~~~~~~~~~

At the slow corner a cycle holds about one 32-bit add, so no cycle holds
SECDED correction and a wide compare in series. Table words are protected in
segments of at most 64 data bits, each with its own check bits, so the
syndrome is a shallow XOR tree that sits right after the SRAM output in the
read cycle. The next cycle corrects and compares in chunks of at most 32 bits
against every field of the layout in parallel, and keeps the field that each
cut uses. Everything the child select needs is prepared for all eight child
numbers, so the cut bits in the third cycle only select. Wide compares and
counts are written as trees, because synthesis builds a plain ``>`` or ``+``
of many bits as a ripple chain.

Tree level
~~~~~~~~~~

Cycle 1 reads the level's content SRAM and the child-base SRAM of the key's
generation and starts the syndromes. Cycle 2 corrects both words, compares in
chunks and keeps each cut's field, and for every child number counts the
children of its type ahead of it. The same cycle compares the base index
against the depth of the child level less each possible count, so the range
checks of the malformed-table list need no add first. Cycle 3 combines the
chunks into up to three cut bits, and the child number picks a walk that is
already finished: its kind, its index and whether the next level reads it. A
lookup carries the level and index of its next internal node, or the index of
its leaf, and a flag decoded one level ahead that says whether it reads at the
level it enters, so a level's SRAM select comes straight from a register. A level whose number differs passes
the lookup through untouched, and so does every level once the lookup holds a
leaf, a miss or an error. Its SRAMs are then free for host operations in that
cycle. After the last level the tree reads its leaf SRAM.

Internal nodes and leaves are stored apart, as in the endpoint-cutting paper
(section 4.2). A node's internal children sit contiguously at its internal
base and its leaf children at its leaf base, in child-number order, so a
child's address is the base plus the number of same-type children before it.
Internal children may sit any number of levels down, which lets the table
builder spread nodes over the levels (the memory-balancing use of no-op
stages in the segment-tree paper, section III). The per-level depths come from
a constant table in the package: 4, 32 and 128 words for levels 0 to 2, and
the rest of the 4,096 words spread evenly.

Bucket stage
~~~~~~~~~~~~

Stage ``j`` reads slot ``j`` of the leaf's merged bucket one cycle after stage
``j - 1``, so the running best passes from stage to stage by register. The
stage takes four cycles: read and syndrome, correction and chunk compares,
field match, and merge with the incoming best. Visibility is kept apart from
the slots in two SRAMs per tree, one per generation, read with stage 0.

Overflow bank
~~~~~~~~~~~~~

``cla_ovf`` holds up to 512 rules in flops, each a slot word with a
visibility bit per generation. It takes the stamped key straight from
``cla_gen`` and compares every entry in one registered cycle, then folds
the entries pairwise, one level of a 33-bit compare and a 2:1 select per
cycle, and a delay line brings its best to ``cla_res`` in the same cycle as
the trees' bests. Each entry keeps a corrected copy of its slot word, with
the ECC flags and the reported syndrome, that a write loads from the
corrected write bus and that otherwise follows the correction of the stored
word. The compare cycle starts from that copy, so a single-bit error is
corrected one cycle ahead of the compare. A flop upset is seen from the next
cycle on, and a key that meets the entry in the cycle of the upset still
compares the word from before it. The memory clear writes one entry per
cycle, so no storage flop needs a reset.

Resolve and result
~~~~~~~~~~~~~~~~~~

``cla_res`` takes the lowest ``{priority, rule id}`` over the trees and the
bank in two cycles (the bank counts as one more tree after the last), reads
the action record, turns an error into the fail-closed result, and sends the
counter index (the rule's action index, the default action's, or
``FAIL_COUNTER`` on an error) to ``cla_ctr``. The hit count comes back four
cycles later and the result enters the FIFO. The FIFO depth is the next
power of two at or above the latency plus the credit loop plus one (128 for
the default build), and an assertion checks that relation for every build.
The action SRAM and its access register sit in ``cla_res_action``.

Counters
~~~~~~~~

``cla_ctr`` keeps each counter pair in two single-port copies. Slots
alternate between the copies by cycle, key or no key, and the copy of a key
is the parity of the cycle in which it was accepted. A copy reads in its own
slots and writes the updated pair three cycles later, in a slot of the other
copy, so each copy does one read-modify-write every two cycles. The only
read that can miss a write is the one two cycles after a read of the same
pair in the same copy, so one forwarding path (from the write stage to the
add stage) covers every distance. The add is split: the low halves are added
next to the high halves plus one, and the carry picks in the next cycle, so
correction and a 48-bit add never sit in one cycle. Host reads, readbacks
and scrubs ride the same pipe in slots without a lookup. A Murphi model of the
pipeline checks it cycle by cycle (see the page "Counter pipeline model").

Scrubber
~~~~~~~~

``cla_ecc`` walks every table word, one walk per table unit, with at most one
scrub in flight per unit, and issues scrub operations through ``cla_gen``
behind host operations. A table unit reads the word in a free cycle like a
readback and writes back a corrected word in its next free cycle while its
access register stays busy, so a host write to the same word lands either
before the scrub read or after the write-back. A host operation cancels a
scrub that has not read yet. When a counter scrub waits for a slot of one
copy and a natural gap of the other parity goes by, ``cla_gen`` holds the key
port for the next cycle; that is the only slot a scrub takes from keys.
Finished scrubs go back to the scrubber one per cycle, round robin over the
units, because on large builds the idle units alone fill every cycle.

Registers and error log
~~~~~~~~~~~~~~~~~~~~~~~

``cla_csr`` holds the AXI4-Lite slave, the registers and the interrupts. The
event counts sit in ``cla_csr_events``: the 64-bit lookup, hit and miss
counts with their latched high halves, and the saturating ECC, scrub-pass
and per-table counts, each an instance of ``cla_csr_count``. ``cla_csr``
decodes every access to a count into a one-hot word of that module, which
clears the count of a written word and returns the value of a read one, and
it takes the ECC interrupt sources from there. The width of one count
register is a parameter of ``cla_csr_events`` (32 in the design), so the
register unit testbench can run the counts at 8 bits through their carries,
wraps and saturation.

The error log sits in ``cla_csr_log``, which picks one of the engine's, the
lookups' and the scrubber's entries per cycle, keeps a lookup or scrub entry
that lost its turn in a holding register of its source, and stores entries
in a 16-entry ``cla_fifo``. ``cla_csr`` decodes the register accesses to the
log and reads its oldest entry, count and ``OVERFLOW`` bit in the read mux.
The log's assertions check that every entry either enters the FIFO, waits
or is dropped with ``OVERFLOW`` set, and never enters twice.

Generations and table access
----------------------------

Each generation ``g`` has storage of its own: the root registers of ``g``,
child-base SRAM ``g`` of every level and visibility SRAM ``g`` of every tree.
The SRAMs have no write mask, so a write of one generation physically cannot
touch the other's fields. Node content, leaves, slots and action records are
shared, and host software writes new shared content only where no generation
with keys in flight can reach it.

``cla_gen`` stamps every key with the current generation ``C`` and counts
``LIVE[g]`` until the result of each ``g`` key leaves the output port, so
results held by backpressure still count. Every table write waits until the
other generation ``N`` has no key in flight. ``COMMIT`` waits until every
earlier table operation has been applied and then flips ``C`` between two
key slots. A counter read does not hold it back (see below). The generation protocol was model-checked before the RTL was written
(see the page "Generation protocol model").

Every table unit (each tree, each bucket unit, the action table, the
counters and the overflow bank) has one access register. ``cla_gen`` issues
table operations one at a time, in ring order, to the unit that owns the
table, and the unit applies it in the first cycle in which the SRAMs it
touches have no lookup, then reports done with read data. Free cycles come
from gaps in the key stream and from no-op levels and masked stages. While a
host operation waits, ``cla_gen`` also takes one key slot in every
``UPD_SHARE`` by holding the key port's ready low.

A counter read is the slow case, because its free slots reach ``cla_ctr``
about ``ctr_lookup_delay`` cycles after the key port. ``cla_gen`` therefore
sends a counter read on a side path and goes on with the ring: the
``COMMIT`` behind it flips ``C``, and the old generation drains while the
read travels. Writes and ``COMMIT``\ s may pass the read, three at most.
Their completions carry no data, so ``cla_gen`` only counts them and sends
them to the engine after the read's own completion, which keeps completions
in ring order without a reorder buffer. A read (table or counter) never
passes and is never passed while it is out, and the next counter read waits
until the passed completions have left. With a ``CTR_RD`` among every nine
writes and keys in 119 of 120 cycles, the longest gap between landed writes
went from 139 to 86 cycles on the default build at ``UPD_SHARE = 32``.

The command engine checks each descriptor before it hands it over, including
the generation tag against the generation that will be current when the
operation runs (the current one, flipped once for every ``COMMIT`` handed
over and not yet done).

Departures from the plan
------------------------

* The engine keeps up to four executed completions until their write
  responses arrive, and a halt discards every prefetched descriptor. The
  plan's "resume after that descriptor" ran a ``COMMIT`` twice when a later
  descriptor had already executed, and restarting "at the next descriptor"
  skipped a failed write ("Design review", rows 13 and 14).
* Overflow entries carry SECDED check bits (row 15), and a counter scrub
  waiting for the other parity holds the key port for one cycle after a
  natural gap (row 16).
* Root registers carry SECDED check bits like every other table word, so the
  scrubber and the ECC inject register reach them.
* The counter copy of a key is fixed by the parity of its acceptance cycle,
  which the specification states, so the testbench can predict every hit
  count.
* ``cla_gen`` keeps one table operation outstanding at a time instead of one
  per unit (scrubs may be outstanding at several units at once), plus one
  counter read on a side path. Ring order across units then holds without a
  reorder buffer for completions, and a ``COMMIT`` only has to wait for that
  one table operation. The write-rate target is met this way
  (see the page "Command-engine tests").
* Root select has a cycle of its own (see the pipeline table). The first walk
  of each root is decoded when the root register is written, so that cycle
  only selects.
* The register block answers a request one cycle after it accepts it, and the
  engine computes ring addresses ahead of use; both were needed for timing
  (see the page "Synthesis timing").
