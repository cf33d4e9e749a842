Layout
======

The full-size default build is over a million cells, far beyond what the
layout flow takes in minutes, so we lay out a reduced build of the block on
ASAP7. It keeps every unit and every kind of storage of the default build at
the smallest sizes the parameters allow. The full-size design is synthesized
and timed by ``make synth`` (see ``doc/timing.rst``).

Reduced build
-------------

``make pnr`` takes the parameters of ``PNR_BUILD`` in the Makefile:

===================  ===========  ========  ==========================================
Parameter            Default      Layout    Why
===================  ===========  ========  ==========================================
``PROFILE``          ``ipv4``     ``min``   The key extractor and every compare grow
                                            with the key. ``min`` still has a prefix
                                            field and a range field.
``NUM_TREES``        4            1         One tree pipeline and its bucket unit.
                                            The resolver still picks between the tree
                                            and the overflow bank.
``NODE_STAGES``      12           4         Levels 0 to 2 have fixed depths, so four
                                            levels give the three fixed levels and
                                            one shared-depth level.
``BUCKET_STAGES``    8            4         ``ovf_directed`` needs four bucket stages.
``OVF_ENTRIES``      256          8         Some entries, so that the bank's compare
                                            and min-tree are built.
``NODES_PER_TREE``   4096         292       Level 3 gets 128 words.
``LEAVES_PER_TREE``  8192         2048      One leaf macro.
``RULE_SLOTS``       49152        512       128 buckets per stage, which the fixed
                                            indices of the engine's unit tests
                                            need. A slot RAM stays in macros.
``ACTIONS``          8192         2048      Action records and both counter copies
                                            stay in macros.
===================  ===========  ========  ==========================================

The four depths are build parameters of the Makefile. Only a depth that
differs from its default becomes a define (``CLA_NODES_PER_TREE`` and so on),
which the RTL package, the testbench package, the unit testbenches that
restate the depths and the table builder read, and the build name then ends
in ``-d`` and the four depths. The default build therefore has no define and
is unchanged. The index widths of the descriptors, the slots and the ports
stay those of the full depths, so on the reduced build the leaf, action and
counter RAMs take only the low bits of a 13-bit index. The engine refuses a
host index past the reduced depth, but an action index carried by a rule slot
is not checked and wraps around. slang reports these three truncations, and
the reduced build is not one of the lint builds.

The reduced build keeps these kinds of storage:

======================================  ==============================================
Storage                                 Where
======================================  ==============================================
Single-port macros (``fakeram7``)       node RAMs of levels 1 to 3, base RAMs of
                                        levels 2 and 3, leaf RAM, slot RAMs, action
                                        RAM, both counter copies (76 macros)
1R1W macros (``fakeregfile_64x64``)     result FIFO (3 macros)
Flop arrays of the RAM wrapper          node RAM of level 0, base RAMs of levels 0
                                        and 1, visibility RAMs, error log
Flop registers                          overflow bank (8 entries), key profiles
======================================  ==============================================

Synthesis gives 110,166 cells (29,512 registers) and 79 macros for this
build. That is more than the 80,000 cells we aimed at, because the key
extractor, the command engine and the register block do not shrink with the
parameters, and the flop arrays of the first tree levels keep their fixed
depths.

Flow
----

``make pnr`` synthesizes the reduced build at the slow corner, as ``make
synth`` does, and hands the netlist to the stock OpenROAD-flow-scripts flow
for ASAP7, which runs through to GDS with the router named in
``tools/README.rst``. The flow settings are in ``syn/layout/config.mk``:

* fakeram and fakeregfile LEF and Liberty views as additional files, with
  the one Liberty view of each macro in both corners;
* corners ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V, 25 C), with
  ``WC`` for placement and repair;
* a halo of 2 um around every macro;
* a core utilization of 40 % and a placement density of 0.55.

The constraints in ``syn/layout/cla_top.sdc`` are those of synthesis (a
1,667 ps clock, 40 ps and 333 ps on inputs, -20 ps and 333 ps on outputs),
with separate minimum and maximum delays on every port. Before placement only
the data inputs are timed, because the reset reaches every register and has
no buffer tree yet. ``syn/layout/reset_timing.tcl`` adds the reset's delays
at the clock tree step, and every later step reads them with the rest of the
SDC. After the final report ``syn/layout/corner_report.tcl`` writes the setup
and hold slack of each corner.

``syn/layout/summary.py`` then reads the flow's reports and prints the
figures below. It fails when a step did not finish, a report or a section of
one is missing or a line does not parse, and it fails the run when setup or
hold slack is negative at either corner or the router left a DRC violation.

``make pnr`` also proves the synthesized netlist, and the routed one, equal
to the RTL, and runs ``four_rule`` and ``random_lookup`` on the routed
netlist from unknown values (see "Gate-level run" below).

Results
-------

The figures are from one run of ``make pnr JOBS=3`` on the reduced build
(``min-t1-n4-b4-o8-d292-2048-512-2048``), after detailed route. The clock is
1,667 ps at both corners, and the power is the flow's estimate with its
default switching activity, not from a simulation.

==================================  ===============  ===============
Figure                              WC (SS, 100 C)   BC (FF, 25 C)
==================================  ===============  ===============
Setup WNS                           +211.2 ps        +668.6 ps
Setup TNS                           0 ps             0 ps
Hold WNS                            +24.4 ps         +10.3 ps
Hold TNS                            0 ps             0 ps
Total power                         169 mW           186 mW
==================================  ===============  ===============

==================================  ==================================
Figure                              Value
==================================  ==================================
Standard cells, taps included,      150,648 (10,159 of them hold
fill cells not                      buffers of the clock tree step)
Macros                              79
Core area                           136,327 um\ :sup:`2`
Utilization (macros included)       42.1 %
Router DRC violations               0
==================================  ==================================

The first run, with 256 rule slots, gave +92.0 ps of setup slack at WC and
+11.8 ps of hold slack at BC, also with no DRC violation. So both runs met
the 1,667 ps clock at the first attempt. The macros take most of the power
(143 mW at both corners), because their Liberty views carry a fixed internal
power per access.

Hold at the inputs needs many buffers, because the input delay of 40 ps is
taken against the clock at the port while the clock reaches the registers
through the clock tree. The clock tree step inserted 10,159 hold
buffers, and the worst hold endpoints during repair were the registers right
behind the key port (``in_flow_r`` of ``cla_key``).

Equivalence
-----------

The equivalence checker proves a netlist equal to a reference of the RTL,
with the macros compared at their pins and the registers free (mode replace),
so that registers that synthesis merged or dropped do not stop the proof. The
synthesized netlist is proved with the stages that synthesis wrote for it as
hints. The routed netlist has clock tree and hold buffers and resized cells,
and is proved without hints. Only an exit status of 0 passes, and a proof
that gives no answer within ``PNR_EQUIV_TIMEOUT`` (1,800 s) fails.

In the run of ``make pnr`` above, the synthesized netlist was proved equal to
its RTL in 7.5 minutes of wall time, with 79 macros compared at their pins.
The synthesized netlist of the first build (256 rule slots) was also proved
equal, in 9 minutes of wall time and 148 s of processor time. The proof of the
routed netlist had not ended after 16 minutes when this page was written, so
it has no result here.

Gate-level run
--------------

The testbench's ``cla_top`` is replaced by ``dv/gates/cla_top_gates.sv``,
which wraps the netlist and checks at every clock edge, from the first edge
in reset on, that each control output is known: the valid and ready signals
of every port and the interrupt. ``o_axi_wlast`` is checked only while
``o_axi_wvalid`` is high, because its beat counter has no reset, in the RTL
as in the netlist. The cells are the platform's Verilog models, run without
timing, and the macros are our models in ``rtl/macros``. Every register
starts unknown.

``four_rule`` and ``random_lookup`` passed on the routed netlist of the
reduced build, with every control output known at each of 4,880 and 28,093
clock edges, so the block leaves reset with its control outputs known. The
same two tests passed on the synthesized netlist before layout. The tests
took 1.5 minutes together.

What was run
------------

These were run on the reduced build, on an eight-core machine shared with
other jobs (load average 25 to 32):

* ``make pnr JOBS=3``: synthesis, the flow to GDS and the summary passed.
  Synthesis and the flow took 48 minutes of wall time. The first run, of
  ``make pnr-layout`` on the build of 256 rule slots, took 26.5 minutes of
  wall time and 948 s of processor time, with a peak of 2.5 GB. With the
  proof of the synthesized netlist (148 s of processor time, 9 minutes of
  wall time) that is at least 10.4 minutes on two cores even if both stay
  busy throughout, so ``make pnr`` is not in ``.ci/run``.
* ``make test`` with the parameters of ``PNR_BUILD`` and ``TESTS="four_rule
  random_lookup latency ovf_directed unit:*"``: 66 of 69 tests passed, and
  ``latency`` measured 36 cycles. ``upd_opcodes`` failed on indices past the
  reduced leaf depth, which its testbench now takes from the build, and then
  passed with the other nine engine tests. ``regs_header`` fails by design,
  because the register header gives the full depths. ``ovf_directed`` fails on
  this build shape at the full depths too (a table read of an overflow entry
  never completes), and is listed as a known issue.
* The unit tests of the tree, the engine and the counters, and the lint of
  the default build, passed after the depth changes, so the default build is
  unchanged.

Not run: a DRC or LVS check beyond the router's own, a power estimate from
simulated activity, and the layout of any other build.
