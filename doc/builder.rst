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
over the fields, largest counts first, at most three. Each cut field gets one
endpoint by the weighted segment-balanced rule: with ``S[j]`` the number of
rules that cover elementary interval ``j`` of the box, the cut is the
smallest ``m`` for which ``S[0] + ... + S[m]`` exceeds half of the sum. Up to
three cuts give two to eight children. An empty child needs no word, a child
with at most ``BUCKET_STAGES`` rules becomes a leaf, and a larger one an
internal node. At the last level every child must be a leaf, so a child with
too many rules keeps the best ones and pushes the rest up.

Before a node is cut, the rules behind the best rule that covers its whole
box are dropped from it, because they can never win there. The covering rule
is then pinned to the tree, so push-up cannot take it away from the rules it
hides.

Push-up
-------

Each rule counts the leaves it reaches in the tree. When a cut would take a
rule past the duplication limit, the rule is pushed up: it leaves the tree and
goes to the next one, as the recursive endpoint cutting of section 3.2 does.
The last tree pushes nothing. The limit starts at 8. A tree that has taken
every remaining rule and still has room raises its limit fourfold, and when
the last tree does not fit the whole forest is built again with limits of 32
and then 256.

Rules to trees
--------------

The block has ``NUM_TREES`` trees of fixed size, so a tree takes only a
slice of the rules still to place. We group the rules by the two fields with
the most distinct values, as the grouping by prefix length of "Set Pruning
Segment Trees for Packet Classification" (section III) does. A rule is open
in a field when it spans more than half of the field's bits. The order is:
rules narrow in both fields, then the larger group open in one field, then
the smaller group open in the other, then rules open in both, each group in
address order. Tree 0 takes the first slice, and its pushed rules join the
remainder for tree 1, and so on. A slice starts at 80% of the tree's slots
and grows or shrinks with the tree's use of merged buckets, leaves and node
words, so a tree whose slots run out spills into the next.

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

Neither table fits yet. ``python3 dv/builder/fit.py`` exits with status 1
after about two and a half minutes, and ``--trace`` shows where each build
stops:

* ACL-style, 32,768 rules: with the limit at 8, trees 0 to 2 take 9,448,
  9,479 and 8,729 rules at 92 to 98% of their merged buckets, and the rules
  left for tree 3 make a tree of more than 15,350 nodes and leaves. Limits of
  32 and 256 end the same way.
* Firewall-style, 16,384 rules: tree 0 takes the whole table but pushes up
  about 9,400 rules, trees 1 and 2 keep only a few hundred of them, and tree
  3 again cannot hold the rest.

The rules left for the last tree are mostly wide rules nested over many
narrow ones (a /16 destination with a wildcard source, for example), which
push-up sends on from every tree and which copy into many leaves of any tree
that also holds the narrow rules. Smaller builds fit: a 4,000-rule ACL-style
table fits the default build, and every build of the tests above fits its
few hundred rules.
