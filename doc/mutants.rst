Mutants
=======

A mutant is one deliberate one-line bug in a copy of the RTL. If the test
named for it still passes, the tests have a gap there. We keep every mutant
in one committed table, ``dv/mutants/mutants.txt``, and ``make mutants``
applies each row of the active units to its own copy of ``rtl/`` under
``build/mutants/<build>/<id>/`` and runs the row's test against it. The
product RTL never contains a switch for a mutant.

Drawing rows
------------

``dv/mutants/draw.py`` picks the lines. For each unit it lists the logic
lines of the unit's files, leaving out comments, declarations, functions,
generate conditions, reset conditions, lines that hold only constants, and
the assertion sections. A line is a control line when it holds a condition,
a comparison, a logic operator, a select, a one-bit flag register or a
valid, ready, state, count or similar signal, and a data line otherwise.
``shuf`` shuffles each unit's control and data lines with a random source
made from the draw's seed, and the script takes lines alternately from the
two lists, so half of the rows of a draw are control lines. For each line
it picks, again through ``shuf``, one operator that changes it:

=====================  ========  =============================================
Operator               Class     Change (first match on the line)
=====================  ========  =============================================
``invert_condition``   control   ``if (c)`` becomes ``if (!(c))``
``eq_to_ne``           control   ``==`` becomes ``!=``
``ne_to_eq``           control   ``!=`` becomes ``==``
``lt_to_le``           control   ``<`` becomes ``<=`` in a comparison
``ge_to_gt``           control   ``>=`` becomes ``>``
``and_to_or``          control   ``&&`` becomes ``||``
``drop_or_term``       control   ``a || b`` becomes ``a``
``swap_reset_value``   control   ``<= 1'b0;`` becomes ``<= 1'b1;`` and back
``off_by_one``         data      a decimal constant ``n`` becomes ``n + 1``
``swap_mux``           data      ``c ? a : b`` becomes ``c ? b : a``
``plus_to_minus``      data      ``+`` becomes ``-``
``drop_invert``        data      ``~x`` becomes ``x``
``xor_to_or``          data      ``^`` becomes ``|``
=====================  ========  =============================================

A line of one class takes an operator of its class when one applies, and
any operator that applies otherwise. The test of a row is a fixed test of
the unit's own testbench (for example ``key_random`` for ``cla_key`` and
``common_fifo`` for ``cla_fifo``), because those run in seconds.

A draw appends its rows and a comment with its command, for example::

  python3 dv/mutants/draw.py --table dv/mutants/mutants.txt --seed 1 \
    --units key:1,gen:3,tree:3

Later draws use a new seed and only add rows. Lines that already have a row
are not drawn again.

The table
---------

The table is tab-separated. ``unit`` lines mark each unit ``active`` or
``inactive``, and a unit becomes active once its own tests pass. Each row
holds:

==========  ==================================================================
Column      Contents
==========  ==================================================================
id          ``m`` and a number, never reused
unit        The unit the line belongs to
where       File and line number when drawn
class       ``control`` or ``data``
operator    One of the operators above
test        The test of ``dv/tests/tests.txt`` that must catch the mutant, or
            the equivalence proof that stands in for it (see below)
waiver      Empty, ``equivalent``, or the reason a survivor is accepted
old, new    The whole line before and after the change, without indentation
==========  ==================================================================

A row is written before any run. Its text, line and operator are never
edited, and it leaves the table only when its mutant does not build or its
line is gone. The test column may change when a new test is written to
catch a survivor, or when the row is proved equivalent. A line that moved
is still found by its text, as long as that text is unique in the file, so
designers may move a line that a row names but must not change its text.

Equivalent mutants
------------------

Some changes cannot alter the design's behaviour, and no test can catch
them. Such a row carries the waiver ``equivalent`` and names its proof in
the test column as ``equiv``, optionally followed by one or more parameter
sets of the changed module, separated by semicolons::

  equiv:OVF_ENTRIES=4;OVF_ENTRIES=16

The rows of the table name one set, ``OVF_ENTRIES=4``.

For every parameter set, the runner synthesizes the module of the changed
file from the mutant copy, writes a reference of the same module from the
unchanged RTL, and has the equivalence checker prove the two equal as
sequential designs (registers matched freely, since synthesis merges and
drops them). Only a completed proof at every listed set makes the row
``EQUIVALENT``. A difference, a proof that runs out of time and any error on
the way leave it a survivor. The commands are in ``tools/equiv.py``, and
``tools/README.rst`` names the tools. An ``equivalent`` row does not count
against the two waivers.

The proofs run at the sizes given in the row, because the module at its
default size takes too long. m026 was tried at ``OVF_ENTRIES = 256``, where
the checker gave no answer within its 900-second budget (the machine was
heavily loaded). Both changed lines sit inside a loop over the entries and
change the same bits in every entry, so the number of entries does not
change the argument. The rows prove at 4 entries, which takes under a
minute, because ``make mutants`` runs in CI. A run of the same proofs at 16
entries (5 to 12 minutes each) also ended equivalent; the table's rows
listed both sizes then and were cut to 4 entries for CI. Nothing larger
than 16 entries is claimed.

Running
-------

``make mutants`` first runs every test that the selected rows name on the
unchanged RTL, since a kill means nothing if the test fails anyway. It then
builds and runs the mutants in the simulator, ``JOBS`` at a time, while the
equivalence proofs run one after another beside them.
It prints one line per row:

==================  ==========================================================
Verdict             Meaning
==================  ==========================================================
``KILLED by <t>``   Test ``t`` failed on the mutant, through a check, an
                    assertion or the testbench's cycle watchdog
``SURVIVED``        Test ``t`` passed on the mutant, or the proof of an
                    ``equivalent`` row did not complete
``EQUIVALENT``      The proof named in the test column holds at every
                    parameter set
``WAIVED``          The mutant survived and its waiver gives the reason
``NO-BUILD``        The copy did not build; the row must leave the table
``TIMEOUT``         The run hit the wall-clock limit (``MUTANT_TIMEOUT``,
                    300 s)
``GONE``            The line is no longer in the file; the row must leave
``UNCHECKED``       The test fails on the unchanged RTL
``ERROR``           The row cannot be run as written (for example a test
                    that is not in the test list)
==================  ==========================================================

Only a failing test kills. A copy that does not build and a run stopped by
the wall clock are not kills, because neither shows that the test noticed
the bug. The testbench's own cycle watchdog ends the run with ``$fatal``,
so a mutant that hangs the design within the watchdog's limit is killed.

The run ends with a verdict line and a count line::

  PASS mutants (28 killed, 2 equivalent of 30 rows run)
  mutants: 30 passed, 0 failed

A row passes when it is killed, equivalent or waived. The failed count also
takes in every check of the run as a whole that failed: a line of the table
or test list that cannot be read, a test that fails on the unchanged RTL,
more than two waived rows in the table, or a run with no rows. ``make
mutants`` exits nonzero unless every count is a pass. The verdicts are also
written to ``build/mutants/<build>/results.txt``, and each row's log is in
``logs/`` beside it.

Part of the table can be run by id or by unit, with ids and unit names
separated by commas::

  make mutants MUTANT_IDS=m026,m028
  make mutants MUTANT_UNITS=ovf,ctr

A part run checks only the rows it selects and says so on its verdict line,
and an id or unit that the table does not hold fails the run. Rows of an
inactive unit are listed as ``INACTIVE`` when they are asked for.

Current table
-------------

The table holds 30 rows from two draws. The first (seed 1) covers the units
built before the counters, the overflow bank and the scrubber, with 22 rows.
The second (seed 2) adds three rows for ``cla_ctr``, three for ``cla_ovf``
and two for the scrubber. Every unit is active. 16 rows are on control
lines and 14 on data lines, because a draw alternates within each unit and
some units drew an odd number of rows.

The last whole run, on the default build with ``JOBS=4``, gave:

=======  ============  =======================  ==========================================
Row      Unit          Test                     Verdict
=======  ============  =======================  ==========================================
m001     key           ``key_random``           Killed
m002     gen           ``gen_scrub_mix``        Killed
m003     gen           ``gen_scrub_mix``        Killed
m004     gen           ``gen_scrub_mix``        Killed
m005     tree          ``tree_random``          Killed
m006     tree          ``tree_random``          Killed
m007     tree          ``tree_random``          Killed
m008     bkt           ``bkt_random``           Killed
m009     bkt           ``bkt_random``           Killed
m010     bkt           ``bkt_ecc``              Killed
m011     rule_match    ``bkt_random``           Killed
m012     res           ``res_random``           Killed
m013     res           ``res_random``           Killed
m014     res           ``res_random``           Killed
m015     upd           ``upd_opcodes``          Killed
m016     upd           ``upd_opcodes``          Killed
m017     upd           ``upd_errors``           Killed
m018     upd           ``upd_opcodes``          Killed
m019     csr           ``regs_header``          Killed
m020     csr           ``regs_header``          Killed
m021     common        ``common_ecc``           Killed
m022     common        ``common_ecc``           Killed
m023     ctr           ``ctr_ecc``              Killed
m024     ctr           ``ctr_random``           Killed
m025     ctr           ``ctr_ecc``              Killed
m026     ovf           equivalence proof        Equivalent at 4 entries (and 16, once)
m027     ovf           ``ovf_random``           Killed
m028     ovf           equivalence proof        Equivalent at 4 entries (and 16, once)
m029     ecc           ``ecc_walk``             Killed
m030     ecc           ``ecc_walk``             Killed
=======  ============  =======================  ==========================================

That is 28 killed and 2 equivalent, with no waiver used. m009, m015, m017,
m020, m023 and m027 survived the first run and are now killed by checks
added to the tests their rows name. m027 changes the operation return of the
bank built with no entries, which the unit testbench now runs beside the
full bank in every test.

CI runs the first two rows of each unit (``make mutants
MUTANT_PER_UNIT=2``), 22 rows in all: m001 to m003, m005, m006, m008,
m009, m011 to m013, m015, m016, m019 to m024, m026, m027, m029 and m030.
In the table above 21 of them are killed and one, m026, is proved
equivalent. A run of that command with ``JOBS=1`` on this release's RTL
gave the same (``PASS mutants (1 equivalent, 21 killed of 22 rows run,
partial run)``) in 413 s of wall time on a loaded machine.

m026 widens ``{2 * VIS_WORD_W{select_r[e]}}`` to three copies, and m028
widens ``{2{i_acc_op.data_b[0]}}`` the same way. In both cases the extra
bits fall outside the target, which takes only the low bits, so the result
is the same. The checker agrees: each proof ended with the certificate of
equivalence checked. As a check that the flow can fail, it was run on
m027 as well. At 4 entries the line of m027 sits in the branch for an empty
bank, which is not built, and the proof holds. At 0 entries the checker
found the difference on ``o_acc_ready``.

The last whole run took 570 seconds on an eight-core machine shared with
other jobs at a load average of 20 to 40. The simulator batch, with the
``make cases`` step before it, took about 7 minutes, and the four proofs
ran two at a time beside it and after it, the two at 16 entries being the
longest. An earlier run, with the proofs one after another and a load
average of about 45, took 2,194 seconds, of which the proof of m026 at 16
entries alone took about 12 minutes.
