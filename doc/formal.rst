Formal proofs
=============

We prove three properties of the block with SymbiYosys at small sizes: the
write interlock, the delivery of results in key order, one per key, and the
order of the command engine's completions across write errors and restarts.
Two smaller sets back them up: the executor's halt on a completion write
error, which the completion proof takes as a rule of its environment, and
the overflow bank's record compare, whose timing form must equal the plain
one. Each proof runs the real RTL of ``cla_gen``, ``cla_fifo``,
``cla_upd_cpl``, ``cla_upd_exec`` or ``cla_ovf`` inside a harness of ours in
``formal/``, and two further sets run the whole of ``cla_top`` to a small
bound (see `Proofs on the whole block`_). The ``scrub_`` sets check that a
scrub and a host operation on the same table word never undo each other, in
every table unit (see `Scrub and host write`_). The harness drives the design
from free inputs through a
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
engine's own size) and a completion ring of 2 to 7 slots, and ``cpl_halt``
takes ``cla_upd_exec`` and ``cla_upd_cpl`` together with 4 kept completions
and a ring of 5 slots.

======================  ======================================  ==================  ==============
Set                     Properties                              Engine              Result
======================  ======================================  ==================  ==============
``interlock``           No table write is dispatched while a    ``abc pdr``         Proved, 386 s
                        lookup of the other generation is in
                        flight. No write of generation ``g``
                        storage is dispatched while a lookup
                        of ``g`` is in flight. Dispatched
                        scrubs carry no write. ``LIVE[g]``
                        equals the lookups of ``g`` in flight.
                        Also every ``FORMAL`` property of
                        ``cla_gen`` itself.
``credit``              No result finds the FIFO full. Credits  k-induction,        Proved, 43 s
                        plus keys in the search plus FIFO       depth 4 (yices)
                        words always equal the FIFO depth.
``fifo_depth4``         Words leave ``cla_fifo`` in push        ``abc pdr``         Proved, 6 s
                        order, each once. The count matches
                        the handshakes, the output is valid
                        whenever a word is held, and the input
                        is ready whenever there is room.
``fifo_depth5``         As above, at a depth that is not a      ``abc pdr``         Proved, 6 s
                        power of two
``fifo_depth8``         As above                                ``abc pdr``         Proved, 17 s
``cpl_entries2``        Completions are written to the ring     bounded, 14         Passed, 36 s
                        slots in reservation order, each with   cycles (``abc
                        its own descriptor index, and after a   bmc3``)
                        restart again from the oldest kept
                        one. Write responses acknowledge them
                        in order. ``CPL_PROD`` moves past a
                        descriptor only after an OKAY
                        response to its completion, once.
                        No more than ``ENTRIES`` are held,
                        bursts never overlap, a due
                        completion starts within two idle
                        cycles, and no reservation is made
                        in the cycle of a restart (against a
                        model of the executor's halt, which
                        ``cpl_halt`` proves on
                        ``cla_upd_exec``).
``cpl_entries4``        As above, with 4 kept completions       bounded, 13         Passed, 32 s
                                                                cycles (``abc
                                                                bmc3``)
``cpl_reach``           A completion rewritten after a write    cover (yices)       Reached, 8 s
                        error and a restart retires within 14
                        cycles, so the bounded sets reach that
                        case
``cpl_halt``            While ``cla_upd_cpl`` holds a write     k-induction         Proved, 98 s
                        error, ``cla_upd_exec`` is halted and   (yices), base
                        reserves no completion, so none is      case 16 cycles
                        reserved in the cycle of a restart
``ovf_order``           The overflow bank's record compare      k-induction,        Proved, 18 s
                        (``first_wins`` and ``best_of_2`` of    depth 1 (yices)
                        ``cla_ovf``) equals the plain compare
                        of ``{!hit, prio, rule_id}`` for every
                        pair of records, the first record
                        winning a tie. The simulation runs
                        the same compare on random records.
``scrub_tree_level``    Level 0 of a tree keeps its content     bounded, 10 cycles  Passed, 99 s
                        and child-base words as the host wrote  (``abc bmc3``)
                        them, with one upset at most, and a
                        scrub writes back only their data,
                        never after a host write of the word.
                        Reads and lookups take words within
                        one bit of them. See `Scrub and host
                        write`_.
``scrub_tree_leaf``     As above, for a leaf word               bounded, 20 cycles  Passed, 44 s
                                                                (``abc bmc3``)
``scrub_bkt_stage0``    As above, for a slot of bucket stage 0  bounded, 10 cycles  Passed, 21 s
                        and both visibility words of its        (``abc bmc3``)
                        bucket
``scrub_bkt_stage1``    As above, for a slot of stage 1         bounded, 10 cycles  Passed, 23 s
                                                                (``abc bmc3``)
``scrub_tree_race``     A write-back of each watched tree word  cover (yices)       Reached, 28 s
                        while a host write of the same word
                        waits, at cycle 9
``scrub_bkt_race``      As above, for the bucket unit, at       cover (yices)       Reached, 11 s
                        cycle 8
``scrub_ctr``           A copy of a watched counter holds the   bounded, 16         Passed, 224 s
                        hits counted in it since its last       cycles (``abc
                        clearing read, with any upset           bmc3``)
                        corrected. A hit's count and a
                        ``CTR_RD`` or ``TBL_RD`` return equal
                        the copy's count at their reads, and
                        no lookup or return reports an
                        uncorrectable word.
``scrub_ctr_cov``       Within the bound of ``scrub_ctr``, a    cover (yices)       Reached, 10 s
                        scrub corrects and writes back the
                        watched counter while a hit on it or a
                        host read of it waits, and a clearing
                        read meets a hit at forwarding
                        distance, either way round
``scrub_ovf``           On the overflow entries, a host write   bounded, 9 cycles   Passed, 302 s
                        lands its own data, and nothing but a   (``abc bmc3``)
                        scrub of the same entry writes it
                        back, with only the correction of
                        what it read. The stored word, the
                        corrected copy, the compare fields,
                        readbacks and scrub reads all give
                        the last host write.
``scrub_action``        The same on the action table, read      bounded, 13 cycles  Passed, 91 s 
                        by lookups, readbacks and scrubs        (``abc bmc3``)
``scrub_ovf_race``      The bound of ``scrub_ovf`` reaches a    cover (yices)       Reached, 13 s
                        write-back of the watched entry while
                        a host write to it waits (step 7)
``scrub_action_race``   The same for ``scrub_action`` (step     cover (yices)       Reached, 5 s
                        10)
======================  ======================================  ==================  ==============

The times in the table are those of the runs that added or last changed
each set, on a loaded machine. In the two-core run of ``.ci/run`` on this
release's RTL, ``make formal`` proved every set one after another on one
core in 432 s: ``interlock`` took 86 s, ``scrub_ctr`` 67 s, ``scrub_ovf``
53 s, the tree and bucket scrub sets 23 to 44 s each, and every other set
less than 25 s. Since the
counter-read passing path was added to ``cla_gen``, k-induction of the ``interlock`` set
no longer closes: the induction step fails on ``cla_gen``'s own
``f_emit_one`` from a state that reset cannot reach, so ``abc pdr`` gives the
proof. The k-induction engine still runs beside it, and since a failed
induction step gives no answer either way, the set passes on the PDR
proof. The same FIFO properties were also
proved by hand at depth 16 in about three minutes, which is too long for
every run, and at depth 64 the proof had no answer after about five minutes,
so it was stopped.

The simulation of the SVA forms ran 200,000 cycles and passed with 10,963
writes (7,297 of them to per-generation storage), 38,379 scrubs, 4,977
commits, 46,949 cycles with no credit left, 2,644 and 1,429 watched words
leaving the FIFOs of depth 5 and 128, and 20,839 completions retired across
744 restarts, with 962 completions of a watched descriptor written. In the
halt harness the executor reserved 12,997 completions and the unit took 426
restarts after a write error, and 144,232 pairs of hit records were
compared, 47,638 of them with equal priorities and different rule ids and
20,589 equal in both. In the scrub harnesses the tree took 1,330 host
writes of its watched words, 448 write-backs (11 of them while a host write
of the word was offered), 17,007 lookups and 749 readbacks of them, and the
bucket unit 1,923, 302 (13), 17,521 and 637. The counter harness saw 33,253
hits and 2,994 host reads of its watched counter and 138 scrubs that
corrected it, 31 hits and 50 host operations in a scrub's window, and a
clearing read meeting a hit at forwarding distance 724 times with the clear
first and 626 times with the hit first. The overflow harness saw 4,890 host
writes of its watched entry, 724 write-backs, 11,938 reads, 1,192 upsets
and 3,781 cancelled scrubs, and the action harness 878 host writes, 137
write-backs, 11,623 lookups, 2,209 reads, 194 upsets and 2,559 cancels. The
run fails when any of these counts is zero, apart from the racing
write-backs, the counter's hits and its corrected scrubs.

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
drop a reservation made in the very cycle of a restart. The ``cpl_halt``
set proves the rule on the real executor. Readback blocks are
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

**Engine halt.** A restart sets the completion unit's count of unsent
entries from the kept entries alone, so a completion reserved in that very
cycle would never be written, ``CPL_PROD`` would stop at it and the ring
would hang. The ``cpl_halt`` harness connects ``cla_upd_exec`` and
``cla_upd_cpl`` as ``cla_upd`` does and drives the rest from free inputs:
descriptor headers of any kind (bad opcodes, ranges and generation tags
included), fetch errors, ``RESUME``, the hand-over of ops, op results for
the waiting reservations, and an AXI slave that answers OKAY or SLVERR
once a burst's address and last beat are in. The proof shows that the
executor is halted whenever the unit holds a write error, so it reserves
nothing then and nothing in the cycle of the restart that clears the error.
The executor halts in the very cycle the unit reports the error, and the
restart clears both at the same edge, so the property is inductive on its
own and k-induction closes at once. The base case still runs 16 cycles,
which is deep enough for a broken halt to show as a trace (at step 8)
rather than as no answer. ``cla_upd_cpl`` states the rule itself too, as
``f_no_alloc_at_restart`` for the proofs, which the two bounded ``cpl``
sets and ``cpl_halt`` check, and as the concurrent
``a_no_alloc_at_restart``, which every command-engine test checks.

**Overflow record compare.** For timing, ``cla_ovf`` compares the
``{prio, rule_id}`` order of two records as two 16-bit halves, each through
a parallel-prefix greater-than, and joins the hit flags last.
``cla_ovf_order_fv`` calls the bank's own ``first_wins`` and ``best_of_2``
through an instance of ``cla_ovf`` and compares them with the plain compare
of ``{!hit, prio, rule_id}``, the first record winning a tie. The harness
has no state, so k-induction at depth 1 covers every pair of records, with
every value of the two 16-bit fields. The simulation draws the priorities and rule
ids from four values per phase, or one bit away from the other record's,
so equal priorities and equal records come up often.

Together these give in-order delivery for the path from ``cla_gen`` to the
result port: the search keeps key order by construction, the FIFO keeps it,
and the credits keep the FIFO from dropping a result. The search pipelines
themselves (``cla_tree``, ``cla_bkt``, ``cla_res``) are in the top-level
proofs below only to a small bound. That their latency is fixed and equal for
every key is checked by the testbench's scoreboard and the latency test.

Scrub and host write
--------------------

A scrub reads a table word in one free cycle and, when it corrected a bit,
writes the word back in a later free cycle while its access register stays
busy. If a host write of the same word could land between the two, the
write-back would bring the old word back. The top-level test of this race
(see the page "Test plan", section "Scrub and host write race") has not
failed again since one run whose form and log are lost, so here we prove, on
the real RTL of each table unit, the property that such a failure would
break. This section covers the tree (``cla_tree``
with its levels and its leaf), the bucket unit (``cla_bkt`` with its slot
stages and visibility words) and the counter copies (``cla_ctr``). The levels and the leaf share the tree's one
access register, but each reaches its SRAMs through its own module, so we
watch a word of each.

Every harness watches one word per SRAM at an index chosen at reset, and
keeps a shadow of it: the word written by the last host write, or the zero
word of the memory clear. We prove that:

* the stored word equals the shadow, or differs from it in the one bit of an
  upset since the last write, so SECDED corrects every read of it to the
  host's data;
* every read of the word returns a word within one bit of the shadow of its
  read cycle, and the register that the unit corrects it from (for a lookup
  two cycles later, for a readback or a scrub in the cycle the access
  register takes its read data) holds that word;
* every write of the word after the memory clear belongs to the op in the
  access register: a host write of that word, with the host's data, or the
  write-back of a scrub of that word after its read;
* a write-back carries the shadow's data, and no host write of the word
  landed between the scrub's read and its write-back;
* a readback of the word returns after reading it, and is not cancelled.

Written words are compared on their data bits. A unit loads the check field
and the data of a word from one encoder into one register, and comparing two
encoder outputs made every bounded step of the proof twice as long as the
last. For the same reason the proof takes the SECDED decoder as given: the
corrected data of each correction register that holds a read of a watched
word is cut free in the proof script and assumed to be that word's data. The
simulation of the SVA forms checks the same rule on the real decoders
(``a_node_fixed``, ``a_base_fixed``, ``a_leaf_fixed``, ``a_slot_fixed`` and
``a_vis_fixed``).

The harness drives the unit's own ports. Ops arrive only while the unit is
ready, one at a time, with the legal fields that the unit asserts on its
inputs: a table of the unit, a word inside it, exactly one of read, write
and scrub, and no injected error. Only the fields that address the word are
held in range. A root or leaf op of the tree and a visibility op of the
bucket unit carry any stage, and a root op any index, as the command engine
sends them (a ``RULE_WR`` of the visibility word alone is a slot op that
writes no slot). A cancel may come in any cycle. Reset may come in any
cycle, and the memory clear may end in any cycle (its counter is cut free).
Lookups are free: in the tree the walk into every level and into the leaf is
cut free, so a lookup reads any index of its level's SRAM in any cycle after
the clear, and the bucket unit takes any tree output after the clear. The
words of the SRAMs that a set does not watch are free.

The RAMs are ``formal/cla_ram_sp_upset.sv``, a stand-in with the wrapper's
name and ports that keeps its words in flops, so it is built at small depths.
It has the timing of the macros: read data comes on the next cycle and holds
until the next read, even when the word just read is written. The flop form
of the wrapper shows such a write on its output, and that is the one timing
difference. In any cycle a free upset may flip one bit of one word, and a
word takes no second upset before its next write. The proof builds shrink
the tables with the build defines to 4 leaves per tree and 4 buckets, and
level 0 holds 4 words in every build. The simulation keeps the package's
sizes and aims the upsets at the first four words of every RAM
(``+UPSET_WORDS=4``), where its ops go.

=====================  ==================================================
Set                    Watched words
=====================  ==================================================
``scrub_tree_level``   The content word and both child-base words of one
                       index of level 0
``scrub_tree_leaf``    One leaf word
``scrub_bkt_stage0``   One slot of stage 0 and both visibility words of
                       its bucket
``scrub_bkt_stage1``   As above, with the slot of stage 1
``scrub_tree_race``    All four tree words of the first two sets
``scrub_bkt_race``     The words of ``scrub_bkt_stage1``
=====================  ==================================================

The sets are bounded, because no unbounded engine finished in time. ``abc
pdr`` had proved 2 of the 23 assertions of an earlier form of the level set
when it was stopped after 600 s, 23 of the 28 of the stage 1 set after
400 s, and 5 of the 10 of the leaf set after 400 s. Each bounded
cycle costs more than the one before, so the level set and the bucket sets
stop at 10 cycles, which fit about two minutes on one core. The
leaf set, whose levels are all cut, reaches 20 cycles in that time. The
cover sets show that these depths reach a write-back that races a host
write: a host write of the same word is offered between the scrub's read and
its write-back, where ``cla_gen`` would hold it in its queue and cancel the
scrub if it had not read yet. The race is reached at cycle 9 in the tree and
at cycle 8 in the bucket unit, counting from the reset.

Not covered here: the tree's root registers, which are flops and not an
SRAM, the levels other than level 0 (the same module with its own depth and
target decode), and any depth past the bound.

**Counter copies** (``scrub_ctr``). Each copy of a counter is a
read-modify-write pipe, so the "host write" here is the clear of a
``CTR_RD`` and every hit. The harness follows one counter, chosen at reset,
and keeps our own count for each copy in slot order. A hit adds one packet
and its length at its request. A clearing ``CTR_RD`` sets the copy to zero
in the slot in which it reads that copy. The harness works out those slots
itself, from the slot parity and the lookups, as the interface defines them.

.. list-table::
   :header-rows: 1
   :widths: 22 58

   * - Property
     - What it says
   * - ``f_stored``
     - Once no read of the watched counter in a copy waits for its
       write-back (five edges), that copy's word is the code word of our
       count, with the bit of any upset since the last write still flipped.
       A write-back that dropped a hit or undid a clear would leave a
       different word.
   * - ``f_count``
     - A hit on the watched counter reports its copy's count after the hit.
       ``f_count_one_per_lookup``: every lookup gives exactly one count,
       four edges after its request.
   * - ``f_return_sum``
     - A ``CTR_RD`` of the watched counter returns the sum of both copies'
       counts at their reads, and a ``TBL_RD`` of one copy that copy's
       count.
   * - ``f_no_error``
     - No lookup or return reports an uncorrectable word.
   * - ``f_return_busy``, ``f_ready``
     - The unit takes an operation whenever it holds none after the memory
       clear. It returns only a held operation, after reading every copy
       it needs, and marks it cancelled exactly when a cancel met a scrub
       that had not read.

The environment sends lookups in any cycle after the memory clear, to
either counter. Operations come only while ``o_acc_ready`` is high: a scrub
or a ``TBL_RD`` of either copy, or a ``CTR_RD`` with or without clear. A
cancel may come in any cycle while the unit holds a scrub, which is more
than ``cla_gen`` does. Reset may come at any time. ``ECC_INJECT`` is left
out, since an injected word could take a second flipped bit from the
stand-in.

The set is built with ``CLA_ACTIONS = 2``, so each copy holds two counter
pairs and the memory clear takes two cycles. The watched counter and the
other one cover both outcomes of the forwarding compare. Counter widths are
the real ones (40-bit packets, 48-bit bytes, 102-bit stored words), because
the RTL has no parameter for them. In the proof, packet lengths are 64 or
65,535 bytes, and an upset flips one of four stored bits: data bit 3, data
bit 70 (the second ECC segment), bit 90 (a Hamming bit of the first
segment) and bit 101 (the parity bit of the second). The large length
still makes the byte count carry between the parts of its add. We keep the
data this close to constant because every read of a word with free data
costs the solver a parity proof through the encoder and the split syndrome.
In trial runs on the loaded machine, allowing every bit about doubled the
time for each cycle of the bound and free lengths about doubled it again,
so in the same time the bound would stop at 12 or 13 cycles.

The set is bounded at 16 cycles with ``abc bmc3``. ``abc pdr`` ran for five
minutes on an earlier form of the harness and for ten minutes on this one
without an answer (task ``prove`` of ``scrub_ctr.sby``, not in
``make formal``). An unbounded proof would need helper invariants that tie
every stage of the ``cla_ctr`` pipe and its write registers to our count.
The cover set ``scrub_ctr_cov`` shows what the bound takes in. The memory
clear ends at step 3, a scrub that corrected the watched word and wrote it
back returns at step 12 with a hit on the same counter and copy, or a host
read of it, waiting inside its read-to-write-back window, and a
clearing read and a hit at forwarding distance meet at steps 6 and 7.

The simulation of the SVA forms draws every packet length and every upset
bit, with ``CLA_ACTIONS = 8`` for the whole of ``cla_fv_tb``. The unit's own
``a_stage_copies`` needs a memory clear of at least five cycles, because
its stage copy registers have no reset and still hold the copy of the reset
cycles after a shorter clear. The only other harness that reads ``ACTIONS``
(``cpl_halt``, through the range check of ``cla_upd_exec``) sees no
difference, since its indices are 0 to 3 or out of range.

The counts of its simulation are given with the others under `Property
sets`_.

The ``scrub_action`` and ``scrub_ovf`` sets check the scrubber's rule on the
action table (``cla_res_action``) and the overflow entries (``cla_ovf`` with
``cla_ovf_entry``): a scrub write-back must never undo a host write. A break
of that rule would look like the old ``ecc_scrub_race`` finding, an older
action record returned after a newer one was written. The harness watches
one word A, chosen by a free input at reset, and keeps a shadow of it: the
data of the last host write that landed on A, or zero after the memory
clear. Beside it the harness counts the flipped bits that A holds since that
write, injected ones included. While A holds at most one, it checks that:

* every host write of A lands its own data (with its injected flips) before
  the unit returns it, and nothing writes A but such a write, the memory
  clear and the write-back of a scrub of A;
* a scrub writes back only the shadow's word with clean check bits, only
  after it read A holding at most one flip, and never after a host write of
  A that landed after its read;
* every read of A gives the shadow's data without the uncorrectable flag:
  lookups two cycles after their read, readbacks and the returns of scrubs.
  On the overflow bank the harness also decodes the stored word, and checks
  the entry's corrected copy and the priority, rule id and action that the
  compare registers from it.

A word with two flips must not be written back, which the second rule
covers. Note that a unit holds one operation at a time, so the last part of
the second rule cannot fail on its own. A write-back that comes late shows
instead as a write of A outside its scrub, which the first rule catches.

The environment follows the units' own input assertions and the way
``cla_gen`` drives them. The unit holds one operation from the cycle it
takes it to its return: a host write, a readback or a scrub of an index in
range. Host writes carry free data and may inject a single or a double
flip. A cancel reaches only a scrub after the cycle it was taken, once,
up to its return. Lookups may read in any cycle after the memory clear,
which holds off the action table's accesses, and resets come at any time.

In the proofs the written data is built from four free bits, bit i of a
word taking free bit i mod 4. Every stored bit still takes both values, and
the SECDED parity of a word then has only a few free terms. With all 116
bits of a slot free, a step of the overflow proof took about three times as
long. The simulation writes free data of full width.

**Action table.** ``cla_res_action`` reads its RAM through
``formal/cla_ram_sp_upset.sv``, a stand-in for ``cla_ram_sp`` that holds
``ACTIONS`` words. The proof builds with ``CLA_ACTIONS = 4``, so the memory
clear takes four cycles, while the index widths stay at full size. The
stand-in has the read timing of the fakeram macros of the full-size builds:
read data on the next cycle, held until the next read, and a write to the
word just read leaves ``o_rdata`` alone. The flop form of ``cla_ram_sp``
shows such a write on ``o_rdata``, and that is the one timing difference
from the small builds. A free upset flips one bit of one word in any cycle,
and a word takes a second upset only after a write. The harness adds that
A takes no upset while it holds an injected flip. The shadow follows the
RAM's write pins.

**Overflow entries.** The entries are flops, and the design's inject path
flips only bits 0 and 1, and only with a host write, so we use a path that
exists only in the proof. The script cuts every entry's storage flops
(``slot_word_r`` and both ``vis_word_r``), and the harness rebuilds them
from the bank's own write enables and write bus, puts a free single-bit
upset on top and assumes that the cut flops hold the rebuilt word. An upset
may hit any bit of the slot word or of either visibility word of any entry,
one per word between writes, injected flips counted. Upsets of anything
but the storage flops (the corrected copies, the access register and the
compare pipeline) are left out. The RTL itself is unchanged.

Both sets are bounded. With free upsets each step took two to five times as
long as the one before, with ``abc bmc3``, ``smtbmc`` on yices, boolector
and bitwuzla, and ``btor btormc`` alike. An early run of ``abc pdr`` on the
overflow bank was still at its fifth frame after 140 seconds, and on the
action table it had no answer after seven minutes. Without upsets, and with
one free bit of data, the overflow bank reached 12 cycles in 15 seconds, so
the cost lies in the correction of a flipped word in every unrolled decoder.
An unbounded proof would need helper invariants that tie the access
registers, the read registers and the corrected copies to the shadow, which
we have not written. We took the largest depths that stay within about two
minutes on one core: ``scrub_ovf`` used 69 seconds of processor time and
``scrub_action`` 29. The last step of each took two to three times as long
as the one before, so one more cycle would likely pass that limit. Once, by
hand, the overflow set also passed at 12 cycles in 18 minutes of processor
time, and the action set found no failure in 16 cycles before a limit of 40
minutes stopped it in the 17th.

The bounds hold this much:

=================  =========  =================================================
Set                Depth      What fits after the memory clear
=================  =========  =================================================
``scrub_ovf``      9 cycles   The clear ends in cycle 2, and a scrub with its
                              write-back takes five cycles from its load.
``scrub_action``   13 cycles  The clear ends in cycle 4, and a scrub with its
                              write-back takes six cycles from its load when
                              no lookup holds it off.
=================  =========  =================================================

The covers ``scrub_ovf_race`` and ``scrub_action_race`` show that each bound
reaches a write-back of A in a cycle in which a host write of A is offered
and waits because the unit is busy, at steps 7 and 10. That is the race of
the old finding, as far as one unit can see it.

The SVA forms run in ``cla_fv_tb``. There the action table's stand-in draws
its own upsets, 10 in a thousand cycles, and the overflow harness flips the
real flop between two edges with a ``force`` and ``release``. It flips slot
words only, because the entry's own ``a_vis_own_write`` takes any change of
a visibility word without a write for a fault. The simulation also checks
that the rebuilt words equal the real flops (``a_model``). The stand-in may
put an upset on a word that holds an injected double flip, and three flips
can pass for one, so the harness leaves such a word unchecked until the
next host write.

Proofs on the whole block
-------------------------

``make formal-top`` runs two property sets on ``cla_top`` itself, in the
smallest build: ``min`` layout, one tree, ``NODE_STAGES = 4``,
``BUCKET_STAGES = 2`` and two overflow entries. Its latency is 34 cycles and
its result FIFO holds 64 results. The harness ``cla_top_fv`` drives every
port from free inputs, resets at any time included, and ``cla_top_check``
states the properties.

A few parts are cut in the proof's script or file list, never in the RTL:

.. list-table::
   :header-rows: 1
   :widths: 37 46

   * - Cut
     - Why it is sound, and what it leaves out
   * - Table RAMs (``cla_ram_sp``) replaced
       by ``cla_ram_sp_free.sv``
     - Read data is free in every cycle, so a
       lookup or an access may see any word. The
       write pins stay as in the product.
   * - Memory clear counters of the trees,
       buckets, actions and counters
     - The clear may end in any cycle instead of
       after 24,576 bucket words. Keys still wait
       for every unit's clear to end.
   * - Key out of ``cla_key``
     - Any key value, so the profile extractor is
       not in the proof.
   * - Command engine replaced by
       ``cla_upd_free.sv``
     - Free operations, held until taken, never a
       scrub, and a per-generation write tagged
       ``N`` in ring order, the check the engine
       makes. The engine itself is not in the proof.

The result FIFO keeps real storage. Its RAM wrapper (``cla_ram_1r1w``) is
read from ``cla_ram_1r1w_flops.sv``, flops of the same timing, because the
macro models are written for the simulator. The other cuts give the design
more behaviours than it has, so a property that holds with them holds
without them, while a counterexample may be one that the product cannot
produce. The engine's stand-in is the exception: it assumes the engine's
tag check. ``cla_gen``'s own properties are left out, as the ``interlock``
set proves them.

The two sets are:

**Result order** (``top_order``). The environment holds two constant, distinct
flow tags and gives the first to one key of the solver's choosing and the
second to a later one, until the next reset. The checker counts the results
owed since reset and, for each watched key, the results ahead of it. A
watched result must leave when none is ahead, exactly once, and no other
result may leave in its place. The second watched key's result must leave
after the first's, and no result leaves when none is owed. Since any key can
be the watched one, a lost, repeated, extra or reordered result gives a
counterexample.

**Generation writes** (``top_write``). The checker counts the lookups of each
generation in flight from the stamp at ``cla_gen``'s output to the result
port, by the result's ``gen`` bit, independently of the design's own
``LIVE`` counters. No write may reach a field of generation ``g`` while a lookup of
``g`` is in flight. The writes are taken at the RAM pins (chip select and
write enable of every child-base SRAM and of both visibility SRAMs) and at
the enables of the flop arrays (the tree's root registers and each overflow
entry's visible bits). The memory clear counts as a write. A scrub
write-back does not, because it puts back the word just read with its error
corrected, so a lookup reads the same value either way.

==============  ===========================  ================  ==========
Set             Depth                        Engine            Run time
==============  ===========================  ================  ==========
``top_order``   bounded, 40 cycles           ``abc bmc3``      688 s
``top_write``   bounded, 22 cycles           ``abc bmc3``      703 s
==============  ===========================  ================  ==========

Both sets are bounded, well short of the 98 cycles (the latency plus the FIFO
depth) that would take in a full FIFO. In 40 cycles only the results
of keys accepted in the first few cycles after the clear can leave, so the
FIFO never fills and backpressure holds back at most a few results. The
write set reaches a ``COMMIT`` with lookups of the old generation still in
flight and a write behind it, but not their drain through the result port.
What is missing is listed at the end of this section.

We tried to get further in this order:

* The whole design with every port free, all properties in one run, with
  ``smtbmc yices``: 20 cycles in 7.6 minutes.
* The same with ``abc bmc3``: 29 cycles in 188 seconds, each cycle then
  taking about twice as long as the one before.
* The command engine replaced by free operations, the key cut, and the two
  sets run apart with ``abc bmc3``: the order set reached 43 cycles in 9.5
  minutes and the write set 23 cycles in 2.7 minutes, again each cycle
  taking about twice as long as the one before. The order set is quick up
  to cycle 38, before the first result can leave.

We did not run ``abc pdr`` on the block, because it had no answer on the
result FIFO alone at depth 64 (see above), and both sets hold that FIFO and
much more. An unbounded proof would need helper invariants that tie the
checker's counts to ``LIVE``, the credits and the FIFO pointers, and the
units' access registers to the generation of the operation they hold. The
tasks ``order_prove`` and ``write_prove`` of ``top.sby`` are there for that
work.

The times are wall times on an eight-core machine under a load average of
24 to 45, with one core per set. The ``engine_order`` and ``engine_write``
tasks of ``top.sby`` run the sets with the real command engine under free
AXI inputs. They are not in ``make formal-top``.

Not proved at the top level:

* result order and the write rule beyond their bounds, and so with a full
  result FIFO, with the credits run out, and across a drain of a generation;
* the command engine, whose tag check the free operations assume, and the
  profile extractor;
* that scrub write-backs carry the word they read, since read data is free
  (the scrub sets check it on single units, see `Scrub and host write`_);
* any other build. The checker reads the units' registers by hierarchical
  name, so a renamed register breaks the harness build.

The simulator runs the same checker as concurrent SVA, bound into
``cla_top`` (``cla_top_bind.sv``, written for this build) in five top-level
tests on the same build: ``backpressure``, ``reset_mid_traffic``,
``finding12_back_to_back_commit``, ``host_write_rate`` and ``ovf_epochs``.
There the watched keys are picked at random, a new pair as soon as both have
left, since the testbench never repeats a flow tag. ``make formal-top`` fails
a test in which no watched pair left. In the run given under `Running`_ the
tests passed with 335, 102, 462, 775 and 140 watched pairs leaving. Only ``ovf_epochs`` writes
per-generation storage (the bank's visible bits) while lookups of the other
generation are in flight, in 125 cycles (57 of generation 0 and 68 of
generation 1), so the other four check the write
rule only against writes with no lookups to guard. The same checker failed at
once in ``backpressure`` on the faulty meta pipe tap below
(``a_first_once`` and ``a_second_once``).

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

.. list-table::
   :header-rows: 1
   :widths: 41 39

   * - Fault in the copy
     - Result
   * - ``cla_gen`` dispatches a write without
       waiting for ``LIVE[N] = 0``
     - ``f_write_interlock`` and
       ``f_gen_storage`` fail, trace of 8 steps
   * - ``cla_gen`` takes no credit for an
       accepted key
     - ``f_credits`` fails, trace of 7 steps
   * - ``cla_fifo`` reads ahead into a full
       head buffer (``<=`` for ``<``)
     - ``f_order`` fails, trace of 8 steps
   * - ``cla_upd_cpl`` steps its tail pointer
       back (mutant m018)
     - ``f_cpl_slot`` and ``f_cpl_data`` fail
       in ``cpl_entries4``, trace of 11 steps
   * - ``cla_upd_cpl`` steps its queue of
       waiting entries back (mutant m016)
     - ``f_progress`` fails in
       ``cpl_entries4``, trace of 13 steps
   * - ``cla_upd_exec`` executes while halted
       (``!halted_r`` left out of ``run``)
     - ``f_no_alloc_in_error`` fails in
       ``cpl_halt`` at step 8
   * - ``cla_upd_exec`` does not halt on the
       completion unit's write error
     - ``f_halted_in_error`` and
       ``f_no_alloc_in_error`` fail in
       ``cpl_halt`` at step 8
   * - ``cla_ovf``'s greater-than drops the
       equal term of its prefix step
     - ``f_first_wins`` and ``f_best`` fail in
       ``ovf_order``
   * - ``cla_bkt`` encodes the host op's data
       field for a scrub write-back instead
       of the corrected word
     - ``f_scrub_word`` of the watched slot
       fails in ``scrub_bkt_stage1`` at step 8
   * - ``cla_tree`` is ready for a new op in
       the encode state, so a host op can
       enter between a scrub's read and its
       write-back
     - ``f_host_word`` of a child-base word
       fails in ``scrub_tree_level`` at step 5

   * - ``cla_ctr`` does not forward from the
       operation four slots ahead in the copy
       (``forward_far`` tied low)
     - ``f_count`` fails in ``scrub_ctr`` at
       step 12
   * - ``cla_ctr`` does not forward into a scrub,
       which then writes back the word it read
     - ``f_count`` fails in ``scrub_ctr`` at
       step 12
   * - ``cla_ctr`` clears only copy A on a
       clearing ``CTR_RD``
     - ``f_count`` fails in ``scrub_ctr`` at
       step 13, and with
       ``f_count`` left out ``f_stored``
       fails at step 13
   * - ``cla_res_action`` writes back the
       word it read without its correction
     - ``f_scrub_word`` fails in
       ``scrub_action`` at step 10
   * - ``cla_res_action`` applies an access
       in a cycle with a lookup read
     - ``f_host_landed`` fails in
       ``scrub_action`` at step 8
   * - ``cla_ovf`` writes back the slot word
       it read without its correction
     - ``f_scrub_slot`` fails in
       ``scrub_ovf`` at step 7
   * - ``cla_ovf`` writes a corrected slot
       back to every entry, not only the
       one selected
     - ``f_write_owned`` fails in
       ``scrub_ovf`` at step 7

The first, fourth, fifth, seventh and eighth faults also make the
simulation of the SVA forms fail, and so do the nine scrub faults (the
second ``cla_ctr`` fault through the unit's own ``a_base_current``).
Both ``cla_upd_cpl`` faults need four kept completions, since with two
the pointers are one bit wide and a step back is the same as a step forward.

The top-level sets were run the same way, at the depth given:

.. list-table::
   :header-rows: 1
   :widths: 41 39

   * - Fault in the copy
     - Result
   * - ``cla_gen`` dispatches a write without
       waiting for ``LIVE[N] = 0``
     - ``top_write`` at 18 cycles fails in
       frame 10, and ``smtbmc`` names
       ``f_gen0_write``, trace of 11 steps
   * - ``cla_top`` takes the result's flow tag
       one stage early from the meta pipe
     - ``top_order`` at 44 cycles fails in
       frame 39, and the SVA forms fail in
       the ``backpressure`` test

Running
-------

``make formal`` writes each set's log to ``build/formal/<set>.log`` and the
work folders beside it. It needs ``sby``, Yosys with ``read_slang``, Yices
and ABC, and runs the simulation through the simulator named in the tool
make include. ``FORMAL_TIMEOUT`` (900 seconds) bounds each set. A bounded
set reports its depth on its ``PASS`` line, and a cover set the depth within
which it was reached.

``make formal-top`` writes to ``build/formal/top/`` in the same way, with
``FORMAL_TOP_TIMEOUT`` (2,400 seconds) for each set, and runs the five tests
after the proofs. With ``JOBS=2`` it took 15 minutes under a load average of
about 33, so it is not part of ``make formal`` and not run in CI. When
``abc bmc3`` finds a failure there, the trace converter stops on the cut
points and the set ends in ``ERROR``, which counts as a ``FAIL``. To see the
trace, run the task with ``smtbmc yices`` in place of ``abc bmc3`` at a small
depth.
