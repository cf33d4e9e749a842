Synthesis timing
================

We time the full-size default build at the slow corner after synthesis. The
build is ``PROFILE=ipv4`` with 4 trees, 12 node levels, 8 bucket stages and
256 overflow entries, read from ``rtl/cla_ipv4.f``. The fakeram macros enter as
their Liberty cells, so ``rtl/macros.f`` (our simulation models) is not read.
The cells are the ASAP7 RVT libraries at SS in NLDM form, and the clock is
1667 ps (600 MHz), the customer's figure. Note that the RTL as it stands has no
overflow bank, counters or scrubber yet, so the figures cover the units that
are built.

Running it
----------

``make synth`` synthesizes the build, writes the netlist and reports to
``build/synth/<build>/`` and prints the summary kept in ``timing.txt`` there.
It fails if the setup slack is negative, if a report line does not parse, or if
a register group of the summary finds no registers or no timed path. The tools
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

``syn/cla_top_paths.tcl`` names the register groups that the summary reports
one by one, such as the three cycles of a tree level and of a bucket stage.

Two slack figures
-----------------

The summary gives two worst setup slacks, and they measure different things.

* ``worst_setup_slack_estimate_ps`` comes from the layout estimate of
  synthesis: estimated wires, a clock tree and the buffers that layout will
  add on wide nets. The pass or fail of ``make synth`` goes by this figure.
* ``worst_setup_slack_ideal_ps`` and the per-path slacks come from a timing
  of the netlist as written, with ideal clocks, wires by fan-out and no buffer
  repair. They are pessimistic on nets of high fan-out and are the figures to
  use for comparing paths.

Results
-------

The figures below are from one run of ``make synth`` on the RTL of this
release.

=========================================  ====================
Figure                                     Value
=========================================  ====================
Cells                                      368,699
Registers                                  67,801
Area                                       912,737 um\ :sup:`2`
Worst setup slack, layout estimate         +13 ps
Worst setup slack, ideal clock             -105.8 ps
Total negative slack, ideal clock          -1,354.6 ps
Failing endpoints, ideal clock             42
=========================================  ====================

The layout estimate meets the clock, so ``make synth`` passes. With ideal
clocks and no buffer repair, 42 endpoints of the tree levels still miss it.
The worst slack of each register group, with ideal clocks:

=========================================  ========  ==================================================
Group                                      Slack     Worst path
=========================================  ========  ==================================================
Tree level, cycle 1 (read, syndrome)       +44.8 ps  macro row select to ``node_syndrome_r``
Tree level, cycle 2 (correct, count, add)  -105.8 ps ``node_syndrome_r`` to ``child_over_r`` (level 0)
Tree level, cycle 3 (child select)         -22.5 ps  ``gt_r`` to the flop words of level 1's base RAM
Tree leaf                                  +58.0 ps  leaf RAM row select to ``leaf_syndrome_r``
Bucket stage, cycle 1 (read, syndrome)     +17.3 ps  macro row select to ``syndrome_r``
Bucket stage, cycle 2 (correct, compare)   +323.9 ps ``syndrome_r`` to the range compare registers
Bucket stage, cycle 3 (match, merge)       +61.7 ps  ``best_r`` of one stage to ``best_r`` of the next
Bucket unit, other                         +17.3 ps  macro row select to ``syndrome_r``
Command engine, fetch address add          +226.6 ps ``fetch_index_r`` to ``ar_addr_r``
Command engine, completion address adds    +623.1 ps ``write_r`` to ``aw_addr_r``
Command engine, any                        +110.7 ps ``slot_r`` to ``entry_cpl_addr_r``
Key extractor                              +618.9 ps ``in_offset_r`` to ``window_r``
Generation unit                            +611.4 ps ``i_res_tready`` to ``ready_r``
Resolver                                   +151.9 ps action RAM row select to ``fix_syndrome_r``
Register block                             +32.6 ps  ``uncorr_count_r`` to itself
=========================================  ========  ==================================================

Failing paths
-------------

Each of these needs an RTL change, because the clock stays at 1667 ps.

Tree level, cycle 2, ``node_syndrome_r`` to ``child_over_r``
  The level keeps three cycles. Cycle 2 now counts, for every child number,
  the children of its type ahead of it, each count a small adder tree of its
  own. The range flags compare the base against the constant depth of each
  level less the count, so no add comes first, and the count picks its flag
  and adds the low three index bits. The endpoint compares are written as a
  tree of halves, because synthesis had built them as a ripple chain, and
  each cut's compares are narrowed to its field in the same cycle. The path
  left is the syndrome decode (fan-out of 29 and 15), the corrected child
  types, the count (fan-out of 7) and the flag select, 105.8 ps over at level
  0 with the fan-outs unbuffered.

Tree level, cycle 3, ``gt_r`` to the flop words of level 1's base RAM
  With one chunk per field a cut bit is now a register. Cycle 3 finishes the
  kind of every child number from registers while the chunks combine, so the
  cut bits select only the kind, the read flag and the low index bits. The
  read flag (``read_here`` of the walk) tells the next level that the lookup
  reads there, decoded a level ahead, and the next level's ports take it in
  their last gates. The paths into the next level's macros and row registers
  pass. Level 1's base RAM is small enough to be built of flops, and there
  the read flag and the lookup index still reach the write enable of every
  word, through the one address of the RAM wrapper, with fan-outs of 75, 38
  and 37 that the ideal timing leaves unbuffered. No write ever uses the
  lookup's address, so a write address of its own in the flop form of the
  wrapper would take the lookup off this path.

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
