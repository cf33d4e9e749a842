Synthesis timing
================

We time the full-size default build at the slow corner after synthesis. The
build is ``PROFILE=ipv4`` with 4 trees, 12 node levels, 8 bucket stages and
256 overflow entries, read from ``rtl/cla_ipv4.f``. The fakeram macros enter as
their Liberty cells, so ``rtl/macros.f`` (our simulation models) is not read.
The cells are the ASAP7 RVT libraries at SS in NLDM form, and the clock is
1667 ps (600 MHz), the customer's figure.

Running it
----------

``make synth`` synthesizes the build, writes the netlist and reports to
``build/synth/<build>/`` and prints the summary kept in ``timing.txt`` there.
It fails if either worst setup slack of the summary (below) is negative, if a
report line does not parse, or if a register group of the summary finds no
registers or no timed path. The tools
behind the step and their versions are listed in ``tools/README.rst``.

Constraints
-----------

The constraints are in ``syn/cla_top.sdc``, in picoseconds and femtofarads.

==================  ==========  ==========  ===================================
Ports               Minimum     Maximum     Notes
==================  ==========  ==========  ===================================
``i_clk``           n/a         n/a         clock ``clk``, period 1667 ps
inputs              40 ps       333 ps      driven by ``BUFx2_ASAP7_75t_R``
``i_rst_n``         40 ps       333 ps      cut before placement, see below
outputs             -20 ps      333 ps      2 fF load
==================  ==========  ==========  ===================================

The synchronous reset reaches every register of the block, and its buffer
tree is built only at placement. Before that its paths are meaningless, so the
synthesis step sets ``untimed_reset`` and the constraints then cut the paths
from ``i_rst_n``. Layout leaves the variable unset and times the reset like any
other input. This is the only timing exception. Synthesis does not time hold,
so the minimum delays take effect only in layout.

While it builds the netlist, synthesis also keeps a setup margin of 40 ps
(``setup_margin``, a clock uncertainty that the constraints add when the
synthesis step sets ``build_margin``). Synthesis gives spare time back for
area until its own estimate of the layout just meets the clock, so without
the margin the worst paths of the ideal-clock timing came out a few tens of
picoseconds either side of zero, and a change anywhere in the block could
move one of them below zero ("Build margin" under the results below). The
synthesis step takes the uncertainty off before its reports, so the
ideal-clock figures below time the netlist at 1,667 ps. The layout estimate
is taken with the margin in place, so its slack is what is left beyond the
40 ps.

``syn/cla_top_paths.tcl`` names the register groups that the summary reports
one by one, such as the three cycles of a tree level and of a bucket stage.

Two slack figures
-----------------

The summary gives two worst setup slacks, and they measure different things.

* ``worst_setup_slack_estimate_ps`` comes from the layout estimate of
  synthesis: estimated wires, a clock tree and the buffers that layout will
  add on wide nets.
* ``worst_setup_slack_ideal_ps`` and the per-path slacks come from a timing
  of the netlist as written, with ideal clocks, wires by fan-out and no buffer
  repair. They are pessimistic on nets of high fan-out and are the figures to
  use for comparing paths.

The target is no negative slack by either figure. Until this release
``make synth`` failed only on the layout estimate, and runs with negative
ideal-clock slack passed.

Results
-------

The current RTL was synthesized on three builds: the default build
(``make synth``) and the two builds that hold the paths of the largest
build, described under `Largest builds`_. Build 1 is ``make synth
PROFILE=ipv6 NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16 OVF_ENTRIES=512``
and build 2 is ``make synth PROFILE=min NUM_TREES=8 NODE_STAGES=4
BUCKET_STAGES=2 OVF_ENTRIES=512``. The three ran side by side with
``JOBS=2`` on a machine that also ran our simulations and the layout. The
RTL is that of Release 1.0 with the mends of the readback and ``CTR_RD``
log locations, of ``ECC_CORR_CNT`` and of the bucket unit's stage assertion,
and the build keeps the margin of `Constraints`_.

=========================================  ===========  ===========  ===========
Figure                                     Default      Build 1      Build 2
=========================================  ===========  ===========  ===========
Cells                                      1,357,410    3,652,309    1,393,936
Registers                                  253,775      611,285      281,975
Area (um\ :sup:`2`)                        1,119,555    1,705,615    1,090,449
Worst setup slack, layout estimate         +10 ps       +33 ps       +3 ps
Worst setup slack, ideal clock             +47.0 ps     +37.4 ps     +26.6 ps
Failing endpoints, ideal clock             0            0            0
Wall time                                  10 min       20 min       10 min
Peak memory                                3.8 GB       9.2 GB       3.7 GB
=========================================  ===========  ===========  ===========

All three builds meet the clock by both figures, so ``make synth`` passes on
each. The layout estimate counts the 40 ps margin, so the estimate leaves
that much more at 1,667 ps. The worst path of the default build is cycle 2
of a tree level (from the stored child types through the counts to
``child_low_r``), that of build 1 the same cycle's range flags (from the
base syndrome to ``child_over_r``), and that of build 2 the scrubber's
round-robin pick (``waiting_r`` to ``after_pick_r``), with cycle 2 of a tree
level 0.1 ps behind it.

The worst slack of each register group, with ideal clocks:

=========================================  =========  =========  =========
Group                                      Default    Build 1    Build 2
=========================================  =========  =========  =========
Tree level, cycle 1 (read, syndrome)       +113.8 ps  +124.7 ps  +158.2 ps
Tree level, cycle 2 (correct, count, add)  +47.0 ps   +37.4 ps   +26.7 ps
Tree level, cycle 3 (child select)         +165.1 ps  +115.3 ps  +307.6 ps
Tree leaf                                  +402.5 ps  +586.8 ps  +583.4 ps
Tree access register                       +164.2 ps  +203.9 ps  +374.7 ps
Bucket stage, cycle 1 (read, syndrome)     +257.9 ps  +392.2 ps  +311.3 ps
Bucket stage, cycle 2 (correct, compare)   +435.2 ps  +368.5 ps  +476.4 ps
Bucket stage, cycle 3 (match, merge)       +114.7 ps  +425.7 ps  +294.5 ps
Bucket unit, other                         +114.7 ps  +234.0 ps  +176.9 ps
Command engine, fetch address add          +159.8 ps  +286.0 ps  +171.0 ps
Command engine, completion address adds    +536.2 ps  +417.2 ps  +777.2 ps
Command engine, readback page              +642.3 ps  +575.8 ps  +492.0 ps
Command engine, any                        +159.8 ps  +173.8 ps  +158.5 ps
Key extractor                              +696.2 ps  +386.5 ps  +708.7 ps
Generation unit                            +508.9 ps  +278.5 ps  +470.7 ps
Resolver                                   +145.3 ps  +203.1 ps  +97.6 ps
Overflow bank                              +131.8 ps  +204.4 ps  +168.1 ps
Counters                                   +205.7 ps  +226.9 ps  +187.9 ps
Scrubber                                   +61.5 ps   +456.0 ps  +26.6 ps
Register block                             +98.3 ps   +186.3 ps  +191.1 ps
=========================================  =========  =========  =========

Build margin
  The three mends came to ``make synth`` before the margin. On that netlist
  the default build passed with +0.7 ps with ideal clocks (the scrubber's
  pick) and +1 ps by the estimate, build 1 with +101.1 ps, and build 2
  missed by 15.0 ps at one endpoint, in cycle 2 of a tree level
  (``node_word_r[13]`` to ``child_low_r[23]`` of level 1 of tree 0), a
  path with +62.0 ps in the Release 1.0 run and whose RTL had not changed.
  The first attempt moved the counting of the stored child types into cycle
  1 of the tree level, with 68 more registers a level, and cycle 2 of build
  2 went to +220.8 ps. Build 2 then missed by 19.1 ps in the scrubber's pick
  and by 6.8 ps in the overflow bank's priority tree, units whose RTL had
  not changed either, so the misses followed the spare time rather than
  the logic, and that RTL change was not kept. The second attempt was the
  build margin, which gave the figures above with the RTL as it stands.
  Synthesis is repeatable: two runs of build 2 on the same RTL and
  constraints gave the same netlist figures.

Two paths missed in the runs on the way to the Release 1.0 RTL, and each was
fixed in the RTL at the first attempt.

Tree level child types
  Build 2 missed by 11.6 ps at ``child_low_r[22]`` and ``child_carry_r[7]``
  of level 0 of tree 0, a path that had +117 ps to +146 ps in every earlier
  run of that build. It started at the one-hot syndrome halves of the
  content word, which cycle 2 ANDed into the flips of the child type bits.
  The flips then fed the counts' prefix ORs, which synthesis built as a
  chain of seven AND-OR gates, and the pick of the child's sum. Cycle 1 now
  decodes the flip of each of the 16 type bits into a register of its own
  (``type_flip_r``), so cycle 2 starts from those flops and the stored types.
  The flips are the same function as before (odd parity and the syndrome
  naming the bit). In a run of all three builds on this change, build 2
  went to +45.8 ps and the tree level's cycle 2 to +88.0 ps, and cycle 1,
  which now ends at ``type_flip_r``, kept +116.4 ps.

Readback page
  In that same run, build 1 missed by 39.4 ps at ``page_next_r[51]`` of the
  command engine's executor, which had +527.4 ps in the run before and
  whose RTL had not changed. Synthesis had built the 52-bit increment of the
  readback's page number as one ripple chain of 25 AND and OR gates. The
  executor now adds one with a carry select over three parts of 18, 18 and
  16 bits (``page_after``), where the carries are AND trees of the lower
  parts and only pick between a part and the part plus one. A SAT proof in
  Yosys showed the function equal to the 52-bit increment for every input,
  the assertion ``a_page_next_current`` compares the two in every
  simulation, and the engine's unit tests and the readback tests passed on
  it. The RTL of the tables above has this change.

Synthesis trades spare time for area: its log notes that the clock looks
loose and that it gives slack back for area. The slack of a path after
synthesis therefore depends on what else is in the block, and paths with
ample logic margin come out a few tens of picoseconds from zero. Two runs
of build 2 in this release differed only in the counters, the tree's access
register and the command engine's fetch unit, and between them the
scrubber went from -110.1 ps to +12.0 ps and cycle 2 of a tree level from
+134.5 ps to -11.6 ps. The last two runs of the default build differed only
in the executor's page add, and between them cycle 2 of a tree level went
from +93.4 ps to +23.1 ps. The readback page miss above came the same way.
The build margin of `Constraints`_ now keeps 26.6 ps or more on every
build, but a change anywhere in the block can still move a path by more
than that, so ``make synth`` on all three builds must be run again after
every RTL change.

Scrub report. ``cla_gen`` hands finished scrubs back to the scrubber in
round-robin order over the units. It kept the last reported unit in
``report_last_r`` and found the next one with two ripple chains, which came
to about 30 gates on eight trees and missed by 56.0 ps on build 2 in a run
with the new scrubber pick. It now keeps the units after the last report
as a mask register (``report_after_r``) and finds the first held unit with
a prefix OR of log depth. The order is the same. Synthesized alone at build
2's unit count with a 1,667 ps clock, the generation unit went from
-11.5 ps to +121.3 ps with ideal clocks, and the ``interlock`` proof and
``make test TESTS="unit:gen*"`` passed on it.

Tree access register. A scrub in the fix state of the tree's access
register loads the flags of its write-back (``acc_write_a_r``,
``acc_write_b_r``, ``acc_read_r``, ``acc_inject_r``, ``acc_writeback_r``)
whether or not it writes back. Their enables no longer wait for the
corrected flag, which comes from the read data of the level that
``acc_stage_r`` selects. A run of the default build before this change
missed by 22.0 ps on that path. Without a write-back the scrub returns and
the flags are loaded again by the next operation, so nothing at the ports
changes. ``make test TESTS="unit:tree*"``, the tree's scrub proofs of ``make
formal`` and the top-level list of this release passed on it.

Earlier runs on older RTL are kept in the sections below.

Overflow bank correction
------------------------

Build 1 of `Largest builds`_ missed the clock with ideal clocks at one
endpoint in the first compare cycle of an overflow entry (-34.4 ps). That
cycle corrected the stored slot word with the entry's registered syndrome and
then compared the corrected fields with the key, so the syndrome decode, the
flip of one bit and a 128-bit masked compare ran in series.

Each entry now keeps a corrected copy of its slot word (``slot_r``), together
with the corrected and uncorrectable flags and the syndrome that it reports.
At every edge the copy loads the correction of the stored word. With a
write it loads the corrected form of the write bus instead, which the bank
works out once for all entries. The write select is the last gate ahead of
the copy, so the entry's write enable, which has hundreds of loads, stays off
the syndrome tree. The compare cycle starts from the copy and holds only the
compare, as the bucket stages do. The correction runs in the cycle before,
in step with the stored word, so the lookup pipeline keeps its length and
``LATENCY`` is the same on every build. The entry's syndrome register and the
check of it against the stored word are gone.

One behaviour at the ports changes, and section "Overflow bank" of the
interface specification now says so. Before, a key that met an entry in the
cycle of a flop upset got the fail-closed result, because the registered
syndrome no longer fitted the word. The copy holds the word as it was at the
last edge, so such a key now gets the result of the word from before the
upset, and every later key sees the corrected word, as before. The unit test
``ovf_ecc`` expects this, and on the previous RTL it fails at exactly the
four keys that meet an upset.

The copy costs registers. Each entry gains the data bits of a slot word, two
flags and an 8-bit syndrome and loses its syndrome register (54 bits in
``ipv6``, 32 in ``ipv4``), which is 354 registers per entry in build 1 and
228 in the default build.

The runs below are ``make synth`` with ``JOBS=3``, one at a time, on the RTL
of this change. "Before" is the last earlier run of each build. For build 1
that is the run of `Largest builds`_, made with the scrubber that was later
taken back out, so its scrubber figure is not one of the release RTL. For
the default build it is the run on the release RTL. Build 2 has no run on
the release RTL, because its last runs were made with that scrubber. Its run
on this RTL is given after the tables. Build 1 is ``make synth
PROFILE=ipv6 NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16 OVF_ENTRIES=512``
and the default build is ``make synth``.

=========================================  ======================  ======================  ======================  ======================
Figure                                     Build 1, before         Build 1                 Default, before         Default
=========================================  ======================  ======================  ======================  ======================
Cells                                      2,897,494               3,640,260               1,171,134               1,355,550
Registers                                  429,693                 610,968                 202,496                 253,185
Area                                       1,623,106 um\ :sup:`2`  1,704,982 um\ :sup:`2`  not kept                1,119,044 um\ :sup:`2`
Worst setup slack, layout estimate         +61 ps                  +65 ps                  +22 ps                  +50 ps
Worst setup slack, ideal clock             -34.4 ps                +24.6 ps                +46.9 ps                +82.7 ps
Total negative slack, ideal clock          -34.4 ps                0 ps                    0 ps                    0 ps
Failing endpoints, ideal clock             1                       0                       0                       0
Processor time                             2,288 s                 1,521 s                 not kept                699 s
Wall time                                  40 min                  75 min                  15 min                  48 min
Peak memory                                9.1 GB                  9.4 GB                  not kept                4.4 GB
=========================================  ======================  ======================  ======================  ======================

The worst slack of each register group, with ideal clocks:

=========================================  ===========  ===========  ===========  ===========
Group                                      Build 1,     Build 1      Default,     Default
                                           before                    before
=========================================  ===========  ===========  ===========  ===========
Tree level, cycle 1 (read, syndrome)       +165.0 ps    +339.1 ps    +46.9 ps     +105.6 ps
Tree level, cycle 2 (correct, count, add)  +133.2 ps    +24.6 ps                  +128.6 ps
Tree level, cycle 3 (child select)         +104.9 ps    +78.0 ps                  +284.9 ps
Tree leaf                                  +489.6 ps    +601.8 ps                 +533.3 ps
Tree access register                       +293.4 ps    +323.9 ps                 +240.3 ps
Bucket stage, cycle 1 (read, syndrome)     +303.6 ps    +388.8 ps                 +231.5 ps
Bucket stage, cycle 2 (correct, compare)   +413.4 ps    +436.6 ps                 +446.4 ps
Bucket stage, cycle 3 (match, merge)       +245.8 ps    +296.7 ps                 +151.0 ps
Bucket unit, other                         +143.0 ps    +158.1 ps    +124.4 ps    +151.0 ps
Command engine, fetch address add          +190.5 ps    +257.4 ps                 +206.7 ps
Command engine, completion address adds    +270.8 ps    +538.8 ps                 +225.4 ps
Command engine, readback page              +639.6 ps    +496.2 ps                 +614.5 ps
Command engine, any                        +178.0 ps    +203.6 ps                 +103.1 ps
Key extractor                              +290.4 ps    +356.5 ps                 +669.0 ps
Generation unit                            +332.1 ps    +521.4 ps                 +460.1 ps
Resolver                                   +208.4 ps    +303.3 ps                 +177.3 ps
Overflow bank                              -34.4 ps     +187.6 ps    +233.2 ps    +129.7 ps
Counters                                   +222.9 ps    +229.0 ps                 +214.8 ps
Scrubber                                   +357.9 ps    +237.5 ps    +199.9 ps    +226.4 ps
Register block                             +116.0 ps    +180.5 ps                 +82.7 ps
=========================================  ===========  ===========  ===========  ===========

An empty field was not kept from that run.

Both builds meet the clock by both figures, with no failing endpoint. In
build 1 the bank's worst path is now the compare itself, from ``slot_r`` of
entry 95 to ``equal_r`` of a 128-bit masked field (+187.6 ps), where the
corrected bit used to add the decode and one XOR. The worst path of build 1
is in cycle 2 of a tree level (+24.6 ps, level 11, from the base word's
syndrome to ``child_over_r``), whose RTL did not change and which had
+133.2 ps in the run before. That is the run-to-run spread described under
`Tree level paths`_. In the default build the bank's worst path is the
correction into the copy (``slot_word_r`` to ``slot_r``, +129.7 ps), which
synthesis built as a chain of full adders for the syndrome, and its worst
path overall is in the register block's event counts (+82.7 ps).

The copy raised the register count of build 1 by 181,275 and its cells by
26%, and those of the default build by 50,689 registers and 16% of the
cells. The area of build 1 grew by 5%. The wall times are of a machine whose
load average stayed near 20.

Build 2 (``make synth PROFILE=min NUM_TREES=8 NODE_STAGES=4
BUCKET_STAGES=2 OVF_ENTRIES=512``) on this RTL misses the clock with ideal
clocks by 239.6 ps at 69 endpoints (total -4,675.1 ps), and ``make synth``
fails on it. Every failing endpoint is in the scrubber, from
``last_grant_r`` to ``out_r``, ``waiting_r`` and ``out_unit_r``, through the
round-robin pick over the 19 units, a chain of some 25 gates that ends on a
net of 58 loads. It is the pick written as loops, the form at which attempt
1 under Scrubber step in `Largest builds`_ also missed and which the
scrubber taken back out had replaced with a prefix OR. With this same
scrubber, the two runs of build 2 in the round before had -4.2 ps and
+108.4 ps in the group. No path of the bank fails, but its worst path, the
correction into the copy (``slot_word_r`` to ``slot_r`` of entry 182), has
only +42.3 ps, where the bank group had +296.3 ps in attempt 2 of the round
before. The layout estimate meets the clock (+6 ps).
The build has 1,386,547 cells, 281,360 registers and an area of
1,089,815 um\ :sup:`2`, and the run took 614 s of processor time and
25 minutes of wall time at a peak of 4.0 GB. The scrubber's RTL was not
changed in that round. The pick has since been rebuilt, as described
under `Scrubber pick`_.

These checks passed on the RTL of this change:

* ``make test TESTS="unit:ovf ovf_* ecc_lookup_* four_rule latency
  random_lookup"`` on the default build, 15 tests, with ``latency`` at 64
  cycles;
* ``make test PROFILE=min NUM_TREES=1 NODE_STAGES=4 BUCKET_STAGES=2
  OVF_ENTRIES=8 TESTS="unit:ovf ovf_directed four_rule latency"``, 8 of 9
  tests. ``ovf_directed`` fails its first check there, because it needs
  four bucket stages, and it passed on the same build with
  ``BUCKET_STAGES=4``;
* ``make test NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16 TESTS=latency``,
  ``latency`` at 96 cycles against the limit of 125;
* ``make formal``, 11 of 11, with the record compare proof (``ovf_order``)
  unchanged, because the inputs of the record compare did not change;
* ``make mutants MUTANT_UNITS=ovf``, whose three rows moved with their lines
  (m027 killed by ``ovf_random``, m026 and m028 proved equivalent at 4
  entries);
* ``make lint-build PROFILE=ipv6 NUM_TREES=8`` with the lint waivers
  unchanged, and ``make elab``.

The rest of ``make test``, ``make lint`` on the other shipped builds,
``make coverage`` and ``make pnr`` were not run on this change.

Scrubber pick
-------------

The scrubber's walkers, one per table unit, share one path to ``cla_gen``,
and a round-robin pick over the units decides which walker's word goes
next. Build 2 has 19 units, the most of any build, so the pick is arranged
to end on a few registers and to put no wide enable behind it.

We make the pick one cycle ahead, from the walkers' registers, into a
one-hot register (``pick_r``). In every cycle two next picks are worked out
side by side, one for a cycle in which the held pick loads and one for a
cycle in which it does not, and ``load`` only selects between them. A
loaded pick leaves its unit out of the next one, which starts above it.
Each outcome finds its winner with one prefix OR over the bids above the
turn, followed by every bid again from unit 0. The same prefix OR gives the
units that come ahead of the winner.

A walker whose scrub returns uncancelled counts as a bid in the cycle of
the return, so the round trip of a scrub keeps its length. The return does
not go through the prefix OR. It takes the pick over only if no waiting
walker comes before it in turn, which is a compare of the returned unit
with the units ahead of each outcome's winner. A walker whose scrub was
cancelled bids again from the next cycle.

A loaded pick enters an output queue of two entries, and its word is
selected from ``word_r`` by ``pick_r`` at that point. ``load`` needs a free
entry at the start of the cycle, so it depends on registers only. The
second entry keeps one offer per cycle going while the head waits for
``i_scrub_ready``, which reaches only the read side of the queue. The
spacing of ``INTERVAL`` is kept between offers, and an entry still queued
when ``ENABLE`` is cleared is offered only after it is set again.

Every walker keeps its next word in a register and wraps to its first word
after its last one, so a return only selects which ``word_r`` loads. The
walkers have therefore already wrapped when the pass ends, and the pass end
sets the ``waiting_r`` bits only. For example, a tree walker that returns
``ROOT[t][1]`` uncancelled loads ``NODE`` level 0, index 0 into ``word_r``
and stays idle until the pass end.

=====================  ======================================================
Register               Contents
=====================  ======================================================
``pick_r``             Walker that loads next, one-hot, or zero
``after_pick_r``       Units above ``pick_r``, the turn once it has loaded
``after_load_r``       Units above the last loaded pick, the turn until then
``step_r``             Next word of each walker, the first after the last
``count_r``            Entries in the output queue, 0 to 2
``read_ptr_r``         Queue entry offered to ``cla_gen``
``out_valid_r``        Offer valid, set no earlier than ``INTERVAL`` cycles
                       after the last issue
``hold_r``             Cycles left before the next offer
``pass_end_r``         Pass end, drives ``o_pass`` and restarts the walkers,
                       never set in the cycle of a restart
=====================  ======================================================

Assertions in ``cla_ecc`` check that ``pick_r`` is one-hot or zero and
belongs to a waiting walker, that ``count_r`` stays within 0 to 2 and
equals the loads minus the issues since reset, that no offer comes closer
than ``INTERVAL`` cycles after the last issue, and that every ``step_r``
holds the next word of its walker.

Changes at the ports
~~~~~~~~~~~~~~~~~~~~

The order of words within each unit, one scrub in flight per unit, the
cancel rule, the spacing of two offers by ``INTERVAL``, the pass count and
the pass pulse are as before, and so is ``SCRUB_POS`` while a scrub is
offered. Three timings change. A cancelled scrub is offered again one cycle
later than before, because its walker bids only from the next cycle, and
the restart at the end of a pass takes two cycles more. When nothing is
queued, ``SCRUB_POS`` moves to the next pick one cycle later than before.
The pass times are unchanged, so the figures of section "Scrubbing" of the
interface specification still hold. ``make test TESTS="unit:ecc*"``
measures 192,625 cycles for a pass with no keys and 2,454,940 cycles with
keys in 119 of 120 cycles, as on the previous RTL.

History
~~~~~~~

The earlier pick ran from ``last_grant_r`` through two chains of single
bits into the output register, and its enable (``load``, 58 loads) also
took ``i_scrub_ready``. On build 2 it missed the clock by 239.6 ps (see
`Overflow bank correction`_). A first attempt replaced the chains with a
prefix OR (Scrubber step under `Largest builds`_). It passed build 2 but
failed the default build from ``waiting_r`` to ``word_r``, through a pass
end that reloaded the word of every walker, and was taken back out. The
present form is the second attempt. An earlier run of it met the clock on
build 2 (+75.3 ps with ideal clocks, the scrubber +218.3 ps), but the
default build then missed by 119.3 ps at 192 endpoints of the command
engine (``wait_head_r`` of the completion unit to ``entry_cpl_r``), a path
that the change does not touch. The default build has not been synthesized
with the present RTL.

Results
~~~~~~~

We ran ``make synth PROFILE=min NUM_TREES=8 NODE_STAGES=4 BUCKET_STAGES=2
OVF_ENTRIES=512 JOBS=2`` once on the present RTL, on a machine shared with
other jobs.

=========================================  ======================
Figure                                     Build 2
=========================================  ======================
Cells                                      1,391,763
Registers                                  281,684
Area                                       1,090,352 um\ :sup:`2`
Worst setup slack, layout estimate         +29 ps
Worst setup slack, ideal clock             -56.0 ps
Total negative slack, ideal clock          -1,042.8 ps
Failing endpoints, ideal clock             20
Scrubber group, ideal clock                +182.3 ps
Processor time                             721 s
Wall time                                  23 min
Peak memory                                3.7 GB
=========================================  ======================

No failing path is in the scrubber. Its worst path runs from
``o_scrub_done_valid`` of ``cla_gen`` to ``pick_r`` (+182.3 ps), which is a
return taking the pick, and no path from ``last_grant_r`` or ``load`` is
left. All 20 failing endpoints are in the generation unit, from
``report_last_r`` of its scrub report pick back to ``report_last_r`` (down
to -56.0 ps) and to ``o_scrub_done`` (-22.0 ps). That is the round robin
by which ``cla_gen`` hands back finished scrubs, a chain of some 30 gates
that this change does not touch. It had +75.3 ps in the earlier run of
build 2. ``make synth`` on build 2 therefore still fails, now on that path,
until it gets the same treatment as the scrubber's pick.

These checks pass on the present RTL:

* ``make test TESTS="unit:ecc*"``, 6 tests, with the pass times given
  above;
* ``make test TESTS="ecc_scrub_words ecc_scrub_words_early
  ecc_scrub_rate_short ecc_scrub_reset ecc_scrub_race_early
  ecc_scrub_part_early scrub_action_race_short scrub_host_race*
  ctr_scrub* ecc_burst four_rule latency"`` on the default build, 13
  tests, with ``latency`` at 64 cycles and ``ecc_scrub_rate_short`` at 0
  stalls and 0 result bubbles;
* ``make lint-build`` on the default build and on build 2, and
  ``make elab``;
* ``MUTANT_UNITS=ecc make mutants``, whose two rows (m029 and m030) moved
  with their lines and are killed by ``ecc_walk``.

``make formal`` was not run, because none of its sets reads the scrubber.
The long scrub tests, the rest of ``make test``, ``make coverage``,
``make pnr`` and ``make synth`` on the default build and on build 1 were
not run on this change.

Largest builds
--------------

The largest corner build (``PROFILE=ipv6 NUM_TREES=8 NODE_STAGES=20
BUCKET_STAGES=16 OVF_ENTRIES=512``) would not fit in the memory of this
machine, so we time its paths in two smaller builds that hold them between
them. A tree level depends only on the key and the number of levels, so
build 1 has exactly the tree levels of the largest build. Its bank has the
same entries at the full key width, and its bucket stages have the same
compares with eight times as many macro rows. Build 2 has the resolver, the
bank and the access bus at their full size, with the narrow key of ``min``.

=====  ====================================================  =====================================================
Build  Command                                               Paths of the largest build
=====  ====================================================  =====================================================
1      ``make synth PROFILE=ipv6 NUM_TREES=1                 128-bit field compares, 20 tree levels, 16 bucket
       NODE_STAGES=20 BUCKET_STAGES=16 OVF_ENTRIES=512``     stages, 512 bank entries at the full key width
2      ``make synth PROFILE=min NUM_TREES=8 NODE_STAGES=4    the resolver over eight trees and the bank, the
       BUCKET_STAGES=2 OVF_ENTRIES=512``                     access bus and scrub returns of all 19 units
=====  ====================================================  =====================================================

The last round of runs, on the RTL after the tree changes described below
under Tree paths of build 1, left two failures: the overflow bank of build 1
(-115.5 ps) and the bucket unit of build 2 (-1,403.2 ps), with the scrubber of
build 2 between -4.2 ps and +108.4 ps from one run to the next. We then
changed the bank, the bucket unit, the RAM wrapper and the scrubber, as
described below, and ran build 2 twice and build 1 once on the new RTL, all
with ``JOBS=3``. Build 1 ran on the RTL of the second attempt of build 2.
"Before" is the last run of the previous round. Our processor times are user
plus system time, and the machine's load average stayed between 18 and 36
during these runs.

=========================================  ======================  ======================  ======================  ======================  ======================
Figure                                     Build 1, before         Build 1, after          Build 2, before         Build 2, attempt 1      Build 2, attempt 2
=========================================  ======================  ======================  ======================  ======================  ======================
Cells                                      2,897,289               2,897,494               1,167,830               1,175,234               1,175,697
Registers                                  427,972                 429,693                 222,804                 224,429                 224,429
Area                                       1,623,070 um\ :sup:`2`  1,623,106 um\ :sup:`2`  1,063,941 um\ :sup:`2`  1,065,130 um\ :sup:`2`  1,065,180 um\ :sup:`2`
Worst setup slack, layout estimate         +48 ps                  +61 ps                  +25 ps                  +30 ps                  +31 ps
Worst setup slack, ideal clock             -115.5 ps               -34.4 ps                -1,403.2 ps             -1,524.8 ps             +8.9 ps
Total negative slack, ideal clock          -49,713.3 ps            -34.4 ps                -4,292,215.5 ps         -3,770,296.1 ps         0 ps
Failing endpoints, ideal clock             456                     1                       7,104                   7,153                   0
Processor time                             1,231 s                 2,288 s                 579 s                   1,040 s                 1,000 s
Wall time                                  27 min                  40 min                  15 min                  42 min                  36 min
Peak memory                                9.1 GB                  9.1 GB                  3.8 GB                  3.8 GB                  4.0 GB
=========================================  ======================  ======================  ======================  ======================  ======================

The worst slack of each register group, with ideal clocks:

=========================================  ===========  ===========  ===========  ===========  ===========
Group                                      Build 1,     Build 1,     Build 2,     Build 2,     Build 2,
                                           before       after        before       attempt 1    attempt 2
=========================================  ===========  ===========  ===========  ===========  ===========
Tree level, cycle 1 (read, syndrome)       +136.6 ps    +165.0 ps    +128.8 ps    +147.5 ps    +165.6 ps
Tree level, cycle 2 (correct, count, add)  +91.4 ps     +133.2 ps    +119.4 ps    +89.7 ps     +68.7 ps
Tree level, cycle 3 (child select)         +211.3 ps    +104.9 ps    +275.3 ps    +341.9 ps    +302.9 ps
Tree leaf                                  +573.8 ps    +489.6 ps    +391.3 ps    +569.1 ps    +551.0 ps
Tree access register                       +385.8 ps    +293.4 ps    +420.2 ps    +132.4 ps    +227.3 ps
Bucket stage, cycle 1 (read, syndrome)     +331.3 ps    +303.6 ps    +318.9 ps    +307.6 ps    +344.6 ps
Bucket stage, cycle 2 (correct, compare)   +473.1 ps    +413.4 ps    +374.7 ps    +365.3 ps    +389.7 ps
Bucket stage, cycle 3 (match, merge)       +291.9 ps    +245.8 ps    +381.0 ps    +269.7 ps    +342.2 ps
Bucket unit, other                         +111.0 ps    +143.0 ps    -1,403.2 ps  -1,524.8 ps  +214.1 ps
Command engine, fetch address add          +231.3 ps    +190.5 ps    +123.2 ps    +216.4 ps    +208.4 ps
Command engine, completion address adds    +184.9 ps    +270.8 ps    +116.7 ps    +136.5 ps    +421.1 ps
Command engine, readback page              +533.5 ps    +639.6 ps    +386.5 ps    +658.9 ps    +682.5 ps
Command engine, any                        +20.6 ps     +178.0 ps    +0.9 ps      +100.9 ps    +8.9 ps
Key extractor                              +260.8 ps    +290.4 ps    +707.9 ps    +734.1 ps    +700.2 ps
Generation unit                            +591.4 ps    +332.1 ps    +211.5 ps    +242.7 ps    +114.4 ps
Resolver                                   +279.9 ps    +208.4 ps    +201.3 ps    +144.5 ps    +149.5 ps
Overflow bank                              -115.5 ps    -34.4 ps     +258.0 ps    +261.5 ps    +296.3 ps
Counters                                   +228.7 ps    +222.9 ps    +225.5 ps    +230.7 ps    +222.2 ps
Scrubber                                   +60.3 ps     +357.9 ps    +108.4 ps    -75.5 ps     +175.6 ps
Register block                             +161.2 ps    +116.0 ps    +151.7 ps    +181.4 ps    +108.7 ps
=========================================  ===========  ===========  ===========  ===========  ===========

Build 2 now meets the clock by both figures, and its worst path is in the
command engine (``wait_head_r`` to ``entry_cpl_r`` of the completion unit,
+8.9 ps), which this round did not touch. Build 1 meets the clock by the
layout estimate (+61 ps) and misses it with ideal clocks at one endpoint of
the bank (-34.4 ps), described under What still missed below. Every other
group of build 1 meets the clock.

Tree paths of build 1
  Before the tree changes of the last round, every failing path of build 1
  was in the tree, in two places, and no run since has a failing path in the
  tree. These changes came before the runs in the tables above.

  The access node word (-217.2 ps, one endpoint). One ``acc_node_word_r``
  fed the node RAM of every level and its own hold, some 39 loads on one
  small inverter. The base word had the same fault at 12 levels and got a
  register per level then (see `Command engine and tree access paths`_). The
  node word now gets the same, ``level_node_word_r``, loaded only for an op
  at its level. Build 1 has 8,502 more registers after the changes, nearly
  all of them these.

  Cycle 3 of a tree level (-33.6 ps, 28 endpoints, all at the address pins
  of the next level's base RAMs). With 128-bit fields each cut compares four
  chunks, and cycle 3 chained the chunk flags ahead of the child decode and
  select. The index bit at the end then drove 18 loads through one small
  gate, about 550 ps of the path. Cycle 2 now merges the chunk flags as a
  tree of pairs, the same way as the bits of a compare, and registers one
  flag per cut (``cut_gt_r``), so cycle 3 starts at the decode. Builds whose
  widest field fits one chunk (``ipv4`` and ``min``) still register the
  child number one-hot in cycle 2. Eight of the endpoints (down to -6.0 ps)
  ran from ``node_fail_r``, which reached the index through the kind of every
  child. The index is now the picked child's index under one mask flag, and
  ``node_fail_r`` enters at the mask, the last gate before the fan-out. An
  assertion checks the flag against the kind.

  Latency and every value at the ports are unchanged. The test ``latency``
  measures 96 cycles at 20 levels and 16 stages, both on build 1 and with
  ``make test NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16 TESTS=latency``,
  against a limit of 125.

Overflow bank write enables
  In the last run of build 1, 453 of the 456 failing endpoints ran from
  ``select_r`` of one entry to the write enables of its stored word. The
  inverted select of entry 372 drove 140 loads of the read mux through one
  small inverter (808 ps), and behind it the write enable of the entry
  reached some 450 flops. Every entry now has its own write enable registers
  (``write_slot_r`` and ``write_vis_r`` in ``g_entry``), loaded one cycle
  ahead of the write from the decoded op index, from the next step of the
  clear walk, or from the correction flags in the scrub's check cycle.
  ``select_r`` now drives only the read mux. The enables take exactly the
  cycles and values of the old select-and-step product, and assertions in
  the bank check that an entry writes only while it is selected and only in
  a write step or the clear. Each entry gains three registers. In build 1 no
  path from ``select_r`` or from the write enables is among the failing
  endpoints any more.

Bucket stage RAM pins
  The first two changes below went into attempt 1 of build 2. Its paths
  from ``clearing_r`` and ``acc_to_vis_r`` were gone, but those from the
  leaf's output got worse (-1,524.8 ps, 192 ``read_row_r`` endpoints),
  and 6,144 macro address pins of the stage RAMs still missed, by up to
  -616.7 ps from the leaf and -405.4 ps from the stage's own ``select_line``
  register. The reports show why. Synthesis joins the equal valid registers
  of the eight leaves, so one of them reaches all eight bucket units, and in
  each stage RAM one ``AO21x1`` drove the write enable of all 48 macros
  (262 fF, 1,701 ps). The address bits had the same 48 loads. With ideal
  clocks no buffers are added on such a net, so even a register with one
  multiplexer behind it missed at the address pins. The changes are these:

  * Each stage RAM and each visibility RAM has its own address register for
    the clear and the access (``other_addr_r``). It steps with the clear
    counter and then loads the op's index only for an op that reaches that
    RAM, so synthesis cannot join the copies. ``clearing_r`` now reaches
    only the chip select and write enable of each RAM.
  * The address select and the free-cycle rule at B0 take the lookup's raw
    ``valid``, ``hit`` and mask bits. The bucket range check and the error
    flag stay in the chip select and in the stage's select line. A lookup
    that carries an error or a bucket out of range (only the unit testbench
    makes the second, because the leaf already turns it into an error) then
    keeps an access off the RAM for one cycle without reading it. Each op
    also keeps one flag per stage RAM that it touches, so the rule no longer
    selects the stage's read flag by ``acc_stage_r``.
  * The RAM wrapper can give every macro row its own address and write
    enable, each masked by the row's decode (parameter ``ROW_GATES``, set by
    the bucket stages only). The copies differ, so they stay apart, and each
    drives the four macros of its row. A macro ignores both pins while its
    chip select is low.

  Attempt 2 has no failing path in the bucket unit, whose worst group path
  is now +214.1 ps, from the joined leaf valid to a read row of a visibility
  RAM.

Scrubber step
  The unit number of ``o_scrub_done`` was decoded over 19 units to select
  that unit's word, and the next word was worked out from it and written back
  to ``word_r``. Every walker now works out its own next word from its own
  ``word_r``, and the decode only picks which register loads. The select of
  the done's word stays for the log. Attempt 1 then missed the clock in the
  round-robin pick instead (-75.5 ps, ``last_grant_r`` back to itself, 49
  endpoints). Written as loops, the pick ran two chains of single bits: the
  units after the last grant, and then the first request among them. The pick
  and the mask for the next round now come from one prefix OR of log depth,
  and the register keeps the mask (``after_grant_r``) instead of the last
  grant. Attempt 2 has +175.6 ps in the scrubber. Both steps were taken
  back out (see Default build and the scrubber below). A second attempt is
  described under `Scrubber pick`_.

Ports, latency and tests
  No port, latency or value at a port changed, so the specification is
  unchanged. The only change that a testbench can see is the one-cycle wait
  of an access behind a lookup that carries an error. On the final RTL,
  ``make test TESTS="unit:bkt* unit:ecc* unit:common*"`` passes (14 tests),
  as do the six bank unit tests (``TESTS="unit:ovf*"``), ``make lint`` on the
  four shipped builds and the bank's ordering proof of ``make formal``, run
  alone. The short top-level list passes on the final
  RTL (``make test TESTS="four_rule random_lookup latency ovf_directed
  ovf_range ecc_scrub_words scrub_host_race_seed90 host_write_rate
  ecc_burst"``, 9 tests), with ``latency`` at 64 cycles, and ``make test
  NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16 TESTS=latency`` measures 96
  cycles against the limit of 125. A run of 13 top-level tests, which added
  ``ovf_epochs``, ``ovf_ecc_inject``, ``ecc_scrub_race`` and
  ``scrub_host_race``, passed on the RTL of attempt 1. The mutant rows of
  the three units (``MUTANT_UNITS=bkt,ovf,ecc make mutants``) give 6 killed
  and 2 proved equivalent, as before.

What still missed
  Build 1 missed the clock with ideal clocks at one endpoint, in the first
  compare cycle of bank entry 220 (-34.4 ps). The path ran from the entry's
  ``syndrome_r`` through the correction of one stored bit into the masked
  compare of a 128-bit field, ending at ``equal_r`` of ``u_match``. The same
  path of eleven other entries had between +27.8 ps and +102.9 ps. This
  cycle held correction and a wide compare in series, the one place where
  the bank departed from the timing rules of the architecture. The path is
  closed by the correction stage described under
  `Overflow bank correction`_.

Default build and the scrubber
  ``make synth`` on the default build with all of this round's changes
  missed the clock with ideal clocks by 170.8 ps at 45 endpoints, every one
  of them in the scrubber, from ``waiting_r`` of unit 7 to ``word_r`` of
  units 0 and 1. The same build had met the clock with the scrubber of the
  previous release (+71.7 ps overall). We therefore took both scrubber steps
  above back out, so the release has the previous scrubber, and left the
  bank, bucket unit and RAM wrapper changes in. Build 2 was timed with the
  changed scrubber. With the previous one, its scrubber group had -4.2 ps
  and +108.4 ps in the two runs of the previous round, so the scrubber
  figures of build 2 above do not hold for the release.
  ``make synth`` on the default build with the release RTL (the bank,
  bucket unit and RAM wrapper changes, the previous scrubber) then passed:
  +46.9 ps with ideal clocks (worst group cycle 1 of a tree level, 0 failing
  endpoints), +22 ps by the layout estimate, 1,171,134 cells and 202,496
  registers, in 15 minutes of wall time with ``JOBS=3``. The scrubber group
  had +199.9 ps, the bucket unit +124.4 ps and the overflow bank +233.2 ps.


A run of build 1 with 8 bank entries on the RTL after the tree changes (``make
synth PROFILE=ipv6 NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16
OVF_ENTRIES=8``) met the clock in the tree access register (+206.3 ps) and
in cycle 3 (+76.6 ps), but missed it with ideal clocks in four groups that
met in both full runs of build 1: the register block (-100.6 ps), the bucket
unit (-68.2 ps), the command engine (-47.2 ps) and cycle 2 of a tree level
(-9.7 ps, level 16). Three of these paths pass a net of 16 to 60 loads on
one small gate, and the command engine's is a chain of some 30 gates into the
executor's page sum. With ideal clocks and no buffer repair, such nets move a
group's slack by 100 ps or more from one run to the next, while the layout
estimate of every run stayed between +8 ps and +52 ps.


Command engine and tree access paths
------------------------------------

``make synth`` on the default build with the RTL as it stood before these
changes, ``cla_gen`` included, gave exactly the figures of the run that the
previous release reported: 1,142,028 cells, a layout estimate of +12 ps, and
-40.8 ps with ideal clocks at 46 endpoints (total -514.3 ps). Every other
group met the clock. The failing paths were these:

* Command engine (-40.8 ps, 8 endpoints). ``hdr_r`` of the executor to
  ``entry_page_next_r`` of the completion unit. The queue added one to the
  page of the readback address as it stored an entry, and synthesis built
  the 52-bit increment as a chain of some 20 gates behind the executor's
  header register.
* Tree (-7.4 ps, 36 endpoints). ``clear_cs_r`` of level 11 to the write data
  of the base RAM macros of levels 3 to 11. Levels 3 and up have one depth,
  so synthesis merged their clear selects into one register, which then
  drove the zero select of every data pin of nine levels.
* Tree (-3.6 ps, 2 endpoints). ``acc_table_r`` to ``acc_data_b_r``. A scrub
  loaded its read data only when the read was corrected, and the corrected
  flag came from the return select of every level and table.

We changed the RTL of each path. No latency and no value at a port changed,
so the specification is unchanged.

Page after a readback block
  The executor adds one to the page of the readback address in its check
  step, the cycle after it takes the descriptor, and hands the sum to the
  completion queue with the reservation. The header does not change until
  the descriptor executes, and an assertion checks the sum there. The queue
  only stores it.

Clear data of the tree levels
  The tree resets its level access words to zero, and they stay zero until
  the clear is done, because no op reaches the tree before then. The levels
  write the words as they are during the clear, with no select in front of
  the data pins, and an assertion in each level checks that the words are
  zero whenever it clears. In attempt 1 the shared base word register then
  drove some 40 macro pins and its own hold through one small inverter
  (-217.2 ps at all 148 bits of the four trees). Since attempt 2 every level
  keeps its own base word, loaded only for an op at that level, so each
  register drives the pins of one level. That adds 37 registers per level.
  The node word stays shared. It reaches one RAM per level and met the
  clock in attempt 1.

Scrub data
  A scrub now takes its read data into ``acc_data_a_r`` and
  ``acc_data_b_r`` in the fix state whether or not it writes it back, so the
  corrected flag no longer enables the data bits. Without a write-back the
  data is not used again.

=========================================  ============  ============  ============
Figure                                     Before        Attempt 1     Attempt 2
=========================================  ============  ============  ============
Worst setup slack, ideal clock             -40.8 ps      -217.2 ps     +68.7 ps
Total negative slack, ideal clock          -514.3 ps     -27,178.9 ps  0 ps
Failing endpoints, ideal clock             46            148           0
Layout estimate                            +12 ps        +24 ps        +8 ps
Cells                                      1,142,028     1,141,178     1,146,825
Registers                                  193,368       193,484       195,334
Command engine, any                        -40.8 ps      +111.3 ps     +72.0 ps
Resolver                                   +32.3 ps      +146.4 ps     +68.7 ps
Tree level, cycle 3                        +63.5 ps      +53.8 ps      +108.3 ps
=========================================  ============  ============  ============

All three columns are ``make synth`` on the default build. Attempt 1 held the
page sum in the check step, the zero access words and the scrub data. Attempt
2 added the base word of each level.

Overflow bank compare
---------------------

In attempt 3 of the changes below (-63.8 ps), with ideal clocks and no buffer repair,
44 endpoints of one group missed it,
all bits of ``best_r`` in pair 104 of the overflow bank, from the rule id of
entry 208. Synthesis had built the compare of the two records as a ripple
chain of some 15 gates (about 860 ps), and the select reached 45 loads
through one small inverter (about 340 ps).

The overflow bank now compares the high half (``prio``) and the low half
(``rule_id``) of the two records in parallel, each as a prefix tree like the
endpoint compares of the tree levels, and the hit flags join only in the last
gates of the select. The tie rule is unchanged. A second run of ``make synth``
with this change puts the overflow bank at +209.6 ps, and its worst path is
now the entry's first compare cycle (``slot_word_r`` to ``candidate_r``), so
no ``best_r`` path is within 209 ps of the clock. We did not copy the select
per part of the record. In a synthesis of one pair on its own, the copies
were merged into one net and the cell count did not change.

Register block and tree level paths
-----------------------------------

The run before these changes, of ``make synth`` on the same build, missed
the clock by 90.1 ps with ideal clocks, at 82 endpoints (total -2,981.6 ps,
layout estimate +10 ps). We changed the RTL of each path and kept every
latency and every value that the ports show, cycle for cycle. Three attempts
were run, and the table at the end of this section gives all three.

Register block counts
  The saturating counts (``ECC_CORR_CNT``, ``ECC_UNCORR_CNT``, ``SCRUB_PASS``
  and the 18 per-table counts) are now instances of ``cla_csr_count``. Only
  the low 4 bits add in the cycle. The 28 bits above flip with the carry out
  of the low bits, through a mask and an all-ones flag that registers work
  out from the count of the cycle before. The mask is current whenever a
  carry comes, because a carry leaves at most 2 in the low bits and a clear
  at most 3, and at three events a cycle the low bits need at least four
  cycles to carry again. An assertion checks it. The loop is now the 4-bit
  add, the fan-out of the carry and one XOR. Before, the saturation select of
  a 32-bit count waited for an AND of all its bits, which synthesis built as
  a chain of some 20 gates.

Register block read select
  A read is decoded into one-hot selects when it is taken: one per register
  of the first 47 words, one per per-table count and one for the profile
  range. The cycle that reads then only gates and ORs the values. Before, the
  registered word address fanned out to the decode of every register and
  missed by 25.9 ps.

Tree level, cycle 1
  The flop form of ``cla_ram_sp`` has a parameter ``READ_ONE_HOT``, which the
  tree levels set, and then registers its read address one-hot. The decode
  moves ahead of the register, into cycle 3 of the level above. In levels 0
  and 1 a decoded address line had driven some 35 select gates through one
  inverter. The macro form now registers its read row one-hot for every RAM,
  because the chip selects decode the row anyway, and a binary row put its
  decode and a select line of some 250 loads ahead of the syndrome tree of
  the bucket stages.

Tree level, cycle 2
  The range flags of the child counts test ``index + k >= depth`` for k from
  0 to 8. Each test was a compare of the corrected index against its own
  constant, repeated for every child level, and the levels were picked in a
  chain. Now the index is compared once with the depth and once with the
  depth less 8, and between the two the low three bits of the index less
  ``depth - 8`` give the flags of every k. The child levels are grouped into
  classes of one depth (level 1, level 2, and levels 3 and up, which share
  one depth by the sizing rule), and a class is picked by a range test of the
  level. In the first attempt the levels were still picked one by one, and
  cycle 2 missed by 203.3 ps through that chain of selects.

Tree level, low base bits
  Cycle 1 now also corrects the low three bits of the node index and of the
  leaf base of the lookup's base word, from the word at the SRAM output and a
  flip decoded there, and registers them (``sum_node_low_r`` and
  ``sum_leaf_low_r``). Only the nine sums of the low bits and k read this
  copy. The range flags still take the bits that cycle 2 corrects, so each
  net now carries one of the two loads. Before, each of these six bits drove
  some 30 gates, and the path to ``child_low_r`` crossed two such nets
  without buffers (-89.5 ps in attempt 2). An assertion checks that the two
  copies agree on every lookup, also when the word is uncorrectable.

=========================================  ===========  ===========  ===========  ===========
Group                                      Before       Attempt 1    Attempt 2    Attempt 3
=========================================  ===========  ===========  ===========  ===========
Tree level, cycle 1                        -12.0 ps     +192.9 ps    +185.5 ps    +147.2 ps
Tree level, cycle 2                        -47.2 ps     -203.3 ps    -89.5 ps     +65.0 ps
Tree level, cycle 3                        +147.0 ps    +141.3 ps    +246.4 ps    +79.3 ps
Bucket stage, cycle 1                      +15.1 ps     -56.2 ps     +244.5 ps    +201.4 ps
Overflow bank                              +25.3 ps     -67.5 ps     +11.1 ps     -63.8 ps
Register block                             -90.1 ps     +206.3 ps    +186.8 ps    +150.8 ps
Worst, any path                            -90.1 ps     -203.3 ps    -89.5 ps     -63.8 ps
Total negative slack                       -2,981.6 ps  -3,229.2 ps  -148.1 ps    -903.5 ps
Failing endpoints                          82           89           3            44
Layout estimate                            +10 ps       +7 ps        +1 ps        +5 ps
=========================================  ===========  ===========  ===========  ===========

Attempt 1 held the register block counts and read select, the one-hot read
address of the flop form and the two compares per depth. Attempt 2 added the
depth classes and the one-hot read row of the macro form. Attempt 3 added the
low base bits of cycle 1. The overflow-bank compare came after it and is
described under `Overflow bank compare`_. From attempt 3 on,
the cycle 1 group also ends at the one-hot base syndrome halves and at the
two new registers, and its worst path now ends at ``sum_leaf_low_r``.

The bucket stage and the overflow bank, whose RTL none of the attempts
touched, moved with the run-to-run spread described below. Cycle 3 of the
tree level lost 167 ps in attempt 3, although its logic (``node_fail_r``
through the child select to the next level's address) did not change, and
it still meets the clock. The overflow bank's path is a compare of
two best records that selects a record, with a fan-out of some 45 on the
select. In attempt 3 it is the only group that misses, as described under
`Overflow bank compare`_.

Earlier changes
---------------

The run before the changes below, also of ``make synth`` on the default
build, missed the clock by -205.5 ps with ideal clocks, at 268 endpoints
(total -17,168.9 ps, layout estimate +6 ps). We changed the RTL of each path
and kept every latency, including the edge at which ``cla_ctr`` samples a
counter request.

Tree clear address
  The clear counter of ``cla_tree`` drove every level, and each level compared
  it with its own depth and selected it into the address and data pins of its
  macros, so one register reached every node and base macro through a
  compare and two selects (-296 ps in an earlier run, -127.9 ps in the run
  before). Each level now keeps a clear flag, a clear select and a write
  address in flops of its own, loaded from the tree's next counter value, so
  they hold the old values in the same cycles. Outside the clear the write
  address register copies the access index. That index is held from the
  encode state on, so the copy is current in the apply state, and an
  assertion checks it. A macro pin now sees a flop and one select.

Tree level, cycle 2
  Cycle 1 now decodes the syndrome of the lookup's base word into two one-hot
  halves, as it does for the content word, and the child counts take a copy
  of the base corrected with one AND per bit. The parity bit is folded into
  the high half of both decodes in cycle 1, so it no longer fans out in cycle
  2. The full correction still feeds the other uses of the base, and an
  assertion checks that both copies agree. The cost is the extra gate in cycle
  1, which now misses by 12.0 ps in the flop levels.

Counter index
  ``cla_res`` picked the counter index with the uncorrectable flag of the
  action word, which it decoded from the registered syndrome in the same
  cycle, so the decode, the pick and the address select of ``cla_ctr`` formed
  one path into the counter macros. The action table now also decodes the
  flag a cycle earlier, from the syndrome at the SRAM output, and the resolver
  registers the failed flag and the action index. Only the choice between the
  fail counter and that register is left before ``cla_ctr``. This path did not
  fail in the run before, and the counters group keeps over 100 ps.

Register block counts
  Each per-table count decodes its adds from the three event inputs into a
  register of its own, so the event decode left the count's cycle. The
  saturating add builds the carries of bits 2 and up as a tree of ANDs, and
  the scrub pass count only selects its stepped value with the pass pulse.
  The worst path moved from -205.5 ps to -90.1 ps, the saturation select of
  a count with a fan-out of 32. The counts have since been rebuilt, as
  described above.

=========================================  =============  ============
Group                                      Before         After
=========================================  =============  ============
Tree level, cycle 1                        +72.3 ps       -12.0 ps
Tree level, cycle 2                        -137.7 ps      -47.2 ps
Tree level, cycle 3                        +0.4 ps        +147.0 ps
Resolver                                   +123.3 ps      +3.8 ps
Counters                                   +128.2 ps      +105.4 ps
Register block                             -205.5 ps      -90.1 ps
Worst, any path                            -205.5 ps      -90.1 ps
Total negative slack                       -17,168.9 ps   -2,981.6 ps
Failing endpoints                          268            82
Layout estimate                            +6 ps          +10 ps
=========================================  =============  ============

The resolver's worst path runs from the ``i_res_tready`` port into the
result FIFO count, which these changes did not touch, so its move is the
run-to-run spread described below.

Tree level paths
----------------

The release run left three groups of the tree level over the clock with ideal
clocks, and a fourth showed in one run. We changed the RTL of each and kept
the latency of the tree.

Tree level, cycle 2, ``node_syndrome_r`` to ``child_over_r``
  The count of same-type children used to start from the corrected child
  types, so the full syndrome decode and a carry chain of full adders came one
  after the other. We now count on the types as stored, which are ready at the
  start of the cycle, and work out the range flag and the low index sum for
  that count and for one more and one less. A correction can change at most
  one child type, because every type sits in segment 0 of the word, so it
  moves the counts of the later children by one at most. The corrected types
  then only pick one of the three. The counts are thermometer codes merged from
  halves, and the pick is an AND-OR over one-hot counts, so no adder is left on
  the path. The flips of the type bits come from a syndrome that cycle 1
  registers as two one-hot halves, so one AND per bit replaces the decode. The
  base word of the lookup's generation is also picked in cycle 1, ahead of its
  correction.

Tree level, cycle 3, ``gt_r`` to the flop words of level 1's base RAM
  The flop form of ``cla_ram_sp`` now lands a write one cycle after its
  request, from registered enable, address and data, and decodes it from a
  write address of its own (``WRITE_ADDR``). The late read flag of the walk
  then drives a single register, not the enable of every word. The flop form
  also registers the read address and selects the word after the edge, as a
  macro does, so the lookup's index no longer meets a 32-way select in cycle
  3. With fields of one chunk, cycle 2 registers the child number one-hot,
  so the cut bits no longer fan out to every child's select.

``acc_state_r`` to ``o_ret`` in ``cla_tree``
  The return register loaded under a decode of the state, which fanned out to
  every bit of the word. It now loads in every cycle and is only looked at
  with ``o_ret_valid``. A scrub keeps the flags of its read in a small register
  of its own for the return after its write-back.

We checked the changes on one ``cla_tree`` of the default build, synthesized
alone at the slow corner with the constraints of the block and the same
synthesis settings as ``make synth``. The ideal-clock slacks by register group:

=======================================  ===========  ==========
Group                                    Before       After
=======================================  ===========  ==========
Tree level, cycle 1                      +136.6 ps    +117.2 ps
Tree level, cycle 2                      -109.4 ps    -25.9 ps
Tree level, cycle 3                      -55.5 ps     +305.3 ps
Tree leaf                                +472.8 ps    +511.2 ps
Access register                          +202.8 ps    +332.7 ps
Worst, any path                          -109.4 ps    -25.9 ps
Total negative slack                     -13,567 ps   -48 ps
Failing endpoints                        157          4
Layout estimate                          +8 ps        +12 ps
=======================================  ===========  ==========

Before the change, 139 of the failing endpoints ran from ``i_gen`` into the
write enables of level 0's flop words (-92.8 ps), through the walk's read
flag. Note that synthesis meets the clock by its layout estimate and then
trades the spare time for area, so the ideal-clock slacks move by tens of
picoseconds from one run to the next. The four endpoints still failing after
the change (range flags of cycle 2, from the base word's syndrome) are of that
size, and so are the cycle 1 and cycle 2 figures of the whole design above.
Built for speed instead, the same block comes to a period of 707 ps before
and 746 ps after the change by the estimate, so these paths have ample room
once layout buffers their fan-outs.

Closed paths
------------

These paths failed in the first run of ``make synth`` (register block -534.5 ps,
bucket clear -434.2 ps, engine address adds -193.1 ps, tree level cycle 2
-269.5 ps) and were closed or reduced in the RTL.

Register block
  The AXI4-Lite slave registers an accepted request and carries it out in
  the next cycle, which also raises the response. Ready still follows
  ``i_rst_n``, so the port answers in the first cycle after reset, but a
  response comes one cycle later than before. The counters select the clear
  after the add, a 64-bit count steps in two 32-bit halves, and the ECC
  events are counted one cycle after they arrive. The error-log pop is
  decoded when the read is accepted.

Bucket unit, clear
  The zero data of the clear comes from a per-stage slot write flag, which is
  reset low and stays low until the clear is done. The one ``clearing_r`` no
  longer drives the data pins of every slot macro.

Command engine, address adds
  The ring bases are taken one cycle late, split in 11-bit chunks with their
  increments and all-ones flags held in registers, so only a 16-bit add of
  the index or slot remains before the address register (a carry select).
  The completion writer works out the completion address and the next 4 KB
  page of a readback when an entry is stored, so starting a burst only
  selects.

Completion unit
---------------

The completion unit (``cla_upd_cpl``) keeps up to four executed descriptors
until their completions are written. Op results from ``cla_gen`` arrive in op
order, and a small queue (``wait_q_r``) records the entry that each of them
belongs to. The unit used to read that queue at its head and decode the index
in the cycle of the result, so ``wait_head_r`` reached the write enables of
every field of every entry through four nets of 81 to 103 loads, each driven
by one gate. The same index selected the entry's opcode for the counter sum
and ``o_commit_done``, and its table for the readback mask. With the second
scrubber attempt the default build failed on these paths by 119.3 ps, where
the release RTL had +103.1 ps, although the unit was the same in both (see
`Scrubber pick`_).

We now decode the head a cycle ahead. ``done_hot_r`` has one bit per entry
and loads the decode of the entry that the next result will belong to,
including a reservation that enters an empty queue in that cycle. An entry's
write enables are then its own ``done_hot_r`` bit and flags ANDed with
``i_done_valid``, which is a register of ``cla_gen``. The opcode tests are two
flags per entry (``entry_commit_r`` and ``entry_ctr_rd_r``) written with the
reservation, the readback mask comes from the entry's own table field, and the
log entry of a read with an ECC error is an AND-OR over ``done_hot_r``.
``wait_q_r`` is now reset, so the decode is exact from the first cycle.

The burst writer had the same shape. ``start`` enables every burst register
and waited on ``entry_ready_r[write_r]``, and the address select on
``entry_rdbk_r[write_r]``. In a run of the unit alone with only the change
above, that path fell from +221.9 ps to +36.9 ps. ``write_ready_r`` and
``write_rdbk_r`` now hold these two flags for the entry at ``write_r``, loaded
from the next-state values of the flags and of the pointer.

Nothing changes at the ports. Every output keeps its value in every cycle.
Assertions tie each new register to what it stands for: ``done_hot_r`` is
one-hot and equals the decode of ``wait_q_r[wait_head_r]``, ``write_ready_r``
and ``write_rdbk_r`` equal the flags of entry ``write_r``, and the opcode flags
of every kept entry match its stored opcode. The first two are also proof
properties of the ``cpl`` sets. The opcode flag check runs in simulation only,
because as a proof property it took the base case of ``cpl_halt`` from about a
minute to more than fifteen. Each of the three checks stopped ``upd_opcodes``
on a copy of the RTL with a planted fault (the bypass into an empty queue left
out of ``done_hot_r``, ``write_ready_r`` loaded from the current flags, and the
commit flag set for ``CTR_RD``).

For the unit alone we ran ``tools/synth.tcl`` as ``make synth`` runs it, with
``-top cla_upd_cpl``, a file list of the four packages and the unit, and a
constraint file with the 1667 ps clock and the port budgets of
``syn/cla_top.sdc``. That run puts 333 ps of input delay on ``i_done_valid``,
so the paths from it start later than in the block.

=========================================  ==============  ==============
Unit alone                                 Before          After
=========================================  ==============  ==============
Cells                                      10,016          9,981
Registers                                  2,589           2,603
Worst setup slack, layout estimate         +72 ps          +93 ps
Worst setup slack, ideal clock             +86.7 ps        +86.8 ps
Worst path from ``wait_head_r``            +94.4 ps        +1,078.6 ps
Largest fan-out on that path               129             6
Worst path into ``entry_data_r``           +94.4 ps        +271.3 ps
Worst path into ``aw_addr_r``              +221.9 ps       +528.9 ps
=========================================  ==============  ==============

The worst path of the unit alone is the completion address add (``slot_r`` or
``base_low_r`` to ``entry_cpl_addr_r``) in both runs, with a largest fan-out of
14 before and 13 after.

``make synth JOBS=2`` on the default build gave the figures below. The release
RTL column is the run under `Overflow bank correction`_, and this change
differs from it only in ``cla_upd_cpl``.

=========================================  ==============  ==============  ==============
Default build                              Release RTL     Scrubber,       This change
                                                           attempt 2
=========================================  ==============  ==============  ==============
Cells                                      1,355,550       1,352,823       1,355,431
Worst setup slack, layout estimate         +50 ps          +4 ps           0 ps
Worst setup slack, ideal clock             +82.7 ps        -119.3 ps       -30.8 ps
Total negative slack, ideal clock          0 ps            -6,767.4 ps     -563.9 ps
Failing endpoints, ideal clock             0               192             28
Command engine, fetch address add          +206.7 ps       +174.6 ps       +191.5 ps
Command engine, completion address adds    +225.4 ps       +201.4 ps       +824.3 ps
Command engine, readback page              +614.5 ps       +636.5 ps       +615.4 ps
Command engine, any                        +103.1 ps       -119.3 ps       +135.0 ps
Scrubber                                   +226.4 ps       +267.7 ps       -30.8 ps
=========================================  ==============  ==============  ==============

Every path into the command engine now has at least +135.0 ps, and its worst
is the completion address add (``slot_r`` to ``entry_cpl_addr_r``, largest
fan-out 13). ``make synth`` still fails on this change. All 28 failing
endpoints are in the scrubber of the release RTL, from ``o_scrub_done`` of
``cla_gen`` to ``word_r`` of ``cla_ecc`` (down to -30.8 ps), which this change
did not touch. On a scrub return that path decodes the returned unit, selects
its word and works out the next word before ``word_r`` loads. The second
attempt in `Scrubber pick`_ keeps each walker's next word in ``step_r``, so
that a return only selects, and the figure that counts is a run with both
changes. The run took 34 minutes of
wall time and 745 s of processor time at a peak of 3.9 GB, on a machine with a
load average near 23.

These checks passed on the RTL of this change:

* ``make test TESTS="unit:upd* four_rule host_opcodes ctr_slverr_resume
  reset_while_halted ring_* host_errors host_fetch_error host_cpl_error
  host_case_commit_twice host_case_half_commit host_cpl_full
  finding12_back_to_back_commit ctr_tbl_rd read_under_interlock" JOBS=2``,
  25 tests;
* the ``cpl`` property sets (``cpl_entries2``, ``cpl_entries4``,
  ``cpl_reach`` and ``cpl_halt``, the last by k-induction in 24 s) and the
  simulation of the SVA forms, as ``make formal`` runs them;
* ``make mutants MUTANT_UNITS=upd``, 4 of 4 killed, with m016 and m018 moved
  with their lines;
* ``make lint-build`` and ``make elab`` on the default build.

The rest of ``make test``, ``make formal`` and ``make lint``, and
``make coverage`` and ``make pnr`` were not run on this change.

Counter read slot
-----------------

``make synth`` on the layout's reduced build (``PNR_BUILD`` in the Makefile)
missed the clock with ideal clocks by 731.1 ps at 448 endpoints. All of them
were address and write-enable pins of the counter macros, and all started at
``read_slot_r`` of ``cla_ctr``. A counter copy of that build is 2,048 words of
102 bits, tiled from 24 ``fakeram7_256x34`` macros in 8 rows of 3.
``read_slot_r[c]`` selects the chip select, the write enable and the address
of copy c, and the RAM wrapper took one address and one write enable to every
macro of the copy. The register itself therefore drove all 24 write-enable
pins (140 fF on its output), and each address select drove 24 address pins
(130 fF). In the default build the same nets reach the 96 macros of a copy,
but in the run of the unit at that size (below) the timing of synthesis gave
the 112 loads of ``read_slot_r`` only 20 fF and found no failing path. The
miss therefore showed on the reduced build alone.

The counter RAMs now set ``ROW_GATES`` of ``cla_ram_sp``, as the bucket
stages do. Every macro row gets its own address and write enable, masked by
its row decode, so each net in front of the chip-select, write-enable and
address pins of the counters drives the three macros of one row, as the
synthesized netlist shows. ``read_slot_r`` and every value and cycle at
the ports of ``cla_ctr`` are unchanged. A new assertion of the wrapper
(``a_row_pins``) checks at every edge that a row whose chip select is up sees
the address and write enable of the port. With the write enable of row r
taken from the decode of row r + 1, in a copy of the RTL, it fails at the
first write of the memory clear in ``ctr_random``. The data pins still take
``write_word_r`` straight from its register, one macro per row (8 in the
reduced build and 32 in the default build), and they are far from critical.

The reduced build, ``make synth`` with the parameters of ``PNR_BUILD`` and
``JOBS=2``, before and after the change:

=========================================  ======================  ======================
Figure                                     Before                  After
=========================================  ======================  ======================
Cells                                      115,932                 115,843
Registers                                  31,075                  31,075
Area                                       54,312 um\ :sup:`2`     54,296 um\ :sup:`2`
Worst setup slack, layout estimate         +37 ps                  +45 ps
Worst setup slack, ideal clock             -731.1 ps               +17.9 ps
Total negative slack, ideal clock          -296,689.4 ps           0 ps
Failing endpoints, ideal clock             448                     0
Counters group, ideal clock                -731.1 ps               +230.8 ps
Counter macro pins, ideal clock            -731.1 ps               +735.4 ps
=========================================  ======================  ======================

``make synth`` now passes on this build. The counters group ends at
``sum_packet_hi_up_r``, the split add of the host return. The worst path to a
counter macro pin runs from ``fix_valid_r`` of the resolver through the
lookup index select and the row decode to a write enable, and the worst path
from ``read_slot_r`` has +923.8 ps. We took the last two figures from a second
run with two extra register groups, which gave the same netlist figures. The
worst path of the whole build is now in the command engine (``hdr_r`` to
``page_next_r`` of the executor, +17.9 ps), which had +70.2 ps in the run
before. Its RTL did not change, so the move is the run-to-run spread described
under `Tree level paths`_.

For the default build we synthesized ``cla_ctr`` alone, with ``make synth
TOP=cla_ctr TOP_PARAMS="NODE_STAGES=12 BUCKET_STAGES=8"``, the block's
constraints set on the unit (``SYNTH_SDC`` with ``current_design cla_ctr``)
and one register group for the whole unit (``SYNTH_GROUPS``). The unit's
inputs then carry the 333 ps input budget of the block, where in the block
they come from registers of ``cla_gen`` and ``cla_res``, so the paths that
start at its ports look worse here than they are. The same run with
``ACTIONS=2048`` gives the unit as the reduced build has it.

=========================================  ===========  ===========  ===========  ===========
Figure                                     8K, before   8K, after    2K, before   2K, after
=========================================  ===========  ===========  ===========  ===========
Cells                                      7,949        8,526        5,434        5,587
Worst setup slack, layout estimate         +33 ps       +24 ps       +22 ps       +12 ps
Worst setup slack, ideal clock             +210.7 ps    +196.8 ps    -870.3 ps    +202.6 ps
Counter macro pins, ideal clock            +372.1 ps    +208.7 ps    -870.3 ps    +738.7 ps
=========================================  ===========  ===========  ===========  ===========

In the default build the row gates cost about 160 ps at the macro pins,
because a late chip select (``i_acc_cancel`` through the pick of a free slot)
now also passes the decode of 32 rows. The pins keep +208.7 ps against the
full input budget, and the unit's worst path is still the syndrome of the
read word (+196.8 ps). The full default build was not synthesized again with
this change.

We also made the RAM ports of the leaf, action and counter units take the
low bits of the index explicitly, which changes no logic (the same
``make synth`` figures on the reduced build) and lets ``make lint-build``
pass with the parameters of ``PNR_BUILD``. These checks passed on the
final RTL:

* ``make test TESTS="unit:ctr* unit:res* unit:tree*"``, 16 tests;
* ``make test TESTS="ctr_repeat_hits ctr_read_clear_traffic
  ctr_slverr_resume ctr_tbl_rd ctr_ecc_inject four_rule latency
  random_lookup"`` on the default build, with ``latency`` at 64 cycles;
* ``make lint-build`` on the default build and with the parameters of
  ``PNR_BUILD``, and ``make elab``;
* ``MUTANT_UNITS=ctr make mutants``, whose three rows moved with their
  lines (m023 and m025 killed by ``ctr_ecc``, m024 by ``ctr_random``), and
  ``MUTANT_UNITS=res make mutants`` for the two rows of the action unit
  that moved (m012, m013 and m014 killed by ``res_random``);
* ``make pnr``, whose figures are in section "Results" of the page
  "Layout".

The rest of ``make test``, ``make lint`` on the other shipped builds,
``make formal``, ``make coverage`` and ``make synth`` on the full default
build were not run on this change.
