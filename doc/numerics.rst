Numerics
--------

Every PE computes one FP32 result of a tile as a dot product over K. It
multiplies the elements of each 32-element block exactly, sums the products
of the block as integers in a 28-bit window aligned to the block's largest
product exponent, scales the sum by both E8M0 scales, and adds the block
value to one of two FP32 accumulation phases with one round-to-nearest-even.
The drain adds the two phases with one more round-to-nearest-even. This
section gives every rule you need to reproduce a result bit for bit.

Elements and scales
~~~~~~~~~~~~~~~~~~~

A floating-point element with sign ``S``, exponent field ``E`` and mantissa
field ``M`` (``mb`` bits) decodes to a sign, an integer significand ``m``
and an exponent ``x``, with value ``(-1)^S * m * 2^x``:

* ``E = 0``: ``m = M`` and ``x = 1 - bias - mb`` (zero and subnormals).
* ``E > 0``: ``m = 2^mb + M`` and ``x = E - bias - mb``.

=========== ====== ===== ====== ======= ======================================
Format      Fields Bias  ``w``  Largest Special codes
=========== ====== ===== ====== ======= ======================================
E5M2        1-5-2  15    3      57344   ``E = 31``: Inf if ``M = 0``, else NaN
E4M3        1-4-3  7     4      448     ``E = 15, M = 7``: NaN. No Inf
E3M2        1-3-2  3     3      28      None
E2M3        1-2-3  1     4      7.5     None
E2M1        1-2-1  1     2      6       None
BF16        1-8-7  127   8      3.39e38 ``E = 255``: Inf if ``M = 0``, else NaN
=========== ====== ===== ====== ======= ======================================

These are the encodings of ml-dtypes' ``float8_e5m2``, ``float8_e4m3fn``,
``float6_e3m2fn``, ``float6_e2m3fn``, ``float4_e2m1fn`` and ``bfloat16``.
The column ``w`` is the significand width in bits. An MXINT8 element is an
8-bit two's complement integer ``v`` with ``m = |v|`` (128 for -128),
``x = -6`` and the sign of ``v``, so ``w = 8``. An E8M0 scale byte ``s``
is 2^(s - 127), and ``s = 0xFF`` is NaN. BF16 operands have no scale.

K-steps and blocks
~~~~~~~~~~~~~~~~~~

A PE takes one K-step of A and one of B per cycle. Element ``i`` of a step
sits at bits ``[i*w' +: w']`` of ``dv_lane_step_t.elems``, where ``w'`` is
the element's storage width (4, 6, 8 or 16 bits), so FP6 elements are
packed densely. Bits above the last element are ignored. Product ``i`` of a
step is A element ``i`` times B element ``i``. An MX block is 32 elements
of each operand, a BF16 block is the four elements of one step, and a
depthwise block is one product. Step ``j`` of a block holds block elements
``j*n`` to ``j*n + n - 1``.

================================= ===================== ===============
Format pair                       Elements per step     Steps per block
                                  and operand (``n``)
================================= ===================== ===============
MXINT8 x MXINT8                   4                     8
Two MX floating-point formats,    16                    2
not both E2M1
E2M1 x E2M1                       32                    1
BF16 x BF16 (training build)      4                     1
Depthwise, any format             8 (one used)          1
================================= ===================== ===============

In an E2M1 pair with another format, the E2M1 step holds 16 elements in
bits [63:0]. MXINT8 pairs only with MXINT8 and BF16 only with BF16, and no
other pair reaches a PE. The streamer sends a block's scales with each of
its steps, and the PE takes both scales from the block's last step.

Depthwise steps carry 8 elements of each operand, one per array column.
The PE in column ``j`` multiplies element ``j`` of its A step by element
``j`` of its B step, and that single product is a block of its own.

Block sum
~~~~~~~~~

Each product has the sign ``S_a XOR S_b``, the significand ``p = m_a *
m_b`` and the exponent ``x_p = x_a + x_b``. The block maximum exponent
``e_max`` is the largest ``x_p`` of the block's products with ``p > 0``
that hold no Inf or NaN element. For MXINT8 ``e_max`` is -12. A block with
no such product has the value +0.

The products are summed in a 28-bit two's complement window whose least
significant bit weighs ``2^(e_max - F)``. ``F`` depends on the pair through
``P = w_a + w_b``, the width of the largest significand product, as
``F = 22 - P``. Each product is shifted to the window and truncated toward
zero, and its signed value enters the sum:

``q = floor(p * 2^(x_p - e_max + F))``, ``S = sum of (-1)^sign * q``

============================================ ===== ===== ================
Format pair (A and B in either order)        ``P`` ``F`` Products
============================================ ===== ===== ================
E4M3 or E2M3 x E4M3 or E2M3                  8     14    32
E5M2 or E3M2 x E4M3 or E2M3                  7     15    32
E5M2 or E3M2 x E5M2 or E3M2                  6     16    32
E2M1 x E4M3 or E2M3                          6     16    32
E2M1 x E5M2 or E3M2                          5     17    32
E2M1 x E2M1                                  4     18    32
MXINT8 x MXINT8                              16    6     32
BF16 x BF16                                  16    6     4
============================================ ===== ===== ================

A product at ``e_max`` lands in bits ``[21 : F]`` exactly, bits
``[26:22]`` absorb the growth of 32 products and bit 27 is the sign. Bits
below ``F`` are fraction bits, and truncation happens only below bit 0. No
product exceeds ``2^22``, so ``|S| < 2^27`` and the sum is exact. The 27
magnitude bits are an FP32 significand and three guard bits, so a sum that
fills the window still carries three bits below the accumulator's
precision. Every
MXINT8 product has the exponent -12 and is never truncated.

A sparse block has 16 products, the stored values of `Sparsity`_ times the
A elements that they select, and follows the same rules.

The block value is

``V = S * 2^(e_max - F + s_a + s_b - 254)``

with the E8M0 scale bytes ``s_a`` and ``s_b``. For BF16 the scale term is
0. ``V`` has no range limit, and ``S = 0`` gives ``V = +0``. A depthwise
block is its single product with the scales already in its exponent,
``V = (-1)^sign * p * 2^(x_a + x_b + s_a + s_b - 254)``, exactly (BF16
without the scale term).

Special values
~~~~~~~~~~~~~~

A block is NaN if any product has a NaN element, any product is Inf times
zero, a scale of an MX block is 0xFF, or the block holds both a +Inf and a
-Inf product. Otherwise it is +Inf or -Inf if any product is Inf times a
nonzero value, with the product's sign. Its finite products are then
ignored. Only E5M2 and BF16 encode Inf.

Accumulation
~~~~~~~~~~~~

A PE has two accumulator buffers, and each buffer has two FP32 phases. The
blocks of a tile are numbered from 0, counting only valid steps, and block
``b`` merges into phase ``b mod 2`` of the tile's buffer:

``phase = round(phase + V)``

The sum is rounded once, to nearest with ties to even, into binary32 with
IEEE subnormals. A rounded magnitude of 2^128 or more gives Inf with the
sign of the sum. The rules for special values and zeros are IEEE 754
addition with one change, that every NaN result is the canonical NaN
0x7FC00000:

* NaN plus anything, and Inf plus Inf of the other sign, give NaN.
* Inf plus a finite value gives that Inf.
* An exact sum of zero gives +0, unless both operands are -0.
* A nonzero sum that rounds to zero keeps its sign.

With ``acc=zero`` both phases start at +0. With ``acc=load`` phase 0
starts at the reloaded FP32 bit pattern and phase 1 at +0. The result of
the tile is ``round(phase0 + phase1)`` with the same rules, which the drain
computes with ``dv_pe_fadd``.

Error bound
~~~~~~~~~~~

Let ``a_i * b_i`` be the products of the dequantized elements (scales
included) of one output, ``c`` its initial value (0 for ``acc=zero``),
``n`` the number of blocks and ``D = c + sum(a_i * b_i)`` computed exactly
(for example with ``math.fsum`` in float64). If no input is Inf or NaN and
the result is finite, then

``|result - D| <= sum_b N_b * 2^-F * max_b|a_i * b_i| + g(ceil(n/2) + 1) * (|c| + sum|a_i * b_i|) + (n + 1) * 2^-149``

where ``max_b`` runs over the products of block ``b``, ``g(k) = k*u / (1 -
k*u)`` with ``u = 2^-24``, and ``N_b`` is the number of products that can
be truncated: 31 for MX floating-point pairs, 3 for BF16, and 0 for MXINT8
and depthwise blocks. Target 1 checks every output against this bound.

The first term covers truncation. A product below ``e_max`` loses less
than one window bit, ``2^(e_max - F)`` times the scales, and a product at
``e_max`` has ``p >= 1``, so one window bit is at most ``2^-F`` times the
block's largest product. The second term covers rounding. Each merge and
the final add has a relative error of at most ``u`` when its result is
normal, and any term reaches the result through at most ``ceil(n/2)``
merges and the final add. Truncation moves toward zero, so ``|V| <=
sum|a_i * b_i|`` over the block. The last term covers subnormal results,
where a rounding error is at most 2^-150, for ``n + 1`` roundings with a
growth factor below 2.

PE ports and timing
~~~~~~~~~~~~~~~~~~~

``dv_pe`` has the parameter ``TRAINING``. The inference build holds no
BF16 logic.

========================== === ======= =====================================
Port                       Dir Width   Description
========================== === ======= =====================================
``clk``, ``rst_n``         in  1       Clock, asynchronous reset
``pe_col``                 in  3       Column index, selects the depthwise
                                       element
``array_pe_ctl``           in  struct  ``dv_step_ctl_t`` of the step
``array_pe_a``             in  struct  A step (``dv_lane_step_t``)
``array_pe_a_ext``         in  struct  Second half of the A positions and
                                       their NaN or Inf flags
                                       (``dv_a_ext_t``), sparse steps only
``array_pe_b``             in  struct  B step from the PE above
``array_pe_b_index``       in  32      Indices of the stored B values,
                                       sparse steps only
``pe_array_b_s0``          out struct  Registered B step for the PE below
``pe_array_b_index_s0``    out 32      Registered indices for the PE below
``pe_array_done_valid``    out 1       One-cycle pulse, a tile is final
``pe_array_phase0``        out 32      Phase 0 of the finished tile
``pe_array_phase1``        out 32      Phase 1 of the finished tile
``array_pe_reload_valid``  in  1       Write a reload value
``array_pe_reload_data``   in  32      FP32 initial value of phase 0
========================== === ======= =====================================

A step is taken in a cycle in which ``array_pe_ctl.valid`` is high. The
steps of a block must arrive in consecutive cycles, with ``block_first``
on the first and ``block_last`` on the last, and the formats and
``depthwise`` must not change within a block. ``tile_first`` is set on the
first step of a tile with ``acc_load`` giving its initial value, and
``tile_last`` on the last step. ``pe_array_b_s0`` and
``pe_array_b_index_s0`` are loaded only by valid steps. Cycles below are counted from the cycle ``t`` in which a step is
presented at the ports.

========================================= ========================================
Event                                     Cycle
========================================= ========================================
Block merged (phase register written)     end of ``t + 7`` for the block's last
                                          step
``pe_array_done_valid``                   ``t + 8`` for the tile's last step
Buffer first written by the tile after    end of ``t + 6`` for that tile's first
next                                      step
========================================= ========================================

The PE takes five stages from its operand registers to the block value,
and a merge then takes two cycles. A step presented in cycle ``t`` is held
in the registers of stage ``n`` at the end of cycle ``t + n``.

=========== ================================================= ====================================
Stage       What it holds                                     Registers
=========== ================================================= ====================================
0           The step's markers, formats and operands, and     ``ctl_s0``, ``mode_s0``,
            the exponent of every element that can set the    ``sel_a_s0``, ``sel_b_s0``,
            step maximum. B also goes on to the PE below.     ``a_s0``, ``pe_array_b_s0``,
                                                              ``exp_a_s0``, ``exp_b_s0``,
                                                              ``wide_a_s0``, ``wide_b_s0``,
                                                              ``dw_scale_s0``
1           Decoded elements, significand digits routed to    ``dec_mul_*_s1``
            the sub-multipliers, the step's largest product
            exponent and the sum of the two scales
2           Products of the sixteen 4x4 sub-multipliers       ``mul_tree_*_s2``, ``product_s2``,
            (2x2 halves for E2M1), and the block maximum      ``emax_s2``
3           Products aligned to the block maximum and summed  ``sum_s3``, ``carry_s3``,
            in two fan-in-4 levels                            ``neg_count_s3``, ``emax_s3``
4           The step's sum after the last fan-in-4 level,     ``block_s4``, ``block_less_s4``,
            added to the block's earlier steps, the same sum  ``spec_s4``, ``exp_base_s4``,
            less one, and the exponent of the window's bit 0  ``exp_high_less_s4``
5           The normalized block value, and the operand of    ``tree_acc_block_s5``,
            the block's merge, unpacked and aligned against   ``merge_operand_s5``,
            the block                                         ``merge_align_s5``
Merge 1     Aligned operands added and subtracted             ``u_fadd.magnitude_main_s1``,
                                                              ``u_fadd.exp_s1``, ``u_fadd.lost_s1``
Merge 2     Leading one found, sum rounded or normalized      ``acc_phase``
            and written to its phase
=========== ================================================= ====================================

A sparse step (``array_pe_ctl.sparse``) carries 32 A positions of an MX
floating-point pair, the first 16 in ``array_pe_a.elems`` and the rest in
``array_pe_a_ext.elems_hi`` (all 32 in ``array_pe_a.elems`` for E2M1
against E2M1), or 8 of an MXINT8 pair, 4 in each. B holds the stored values
where a dense step of the pair holds its first elements, and stored value
``k`` has its index in bits ``[2k+1:2k]`` of ``array_pe_b_index``. In front
of the A operand register each stored value takes the A element at position
``4 * floor(k / 2)`` plus its index, and the chosen elements are packed as a
dense step of the pair, so the rest of the pipeline sees an ordinary step.
E2M1 against E2M1 then runs in 4x4 mode, which gives the same block value
because its products are exact in either mode. The ``special`` flags of the positions that
neither index of a group names are ORed into the step's NaN. Sparse and
dense steps can follow each other in consecutive cycles, and ``sparse``
must not change within a block. A sparse block has 1 step for an MX
floating-point pair and 4 for MXINT8.

The element exponents are decoded in front of the operand registers, so
the search for the step's largest product exponent in stage 1 starts from
registers that the format selects do not drive. In 4x4 mode this search
works on exponent fields, and the formats' smallest exponents join the
scale sum instead. The block maximum is chosen as a block's first step
enters stage 2, looking ahead to the next step in stage 1 where the block
has more than one step, so the alignment in stage 3 starts from a register.
Stage 5 takes a negative block's magnitude as the complement of
``block_less_s4``, so no carry chain comes ahead of its leading-zero count.

The operand of a merge is registered with the block value, so the adder's
first cycle starts from registers and holds no phase select. It is the
value that its phase register will hold in the merge cycle, or +0 when the
tile starts from zero. The result of the merge before it is taken as it is
written, and so is the phase 1 clear of a tile's first merge in that cycle.
A reload is not taken this way, because the reload rules below keep it
from ever meeting the phase that the operand is taken from. The adder gives
its result unpacked for this as well, so that no unpack follows the result
select.

The operand's alignment against the block (which exponent is larger,
whether the other lies 32 or more below, and both shift amounts) is
registered with it, so the adder's first cycle starts at the alignment
shifters. For an operand from a phase register it is computed from that
register's exponent and the block exponent, which stage 4 gives well
ahead of its significand. For the result of the merge before, the adder's
second cycle aligns every exponent that its result can take (255 for Inf
and NaN, 1, each rounding candidate and the normalized exponent) and picks
one with the result's own case, so only the leading-zero count comes ahead
of a subtract. The normalized exponent is aligned for both wraps of its
8-bit field, and the field's borrow picks one.

The two buffers alternate from tile to tile. Until the first done pulse
after reset the phase outputs carry no result. ``pe_array_phase0`` and ``pe_array_phase1`` always show the
buffer of the most recently finished tile. A result can therefore be read
from its done pulse to the cycle before the next tile's done pulse, and no
later than the cycle in which the tile after next first writes the buffer.
A reload writes phase 0 of the buffer that the next tile to be presented
will use and sets its phase 1 to +0. You must write it after the previous tile's first step has been
presented and no later than the cycle in which the reloaded tile's first
step is presented, and only after the earlier result in that buffer has
been read. A read in the same cycle as the reload sees the earlier result.

The drain adds the phases with ``dv_pe_fadd``, which rounds as a merge does.
Its result appears three cycles after its operands, and it accepts a new
pair every cycle. It registers the operands unpacked, with their exponents
compared, so that its first add cycle starts at the alignment shifters.

========================== === ===== ========================================
Port                       Dir Width Description
========================== === ===== ========================================
``drain_fadd_valid``       in  1     Operands valid
``drain_fadd_a``           in  32    FP32 operand (phase 0)
``drain_fadd_b``           in  32    FP32 operand (phase 1)
``fadd_drain_valid``       out 1     Sum valid, three cycles after operands
``fadd_drain_sum``         out 32    Rounded FP32 sum
========================== === ===== ========================================
