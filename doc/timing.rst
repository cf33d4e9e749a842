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

One run of ``make synth`` on the current RTL gave these figures.

=========================================  ====================
Figure                                     Value
=========================================  ====================
Cells                                      389,687
Registers                                  69,844
Area                                       915,791 um\ :sup:`2`
Worst setup slack, layout estimate         -224 ps
Worst setup slack, ideal clock             -534.5 ps
Total negative slack, ideal clock          -913,325 ps
Failing endpoints, ideal clock             5,251
=========================================  ====================

The clock is missed, so the run fails. The worst slack of each register group,
with ideal clocks:

=========================================  ========  ==================================================
Group                                      Slack     Worst path
=========================================  ========  ==================================================
Tree level, cycle 1 (read, syndrome)       +8.7 ps   macro row select to ``node_syndrome_r``
Tree level, cycle 2 (correct, count, add)  -269.5 ps ``node_syndrome_r`` to ``child_index_r``
Tree level, cycle 3 (child select)         -27.3 ps  ``gt_r`` to the next level's ``read_row_r``
Tree leaf                                  +35.4 ps  last level to the leaf RAM row select
Bucket stage, cycle 1 (read, syndrome)     +63.5 ps  macro row select to ``syndrome_r``
Bucket stage, cycle 2 (correct, compare)   +371.9 ps ``syndrome_r`` to the range compare registers
Bucket stage, cycle 3 (match, merge)       +75.1 ps  ``best_r`` of stage 3 to ``best_r`` of stage 4
Bucket unit, clear                         -434.2 ps ``clearing_r`` to the write data of every slot macro
Command engine, fetch address add          -162.5 ps ``fetch_index_r`` to ``ar_addr_r``
Command engine, completion address adds    -193.1 ps ``write_r`` to ``aw_addr_r``
Key extractor                              +394.9 ps ``i_key_tuser`` to ``in_offset_r``
Generation unit                            +244.9 ps ``gen_r`` to the key queue
Resolver                                   +70.4 ps  ``i_res_tready`` to the result FIFO count
Register block                             -534.5 ps ``i_csr_awaddr`` to ``hit_count_r``
=========================================  ========  ==================================================

Failing paths
-------------

Each of these needs an RTL change, because the clock stays at 1667 ps.

Register block, ``i_csr_awaddr`` to ``hit_count_r`` and ``lookup_count_r``
  The write address is decoded straight from the port, arrives 333 ps into the
  cycle, fans out to 63 loads as the clear select, and then feeds the 64-bit
  counter add, which synthesis builds as a ripple chain behind the late
  select. The fix is to add the increment to the held count and apply the
  clear after the add, or to register the decoded write and clear a cycle
  later. The error-log pop from ``i_csr_araddr`` (-266.9 ps to
  ``u_log.ram_count_r``) has the same cause and fix.

Bucket unit, ``clearing_r`` to the slot macros' ``wd_in``
  One register steers the clear word into the write data of every slot macro
  of the tree (about 250 bits by 8 stages). The fix is a copy of the clear
  state in each stage.

Tree level, cycle 2, ``node_syndrome_r`` to ``child_index_r`` and ``child_bad_r``
  The path is the syndrome decode (fan-out of about 20), correction of the
  child types, the count of same-type children in full adders, then the
  select among the precomputed base sums and the depth check, about 1.9 ns in
  all. A level of four cycles fixes it: correction with the base sums and
  their range flags in cycle 2, the counts in cycle 3 and the select in cycle
  4. That adds one cycle a level, which keeps the default build at 72 cycles
  and the largest build at 112, inside the latency limits.

Tree level, cycle 3, ``gt_r`` to the next level's ``read_row_r``
  The chunk combine, the cut bits and the child select run straight into the
  next level's level compare and macro row decode. The extra cycle above also
  gives this path a register.

Command engine, ``fetch_index_r`` to ``ar_addr_r``
  The ring base plus the shifted index is a 64-bit add in one cycle. The fix
  is a running fetch address that steps by one descriptor, reloaded with the
  base when the ring restarts.

Command engine, ``write_r`` to ``aw_addr_r``
  The entry select feeds the 52-bit page increment and the completion
  address add before the burst register. The fix is to compute the next page
  address and the completion address when an entry is stored, so the start of
  a burst only selects.
