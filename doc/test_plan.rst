Test plan
=========

Every test below is a line of ``dv/tests/tests.txt`` and runs in ``make
test`` on a fixed seed. Top-level tests check every result against the
reference model of the testbench (page "Top-level testbench"), which is written from
"Coloane-ACL interface specification"; unit tests check against behavioural models in their own
testbenches. The command-engine tests are described in "Command-engine tests".
Cover points are checked by the tests themselves: a test fails when the
situation it exists for did not occur (for example, ``bkt_random`` fails
unless it saw hits, misses, errors and ties). Line and branch coverage of
``rtl/`` is measured by ``make coverage``, in which the unit tests and the
top-level tests run in Verilator on a build of reduced table depths (see
`Coverage`_).

Every top-level lookup test also checks the counters: the hit field of every
result, and at the end a ``CTR_RD`` of every counter the test reached, whose
sum must equal the model's count of hits ("Top-level testbench").

Features and tests
------------------

=====================================  ==============================================  ======================================
Feature                                Tests                                           Cover points
=====================================  ==============================================  ======================================
Lookup against the linear search       ``four_rule`` (Table 1 of the endpoint-cutting  Hits in every tree, misses, ties on
                                       paper), ``random_lookup``,                      priority, no-op levels, leaf roots,
                                       ``random_lookup_seed2``, ``tree_random``,       skip levels, merged buckets
                                       ``bkt_random``, ``res_random``
Key profiles                           ``key_profiles``, ``key_random``,               Non-identity profiles, width 0,
                                       ``key_identity``                                windows past bit 511
Fixed latency and full rate            ``latency``, ``throughput_200k``,               Every key at the same latency, 200K
                                       ``finding7_fifo``, ``gen_rate``                 keys with no stall and no bubble
Backpressure                           ``backpressure``, ``res_random``                Long stalls, a full result FIFO
Reset and memory clear                 ``first_key_after_reset``,                      A key offered in the first cycle, a
                                       ``reset_mid_traffic``, ``csr_first_cycle``,     reset with results held, a CSR read
                                       ``host_reset_first_cycle``                      in the first cycle
Generations and interlock              ``finding1_base_write``,                        Base writes of generation 1 under
                                       ``finding2_commit_backpressure``,               generation-0 traffic, COMMIT with
                                       ``finding12_back_to_back_commit``,              both generations in flight, two
                                       ``commit_both_live``, ``gen_interlock``,        COMMITs with no key between them,
                                       ``gen_commit_wait``, ``gen_commit_pair``,       ``LIVE`` counts with both generations
                                       ``gen_one_at_a_time``, ``gen_random_1`` to      held, shared writes held by the
                                       ``gen_random_3``                                interlock
Update share and write rate            ``gen_share``, ``host_write_rate``,             Writes landing with keys in 119 of
                                       ``host_write_rate_seed30``,                     120 cycles across COMMITs, with and
                                       ``host_write_rate_seed31``,                     without counter reads, a COMMIT and
                                       ``gen_ctr_overlap``, ``upd_ctr_pass``           writes passing a held counter read,
                                                                                       completions kept in ring order
Table access under traffic             ``tree_access_under_traffic``,                  Operations waiting for a free cycle,
                                       ``bkt_access_under_traffic``, ``res_random``,   visibility readbacks and scrubs that
                                       ``bkt_random``, ``bkt_vis_stage``               meet lookups of their generation,
                                                                                       each behind a visibility write, and
                                                                                       visibility writes whose stage field
                                                                                       names no slot RAM
ECC and malformed tables               ``finding11_malformed``, ``tree_ecc``,          Single and double errors in node,
                                       ``tree_malformed``, ``bkt_ecc``,                slot and action words, flips of the
                                       ``upd_read_ecc``, ``common_ecc``,               low index bits of base words, every
                                       ``scrub_host_race``,                            case of the malformed list, a host
                                       ``scrub_host_race_seed90``,                     write before the scrub read and after
                                       ``scrub_window_sweep``, ``res_ecc_mixed``       the write-back at the action and
                                                                                       bucket units, lookups that meet a
                                                                                       corrected word and an uncorrectable
                                                                                       or malformed one
Counters                               ``ctr_repeat_hits``,                            Hits at distances 1 to 16 in one and
                                       ``ctr_read_clear_traffic``,                     both copies with read-and-clear
                                       ``ctr_slverr_resume``, ``ctr_tbl_rd``,          between them, reads under keys in
                                       ``ctr_ecc_inject``, ``host_write_rate``,        119 of 120 cycles and every cycle,
                                       ``ctr_ecc`` (unit), every lookup test           a kept ``CTR_RD`` completion, copy
                                                                                       readback, ``FAIL_COUNTER`` hits,
                                                                                       corrected and uncorrectable copies,
                                                                                       a ``CTR_RD`` with each inject kind
                                                                                       waiting while hits forward, stored
                                                                                       copies read back after it
Overflow bank                          ``ovf_directed``, ``ovf_range``,                Bank wins and loses on priority and
                                       ``ovf_epochs``, ``ovf_ecc_inject``,             on rule id, exact ties, entries
                                       ``ovf_*`` (unit)                                past the bank, inserts and deletes
                                                                                       per generation, single and double
                                                                                       errors in an entry and a visibility
                                                                                       bit, a bank with no entries beside
                                                                                       the DUT in every unit test (one
                                                                                       return per operation, none without
                                                                                       one)
Command engine                         ``host_*`` (top level), ``upd_*`` (unit),       See "Command-engine tests"; a second
                                       ``halt_*``, ``cpl_base_during_halt``            error inside a halt, a ``CPL_BASE``
                                                                                       change with completions kept
Registers and header                   ``regs_header``, ``csr_first_cycle``,           Header values equal the RTL's, the
                                       ``count_clear_traffic``,                        four ECC event inputs in every
                                       ``regs_event_counts``, ``regs_strobes``,        combination and on random cycles in
                                       ``csr_unaligned``, ``action_csr_in_flight``
                                                                                       ``ECC_CORR_CNT`` and
                                                                                       ``ECC_UNCORR_CNT``, lookup, hit and
                                                                                       miss counts cleared through either
                                                                                       half under traffic and backpressure,
                                                                                       carry into ``_HI``, wrap and
                                                                                       saturation at 8-bit registers,
                                                                                       writes with partial strobes,
                                                                                       unmapped and unaligned writes, and
                                                                                       ring registers written while the
                                                                                       ring runs or is halted, unaligned
                                                                                       reads and writes at the top level,
                                                                                       ``DEFAULT_ACTION`` and
                                                                                       ``FAIL_ACTION`` written with keys on
                                                                                       every cycle
Shared pieces                          ``common_ecc``, ``common_ram``,                 Every single-bit error, macro tiling,
                                       ``common_fifo``, ``common_delay``               FIFO full and empty
Table builder                          ``builder_unit``, ``builder_fit``               Walker equal to linear search, the
                                                                                       fit targets
Everything at once                     ``soak_mix``, ``soak_mix_seed2``,               A reset among ring descriptors,
                                       ``soak_mix_long`` (``make release``)            refused descriptors, a full
                                                                                       completion ring, in-place action
                                                                                       rewrites, broken words under the
                                                                                       scrubber, count clears, see `Soak
                                                                                       test`_
=====================================  ==============================================  ======================================

Counter and overflow tests
--------------------------

``ctr_repeat_hits`` sends keys on every cycle in which every ``d``-th key hits
counter ``HOT_A`` of ``counters.desc`` (0x100), for ``d`` from 1 to 16, so
the repeated hits fall in one copy (even ``d``) or alternate between the
copies (odd ``d``). Two read-and-clears of ``HOT_A`` and a plain read of
``HOT_B`` run during each distance. Then the same distances again with only
``HOT_A`` keys and ``d - 1`` idle cycles between them, so the reads take the
gaps. Every hit field, every sum and the final totals are checked.

``ctr_read_clear_traffic`` first times four ``CTR_RD`` on an idle block,
from the doorbell to the completion write. With keys in 119 of 120 cycles,
and then on every cycle, it times 16 reads and clears of the two hot
counters. A read must end within the idle time plus ``UPD_SHARE`` plus
``LATENCY`` cycles, because the forced pair of slots comes within
``UPD_SHARE`` cycles and reaches the counters with the keys. It prints
``MEASURE ctr_read_idle``, ``ctr_read_119_of_120`` and
``ctr_read_every_cycle``. ``+UPD_SHARE=<n>`` changes the share, which is 32
unless given. On this release's RTL the longest reads took these numbers of
cycles, each from one run on one job:

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 12 8 38

   * - Build
     - Idle
     - Keys in 119 of 120 cycles
     - Keys on every cycle
     - Bound
     - Command
   * - Default
     - 36
     - 120
     - 121
     - 132
     - ``make test TESTS=ctr_read_clear_traffic``
   * - 1 tree, 20 levels, 16 stages
     - 36
     - 150
     - 153
     - 164
     - ``make test NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16
       TESTS=ctr_read_clear_traffic``

The build of 20 levels gave the same three figures in ``make release``
(part 3).

``ctr_slverr_resume`` answers the completion write of a read-and-clear with
SLVERR while keys hit the counter. ``SAVED_CPL`` must hold the completion,
hits go on for 2,000 cycles during the halt, and after ``RESUME`` the same
completion must arrive exactly once. A second clear would lose the hits of
the halt, which the final sums would show.

``ctr_tbl_rd`` reads both copies of four counters with the keys drained (the
model knows each copy exactly), then eight more while keys run, and expects
``RANGE`` for copy 2, for counter 8,192 in ``TBL_RD`` and for ``CTR_RD`` of
counter 8,192.

``ctr_ecc_inject`` clears ``HOT_A`` with a double-bit injection and rewrites
``HOT_B`` with a single-bit one. The first hit of each ``HOT_A`` copy must
restart it (hit 1, ``error`` set, rule and action kept) with a
``COUNTER_ECC`` entry, and the first hit of each ``HOT_B`` copy counts as
corrected with a ``LOOKUP_CORR`` entry. A ``CTR_RD`` that then finds both
copies uncorrectable must add zero, set ``ecc_uncorrectable`` and log
``READ_ECC``. ``ECC_CORR_CNT``, ``ECC_UNCORR_CNT`` and the counter table's
``ECC_CORR_T`` and ``ECC_UNCORR_T`` are checked after each step.

``count_clear_traffic`` clears ``LOOKUP_CNT``, ``HIT_CNT`` and ``MISS_CNT``
by register writes while 6,000 keys arrive in about 90% of the cycles, in
runs of one to eight hits or misses, and the consumer stalls now and then
for 20 to 200 cycles. Each round clears one count, in turn through ``_LO``
and ``_HI`` with random data, and then reads ``_LO`` and ``_HI`` of all
three. In every fourth round the clear is offered in the same cycle as a
``_LO`` read of that count, so that the block may take both at one edge.
Every count must be cleared at least three times through each half.

Every read is checked for one exact value, computed from the rule of
section "Event counts" of "Coloane-ACL interface specification" and the edges seen at the ports.
The testbench records the edge of every key handshake, of the write's
address and data handshakes (which must fall on the same edge) and of the
read's address handshake. A key accepted at edge ``c`` is counted at edge
``c + LATENCY - 1``. A ``_LO`` read taken at edge ``r`` must return the
events counted after the last clear taken before ``r``, up to and including
``r``. The model's match bit of every key gives the hit and miss counts.
A clear taken at the same edge as the read does not change what the read
returns. The rule leaves no freedom, so any difference fails the test, and
no window of allowed points is kept. The test also fails unless some clear
removed a result counted at its own edge and kept one counted at the next,
and unless some read included a result counted at its edge and left out
one counted at the next. No count reaches ``2^32`` in simulation, so every
``_HI`` read must return zero, which also checks that a clear through
``_HI`` clears ``_LO``. The carry into ``_HI`` is reached only at the narrow width of
``regs_event_counts``.

On the default build (``make test TESTS=count_clear_traffic``) the test ran
133 rounds with 506 reads and no mismatch, and the block took 33 clears at
the edge of their read. On the smallest build (``make test PROFILE=min
NUM_TREES=1 NODE_STAGES=4 BUCKET_STAGES=2 OVF_ENTRIES=0``) it ran 122 rounds
with 458 reads and no mismatch, 30 clears at the edge of their read. To see that the check can fail, we ran it once with
the counting edge of the testbench moved one cycle later, once one cycle
earlier, and once with a clear at the read's edge acting before the read.
These runs reported 153, 152 and 33 mismatches.

``regs_event_counts`` runs ``cla_csr_events`` alone, beside the register
testbench's ``cla_csr``, with 8-bit count registers, so a 64-bit count
becomes 16 bits and carries into ``_HI`` after 256 events. A model in the
test follows section "Event counts" of the interface specification cycle by
cycle. A result counts at the edge at which it reaches the module, a write
clears at the next edge and keeps the event of that edge, and a ``_LO`` read
latches the high half of the value it returns, also against a clear in the
same cycle. The test takes each count to one event short of a carry and
through it, clears with an event exactly at a carry, reads ``_LO`` in the
cycle of a clear, and runs each count through its wrap at 2^16. Then
150,000 cycles of random lookups (each a hit or a miss) meet random reads of
either half and clears through either half, some with a read in the same
cycle. The saturating counts (``ECC_CORR_CNT``, ``ECC_UNCORR_CNT``,
``SCRUB_PASS`` and the per-table counts) are driven past 255 and read two
quiet cycles later, when each must equal its event sum capped at 255. The
test fails unless every 64-bit count carried more than ten times, wrapped,
and was cleared more than twice through each half.

The overflow tests read ``OVF_ENTRIES`` from ``BUILD1`` and adapt. With no
bank every ``OVF_WR`` and overflow readback must halt the ring with
``RANGE``, and the lookups see only the trees.

``ovf_directed`` holds four tree rules told apart by DP and ten bank entries
(among them entry 0 and the last two of the bank): a bank rule that wins on
priority and one that loses, equal priorities decided by rule id in both
directions, an exact ``{prio, rule_id}`` tie between a tree and the bank
(the tree's action must come back), an exact tie of two entries (the lower
entry wins), a bank hit where no tree rule matches, a tree hit where no bank
rule matches, an entry visible only in the other generation and an invalid
one. Every key names the rule the test expects, so the test checks the
model as well as the design. The four tree rules share the root leaf where
the build has four bucket stages or more. With fewer, the root cuts DP at
299 and each of its two leaves holds two of the rules, which no rule spans,
so the same keys and expected rules hold on every build.

``ovf_range`` refuses ``OVF_WR`` at entry ``OVF_ENTRIES`` and past it, at
entry 1023, with neither flag, and ``TBL_RD`` of entry ``OVF_ENTRIES``, each
with its halt and error-log entry, and writes and reads back the last entry.

``ovf_epochs`` keeps the twelve-rule table in both generations and, over
eight ``COMMIT`` rounds under random traffic, inserts and deletes 24 pool
entries in the generation being prepared. A new rule is written only into
an entry the current generation cannot see, as the host must. Keys are aimed
at the tree rules and the pool's rules.

``ovf_ecc_inject`` writes an entry ``A`` with a single-bit injection (every
lookup of its generation is then a corrected one: ``ECC_CORR_CNT``,
``ECC_CORR_T[OVF]`` and eight ``LOOKUP_CORR`` log entries) and an entry ``B``
with a double-bit injection (every lookup of the generation that sees it
fails closed: ``ECC_UNCORR_CNT``, ``ECC_UNCORR_T[OVF]`` and 16
``LOOKUP_ECC`` entries naming tree ``NUM_TREES``, table 7, entry ``B`` and
the generation). It then checks that a generation that does not see the
broken entry is unaffected, rewrites ``B``, and injects a double-bit error
into one visibility bit of ``B``, which must count as set.

Tree and overflow bank unit tests
---------------------------------

``tree_malformed`` builds random trees in which one kind of malformed word
from the list in "Coloane-ACL interface specification" (section "Malformed tables") is placed in
40% of the words where it can go, one kind per round, and then runs a round
with every kind at 8%. A random tree seldom leads a walk to the last level
of a deep build, so the test then places a tree that does: root 0 names node
0 of level 0, whose eight children are internal nodes 0 to 7 of the last
level, each of them with eight internal children, and root 1 names one of
those last-level nodes directly. Every one of the 200 lookups that follow
must end on an internal child at the last level, on every build. The test
fails unless every malformed kind was met by at least three lookups.

The last-level lookups of ``tree_malformed`` in its round of that kind and
in the whole test, from ``make test TESTS=unit:tree`` with the build's
parameters (the corner builds of the Makefile's ``release`` target):

==============================================  ==========  =====
Build                                           Own round   Total
==============================================  ==========  =====
Default                                         60          260
One tree, 20 levels, 16 stages                  47          247
``min``, one tree, 4 levels, 2 stages, no bank  126         326
``ipv6``, eight trees, 20 levels, 16 stages     0           200
==============================================  ==========  =====

On the largest build the random rounds did not reach the last level, and the
placed tree alone meets the cover point.

The overflow bank's unit tests draw priorities and rule ids over their whole
16-bit range. Half of the draws take a value from a pool of eight earlier
values, and the others a new one (0, 0xffff, an earlier value with one bit
flipped, or any value), so that equal priorities, equal records and
compares decided by a single bit keep turning up. ``ovf_ties`` adds
directed rounds of two entries that every key matches: equal records across
pairs, quads and the whole bank, equal priorities decided by the rule id in
both entry orders, a lower priority in the higher entry, the same with only
the top bits different, and twelve rounds of random values with the second
equal to the first or one bit away. It ends with 64 entry writes (as many
as the bank has, if fewer) whose priorities and rule ids come from pools of
two values, nine draws in ten, under random traffic. It fails unless a
lookup met a tie, one was decided by the rule id at equal priority, and
compares were decided in the upper byte of both halves of
``{prio, rule_id}``.

Soak test
---------

``soak_mix`` (``dv/tb/cla_tests_soak.sv``) runs the features of the block
together, to find the faults that only show when two of them meet. Its
table comes from one of the table builder's cases (``update``,
``wildcard_push``, ``insert_delete``, ``bank_rebuild`` or ``random_small``,
picked by the seed), which writes trees, buckets and, in ``bank_rebuild``,
the overflow bank into the generation that is not current. The test walks
the case up to its second ``COMMIT`` and adds its own operations between the
case's descriptors:

* ``CTR_RD`` of up to three counters that keys have reached, each with a
  random ``clear``, before every ``COMMIT``, at the reset and after the last
  ``COMMIT``;
* writes of up to eight overflow entries that the case leaves free, with
  random rules on 16 action records of the test's own. A slot is rewritten
  only while the current generation cannot see the entry, and visibility
  goes to the next generation;
* writes of those action records where the current generation cannot read
  them, a quarter of them (and the first of each life) stored with one or
  two flipped bits by ``ECC_INJECT``;
* a rewrite of one action record under the keys that read it, which the
  scoreboard accepts with either record until the write's completion (each
  index at most once per reset);
* one refused descriptor in the first ``COMMIT`` window of each life and in
  a quarter of the others: an unknown opcode, an action index past the
  table, a ``ROOT_WR`` tagged with the current generation or an ``OVF_WR``
  past the bank. The ring must halt with the code in ``STATUS.HALT_CODE``,
  ``INT_STATUS.HALT`` and ``o_irq``, log one entry with the code and the
  descriptor index, and go on after ``CTRL.RESUME`` past it;
* a full completion ring in the first window of each life and in a sixth
  of the others: the host stops reading completions and places
  ``CPL_SIZE + 4`` ``NOP``\ s, and the engine must stop with ``CPL_PROD``
  one behind ``CPL_CONS``, busy and not halted, and then deliver every
  completion in order;
* single-bit injections into one in 200 of the case's own writes, at most
  four in a life.

After each ``COMMIT`` the test sends 150 to 700 keys, biased to the rules of
the case and its own entries, with the parser at a random rate, in bursts,
in 119 of 120 cycles or on every cycle, and the consumer always ready, ready
at random or stalling for up to 300 cycles. It then clears one of
``LOOKUP_CNT``, ``HIT_CNT`` and ``MISS_CNT`` through a random half, reads
some of them, sometimes clears ``ECC_CORR_CNT`` and ``ECC_UNCORR_CNT``, and
empties the error log. Each count read is checked against the rule of
"Event counts" in "Coloane-ACL interface specification" once every result it counts has left the
block. The scrubber runs from the start with an interval of 1 to 16 cycles.

Every error-log entry must be a descriptor entry of the refused descriptor
or name a word that the test broke, by table, tree and index: a corrected
entry (``LOOKUP_CORR``, ``READ_CORR``, ``SCRUB_CORR``) a word stored with
one flipped bit, an uncorrectable one a word stored with two. Results,
completions and the final counter sums are checked as in every other lookup
test.

The first life ends in a reset at a random descriptor after its first
``COMMIT``, with up to 40 descriptors on the ring, keys queued and, in half
the runs, results held in the FIFO. The second life starts from the memory
clear with another case. The test fails unless each life refused a
descriptor and filled the completion ring, at least one count read was
checked and one ``CTR_RD`` placed, and some word was broken. ``+LIVES``,
``+COMMITS`` and ``+KEYS`` (the keys after the last ``COMMIT``) change its
length. ``soak_mix_long`` runs eight lives with every ``COMMIT`` of each
case and 3,000 closing keys, for ``make release``.

The test leaves out what the reference model cannot predict here.
Double-bit errors go only into action records and overflow entries, whose
outcome the model knows per generation, and never into an entry that the
current generation sees. Counter words are not broken, because the
scrubber may correct a copy before a ``CTR_RD`` reads it, which changes the
read's ECC flags. The ECC counts are cleared but not compared, and the log
check cannot tell whether a corrected entry that should have come was
dropped. ``DEFAULT_ACTION``, ``FAIL_ACTION`` and the key profiles stay
fixed, and no ``TBL_RD`` is placed. On a build with no bank the broken
action records are read only by the scrubber, because only overflow rules
use them.

Each build ran the two rows of the list and ten more seeds, 201 to 210,
given to ``make test`` as a list of its own (``TEST_LIST=<file>`` with the
rows ``soak_mix_seed<n> top <n> +MAX_CYCLES=400000``). Every run passed, and
no fault of the RTL was found. Over the twelve runs of each build every case
of the table builder was drawn.

=================================  =====  ====================  =================  ==========
Build                              Runs   Results compared      Cycles of the ten  Seconds a
                                          in the ten seeds      seeds              run
=================================  =====  ====================  =================  ==========
Default                            12     16,592                24,323 to 32,094   79 to 239
One tree, 20 levels, 16 stages     12     18,092                30,926 to 41,817   42 to 107
``min`` corner                     12     14,491                53,837 to 58,881   8 to 72
=================================  =====  ====================  =================  ==========

The commands were ``make test`` on the default build, ``make test
NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16`` and ``make test PROFILE=min
NUM_TREES=1 NODE_STAGES=4 BUCKET_STAGES=2 OVF_ENTRIES=0``, each once with
``TESTS="soak_mix soak_mix_seed2"`` and once with the list of seeds.

The times were taken on a shared eight-core machine with a load average of
20 to 24. There the rows of the list took 184 and 188 s on the default
build, and the seeds up to 239 s, so the test does not stay under three
minutes on a machine that busy. On the default build the two memory clears
of 8,192 cycles are more than half of the cycles of a run. An earlier form that walked three
``COMMIT``\ s of each case passed the same ten seeds on all three builds,
with up to 424 s a run on the default build.

``soak_mix_long`` has run once on each of the three builds
(``TESTS=soak_mix_long`` with the commands above), and passed each time,
with seven resets:

=================================  ========  ========  =====  ========  =======
Build                              Results   Refused   Ring   Cycles    Seconds
                                             desc.     fills
=================================  ========  ========  =====  ========  =======
Default                            9,474     9         9      154,732   321
One tree, 20 levels, 16 stages     8,213     9         10     137,996   158
``min`` corner                     8,803     13        11     223,728   72
=================================  ========  ========  =====  ========  =======

Not every reset meets descriptors on the ring. The 40 descriptors placed
before it may have finished in the wait, and a case with one ``COMMIT`` is
cut after it. Four of the seven resets of the default build's long run
came with no descriptor outstanding, though each had keys queued and
results missing.

Coverage
--------

The Coverage section of "Top-level testbench" describes what ``make coverage``
runs, the files it leaves out and why, the cover points of the five corner
cases of the requirements and of the four invariant checks, and the last
figures with the tests that were run. In the last measurement every test
of the list ran and passed on the coverage build, and every cover point was
reached. ``commit_both_live`` reaches the point of a ``COMMIT`` with both
generations held by construction, and ``scrub_host_race`` reaches the scrub
race on the smaller tables of that build.

Results
-------

CI runs the whole list on the default build but the long scrub tests named
by ``CI_LONG`` in the Makefile, whose short forms run in their place (see
`Short forms in CI`_), and shorter lists on the other shipped builds and the
corner builds, as set out in the "Builds in CI" section of "Top-level testbench".
``make release`` runs the tests of ``CI_LONG`` on the default build. Every
test that CI runs passes, and ``dv/tests/known_failures.txt`` lists no
test. ``ecc_scrub_race`` was listed there for the ``ipv6`` build of eight
trees, which CI lints but does not simulate, until its wait was fixed (see
`Scrub and host write race`_).

Not covered yet
---------------

* The formal proofs (``make formal``, see "Formal proofs") cover the write
  interlock of ``cla_gen``, the order of the credit loop and the result
  FIFO, the order of the command engine's completions (to a bound of 13 or
  14 cycles), the executor's halt while a completion write error is held,
  and the overflow bank's record compare. ``make formal-top`` checks result order and
  the generation write rule on the whole of ``cla_top`` of the smallest
  build, to bounds of 40 and 22 cycles, short of the latency plus the FIFO
  depth. Beyond those bounds the order of the tree, bucket and resolver
  pipelines rests on the fixed latency that the simulation checks on every
  key.

ECC, scrubber and key-profile tests
-----------------------------------

The ECC tests (``dv/tb/cla_tests_ecc.sv``) break one word at a time with
``ECC_INJECT`` and predict every count, log entry and result from
"Coloane-ACL interface specification" and "Error correction code". Most of them load the same table in tree 0:
root node 0:0 cuts DP at 1000 into leaf 9 (slots 0 and 1 of bucket 5) and
leaf 10 (slot 1 only), slot 0 holds rule 1 (DP 0 to 1000, action 0x40),
slot 1 holds rule 2 (DP 800 to 30000, action 0x42), misses take action 0x41
and overflow entry 3 holds rule 3 (DP 40000 to 50000, action 0x40). A key
with DP up to 1000 therefore reads every word of the table, and a key above
1000 reads all but leaf 9, slot 0 and action 0x40. The expected syndrome is
that of segment 0 after the injection: one flipped data bit 0 gives
``3 | 1 << r`` (0x83 for a 64-bit segment, 0x43 for a 30- or 32-bit word,
0x23 for a root, 0x07 for a visibility bit), two flipped bits give 0x06, or
0x02 for a one-bit word.

============================  ===================================================
Test                          What it checks
============================  ===================================================
``ecc_lookup_single``         For each table kind (node, base, leaf, root, slot,
                              visibility, action, overflow entry, overflow
                              visibility bit, counter through ``CTR_RD``), ten
                              keys 21 cycles apart after a single-bit injection.
                              Results are exact, ``ECC_CORR_CNT`` and
                              ``ECC_CORR_T[k]`` count the lookups that read the
                              word (two for a counter, whose first hit in each
                              copy writes it back), no other table counts, and
                              the log holds one ``LOOKUP_CORR`` per lookup up to
                              eight, with ``OVERFLOW`` beyond, each naming the
                              word and its syndrome.
``ecc_lookup_double``         The same with a double-bit injection: the readers
                              fail closed and count on ``FAIL_COUNTER``
                              (``ACTION_ECC`` for the action, ``COUNTER_ECC``
                              with a restart at 1 for a counter, ``LOOKUP_ECC``
                              otherwise), ``ECC_UNCORR_CNT`` and
                              ``ECC_UNCORR_T[k]`` count them.
``readback_log_location``     Every table kind stored with a double-bit error
                              and read by ``TBL_RD`` (each counter copy) and
                              ``CTR_RD``, with nonzero values in the descriptor
                              fields that do not address the word. Each read
                              must complete with ``ecc_uncorrectable`` and log
                              one ``READ_ECC`` entry naming the word, and a
                              refused ``TBL_RD`` then logs a ``DESC_RANGE``
                              entry naming the descriptor.
``ecc_corr_count_uncorr``     Lookups that meet a corrected root and an
                              uncorrectable word (the root of tree 1, leaf 9
                              on a one-tree build, or the hit rule's counter)
                              count only as uncorrectable, with no
                              ``ECC_CORR_CNT`` and no ``INT_STATUS.ECC_CORR``.
                              The corrected root alone then counts once per
                              lookup.
``ecc_scrub_words``           Single-bit errors in 11 words and double-bit errors
                              in 11 others that no key reads, every table kind,
                              both counter copies. One scrub pass without keys
                              must log each once (``SCRUB_CORR`` or
                              ``SCRUB_ECC``), count it in ``ECC_CORR_T`` or
                              ``ECC_UNCORR_T`` and not in ``ECC_CORR_CNT`` or
                              ``ECC_UNCORR_CNT``. A readback then shows the
                              corrected words clean and the others still
                              uncorrectable, the host rewrites those, and a
                              second pass logs nothing.
``ecc_scrub_words_early``     The same checks on words near the start of each
                              unit's walk (below).
``ecc_burst``                 An uncorrectable slot 0 of bucket 5 under 20,000
                              keys on every cycle with the consumer ready. Only
                              the keys with DP up to 1000 fail (keys through
                              leaf 10 use the same bucket but not slot 0), no
                              stall and no bubble, 16 ``LOOKUP_ECC`` entries and
                              ``OVERFLOW``.
``ecc_action_burst``          The same with action record 0x40 stored with a
                              double-bit error. The keys that reach it (DP up
                              to 1000, and DP 40000 to 50000 where the bank has
                              entry 3) fail closed and count on
                              ``FAIL_COUNTER`` in the copy of their own cycle.
                              Every hit field and the final ``CTR_RD`` sums of
                              ``FAIL_COUNTER``, 0x41 and 0x42 must match the
                              model, ``ECC_UNCORR_CNT`` and
                              ``ECC_UNCORR_T[ACTION]`` count the failed
                              lookups, and the log holds 16 ``ACTION_ECC``
                              entries with ``OVERFLOW``.
``ecc_scrub_rate``            The scrubber on with 100,000 keys on every cycle
                              and the consumer ready: no input stall, no result
                              bubble. Then a host operation to each kind of unit
                              while keys keep every cycle busy, each of which
                              must complete while keys are still queued.
``ecc_scrub_rate_short``      The same with 20,000 keys, and the host
                              operations after 4,000 cycles of a queue of
                              12,000 keys (``+KEYS``, ``+SCRUB_WAIT``,
                              ``+HOLD_KEYS``).
``ecc_scrub_reset``           Reset at a random point of a pass with keys
                              flowing, a ``SCRUB_CTRL`` read in the first cycle
                              after it, reset values of the scrub and ECC
                              registers, a key offered from the first cycle,
                              then the scrubber on the reloaded table.
``ecc_scrub_race``            Host rewrites of visibility words that hold a
                              single-bit error, timed against the scrubber
                              (below).
``ecc_scrub_race_early``      The same race on slot words of the same buckets
                              (below).
``ecc_scrub_pass``            A whole pass with keys in 119 of 120 cycles, with
                              both copies of counter 0x600 corrected on the way
                              (below).
``ecc_scrub_part``            The first part of that pass, on the same table and
                              keys: both copies of counter 0x600 corrected, each
                              within its bound, and no other log entry (below).
``ecc_scrub_part_early``      The same up to copy A of counter 0x100 (below).
``scrub_action_race``         Host rewrites of action records that keys read,
                              each timed to the cycle against the scrub of the
                              same record (below).
``scrub_action_race_short``   The same race in six steps from action 8 (below).
``scrub_window_sweep``        A host write at every cycle from before a scrub
                              is taken to after it returns, for action records
                              and visibility words of generation N (below).
``scrub_window_sweep_short``  The same for action records only (below).
``key_profile_edges``         All eight profiles reprogrammed, profile 0
                              included, and keys choosing one at random: the key
                              packed against bit 511, one-bit fields, fields one
                              bit short, ``WIDTH`` up to 255 (cut to the field),
                              fields that start at bit 511 or run past it, empty
                              fields and overlaps.
``key_profile_switch``        One profile register rewritten between keys, for
                              every field, out to the top of the header vector
                              and back.
============================  ===================================================

The lookup and scrub tests leave some location fields of a log entry
unchecked: the generation of shared words, the stage of leaves, visibility
words and roots, the index of roots, and the tree of actions and counters.
``readback_log_location`` checks them on readback entries, where each is
zero, because a readback descriptor may hold any value in the fields that
do not address its word. On a one-tree build its spare tree value is 0, so
there it cannot tell a copied tree field from a correct one.

In ``key_profile_switch`` the keys of the changed profile that are accepted
between the write and the second edge after its response carry the field at
both the old and the new place, so either value gives the same result. The
model takes the new value once every earlier key has its result, and the
first key that tells the values apart is offered for that second edge. The
test fails if no key told them apart.

Scrub pass bound
~~~~~~~~~~~~~~~~

``ecc_scrub_pass`` sends keys that miss every tree, so they use only the
action record of ``DEFAULT_ACTION`` and the counters. A memory that keys use
is free only in a key gap, once in 120 cycles, and the counter parity hold
turns each gap into a slot of the copy that the waiting scrub needs. The
bound is therefore 120 cycles for each action and counter word plus four
corrected ones, on top of eight cycles for every word of the pass without
keys, plus 20,000. On the smallest build (``PROFILE=min NUM_TREES=1
NODE_STAGES=4 BUCKET_STAGES=2``) that is 4,116,496 cycles, and the pass took
1,966,001 cycles, with 8,192 key slots taken by the parity hold. The pass
cannot be shorter than about two million cycles on any build, because the
8,192 counter pairs are fixed, so the test keeps a cycle limit of eight
million (``+MAX_CYCLES``). The default build took 1,966,077 cycles for the
same pass. Without keys, ``ecc_scrub_words`` took 250,111 cycles for the
168,616 words of the default build (``make test TESTS=ecc_scrub_words``).

``ecc_scrub_part`` runs the start of the same pass and stops the scrubber
once both copies of counter 0x600 are reported. The counter walk takes copy
A of all 8,192 pairs before copy B, so copy A of pair 0x600 is scrubbed
after 1,537 counter words and copy B after 9,729. Each copy has the bound of
the whole pass cut to its own words: 120 cycles for each counter word up to
it plus four, eight cycles for each of those words, plus 20,000. That is
217,216 cycles for copy A and 1,265,792 for copy B. In ``make test
TESTS=ecc_scrub_part`` on the default build, copy A was reported after
184,630 cycles and copy B after 1,167,475, with 1,537 key slots taken by the
parity hold, so the test covers about 60% of the pass within the default
cycle watchdog. It runs in ``make release`` with ``ecc_scrub_pass``, and its
short form in CI (see `Short forms in CI`_).

Scrub and host write race
~~~~~~~~~~~~~~~~~~~~~~~~~

``ecc_scrub_race`` builds a root node in tree 0 that cuts DP at 999, 1999
and 2999 into four leaves, each on slot 0 of its own bucket, 64 buckets
apart, in both generations. A build of fewer than 256 buckets places them a
third of its buckets apart (0, 21, 42 and 63 on the coverage build). Every
visibility word of those buckets is stored with a single-bit error. With
keys in 119 of 120 cycles, ``INTERVAL = 0`` and generation 1 live, the test
waits for the walk to come within two words of the next target in
generation 0 (see below), waits a random 0 to 240 cycles and rewrites the
word from the ring to hide the rule. It then commits, keeps generation 0 live for 2,000
cycles (1,000 on a build of fewer than 256 buckets, so that the walk has not
yet passed the next target) and commits back, so that generation 0 stays the
one the host may write. A readback must show the host's word with no ECC
flag, and every lookup of generation 0 after the write must miss where the
rule was. A scrub write-back that landed after the host write would bring
back the old corrected word, and both checks would fail.

The targets lie in the walk of bucket unit 0, which takes every slot stage
in turn and then the visibility words of generation 0. The other units walk
side by side with it, so the distance to a target depends only on that
walk and on its pace, which section "Scrubbing" of the interface
specification gives. A word of a memory that every key reads takes one key
gap, once in 120 cycles: slot stage 0 and both visibility memories, which
are read with stage 0. A word of a masked stage takes a scrub round trip of
about 9 cycles, plus up to ``NUM_UNITS`` cycles for its offer and as many
for its hand-back, where ``NUM_UNITS = 2 * NUM_TREES + 3``. The test waits
at most 5/4 of that for each target:

* bucket 0: ``BUCKETS * 120 + BUCKETS * (BUCKET_STAGES - 1) * (9 + 2 *
  NUM_UNITS)``;
* every later target: ``(spacing + 1) * 120``, the visibility words
  between two targets and the write-back of the corrected one.

The bounds, and the cycle at which seed 87 wrote bucket 0 after the start
of the scrubber:

===============================  ==============  ===========  ==============
Build                            Bucket 0 bound  Next bound   Bucket 0
                                                              written
===============================  ==============  ===========  ==============
Default                          647,040         9,750        269,968
``ipv6``, eight trees            431,040         9,750        153,461
One tree, 20 levels, 16 stages   1,555,200       9,750        736,418
===============================  ==============  ===========  ==============

``SCRUB_POS`` shows the walk of one unit only in that unit's turn. We logged
it with reads back to back over a whole pass of the test's table and keys,
with a form of the test that did nothing else (``make test
TESTS=ecc_scrub_race`` and the build's parameters, not kept). On the default
build every visibility word of generation 0 was seen, for about 4 to 19
cycles of its 120. On the ``ipv6`` build of eight trees, where seven trees
that keys leave idle were still walking, only 267 of the 768 words were
seen, for a few cycles each, and up to 11 in a row were missed. The earlier
form of the test read every eight cycles or so and asked for a word in a
window of one to three words, so it missed bucket 64 there, and the walk's
next visit comes a whole pass later. A pass took 1,966,247 cycles on both
builds, set by the counters' 16,384 words at one key gap each (the longest
other walk was tree 0's, 1,145,394 cycles on the ``ipv6`` build).

The test therefore reads ``SCRUB_POS`` without a pause and keeps the
furthest word of bucket unit 0 that it has seen. Once the walk is seen
within 16 words of the aim (the target less a random 0 to 2 words), it
times the rest from the pace over the words seen since, or from the pace of
the memory while they span fewer than four words, unless it sees the aim
first. It fails when the walk is seen past the target before the aim is
reached, and when the bound above runs out. It writes the target in both
cases, so that the data checks still run. ``+RACE_TRACE=<n>`` prints the
first ``n`` new words of the walk that it sees.

This form ran on seeds 87, 501 and 502 on each of the three builds, on the
RTL before the last error-reporting fixes. Seeds 501 and 502 each ran from a
list of its own as below, with ``make test TEST_LIST=<list> TESTS=<name>
JOBS=1`` and the build's parameters. All nine
passed and wrote every target within two words of the walk (``MEASURE
scrub_race_near 4``). The later targets were written 5,247 to 5,722 cycles
into their waits. On the default and 20-level builds the walk was seen at
every aim. On the ``ipv6`` build 10 of the 12 writes were timed from the
pace, 119 to 121 cycles a word in the visibility words and 9 in the last
slot stage.

The list runs the test on seed 87. For the finding below we ran further
seeds, each from a list of its own that holds the test's line under that
seed (``ecc_scrub_race_seed366 top 366 +MAX_CYCLES=4000000``), with ``make
test TEST_LIST=<list> TEST_TIMEOUT=2400 JOBS=1 TEST_DIR=<folder>`` and the
build's parameters on the command line. Each list ran in a test folder of
its own, so that two could run side by side, two or three lists at a time.
Note that ``TEST_TIMEOUT`` does not bound this test: the Makefile takes a
top-level test's wall limit from its cycle budget, 53,334 s here, and no
run came near it.

The table gives every seed run so far, each on RTL older than the current
one. "Before the pick" is the RTL before the scrubber got the pick that it
has now (section "Scrubber pick" of the page "Synthesis timing") and before
the later timing changes and error-reporting fixes. "Before the bank copy"
is the RTL before the overflow bank came to compare from a corrected copy,
which this test, with no overflow rule, does not reach through a lookup.
"Earlier" is the RTL before the bucket unit got an access address per RAM,
which lies on the path of a visibility scrub. The last row ran on an early
form of the pick that is now in the RTL, before its prefix OR was written
as one shared function. Seeds before the pick took 93 to 552 s each, on a
machine whose load average went from 4 to 20.

.. list-table::
   :header-rows: 1
   :widths: 26 26 22 26

   * - Build
     - RTL
     - Seeds
     - Result
   * - 1 tree, 20 levels, 16 stages
     - before the pick
     - 366 to 400
     - 35 passed
   * - Default
     - before the pick
     - 311 to 350
     - 40 passed
   * - 1 tree, 20 levels, 16 stages
     - before the bank copy
     - 351 to 365
     - 15 passed
   * - Default
     - before the bank copy
     - 301 to 310
     - 10 passed
   * - 1 tree, 20 levels, 16 stages
     - earlier
     - 87, 201 to 249
     - 49 passed, seed 223 timed out
   * - Default
     - earlier
     - 301 to 340
     - 40 passed
   * - 1 tree, 20 levels, 16 stages
     - early form of the present pick
     - 401 to 450
     - 50 passed

So each build passed 50 seeds with no failure on the RTL before the
present pick, and the 20-level build passed 50 more on an early form of it.
None of these seeds was run again on the current RTL. There the test has
run on its own seed 87 only, in ``make release`` and in the whole lists of
builds that the README names.

Every run before the pick and before the bank copy wrote all four targets with
the walk within two words of them (``MEASURE scrub_race_near 4``), started once and printed no
simulator fault. Seed 351 ran in a list of all 50 seeds on two jobs, which
we stopped after its run had printed its pass line, to run the two builds
side by side. Seeds 341 to 350 ran in one list of ten on two jobs. The
others ran one seed to a list.

Seed 223 timed out because the simulator met an internal fault three
minutes into the run and started it again from time 0 in a much slower
form, which printed nothing more before the time-out. Run again, the same
seed met no fault and passed in 208 s, so the time-out comes from the
simulator (page "Team tools", section "Simulation") and not
from the design or the test. The simulator started the run of seed 306 of
the earlier default rows a second time about ten minutes in, for a reason
that its files do not show, and the second run passed.

One run on the 20-level build of a form of the test older than any in the
repository returned an older action record for action 0x40 from result
7,066 on, and a rerun ran into the cycle watchdog with no error. The log,
the seed and that form were not kept. When the failure was first recorded
the list held seed 87 alone, so we rebuilt the test and design of the
commit that first recorded it and ran seed 87 twice on the 20-level build
(``make test NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16
TEST_LIST=<list>``, the list holding the seed under two names). Both runs
passed with the same log, line for line: 755,198 results, and three targets
raced, because that form stopped waiting for bucket 0 after 400,000 cycles.
The same form had passed seeds 85 to 92 before. No committed form has failed, so there are no two commits to bisect
between, and the cause is not known. What we ruled out:

* A host write in the committed forms. No form writes to the table before
  result 7,066, because the walk reaches the first target only about
  736,000 cycles in on this build (the first form gave up at 400,100). Up
  to that point only the scrubber and the keys run, and every seed above
  passes through that phase. At one word per key gap the action and
  counter walks come to word 0x40 after about 7,500 results, near where the
  results went wrong, but they find it clean.
* A scrub that puts an old word over a new one. A scrub writes back only a
  word that it corrected, and in this test the action and counter words are
  clean. A scrub holds its unit's access register from its read to its
  write-back, so no host write lands between them, and a cancel meets only
  a scrub that has not read. We read this in the action unit, the bucket
  unit's visibility path, the counter unit and the dispatch in ``cla_gen``,
  and ``scrub_action_race`` (below) places a host write of a record that
  keys read against its scrub, in both orders and to the cycle, on both
  builds.
* The simulator faults recorded on this test and build. Each shows as a
  restart from time 0 and ends in a pass or in a run that prints nothing
  more until the wall time-out. Neither prints a scoreboard error, and the
  rerun stopped at the testbench's cycle watchdog, not at the wall limit.

Note that the scoreboard does not count the hit of a result that matches no
epoch, so every later result on that counter copy then fails its hit check
as well. An early form of ``scrub_action_race`` met this after one result
that the test's own epochs could not place: 2,733 errors followed, and the
20 that the log shows were all on the hit field of counter 64 copy B. A
single wrong result therefore reads as wrong results "from result N on",
and the failure above may have been one wrong action record. Both failures
were on action 0x40 and its counter, the first raced record of
``scrub_action_race`` and the action of the first rule of
``ecc_scrub_race``. ``scrub_action_race`` rewrites records that keys read,
but no committed form of ``ecc_scrub_race`` rewrites an action record.

Because the failing form cannot be recovered, we now prove the property that
such a failure would break on the real RTL of every table unit (page "Formal
proofs", section "Scrub and host write"). Once a host write of a word has
applied, the word reads as exactly that data, corrected for a single upset
since, until the next host write of it. A scrub writes back only the
correction of what it read, and never after a host write of the same word
that landed after its read. The counter copies prove the same with their
hits counted in. These proofs are bounded, from 9 to 20 cycles after a reset
depending on the unit, and a cover of each unit shows that its bound reaches
a scrub write-back racing a host write of the same word. None of them
failed, so they changed no RTL. At the top level, ``scrub_window_sweep``
moves a host write across every offset of one scrub's window, for action
records and visibility words, on the default build and the 20-level build
(section `Every offset of one scrub`_), and passes there. The cause of the
old failure therefore stays unknown, but the failure it looked like, a scrub
write-back over a newer host write, is excluded for every input sequence
within the proofs' bounds and at every offset of the sweep. It no longer
holds the release back.

Both orders of a scrub and a host write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``scrub_host_race`` places both orders at the top level and tells them
apart by the error log. It stores 24 words with a single-bit error
(``ECC_INJECT = 1``), eight words apart from word 40 on, near the start of
one unit's walk. These are action words by default, or slot words of tree 0
stage 0 with ``+RACE_TABLE=slot``. Where the table is too small for that
(64 buckets on the coverage build), the first word and the spacing are
halved until the targets fit, which gives every other bucket from 10 to 56
there. Tree 0 has a leaf root on bucket 0, whose stage 0 holds one rule on
DP 80 (action 0x1f01, misses take 0x1f00, which are 0x701 and 0x700 on a
build of 2,048 actions).
Keys come in 119 of 120 cycles and every key reads bucket 0 of stage 0 and
one of the two actions, so both memories are free only in a key gap, and a
scrub waits there for its read and again for its write-back. With the
scrubber on, the test waits until ``SCRUB_POS`` shows the walk two words
before a target (even targets) or at it (odd targets), waits a random 0 to
240 cycles and rewrites the target from the ring with new content and good
check bits. ``+RACE_TARGETS=<n>`` changes the number of targets, and
``+RACE_TRACE=<n>`` prints the first ``n`` values of ``SCRUB_POS`` that the
test reads.

A scrub that reads the target before the host write lands finds the old
word, logs one ``SCRUB_CORR`` for it (syndrome 0x83) and writes the old word
back, which the host write must then replace. A scrub that comes after the
host write finds a clean word and logs nothing. Each write is therefore
counted as "scrub first" or "host first" by whether its target has a log
entry. The test checks that:

* every log entry is a ``SCRUB_CORR`` of a target, at most one per target;
* ``ECC_CORR_T`` of the table equals the number of entries and
  ``ECC_CORR_CNT`` stays zero;
* every target reads back the host's word with no ECC flag;
* both orders occurred among the writes rung while the walk was between two
  words before and one word after the target.

A scrub write-back that landed after the host write would leave the old
word, which the readback shows. The test prints ``MEASURE
scrub_race_host_first`` and ``scrub_race_scrub_first``, and
``scrub_race_near_host_first`` and ``scrub_race_near_scrub_first`` for the
writes near the target. It ran through ``make test`` on two builds:

======================  ===========================  =========  ==================
Build                   Test                         Targets    Host first /
                                                                scrub first (near)
======================  ===========================  =========  ==================
default                 ``scrub_host_race``          actions    8 / 16 (8 / 9)
default                 ``scrub_host_race_seed90``   slots      4 / 20 (4 / 6)
1 tree, 20 levels, 16   ``scrub_host_race``          actions    13 / 11 (13 / 11)
1 tree, 20 levels, 16   ``scrub_host_race_seed90``   slots      15 / 9 (15 / 8)
======================  ===========================  =========  ==================

The test fails if ``SCRUB_POS`` does not show the walk at the next aim
within 50,000 cycles. The action form first failed this way on builds of
eight trees: over 28,500 cycles after the scrubber was enabled, 6,000 reads
of ``SCRUB_POS`` showed only node and slot words of the eight trees and
counter pair 0 once, never an action word. ``cla_gen`` handed finished
scrubs back to the scrubber lowest unit first, and the 16 tree and bucket
units that keys leave idle filled that path, so the action, counter and bank
units were never reported. Reports now go round robin, and ``ecc_gen_keys``
(unit) checks every unit's progress behind the real ``cla_gen`` at eight
trees. With the fix the action form passed on ``NUM_TREES=8`` (the walk at
word 39 when word 40 was written, cycle 14,652). The slot form passed on the
``ipv6`` build with eight trees (2 / 22, near 2 / 11).

An earlier form of the test, with every target aimed two words early, also
passed in longer runs: 200 action targets on the build of 20 levels (194
host first, 6 scrub first) and 150 slot targets on the default build (72
and 78).

A scrub and a host write of an action that keys read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two tests above leave some interleavings out by construction. With keys
in 119 of 120 cycles every memory is free once in 120 cycles, so a scrub's
read, its write-back and the host write each land in a gap of their own,
about 120 cycles from the next. Two of them never land in adjacent free
cycles, and the host operation meets the scrub's read in the same cycle
only by chance. ``ecc_scrub_race`` races visibility words only, and its
action and counter walks pass the hot words 0x40 to 0x43 clean, with no
write-back and no host write. ``scrub_host_race`` rewrites action words
that no key reads.

``scrub_action_race`` places these cases by hand on the action table. Keys
come on every cycle and ``UPD_SHARE`` is 0, so the action memory is free
only in key gaps that the test places, and the action walk holds its word
between them. With gaps about 190 cycles apart, a gap of two cycles lets
the walk finish one clean word, and a word with a single-bit error takes one
gap for its read and one for its write-back. Action ``0x40 + 4j`` is the
raced word of step ``j``. It and the marker word just before it hold a
single-bit error, and the two words after it stay clean, so a step may
overrun by two words. While the keys stay off every broken word, only a
scrub report moves ``ECC_CORR_T`` of the actions, so the test gives single
gaps until the marker reports and then knows that the walk holds the raced
word unread. It rings ``ACT_WR`` of a new raced record and places a gap of
one to three cycles at an offset from the doorbell. Every third step also
gets a one-cycle gap before the doorbell, so that the scrub has read the old
word and waits for its write-back when the host operation arrives. Overflow
entry ``e`` sends keys with DP ``100 + e`` to action ``0x3f + e``, and keys
in the cycles around every gap read the raced word and its neighbours.

The offsets are swept one cycle apart across the point where the host
operation reaches the unit together with the gap. We set that point from
``LATENCY``: the gap reaches the action memory about ``LATENCY - 7`` cycles
after it leaves the parser, and the descriptor reaches the unit about 30
cycles after the doorbell (``+SAR_MEET`` moves it). The full form has 16
steps without a read gap and sweeps 16 offsets. A smaller bank gives fewer
steps, and their offsets then spread over the same 16 cycles, as evenly as
whole cycles allow (four cycles apart for the five steps of a bank of 32
entries). With one cycle apart, five offsets covered only the side of the
change where the host comes first. An ``ECC_CORR_T`` count
that a lookup did not also add to ``ECC_CORR_CNT`` is a scrub report, so the
test reads both with the keys off the broken words and tells whether the
scrub read the old word ("scrub first") or came after the host write ("host
first"). Both orders must occur among the steps without a read gap. The
first marker also shows when a scrub reports: it must report at gap 0x40 if
a scrub reports at its read and at gap 0x41 if at its write-back, since the
words below it are clean.

The host writes a record that keys of the live generation read, which the
host otherwise avoids, and "Coloane-ACL interface specification" lets such a key see the old or
the new record. The scoreboard accepts either from keys accepted before the
completion was seen and only the new record after it ("Top-level testbench"). A
scrub write-back that overtook the host write would leave the old record,
which the later keys and the readback at the end would show. The test also
checks that every record reads back clean and that the log holds only
``LOOKUP_CORR`` and ``SCRUB_CORR`` entries of broken words with the syndrome
of the injected bit. It runs one step per four overflow entries, up to 24
steps.

A build with fewer than 16 overflow entries (``OVF_ENTRIES=0``, or 8 on the
layout's reduced build) sends the keys to the same actions through tree 0
instead, and takes 24 steps. Rule ``e`` sits in slot ``e % BUCKET_STAGES``
of bucket and leaf ``e / BUCKET_STAGES``, with the same DP, action, id and
priority as the bank entry. Each node cuts DP three times into four
children that cover equal runs of leaves, with as many levels as the 96
rules need (three on the ``min`` build, where a leaf holds two rules). Both
generations have the same rules, so only the bases, roots and visibility
words are written twice.

The test ran through ``make test TEST_LIST=<list>``, the list holding its
line, on two builds:

=============================  ==============  ===========  ====================  ======
Build                          Offsets         Scrub first  Change between        Time
                               without a read  / host       (scrub first, host
                               gap (keys)      first        first)
=============================  ==============  ===========  ====================  ======
Default                        -35 to -20      6 / 10       -30 and -29           443 s
1 tree, 20 levels, 16 stages   -67 to -52      6 / 10       -62 and -61           115 s
=============================  ==============  ===========  ====================  ======

On both builds the first marker reported at gap 0x41, so a scrub reports at
its write-back, and the 8 steps with a read gap were all scrub first. Every
result matched the model (53,707 on the default build, 64,685 on the
other) and every record read back clean as last written. The times are wall
times on a machine loaded by other jobs (load average near 20). The test
was not run on the ``ipv6`` or eight-tree builds or in Verilator.

With the rules in tree 0 the test ran through ``make test
TESTS=scrub_action_race`` with the build's parameters on the command line,
on the ``min`` build without a bank (``PROFILE=min NUM_TREES=1
NODE_STAGES=4 BUCKET_STAGES=2 OVF_ENTRIES=0``) and on the layout's reduced
build (the Makefile's ``PNR_BUILD``, 8 overflow entries):

=============================  ==============  ===========  ====================  ======
Build                          Offsets         Scrub first  Change between        Time
                               without a read  / host       (scrub first, host
                               gap (keys)      first        first)
=============================  ==============  ===========  ====================  ======
``min``, no bank               -5 to 10        5 / 11       -1 and 0              60 s
Layout's reduced build         -7 to 8         6 / 10       -2 and -1             31 s
=============================  ==============  ===========  ====================  ======

On both the first marker reported at gap 0x41 and the 8 steps with a read
gap were all scrub first, and every result matched the model (46,971 and
47,523 results).

With the offsets spread, the test passed on the coverage build (the
Makefile's ``COVERAGE_BUILD``, 32 entries, eight steps): offsets -35, -31,
-27, -23 and -19 without a read gap, scrub first at -35 and host first from
-31 on, and the three steps with a read gap scrub first, 25,806 results
(``make test`` with the build's parameters, 14 s). The default build and
the bank of 512 entries (``NUM_TREES=8 OVF_ENTRIES=512``) keep 24 steps and
the offsets above, and passed again, each with 10 of the 16 steps without
a read gap host first (192 s for the bank of 512 entries).

Every offset of one scrub
~~~~~~~~~~~~~~~~~~~~~~~~~

``scrub_window_sweep`` moves a host write one cycle at a time across the
scrub of one word, for action records (``ACT_WR``) and for visibility words
of generation N (``RULE_WR`` with ``vis`` only, generation 0 while
generation 1 is live). It covers the rules of section "Scrubbing" of
"Coloane-ACL interface specification" and its rows "Host write and scrub of
one word" and "Host operation and a waiting scrub" of section "Concurrent
requests". No key runs during a race, so the unit's memory is free in every
cycle and the scrub reads and writes back as early as the unit can. That is
the narrowest window a scrub has. Two more action races follow with keys on
every cycle and ``UPD_SHARE = 0``, where the scrub waits in the unit for a
key gap to read (below).

Each word is raced once. The test runs the walk with ``INTERVAL = 0`` until
the word three before the target is taken, slows the offers to one in 32
cycles until the word before it is taken, and clears ``SCRUB_CTRL.ENABLE``,
so the walk stops with the target next. The target is rewritten with
``ECC_INJECT = 1``, its new content goes on the ring, the doorbell is rung,
and the scrubber is enabled again after a chosen delay (or before the
doorbell). ``cla_tb_watch``, bound into ``cla_top`` on the access and return
bus between ``cla_gen`` and the action unit or bucket unit 0, records the
cycle the host write reaches the unit (its offer, or the cancel that
``cla_gen`` raises while the unit holds the scrub), the cycles the scrub is
taken and returns, and the cycles the host write is taken and returns. The
offset of a race is the cycle the host write reaches the unit less the
cycle the scrub is taken. The next race aims at the offset that is still
missing and was aimed at least often, from the last race's doorbell-to-unit
and enable-to-take times. A missed aim is tried again with the delay moved
by one to three cycles and the descriptor fetch up to two cycles slower,
because the take falls only on some cycles after the enable.

The window to cover is one race with the host write at the unit before the
take, and every offset from 3 to two after the scrub's return. A host
write that is ready when the scrub would be sent keeps it back, so the
scrub is then taken after the write. The earliest a host write met a held
scrub was offset 2 for actions and 3 for visibility words. The test fails
if an offset of the window is not seen within 42 races of a kind.

For every race the test checks that:

* no scrub of the word holds the unit while the host write is taken;
* a scrub taken before the host write either returns cancelled with no
  correction, or returns corrected, having read the old word;
* a scrub taken after the host write finds the word clean;
* one ``SCRUB_CORR`` entry of the word, with its location and the syndrome
  of the injected bit, is logged exactly when a scrub read the old word;
* each offset seen twice gives the same order, and the order changes once,
  from the host first to the scrub first.

The two keyed races take the next two action words. The scrub is taken
while keys run on every cycle, and the scrubber is stopped again. In the
first race the host write reaches the unit with no gap since the take, so
the scrub has not read: it must return cancelled within eight cycles, the
host write lands in a later gap, and the scrub offered again finds the
host's clean word. In the second race one key gap goes first, at least
``LATENCY + 64`` cycles before the doorbell, so the scrub has read: eight
cycles after the host write reaches the unit neither the scrub nor the host
write may have returned or been taken, since the write-back waits for the
next gap, and then the scrub must return corrected before the host write is
taken.

Then every raced word reads back as the host wrote it with no ECC flag.
``ECC_CORR_T`` of actions and of visibility words equals the races won by
the scrub, every other per-table count and ``ECC_UNCORR_T`` are zero,
``ECC_CORR_CNT`` and ``ECC_UNCORR_CNT`` are zero, and the log holds only the
entries above. Last, generation 0 is committed with the rule of every raced
word visible. Rule ``w`` sits alone in slot 0 of bucket ``w`` with DP
``200 + w`` and action ``8 + w``, under a tree that cuts DP into four a
node. Four keys reach each raced word and 16 miss, and the scoreboard checks
them against the model, so a lookup sees the host's action record and the
host's visibility.

``scrub_window_sweep_short`` races the action records only, because the
visibility words of generation 0 come after every slot word in the walk of
bucket unit 0 (12,288 words on the default build, about 115,000 cycles).
The long form runs in ``make release``.

Both forms ran through ``make test TESTS="scrub_window_sweep
scrub_window_sweep_short"`` on the default build and on the build of 20
levels and 16 stages, with these races in the sweep:

.. list-table::
   :header-rows: 1
   :widths: 18 22 30 22 8

   * - Build
     - Kind
     - Races (host first / scrub first)
     - Offsets seen
     - Return
   * - Default
     - Actions
     - 14 (1 / 13)
     - -7, 3 to 8
     - 5
   * - Default
     - Visibility words
     - 11 (2 / 9)
     - -6, -3, 3 to 9
     - 6
   * - 20 levels
     - Actions
     - 15 (1 / 14)
     - -3, 3 to 7, 10
     - 5
   * - 20 levels
     - Visibility words
     - 12 (2 / 10)
     - -3, 3 to 8, 14
     - 6

Every race at a negative offset had the scrub taken after the host write's
return, and found the word clean. Every race from offset 3 on had the scrub
read the old word first, log it and write it back before the host write was
taken. No scrub of the sweep was cancelled, because with the memory free no
host write met a scrub that had not read. The keyed races gave the
cancelled scrub and the waiting host write on every build.

On the default build the long form took 137 s of processor time and the
short form 49 s, on the build of 20 levels 77 s and 28 s (user and system
time of the simulator). Before the keyed races were added the two forms had
taken 92 s and 29 s on the default build, so the long form is over the
120 s aimed at and runs in ``make release`` only. The coverage build
passed both forms and the layout's reduced build (``PNR_BUILD``) the long
form, each in 15 and 16 races of the sweep.

Short forms in CI
~~~~~~~~~~~~~~~~~

Five long scrub tests walk a large part of a scrub pass, which took about a
quarter of the default build's processor time in CI. Each has a short form
that runs on the default build in CI in its place and keeps every check of
the long form that can happen before it stops. The long forms and
``ecc_scrub_pass`` are named by ``CI_LONG`` in the Makefile and run in
``make release``. ``scrub_window_sweep`` joined them later, with
``scrub_window_sweep_short`` in CI, which leaves out the visibility words
(section `Every offset of one scrub`_).

``ecc_scrub_words_early`` breaks words near the start of each unit's walk:
nodes of levels 1 and 2 (the corrected one in the last tree), slots of
stages 0 and 1, actions 0x700 and 0x701, overflow entries 5 to 8 and copy A
of counters 0x600 and 0x601. The scrubber runs until each of them has its
log entry, within eight cycles for every word walked up to the last broken
word of each unit plus 20,000 (60,256 cycles on the default build, where the
last entry came after 29,677), and the log, count, readback and rewrite
checks of the long form follow. Bases, leaves, roots, visibility words, the
slot of the last stage, the node of the last level, counter copy B, the end
of the pass and the second pass are left to ``ecc_scrub_words`` (the tree
and bucket unit tests scrub every word kind of their units in CI).

``ecc_scrub_part_early`` breaks counter pair 0x100 and stops once copy A of
it is reported, which must happen within the bound of ``ecc_scrub_part`` cut
to that copy (53,376 cycles, reported after 30,908). In ``ecc_scrub_part``
the key gaps fall in slots of copy A, so only the scrubs of copy B need the
parity hold. The short form moves the gaps by one cycle into slots of copy
B, so that copy A needs the hold, and at least one key slot must be taken by
it (258 were). Only the one entry may be logged, copy A must then read back
clean and copy B must read back with the corrected flag, since the walk has
not reached it. The scrub of copy B, its bound and the order of the copies
are left to ``ecc_scrub_part``.

``ecc_scrub_rate_short`` runs the full-rate part on 20,000 keys instead of
200,000, and sends the host operations after 4,000 cycles of a queue of
12,000 keys instead of 20,000 cycles of 60,000. Only the length of the two
runs is left to ``ecc_scrub_rate``.

``ecc_scrub_race_early`` races slot 0 of the four buckets of
``ecc_scrub_race``, which come early in the walk of bucket unit 0, where
their visibility words come only after every slot word. Slot 1 of bucket
``i`` holds rule ``10i + 1`` (action ``0x40 + i``), visible in generation 1
only, and slot 0 holds rule ``10i + 2`` (action ``0x44 + i``), visible in
generation 0 only and stored with a single-bit error. Generation 1 reaches
the buckets through leaves 0 to 3, whose mask selects slot 1 only, and
generation 0 through leaves 4 to 7, which select slot 0 only. No key of the
live generation 1 reads slot 0, so the host may rewrite it there, with rule
``10i + 3`` (action ``0x48 + i``), and the walk passes those words at the
rate of a memory that keys leave free. ``SCRUB_POS`` shows this walk only in
its turn, and the walk can pass a few words between two reads, so the test
keeps the last word seen there. The write goes out after a random delay
once the walk was seen within four to six words of the target, and the test
fails if the walk is first seen past it. The keys of generation 0 after the
``COMMIT`` must take the new rule, and a readback must show it with no ECC
flag. The race on visibility words themselves is left to ``ecc_scrub_race``.

The walk must not pass the next target while one race goes on. So the
scrubber is stopped from the ``COMMIT`` after the host write until the test
waits for the next target, and ``SCRUB_CTRL.INTERVAL`` is set from the
distance between targets. Two offers are at least ``INTERVAL`` cycles apart,
so the walk moves at most one word in that many cycles. The test takes the
smallest ``INTERVAL`` for which the delay and the write (200 cycles, three
times the most we saw) move the walk less than the targets' distance less
eight words, with the delay up to 240 cycles or eight times ``INTERVAL``,
whichever is more. That gives ``INTERVAL`` 8 on the default build (64
buckets apart), 13 on the layout's reduced build (42 apart) and 41 on the
coverage build (21 apart), with delays up to 240, 240 and 328 cycles.

``scrub_action_race_short`` puts the first marker at action 7, so the walk
reaches it after 8 gaps instead of 64, and runs six steps, two of them with
a read gap, with the offsets three cycles apart instead of one. Both orders
must still occur among the four steps without a read gap. The one-cycle
sweep, which finds the exact offset where the order changes, and the steps
beyond six are left to ``scrub_action_race``.

Each form ran once through ``make test TESTS=<test> JOBS=1`` on the default
build, and every one passed:

===========================  =======  ============================  =======
Long form                    Time     Short form                    Time
===========================  =======  ============================  =======
``ecc_scrub_part``           1,311 s  ``ecc_scrub_part_early``      357 s
``ecc_scrub_words``          755 s    ``ecc_scrub_words_early``     124 s
``ecc_scrub_rate``           657 s    ``ecc_scrub_rate_short``      314 s
``ecc_scrub_race``           922 s    ``ecc_scrub_race_early``      77 s
``scrub_action_race``        235 s    ``scrub_action_race_short``   152 s
===========================  =======  ============================  =======

The times are wall times on a machine loaded by other jobs (load average 14
to 29 on eight cores), and each includes the compile of the testbench and
the memory clear after reset. ``four_rule``, which does little else, took
119 s in the same session, and a second run of ``ecc_scrub_rate_short``
took 296 s. The simulated work gives a steadier comparison: the short forms
delivered 31,656, 1, 32,000, 9,818 and 11,467 results where the long forms
delivered 1,157,215, 1, 260,000, 292,394 and 53,707, and
``ecc_scrub_words_early`` scrubbed for 29,677 cycles where
``ecc_scrub_words`` took two passes of 250,111 and 252,162 cycles.

The short forms were also run once on the coverage build (``make test`` with
the Makefile's ``COVERAGE_BUILD`` on the command line), since ``make
coverage`` runs every top-level test. ``ecc_scrub_words_early`` and
``ecc_scrub_part_early`` passed there. ``ecc_scrub_race_early`` failed there
at first, because with 64 buckets its targets are 21 buckets apart, and the
walk, which no key slows while generation 1 is live, had passed buckets 21
and 42 (it was seen at 26 and 63) by the time the test began to wait for
them. With the stopped walk and ``INTERVAL`` above it passed on the coverage
build, on the layout's reduced build (the Makefile's ``PNR_BUILD``) and on
the default build, each time with all four writes placed while the walk was
within six words of the target (``MEASURE scrub_race_early_near 4``). The
other short forms were not run on builds other than the default.

Commit with both generations held
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``commit_both_live`` loads a flat forest in generation 1 and commits it,
loads another in generation 0, then holds the consumer. It reads the result
FIFO depth from ``BUILD2`` and sends 5/16 of it in keys (40 of 128), commits
and sends 15/64 of it more (30), so that both generations are held in the
pipeline and the result FIFO together with no more keys than the FIFO takes.
``LIVE1`` must then read the first number and ``LIVE0`` the second.
A second ``COMMIT``, back to generation 1, then takes effect while both
generations are held and a result waits at the stalled port, which is the
corner case of the requirements, and the ``LIVE`` counts must not change.
Eight ``ACT_WR`` to actions that only generation 0 reaches are then rung.
None of them may complete during the 3,000 cycles of the hold, and the
``LIVE`` counts must not move. After the consumer is released, every result
is checked against the model, the writes complete, both ``LIVE`` counts read
zero and the actions read back as written.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 39 33 26

   * - Corner case
     - Top-level tests
     - Unit tests
   * - COMMIT while backpressure holds both
       generations in the pipeline
     - ``finding2_commit_backpressure``,
       ``commit_both_live``
     - ``gen_interlock``,
       ``gen_commit_pair``
   * - Repeated hits on one counter in one
       copy at forwarding distance, with a
       read-and-clear between them
     - ``ctr_repeat_hits``
     - ``ctr_forward`` (hit, clear
       and hit placed 1 to 3
       slots apart in one copy)
   * - Full-wildcard rule pushed to the last
       tree while a depth-one leaf passes
       every no-op stage
     - ``builder_update_seed43``
       (``wildcard_push``)
     - ``builder_incremental``
   * - Scrub write-back racing a host write to
       the same word
     - ``scrub_host_race`` in both
       forms, ``ecc_scrub_race``
     - ``tree_scrub``,
       ``bkt_scrub``
   * - Uncorrectable bucket word in mid-burst
     - ``ecc_burst``
     - ``bkt_ecc``

The ``wildcard_push`` case is built only when the walker finds the wildcard
in a leaf that hangs from the root of the last tree. Every key of the case
is checked against the model, but no check counts the keys that took that
leaf.

Builds with fewer fields or stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The typed-in cases in ``dv/tests/cases`` use the ipv4 fields and up to
eight bucket stages. On the ``min`` layout or with fewer than eight stages
the top-level tests take them from ``dv/tests/cases/small`` instead. There,
``four_rule.desc`` is Table 1 of the endpoint-cutting paper as a one-level
tree whose root cuts DA three times, and ``four_rule_tree.desc`` is a
two-level tree with a no-op level, both with at most two slots per leaf and
the paper's three packets. ``twelve_rule`` is a new set of twelve rules on
DA and DP in a four-level tree whose leaves need two slots, with thirteen
keys worked out by hand. The rules of every case keep all their fields, so
the same files also run on ipv4 and ipv6 builds with two stages.
``counters`` is the same case in both folders.

Ring control, reads under the interlock and reset state
--------------------------------------------------------

A pass over the interface specification, rule by rule against the tests
above, found a few rules that a user sees at the ports and registers and
that no test checked at the top level. The tests in
``dv/tb/cla_tests_gaps.sv`` check those whose fault would lose or repeat a
host command, hang the ring or leave stale state behind. Each one compares
every result and completion with the reference model like the other
top-level tests, and takes its sizes from the build parameters.

=========================  ==================================================
Test                       What it checks
=========================  ==================================================
``ring_enable_pause``      Six rounds of 20 descriptors (action writes, two
                           ``COMMIT``\ s and a read-and-clear of the miss
                           counter) under keys and a stalling consumer. A
                           random 0 to ``40r + 20`` cycles after the doorbell
                           of round ``r``, ``CTRL.RING_EN`` is cleared. Once
                           ``STATUS.BUSY`` is clear, the completions seen must
                           equal the descriptors between the round's first
                           one and ``CMD_CONS``, and for 200 cycles no
                           descriptor is read and ``CMD_CONS`` stays. Every
                           action write past ``CMD_CONS`` is then rewritten
                           in host memory with a new record and the ring
                           enabled again. All 20 completions must come once
                           and in order, ``GEN`` must show each ``COMMIT``
                           once, and a readback of every action must show
                           the version that was in host memory when it
                           executed. It fails unless two rounds stopped
                           with part of the round executed.
``read_under_interlock``   A quarter of the result FIFO in keys of
                           generation 1 held at the result port, then a
                           ``COMMIT``, so that ``LIVE[N]`` is above zero.
                           ``TBL_RD`` of an action, a leaf, both roots, a
                           visibility word and a slot, a counter copy and a
                           ``CTR_RD`` must complete within 4,000 cycles
                           while the keys stay held, with the data last
                           written. An ``ACT_WR`` and a ``TBL_RD`` of the same
                           word behind it must not complete for 1,000
                           cycles, and after the release the read must return
                           the new record.
``shared_write_flags``     Two flat forests, one per generation, whose
                           ``ACT_WR`` descriptors carry every combination of
                           ``write_a`` and ``write_b``, whose ``LEAF_WR``
                           carry no ``write_a``, whose ``ROOT_WR`` carry no
                           ``write_b``, and whose shared writes are tagged
                           with ``C``. Every one must complete with ``OK``,
                           read back as written and steer the lookups.
``reset_while_halted``     A reset while the ring is halted on a failed
                           completion write of a ``COMMIT`` (so ``SAVED_CPL``
                           holds it), with ``GEN`` at 1, keys held in the
                           FIFO, log entries, counts, ``ECC_INJECT`` armed,
                           ``o_irq`` high and every writable register away
                           from its reset value. Before the memory clear ends,
                           every register of the map must read its reset
                           value and ``o_irq`` must be low. After the clear
                           ``INT_STATUS`` must hold ``CLEAR_DONE`` alone, and
                           a new ring must run Table 1 of the endpoint-cutting
                           paper with no completion from before the reset.
                           The reset lasts 2 to 8 cycles.
``reset_one_cycle``        The same with a reset of one cycle.
``ring_size_below_two``    ``CMD_SIZE`` of 0 and 1, and ``CPL_SIZE`` of 0 and
                           1, each with a descriptor rung and the ring
                           enabled for 600 cycles. No descriptor may be read,
                           ``CMD_CONS`` and ``CPL_PROD`` must stay at 0, the
                           ring must not halt and the completion ring must
                           stay unwritten. The same descriptor then runs on a
                           ring of 64 entries.
``vis_write_stage_field``  A ``RULE_WR`` with ``write_b`` alone to generation
                           ``N`` of three buckets, spread over the build's
                           trees, whose stage field is ``BUCKET_STAGES``, 31
                           and a legal stage, after slot words were written
                           in every stage of those buckets. Each must complete with ``OK`` and read
                           back as written, while the slot words and the
                           visibility word of ``C`` stay as they were, and a
                           ``RULE_WR`` with both flags at stage
                           ``BUCKET_STAGES`` must then halt the ring with
                           ``RANGE`` and change nothing.
=========================  ==================================================

Two of these read the specification where it is brief. The section
"Errors and halts" says what clearing ``RING_EN`` discards but not where
``CMD_CONS`` then stands, so ``ring_enable_pause`` takes it, as for a halt,
as the first descriptor not executed. The register section sets ``BUSY``
while work is held or the ring runs with ``CMD_CONS`` not equal to
``CMD_PROD``, and a disabled ring does not run, so the test expects ``BUSY``
clear once the work handed to the tables has finished.

To see that the checks can fail, each test was run once on the ``min``
corner build with its own stimulus changed: the model not told of the
action writes without ``write_a``, the rewrites left out of host memory,
the consumer not held, no reset, and a command ring of two entries. All five
failed on the check written for the case.

The tests passed on three builds, each in one run of ``make test
TESTS="<the five tests>" JOBS=1`` with the build's parameters on the command
line, and ``reset_one_cycle`` in a run of its own with
``reset_while_halted`` (``make test TESTS="reset_one_cycle
reset_while_halted" JOBS=1``). The cycles are those of the whole run, of which the memory clear
after reset (two in ``reset_while_halted``) is the larger part: 8,192
cycles on the first two builds and 24,576 on the ``min`` corner build, whose
one tree of two stages has 24,576 buckets. The times are wall times on a
machine with a load average of 12 to 20 on eight cores, and the first test
of each run includes the compile of the testbench.

===========================  ======================  ======================  ======================
Test                         Default build           ``NUM_TREES=1``         ``PROFILE=min``
                                                     ``NODE_STAGES=20``      ``NUM_TREES=1``
                                                     ``BUCKET_STAGES=16``    ``NODE_STAGES=4``
                                                                             ``BUCKET_STAGES=2``
                                                                             ``OVF_ENTRIES=8``
===========================  ======================  ======================  ======================
``ring_enable_pause``        17,419 cycles, 135 s    17,266 cycles, 62 s     33,477 cycles, 31 s
``read_under_interlock``     11,651 cycles, 91 s     11,401 cycles, 34 s     27,310 cycles, 19 s
``shared_write_flags``       11,327 cycles, 91 s     11,005 cycles, 34 s     26,898 cycles, 19 s
``reset_while_halted``       19,933 cycles, 78 s     20,093 cycles, 45 s     52,807 cycles, 36 s
``ring_size_below_two``      11,367 cycles, 66 s     11,431 cycles, 42 s     27,655 cycles, 20 s
``reset_one_cycle``          passes (below)          not run                 passes (below)
===========================  ======================  ======================  ======================

``reset_one_cycle`` failed at first on the default and the ``min`` corner
build. Every check of the testbench passed, and concurrent assertions of the
RTL failed at the edge after the reset: ``a_res_hold`` of ``cla_top``,
``a_res_stable`` of ``cla_res``, the ``clear_done`` assertions of
``cla_tree``, ``cla_bkt`` and ``cla_ovf``, ``a_wide_step`` of
``cla_csr_events`` and ``a_entry_hold`` of ``cla_csr_log``. The testbench
lowers ``i_rst_n`` right after a rising edge and raises it right after the
next one, like every other input, so the block samples it low at exactly one
edge, and the interface specification sets no least length for a reset.
These assertions are next-cycle checks (``|=>``) with ``disable iff
(!i_rst_n)``. An attempt started at the edge that samples the reset low was
not disabled, because the reset was high again when it was evaluated, so
it checked the step from the last value before the reset to the reset
value. Every next-cycle check of the RTL now also needs ``i_rst_n`` sampled
high at its start. The logic did not change. With that, ``make test
TESTS="reset_one_cycle reset_while_halted ecc_scrub_reset four_rule"``
passes on the default and the ``min`` corner build, and the test left the
known failures. It was found by seed 201 of ``reset_while_halted`` on the
``min`` corner build, which then drew resets of 1 to 8 cycles.

``ring_enable_pause`` stopped mid-round in 5, 5 and 4 of its six rounds
(``MEASURE ring_pause_partial``). Seeds 201 and 202 of each test, from a
list of their own (``make test TEST_LIST=<list>``), passed on the default
build, with seed 201 alone for ``reset_while_halted``. On the ``min`` corner
build the same seeds passed but seed 201 of ``reset_while_halted``, which
drew the reset of one cycle described above, before the assertion change.
On the default build none of the tests stays under 30 s of wall time on a machine this loaded. Run alone at a load
average of 15 to 17, compile included, ``ring_size_below_two`` took 92 s and
``four_rule`` 123 s.

``reset_while_halted`` polls ``STATUS`` every 16 cycles after the reset and
prints ``MEASURE memory_clear_cycles``, the first poll that saw
``CLEAR_DONE``. It printed 8,202 on the default build and 24,579 on the
``min`` corner build (``make test TESTS=reset_while_halted`` with each
build's parameters). Section "Reset and memory clear" of the interface
specification gave 8,192 cycles plus a few. The clear runs one word per
cycle through the deepest memory, which on that build is a bucket stage of
24,576 words, so the specification now gives the clear as one cycle per
word of the deepest memory plus a few. No check is made of the figure,
because the text gives no bound for "a few".

Halts, the completion ring and register timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four rules of the interface specification were left without a test after
the pass above: the first cause of a halt, the ring address of a kept
completion, ``DEFAULT_ACTION`` and ``FAIL_ACTION`` written with keys in
flight, and unaligned CSR accesses. The tests in
``dv/tb/cla_tests_rules.sv`` cover them. Each runs under random keys on the
twelve-rule table or a flat forest, so the scoreboard and the final counter
sums check every result as in the other top-level tests, and each takes its
sizes from the build.

============================  ===============================================
Test                          What it checks
============================  ===============================================
``halt_first_cause``          Two halts, each with a second AXI error inside
                              it ("Errors and halts", "Error log"). First,
                              the fetches of descriptors ``k`` and ``k+1``
                              answer SLVERR and DECERR at a read latency of
                              40 cycles. Second, at a write latency of 100
                              cycles, the completion writes of a ``COMMIT``
                              at ``k`` and a ``NOP`` at ``k+1`` answer SLVERR
                              and DECERR, and the readback write of a
                              ``TBL_RD`` at ``k+2`` answers SLVERR.
                              ``HALT_CODE`` must keep the first cause
                              (``FETCH_AXI``, then ``CPL_AXI``) and the log
                              must hold one entry, with the first error's
                              code and descriptor index and every other field
                              zero. ``HALT_CODE`` must read zero after
                              ``RESUME``. The test also checks that every
                              failing burst was requested before the halt,
                              that ``SAVED_CPL`` holds the ``COMMIT``'s
                              completion, and that after ``RESUME`` the
                              ``COMMIT`` has run once and the readback block
                              holds the action.
``halt_refused_fetch_error``  A refused ``ACT_WR`` (an action index past the
                              table) at ``k``. Every descriptor read after
                              that of ``k`` answers 300 cycles late, and the
                              reads of ``k+1`` and ``k+2`` answer SLVERR and
                              DECERR, so both errors arrive while the ring is
                              halted on ``k``. ``HALT_CODE`` must stay
                              ``DESC_RANGE``, and the log must hold the
                              ``DESC_RANGE`` entry of ``k`` and then one
                              ``FETCH_AXI`` entry for ``k+1``, none for
                              ``k+2`` ("Errors and halts": a later error
                              during the halt is still logged; "Error log":
                              only the first AXI error of a halt is logged).
                              After ``RESUME`` at ``k+1`` both writes run
                              once.
``halt_busy_clear``           A halt on a refused descriptor, on a fetch
                              error and on a completion write error. Once no
                              host write is open, and 400 cycles later,
                              ``STATUS`` must show ``HALTED``, the cause and
                              ``BUSY`` clear ("Registers"). The completion
                              error runs at a write latency of 200 cycles,
                              so the ``NOP`` behind the ``COMMIT`` executes
                              before the error response and ``CMD_CONS``
                              reaches ``CMD_PROD``. Right after ``RESUME``
                              ``BUSY`` must be set, while the two kept
                              completions are written again.
``cpl_base_during_halt``      The test reads the completion ring itself. An
                              ``ACT_WR`` at ``k``, a ``COMMIT``, a ``NOP`` and
                              another ``ACT_WR``, with the completion write of
                              ``k`` answered SLVERR at a write latency of 150
                              cycles. While the ring is halted, ``CPL_BASE``
                              moves to another region (both halves change)
                              and two more descriptors are rung. After
                              ``RESUME`` the completion of every descriptor
                              executed before the halt (below ``CMD_CONS``)
                              must be at the old base and the others at the
                              new base, each at its ``CPL_PROD`` slot, and
                              the same slot at the other base must stay
                              unwritten ("Errors and halts"). The ring then
                              runs a readback and a ``COMMIT`` at the new
                              base. The test fails unless at least one
                              completion was kept behind the failed one.
``action_csr_in_flight``      A flat forest in every tree whose best rule
                              points at an action record stored with a
                              double-bit error, and keys on every cycle:
                              misses, keys on that rule (error results) and
                              keys on any rule. ``DEFAULT_ACTION`` (to an
                              index with a record of its own),
                              ``FAIL_ACTION_LO`` and ``FAIL_ACTION_HI`` are
                              written in turn, 2 ``LATENCY`` to 2
                              ``LATENCY`` + 31 cycles apart ("Concurrent
                              requests"). Which keys may show which value is
                              given below.
``csr_unaligned``             With one ``DESC_RANGE`` entry in the log and
                              registers away from their reset values, reads
                              at byte offsets 1 to 3 of 22 registers (among
                              them ``ERR_LOG_LO`` and ``ERR_LOG_HI``, whose
                              read removes an entry, and the counts) and
                              writes at offsets 1 to 3 of 14 (among them
                              ``CTRL`` with ``RESUME``, ``INT_STATUS``, the
                              counts, the log status and ``ECC_INJECT``).
                              Each must answer SLVERR ("CSR port"). The
                              registers must then read as before, the log
                              must still hold its entry, and the next
                              ``ACT_WR`` must be stored without an error.
============================  ===============================================

"Concurrent requests" gives a ``DEFAULT_ACTION`` or ``FAIL_ACTION`` write
as taking effect within two cycles, with its order against keys in flight
free, and the specification does not say at which stage a key reads the
register. The test takes the rule of the key profiles for the late limit:
a key accepted from the second edge after the write response (the first
edge that sees ``o_csr_bvalid`` high) must show the new value. For the
early limit it takes "Event counts", by which the result of a key accepted
at edge ``c`` is formed at edge ``c + LATENCY - 1``. A result formed at or
before the edge that takes the write cannot show the new value. Keys
between the two limits may show either. For example, with ``LATENCY = 64``
and a write taken at edge 1,000 and answered at edge 1,002, keys accepted
up to edge 937 must show the old value, keys from edge 1,004 on the new
one, and keys from 938 to 1,003 either. The scoreboard holds the old values
for this (page "Top-level testbench"), and a result's counter follows the
same value as its action record. Each write must have at least one result
that the two values tell apart before the window and one after it, and the
key port must accept a key on every edge from ``LATENCY - 1`` edges before
the write to two edges after the response. On the default build the three
windows held 1, 2 and 4 misses or error results with the old value and 17,
18 and 24 with the new one.

``halt_refused_fetch_error`` and ``halt_busy_clear`` pass on the default
build (``make test``). The engine logs the first AXI error of a halt from
whichever source reports it, a fetch burst discarded by the halt included,
and while the completion unit holds its error state only its outstanding
writes count toward ``BUSY``. To see that these checks can fail, two copies
of the RTL were run once each on the default build. With the once-per-halt
flag left off the discarded fetches, ``halt_refused_fetch_error`` failed and
the engine's assertion ``a_one_axi_log`` fired on the second AXI entry. With
the completion unit left out of ``BUSY`` outside its error state,
``halt_busy_clear`` failed on ``BUSY`` after ``RESUME`` (``STATUS`` 0x001).
On the build of one tree, 20 levels and 16 stages the four halt tests
(``halt_first_cause``, ``halt_refused_fetch_error``, ``halt_busy_clear`` and
``cpl_base_during_halt``) pass as well (``make test`` with the build's
parameters).

To see that the checks can fail, the expected values were changed in a copy
of the testbench, one run each on the default build: ``halt_first_cause``
expecting two log entries for the two fetch errors and ``RDBK_AXI`` as the
halt code, ``cpl_base_during_halt`` with the two bases swapped,
``csr_unaligned`` expecting OKAY and a changed ``DEFAULT_ACTION``, and
``action_csr_in_flight`` with the model left at the old values, with the
old values refused from the write's edge on, and with the new values
refused until two edges after the response. Each failed on the check
written for the case. The last two show that keys inside the window do
show each value. ``ovf_directed`` on the ``min`` corner build of two stages
failed when it expected rule 30 where the bank's rule 29 wins.

The new tests passed on the default build and on the build of one tree, 20
levels and 16 stages (``make test TESTS="<the six tests> ovf_directed"
JOBS=2`` with the build's parameters). ``ovf_directed`` passed on the ``min``
corner build of one tree, 4 levels, 2 stages and 8 overflow entries
(``make test PROFILE=min NUM_TREES=1 NODE_STAGES=4 BUCKET_STAGES=2
OVF_ENTRIES=8 TESTS=ovf_directed``), where it had been a known failure.

Each of the six tests took 22 to 37 s of processor time on the default
build, one at a time with the compile cache of the run warm, at a load
average near 20 (``dv/tests/durations.txt``).

None of them has run in Verilator. Its first pass over the testbench refused
a conditional expression between two queues in ``action_csr_in_flight``,
which was rewritten. The second pass generated the C++ of the default
build, but its compile ran into the 1,800 s build limit of ``make test
SIM=verilator`` at a load average of 22 to 27, with 44 of 445 objects
built, and a further attempt was stopped at the same rate.
