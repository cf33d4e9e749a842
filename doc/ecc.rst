Error correction code
=====================

Every table word in SRAM is stored with SECDED check bits. We protect a word
in segments of at most 64 data bits, each with its own extended Hamming code,
so the syndrome of a segment is a shallow XOR tree that can start right at the
SRAM output. This page defines the code exactly, so that the table builder and
the testbench can compute the check bits of any word without the RTL.

Segments
--------

A data word of ``D`` bits is cut from bit 0 upward into ``S = ceil(D / 64)``
segments. Segment ``s`` holds data bits ``64*s`` and up. Every segment holds 64
bits except the last, which holds the remaining 1 to 64 bits.

A segment of ``k`` data bits has ``r`` Hamming bits, where ``r`` is the
smallest number with ``2**r >= k + r + 1``, and one overall parity bit, so
``r + 1`` check bits in all.

=================  ============  ==========
Segment data bits  Hamming bits  Check bits
=================  ============  ==========
1                  2             3
2 to 4             3             4
5 to 11            4             5
12 to 26           5             6
27 to 57           6             7
58 to 64           7             8
=================  ============  ==========

The stored word is the data followed by the check bits of each segment in
order::

    {check(S-1), ..., check(1), check(0), data[D-1:0]}

The data sits unchanged in bits ``D-1`` to 0. The check bits of segment ``s``
start at bit ``D + off(s)``, where ``off(s)`` is the sum of the check widths
of segments 0 to ``s-1``. Inside them, Hamming bit ``j`` is at ``off(s) + j``
and the overall parity bit is the top one, at ``off(s) + r``.

Some word widths:

=========  ==========  ==========
Data bits  Check bits  Word bits
=========  ==========  ==========
1          3           4
8          5           13
37         7           44
64         8           72
65         11          76
123        16          139
411        55          466
=========  ==========  ==========

Check bits
----------

Data bit ``i`` of a segment (counted from the segment's own bit 0) gets the
position code ``p(i)``, which is the ``i``-th integer from 3 upward that is
not a power of two. The codes run 3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 17
and so on, and a full segment ends at ``p(63) = 71``. The powers of two 1, 2,
4, 8 and up are the positions of the Hamming bits.

- Hamming bit ``j`` (``j < r``) is the XOR of the segment's data bits ``i``
  whose ``p(i)`` has bit ``j`` set.
- The parity bit is the XOR of all the segment's data bits and its ``r``
  Hamming bits, so every stored segment has even parity.

Every check bit is an XOR of data bits, so an all-zero word has all-zero check
bits. The memory clear after reset writes zero words and relies on this.

Example with ``D = 8`` (one segment, ``r = 4``) and data ``0xA5``: the set
bits 0, 2, 5 and 7 have the codes 3, 6, 10 and 12 (binary 0011, 0110, 1010 and
1100). The Hamming bits are 0011 and the parity bit is 0, so the check field
is ``5'b00011`` and the stored 13-bit word is ``0x03A5``. Data ``0x01`` gives
the check field ``5'b10011``.

Decoding
--------

The syndrome has the layout of the check field. For each segment it holds the
recomputed Hamming bits XORed with the stored ones (the Hamming syndrome) and,
in the parity position, the XOR of every stored bit of the segment. Each
segment is then judged on its own:

=================  ===================================  ========================
Parity bit         Hamming syndrome                     Result
=================  ===================================  ========================
0                  zero                                 no error
1                  zero                                 parity bit flipped
1                  a power of two ``2**j``              Hamming bit ``j`` flipped
1                  ``p(i)`` of a data bit of the        data bit ``i`` flipped
                   segment                              and corrected
1                  above the last ``p(i)`` of the       uncorrectable
                   segment
0                  nonzero                              uncorrectable
=================  ===================================  ========================

A word is corrected when any segment had a single flipped bit, check bits
included, and uncorrectable when any segment was judged uncorrectable. Both
can be reported for the same word when its segments differ. A single flip in
each of several segments is corrected in all of them.
