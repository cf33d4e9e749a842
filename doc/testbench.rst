Top-level testbench
===================

The testbench ``cla_tb`` (``dv/tb``) drives ``cla_top`` through models of the
parser, the downstream consumer and the host, and checks every result against
a transaction-level reference model written from "Coloane-ACL interface
specification". It runs in the simulator and in Verilator from the same
sources, so it keeps to plain modules, tasks, classes and queues. Two
limits of Verilator shape the code here, and the others are described in `Running in Verilator`_.
Where it does not inline a task that waits, it refuses the task's ``ref``
arguments (``IMPURE``), so such a task passes its queues back as ``output``
(``host_twelve_both``). An associative array that a forked process reads lives in the
module, not in the task that forks, because the C++ that Verilator makes
cannot write one that the fork has captured. A test is chosen with ``+TEST=<name>`` and
ends with one line, ``TEST <name> PASSED checks=<n> results=<m>`` (``m``
results compared) or ``TEST <name> FAILED ...``. The testbench takes its random seed from ``+SEED=<n>``
only, so a run by hand names it there as well as in the simulator's seed
option. Each line of ``dv/tests/tests.txt`` is ``<name> <kind> <seed>
[plusargs]`` with a positive seed; kind ``top`` runs ``cla_tb`` with the
build parameters and ``+CASE_DIR`` set to the tables that ``make test`` has
the table builder write for the build, ``unit:<dir>`` runs ``cla_<dir>_tb``
at its own parameters, and ``py`` runs a Python script. A testbench fails on
an unknown ``+TEST`` name. A failed test, a test that checked nothing and a hung test (the cycle
watchdog, ``+MAX_CYCLES``) all exit non-zero. The start-up check of the slot
layout does not count as a check of the test. Every test that sends keys
(all but the register and command-engine tests that name no key) must also
have compared at least one result, so a lookup test whose keys never arrive
fails even if its other checks pass.

Files
-----

=========================  ==================================================
File                       Contents
=========================  ==================================================
``cla_tb_pkg.sv``          Rules, descriptors, the text reader, the reference
                           model and the scoreboard
``cla_tb_env.sv``          Handles shared by the modules (model, scoreboard,
                           cycle number, protocol error count)
``cla_tb_parser.sv``       Key stream source
``cla_tb_consumer.sv``     Result stream sink with backpressure
``cla_tb_csr.sv``          AXI4-Lite master for the CSR port
``cla_tb_axi_mem.sv``      Host memory behind an AXI4 slave
``cla_tb.sv``              Top: DUT, ring driver, helpers, dispatcher
``cla_tests_top.sv``       Lookup, reset, rate and update tests
``cla_tests_host.sv``      Command-engine tests
``cla_tests_ctr.sv``       Counter tests
``cla_tests_ovf.sv``       Overflow bank tests
``cla_tests_ecc.sv``       ECC and scrubber tests
``cla_tests_scrub.sv``     Scrubber tests that stop before the pass ends
``cla_tests_param.sv``     Key-profile tests, and the cases of small builds
``cla_tests_soak.sv``      The soak test, every feature at once
``cla_tests_rules.sv``     Halt causes, kept completions across a
                           ``CPL_BASE`` change, action registers written
                           under keys, unaligned CSR accesses
``cla_tests_sweep.sv``     A host write swept across one scrub, cycle by cycle
``cla_tb_cover.sv``        Cover points, bound into the design and ``cla_tb``
``cla_tb_watch.sv``        Access bus observer of one unit, bound into
                           ``cla_top``
=========================  ==================================================

Reference model and scoreboard
------------------------------

The model keeps one rule set and one action table per commit epoch. Epoch 0
starts at reset with no rules and all actions zero. Each ``COMMIT`` placed on
the ring starts the next epoch with the pending rule set (given by the test,
usually from a rule file) and the pending action table. An ``ACT_WR`` changes
the pending table, so it belongs to the epoch that the next ``COMMIT``
starts, because the host only writes shared words that no live epoch can
reach. The model applies the key profiles itself, searches the epoch's rules
linearly for the lowest ``{prio, rule_id}``, and builds the whole 192-bit
result word. ``DEFAULT_ACTION`` and ``FAIL_ACTION`` are kept as the tests
program them.

Two additions cover broken tables. An epoch can hold error regions (rules
whose keys must give an error result) and uncorrectable action indices (an
``ACT_WR`` that took ``ECC_INJECT``).

The overflow bank is kept as the host wrote it: a slot word per entry and a
visibility bit per entry and generation, each with its ECC state (good,
corrected, uncorrectable) from ``ECC_INJECT``. A ``COMMIT`` takes a snapshot
of the entries that the new epoch's generation sees, lowest entry first. The
lookup takes the best tree rule and the best bank entry, and the bank wins
only with a strictly lower ``{prio, rule_id}``, so an exact tie goes to the
trees and a tie inside the bank to the lower entry. An uncorrectable entry
that is visible in the epoch's generation (an uncorrectable visibility bit
counts as set) turns every lookup of the epoch into an error, and a
corrected visible entry makes every lookup a corrected one.

Every lookup counts on one counter index: the winning rule's action index,
``DEFAULT_ACTION`` on a miss, ``FAIL_COUNTER`` on an error of the search or
the action read. ``start_up`` programs ``FAIL_COUNTER`` to the second-last
counter pair of the build (0x1ffe, or 0x7fe with the 2,048 actions of the
layout's reduced build) so that error results never share a counter with an
action. ``model.lookup_info``
returns the counter index with the expected word, and the hooks for broken
words are ``model.pending_errors`` (search errors in a key region),
``model.write_action`` (uncorrectable action), ``model.write_ovf`` (entry
state) and ``model.counters.set_state`` (a counter copy corrected or
uncorrectable by other means than ``ECC_INJECT``).

Counter model
-------------

The counter model keeps both copies of every pair. A key accepted at cycle
``t`` counts in the copy given by the parity of its edge number, where edge
0 is the first edge after ``apply_reset`` releases ``i_rst_n``
(``sb.copy_of``). Each result's hit field must be the packet count of that
copy after the hit, and the model adds one packet and the key's length.

A ``CTR_RD`` or a ``TBL_RD`` of a counter takes effect at one point in each
copy's stream of hits, which the ports do not show. The model therefore keeps
a small set of hypotheses per copy while a read is open: for every way the
hits seen since the read was placed on the ring can fall around it, the value
the read takes and the value after it. Each result keeps only the
hypotheses that explain its hit field. After a read-and-clear the first hit
of the copy shows where the clear fell, because its hit field restarts at 1.
The read settles once its completion has arrived and every key accepted
before that cycle has its result. Its sum (or readback data) and ECC flags
must then equal those of some pair of hypotheses of copies A and B, and only
the hypotheses that agree with it go on.

The hit field check is therefore exact for every result of a counter with no
open read. While a read of that counter is open, a result is accepted if its
hit field is the next count either before or after the read (the restart
from zero for a clear), and the choice it makes binds every later result and
the read's sum. A read with ``clear = 0`` cannot be placed by the hit fields,
so its sum is accepted if it equals the copies' values at some point in each
copy between the ``ring_submit`` and the settle, and nothing after it
depends on the choice.

``finish_test`` ends every lookup test with a ``CTR_RD`` (``clear = 0``) of
every counter the test reached since its last reset, once all keys are
drained, and checks the sums against the model like any other read. The
result of these final reads is exact, because no key is in flight. It prints
``counter sums`` with the number of counters read and their packets.

The scoreboard expects exactly one result per accepted key, in key order,
and counts each comparison in ``sb.result_checks``. A result may belong to
any epoch from the one in force at the key's acceptance
(the number of ``COMMIT`` completions seen by then) to the last ``COMMIT``
behind a doorbell when the result leaves, whose parity is the result's
``gen`` bit and which is not older than the previous key's epoch. Among those
it takes the oldest epoch whose expected word equals the result, with the
hit field masked (and the error bit, when the search itself gives no error,
since a counter error sets it). The counter model then checks the hit field
and the error bit. Back-to-back ``COMMIT`` descriptors are therefore legal.

A test may also rewrite a shared action record while keys of the live
generation read it, which "Coloane-ACL interface specification" allows with
either record seen.
It puts the new record in ``sb.in_place_record`` under the action index and
a cycle in ``sb.in_place_until``. A key accepted up to that cycle may show
the epoch's record or the new one, and a later key only the new one.
``scrub_action_race`` sets the cycle once the write's completion is seen.

A ``DEFAULT_ACTION`` or ``FAIL_ACTION`` write with keys in flight is handled
the same way. The test gives the model the new values and keeps the old ones
in ``sb.reg_old_default`` and ``sb.reg_old_fail``. A key accepted up to
``sb.reg_old_until`` may show the old values, and only a key accepted from
``sb.reg_new_from`` on may show the model's, so a key between the two may
show either. A result's action record and its counter both follow the
values it shows. ``sb.reg_seen`` counts the results that the two tell
apart, by the values shown and by whether the key could show both.
``action_csr_in_flight`` sets the two limits at the edges of the write (test
plan, section "Halts, the completion ring and register timing"). With
``reg_old_until`` at -1, the state after reset, the model's values alone
apply.

Models
------

The parser model (``u_parser``) sends the keys queued with ``push`` in one of
four modes: every cycle, a pattern of ``pattern_on`` keys in every
``pattern_period`` cycles (119 of 120 by default), bursts with gaps, or a
random chance per cycle. A key whose ``gap`` field is ``n`` is offered only
after ``n`` idle cycles, so it is accepted ``n + 1`` cycles after the key
before it when the port is ready. It follows the AXI rules and stamps each key with a
unique flow tag. The consumer model (``u_consumer``) is always ready, ready at
random, or ready at random with long stalls, and ``hold`` forces ready low.

The host memory (``u_mem``) is a sparse byte memory with these settings:

======================  ====================================================
Setting                 Meaning
======================  ====================================================
``read_latency``        Cycles from an accepted read address to its data
``write_latency``       Cycles from the last write beat to the response
``ready_pct``           Chance of ``awready``, ``wready`` and ``arready``
``read_error_burst``    The n-th read burst from now answers
                        ``read_error_resp`` (SLVERR by default)
``write_error_burst``   The same for write bursts
``add_error()``         An address range that answers an error response on
                        reads or writes, for a number of bursts or for ever
======================  ====================================================

It checks the master's requests against the host memory port rules (ID 0,
16-byte beats, INCR, full strobes, 8-beat reads, 1- or 4-beat writes, valid
held with a stable payload). ``write_block`` and ``read_block`` access the
memory directly.

Ring driver
-----------

The ring driver in ``cla_tb.sv`` sets up a command ring of ``cmd_size``
entries at ``cmd_base`` and a completion ring of ``cpl_size`` entries at
``cpl_base`` (``ring_init``), and a poller that reads ``CPL_PROD``, checks
each new completion and writes ``CPL_CONS``. Every descriptor placed with
``ring_submit`` records the completion it must produce (its ring index,
opcode and status), and completions must arrive in that order. A descriptor
that sets ``expect_status`` (the ``status=`` token of the text form) expects
that status instead of the usual one. The usual status is ``OK``, or
``RANGE`` where the descriptor's address is past the build (an overflow
entry at or above ``OVF_ENTRIES``, ``OVF_WR`` with neither flag, a counter
index at or above 8,192, a counter copy above 1). A descriptor whose usual
status is ``OK`` changes the model as it is placed: ``COMMIT``, ``ACT_WR``
and ``OVF_WR`` change the pending epoch, and ``CTR_RD`` and ``TBL_RD`` of a
counter open a read in the counter model. The completion of a ``CTR_RD`` is
checked by the counter model, other completions must be zero above the
status except the ECC flags of ``TBL_RD``.

.. list-table::
   :header-rows: 1
   :widths: 38 38

   * - Task or variable
     - Use
   * - ``start_up()``
     - Reset, wait for the memory clear, set
       up both rings, ``FAIL_ACTION`` and
       ``FAIL_COUNTER``
   * - ``arm_inject(value)``
     - Write ``ECC_INJECT``; the model gives
       it to the next executed write or
       ``CTR_RD``
   * - ``ring_submit(desc)``
     - Place one descriptor, waiting for room
   * - ``submit_text(line)``
     - The same from one line of text form
   * - ``ring_doorbell()``
     - Write ``CMD_PROD``
   * - ``ring_wait_idle()``
     - Wait until every descriptor has its
       completion
   * - ``cpl_expect``
     - Completions still expected, oldest
       first; a test that retries a
       descriptor after a halt puts it back
   * - ``cpl_log``
     - Every completion word seen
   * - ``cpl_hold``
     - Stop consuming completions (full
       completion ring)
   * - ``csr_write()``, ``csr_read()``,
       ``csr_expect()``, ``u_csr.write()``,
       ``u_csr.read()``
     - CSR access; the first two check for
       an OKAY response, the last two return
       the response
   * - ``check(ok, what)``
     - Count a check, and a failure if not ok

A command-engine test is a task in ``cla_tests_host.sv`` named in
``run_host_test``. To halt and restart the ring, a test expects the failing
status on the failing descriptor, then writes ``CMD_CONS`` if it skips it
and ``CTRL.RESUME``.

Text form
---------

Test cases are files in ``dv/tests/cases`` (typed in) or in the folder given
by ``+CASE_DIR`` (the table builder's output), named ``<case>.desc``,
``<case>.rules`` and ``<case>.keys``. ``#`` starts a comment, tokens are
``name=value``, numbers are decimal or ``0x`` hex, and field names are those
of the layout (``SA DA proto SP DP flags``). A field of another layout is
ignored, so a case typed in for ``ipv4`` also runs on ``min`` and ``ipv6``.
In a 128-bit field, a dotted IPv4 address means the IPv4-mapped address
``::ffff:a.b.c.d``, and a prefix length on it counts from bit 96, so
``140.116.82.0/24`` is ``::ffff:140.116.82.0/120``.

A descriptor file holds one descriptor per line, in ring order::

    NODE_WR tree=0 level=3 index=0x040 cut=DA:0x8c745000,DP:79 child=I,L,L,E nbase=4:0x010 lbase=0x0100 gen=1
    LEAF_WR tree=0 index=0x0100 bucket=0x012 mask=0x0003
    RULE_WR tree=0 stage=1 bucket=0x012 id=2 prio=2 SA=140.116.82.0/24 DA=140.116.20.77/32 proto=6 SP=* DP=80 act=DENY vis=0x03 gen=1
    ROOT_WR tree=0 root=3:0x040 gen=1
    ACT_WR index=2 rec=0x0000000000000002 name=DENY
    COMMIT
    CTR_RD ctr=0x0002 clear=1
    TBL_RD table=NODE tree=0 level=3 index=5 gen=0 addr=0x10000
    RAW opcode=0x3f tree=1 write_a=1 data_a=0x1234

``cut=`` and ``child=`` make a ``NODE_WR`` write the content word (a cut's
field may also be a number, the field id), ``nbase=`` and ``lbase=`` write
the base word of generation ``gen=``. A ``RULE_WR`` with rule content writes
the slot, ``valid=0`` alone writes an empty slot, and ``vis=`` writes the
visibility word of generation ``gen=``. ``root=`` is ``level:index``,
``leaf:index`` or ``none``. A ``ROOT_WR`` is sent with ``write_b`` set.
``name=`` on an ``ACT_WR`` lets later lines write ``act=DENY``. ``RAW`` builds
a header from explicit field values (``opcode tree gen write_a write_b clear
table stage index rdbk_addr``) and optional ``data_a=`` and ``data_b=``. Any
descriptor may carry ``status=`` with the status its completion must show.

Field values are ``a.b.c.d/len``, ``0x<hex>/len`` or ``*`` for prefixes,
``lo-hi``, one value or ``*`` for ranges, and ``value/mask``, one value or
``*`` for value-mask fields. A field left out is ``*``.

A rule file holds the rule set of one epoch, ``RULE`` lines with the same
fields and ``ACTION name=... rec=...`` lines. A key file holds ``KEY`` lines
with plain field values and optional ``profile=`` and ``expect=`` (a rule id
or ``miss``, from the case's source)::

    KEY SA=140.116.82.1 DA=140.116.20.77 proto=6 SP=1333 DP=80 expect=2

Tests
-----

========================================  ======================================
Test                                      What it checks
========================================  ======================================
``four_rule``                             Table 1 of "Fast Packet
                                          Classification using Recursive
                                          Endpoint-Cutting and Bucket
                                          Compression on FPGA" (section 2.1)
                                          as a leaf root and as a one-level
                                          tree, with the paper's three packets
``first_key_after_reset``                 A key offered from the first cycle
                                          after reset waits for the clear
``reset_mid_traffic``                     Reset with keys in flight, results
                                          held and descriptors in flight
``csr_first_cycle``                       CSR reads and writes in the first
                                          cycle after reset, reset values,
                                          unmapped and read-only registers
``backpressure``                          Random and long consumer stalls
``throughput_200k``                       200K keys on every cycle: input
                                          stalls and result bubbles
``latency``                               Latency of every key equals
                                          ``LATENCY``
``finding1_base_write``                   Generation-1 base words written to
                                          nodes in use by generation 0
``finding2_commit_backpressure``          ``COMMIT`` with old results held,
                                          then ``ACT_WR`` to old actions
``finding7_fifo``                         No stall with the FIFO at exactly
                                          ``LATENCY + 4``
``finding11_malformed``                   Each malformed-table case and
                                          uncorrectable node, slot and action
``finding12_back_to_back_commit``         Two ``COMMIT`` descriptors with no
                                          key between them
``random_lookup``                         Random keys against ``+CASE`` (or the
                                          typed-in twelve-rule tree)
``key_profiles``                          Non-identity profiles, all eight ids
``host_ring_wrap``, ``host_readback``     Ring wrap and a readback block
``ctr_repeat_hits``                       Hits on one counter at distances 1
                                          to 16, on every cycle and with idle
                                          cycles between, and read-and-clear
                                          between them
``ctr_read_clear_traffic``                ``CTR_RD`` of hot counters under
                                          keys in 119 of 120 cycles and on
                                          every cycle, within a time bound
``ctr_slverr_resume``                     SLVERR on the completion of a
                                          read-and-clear, then ``RESUME``
``ctr_tbl_rd``                            ``TBL_RD`` of each counter copy, and
                                          the refused counter reads
``ctr_ecc_inject``                        Counter words made corrected and
                                          uncorrectable by ``CTR_RD`` with
                                          ``ECC_INJECT``
``ovf_directed``                          Bank against trees: priority, rule
                                          id, exact ties, misses on each side
``ovf_range``                             ``OVF_WR`` and ``TBL_RD`` past the
                                          bank and ``OVF_WR`` with no flag
``ovf_epochs``                            Inserts and deletes in both
                                          generations across ``COMMIT``
``ovf_ecc_inject``                        Single- and double-bit errors in an
                                          entry and a visibility bit
========================================  ======================================

A list entry named ``<test>_seed<n>`` runs ``<test>`` on its own seed.

Running in Verilator
--------------------

``make test SIM=verilator`` runs the list in Verilator, with every register
and memory starting from random values drawn from the run's seed. Four
differences from the simulator matter to the testbench.

The same seed gives other random numbers, so a test whose cover check
depends on a lucky draw can pass in one and fail in the other. The unit test
``tree_scrub`` wrote each generation's root once, with a random error and at
a random node, and in Verilator no walk went three nodes deep. It now tries
clean roots until the model walks some keys that deep, and scrubs a root
with each kind of error at the end, when no lookup depends on it.

Verilator applies the nonblocking assignments of one time step in the order
of their places in its generated code, not in the order in which they ran.
When one process ends a CSR transfer with ``o_arvalid <= 0`` and another
starts a read with ``o_arvalid <= 1`` in the same step, the drop can win and
the read never reaches the block. ``key_profiles`` failed this way, because
its profile writes and the completion poller share the CSR port. The CSR
master (``cla_tb_csr.sv``) therefore assigns each pin at most once per step.
A transfer that ends normally has already dropped its valid at the
handshake, and one cut short by reset or a timeout drops its pins and holds
the port for one more clock before the next caller may start.

In Verilator a process started by ``fork ... join_none`` gets a copy of the
automatic variables of the task that forks, taken at the fork, where the
simulator shares them with the task. A key feeder that loops while a flag of
its task is set therefore never stops in Verilator when the task clears the
flag. ``host_write_rate_seed31`` failed this way on the ``NUM_TREES=1
OVF_ENTRIES=32`` build. The queue was flushed and drained, but the feeder
pushed 1000 more keys during the fixed wait that ends ``wait_drain``, so keys
were still flowing when the end of the test read every counter. A read is
checked only once the results of all keys accepted before its completion are
in, and the reads of three of the four counters were still waiting when the
check ran. Every flag that a forked process reads (the feeders of
``host_write_rate``, ``ctr_read_clear_traffic``, ``ovf_epochs``, the scrub
tests and ``scrub_host_race``) is therefore declared in the module. Values
that a fork only reads, and that the task does not change after the fork, may
stay local.

Verilator also inlines every task into its caller, so a process that
dispatches several tests becomes one C++ function holding all of their code.
There was one such function per test file, and the compiler took over ten
minutes on the file holding the largest, whatever the number of jobs.
Every test now has an ``initial`` process of its own, as in
``cla_tests_top.sv``, so the code falls into many smaller functions that
compile in parallel.

The split was measured on the instrumented default build, with the machine
running many other jobs (load average 40 to 50), so the times compare with
each other only:

==========================================  ===============  ===============
Measure                                     One process per  One process per
                                            test file        test
==========================================  ===============  ===============
C++ of the model                            382 MB           395 MB
Longest testbench function                  159,000 lines    60,000 lines
Largest C++ file                            11.5 MB          4.2 MB
Compile of the largest testbench file       632 s, 1.9 GB    191 s, 0.76 GB
==========================================  ===============  ===============

The rest of the build is the design itself. Verilator makes C++ of its own
for every instance of a module whose ports it has flattened, so the 256
entries of the overflow bank (each with its SECDED encoder, syndrome and
correction) and the node-count logic of 48 tree levels make up most of the
model, and no option of the C++ compile changes that. Verilating the
default build took 1,051 s under that load. Every build compiles its fast
code at ``-O1``, coverage builds included (see `Optimisation level`_).
The driver starts a test as soon as its own testbench is built, ahead of
builds that still wait for a job.

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/`` in
Verilator and counts the cover points listed in
``dv/tests/cover_points.txt``. It runs in two passes on the coverage build
(below). The first builds ``cla_tb`` and runs the top-level tests named in
``COVERAGE_TOP`` (every ``top`` line of the list by default), so that this
build, by far the largest, gets every job. The second builds the unit
testbenches named in ``COVERAGE_UNITS`` (all eleven by default) and runs
their tests. A unit testbench that takes a build parameter or a depth define
gets the value of the build. Both passes use the seeds and plusargs of the
test list and instrument with ``--coverage-line`` and ``--coverage-user``,
and ``dv/tests/coverage.py`` merges the data with ``verilator_coverage``.

Verilator places a point on every arm of an ``if``, ``case`` or ``?:``, and
we count those as branches. A line counts as covered when any point on it
was hit in any instance. Excluded files and functions are listed with their
reasons in ``dv/tests/coverage_exclusions.txt``. The target prints a table
per file and one per unit, writes every unreached line and branch point to ``unreached.txt``
beside the merged data, and prints one PASS or FAIL line each for lines and
branches against 90% and for every listed cover point, with the tests that
reached it. It fails when either figure is under 90%, when a listed cover
point is missing from the data or has no hit, when a design file has no
points, and when a test fails or does not run. Verilator writes the data of
a run only when the test ends normally, so a failed test adds nothing to the
figures.

Tests whose length is a plusarg run a shorter form, set in
``COVERAGE_PLUSARGS``: ``throughput_200k`` and ``ecc_scrub_rate`` send
20,000 keys (``+KEYS=20000``) in place of 200,000 and 100,000. Their checks
are the same on fewer keys. Every other test runs as listed. The target is
not in CI, because of its run time (see `Last measurement`_).

Coverage build
~~~~~~~~~~~~~~

The coverage build is ``COVERAGE_BUILD`` in the Makefile: the ``ipv4``
layout with one tree of 12 levels and 8 stages, 32 overflow entries, and the
table depths of the layout build (292 nodes per tree, 2,048 leaves, 512 rule
slots and 2,048 actions). ``make coverage`` alone measures it, and build
parameters given on the command line replace its values, as in ``make
coverage NUM_TREES=4``.

The depths are cut because a scrub pass walks every table word. At the full
depths ``ecc_scrub_pass`` takes about two million cycles, which the
instrumented model did not finish in hours. On the coverage build the same
test passes in 491,563 cycles (``make test`` with the parameters of the
coverage build, in the simulator).

The depths add or remove no coverage point, apart from one form of the RAM
wrapper. We verilated ``cla_tb`` with coverage on one tree at the full depths
and at the depths of the coverage build, and compared the points that
Verilator placed in ``rtl/`` by file, line and kind. The full depths have
1,534 points, and the coverage build has the same ones and five more: the
flop form of ``cla_ram_sp`` with a binary read address (lines 125 to 129),
which only arrays that fall under 4,096 bits at the smaller depths use. The
tiling of macros (the row decode and read select of both RAM wrappers) has
its points at both depths, and the two constant functions that pick the
macro and count its tiles are excluded. A build of two trees has the same
1,539 points as one tree, with a third more C++ (180 MB against 135 MB), so
the coverage build has one tree. Note that with one tree every pushed-up
rule sits in the last tree, so ``c_wildcard_depth_one`` says less here than
it would on four trees.

The tests take every table address from the depths of the build, so the
whole list runs on the coverage build, and every test passes there.
``scrub_action_race`` spreads the offsets of its host writes over the same
16 cycles whatever the number of steps that the overflow bank allows, so
both orders occur with 32 entries too. Leaf, action and counter indices come
from the depth defines through the testbench package (``LEAF_COUNT``,
``ACTION_COUNT``), and level depths and ``BUCKETS`` from the formulas of
the "Coloane-ACL interface specification". Where a test names a fixed index of the full depths, it
wraps the index into the smaller table (``ctr_tbl_rd`` reads counter 0x1234
as 0x234 here) or spreads its targets over the smaller table
(``scrub_host_race``, ``ecc_scrub_race``, ``host_write_rate``), and on a
build of full depths it does exactly what it did before. ``regs_header``
compares the register header with the depths of the specification on a
reduced-depth build. The test plans give the targets of each test.

Optimisation level
~~~~~~~~~~~~~~~~~~

The instrumented model is compiled at ``COVERAGE_OPT`` (``-O1``) for its
fast code and global files and at ``-O0`` for its slow code. We compared the
levels on two unit tests of the coverage build, each built and run alone
with the regression command of the coverage target, and on single files of
the instrumented ``cla_tb``, compiled by hand with the flags of its
makefile but without its precompiled header. The machine was loaded by other jobs, so processor seconds are
given:

=========================================  =========  =========  =========
Processor seconds                          ``-O0``    ``-O1``    ``-O2``
=========================================  =========  =========  =========
``tree_random``: build                     319        1,042      not run
``tree_random``: run                       46.1       5.4        not run
``ctr_random``: build                      not run    93         147
``ctr_random``: run                        not run    1.86       2.23
``cla_tb`` testbench file (0.5 MB of C++)  10.4       19.6       35.8
``cla_tb`` node-count file (0.8 MB)        6.8        6.2        8.4
``cla_tb`` tree-level file (0.9 MB)        6.5        8.9        11.0
=========================================  =========  =========  =========

At ``-O1`` the tree unit test runs 8.5 times faster than at ``-O0``, and
the design's C++ compiles in at most 40% more time. Only the testbench's
large functions take about twice as long, and they are under half of the
135 MB of ``cla_tb``. The top-level tests ran 100 to 1,300 s each at
``-O0`` in an earlier measurement and 5 to 665 s at ``-O1`` in the last one,
so ``-O1`` shortens the whole run by far. ``-O2``
compiles the testbench files in nearly twice the time of ``-O1`` and ran
``ctr_random`` no faster. The build of ``tree_random`` at ``-O2`` was
stopped after 18 minutes on its 11.5 MB testbench file, once ``ctr_random``
had shown this. The coverage data does not depend on the level:
``tree_random`` gave the same count on each of its 2,022 points at ``-O0``
and ``-O1``, and ``ctr_random`` on each of its 302 points at ``-O1`` and
``-O2``.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in ``cla_tb_cover.sv``.
Those that need state inside the design sit in small modules bound into
``cla_top``, ``cla_gen``, ``cla_ctr``, ``cla_tree`` and ``cla_bkt_stage``,
so no RTL file changes. Those of the invariant checks are bound into
``cla_tb`` and watch counts that the scoreboard keeps, so that each one
counts a check that compared something rather than a check that was called.
These counts are sampled at a clock edge, so ``finish_test`` waits two edges
before it ends a test, or the final counter sums would never be seen.

The corner cases come first, then the four invariants in the order of the
requirements:

=============================  ===============================================
Cover point                    Counts
=============================  ===============================================
``c_commit_backpressure``      A ``COMMIT`` taking effect while the consumer
                               stalls a result and ``LIVE0`` and ``LIVE1`` are
                               both non-zero
``c_ctr_hit_clear_hit``        A hit, a read-and-clear and a hit on one counter
                               in one copy, each read taking the value of the
                               one before from the forwarding path
``c_wildcard_depth_one``       A result of a full-wildcard rule for a key that
                               reached a leaf at level 0 of the last tree (and
                               so passed every later level as a no-op),
                               compared with the model
``c_scrub_host_race``          A host write to a word within 64 cycles of the
                               scrubber writing back a correction of it
``c_bucket_error_mid_burst``   An uncorrectable slot word merged into a lookup
                               with keys at the same stage one cycle before
                               and one after
``c_result_generation``        A result compared with the model while more
                               than one epoch could hold its key, so that the
                               generation bit chose between them
``c_result_order``             A result compared with the oldest outstanding
                               key while later keys were also outstanding
``c_interlock_checked``        A host write dispatched, and checked by
                               ``a_interlock`` against ``LIVE`` of its
                               generation, while keys of the current
                               generation were in flight
``c_counter_sums``             A counter whose total after the final reads of
                               a test is definite and not zero
=============================  ===============================================

A ``COMMIT`` from a drained pipeline cannot reach ``c_commit_backpressure``.
When it switches the current generation, every key in flight carries the
old one, and keys of the new one only enter after it. The point therefore
needs a second ``COMMIT`` while the keys of both earlier epochs are still
held. In earlier measurements only ``finding12_back_to_back_commit`` made
one, when its random consumer stalls happened to hold keys across its two
``COMMIT`` descriptors (once at the full depths, never on the coverage
build). ``commit_both_live`` committed once, with only generation 1 held.
It now commits a second time, back to generation 1, while the consumer
holds 40 keys of generation 1 and 30 of generation 0, so the point is
reached by construction on every build.

Last measurement
~~~~~~~~~~~~~~~~

The figures below come from one run of ``make coverage JOBS=6`` from start
to end on an eight-core machine, on the coverage build
(``ipv4-t1-n12-b8-o32-d292-2048-512-2048``) and the RTL with the mends of
the readback log location, the corrected-error count and the bucket unit's
stage assertion, with every test of the list. Other simulations and a
full-size synthesis run shared the machine. The target exited 0 after
2,524 s.

=========  =====  ======  ========  ===========================================
Pass       Tests  Passed  Known     Wall time on six jobs
                          failures
=========  =====  ======  ========  ===========================================
Top-level  85     85      0         1,829 s with the build of the instrumented
                                    testbench
Unit       70     70      0         691 s
=========  =====  ======  ========  ===========================================

The longest top-level tests were ``ecc_scrub_pass`` (777 s) and
``ecc_scrub_part`` (671 s). Lines and branches of the unit and top-level
passes alone were not worked out for this run. Together they give 99.6% of
lines (2,836 of 2,847) and 98.3% of branches (849 of 864).

The run of the previous release stopped every top-level test and the six
bank unit tests at the first clock edge the first time, because the check
of the bank's corrected copy (``a_copy_current`` of ``cla_ovf_entry``)
fired in Verilator's known start state. That check waits for the first
edge since.

Both figures are above the 90% target, and so is every unit, for lines and
for branches:

============  ======================================  ======================  ======================
Unit          Files                                   Lines                   Branches
============  ======================================  ======================  ======================
``cla_key``   ``cla_key``                             100.0% (41 of 41)       100.0% (4 of 4)
``cla_gen``   ``cla_gen``                             100.0% (151 of 151)     100.0% (52 of 52)
``cla_tree``  ``cla_tree``, ``_count``, ``_leaf``,    99.5% (553 of 556)      97.7% (127 of 130)
              ``_level``
``cla_bkt``   ``cla_bkt``, ``_stage``,                100.0% (237 of 237)     100.0% (74 of 74)
              ``cla_rule_match``
``cla_ovf``   ``cla_ovf``, ``_entry``, ``_syndrome``  100.0% (199 of 199)     100.0% (50 of 50)
``cla_res``   ``cla_res``, ``_action``                100.0% (244 of 244)     100.0% (76 of 76)
``cla_ctr``   ``cla_ctr``                             100.0% (246 of 246)     98.9% (89 of 90)
``cla_upd``   ``cla_upd``, ``_cpl``, ``_exec``,       99.6% (530 of 532)      98.8% (158 of 160)
              ``_fetch``
``cla_ecc``   ``cla_ecc``                             97.2% (205 of 211)      93.9% (62 of 66)
``cla_csr``   ``cla_csr``, ``_count``, ``_events``,   100.0% (323 of 323)     100.0% (104 of 104)
              ``_log``
``cla_top``   ``cla_top``                             100.0% (8 of 8)         no points
Common        ``common/*``                            100.0% (99 of 99)       91.4% (53 of 58)
Total                                                 99.6% (2,836 of 2,847)  98.3% (849 of 864)
============  ======================================  ======================  ======================

The points left unreached, with their reasons:

* ``cla_ctr.sv`` 87, ``cla_ecc.sv`` 89 to 95 and 160 to 162, and
  ``cla_tree_count.sv`` 199 and 200: an ``if`` or ``case`` arm whose body is
  a ``return``. Verilator 5.052 counts no hit on such an arm whether it runs
  or not, as a small case of our own showed, and these functions run in
  every scrub pass and lookup. ``cla_ecc.sv`` 94 also has the arm of a bank
  of no entries, which this build does not have.
* ``cla_tree_level.sv`` 84 to 86: the merge of the chunk flags of a field
  wider than one 32-bit chunk. The widest field of the ``ipv4`` layout is 32
  bits, so the loop has no pass on this build. The ``ipv6`` builds run it.
* ``cla_tree.sv`` 543: a readback of child bases that names no level of the
  build.
* ``cla_upd_exec.sv`` 310: the ``default`` arm of a state register whose four
  states are all named. The branch at 301 is ``run`` low in ``S_CHECK``.
* ``cla_upd_fetch.sv`` 172 and 173: a flush while a read address waits for
  ``arready``.
* ``cla_ecc_fix.sv`` 82 and ``cla_fifo.sv`` 186: assertion code that only
  unknown inputs or a broken FIFO take. ``cla_ram_sp.sv`` 132 and
  ``cla_ram_1r1w.sv`` 69: the read of an address past the array, which no
  unit issues. ``cla_ram_sp.sv`` 227: the check of the per-row macro pins
  finding a row that differs, which only a fault gives.

The register block (``cla_csr``, ``cla_csr_count``, ``cla_csr_events`` and
``cla_csr_log``) now reaches every one of its branch points. Partial byte
strobes on ``CTRL``, ``SCRUB_CTRL``, ``ECC_INJECT`` and the key profiles,
and writes of ``CMD_CONS`` and ``CPL_PROD`` while the ring runs, come from
``regs_strobes``, which checks them against sections "CSR port" and "Registers" of the
interface specification. It writes every read-write register 800 times
with random data and strobes while ``RING_EN`` and the halted state change,
and compares each readback and the register outputs with a model of the
table. The carry into ``_HI`` and the saturation of the counts come from
``regs_event_counts`` at 8-bit count registers (its points sit in the
same lines at both widths). Unit tests alone leave seven branch points of
``cla_csr.sv`` unreached, the engine's advance of ``CMD_CONS`` and
``CPL_PROD`` and the clear of ``ECC_INJECT``, whose inputs the register
testbench holds low, and the top-level tests reach them.

The cover points, read from the merged data:

=============================  ===============================================
Cover point                    Reached by (hits)
=============================  ===============================================
``c_commit_backpressure``      ``commit_both_live`` (1)
``c_ctr_hit_clear_hit``        ``ctr_repeat_hits``, ``ctr_read_clear_traffic``,
                               ``host_write_rate_seed30`` and ``_seed31``,
                               ``ring_enable_pause`` and ``soak_mix_long``
                               (275 in all)
``c_wildcard_depth_one``       ``builder_update_seed43`` (55)
``c_scrub_host_race``          ``scrub_host_race``, ``scrub_host_race_seed90``
                               and ``scrub_action_race_short`` (13 in all)
``c_bucket_error_mid_burst``   ``ecc_burst`` and ``finding11_malformed``
                               (6,685 in all)
``c_result_generation``        21 tests (109,559), among them
                               ``commit_both_live`` and
                               ``builder_update_seed43``
``c_result_order``             62 tests (1,697,216)
``c_interlock_checked``        24 tests (10,135), among them
                               ``ecc_scrub_race`` and ``ecc_scrub_rate``
``c_counter_sums``             64 tests (one hit each)
=============================  ===============================================

Builds in CI
------------

``.ci/run`` must end within CI's limit of 120 minutes on a machine of two
cores, and we aim at 90 minutes with room for a slower machine, which means
about 7,500 s of processor time in all. It runs the whole list on the
default build and a reduced list on four others. Each reduced list holds
the tests whose outcome depends on what that build changes, and the unit
tests whose testbench takes its parameters or its key layout. The ``ipv6``
build of eight trees at the default depths is linted and read by synthesis
lint but not simulated in CI, because the largest corner build has its layout
and tree count at the largest depths.

.. list-table::
   :header-rows: 1
   :widths: 37 42

   * - Build
     - List in CI
   * - ipv4, 4 trees, 12 levels, 8 stages
     - Whole list but the Makefile's
       ``CI_LONG``
   * - ipv4, 1 tree, 20 levels, 16 stages
     - Short list, the depth list below and
       unit tests but four tree tests
   * - ipv6, 8 trees, 12 levels, 8 stages
     - Not simulated in CI (lint and synthesis
       lint only)
   * - min, 1 tree, 4 levels, 2 stages,
       no overflow bank
     - Short list, ``commit_both_live`` and unit
       tests
   * - ipv4, 8 trees, 512 overflow entries
     - Short list but ``latency``,
       ``ovf_directed`` and unit tests but four
       tree tests
   * - ipv6, 8 trees, 20 levels, 16 stages
     - ``four_rule``, ``latency`` and unit
       tests but four tree tests

The short list is ``four_rule``, ``random_lookup`` and ``latency``, which
walk every tree and bucket stage and check the pipeline length. The build of
20 levels adds the tests that depend on depth: the table builder at that
depth (``builder_update``), the write rate with counter reads
(``host_write_rate`` seeds 30 and 31), the full rate (``throughput_200k``),
and the counter pipeline and result FIFO under traffic
(``ctr_read_clear_traffic``, ``finding7_fifo``). The write rate without
counter reads on that build, and on the largest corner build the write rate
with counter reads and the range fields of the overflow bank
(``host_write_rate_seed30``, ``ovf_range``), run in ``make release``. The
smallest build adds
``commit_both_live``, whose result FIFO depth follows the build. Four tree
unit tests (``tree_random``, ``tree_ecc``, ``tree_access_under_traffic`` and
``tree_scrub``) run on the default build only, and ``tree_malformed`` runs
on every build, because it walks the last level of each. The other builds
run ``throughput_200k`` with 20,000 keys (``+KEYS=20000``) where the default
build runs 200,000, because the pipeline reaches its steady state within a
few hundred keys.

The rest of the list runs on the default build only, but for ``CI_LONG``
(the long scrub tests, the long soak and the soak's second seed, which run
in ``make release``, each long test but ``ecc_scrub_pass`` with a short
form in CI): the scrub
passes take about two million cycles on every build, the ring protocol sits in the
command engine alone, the key profiles in ``cla_key`` alone, and the other
tests check behaviour that the build parameters do not change. Every target
of the requirements is measured in CI on the default build: the full rate
over 200,000 keys (``throughput_200k``), the write rates
(``host_write_rate`` and its seeds), the latency (``latency``) and both
table fits (``builder_fit``).

Steps and jobs
~~~~~~~~~~~~~~

The run first installs the venv and has the table builder write the cases
of all five simulated builds. From then on no step writes a folder that
another step reads: ``make cases`` builds a case folder again only when the
builder or the Makefile has changed, and every test run has a test folder of
its own. Two workers then take the steps from one queue, longest first, each
with half of the cores (one each on two cores), so that the simulators never
outnumber the cores and a worker that finishes early takes the next step.
The default build's list is dealt into two parts of about equal time
(``make test TEST_PART=1/2`` and ``2/2``), so that each worker starts with
one. ``make test`` deals the tests longest first, each to the part with the
least time so far, by the times in ``dv/tests/durations.txt``, and writes
each part to a folder of its own. The tests of one unit testbench go to one
part together, so that every unit testbench is built once and only
``cla_tb`` is built in both parts. A test
missing from that file counts as long as the longest one there.

Lint runs its builds one at a time (``LINT_JOBS=1``), because Verilator
needs several gigabytes on the wide builds. One ``make lint-build JOBS=1``
per build on this release's RTL, at a load average of 16 to 20, gave:

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Build
     - Wall time
     - Processor time
     - Peak memory
   * - Default (``make lint-build``)
     - 262 s
     - 172 s
     - 1.9 GB
   * - ``ipv6``, eight trees (``make lint-build PROFILE=ipv6
       NUM_TREES=8``)
     - 684 s
     - 443 s
     - 4.6 GB

The processor time is that of Verilator and slang together, and the peak is
that of Verilator.

The wall limit of a test only ends a run that hangs. The check is the
testbench's cycle watchdog: 3,000,000 cycles unless the list gives
``+MAX_CYCLES``. A top-level test may take ``TIMEOUT_MARGIN`` (4) times its
cycle budget at ``SIM_CYCLE_RATE`` cycles per second, and at least
``TEST_TIMEOUT`` (900 s), which is also the limit of the unit and Python
tests. The rate is 300 cycles per second of processor time, the slowest we
measured: ``ecc_scrub_words`` on the largest corner build ran 60,000 cycles,
start-up included, in 194 s of processor time on a loaded machine. So a
test with the default watchdog may run 40,000 s, far longer than CI allows,
and only a hang ends at that limit. Each run has a limit of its own, and
the first run of a testbench gets ``BUILD_TIMEOUT`` more for the compile.

The table gives the time of each step in one run of ``taskset -c 0,1 bash
.ci/run`` on a clean clone of the current form, with CI=true and an empty
HOME, on an eight-core machine of 2.0 GHz cores whose other six cores were
idle. The run took 3,455 s and passed all 450 checks. The steps took 6,679 s
of processor time.

====================  =================================================  ==========  ==========
Step                  Command                                            Wall time   Processor
====================  =================================================  ==========  ==========
``test_part1``        ``make test TEST_PART=1/2 SKIP="$(CI_LONG)"``      2,146 s     2,137 s
``test_part2``        ``make test TEST_PART=2/2 SKIP="$(CI_LONG)"``      1,975 s     1,976 s
``lint``              ``make lint LINT_JOBS=1``                          689 s       677 s
``test_deep``         ``make test NUM_TREES=1 NODE_STAGES=20 ...``       399 s       404 s
``formal``            ``make formal``                                    399 s       413 s
``corner_wide_deep``  ``make test PROFILE=ipv6 NUM_TREES=8 ...``         378 s       382 s
``corner_t8``         ``make test NUM_TREES=8 OVF_ENTRIES=512 ...``      269 s       278 s
``mutants``           ``make mutants MUTANT_PER_UNIT=2``                 203 s       191 s
``corner_min``        ``make test PROFILE=min ...``                      135 s       135 s
``elab`` (three)      ``make elab`` on three builds                      14 s        12 s
``venv``, ``cases``   ``make venv cases`` on five builds                 34 s        46 s
====================  =================================================  ==========  ==========

``dv/tests/durations.txt`` holds the test times of an earlier two-core run
of a form with four parts, which only set the order and the dealing of the
parts.

Only in ``make release``
~~~~~~~~~~~~~~~~~~~~~~~~

These checks left ``.ci/run`` for its time limit and run in ``make
release`` before each release. The eight tests of the Makefile's
``CI_LONG`` run on the default build, and ``.ci/run`` leaves them out of
that build's list: the six long scrub tests, the long soak
(``soak_mix_long``) and the soak's second seed (``soak_mix_seed2``). Each
long scrub test but ``ecc_scrub_pass`` has a short form in the CI list with
the same seed and a shorter run, and ``soak_mix`` in CI is a shorter run of
the long soak's test on another seed. None of the checks measures a target
of the requirements. ``make synth``, ``make pnr``, ``make test-full`` and
``make formal-top`` are targets of their own, run for a release beside
``make release`` and not by it.

====  =======================================  ==========================================
Part  Build                                    What runs
====  =======================================  ==========================================
1     Default                                  The whole mutant table
                                               (``MUTANT_TIMEOUT=900``)
2     Default                                  ``CI_LONG``
3     ipv4, 1 tree, 20 levels, 16 stages       Release list and unit tests
4     ipv6, 8 trees, 20 levels, 16 stages      Release list and unit tests
5     min, 1 tree, 4 levels, 2 stages,         Short release list but ``ovf_directed``,
      no overflow bank                         ``commit_both_live`` and unit tests
6     ipv4, 8 trees, 512 overflow entries      Short release list and unit tests
7     Default with 7 bucket stages             ``finding7_fifo`` (latency 63)
8     Default with 4 bucket stages             ``finding7_fifo`` (latency 60)
====  =======================================  ==========================================

The short release list is ``four_rule``, ``random_lookup``,
``builder_update``, ``latency``, ``host_write_rate`` and the three ``ovf_``
tests. The release list adds the write rate with its seeds 30 and 31, the
counter tests under traffic (``ctr_read_clear_traffic`` and
``ctr_repeat_hits``), ``finding2_commit_backpressure``, ``finding7_fifo``,
``ecc_lookup_single``, ``random_lookup_seed41``, ``builder_update_seed43``
and ``throughput_200k``, which runs 20,000 keys there (``+KEYS=20000``).
Parts 3 to 6 run with ``SKIP_REPEATS=1``, described below.

Last run
^^^^^^^^

The last run was ``make release JOBS=4`` on the current RTL, pinned to six
cores of an eight-core machine whose other two cores ran ``.ci/run``. It
passed in 752 s of wall time. The wall time of a part is the one its runner
printed, and that of a test includes the compile of its testbench where it
was the first to need it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 14 50

   * - Part
     - Result
     - Wall time
     - Figures
   * - 1
     - Passed, 30 rows
     - not printed
     - 28 killed, 2 proved equivalent (``m026`` and ``m028``, at 4
       overflow entries)
   * - 2
     - Passed, 9 of 9
     - 207 s
     - See the next table
   * - 3
     - Passed, 82 of 82 (unit tests that repeat the default run skipped)
     - 89 s
     - Latency 96 cycles, no stall or bubble over 20,000 keys, write gap at
       most 115 cycles (114 at ``UPD_SHARE = 16``), ``CTR_RD`` in 36, 150
       and 153 cycles (idle, keys in 119 of 120 cycles, keys on every
       cycle)
   * - 4
     - Passed, 88 of 88
     - 237 s
     - Latency 96 cycles, no stall or bubble over 20,000 keys, write gap at
       most 118 cycles (115 and 114 with ``CTR_RD``, the second at
       ``UPD_SHARE = 16``), ``CTR_RD`` in 36, 150 and 153 cycles
   * - 5
     - Passed, 78 of 78 (``ovf_directed`` left out by the list)
     - 20 s
     - Latency 34 cycles, write gap at most 66 cycles
   * - 6
     - Passed, 63 of 63
     - 91 s
     - Latency 64 cycles, write gap at most 86 cycles
   * - 7
     - Passed
     - 19 s
     - Latency 63, FIFO depth 128, no stall or bubble over 30,000 keys
   * - 8
     - Passed
     - 17 s
     - Latency 60, FIFO depth 64, no stall or bubble over 30,000 keys

The list of part 5 leaves out ``ovf_directed``, which also passes on that
build.

=======================  =============================  ====  =======  =========  =====================================
Test                     Short form in CI               Seed  Result   Wall time  Figures
=======================  =============================  ====  =======  =========  =====================================
``ecc_scrub_pass``       None                           88    Passed   91 s       Scrub pass in 1,966,077 cycles with
                                                                                  keys in 119 of 120 cycles (bound
                                                                                  4,318,528)
``ecc_scrub_part``       ``ecc_scrub_part_early``       91    Passed   113 s      Both copies of the counter pair
                                                                                  corrected at 184,630 and 1,167,475
                                                                                  cycles, 1,537 parser stall cycles
``ecc_scrub_words``      ``ecc_scrub_words_early``      83    Passed   111 s      Idle pass of 168,616 words in
                                                                                  250,111 cycles (bound 1,368,928),
                                                                                  second pass 252,162 cycles
``ecc_scrub_rate``       ``ecc_scrub_rate_short``       85    Passed   79 s       No stall or bubble over 200,000 keys
                                                                                  with the scrubber running
``ecc_scrub_race``       ``ecc_scrub_race_early``       87    Passed   93 s       4 host writes with the scrubber
                                                                                  within two words, none timed out
``scrub_action_race``    ``scrub_action_race_short``    92    Passed   52 s       24 races on action records, the host
                                                                                  first in 10 and the scrubber in 14
``scrub_window_sweep``   ``scrub_window_sweep_short``   93    Passed   41 s       14 action and 11 visibility races,
                                                                                  every offset from 3 to two past the
                                                                                  scrub's return
``soak_mix_long``        ``soak_mix``                   103   Passed   73 s       No mismatch
``soak_mix_seed2``       None                           102   Passed   19 s       No mismatch
=======================  =============================  ====  =======  =========  =====================================

A unit test whose testbench top takes none of the parameters that differ from
the default build, on the same key layout, would repeat the default run with
the same sources, parameters and seed, and so would a Python test, which takes
no build parameter. ``make test SKIP_REPEATS=1`` reports such a test as
``SKIP`` with that reason instead of running it again.

``make test`` starts the longest tests first, in the order of the times in
``dv/tests/durations.txt``. Every run writes the times it took to
``durations.txt`` in its test folder.

Full-size tables
----------------

Two top-level tests load the fit check's tables at full size: the 32K-rule
ACL-style table (``full_acl``) and the 16K-rule firewall-style one
(``full_fw``), both from seed 1. ``make full-cases`` has the table builder
load each table over the whole memory of every tree and of the overflow
bank, as the fit check builds it, and then make 500 inserts and deletes in
ten ``COMMIT`` transactions of 50. The rules that hide others inside some
node take a share of the deletes, so the builder has to put the hidden rules
back. Before a case is written, the builder's walker checks 20,000 keys
after the load (half of them at rule corners) and 3,000 update keys at every
epoch and in both generations at the end against a linear search. The case
files are described at the top of ``cla_tests_full.sv``.

The test places the load on the ring, sends the load keys against the first
epoch and reads every counter they reached. It then places the update
descriptors with the 10,000 update keys running, a share of them behind each
``COMMIT``, and ends with a read of every counter. The scoreboard checks
every result against the reference model as in any other test.

A table over the whole memory leaves no spare half, so the builder refuses to
rebuild a tree. An insert that finds every tree and the bank full is
therefore taken back, and so is a delete of a hiding rule whose hidden rules
find no room. The case log gives both counts.

The tests are outside CI because ``make test-full`` takes about 25 minutes
on two cores: the case builds run side by side for up to 15 minutes, and
each test runs for 8 to 10 minutes in the simulator. The target builds the
cases into ``build/cases-full`` and runs both tests. These figures are from
``make test-full`` on the default build with ``JOBS=2``:

======================================  ====================  ====================
Figure                                  ``full_acl``          ``full_fw``
======================================  ====================  ====================
Rules placed                            32,768 of 32,768      16,384 of 16,384
                                        (none in the bank)    (245 in the bank)
Rules that hide others                  43                    382
Descriptors to the first ``COMMIT``     67,606                44,554
Descriptors in all                      87,933                74,054
Cycles of the load                      540,872               356,468
Results checked, mismatches             30,000, none          30,000, none
Counter reads                           5 counters, twice     4 counters, twice
Inserts placed (refused)                259 (none)            217 (67)
Deletes made (of hiding rules)          241 (43)              283 (76)
Deletes of hiding rules refused         none                  15
Hidden rules put back                   46                    106
Time of the case build                  537 s                 865 s
Time in the simulator                   576 s                 461 s
======================================  ====================  ====================

In that run the ``full_fw`` case build stopped, because the walker caught a
leaf write that the running generation could still reach. The fault was in
the case generator's copy of the table, kept for a refused delete, and not in
the builder's delete. The ``full_fw`` figures come from the case build run
again after the fix and from the test run alone by ``make test`` on the
full-size list, with the same seeds.

To see the test fail, one rule's action was changed in every load descriptor
that writes it, in a scratch copy of the ``full_fw`` case cut to 3,000 load
keys and no updates. The test failed at the first key that reached the rule
and reported 957 errors.
