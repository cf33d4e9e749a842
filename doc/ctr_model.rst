Counter pipeline model
======================

``model/ctr.m`` is a Murphi model of the read-modify-write pipeline in
``cla_ctr``. It follows the unit edge by edge: two SRAM copies, the pipeline
registers ``s1`` to ``s5``, the two forwarding paths, the access register
with host reads and scrubs, and the slot rules that ``cla_gen`` applies for
the counters. ``make model`` runs it with rumur beside
``model/gen.m``.

What the model contains
-----------------------

One rule is one sampling edge of ``cla_ctr``. Its inputs are the lookup of
the slot (none, or a hit on one of two counters), an operation arriving at
the access register, a cancel, and a bit error that appears in a stored
word. The slot sampled at an edge belongs to the copy of the edge's parity,
as in the interface. Everything else follows from the state.

* Every request reads its copy at the sampling edge ``x``, forms the new
  count in ``s3`` and ``s4`` and writes it at ``x + 5``. The lookup's count
  leaves from ``s4``.
* A request read at ``x`` misses the writes of the same-copy requests read
  at ``x - 2`` (near) and ``x - 4`` (far). The model forwards the count of
  the near one if it writes the same counter, else that of the far one. A
  request that writes nothing is no source, and a forwarded request takes
  the error that its source injected, not the one it read.
* ``CTR_RD`` (with and without clear, with and without ``ECC_INJECT``) reads
  each copy in a free slot of that copy and writes the pair back, or zero
  for a clear. A scrub reads one copy and writes back only a corrected word.
* A stored word can hold a correctable or an uncorrectable error. A
  correctable one is corrected and written back by the request that meets
  it. An uncorrectable one restarts the counter at 1 for a hit, adds zero
  and is written as zero for a ``CTR_RD``, and stays in place for a scrub.
* The access register holds one operation. A cancel drops a scrub that has
  not read and the return follows at the next edge.
* While a host operation waits, ``cla_gen`` forces a pair of adjacent slots
  once every ``SHARE`` slots (2 in the model). While a counter scrub waits
  for copy ``p``, a free slot of the other copy makes ``cla_gen`` hold the
  next slot free. Keys are otherwise free to come in any slot, except that
  while a scrub waits the stream leaves a natural gap at least once in
  ``GAP_MAX`` slots (3 in the model). Without that rule a scrub could wait
  for ever, which the interface allows.

The reference is a count per copy and counter kept in slot order: a hit adds
one, a clear sets zero, and a request that meets an uncorrectable word sees
the values the interface gives for that case. Counts are kept modulo 3, so
they wrap as the real counters do and a lost or doubled hit still shows. Idle
fields are undefined, and after every edge each word's counts are shifted so
that its reference count is zero, which folds states that differ only by a
constant into one.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 37 41

   * - Property
     - How it is checked
   * - Every hit counted once
     - Each hit's new count must equal the
       reference count of its copy after the
       hit. An idle word must hold the
       reference count (invariant).
   * - ``CTR_RD`` returns the hits before it
       and none after
     - Each copy's share of the sum must equal
       the reference count at the slot in which
       that copy was read, and a clear sets the
       reference to zero at that slot.
   * - Error flags of the right word
     - The corrected and uncorrectable flags of
       every request must match the word the
       reference says it met.
   * - Scrub write-back
     - A scrub writes back only a corrected
       word, and the invariant catches a scrub
       that overwrites a count or an
       uncorrectable word.
   * - Progress
     - A host operation reads all its copies
       within ``SHARE + 1`` edges of arriving,
       and a scrub within ``GAP_MAX + 1``. Both
       bounds are tight: one edge less fails.
   * - No deadlock
     - Liveness (an empty access register is
       always reachable) and rumur's own check.

Cover properties confirm that the interesting orders are reached: a hit
forwarded from the near and from the far hit, both sources matching at
once, a hit forwarded from a read-and-clear and from a scrub write-back, a
read-and-clear forwarded from a hit, a hit forwarded from an injected double
error, and a hit and a read-and-clear that meet an uncorrectable word.

Size and run time
-----------------

The model explores 378,972 states (3,259,722 rules fired) and finds no
error. With rumur v2025.02.02 and ``cc -O2 -mcx16`` it took 95 seconds in
``make model`` on an eight-core machine under a load average of about 20,
and 147 seconds on two threads under a load average of about 30.

A version with errors on both counters, a forced share every 4 slots and
``ECC_INJECT`` on every ``CTR_RD`` explored 705,666 states in 515 seconds
with a write three edges after the read and one forwarding path. Keeping
errors, injections and scrubs on counter 0 (the two counters are alike, so
counter 1 only adds renamed states) and forcing a pair every 2 slots brought
that pipeline to 47,530 states. Moving the write to five edges after the
read, with its second forwarding path, gives the size above. Leaving the
error flags of a request undefined once it has formed its count saved a
further quarter.

What the model leaves out
-------------------------

* Bytes. They travel beside the packets through the same registers and
  forwarding path, so the model counts packets only.
* The delay between the key port and ``cla_ctr``. Forced and held slots are
  applied at the unit directly. The copy rule that maps a key's acceptance
  edge to the unit's slot is checked by the unit and top-level testbenches.
* ``TBL_RD`` of one copy, which is a ``CTR_RD`` request to one copy without
  the sum, and the memory clear after reset (the model starts from cleared
  memories).
* The carry split of the 40-bit and 48-bit adds and the syndrome and error
  location outputs.
* The edges that the RTL takes after the last write to form the ``CTR_RD``
  sum before it returns. The model returns at the last write, so the next
  operation may arrive earlier than in the RTL, never later.

Decisions
---------

The model settled these points.

* **Two forwarding paths, the near one first.** With the write five edges
  after the read and the copies alternating, a read misses the writes of the
  same-copy requests two and four edges earlier. The nearer one is newer and
  already holds the far one's count, so it must win when both match
  (``BUG_FAR_FIRST``), and the far path is needed for a counter hit twice
  four edges apart (``BUG_NO_FAR``). A request six or more edges later reads
  the RAM after the write.
* **Only a request that writes is a forwarding source.** A scrub that found
  a clean or an uncorrectable word writes nothing, and forwarding its flags
  hides a bit error from the next hit (``BUG_FORWARD_NO_WRITE``).
* **A forwarded request takes the injected error of its source.** After a
  ``CTR_RD`` with ``ECC_INJECT``, the next hit in that copy reports the error
  whether it forwarded or read the RAM, so the outcome does not depend on the
  distance between the two.
* **A cancel and a free slot at the same edge.** The cancel wins: the scrub
  does not read at that edge and returns cancelled at the next one.
* **A hit and a ``CTR_RD`` of the same copy are ordered by slot.** A hit
  whose slot comes before the ``CTR_RD``'s read of that copy is in the
  returned sum; a later one is in the counter after the clear. The two copies
  are read in different slots, so a hit in flight may fall on either side in
  the other copy.
* **The forced share must take two adjacent slots.** A single forced slot
  every even number of slots always lands on the same copy, and a
  ``CTR_RD`` whose other copy never sees a gap never completes
  (``BUG_SINGLE_FORCE``).
* **A scrub needs the parity hold.** Gaps that always fall on the other copy
  starve a counter scrub (``BUG_NO_PARITY_HOLD``). With the hold, one
  natural gap of either copy is enough.

Counterexamples
---------------

Each fault below was run as a variant of the model. Edge ``n`` is a
sampling edge of ``cla_ctr`` and even edges are copy A. Each trace is given
with the behaviour of a correct unit, so that it can be replayed as a
directed case of the unit testbench.

========================  =====================================  =========================================
Variant                   Trace found (states)                   Expected behaviour
========================  =====================================  =========================================
``BUG_NO_FORWARD``        Hits on counter 0 at edges 0 and 2     Counts 1 and 2; the sum is 2.
                          (29,282)
``BUG_FORWARD_OTHER``     Hits on counter 0 at edges 1 and 2     Counts 1 and 1, one in each copy.
                          (11,623)
``BUG_NO_FAR``            Hits on counter 0 at edges 0 and 4     Counts 1 and 2.
                          (242,013)
``BUG_FAR_FIRST``         Hits on counter 0 at edges 1, 3, 5     Counts 1, 2 and 3.
                          (265,362)
``BUG_FORWARD_NO_WRITE``  Scrub of a clean word in copy A at     The hit reports a corrected word.
                          edge 2, a bit error, a hit at edge 4
                          (77,587)
``BUG_SCRUB_WRITES_BAD``  Scrub of copy B meets an               The scrub writes nothing; the hit at
                          uncorrectable word at edge 1, a hit    edge 3 restarts the counter and reports
                          at edge 3 (87,519)                     the error.
``BUG_SINGLE_FORCE``      ``CTR_RD`` waits while keys fill       Both copies read within 3 edges.
                          every copy A slot (19,877)
``BUG_NO_PARITY_HOLD``    Scrub of copy A while gaps fall only   The scrub reads within 4 edges.
                          on copy B (95,559)
========================  =====================================  =========================================

To run a variant, set its switch to ``true`` in a copy of ``model/ctr.m`` and
run rumur on the copy.
