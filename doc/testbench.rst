Top-level testbench
===================

The testbench ``cla_tb`` (``dv/tb``) drives ``cla_top`` through models of the
parser, the downstream consumer and the host, and checks every result against
a transaction-level reference model written from :doc:`interface`. It runs in
the simulator and in Verilator from the same sources, so it keeps to plain
modules, tasks, classes and queues. A test is chosen with ``+TEST=<name>`` and
ends with one line, ``TEST <name> PASSED checks=<n>`` or ``TEST <name> FAILED
...``. The testbench takes its random seed from ``+SEED=<n>``
only, so a run by hand names it there as well as in the simulator's seed
option. Each line of ``dv/tests/tests.txt`` is ``<name> <kind> <seed>
[plusargs]`` with a positive seed; kind ``top`` runs ``cla_tb`` with the
build parameters and ``+CASE_DIR`` set to the tables that ``make test`` has
the table builder write for the build, ``unit:<dir>`` runs ``cla_<dir>_tb``
at its own parameters, and ``py`` runs a Python script. A testbench fails on
an unknown ``+TEST`` name. A failed test, a test that checked nothing and a hung test (the cycle
watchdog, ``+MAX_CYCLES``) all exit non-zero.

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

The scoreboard expects exactly one result per accepted key, in key order. A
result may belong to any epoch from the one in force at the key's acceptance
(the number of ``COMMIT`` completions seen by then) to the last ``COMMIT``
behind a doorbell when the result leaves, whose parity is the result's
``gen`` bit and which is not older than the previous key's epoch. Among those
it takes the oldest epoch whose expected word equals the result. Back-to-back
``COMMIT`` descriptors are therefore legal.

Models
------

The parser model (``u_parser``) sends the keys queued with ``push`` in one of
four modes: every cycle, a pattern of ``pattern_on`` keys in every
``pattern_period`` cycles (119 of 120 by default), bursts with gaps, or a
random chance per cycle. It follows the AXI rules and stamps each key with a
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
that status instead of the usual one.

======================================  ======================================
Task or variable                        Use
======================================  ======================================
``start_up()``                          Reset, wait for the memory clear, set
                                        up both rings and ``FAIL_ACTION``
``ring_submit(desc)``                   Place one descriptor, waiting for room
``submit_text(line)``                   The same from one line of text form
``ring_doorbell()``                     Write ``CMD_PROD``
``ring_wait_idle()``                    Wait until every descriptor has its
                                        completion
``cpl_expect``                          Completions still expected, oldest
                                        first; a test that retries a
                                        descriptor after a halt puts it back
``cpl_log``                             Every completion word seen
``cpl_hold``                            Stop consuming completions (full
                                        completion ring)
``csr_write()``, ``csr_read()``,        CSR access; the first two check for
``csr_expect()``, ``u_csr.write()``,    an OKAY response, the last two return
``u_csr.read()``                        the response
``check(ok, what)``                     Count a check, and a failure if not ok
======================================  ======================================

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
========================================  ======================================

A list entry named ``<test>_seed<n>`` runs ``<test>`` on its own seed.
