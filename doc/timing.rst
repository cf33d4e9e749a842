Synthesis timing
================

We time the full-size default build at the slow corner after synthesis. The
build is ``PROFILE=ipv4`` with 4 trees, 12 node levels, 8 bucket stages and
256 overflow entries, read from ``rtl/cla_ipv4.f``. The fakeram macros enter as
their Liberty cells, so ``rtl/macros.f`` (our simulation models) is not read.
The cells are the ASAP7 RVT libraries at SS in NLDM form, and the clock is
1667 ps (600 MHz).

Running it
----------

``make synth`` synthesizes one build (the default, or the one that the
parameters of ``make test`` name), writes the netlist and reports to
``build/synth/<build>/`` and prints the summary that it keeps in
``timing.txt`` there. The run fails when:

* ``FLOW_HOME`` is not set, or the file list, the constraints, the register
  groups or a Liberty file is missing
* synthesis stops with an error, which it does when a report line does not
  parse, when the cell, register or area count is missing, and when a
  register group matches no cell or has no timed path
* the log gives no slack for the layout estimate, or the summary none with
  ideal clocks
* either worst setup slack of `Two slack figures`_ is negative.

The tools behind the step and their versions are listed in the page "Team
tools", section "Versions".

Constraints
-----------

Synthesis reads ``syn/cla_top.sdc``, in picoseconds and femtofarads.

==================  ==========  ==========  ===================================
Ports               Minimum     Maximum     Notes
==================  ==========  ==========  ===================================
``i_clk``           n/a         n/a         clock ``clk``, period 1667 ps
other inputs        40 ps       333 ps      driven by ``BUFx2_ASAP7_75t_R``
``i_rst_n``         40 ps       333 ps      cut by a false path, see below
outputs             -20 ps      333 ps      2 fF load
==================  ==========  ==========  ===================================

The synchronous reset reaches every register of the block and gets its
buffer tree only at placement, so its paths mean nothing before that. The
synthesis step sets ``untimed_reset``, and the constraints then cut every path
from ``i_rst_n`` with a false path. This is the only timing exception, and
only synthesis has it. Synthesis does not time hold, so the minimum delays
take effect only in layout.

Layout reads its own constraints, ``syn/layout/cla_top.sdc``, with the same
clock and port budgets but no delay on ``i_rst_n``, so the reset is
unconstrained through placement. At the clock tree step
``syn/layout/reset_timing.tcl`` adds the reset's minimum and maximum delays of
the table, and every later step times the reset with them.

While it builds the netlist, synthesis also keeps a setup margin of 40 ps
(``setup_margin``, see `Build margin`_), a clock uncertainty that the
constraints add when the synthesis step sets ``build_margin``. The step takes
it off before its reports, so the ideal-clock figures time the netlist at
1,667 ps, while the layout estimate keeps it and leaves only the slack beyond
the 40 ps.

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

Results
-------

The current RTL is synthesized on the default build and on builds 1 and 2 of
`Largest builds`_. The three ran side by side with ``JOBS=2`` on a machine
that also ran our simulations and the layout.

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
each. The worst path of the default build is cycle 2 of a tree level (from
the stored child types through the counts to ``child_low_r``), and that of
build 1 is the range flags of the same cycle (from the base syndrome to
``child_over_r``). Build 2 has its worst path in the scrubber's pick
(``waiting_r`` to ``after_pick_r``), with cycle 2 of a tree level 0.1 ps
behind it.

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
~~~~~~~~~~~~

Synthesis gives spare time back for area until its own estimate of the layout
just meets the clock, so the ideal-clock slack of a path depends on what else
is in the block, and paths with ample logic margin come out a few tens of
picoseconds from zero. Between runs that change only other units, the
slack of an unchanged path moves by up to about 250 ps, and by more than
500 ps where synthesis builds the path as a long ripple chain. Synthesis is
repeatable, so the same RTL and constraints give the same netlist.

Without the margin, build 2 misses the clock by 15.0 ps at one endpoint in
cycle 2 of a tree level (``node_word_r[13]`` to ``child_low_r[23]`` of level 1
of tree 0). An RTL change that counts the stored child types in cycle 1
closes that path, but build 2 then misses in the scrubber's pick and in the
overflow bank's priority tree, which it does not touch, so the change is not
kept. A change anywhere in the block can still move a path by more than the
margin, so all three builds must be synthesized again after every RTL change.

Largest builds
--------------

The largest corner build (``PROFILE=ipv6 NUM_TREES=8 NODE_STAGES=20
BUCKET_STAGES=16 OVF_ENTRIES=512``) does not fit in the memory of the machine
that we synthesize on, so we time its paths in two smaller builds that hold
them between them. A tree level depends only on the key and the number of
levels, so build 1 has exactly the tree levels of the largest build. Its bank
has the same entries at the full key width, and its bucket stages have the
same compares with eight times as many macro rows. Build 2 has the resolver,
the bank and the access bus at their full size, with the narrow key of
``min``.

=====  ====================================================  =====================================================
Build  Command                                               Paths of the largest build
=====  ====================================================  =====================================================
1      ``make synth PROFILE=ipv6 NUM_TREES=1                 128-bit field compares, 20 tree levels, 16 bucket
       NODE_STAGES=20 BUCKET_STAGES=16 OVF_ENTRIES=512``     stages, 512 bank entries at the full key width
2      ``make synth PROFILE=min NUM_TREES=8 NODE_STAGES=4    the resolver over eight trees and the bank, the
       BUCKET_STAGES=2 OVF_ENTRIES=512``                     access bus and scrub returns of all 19 units
=====  ====================================================  =====================================================

Timing structure of the RTL
---------------------------

Some of the RTL is shaped by the clock rather than by function. These notes
say what each such structure does and why, so that a later change keeps it.

Tree level and access register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Child type flips
  Cycle 1 of ``cla_tree_level`` decodes the flip of each of the 16 child type
  bits from the segment 0 syndrome into a flop of its own (``type_flip_r``).
  Cycle 2 then starts from those flops and the stored types, because a decode
  there would put three gates ahead of the prefix ORs of the child counts.

Child counts and range flags
  ``cla_tree_count`` counts the children of each kind on the types as stored,
  as thermometer codes, and works out the range flag and low index sum for
  that count and for one more and one less. A correction moves a count by one
  at most, so the corrected types only pick one of the three and no adder sits
  on the path. The flags ``index + k >= depth`` come from two compares per
  class of levels of one depth (level 1, level 2, and levels 3 and up).

Base word copies
  Cycle 1 decodes the base syndrome into one-hot halves
  (``base_syndrome_low_r``, ``base_syndrome_high_r``), so cycle 2 corrects the
  base for the counts with one AND per bit. It also corrects the low three
  bits of both bases into ``sum_node_low_r`` and ``sum_leaf_low_r`` for the
  sums alone, which keeps the range flags on nets of their own. An assertion
  checks that the copies agree.

Cut bits
  With fields of one chunk, cycle 2 registers the child number one-hot
  (``child_hot_r``), so a cut bit does not drive every child's select. With
  128-bit fields the chunk flags combine as a tree of pairs into one flag per
  cut (``cut_gt_r``), and cycle 3 starts at the decode. The failed flag
  (``node_fail_r``) joins the child index at its last gate.

Level RAMs and clear
  The tree levels set ``WRITE_ADDR`` and ``READ_ONE_HOT`` of ``cla_ram_sp``. A
  write to the flop form then lands a cycle after its request, so the late
  read flag of the walk drives one register and not every word's enable, and
  the read address is registered one-hot. Each level keeps its own clear
  select and address (``clear_cs_r``, ``other_addr_r``), loaded from the
  tree's next counter value, so a macro pin sees a flop and one select.

Access register enables
  A scrub in the fix state of the access register in ``cla_tree`` loads the
  flags of its write-back (``acc_write_a_r``, ``acc_write_b_r``, ``acc_read_r``,
  ``acc_inject_r``, ``acc_writeback_r``) and its data (``acc_data_a_r``,
  ``acc_data_b_r``) whether or not it writes back. The corrected flag comes
  from the read data of the level that ``acc_stage_r`` selects, too late for
  those enables, so it only picks the next state. Without a write-back the
  scrub returns, and the next operation loads the registers again.

Access level words
  Each level has its own node and base word (``level_node_word_r``,
  ``level_base_word_r``), loaded only for an operation at that level, so a
  register drives the pins of one level. They stay zero from reset until the
  clear ends, so the clear needs no select in front of the data pins.

Bucket unit and overflow bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bucket RAM pins
  ``cla_bkt`` has an address register per stage and visibility RAM
  (``other_addr_r``), loaded only for an operation that touches that RAM, so
  synthesis keeps the copies apart. The RAMs at B0 take their address select
  from the raw valid, hit and mask bits, which keeps the bucket compare off
  the address pins. The zero word of the clear comes from each stage's own
  write flag (``acc_stage_write_r``), so ``clearing_r`` reaches only the chip
  selects and write enables.

Overflow corrected copy
  Each entry of ``cla_ovf_entry`` keeps a corrected copy of its slot word
  (``slot_r``, with its flags and reported syndrome), loaded a cycle ahead of
  the compare from the correction of ``slot_word_r``, or from the corrected
  write bus on a write, so the first compare cycle holds only the compare. The
  write select is the last gate ahead of the copy, to keep the entry's wide
  write enable off the syndrome tree. A key that meets an entry in the cycle
  of a flop upset sees the word from before the upset, as section "Overflow
  bank" of the interface specification states.

Overflow write enables and priority tree
  Every entry registers its own write enables (``write_slot_r``,
  ``write_vis_r``) a cycle ahead of the write, so ``select_r`` drives only the
  read mux. The pairs of the minimum tree compare the ``prio`` and
  ``rule_id`` halves of two records at once, each as a parallel-prefix
  greater-than, because synthesis builds a plain compare as a ripple chain.

Counter read slot
~~~~~~~~~~~~~~~~~

``read_slot_r[c]`` of ``cla_ctr`` selects the chip select, write enable and
address of counter copy c. The counter RAMs set ``ROW_GATES`` of
``cla_ram_sp``, as the bucket stages do, so every macro row gets its own
address and write enable, masked by its row decode, and each net drives the
three macros of one row. With shared pins one gate would drive that pin on
every macro of a copy (24 in the reduced build of the layout). The assertion
``a_row_pins`` checks that a row whose chip select is up sees the address and
write enable of the port.

The resolver registers the counter index with the uncorrectable flag of the
action word (``ctr_failed_r``, ``ctr_index_r``), which the action table
decodes a cycle early from the syndrome at the SRAM output. Only a select of
flops is then left ahead of the address select of ``cla_ctr``.

Command engine and register block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Readback page
  The executor (``cla_upd_exec``) adds one to the 52-bit page of the readback
  address in its check step, as a carry select over parts of 18, 18 and 16
  bits (``page_after``), because synthesis builds a plain increment as one
  ripple chain. The completion queue only stores the sum
  (``entry_page_next_r``), and the assertion ``a_page_next_current`` checks it
  against the plain increment.

Ring addresses
  The fetch and completion units take the ring bases a cycle late, with the
  increments and all-ones flags of their upper chunks in registers, so only a
  16-bit add is left ahead of ``ar_addr_r`` and ``entry_cpl_addr_r``.

Completion head
  ``cla_upd_cpl`` decodes the entry of the next op result a cycle ahead into
  ``done_hot_r``, and holds the flags of the entry being written in
  ``write_ready_r`` and ``write_rdbk_r``. An entry's write enables are then
  its own bit ANDed with ``i_done_valid``. A decode of
  ``wait_q_r[wait_head_r]`` in the cycle of the result would put nets of
  about 100 loads in series.

Register block
  ``cla_csr`` registers an accepted AXI4-Lite request and carries it out in
  the next cycle, which also raises the response, and decodes a read into
  one-hot selects when it takes it. The saturating counts (``cla_csr_count``)
  add only their low 4 bits in the cycle, and the bits above flip with the
  carry through a mask registered from the count of the cycle before.

Scrubber pick
~~~~~~~~~~~~~

The scrubber (``cla_ecc``) picks the next walker one cycle ahead into a
one-hot register (``pick_r``). Two next picks are worked out side by side,
one for a cycle that loads ``pick_r`` and one for a cycle that does not, and
``load`` only selects between them. Each finds its winner with one prefix OR
over the bids above the turn (``after_pick_r`` or ``after_load_r``) and then
every bid again from unit 0. Build 2 has 19 units, the most of any build.

A returned walker does not go through the prefix OR. It takes the pick only
if no waiting walker comes before it in turn. A loaded pick enters a queue of
two entries, so ``load`` depends on registers only and ``i_scrub_ready``
reaches only the read side. Every walker keeps its next word in ``step_r``,
so a return only selects which ``word_r`` loads.

``cla_gen`` hands finished scrubs back to the scrubber in round-robin order
over the units. It keeps the units after the last report as a mask
(``report_after_r``) and finds the first held unit with a prefix OR of log
depth, because two ripple chains come to about 30 gates on eight trees.
