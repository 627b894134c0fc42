Sparsity
--------

A GEMM or CONV can take its B operand, the weights, in 2:4 compressed form.
In every group of four consecutive K positions at most two weights are
nonzero, and you store only two values per group, each with a 2-bit index
that names its position in the group. The array then takes a whole block of
32 K positions in one K-step for the MX floating-point pairs, twice the
dense rate. You set ``sparse`` in word 1 of the descriptor and give the
index tensor with ``idx_addr`` and ``idx_pitch`` (see `GEMM`_ and `CONV and
DWCONV`_). Sparsity is in both builds, and ``BUILD.SPARSE`` reads 1.

Every MX element format and MXINT8 can be compressed, paired with A exactly
as in a dense descriptor. A is read as in a dense descriptor, and so are the
scales of both operands: one E8M0 byte per 32 positions of B, at the same
addresses as for the uncompressed B. Every other field keeps its meaning,
``acc=load`` and ``out_kind`` 1 included. You compress the weights in
software. The engine reads compressed weights and never writes them.

Compressed B rows
~~~~~~~~~~~~~~~~~

Block ``b`` of a row covers K positions ``32b`` to ``32b + 31`` and holds
eight groups of four positions. Group ``g`` of block ``b`` covers
positions ``32b + 4g`` to ``32b + 4g + 3``. A compressed block holds 16
stored values, two per group. Stored value ``k`` (0 to 15) belongs to group
``k / 2`` (rounded down) and multiplies the A element at position

``32b + 4 * floor(k / 2) + i_k``

where ``i_k`` is its 2-bit index.

Row ``n`` of a compressed B starts at ``b_addr + n * b_pitch`` and holds its
``ceil(K / 32)`` compressed blocks one after the other with no padding.
Each compressed block is packed as a dense block of 16 elements would be,
so stored value ``k`` of block ``b`` is element ``16b + k`` of the row, at
bits ``[e * w + w - 1 : e * w]`` of the row read as a little-endian bit
string, with ``e = 16b + k`` and ``w`` the element width.

======================= ============== ==================
Format                  Element bits   Compressed block
======================= ============== ==================
MXINT8                  8              16 bytes
MXFP8 E5M2, E4M3        8              16 bytes
MXFP6 E3M2, E2M3        6              12 bytes
MXFP4 E2M1              4              8 bytes
======================= ============== ==================

An FP6 block can therefore straddle two 32-byte words. Rows start on
32-byte boundaries, since ``b_pitch`` is a multiple of 32, and a lane reads
a compressed row in whole words from its first word up to the word that
holds the last byte of its last block, ``32 * ceil(ceil(K / 32) * cb / 32)``
bytes, where ``cb`` is the compressed block size of the table.

Indices
~~~~~~~

The indices are a separate tensor of 4 bytes per block. The indices of
block ``b`` of row ``n`` are the little-endian 32-bit word at ``idx_addr + n
* idx_pitch + 4b``, and the index of stored value ``k`` is in bits ``[2k +
1 : 2k]`` of that word.

========== ============= =============
Bits       Stored value  Group
========== ============= =============
[1:0]      0             0
[3:2]      1             0
[5:4]      2             1
[7:6]      3             1
...        ...           ...
[29:28]    14            7
[31:30]    15            7
========== ============= =============

An index row holds ``4 * ceil(K / 32)`` bytes. ``idx_pitch`` can be 0,
in which case every row of B uses the same indices.

Sparse CONV weights
~~~~~~~~~~~~~~~~~~~

A sparse CONV weight row holds every tap's compressed blocks back to back in
tap order, with no padding at the end of a tap, so the rule of a dense CONV
that each tap starts on a 32-byte boundary does not apply. With ``nb =
ceil(C / 32)``, block ``j`` of tap ``t`` of output channel ``o`` is
compressed block ``t * nb + j`` of the row at ``w_addr + o * w_pitch``, and
its indices are the word at ``idx_addr + o * idx_pitch + 4 * (t * nb +
j)``. The row is therefore laid out as a sparse GEMM B row of ``taps * nb``
blocks, and it is read the same way, as ``32 * ceil(taps * nb * cb / 32)``
bytes. Stored value ``k`` of that block multiplies channel ``32j + 4 *
floor(k / 2) + i_k`` of the tap's input pixel. The scales keep their dense
layout, one byte per block at ``w_scale_addr + o * w_scale_pitch + t * nb +
j``.

DWCONV has no sparse form. The legality rules that sparse descriptors add,
with their error codes, and the index range of their footprints are given
with the rules of GEMM and CONV in `Array`_.

Arithmetic
~~~~~~~~~~

A sparse block follows the rules of `Block sum`_ over its 16 stored
products, each the stored value times the A element that its index selects.
The block maximum ``e_max`` is taken over the nonzero products that hold no
Inf or NaN element, the products are shifted into the 28-bit window of the
format pair and truncated, their sum is exact, and the block value is
scaled by both E8M0 scales. Block ``b`` of a row merges into phase ``b mod
2``, as in a dense descriptor.

Every position of a group that no stored value selects holds a zero weight.
A zero product never sets ``e_max`` and adds nothing to the sum, but a NaN
or Inf A element at such a position makes the block NaN, as NaN or Inf
times zero does in a dense block. The block is NaN when any of these holds:

* a stored product has a NaN element or is Inf times zero,
* an A element at an unselected position of any group of the block is NaN
  or Inf,
* a scale of the block is 0xFF,
* the block holds both a +Inf and a -Inf product.

Otherwise an Inf product makes the block +Inf or -Inf, with the rules of
`Special values`_. A stored value whose position is at or past K, or whose
channel is at or past C within a tap's last block of a CONV, is replaced by
zero before it reaches the PEs, as the A element at that position is,
whatever the scratchpad holds there. K therefore need not be a multiple of
4.

The decompressed B of a sparse B row is the dense row that holds stored
value ``k`` of block ``b`` at position ``32b + 4 * floor(k / 2) + i_k``,
+0 at the other positions and the same scales. When the two indices of
every group differ, a sparse descriptor gives bit for bit the result of the
dense descriptor (``sparse`` 0) on the decompressed B, on any data, NaN and
Inf elements and NaN scales included.

Any index values are legal. When the two indices of a group are equal, both
stored values multiply the same A element and both products enter the
block, and the other three positions of the group hold zero weights. No
dense B gives that result in general, and the rules above define it.

The error bound of `Error bound`_ holds for sparse descriptors with
``a_i * b_i`` running over the stored products, and with ``N_b`` equal to
15 for a sparse block of an MX floating-point pair and 0 for MXINT8.
Targets 1 and 2 apply to sparse descriptors unchanged, against float64 on
the decompressed operands.

K-steps and rate
~~~~~~~~~~~~~~~~

A sparse K-step carries the A elements of a whole number of groups and the
stored values that select from them.

================================ ======== ======== ========== ======== ================
Format pair                      Dense    Sparse   A          Stored   Sparse peak,
                                 K-steps  K-steps  positions  values   dense-equivalent
                                 per      per      per step   per step MACs per cycle
                                 block    block
================================ ======== ======== ========== ======== ================
MXINT8 x MXINT8                  8        4        8          4        1,024
Two MX floating-point formats,   2        1        32         16       4,096
not both E2M1
E2M1 x E2M1                      1        1        32         16       4,096
================================ ======== ======== ========== ======== ================

E2M1 against E2M1 keeps one block per cycle, its dense rate, because the
accumulator merges at most one block per cycle. A sparse tile of a GEMM
takes ``ceil(K / 32)`` times the sparse K-steps per block, and a sparse CONV
tile ``taps * ceil(C / 32)`` times that. ``ARRAY_STEPS`` counts sparse
K-steps. Sparse and dense tiles follow each other without draining the
array.

The GEMM rate requirements below count busy cycles as `array rate`_ does
(the K-steps between the first and the last K-step of the descriptor, over
the cycles between them). The target-4 job is counted as target 4 counts
it, and the CONV by its cycles from issue to the engine to retirement.

==================================== ========================================= ========================
Case                                 Conditions                                Requirement
==================================== ========================================= ========================
Sparse E4M3 x E4M3 GEMM, K = 1,024   Array testbench at 16 by 8 with the       At least 90% of the
                                     32-bank scratchpad, M = N = 64, A rows    sparse peak busy
                                     1 KiB apart, ``acc=zero`` and
                                     ``acc=load``
Sparse MXINT8 GEMM, K = 1,024        As above                                  At least 95% of the
                                                                               sparse peak busy
Target-4 job with 2:4 B (E4M3,       200-cycle reads, 10% random R stalls,     At most 19,275 cycles,
M = N = 256, K = 1,024)              counted from the first operand read       1/0.85 of the sparse
                                     request to the last store's B response    ideal of 16,384
3x3 MXFP8 CONV, C = 128              E4M3 x E4M3 in the array testbench as     Sparse at least 1.6
                                     above, 16 by 16 output pixels, stride 1,  times as fast as the
                                     pad 1, ``c_out`` = 64                     same CONV dense
==================================== ========================================= ========================

Every dense rate figure of the earlier sections stays a requirement.

Example
~~~~~~~

Take an E4M3 GEMM with K = 70 and both scales 127. Row ``n`` of the dense B
starts with the two groups below, and every other group of block 0 holds
zeros. Its compressed row has 3 blocks of 16 bytes, so it is read as 64
bytes and ``b_pitch`` must be at least 64. Its index row is 12 bytes.

======== ========================== ========================= =================
Group    Dense B (positions 0 to 3, Stored values and         A elements
         4 to 7)                    indices
======== ========================== ========================= =================
0        0, 1.5, 0, -3.0            1.5 (index 1),            0.25, 1.0, 8.0,
                                    -3.0 (index 3)            -0.5
1        2.0, 0, 0, 0               2.0 (index 0),            4.0, -1.0, 0.5,
                                    0 (index 1)               3.0
======== ========================== ========================= =================

Group 1 holds one nonzero weight, so its second stored value is a zero with
any other index. Groups 2 to 7 store two zeros with indices 0 and 1. The
compressed row then starts with the bytes 0x3C, 0xC4, 0x40, 0x00 and twelve
zero bytes, and the index word of block 0 is 0x4444444D (bytes 0x4D, 0x44,
0x44, 0x44 at ``idx_addr + n * idx_pitch``).

The stored products of block 0 are 1.0 x 1.5, -0.5 x -3.0 and 4.0 x 2.0.
Their exponents ``x_p`` are -6, -6 and -3, so ``e_max`` is -3 and, with
``F = 14``, the window holds 196,608 + 196,608 + 1,048,576 = 1,441,792. The
block value is 1,441,792 x 2^-17 = 11.0, the same as the dense block on the
decompressed row. If A position 2 held NaN instead of 8.0, the block would
be NaN, although no stored value selects that position.

In block 2, positions 64 to 69 lie below K. The stored values of group 0
are used as stored. Stored value 2 or 3 (group 1) is used when its index is
0 or 1 and replaced by zero when its index is 2 or 3, and the stored
values of groups 2 to 7 are all replaced by zero.
