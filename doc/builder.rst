Table builder
=============

The table builder is the host software of the testbench. It takes a rule set,
builds the forest of endpoint-cutting trees and merged buckets that the block
searches, and writes the descriptors that load it. It is Python with NumPy
and lives in ``dv/builder``. The tree follows "Fast Packet Classification
using Recursive Endpoint-Cutting and Bucket Compression on FPGA" (sections 3
and 4), and the placement of nodes over the levels follows "Set Pruning
Segment Trees for Packet Classification" (sections III and V).

==================  ======================================================
Module              Job
==================  ======================================================
``layout.py``       Key layouts, build geometry, memory regions, word widths
``rules.py``        Rules, field syntax, rule and key files
``generate.py``     Seeded ACL-style and firewall-style rule sets, keys
``cutting.py``      One tree: cut fields, cut points, push-up
``placement.py``    Levels and indices of the nodes and leaves of a tree
``buckets.py``      Bucket merge mapping of leaves to merged buckets
``forest.py``       Rules to trees, memory use, descriptors of a build
``descriptors.py``  Word encodings, the text form, ring images
``update.py``       Incremental insert and delete, tree rebuild
``walker.py``       Lookup model over the written words, linear search
``cases.py``        Case files and the epoch check
==================  ======================================================

Building one tree
-----------------

We work in rank space. For every field, the minus-1 endpoints of all rules
(``low - 1`` and ``high`` of each rule's value range) cut the field into
elementary intervals, and every rule and node box is held as a range of
interval numbers. A cut after interval ``j`` is the endpoint value ``E[j]``,
so a key goes right when its field is greater than ``E[j]``, which is exactly
the compare of a node level. Prefix and range fields are exact in this form.
A value-mask field whose mask is not a run of high bits is held as the range
from its lowest to its highest match, which is enough to place the rule.

A node with more rules than ``BUCKET_STAGES`` is cut. The cut fields are
those whose number of distinct rule ranges inside the box reaches the mean
over the fields the tree may cut, largest counts first, at most three. Each
cut field gets one endpoint by the weighted segment-balanced rule: with
``S[j]`` the number of rules that cover elementary interval ``j`` of the box,
the cut is the smallest ``m`` for which ``S[0] + ... + S[m]`` exceeds half of
the sum. Up to three cuts give two to eight children. An empty child needs no
word, a child with at most ``BUCKET_STAGES`` rules becomes a leaf, and a
larger one an internal node. At the last level every child must be a leaf, so
a child with too many rules keeps the best ones and pushes the rest up.

The mean rule alone often picks a port next to an address, and a cut in the
destination port copies every rule with a wildcard port into both halves.
We therefore drop a chosen cut that runs through more than 10% of the node's
rules, as long as another chosen cut stays. Two kinds of node keep every
chosen cut: nodes of at most ``2 * BUCKET_STAGES`` rules, and nodes whose
rules could not reach leaves in the levels left with one cut per level. Their
fanout keeps the tree within ``NODE_STAGES`` and keeps the deep level
memories from overflowing, and bucket merge takes back most of the copies
they make between sibling leaves.

Before its cuts are chosen, a node's box shrinks to the bounding box of its
rules, so that no cut is spent on empty space. Keys that reach the empty part
of the old box match no rule of the node and find a miss in this tree, as
they would anyway.

Rules that can never win inside the box are then dropped from the node. A
rule is hidden when its part inside the box lies inside a better rule (one
with a lower priority number, or the same number and a lower rule id). The
simplest case is a rule that covers the whole box, which hides every rule
behind it. For example, in a box of ``DA=10.9.0.0/16``, the rule
``DA=10.9.0.0/16 DP=*`` at priority 5 hides ``SA=* DA=10.9.1.0/24 DP=80`` at
priority 40, and a rule ``DP=80`` over any address is hidden there as well,
though it still lands in the leaves outside the /16. Stacks of wide rules
over one point lose most of their depth this way, since near the point only
the best of them is left.

The hiding rule does not have to sit in the same node or even the same tree.
A key in the box that matches the hidden rule also matches the hiding one,
so the best rule for that key is never the hidden one, and the forest
returns the best rule over every tree and the bank. All that is needed is
that every rule is placed somewhere, which a build that fits guarantees. We
therefore do not pin the hiding rule, and push-up may still send it to a
later tree or the bank. Only a rule that is exact in every field can hide,
because a value-mask field whose mask is not a run of high bits is held as
its widest range (flags ``0x02/0x12`` spans ``0x02`` to ``0xef`` but does
not match ``0x12``). Each node checks the whole-box case for all its rules
and every pair of rules when it has at most 1,024 of them, which leaves the
roots of the large trees to the whole-box case. The same test runs on every
child of a cut before the copies are counted, so hidden copies never push a
rule up. The build keeps, per tree, the hiding rule of every hidden one for
the incremental updates below.

A cut may leave one child with every rule of the node, even after the rules
hidden in that child are dropped. The child's box is still smaller, so the
next cut can hide more of its rules, and for stacks of wide rules that is
what empties the deep nodes. The forest therefore cuts on. The tree builder
can instead treat such a node as if it were at the last level (a leaf with
the best ``BUCKET_STAGES`` rules, the rest pushed up), which earlier builds
did. On the firewall-style table that used more slots and placed no more
rules.

Rules to trees
--------------

The block has ``NUM_TREES`` trees of fixed size, and a rule that is wide in
a field a tree cuts is copied into many of its leaves. We therefore decide
a rule's tree by its largeness before any cut, in the spirit of the
separable trees of EffiCuts, which "Fast Packet Classification using
Recursive Endpoint-Cutting and Bucket Compression on FPGA" reviews in
section 2.2. We look at the two fields with the most endpoints (the two
addresses in ``ipv4`` and ``ipv6``). A rule is wide in one of them when it
covers more than 1/256 of the field's elementary intervals, and at least
``2 * BUCKET_STAGES`` of them. The same measure applies to the other
fields, and a rule wide in both main fields but narrow in another field with
at least four times that many intervals (a port) is set apart, because a
tree can separate it without cutting an address. That gives five groups:

=====  ==============================  ========================================
Group  Rules                           Tree
=====  ==============================  ========================================
0      Narrow in both main fields      Any tree but the last, as filler
1      Wide in the first only          A tree that never cuts the first field
2      Wide in the second only         A tree that never cuts the second field
3      Wide in both, and in the ports  The last tree, which cuts every field
4      Wide in both, narrow in a port  A tree that cuts neither main field
=====  ==============================  ========================================

For example, a rule ``SA=* DA=10.1.2.3/32`` belongs to the group that is
wide in the source address, and its tree cuts the destination and the
ports, so it lands in one leaf. Trees are built in order: the tree of group
1, the tree of group 2, the tree of group 4, any further trees, and the last
tree. Each takes its own group and then narrow rules in address order until
its merged buckets are about 97% used (the slice is adjusted by the measured
use, as below). The group 4 tree takes no narrow rules, and it is only used
as such once the narrow rules have run out. Otherwise it becomes an ordinary
tree and group 4 joins the last tree, which is what happens with the
ACL-style table. Once the narrow rules run out, the trees before the last
take the rules meant for the last tree. A group 1 or 2 rule that its tree
cannot hold goes on to the last tree. With fewer than five trees, group 4,
group 2 and then group 1 join the last tree.

Rules wide in both addresses that stack over each other cannot be separated
by any cut, and in the last tree they force deep cuts that copy everything
beside them. Before the trees are built we therefore move some of them to
the overflow bank. Every corner of every group 3 rule is a sample point, and
while some point lies in more than ``BUCKET_STAGES`` group 3 rules, the rule
over most such points goes to the bank, up to three quarters of the bank.

Push-up
-------

Each rule counts the leaves it reaches in the tree. When a cut would take a
rule past the duplication limit, the rule is pushed up and leaves the tree,
as the recursive endpoint cutting of section 3.2 does, and it joins the rule
set of the next tree, so a rule can travel through every tree. The limit
starts at 8. A tree that has taken every remaining rule and still has room
raises its limit fourfold.

The last tree first takes all its rules without push-up. If that does not
fit its memories, it is built again with duplication limits of 256, 128,
64, 16 and 4, and what it pushes up (or cannot fit into a leaf at the last
level) goes to the overflow bank, as long as the bank has room for it. Once
a limit fits, up to three more limits are tried by halving the gap to the
limit above it that did not, and the one that sends the fewest rules to the
bank is kept. The last tree so copies rules up to the memory it has left
instead of pushing them on. When even that fails, the whole forest is built
again with limits of 32 and then 256 for the trees before the last. With
``OVF_ENTRIES = 0`` the last tree must hold everything.

A tree's slice of filler starts at 80% of its slots and grows or shrinks with
the tree's use of merged buckets, leaves and node words, so a tree whose
slots run out leaves the rest of the narrow rules to the next one.

Levels and leaves
-----------------

The internal children of a node sit contiguously at one base in one level,
and its leaf children contiguously at one base in the leaf memory, in
child-number order. Any internal child may sit several levels below its
parent, and the levels in between pass the lookup through. We use this to
balance the level memories, whose depths are 4, 32, 128 and then equal: the
groups are placed parents first, taller subtrees first, each in the
shallowest level below its parent that has room and still leaves enough
levels for its own subtree. A tree whose rules fit one leaf has a leaf root.

Bucket merge
------------

Leaves go to merged buckets largest first, as in section 3.3. A leaf goes to
the bucket that shares the most rules with it and can hold the union,
otherwise to the fullest bucket with room for all its rules, otherwise to a
new bucket. A rule shared by leaves of one bucket is stored once, in one
stage, and each leaf's slot mask selects the stages of its own rules. The
visibility word of a bucket has a bit for every used stage.

Descriptors of a build
----------------------

A build writes the action records, then per tree every used slot (with the
bucket's visibility word on its last slot), the leaves, the nodes deepest
first with their bases, then an ``OVF_WR`` with content and visibility for
every bank rule, and last the roots. Every tree gets a ``ROOT_WR``,
``root=none`` when it holds no rule. A build can use the whole memory or one
of two regions (the lower or upper half of every level, of the leaves, of the
buckets, of the action records and of the bank), so one generation can be
rebuilt while the other runs. A region build also hides, in its own
generation, the bank entries that an earlier build left visible there.
The page "Descriptor text form and case files" gives the syntax and the
generation tags.

Incremental updates
-------------------

``update.py`` keeps a host image of a loaded table: every tree's nodes and
leaves with their word positions, each merged bucket stage by stage, the
bank, and the free words of each tree's half of the memories. A table meant
for updates is loaded whole into the lower half of every tree. It is built
with hidden rules dropped like any other, and the image keeps, for every
hiding rule, the trees and rules it hid. ``load(..., whole=True)`` builds
over the whole memory instead, as the fit check does, for tables too large
for one half (the full-size tests). Inserts and deletes work the same there,
but a rebuild is refused because no half is spare. ``Table.copy()`` gives a
copy that can carry on the open transaction, so a caller can take back an
update that failed.

Changes are grouped into transactions. Inside one, every new shared word
goes where the running generation ``C`` cannot reach it, and the bases,
roots and visibility words of the next generation ``N`` are pointed at it.
The transaction then ends with ``COMMIT``, and every per-generation write of
the transaction is repeated for the old generation, which the write
interlock holds back until that generation has drained. Only after that are
the words that no generation reaches any more given back to the free lists.
A slot or bank entry whose visibility bit is clear in ``C`` counts as out of
reach, since a lookup never uses it.

Insert walks the cuts of the first tree with every field of the rule as a
range and collects the leaves and empty children it reaches. A tree before
the last that would hold more copies than the duplication limit (8) passes
the rule on to the next tree, and a rule wide in both addresses, by the
measure of the load, starts at the last tree, as in a whole build. For each
leaf reached:

* The rule goes into a free stage of the leaf's merged bucket. The slot is
  written first, then the bucket's visibility word for ``N``. Other leaves of
  the bucket whose mask already has that stage also see the rule, which is
  harmless, because a slot only matches keys that its rule matches.
* When the bucket is full but the leaf has fewer than ``BUCKET_STAGES``
  rules, the leaf moves to the fullest bucket with room for all its rules.
* When the leaf itself is full, it is split. We build a subtree over its
  rules and the new one, with as many levels as are left below the leaf's
  parent, and place it in free words.
* An empty child becomes a new leaf.

A leaf word, or a node word whose child types change, is never rewritten
while ``C`` can reach it. It is written anew together with its siblings
(they sit contiguously), and the parent's base for ``N`` points at the new
group, or the root for ``N`` at a new root. The parent's own content word
does not change, so the copying stops there.

If a step in a tree runs out of free words or levels, the tree is left as it
was and the rule goes on to the next tree. What the last tree refuses goes
to a free bank entry (``OVF_WR`` with the slot word, then visibility for
``N``). When the bank is full, the last tree is rebuilt from its own rules,
every bank rule and the new one into the other half of its memories, its
root for ``N`` is swapped with ``ROOT_WR``, and the bank entries whose rules
the new tree holds are hidden. After the ``COMMIT`` and the old generation's
update, the whole old half and those entries are free. The bank entries
stay in use until then, so a second rebuild in the same transaction stays in
the new half, whose words no generation reaches yet.

Delete clears the rule's bits in the visibility words of ``N`` and the bank
entry's visibility bit. The slots and the entry become free after the
``COMMIT`` and the old generation's update. A stage left behind by a leaf
that moved to another bucket keeps its rule until that rule is deleted or
the tree is rebuilt.

Deleting a hiding rule makes the rules it hid reachable again, in the same
transaction. Each such rule that is still in the table goes back into every
leaf of its tree that it reaches, by the insert path above, so full leaves
are split into new subtrees in free words and the parent's base for ``N``
is swapped. If its tree has no room, the rule is taken out of that tree and
placed as a new rule (a later tree, the bank, or a rebuild of the last
tree). Deleting a hidden rule needs nothing more than any delete. A rebuilt
tree is built with hidden rules dropped and replaces the tree's record of
them.

Checking a build
----------------

The walker in ``walker.py`` knows only the word and descriptor layouts of the
interface specification. It applies the encoded descriptors to a model of
the tables, refuses a per-generation write tagged with the current
generation, an ``OVF_WR`` past ``OVF_ENTRIES`` or without a write flag, and a
shared write to any word that the running generation can reach (a slot or
bank entry only where it is visible in that generation). Its lookup follows
the tree walk, the visibility bits, the slot match, the best over trees and
then the bank, which loses an exact tie. ``cases.py`` compares it with a
linear search over the rule set in force for every key after every
``COMMIT``, and for an update also the other generation at the end of the
stream. Keys are half random and half inside a random rule, a third of those
at or just beside a rule's edge, and for an update half of them aim at the
rules that were inserted or deleted.

``dv/builder/test_builder.py`` checks hand-computed words (the SECDED example
of "Error correction code", a slot, node, base, leaf, root and descriptor header of the
four-rule table), the text form and rule file round trips, the three example
packets of the four-rule table, the walker against the linear search for
every layout and for builds with 1 and 8 trees, 4 and 20 levels and 2 and 16
bucket stages, double-buffered updates, and that a corrupted leaf and an
overlapping region are caught. A six-rule table checks hiding by hand: a /16
rule hides the two rules inside it, which get no slot, and a rule with flags
``0x02/0x12`` must not hide a rule with flags ``0x12``. That test fails when
a worse rule may hide a better one or when a value-mask rule may hide.

``dv/builder/test_update.py`` checks the walker's bank rules (range, flags,
live generation, a content write to a visible entry, the tree winning an
exact tie), that rules pushed up land in a later tree or the bank, a last
tree that spills into the bank, and incremental updates against the linear
search in both generations: interleaved inserts and deletes on every layout,
on builds of 1 tree with 4 levels, 2 stages and no bank, 8 trees with 512
entries, 1 tree with 20 levels and 16 stages, and 2 trees with 6 levels, 4
stages and 8 entries; deleting every rule and filling again; a full-wildcard
rule going to the last tree; the bank filling and the last tree being
rebuilt, also with no bank at all; a generated table with a /16 rule that
hides six rules inside it, with the hidden rule deleted before the hiding
one and the other way round (on 2 trees with 12 levels and 8 stages, and on
1 tree with 20 levels and 16 stages); and a stream whose old generation was
never brought up to date, which must fail. The hiding cases fail when the
hidden rules are not put back after the delete.

Cases
-----

``make_cases.py`` writes the cases of one build into ``build/cases/<build>``
(``make cases``). It takes ``--profile``, ``--trees``, ``--node-stages``,
``--bucket-stages``, ``--ovf-entries`` (0 unless given, so that no case
writes the bank of a build without one), ``--seed`` and ``--out``. Each case
is a descriptor file with its ring image, the rule set of every epoch
(``<case>.e<N>.rules`` is the set that the N+1-th ``COMMIT`` makes current)
and keys. Every case is checked by the walker before it is written. Small
builds cannot hold every table, so each case falls back to fewer rules.

==================  ==========================================================
Case                Contents
==================  ==========================================================
``random_small``    One whole build of up to 300 ACL-style rules
``update``          Three whole builds in alternate regions
``wildcard_push``   Rules of one port and any address, then a full-wildcard
                    rule that lands in the last tree, among others in a
                    leaf that hangs from the root, then more rules and the
                    wildcard's delete, one transaction each
``insert_delete``   A load with a rule that hides two others, then six
                    transactions of interleaved inserts and deletes. The
                    second deletes one hidden rule, the third the hiding
                    rule, which puts the other back, and the fifth that one
``bank_rebuild``    /32 destinations counting up until the bank is full and
                    the last tree is rebuilt and swapped, then inserts and
                    deletes on the rebuilt table
==================  ==========================================================

``wildcard_push`` places two leaves' worth of service rules
(``2 * BUCKET_STAGES``) ahead of the wildcard. With one tree and the small
memories of the layout's reduced build, the wildcard then splits both leaves
that hang from the root or goes to the bank, whatever the load. The case
therefore tries one leaf's worth (``BUCKET_STAGES``) after every load with
two has failed. Builds that found a table with two, the default build among
them, get the same table as before.

The update cases replay through the ``builder_update`` test with
``+CASE=<case>`` (tests ``builder_update`` and ``builder_update_seed43`` to
``_seed45`` run ``update``, ``wildcard_push``, ``insert_delete`` and
``bank_rebuild``). With ``make test``, all four passed on the default build
(``ipv4``, 4 trees, 12 levels, 8 bucket stages, 256 overflow entries) and on
``NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16``, as did ``random_lookup``,
``random_lookup_seed2`` and ``random_lookup_seed41``. ``bank_rebuild`` also
passed on the default build without a bank before hidden rules were
dropped, and was not run that way since. The cases of the other builds have
been checked by the walker only.

Fit
---

``dv/builder/fit.py`` builds a 32K-rule ACL-style table and a 16K-rule
firewall-style table (seed 1) for the default build (``ipv4``, 4 trees, 12
levels, 8 bucket stages, 256 overflow entries) and prints bytes per rule,
slots per rule, the rules of every tree and of the bank. It counts every
occupied word at its stored width with check bits: node content 139 bits,
child base 37 bits per generation (both counted), leaf 39 bits, slot 248
bits and visibility 13 bits per generation (both counted). Every table is
then loaded into the walker and looked up with 20,000 keys against the
linear search, half of them at rule corners (every field at a rule's low or
high end or just outside it) and half from the usual key generator. The
script exits with status 1 when a table does not fit, a lookup differs, or
the ACL-style table needs more than 64 bytes per rule. ``--table`` fits one
of the two tables only.

The figures below are from ``make test TESTS=builder_fit JOBS=1`` on the
default build and this release's tree, which passes. It took 331 s of wall
time on a machine shared with other jobs (load average 16 to 20): 94 s and
124 s to build the two tables and 47 s and 60 s for their lookups. Earlier
runs took about eight minutes on a busier machine, against the test's limit
of 900 s.

=================  ==========  ==========  =========================  ======
Table              Bytes per   Slots per   Rules in trees 0 to 3      Bank
                   rule        rule
=================  ==========  ==========  =========================  ======
ACL-style, 32,768  50.5        1.39        8,933, 8,612, 11,142,      0
                                           4,081
Firewall, 16,384   63.9        1.64        7,742, 7,191, 714, 492     245
=================  ==========  ==========  =========================  ======

The ACL-style table uses 45,655 slots, 5,274 nodes and 16,668 leaves, and
the firewall-style table 26,796 slots, 5,170 nodes and 12,334 leaves.

The firewall-style table has 1,341 rules wide in both addresses, and they
stack up to about 40 deep over single points, against ``BUCKET_STAGES``
slots per leaf and tree. Before hidden rules were dropped, the best build
placed 16,133 of its 16,384 rules: the last tree needed more than its
15,350 nodes and leaves for fewer than 900 rules without push-up, and with
push-up it left more rules than the bank could take. Dropping hidden rules
at every node is what makes it fit, because near the stacked points only the
best rule of each stack is left. Cutting on below a cut that separates
nothing took the slots down further. The effect of region compaction on its
own was not measured. The margin is in
the bank: 245 of the 256 overflow entries are in use, 90 taken before the
trees are built and 155 pushed up by the last tree at a duplication limit of
128. The higher limits tried (144 to 256) either overflow its deepest level
memories or push up more rules.
