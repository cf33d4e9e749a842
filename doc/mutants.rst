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
``inactive``; a unit becomes active once its own tests pass. Each row holds:

==========  ==================================================================
Column      Contents
==========  ==================================================================
id          ``m`` and a number, never reused
unit        The unit the line belongs to
where       File and line number when drawn
class       ``control`` or ``data``
operator    One of the operators above
test        The test of ``dv/tests/tests.txt`` that must catch the mutant
waiver      Empty, ``equivalent``, or the reason a survivor is accepted
old, new    The whole line before and after the change, without indentation
==========  ==================================================================

A row is written before any run and is never edited. It leaves the table
only when its mutant does not build or its line is gone. A line that moved
is still found, by its text, if that text is unique in the file.

Running
-------

``make mutants`` first runs every test that the active rows name on the
unchanged RTL, since a kill means nothing if the test fails anyway. It then
builds and runs all the mutants in one batch of the simulator, ``JOBS`` at a
time, and prints one line per row:

=================  ===========================================================
Verdict            Meaning
=================  ===========================================================
``KILLED by <t>``  Test ``t`` failed on the mutant, its cycle watchdog included
``SURVIVED <t>``   Test ``t`` passed on the mutant
``EQUIVALENT``     The mutant survived, its waiver is ``equivalent``, and eqy
                   proves the changed module equal to the original
``WAIVED``         The mutant survived and its waiver gives the reason
``NO-BUILD``       The copy did not build; the row must leave the table
``TIMEOUT``        The run hit the wall-clock limit (``MUTANT_TIMEOUT``, 300 s)
``GONE``           The line is no longer in the file; the row must leave
``UNCHECKED``      The test fails on the unchanged RTL
=================  ===========================================================

The last line is ``PASS mutants`` only when every row is killed, equivalent
or waived, at most two rows are waived, and the run had at least one active
row. Anything else, a wall-clock time-out included, makes it ``FAIL``. A
survivor needs a new test that kills it or an ``equivalent`` waiver that eqy
can prove.

Current table
-------------

The first draw (seed 1) covers the units built before the counters, the
overflow bank and the scrubber, with 22 rows, 11 on control lines and 11 on
data lines:

==============  ====  =======  ====  ======================================
Unit            Rows  Control  Data  Tests
==============  ====  =======  ====  ======================================
``key``         1     1        0     ``key_random``
``gen``         3     1        2     ``gen_scrub_mix``
``tree``        3     2        1     ``tree_random``
``bkt``         3     1        2     ``bkt_random``, ``bkt_ecc``
``rule_match``  1     1        0     ``bkt_random``
``res``         3     1        2     ``res_random``
``upd``         4     2        2     ``upd_opcodes``, ``upd_errors``
``csr``         2     1        1     ``regs_header``
``common``      2     1        1     ``common_ecc``
==============  ====  =======  ====  ======================================

The operators drawn are ``and_to_or`` (2), ``drop_invert`` (3),
``drop_or_term`` (2), ``eq_to_ne`` (3), ``ge_to_gt`` (1),
``invert_condition`` (1), ``plus_to_minus`` (5), ``swap_reset_value`` (2)
and ``xor_to_or`` (3). The counters, the overflow bank and the scrubber stay
inactive until their own tests pass; their draw is to add three rows for the
counters, three for the overflow bank and two for the scrubber, for 30 rows
in all. No mutant had been run when the table was written.
