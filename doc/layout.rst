Layout
======

The requirements let a block of more than 40,000 cells be laid out at
reduced sizes or unit by unit. The full-size default build has 1,357,410
cells after synthesis, so we lay out a reduced build of the whole block on
ASAP7, from one flow configuration and one set of constraints. Every unit of
``cla_top`` is laid out in it, and none is laid out alone. The full-size
design is synthesized and timed by ``make synth`` (page "Synthesis timing").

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
is not checked and wraps around. The three units take the low bits
explicitly, so ``make lint-build`` passes with the parameters of
``PNR_BUILD``, although the reduced build is not one of the builds of
``make lint``.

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

Synthesis gives 116,833 cells (31,279 registers) and 79 macros for this
build, and the layout 157,064 cells with its taps and buffers. The key
extractor, the command engine and the register block do not shrink with the
parameters, and the flop arrays of the first tree levels keep their fixed
depths, so the reduced build stays well above 40,000 cells.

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
with separate minimum and maximum delays on every port. Up to the clock tree
step only the data inputs are timed, because the reset reaches every register
and gets its buffer tree only in placement. ``syn/layout/reset_timing.tcl``
adds the reset's delays at the clock tree step, and every later step reads
them with the rest of the SDC.

The slack checks of ``make synth`` are printed for the reduced build but do
not stop the layout, because the layout is judged after route. A netlist that
synthesis did not write still stops the run. On the current RTL both
checks pass on the reduced build, +129.5 ps with ideal clocks and +15 ps by
the layout estimate (beyond the build margin of 40 ps, page "Synthesis
timing", section "Build margin"), so ``make pnr`` prints no synthesis miss.

``make pnr`` also proves the routed netlist equal to the RTL and runs
``four_rule`` and ``random_lookup`` from unknown values on the synthesized
netlist and on the routed one (see `Equivalence`_ and `Gate-level run`_).

Layout checks
-------------

After the final report of the flow, ``syn/layout/corner_report.tcl`` writes
the slack and the electrical violations of each corner, and
``syn/layout/layout_checks.tcl`` checks the routed design in the same
session, with the final parasitics and constraints loaded. Both use only
OpenROAD's own commands. ``syn/layout/summary.py`` then reads these reports
and the flow's own, and prints the figures below. It fails when a step did
not finish, a report or a line of one is missing or a line does not parse.
It fails the run when any of these checks misses:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Check
     - How it is made
     - Fails on
   * - Slack
     - Worst setup and hold slack at ``WC`` and ``BC``
     - a negative slack
   * - Router DRC
     - The router's violation report, against its own count
     - any violation
   * - Every net routed
     - Every net other than power and ground with two or more pins
       (instance and block terminals) must have a wire with at least one
       shape in the final database
     - an unrouted net, or no net examined
   * - Stated clock
     - The period of ``clk`` in ``6_final.sdc`` and in the final timing
       must equal ``clock_period`` of ``syn/cla_top.sdc`` and of
       ``syn/layout/cla_top.sdc``, and the specification's 1,667 ps
       (``CLOCK_PERIOD_PS`` in the Makefile)
     - a mismatch
   * - Electrical
     - Maximum slew and capacitance violations at ``WC`` and ``BC``
     - any violation
   * - Port delays
     - The constraints that the final timing holds are written out and read
       back. Every input except the clock and every output must have a
       minimum and a maximum delay, each for both edges.
     - a missing delay, or no port
   * - Unconstrained endpoints
     - Endpoints that an unconstrained path reaches, late or early
     - any such endpoint, or no endpoint
   * - Units
     - Cells whose names hold each unit instance of ``cla_top``, with
       ``u_tree`` and ``u_bkt`` for every tree
     - a unit without cells

OpenSTA's ``check_setup`` is not used for the port delays, because it takes
a port with only a maximum or only a minimum delay as constrained. On a small
design an input without its minimum delay and an output without its maximum
delay both passed it, and the check above found both. The same holds for its
unconstrained endpoints, which it counts only where no clocked path arrives.

The netlist is flat, and only registers and macros keep their hierarchical
names (``g_tree[0].u_bkt.head_best_r``). Combinational cells and the
router's buffers get generated names, so the cell count of a unit is mostly
its registers and the rest of the cells are listed as other. A unit that
synthesis dropped still fails the check, because its registers and macros go
with it.

The electrical violations are counted from the report of each corner. The
count over the whole design, which counts a pin that violates at any corner
once, must lie between the largest count of a corner and their sum, or the
summary fails, so that a report that was read wrongly cannot pass as zero.
The fanout count is printed but cannot fail, because neither the ASAP7
libraries nor our constraints set a fanout limit.

The proofs and the gate-level runs that follow the summary fail
``make pnr`` on their own (see `Equivalence`_ and `Gate-level run`_).

Results
-------

The figures are from ``make pnr`` on the reduced build
(``min-t1-n4-b4-o8-d292-2048-512-2048``) and the current RTL, after
detailed route (see `What was run`_). The clock is 1,667 ps at both corners,
and the power is the flow's estimate with its default switching activity,
not from a simulation.

==================================  ===============  ===============
Figure                              WC (SS, 100 C)   BC (FF, 25 C)
==================================  ===============  ===============
Setup WNS                           +96.1 ps         +578.3 ps
Setup TNS                           0 ps             0 ps
Hold WNS                            +32.9 ps         +10.9 ps
Hold TNS                            0 ps             0 ps
Total power                         172 mW           190 mW
Max slew violations                 0                0
Max capacitance violations          0                0
Max fanout violations               0                0
==================================  ===============  ===============

.. list-table::
   :header-rows: 1
   :widths: 34 34

   * - Figure
     - Value
   * - Standard cells, taps included,
       fill cells not
     - 157,064
   * - Macros
     - 79
   * - Core area
     - 138,469 um\ :sup:`2`
   * - Utilization (macros included)
     - 42.1 %
   * - Router DRC violations
     - 0
   * - Unrouted nets, of 148,205 examined
     - 0
   * - Ports without a minimum or maximum delay, of 777 inputs (clock
       left out) and 548 outputs
     - 0
   * - Unconstrained endpoints, of 38,504
     - 0
   * - Clock period in ``6_final.sdc`` and in the final timing
     - 1,667 ps

The worst slew and capacitance checks pass by 49.2 ps and 15.4 fF (the
flow's report over both corners). The units hold these cells and macros:

====================  ========  ======
Unit                  Cells     Macros
====================  ========  ======
``u_key``             875       0
``u_gen``             772       0
``u_key_pipe``        912       0
``u_meta_pipe``       1,073     0
``u_ovf``             4,508     0
``u_res``             2,247     5
``u_ctr``             1,396     48
``u_ecc``             287       0
``u_upd``             4,150     0
``u_csr``             4,426     0
``g_tree[0].u_tree``  7,459     14
``g_tree[0].u_bkt``   3,929     12
Other                 112,182   0
====================  ========  ======

The cells of the units and the other cells add up to the 157,064 standard
cells without the 12,848 tap cells. The units hold 32,034 cells against the
31,279 registers of the netlist, because the router names the 755 tie cells
that it puts at macro and register pins after their macro or register.

Hold at the inputs needs many buffers, because the input delay of 40 ps is
taken against the clock at the port while the clock reaches the registers
through the clock tree. Hold repair inserted 11,067 buffers at the clock tree
step and 6,547 more after global route.

Equivalence
-----------

The routed netlist is proved equal to the RTL in two steps, and both must
pass:

1. The synthesized netlist against a reference of the RTL. The macros are
   compared at their pins and the registers are free (mode replace), so
   registers that synthesis merged or dropped do not stop the proof. The
   stages that synthesis wrote for the netlist guide the search.
2. The routed netlist against the synthesized netlist, register by register.
   The router keeps all 31,279 registers of the synthesized netlist under
   their names and adds only buffers, clock tree cells, hold buffers and
   resized or rebuilt gates between them, so every register, port and macro
   pin is paired and the proof is combinational.

The second step is strict, so the routed netlist has the same registers with
the same next-state and output functions as the synthesized one, and it
therefore meets the RTL wherever the synthesized netlist does. A third job
checks that the second step can fail. It changes one cell in a copy of the
routed netlist (the first ``AND2`` cell of the file becomes the ``OR2`` cell
of the same size) and passes only if the checker reports a difference. No
answer fails it, as it fails the two proofs, whose budget is
``PNR_EQUIV_TIMEOUT`` (1,800 s).

.. list-table::
   :header-rows: 1
   :widths: 42 26 10

   * - Job of ``make pnr``
     - Result
     - Wall time
   * - Synthesized netlist against the RTL
     - equal
     - 53 s
   * - Routed netlist against the synthesized
       netlist, register by register
     - equal
     - 5 s
   * - The same with a planted fault (instance
       ``_115773_``)
     - difference found at the data input of
       ``root_r[0]`` of tree 0
     - 4 s

We prove the routed netlist against the synthesized one, and not straight
against the RTL, because a proof of that kind with a planted fault gave no
answer within 900 s, so a real fault would most likely show only as no
answer. A fault that synthesis made would show the same way in the first
step, which still fails ``make pnr`` without pointing to it.

Gate-level run
--------------

The testbench's ``cla_top`` is replaced by ``dv/gates/cla_top_gates.sv``,
which wraps the netlist and checks at every clock edge after the first one
in reset that each control output is known: the valid and ready signals
of every port and the interrupt. ``o_axi_wlast`` is checked only while
``o_axi_wvalid`` is high, because its beat counter has no reset, in the RTL
as in the netlist. The cells are the platform's Verilog models, run without
timing, and the macros are our models in ``rtl/macros``. Every register
starts unknown.

Both netlists of the same build run the two tests, the synthesized one
first, with their logs in ``build/pnr/<build>/gates-synthesized`` and
``build/pnr/<build>/gates``. The routed run starts even when the synthesized
one fails, and ``make pnr`` fails if either run fails or its netlist is
missing. The synthesized netlist uses only cells of the same models and has
no fill or tap cells, so it runs under the same wrapper as it is.

On the reduced build both tests passed on both netlists, with every control
output known at every checked edge, so the block leaves reset with its
control outputs known:

.. list-table::
   :header-rows: 1
   :widths: 20 26 26

   * - Netlist
     - ``four_rule``
     - ``random_lookup``
   * - Synthesized
     - 4,882 edges, 3 s
     - 28,095 edges, 8 s
   * - Routed
     - 4,882 edges, 3 s
     - 28,095 edges, 11 s

To see the synthesized run fail, we tied input ``A`` of the ``NAND2`` cell
that drives ``o_res_tvalid`` (instance ``_132024_``) to ``1'bx`` in a copy
of the synthesized netlist and ran ``make pnr-gates`` with ``SYNTH_DIR``
pointing at the copy. Both tests failed. The testbench reported an unknown
result valid and no results, the wrapper counted an unknown control output
at all 3,000,000 checked edges, and each test ran to the watchdog at
3,000,000 cycles, about 33 minutes a test. The routed run still passed, and
``make pnr-gates`` exited with an error.

What was run
------------

Every figure of this page is of the current RTL and scripts. These were run
on the reduced build, on an eight-core machine:

* ``make synth`` and then ``make pnr`` in a clean clone, without a network:
  both passed, ``make synth`` in 287 s and ``make pnr`` in 331 s, with the
  figures above. The venv of the table builder took NumPy from the host.
* ``make test`` with the parameters of ``PNR_BUILD`` and ``JOBS=6`` ran the
  whole list on the reduced build: all 158 tests passed in 141 s of wall
  time, with a latency of 36 cycles and a write gap of at most 70 cycles.
  The RTL has not changed since.
* The layout checks were shown to fail by deliberate test bugs, each applied
  to a copy and never to the project. Four were made in a copy of
  ``syn/layout/cla_top.sdc`` and laid out by the real flow (``make
  pnr-layout pnr-summary`` on the netlist of the unchanged build), beside
  an unchanged copy that passed:

  .. list-table::
     :header-rows: 1
     :widths: 36 24 40

     * - Change
       - Figures after route
       - Summary
     * - ``set_output_delay -min`` line deleted
       - slacks as unchanged
       - fails, 548 outputs without a minimum delay and 497 unconstrained
         endpoints
     * - ``output_delay_max`` 1,500 ps
       - setup -626.6 ps (WC), -263.8 ps (BC)
       - fails on setup at both corners
     * - ``output_delay_min`` -700 ps
       - hold -336.6 ps (BC)
       - fails on hold at ``BC``
     * - ``clock_period`` 1,700 ps
       - every slack positive
       - fails on the clock period

  The others were planted in copies of a finished layout or of its reports:

  .. list-table::
     :header-rows: 1
     :widths: 45 55

     * - Planted fault
       - Summary
     * - Wire of net ``u_key.coarse_len_r[0]`` removed from the database
       - 1 unrouted net
     * - The 287 cells of ``u_ecc`` renamed
       - no cells in ``u_ecc``
     * - Minimum input delay of ``i_axi_rdata[5]`` removed from the final
         constraints
       - 1 missing port delay, 12 unconstrained endpoints
     * - Maximum output delay of ``o_irq`` removed
       - 1 missing port delay, 1 unconstrained endpoint (``o_irq``)
     * - Both delays of ``i_rst_n`` removed
       - 2 missing port delays, 5,874 unconstrained endpoints
     * - A 1,700 ps clock in ``6_final.sdc``
       - clock period mismatch
     * - ``clock_period`` set by an expression
       - line not parsed
     * - Negative hold slack at ``BC`` in the corner report
       - hold slack at ``BC``
     * - Two slew violations at ``WC`` in the corner report
       - slew violations at ``WC``
     * - A design count of slew violations above the sum of the corners
       - counts do not add up

* The gate-level fault of `Gate-level run`_, in a copy of the synthesized
  netlist.

Not run: a DRC or LVS check beyond the router's own, a power estimate from
simulated activity, and the layout of any other build.
