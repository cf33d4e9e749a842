Command-engine tests
====================

These tests drive the command engine of ``cla_top`` through the ring driver
of the top-level testbench (page "Top-level testbench"). Every expected value
comes from "Coloane-ACL interface specification" and the reference model:
written words are read back
with ``TBL_RD`` and compared with the data the descriptor carried, and
lookups run against the model while the ring works, so a write that lands
where it must not shows as a wrong result. Every completion is checked for
its index, opcode and status in ring order, and for zero bits above the
status (apart from the ECC flags of a readback and the sum of a
``CTR_RD``, which the counter model checks).

Halts are checked the same way in every test that provokes one: the halt
code in ``STATUS.HALT_CODE``, ``INT_STATUS.HALT`` and ``o_irq`` with
``INT_ENABLE.HALT`` set, exactly one error-log entry with the code and the
descriptor index (and the tree for descriptor errors), ``CMD_CONS``, and no
completion of a later descriptor until ``CTRL.RESUME``.

Every address is taken from the build parameters of ``cla_tb``, so the same
tests run on every build. Trees are numbered modulo ``NUM_TREES`` or counted
down from ``NUM_TREES - 1``. Level depths and ``BUCKETS`` come from the
formulas in "Coloane-ACL interface specification" (``spec_level_depth``
and ``spec_buckets`` in the testbench package). With one tree, for example, every tree number in
``host_opcodes`` becomes 0, and the last node word is index 230 of level 19.
Leaf, action and counter indices follow the depth defines of the build
(``LEAF_COUNT`` and ``ACTION_COUNT`` in the testbench package). An index
that a test names at the full depths and that does not depend on them, such
as the visibility write to bucket 0x123 in ``host_opcodes``, is taken modulo
the depth, and the write stream of ``host_write_rate`` uses fewer actions
and leaves and the upper half of the buckets on a build with smaller
memories.

Tests
-----

==============================  ===========================================================
Test                            What it checks
==============================  ===========================================================
``host_opcodes``                Every opcode once with ``OK``: ``NODE_WR`` content, base
                                and both, ``LEAF_WR``, ``RULE_WR`` slot, visibility and
                                both, ``ROOT_WR`` in each generation, ``ACT_WR``,
                                ``COMMIT`` (seen in ``GEN``) and ``NOP``. Each word is read
                                back, and so are the words a write must leave alone (the
                                base of a content-only write, the other generation). The
                                node write with both flags goes to the last index of the
                                last level, and the slot write to the last stage and the
                                last bucket. An ``OVF_WR`` of generation 0 (after the
                                ``COMMIT``) is read back with its slot word and visibility
                                bits, both copies of two unused counters read back zero,
                                and a ``CTR_RD`` of an unused counter returns a zero sum,
                                all without a halt or a log entry. With no bank the
                                ``OVF_WR`` is left out. The node writes cut on DA, DP and
                                proto, and on SA for the one-cut node; on a layout without
                                proto or SA the cut takes a field the layout has (DA on
                                ``min``), with the endpoint cut to its width. Slot fields
                                of another layout are dropped by the text reader, so on
                                ``min`` the slot matches on DA and DP only.
``host_errors``                 Refused descriptors (43 in the default build) on the
                                twelve-rule table held in both generations: unknown
                                opcodes, every ``RANGE`` case (tree, level, the index at
                                each level's depth, leaf, stage, bucket, action, table
                                code, ``NODE_WR`` and ``RULE_WR`` with neither flag, a
                                misaligned readback address) and ``LIVE_GEN``, including a
                                write tagged with the generation that a ``COMMIT`` earlier
                                in the same doorbell batch made current. One unknown opcode
                                names tree ``NUM_TREES`` (in builds of fewer than eight
                                trees) and must still complete with ``OPCODE``, because
                                that check comes first. Each case reads a probe word before
                                and after (the word that the address would hit with its
                                high bits dropped, or the next level of a flat memory) and
                                resumes at the next descriptor.
``host_fetch_error``            SLVERR and then DECERR on the read of descriptor ``k``,
                                with an ``ACT_WR`` and a ``COMMIT`` behind it. Nothing of
                                ``k`` or later runs, ``CMD_CONS`` is ``k``, then the host
                                rewrites ``k`` to another action index and resumes. The
                                first version's action must stay zero.
``host_cpl_error``              SLVERR and DECERR on a completion write (of a ``COMMIT``)
                                and on a readback write, with ``COMMIT`` descriptors
                                behind them and a write latency of 40 cycles.
                                ``SAVED_CPL`` must show the failed completion, and after
                                ``RESUME`` every completion arrives once and ``GEN``
                                shows each ``COMMIT`` ran once.
``host_case_commit_twice``      ``NODE_WR`` at ``k`` and ``COMMIT`` at ``k+1`` with
                                ``C = 0``. The completion of ``k`` is answered SLVERR after
                                200 cycles, when the ``COMMIT`` has already run (checked in
                                ``GEN`` while halted). After ``RESUME`` generation 1 stays
                                current and both completions appear once.
``host_case_half_commit``       The fetch of a root-node write ``k`` fails while the
                                ``COMMIT`` at ``k+1`` is prefetched (read latency 30). The
                                failing version sends every child nowhere. The host
                                rewrites ``k`` with the real root node and resumes, and the
                                lookups after the ``COMMIT`` must match the twelve-rule
                                table.
``host_doorbell_during_fetch``  Twelve ``ACT_WR`` descriptors, each with its own doorbell
                                written right behind it, at read latencies of 40 and 0 and
                                with ``arready`` at 50%. Every other one rewrites the same
                                index, so the final value shows ring order.
``host_cpl_full``               A completion ring of 4 entries that the host does not
                                drain. The engine must stop with ``CPL_PROD = 3``, leave
                                slot 3 unwritten and not run the ``COMMIT`` at index 3
                                until ``CPL_CONS`` moves.
``host_write_rate``             Keys in 119 of every 120 cycles while 1,800 shared writes
                                (``ACT_WR``, ``LEAF_WR`` and ``RULE_WR`` on tree 0, whose
                                SRAMs the keys use) run with a ``COMMIT`` after every nine.
                                The gap between the completion writes of two table writes
                                must be at most 130 cycles. The list runs it three times:
                                without counter reads (``+CTR_READS=0``), and with a read
                                of the miss counter (cleared every other time) in every
                                block at ``UPD_SHARE = 32`` (``_seed30``) and at 16
                                (``_seed31``). The counter reads are included in the gap.
``host_reset_first_cycle``      A CSR write and then a read in the first cycle after reset,
                                a read in the first cycle after another reset, and the
                                rings set up with a doorbell long before the memory clear
                                ends. No descriptor read may start within 8,192 cycles of
                                reset, and the descriptors must run after the clear.
==============================  ===========================================================

The write-rate test prints ``MEASURE write_gap_max`` and ``MEASURE
upd_share``. It programs ``UPD_SHARE = 32`` unless ``+UPD_SHARE=<n>`` says
otherwise. ``+BLOCKS=<n>`` (nine writes, the counter reads and a ``COMMIT``
each) and ``+CTR_READS=<n>`` (counter reads per block, 1 by default) change
the length of a run and the mix.

Unit tests
----------

The unit testbench of ``cla_upd`` runs the engine and the register block
against an AXI memory model with error injection and a model of the op port
of ``cla_gen``. The ``cla_gen`` testbench places counter reads against
``COMMIT`` descriptors and writes.

=====================  ===========================================================
Test                   What it checks
=====================  ===========================================================
``upd_opcodes``        No fetch before the memory clear ends, then every write
                       opcode and flag combination at the edges of each table.
                       Leaf index 8192 (one past the last leaf) is sent as a
                       ``LEAF_WR`` and as a ``TBL_RD``, and each must halt with
                       ``RANGE`` at that index, with a good write ahead that runs
                       and one behind that waits for the restart.
``upd_errors``         Refused descriptors (``RANGE`` at the edge of each table,
                       unknown table codes, a misaligned readback, ``LIVE_GEN``),
                       each between a good descriptor ahead and one behind, and
                       the generation check right behind a ``COMMIT`` still in
                       flight at ``cla_gen``. A fetch-error section then runs 12
                       rounds, with the first ``STATUS`` poll one cycle later in
                       each, and fails on ``HALTED`` together with ``BUSY``,
                       because nothing is outstanding after a fetch error.
``upd_read_location``  A ``TBL_RD`` of every table and a ``CTR_RD``, each with
                       junk in the descriptor fields that its word does not
                       have and each finding a corrected or uncorrectable word.
                       Every log entry must carry the word's location only
                       (tree 0 for actions and counters, ``NUM_TREES`` for the
                       bank, stage 2 for the ``CTR_RD``). A refused ``CTR_RD``
                       and a refused ``VIS`` readback must be logged with the
                       descriptor's own tree, stage and index.
``upd_ctr_pass``       A counter read held on its side path while the ops behind
                       it run. The generation check follows a ``COMMIT`` whose
                       completion is still held, and a write tagged ``C`` behind
                       the held read is refused. SLVERR on the completion of a
                       read-and-clear, with a ``COMMIT`` and a write already run
                       behind it, keeps all three completions, which are written
                       again on ``RESUME``, and each operation runs exactly once.
``gen_ctr_overlap``    A counter read held at its unit for ``4 * LATENCY + 300``
                       cycles, in four rounds. The ``COMMIT`` and two writes
                       behind it go ahead, a third write and a table read behind
                       them wait, and no completion leaves ahead of the held
                       read's.
=====================  ===========================================================

Results
-------

CI runs the top-level command-engine tests and all three write-rate tests
on the default build, the two write-rate tests with counter reads
(``_seed30`` and ``_seed31``) on the build of 20 levels, and the unit tests
on every build whose parameters they take (see section "Builds in CI" of
the page "Top-level testbench"). They pass there. ``make release`` adds
``host_write_rate`` on the build of 20 levels and all three on the largest
corner build. The ``ipv6`` build of eight trees at the default depths is
linted but not simulated in CI or in ``make release``. Its row below is from
a ``make test`` run on RTL older than this release's, and the tests were not
run on it again. The longest gaps between landed writes were:

.. list-table::
   :header-rows: 1
   :widths: 26 20 11 11 32

   * - Build
     - ``host_write_rate`` (no counter reads)
     - ``_seed30``
     - ``_seed31``
     - Run
   * - ``ipv4``, 4 trees, 12, 8
     - 86
     - 86
     - 78
     - ``make test`` in CI, and the same figures from ``make test
       TESTS="host_write_rate host_write_rate_seed30
       host_write_rate_seed31" JOBS=1`` on this release's RTL
   * - ``ipv4``, 1 tree, 20, 16
     - 115
     - 115
     - 114
     - ``make release`` (part 3), and ``make test`` in CI for ``_seed30``
       and ``_seed31``
   * - ``ipv6``, 8 trees, 20, 16
     - 118
     - 115
     - 114
     - ``make release`` (part 4), from tests that ended before the run
       was stopped
   * - ``ipv6``, 8 trees, 12, 8
     - 95
     - 93
     - 80
     - ``make test`` on earlier RTL

The gap grows with the pipeline latency, because the drain after a
``COMMIT`` does. The counter reads do not add to it. The read waits on a
side path for its forced pair of slots while the ``COMMIT`` and the next
writes go ahead, and only the completions wait, so that they leave in ring
order.
