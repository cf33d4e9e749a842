Generation protocol model
=========================

``model/gen.m`` is a Murphi model of what ``cla_gen`` does with generations:
stamping keys, counting them per generation until their results leave,
handing out result credits, dispatching host operations to the table units
under the write interlock, and switching generations with ``COMMIT``. We
wrote it before the RTL, and it settled the points listed under `Decisions`_.
``make model`` runs it with rumur.

What the model contains
-----------------------

One rule is one clock cycle. Its inputs are whether a key is offered, whether
the consumer is ready, and which operation (if any) the command engine hands
over. Everything else in the cycle follows from the state, in the same order
as in the RTL.

* The lookup pipeline has two slots and a result FIFO of two entries, so two
  credits. A key is stamped with ``C`` when it is accepted.
* There are two table units. Unit 0 holds the per-generation word
  ``ROOT[g]``, which points at one of two shared words. Unit 1 holds the
  shared words. A lookup of generation ``g`` reads ``ROOT[g]`` in slot 0 and
  the shared word it points at in slot 1.
* A unit holds one operation and applies it only in a cycle without a lookup
  in its slot. It returns in the next cycle and is free again one cycle later.
* ``cla_gen`` has an operation queue (one entry in the model, two in the
  RTL) and sends one table operation at a time. A write waits for
  ``LIVE[N] = 0``, and a ``COMMIT`` waits until no table operation is
  outstanding. A counter read goes to a third unit on a side path, which
  holds no word and applies in a cycle without a lookup in slot 1. Writes
  and ``COMMIT``\ s may pass it, two at most in the model (three in the
  RTL), and their completions are held until the read has completed. A
  table read waits while anything passes. While an operation waits, one key
  slot in every two cycles is forced.
* The host sends four kinds of operation: a write of ``ROOT[N]``, a write of
  a shared word, a read of a shared word and ``COMMIT``. It follows the
  software rule of the interface: a shared word is written only if the
  current generation cannot reach it. The host keeps a shadow of the tables
  in ring order, from which each read gets its expected value.

Idle fields (empty slots, FIFO entries, queue entries and access registers,
and the snapshot of a drained generation) are undefined, and sequence
numbers are renumbered from the oldest open key and operation after every
cycle, so states that differ only in numbering are one state.

Properties
----------

================================  ==============================================
Property                          How it is checked
================================  ==============================================
Write interlock                   Assertion when a unit applies a write:
                                  ``LIVE[N] = 0``. A per-generation write must
                                  be tagged ``N``.
``COMMIT`` after earlier ops      Every operation carries its ring position.
                                  Units must apply in ring order, a counter read
                                  counting as applied when it is sent to the
                                  side path, and a ``COMMIT`` must be the next
                                  operation to apply.
Completions in order              Each completion, direct, of the counter read
                                  or held, is checked against the next expected
                                  ring position, and at most one leaves per
                                  cycle. Reads must return the value of the
                                  ring-order shadow.
Results in order, one per key     Each result must carry the next key number.
                                  An invariant counts every key in flight
                                  against the credits, and another matches
                                  ``LIVE[g]`` with the keys stamped ``g``.
Lookups see only their epoch      When generation ``g`` becomes current, the
                                  model keeps a snapshot of ``ROOT[g]`` and of
                                  the shared word it points at. Every read of
                                  a ``g`` lookup must return the snapshot.
No deadlock                       Liveness (from every reachable state, a state
                                  with no open operation is reachable) and
                                  rumur's stuttering check.
================================  ==============================================

Size and run time
-----------------

The model as committed explores 68,352 states with rumur v2025.02.02 and
``cc -O2 -mcx16`` and finds no error. With the counter read's side path and
a queue of two entries it ran past five minutes (over 600,000 states), so
the model has one queue entry. The engine can then hand over a new operation
only in a cycle that starts with an empty queue, so an operation never waits
in the queue behind another. The figures of the variants below were taken
before the side path was added, except for ``BUG_PASS_READ``. The variant with a key offered in
every cycle and a consumer that is always ready (``KEYS_EVERY_CYCLE`` and
``CONSUMER_ALWAYS_READY`` set, four FIFO entries so that the pipeline can run
at full rate, key numbers modulo 5) explores 53,129 states in 8 seconds, also
without error. That variant is the one where only forced slots can free a
unit. With ``STAMP_AFTER_COMMIT`` set, the model explores 222,912 states and
finds no error.

The first version of the model, with absolute sequence numbers and a
separate stage for ``cla_key``, did not finish in five minutes. Renumbering
and stamping at acceptance brought it down to the size above.

What the model leaves out
-------------------------

* The three cycles of ``cla_key`` before stamping. Keys accepted in the
  cycles before a switch may carry either generation, which the testbench
  checker allows for.
* The real pipeline depth and FIFO size, and ``UPD_SHARE`` values other than
  2. The credit loop at full size is checked by the unit testbench
  (``gen_rate``).
* The scrubber, counters, ECC flags, reset and the command engine's own
  checks. A write tagged ``C`` is refused by the engine, so the host in the
  model never sends one.
* More than one word per unit and a unit that needs more than one free cycle.

Decisions
---------

The model forced these choices, which the RTL follows.

* **One operation outstanding in all.** With one operation per unit
  outstanding (``BUG_PIPELINED``), a write to an idle unit is applied before
  an earlier write at a unit whose slot is busy, which breaks the ring order
  that the interface promises for operations to different units. ``cla_gen``
  dispatches the next operation only after the previous one has returned.
* **The interlock is tested at dispatch.** ``C`` cannot change while an
  operation is outstanding, because ``COMMIT`` waits for every return, and no
  key is ever stamped ``N``. ``LIVE[N]`` can therefore only fall between
  dispatch and application, and a test at dispatch is enough.
* **COMMIT waits for returns, not for dispatch.** A ``COMMIT`` that only
  waits for the queue ahead of it to empty switches the generation while a
  write is still waiting at its unit (``BUG_EARLY_COMMIT``).
* **Forced slots count during every kind of wait.** With keys in every cycle
  and a ready consumer, the units get no free cycle unless a slot is forced,
  so an operation without a forced share never completes (``BUG_NO_SHARE``).
  The same holds in the RTL with ``UPD_SHARE = 0``, as the interface says.
* **The key in the COMMIT cycle may take either generation.** Stamping it
  with the new generation (``STAMP_AFTER_COMMIT``) passes as well, because
  every earlier write has landed by then. The RTL stamps with the old one.
* **Back-to-back COMMIT needs nothing special.** The old generation's
  snapshot stays valid when a second ``COMMIT`` follows before it drains,
  because no write can land until it has drained.

Counterexamples
---------------

Each fault below was run as a variant of the model. Each trace became a
directed case of the unit testbench (``dv/unit/gen``), and each case was seen
to fail on the matching one-line fault in a copy of ``cla_gen`` with the RTL
assertions compiled out, except ``BUG_PASS_READ``, whose case has not been
run against such a fault.

.. list-table::
   :header-rows: 1
   :widths: 21 36 22 42

   * - Variant
     - Trace found (states)
     - Directed case
     - Stimulus and expected result
   * - ``BUG_NO_INTERLOCK``
     - Write ``ROOT[1]``, ``COMMIT``,
       ``COMMIT``, a key stamped 1 held
       by the consumer, write ``ROOT[1]``
       applied with ``LIVE[1] = 1``
       (6,367)
     - ``gen_interlock``,
       ``gen_commit_pair``
     - Keys of generation 0 held in the result
       FIFO, then ``COMMIT`` and two writes. No
       write is dispatched until the last
       generation-0 result has left. Second half:
       keys of generation 1 held, ``COMMIT``
       back to 0, then a generation-1 write,
       which waits the same way.
   * - ``BUG_EARLY_COMMIT``
     - Shared write, ``COMMIT``; the
       ``COMMIT`` completes before the
       write is applied (360)
     - ``gen_commit_wait``
     - A write held at its unit for 300 cycles,
       then ``COMMIT``. Neither completes and
       ``GEN`` stays 0 until the write returns,
       then both complete in order.
   * - ``BUG_PIPELINED``
     - Read at unit 1, shared write at
       unit 1 behind a lookup, root
       write at unit 0 applied first
       (16,998)
     - ``gen_one_at_a_time``
     - A read held at unit 5 for 150 cycles, then
       writes to units 0 and 1 and reads back.
       No op goes to another unit while one is
       held, and reads return the ring-order
       data.
   * - ``BUG_TAG_C``
     - Write of ``ROOT[C]`` applied
       while ``C`` keys are live (128)
     - none
     - The command engine refuses such a write.
       ``cla_gen`` asserts ``gen = N`` on every
       dispatched per-generation write.
   * - ``BUG_PASS_READ``
     - Counter read sent to the side path,
       then a read of a shared word
       passes it (432)
     - ``gen_ctr_overlap``
       (its last part)
     - A counter read held for 4 x ``LATENCY``
       + 300 cycles. A ``COMMIT`` and two writes
       go ahead of it; a third write and a read
       behind them wait, and no completion
       leaves ahead of the counter read's.
   * - ``BUG_NO_SHARE``
       (full-rate variant)
     - Keys in every cycle, consumer
       ready, one write: the write never
       applies (stuttering deadlock,
       203)
     - ``gen_share``
     - Keys in every cycle, consumer ready,
       ``UPD_SHARE = 16``: writes, ``COMMIT`` and
       a read all complete. With
       ``UPD_SHARE = 0`` a write does not land in
       500 cycles, then completes once the share
       is set to 7.

To run a variant, set its switch to ``true`` in a copy of ``model/gen.m`` and
run rumur on the copy. The full-rate variant also sets ``FIFO_DEPTH`` to 4 and
``KEY_SEQ_MOD`` to 5.
