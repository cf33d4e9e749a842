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

Before a node is cut, the rules behind the best rule that covers its whole
box are dropped from it, because they can never win there. The covering rule
is then pinned to the tree, so push-up cannot take it away from the rules it
hides.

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
``2 * BUCKET_STAGES`` of them. That gives four groups:

=====  ============================  ==========================================
Group  Rules                         Tree
=====  ============================  ==========================================
0      Narrow in both fields         Any tree but the last, as filler
1      Wide in the first field only  A tree that never cuts the first field
2      Wide in the second only       A tree that never cuts the second field
3      Wide in both                  The last tree, which cuts every field
=====  ============================  ==========================================

For example, a rule ``SA=* DA=10.1.2.3/32`` belongs to the group that is
wide in the source address, and its tree cuts the destination and the
ports, so it lands in one leaf. Trees are built in order: the tree of group
1, the tree of group 2, any further trees, and the last tree. Each takes its
own group and then narrow rules in address order until its merged buckets are
about 97% used (the slice is adjusted by the measured use, as below). Once
the narrow rules run out, the trees before the last take the rules meant for
the last tree. A rule that a tree pushes up, and a group 1 or 2 rule that its
tree cannot hold, goes on to the last tree. With fewer than four trees,
group 2 and then group 1 join the last tree.

Push-up
-------

Each rule counts the leaves it reaches in the tree. When a cut would take a
rule past the duplication limit, the rule is pushed up and leaves the tree,
as the recursive endpoint cutting of section 3.2 does, and it is placed with
the rules of the last tree. The last tree pushes nothing. The limit starts at
8. A tree that has taken every remaining rule and still has room raises its
limit fourfold, and when the last tree does not fit the whole forest is built
again with limits of 32 and then 256.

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
first with their bases, and last the root. Every tree gets a ``ROOT_WR``,
``root=none`` when it holds no rule. A build can use the whole memory or one
of two regions (the lower or upper half of every level, of the leaves, of the
buckets and of the action records), so one generation can be rebuilt while
the other runs. :doc:`text_form` gives the syntax and the generation tags.

Incremental insert and delete are not implemented. The modules keep cutting,
placement, bucket mapping and emission apart so that they can be added:
insert walks the existing cuts and splits a leaf that overflows, and delete
clears a slot and its visibility bit.

Checking a build
----------------

The walker in ``walker.py`` knows only the word and descriptor layouts of the
interface specification. It applies the encoded descriptors to a model of
the tables, refuses a per-generation write tagged with the current
generation, and refuses a shared write to any word that the running
generation can reach. Its lookup follows the tree walk, the visibility bits,
the slot match and the best over trees. ``cases.py`` compares it with a
linear search over the rule set in force for every key after every
``COMMIT``. Keys are half random and half inside a random rule, a third of
those at or just beside a rule's edge.

``dv/builder/test_builder.py`` checks hand-computed words (the SECDED example
of :doc:`ecc`, a slot, node, base, leaf, root and descriptor header of the
four-rule table), the text form and rule file round trips, the three example
packets of the four-rule table, the walker against the linear search for
every layout and for builds with 1 and 8 trees, 4 and 20 levels and 2 and 16
bucket stages, double-buffered updates, and that a corrupted leaf and an
overlapping region are caught.

Fit
---

``dv/builder/fit.py`` builds a 32K-rule ACL-style table and a 16K-rule
firewall-style table (seed 1) for the default build (``ipv4``, 4 trees, 12
levels, 8 bucket stages) and prints bytes per rule. It counts every occupied
word at its stored width with check bits: node content 139 bits, child base
37 bits per generation (both counted), leaf 39 bits, slot 248 bits and
visibility 13 bits per generation (both counted). The ACL-style table must
stay within 64 bytes per rule and both tables must fit, and the script exits
with status 1 otherwise.

The figures below are from ``python3 dv/builder/fit.py`` (seed 1), which
exits with status 1 because the firewall-style table does not fit. It runs
for about 80 seconds.

=================  ============  ==============  ============================
Table              Bytes/rule    Slots per rule  Result
=================  ============  ==============  ============================
ACL-style, 32,768  52.1          1.44            Fits, 2,000 lookups checked
Firewall, 16,384   not reached                   Last tree does not fit
=================  ============  ==============  ============================

The ACL-style table holds 8,933, 8,857, 11,214 and 3,764 rules in trees 0 to
3, on 1,457, 1,533, 1,507 and 1,514 of the 1,536 merged buckets (47,070
slots, 5,426 nodes and 16,972 leaves in all). The margin is small: tree 1 is
within 3 buckets of full, and the last tree holds the 181 rules wide in both
addresses (a wildcard source with a /16 destination, for example), which are
copied into many leaves of the narrow rules beside them.

For the firewall-style table, trees 0 and 1 take slices of about 7,300 and
7,700 rules, the narrow rules and those wide in one address. Tree 2 then
takes the 1,341 rules wide in both addresses (wildcard or /16 to /23
addresses over port ranges, which overlap deeply) with push-up, but about
1,000 of them are still left for the last tree under every duplication
limit, and there they need more than 15,350 nodes and leaves against 4,096
nodes and 8,192 leaves. Smaller builds fit: every build of the tests above
fits its few hundred rules.
