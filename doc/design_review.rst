Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the architecture, and a second reading of both added
cases 13 to 16. Each row gives the failing case, its
severity, the fix or the reason for none, and the test or run that covers it.
A covering test named here is a line of ``dv/tests/tests.txt`` (or of
``dv/tests/tests_full.txt`` for ``make test-full``), a proof of ``formal/``
or a make target, and a row says when it runs outside CI. A failing one is
in the README's known-issues list. Below the table, each run outside CI is
listed with its last result.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A ``NODE_WR`` of generation 1's base on a node that generation 0 still
       uses rewrites the whole word, base 0 included, because the SRAMs have
       no write mask. The same holds for visibility bits.
     - high
     - Per-generation fields sit in storage of their own: two child-base
       SRAMs per level, two visibility SRAMs per tree, root registers per
       generation.
     - ``finding1_base_write`` (top level, base words and roots of
       generation 1 written on every node that generation-0 keys use, with
       every result checked), ``builder_update_seed44`` (top level, inserts
       and deletes that change visibility words of the next generation on
       buckets that the current generation reads, under traffic), the
       ``interlock`` proof of ``make formal`` (no write of generation ``g``
       storage is dispatched while a lookup of ``g`` is in flight), and
       ``top_write`` of ``make formal-top`` (outside CI), which checks the
       same at the RAM pins of ``cla_top`` to a bound of 22 cycles (see
       the page "Formal proofs").
   * - 2
     - After a ``COMMIT``, an ``ACT_WR`` to an action index that only the old
       generation still reaches lands while old keys are in flight, and an
       old key returns the new action.
     - high
     - Every table write waits for ``LIVE[not C]`` to reach zero, shared
       words included.
     - ``finding2_commit_backpressure`` and ``commit_both_live`` (top level,
       ``ACT_WR`` to actions that only the old generation reaches, with
       old-generation results held in the FIFO), ``gen_interlock`` (unit).
   * - 3
     - A scrubber that always has an operation waiting keeps the forced share
       on and stalls a full-rate key stream, and a waiting scrub blocks host
       writes.
     - high
     - Only host operations force slots. Scrubs use natural gaps, and a host
       operation displaces a scrub that has not read yet.
     - ``ecc_scrub_rate`` (top level, 200,000 keys on every cycle with the
       scrubber running, no input stall and no result bubble, in ``make
       release``) and its short form ``ecc_scrub_rate_short`` (20,000 keys,
       in CI), ``gen_rate``
       (unit, the same with a scrub always waiting),
       ``scrub_host_race`` (top level, a scrub and a host write to one word
       in both orders), ``scrub_window_sweep`` (top level, in ``make
       release``, a host write at every offset of one scrub's window for an
       action record and a visibility word, on the default and 20-level
       builds) and its short form ``scrub_window_sweep_short`` (in CI),
       ``gen_scrub_mix`` and ``gen_scrub_cancel`` (unit, a host write
       displacing a waiting scrub), and the ``scrub_`` sets of ``make formal``
       (a scrub write-back never undoes a host write, in every table unit,
       bounded, see the page "Formal proofs").
   * - 4
     - SECDED correction, an 8:1 field select and a compare in one cycle take
       about 2.8 ns at the slow corner against 1.667 ns.
     - high
     - Segmented SECDED with the syndrome right after the SRAM, chunked
       compares against every field in parallel with the field id selecting
       afterwards, precomputed child addresses, four-cycle bucket stages.
     - ``make synth`` at the slow corner (outside CI), with the tree-level
       and bucket-stage paths reported by group on the page "Synthesis
       timing", and ``make pnr`` (outside CI), which times the reduced build
       after route at both corners.
   * - 5
     - The 32K-rule ACL-style table does not fit the default memories, and
       costs about 68 bytes per rule.
     - high
     - Constant level-depth table, a separate leaf SRAM, a fixed match type
       per field for compact slots, push-up in the builder.
     - ``builder_fit`` (builder; both tables fit and bytes per rule are
       printed, see the page "Table builder"), ``full_acl`` and ``full_fw`` of
       ``make test-full`` (both tables loaded through the ring into the
       default build and checked against the reference model, outside CI),
       and ``random_lookup_seed41`` and ``builder_update``, which load
       builder tables at the top level.
   * - 6
     - The action read and the counter update start together, so an
       uncorrectable action word cannot move the hit to the fail-closed
       counter.
     - medium
     - The counter update starts after the action word is corrected.
     - ``ecc_action_burst`` (top level, an uncorrectable action record met
       by keys on every cycle, every hit field and the sums of
       ``FAIL_COUNTER`` and the other counters checked against the model),
       ``res_random`` (unit, the counter index of every error result).
   * - 7
     - A result FIFO sized to the latency alone has no room for the credit
       loop and stalls every 65 keys.
     - medium
     - FIFO depth is the next power of two at or above latency plus credit
       loop plus one, checked by an RTL assertion.
     - ``finding7_fifo`` and ``throughput_200k`` on the default build, whose
       latency of 64 would get 64 credits from the faulty rule.
       ``finding7_fifo`` in ``make release`` (outside CI) on a build of
       latency 63 (``BUCKET_STAGES=7``), the case of the review, and on one
       of latency 60 (``BUCKET_STAGES=4``), whose FIFO of 64 entries is
       exactly ``LATENCY + 4``.
   * - 8
     - A read-and-clear or ``COMMIT`` whose completion write fails runs again
       on restart.
     - high
     - The engine keeps executed completions until their write responses
       arrive, rewrites them on restart and resumes after them.
     - ``ctr_slverr_resume`` (top level, SLVERR on the completion of a
       read-and-clear, counter sums checked after the restart),
       ``host_cpl_error`` (top level, SLVERR and DECERR on the completion of
       a ``COMMIT``, ``GEN`` checked after the restart), ``upd_case_a`` and
       ``upd_ctr_kept`` (unit).
   * - 9
     - With keys in 119 of 120 cycles, a write after a ``COMMIT`` waits for
       the drain and then for a gap, up to about 195 cycles.
     - high
     - The forced share runs while a host operation waits on the interlock;
       the write-rate test programs ``UPD_SHARE`` and states it. A counter
       read goes on a side path of ``cla_gen``, so a ``COMMIT`` behind it
       starts the drain while the read waits for its slots.
     - ``host_write_rate`` (no counter reads), ``host_write_rate_seed30``
       and ``host_write_rate_seed31`` (a ``CTR_RD`` among every nine
       writes), which state the ``UPD_SHARE`` they program and print the
       longest gap; ``gen_ctr_overlap`` and ``upd_ctr_pass`` (unit).
   * - 10
     - A counter read under gaps of one parity never gets a free cycle of the
       other copy.
     - medium
     - A forced share takes two adjacent slots while a counter operation
       waits.
     - ``ctr_read_clear_traffic`` (top level, keys in 119 of 120 cycles and
       on every cycle, with a stated bound), ``gen_ctr_share`` (unit).
   * - 11
     - An out-of-range child index or level was missing from the malformed
       list, so the lookup silently missed.
     - low
     - The malformed list covers indices, levels and bucket indices.
     - ``finding11_malformed`` (top level), ``tree_malformed`` (unit).
   * - 12
     - Two ``COMMIT`` descriptors with no key between them leave the
       generation bit unchanged, and a checker that expects one change per
       ``COMMIT`` fails falsely.
     - low
     - The checker tracks commit epochs.
     - ``finding12_back_to_back_commit`` (top level).
   * - 13
     - ``NODE_WR`` at k, ``COMMIT`` at k+1. k's completion write fails after
       the ``COMMIT`` has executed. Resuming "after that descriptor" runs the
       ``COMMIT`` again and flips back to the old generation.
     - high
     - Completions of executed descriptors are kept (at most four, with
       readback data) until their write responses; on restart they are all
       rewritten and execution resumes after the last executed descriptor.
     - ``host_case_commit_twice`` (top level), ``upd_case_a`` (unit).
   * - 14
     - A fetch error or bad descriptor at k with a ``COMMIT`` at k+1 already
       prefetched. Restarting at the next descriptor commits half a change,
       and a stale prefetched copy of k+1 may run.
     - high
     - Every halt discards prefetched descriptors. ``CMD_CONS`` holds the
       failed index and the host writes it before ``RESUME``, so k can be
       retried or replaced and is fetched again.
     - ``host_case_half_commit`` and ``host_fetch_error`` (top level),
       ``upd_case_b`` (unit).
   * - 15
     - Overflow entries carry no ECC, so a flipped bit in a DENY entry lets a
       lower-priority PERMIT win with no error raised.
     - high
     - Overflow entries carry SECDED check bits, are corrected before the
       compare, fail closed when uncorrectable and are scrubbed.
     - ``ovf_ecc_inject`` (top level), ``ovf_ecc`` and ``ovf_ecc_seed2``
       (unit).
   * - 16
     - With gaps every 120 cycles, all at one parity, the scrubber never
       reaches one counter copy.
     - medium
     - When a counter scrub waits for the other parity, the key port is held
       for the cycle after a natural gap.
     - ``ecc_scrub_part`` (top level, both copies of a counter pair
       corrected by the scrubber within a bound, keys in 119 of 120 cycles,
       in ``make release``) and its short form ``ecc_scrub_part_early``
       (copy A of one pair, whose scrub needs the parity hold, in CI),
       ``gen_parity_hold`` and ``ctr_scrub_wait`` (unit), and the scrubber's
       pass at keys in 119 of 120 cycles (``ecc_pass_time``, unit).

Runs outside CI
---------------

The rows above name these runs, which ``.ci/run`` leaves out for their time.
``make release`` runs the long scrub tests and ``finding7_fifo`` on the two
builds of row 7. ``make synth``, ``make pnr``, ``make test-full`` and ``make
formal-top`` are targets of their own, run for a release beside ``make
release``. Every result below is of the current RTL, except the run of
``scrub_window_sweep`` on the 20-level build. That run was made on earlier
RTL, before the last changes to the tree level, the bucket unit, the command
engine and the resolver, and was not repeated on the current RTL. The
``make release`` results are those of ``make release JOBS=4`` in the
README's "Left out of CI" table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make synth`` (row 4)
     - Passed on the default build in 287 s on eight cores of an otherwise
       idle machine: +47.0 ps with ideal clocks and +10 ps by the layout
       estimate, 1,357,410 cells. The three cycles of a tree level have
       +113.8, +47.0 and +165.1 ps, and those of a bucket stage +257.9,
       +435.2 and +114.7 ps. Builds 1 and 2 of the largest build's paths
       pass too (+37.4 ps and +26.6 ps with ideal clocks).
   * - ``make pnr`` (row 4)
     - Passed on the reduced build in 331 s on eight cores. Setup slack is
       +96.1 ps at WC and +578.3 ps at BC, hold slack +32.9 ps and +10.9 ps,
       with 0 router DRC violations, 157,064 cells and 79 macros. All
       148,205 nets are routed, all 1,325 ports have minimum and maximum
       delays, none of the 38,504 endpoints is unconstrained, and neither
       corner has a slew or capacitance violation. The synthesized netlist
       is proved equal to the RTL and the routed netlist to the synthesized
       one, and the planted fault is found. ``four_rule`` and
       ``random_lookup`` pass on both netlists from X, with every control
       output known at 4,882 and 28,095 checked edges.
   * - ``make release``, ``ecc_scrub_rate`` (row 3)
     - Passed in 79 s: 200,000 keys on every cycle with the scrubber
       running, no input stall and no result bubble.
   * - ``make release``, ``scrub_window_sweep`` (row 3)
     - Passed in 41 s on the default build: 14 action and 11 visibility
       races, every offset from 3 to two past the scrub's return, and two
       action races with the scrub held by keys. The same test passed on
       the 20-level build, on earlier RTL (``make test NUM_TREES=1
       NODE_STAGES=20 BUCKET_STAGES=16 TESTS=scrub_window_sweep``).
   * - ``make release``, ``ecc_scrub_part`` (row 16)
     - Passed in 113 s: the two copies of counter pair 0x600 were corrected
       after 184,630 and 1,167,475 cycles, within their bounds of 217,216
       and 1,265,792.
   * - ``make test-full`` (row 5)
     - Passed: ``full_acl`` loaded 67,606 descriptors in 540,872 cycles and
       ``full_fw`` 44,554 in 356,468, and each checked 30,000 results
       against the model with no mismatch, with the counter sums after the
       load keys and after the updates. The tests ran on the cases that
       ``make full-cases`` wrote from this release's table builder.
   * - ``make formal-top`` (row 1)
     - Passed with ``JOBS=1``: ``top_order`` to 40 cycles and ``top_write``
       to 22 cycles, both bounded, and their SVA forms in five top-level
       tests of the same build.
   * - ``make test BUCKET_STAGES=7 TESTS=finding7_fifo`` (row 7)
     - Passed: latency 63, FIFO depth 128, 30,000 keys on every cycle with
       no input stall and no result bubble.
   * - ``make test BUCKET_STAGES=4 TESTS=finding7_fifo`` (row 7)
     - Passed: latency 60, FIFO depth 64, the same figures.
