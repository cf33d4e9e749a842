Descriptor text form and case files
===================================

The testbench and the table builder exchange tables as text. A descriptor
file lists the descriptors that the host model places on the command ring,
one per line in ring order, and a rule file and a key file give the reference
model its rule set and the parser model its keys. The builder writes all of
them (``dv/builder/make_cases.py``), and hand-written cases in
``dv/tests/cases`` use the same form.

Common syntax
-------------

``#`` starts a comment that runs to the end of the line. Blank lines are
ignored. A line is a keyword followed by tokens ``name=value`` separated by
spaces, in any order. Numbers are decimal or ``0x`` hexadecimal, and an IPv4
address may also be written ``a.b.c.d``.

Field names are those of the key layout:

=======  ====================================
Layout   Fields
=======  ====================================
min      ``DA DP``
ipv4     ``SA DA proto SP DP flags``
ipv6     ``SA DA proto SP DP``
=======  ====================================

Field values follow the field's match type. A field left out of a line is
``*``.

===========  ==========================================  ==================
Match type   Forms                                       ``*`` means
===========  ==========================================  ==================
prefix       ``a.b.c.d/len`` (32-bit fields),            length 0
             ``0x<hex>/len`` (any width), or a plain
             value (full length)
range        ``lo-hi`` or one value                      0 to the maximum
value-mask   ``value/mask`` or one value (full mask)     mask 0
===========  ==========================================  ==================

Descriptor lines
----------------

=============  ==============================================================
Line           Meaning
=============  ==============================================================
``NODE_WR``    ``tree= level= index=``, then the node content ``cut=`` and
               ``child=``, the child bases ``nbase=`` and ``lbase=``, or both.
``LEAF_WR``    ``tree= index= bucket= mask=``
``RULE_WR``    ``tree= stage= bucket=``, then rule content and/or ``vis=``.
``ROOT_WR``    ``tree= root= gen=``
``ACT_WR``     ``index= rec=`` and optionally ``name=``
``COMMIT``     Switch generations.
``CTR_RD``     ``ctr= clear=``
``TBL_RD``     ``table= tree= stage= index= gen= addr=``
``OVF_WR``     ``index=``, then rule content and/or ``vis= gen=`` as for
               ``RULE_WR``.
``NOP``        Nothing.
``RAW``        A header from explicit field values, for error tests.
=============  ==============================================================

``NODE_WR``
    ``cut=`` lists one to three cuts as ``field:endpoint``, and the cut bit
    is "key field greater than endpoint". ``child=`` lists the ``2**cuts``
    child types in child-number order: ``I`` internal, ``L`` leaf, ``E``
    empty, ``X`` reserved. When ``cut=`` and ``child=`` are present the
    descriptor sets ``write_a``. ``nbase=level:index`` is the first internal
    child and ``lbase=index`` the first leaf child. When either is present
    the descriptor sets ``write_b`` with generation ``gen=``, and the missing
    base is 0. For example::

      NODE_WR tree=0 level=3 index=0x040 cut=DA:0x8c745000,DP:79 child=I,L,L,E nbase=4:0x010 lbase=0x0100 gen=1

``RULE_WR``
    ``id= prio=``, the fields and ``act=`` write a valid slot (``write_a``).
    ``act=`` is an action index or a name given earlier by ``ACT_WR ...
    name=``. ``valid=0`` without rule content writes an empty slot.
    ``vis=`` writes the bucket's visibility word of generation ``gen=``
    (``write_b``). For example::

      RULE_WR tree=0 stage=1 bucket=0x012 id=2 prio=2 SA=140.116.82.0/24 DA=140.116.20.77/32 proto=6 SP=* DP=80 act=DENY vis=0x03 gen=1

``ROOT_WR``
    ``root=level:index`` names an internal node, ``root=leaf:index`` a leaf
    and ``root=none`` makes the root invalid. ``write_b`` is set.

``LEAF_WR``, ``ACT_WR``
    These set ``write_a``.

``TBL_RD``
    ``table=`` is one of ``NODE BASE LEAF ROOT SLOT VIS ACTION OVF
    COUNTER``. ``level=`` is accepted as another name for ``stage=``.

``RAW``
    Takes any of the header fields ``opcode tree gen write_a write_b clear
    table stage index rdbk_addr`` and ``data_a= data_b=``. Fields left out
    are 0, for example ``RAW opcode=0x3f tree=1 index=9``.

A descriptor is 1,024 bits: the header in bits ``[127:0]``, data A in
``[639:128]`` and data B in ``[703:640]``, as the interface specification
lays them out.

Generations
-----------

After reset the current generation is 0, so per-generation writes must carry
``gen=1`` until the first ``COMMIT``. Every ``COMMIT`` flips the current
generation, and the per-generation writes that follow it must carry the
other value. The builder writes its first build with ``gen=1`` and switches
it on with a ``COMMIT``. Before the first ``COMMIT`` of a file every root is
invalid and every key misses.

Case files
----------

A case is a set of files that share a base name in one directory, which the
top-level tests take from ``+CASE_DIR``.

=======================  =====================================================
File                     Contents
=======================  =====================================================
``<case>.desc``          Descriptors in the text form above.
``<case>.ring``          The same descriptors as a ring image, one 1,024-bit
                         descriptor per line as 256 hex digits, bit 1023 first.
``<case>.rules``         The rule set in force after the case's ``COMMIT``.
``<case>.e<N>.rules``    For cases with several ``COMMIT`` lines: the rule set
                         of epoch ``N``, in force from the ``(N+1)``-th
                         ``COMMIT`` of the file up to the next one. Epochs
                         count from 0 and have no gaps.
``<case>.keys``          Keys for the parser model.
=======================  =====================================================

A case has either one ``.rules`` file or a series of ``.e<N>.rules`` files,
never both.

Rule files
~~~~~~~~~~

One rule per line, with the field syntax above::

  ACTION name=DENY rec=0x00000000000000d1
  RULE id=2 prio=2 SA=140.116.82.0/24 DA=140.116.20.77/32 proto=6 SP=* DP=80 act=DENY

``ACTION`` lines define action records by name. A rule matches a key when
every field matches, and the best rule is the one with the lowest
``{prio, id}``. The rule's action record is the record of its ``act=`` name.
The builder gives the actions of a build the indices 1 upward in the order of
their ``ACTION`` lines (4096 upward for builds in the upper memory region),
and writes them with ``ACT_WR ... name=``, so the reference model can take
records by name from the rule file.

Key files
~~~~~~~~~

One key per line, every field a plain value::

  KEY SA=140.116.82.1 DA=140.116.20.77 proto=6 SP=1333 DP=80 flags=0 expect=2

A missing field is 0. ``profile=`` optionally selects the key profile (0 when
absent). ``expect=`` optionally gives the rule id the reference model must
find, or ``miss``. The builder writes ``expect=`` only for cases with one
rule set, because the answer of a multi-epoch case depends on the epoch in
force for the key.

Generated cases
---------------

``make_cases.py --profile P --trees N --node-stages S --bucket-stages B --out
DIR --seed N`` writes two cases for the given build. Before it writes them it
runs the descriptors through the builder's own lookup model and compares every
key with a linear search of the rule set in force, and it exits with status 1
on any difference.

``random_small``
    About 300 ACL-style rules in which pairs of neighbouring rules share a
    priority, so the rule id decides ties. One build in generation 1 and one
    ``COMMIT``. Small builds that cannot hold 300 rules get 150, 80, 40, 20
    or 10, and the update case likewise 100, 50, 25 or 12. The comment at the
    top of each file gives the count.

``update``
    Three epochs of about 200 rules, each derived from the one before by
    deleting a fifth of the rules, changing the action of a tenth and adding
    new ones. Epoch 0 is built into the lower memory region with ``gen=1``,
    epoch 1 into the upper region with ``gen=0`` and epoch 2 into the lower
    region again with ``gen=1``, each followed by a ``COMMIT``. A region is
    the lower or upper half of every node level, of the leaves and of the
    buckets of every tree, and of the action records. The build of one region
    therefore never writes a word that the other, running, generation can
    reach.
