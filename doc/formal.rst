Formal proofs
=============

We prove three properties of the block with SymbiYosys at small sizes: the
write interlock, the delivery of results in key order, one per key, and the
order of the command engine's completions across write errors and restarts.
Each proof runs the real RTL of ``cla_gen``, ``cla_fifo`` or ``cla_upd_cpl``
inside a harness of ours in ``formal/``. The harness drives the design from free inputs through a
small legal environment, so a proof holds for every input sequence that
environment allows, resets at any time included. ``make formal`` runs every
property set and prints one ``PASS`` or ``FAIL`` line per set. A proof that
ends without an answer, for example on its time limit, is a ``FAIL``.

Yosys reads the SystemVerilog through ``read_slang`` and takes immediate
assertions or a clocked ``assert property`` of one expression. Each property
is therefore written twice in the harness: in that form under ``FORMAL``,
and as concurrent SVA otherwise. ``formal/cla_fv_tb.sv`` drives every harness
with random stimulus in the simulator, so the SVA forms are checked too. It
runs 200,000 cycles with slow phases that fill and drain the FIFOs and the
credits, and it fails unless every property was reached (writes of both
kinds, scrubs, commits, the credits running out, and watched words leaving
the FIFOs).

Property sets
-------------

The ``interlock`` and ``credit`` sets use the smallest build: one tree,
``NODE_STAGES = 4``, ``BUCKET_STAGES = 2`` and the ``min`` layout, so the
result FIFO and the credits are 64 deep and five table units share the access
bus. The ``fifo`` sets take ``cla_fifo`` alone at a small depth. The ``cpl``
sets take ``cla_upd_cpl`` alone with 2 and 4 kept completions (4 is the
engine's own size) and a completion ring of 2 to 7 slots.

=================  ======================================  ==================  ==============
Set                Properties                              Engine              Result
=================  ======================================  ==================  ==============
``interlock``      No table write is dispatched while a    ``abc pdr``         Proved, 340 s
                   lookup of the other generation is in
                   flight. No write of generation ``g``
                   storage is dispatched while a lookup
                   of ``g`` is in flight. Dispatched
                   scrubs carry no write. ``LIVE[g]``
                   equals the lookups of ``g`` in flight.
                   Also every ``FORMAL`` property of
                   ``cla_gen`` itself.
``credit``         No result finds the FIFO full. Credits  k-induction,        Proved, 56 s
                   plus keys in the search plus FIFO       depth 4 (yices)
                   words always equal the FIFO depth.
``fifo_depth4``    Words leave ``cla_fifo`` in push        ``abc pdr``         Proved, 10 s
                   order, each once. The count matches
                   the handshakes, the output is valid
                   whenever a word is held, and the input
                   is ready whenever there is room.
``fifo_depth5``    As above, at a depth that is not a      ``abc pdr``         Proved, 17 s
                   power of two
``fifo_depth8``    As above                                ``abc pdr``         Proved, 46 s
``cpl_entries2``   Completions are written to the ring     bounded, 14         Passed, 112 s
                   slots in reservation order, each with   cycles (``abc
                   its own descriptor index, and after a   bmc3``)
                   restart again from the oldest kept
                   one. Write responses acknowledge them
                   in order. ``CPL_PROD`` moves past a
                   descriptor only after an OKAY
                   response to its completion, once.
                   No more than ``ENTRIES`` are held,
                   bursts never overlap, and a due
                   completion starts within two idle
                   cycles.
``cpl_entries4``   As above, with 4 kept completions       bounded, 13         Passed, 104 s
                                                           cycles (``abc
                                                           bmc3``)
``cpl_reach``      A completion rewritten after a write    cover (yices)       Reached, 14 s
                   error and a restart retires within 14
                   cycles, so the bounded sets reach that
                   case
=================  ======================================  ==================  ==============

The times are those of one ``make formal`` run with ``JOBS=4`` on an
eight-core machine under a load average of 20 to 30, which took 342 seconds
in all, the ``interlock`` set being the longest. Since the counter-read
passing path was added to ``cla_gen``, k-induction of the ``interlock`` set
no longer closes: the induction step fails on ``cla_gen``'s own
``f_emit_one`` from a state that reset cannot reach, so ``abc pdr`` gives the
proof. The k-induction engine still runs beside it, and since a failed
induction step gives no answer either way, the set passes on the PDR
proof. The same FIFO properties were also
proved by hand at depth 16 in about three minutes, which is too long for
every run, and at depth 64 the proof had no answer after about five minutes,
so it was stopped.

The simulation of the SVA forms passed with 11,935 writes (7,887 of them to
per-generation storage), 37,902 scrubs, 5,249 commits, 37,103 cycles with
no credit left, 2,938 and 1,763 watched words leaving the FIFOs of depth 5
and 128, and 24,834 completions retired across 885 restarts, with 1,141
completions of a watched descriptor written.

What each proof covers
----------------------

**Interlock.** ``in_flight[g]`` counts the lookups stamped ``g``, from the
stamped output of ``cla_gen`` to the result port, apart from the design's
own counters. The environment accepts keys only when ``o_key_ready`` is
high, delays them by the ``cla_key`` latency, and lets a result of either
generation leave whenever one is in flight. Results leaving in any order
include the real FIFO order, so the proof also holds for it. Table units
take an operation when they like and return when they like, a scrub that
has not read returns cancelled after a cancel, and the scrubber holds its
operation until it is taken. The command engine sends any mix of
operations, tagging every write of per-generation storage with ``N`` in
ring order, which is the check the engine makes before it hands an
operation to ``cla_gen``. Under those rules a write is never dispatched to a
unit while the lookups it could disturb are in flight. The interlock is
checked at dispatch. A unit applies the write later, but ``LIVE[N]`` cannot
rise in between, because new keys are stamped ``C`` and ``C`` does not change
while an operation is outstanding.

**Credit loop.** Between ``cla_gen`` and the result FIFO the harness puts a
fixed delay of ``tree_lat + bkt_lat + RES_LAT + CTR_LAT`` cycles in place of
the search, as the lookup pipeline never stalls. Results leave when the
consumer is ready, and each returns its credit. The proof shows that no
result is ever pushed into a full FIFO, so none is lost, whatever the
consumer does.

**FIFO order.** One word, chosen by a free input at its push, is followed to
its pop together with the number of words ahead of it. Since every word can
be the chosen one and its data is free, a word that is lost, duplicated or
overtaken gives a counterexample.

**Completion order.** The harness plays the register block and the host
around ``cla_upd_cpl``. It holds the ring base and size from reset, keeps
``CPL_PROD`` as the register block does (starting at any slot) and lets the
host consume any completion already produced. Descriptors are reserved
whenever the unit has room, with or without an operation result to wait
for and a readback block, and results arrive in order for the waiting ones.
The AXI slave accepts addresses and data whenever it likes and answers
each burst once its address and last beat are in, OKAY or SLVERR at
random. A restart comes whenever the unit holds an error and is quiet, as
``RESUME`` gives it. The engine reserves nothing while it is halted on a
write error, and the harness keeps that rule too, because the unit would
drop a reservation made in the very cycle of a restart. Readback blocks are
placed above bit 63 and completions below it, so every address on the bus
tells which one it is. The harness numbers the descriptors in reservation
order and follows the next completion to be sent, the completions
acknowledged in order since the last restart, and one watched descriptor
chosen at its reservation. Only the descriptor index and opcode of a
completion are free, which keeps the state small, as the unit copies the
whole word the same way.

The ``cpl`` sets are bounded: they show that no run of 14 cycles (13 with
four kept completions) from reset breaks a property. The shallowest run that rewrites a
completion after a restart and retires it is 14 cycles long, which the
``cpl_reach`` cover shows, so the bound does take in a restart. The proofs
grow about twice as long with every cycle of depth, and neither k-induction
nor ``abc pdr`` had finished after several minutes, so an unbounded proof
would need helper invariants on the unit's pointers that we have not
written. The simulation runs the same properties for 200,000 cycles.

Together these give in-order delivery for the path from ``cla_gen`` to the
result port: the search keeps key order by construction, the FIFO keeps it,
and the credits keep the FIFO from dropping a result. The search pipelines
themselves (``cla_tree``, ``cla_bkt``, ``cla_res``) are not in the proofs.
That their latency is fixed and equal for every key is checked by the
testbench's scoreboard and the latency test.

Helper properties
-----------------

The inductive proofs need a few invariants on internal registers, which the
harnesses state as further assertions (and so also prove): the credit
balance inside ``cla_gen``, the operation queue holding only host operations
with a per-generation tag that matches the ring order, the queue's ready
flag, and the FIFO's occupancy split between its RAM and head buffer. They
read the registers by hierarchical name, so a rename in ``cla_gen`` or
``cla_fifo`` breaks the build of the harness, not the proof's meaning.

Faults that the proofs catch
----------------------------

Each harness was run once against a faulty copy of the RTL to show that its
properties can fail:

=========================================  =======================================
Fault in the copy                          Result
=========================================  =======================================
``cla_gen`` dispatches a write without     ``f_write_interlock`` and
waiting for ``LIVE[N] = 0``                ``f_gen_storage`` fail, trace of 8 steps
``cla_gen`` takes no credit for an         ``f_credits`` fails, trace of 7 steps
accepted key
``cla_fifo`` reads ahead into a full       ``f_order`` fails, trace of 8 steps
head buffer (``<=`` for ``<``)
``cla_upd_cpl`` steps its tail pointer      ``f_cpl_slot`` and ``f_cpl_data`` fail
back (mutant m018)                         in ``cpl_entries4``, trace of 11 steps
``cla_upd_cpl`` steps its queue of          ``f_progress`` fails in
waiting entries back (mutant m016)         ``cpl_entries4``, trace of 13 steps
=========================================  =======================================

The first, fourth and fifth faults also make the simulation of the SVA
forms fail. Both ``cla_upd_cpl`` faults need four kept completions, since with two
the pointers are one bit wide and a step back is the same as a step forward.

Running
-------

``make formal`` writes each set's log to ``build/formal/<set>.log`` and the
work folders beside it. It needs ``sby``, Yosys with ``read_slang``, Yices
and ABC, and runs the simulation through the simulator named in the tool
make include. ``FORMAL_TIMEOUT`` (900 seconds) bounds each set. A bounded
set reports its depth on its ``PASS`` line, and a cover set the depth within
which it was reached.
