Vector unit and quantizer
-------------------------

The VQ engine runs the VQ queue. It takes one VEC, QUANT or SOFTMAX
descriptor at a time from the command processor and works on FP32 tensors in the
scratchpad, 16 elements per cycle, through four read ports and two write
ports of its own. While one descriptor's last writes drain, the next
descriptor's reads can already run, so a chain of small descriptors keeps
the engine busy. Descriptors retire in order, each once every scratchpad
write it made has been committed.

VEC and QUANT walk a matrix of ``rows`` by ``cols`` FP32 elements.
Element (``r``, ``c``) of a tensor with base ``addr`` and pitch ``pitch``
is the little-endian FP32 word at ``addr + r * pitch + 4 * c``. The engine
reads and writes whole 32-byte words. Bytes of a word read that hold no
element of the operation are ignored, and words past the last column of a
row are not read at all.

VEC
~~~

VEC applies up to five operations to every element of the source and writes
the result to the destination. The operations run in this order, each only
when its bit in ``ops`` is set or, for the row scale, when ``rowscale`` is
not 0:

#. row scale: ``y = y * v[r]``
#. scale: ``y = y * scale[c]``
#. bias: ``y = y + bias[c]``
#. residual: ``y = y + res[r][c]``
#. activation: ``y = relu(y)`` or ``y = gelu(y)``

``y`` starts as ``src[r][c]``, and the destination element ``dst[r][c]``
receives the final ``y``. ``scale`` and ``bias`` are vectors of ``cols``
FP32 values at ``scale_addr`` and ``bias_addr`` (one per channel, which is
one per column). ``v`` is a vector of ``rows`` FP32 values, one per row,
taken from the softmax statistics at ``stats_addr`` (see `Softmax`_): the
``alpha`` vector at ``stats_addr + 2 * V`` for ``rowscale`` 1 and the
``recip`` vector at ``stats_addr + 3 * V`` for ``rowscale`` 2, where ``V``
is ``4 * rows`` rounded up to a multiple of 32 bytes. ``res`` is a matrix like the source at ``res_addr`` with
pitch ``res_pitch``. Every operation rounds its own result once, to nearest
with ties to even, so a VEC with scale and bias is not a fused
multiply-add. When ``ops`` and ``rowscale`` are 0 the source is copied bit for bit and no
flag is set.

The engine processes the matrix in stripes of 16 columns, each stripe from
the first row to the last, and reads the scale and bias words once per
stripe. The order affects only the traffic, never the result.

FP32 arithmetic
^^^^^^^^^^^^^^^

Multiply and add follow IEEE 754 binary32 with round to nearest, ties to
even. Subnormal operands and results are kept, never flushed to zero. A
result whose magnitude rounds above the largest finite value becomes an
infinity of the right sign. The sign of an exact zero sum is + except that
(-0) + (-0) is -0. The sign of a zero product is the exclusive OR of the
operand signs.

Every NaN that an operation produces is the canonical quiet NaN 0x7FC00000,
whatever the sign and payload of a NaN operand. An operation produces NaN
when an operand is NaN, for infinity times zero, and for the sum of
infinities of opposite sign. Other infinite operands follow IEEE 754.

ReLU returns ``y`` when ``y`` is greater than zero and +0 otherwise, so
ReLU of -0 and of -infinity is +0. ReLU of NaN is the canonical NaN.

GELU
^^^^

GELU approximates ``x * Phi(x)``, where ``Phi(x) = (1 + erf(x / sqrt(2))) /
2`` is the normal CDF. ``Phi`` comes from a quadratic per segment of width
1/4 evaluated in fixed point, and a single FP32 multiply gives the result.
For an input ``x`` that is not NaN and has ``|x| < 8``:

#. ``u = floor(|x| * 2^23)``, an integer below ``2^26``.
#. ``s = u >> 21`` selects the segment (0 to 31), and ``t = u mod 2^21``
   is the position inside it.
#. ``p1 = C1[s] + floor(C2[s] * t / 2^23)``.
#. ``p0 = C0[s] + floor(p1 * t / 2^23)``.
#. ``P = p0`` when ``x`` has its sign bit clear and ``P = 2^23 - p0``
   otherwise.
#. The result is the FP32 product of ``x`` and ``P * 2^-23``, with the
   multiply rules above. ``P * 2^-23`` is exact in FP32.

``floor`` rounds towards minus infinity, as an arithmetic right shift does.
For ``|x| >= 8`` the result is ``x`` when ``x`` is positive (including
+infinity) and -0 when ``x`` is negative (including -infinity). GELU of NaN
is the canonical NaN. The largest error against ``x * Phi(x)`` on [-8, 8]
is 2.9e-5, below the required 2^-12 (2.4e-4). Outside [-8, 8] the result
differs from ``x * Phi(x)`` by less than 1e-13.

The coefficients are integers in units of ``2^-23``. The table is
generated, with its error check, by ``rtl/vq/dv_vec_gelu_table.py``. The
generator also checks, over every ``u`` below ``2^26``, that ``p1`` lies in
0 to 3,365,798 and ``p0`` in 4,194,038 to ``2^23``. ``P`` is therefore in 0
to ``2^23`` without a clamp, and the datapath holds ``p1`` in 22 unsigned
bits.

======= ========== ========== ==========
Segment C0         C1         C2
======= ========== ========== ==========
0       4194038    3365798    -206528
1       5022094    3259669    -582163
2       5800270    2963700    -856611
3       6487475    2529830    -994832
4       7057750    2027497    -996950
5       7502448    1525679    -892368
6       7828308    1077988    -725710
7       8052686    715199     -541408
8       8197867    445571     -372769
9       8286137    260673     -237819
10      8336569    143211     -140980
11      8363644    73887      -77814
12      8377303    35800      -40050
13      8383777    16290      -19244
14      8386661    6962       -8641
15      8387868    2794       -3628
16      8388343    1053       -1425
17      8388519    373        -524
18      8388580    124        -181
19      8388600    39         -58
20      8388606    11         -18
21      8388607    3          -5
22      8388608    1          -1
23      8388608    0          0
24      8388608    0          0
25      8388608    0          0
26      8388608    0          0
27      8388608    0          0
28      8388608    0          0
29      8388608    0          0
30      8388608    0          0
31      8388608    0          0
======= ========== ========== ==========

QUANT
~~~~~

QUANT converts an FP32 matrix into MX blocks of 32 elements with one E8M0
scale per block. With ``axis`` 0 the blocks run along the rows: row ``r``
of the source gives ``nb = ceil(cols / 32)`` blocks, and block ``j`` holds
the elements at columns ``32 * j`` to ``32 * j + 31``. Columns at and past
``cols`` in the last block are taken as +0.

Layouts
^^^^^^^

The elements of row ``r`` are written from ``dst_addr + r * dst_pitch``,
block after block with no gap, so block ``j`` starts at byte ``j *
block_bytes`` of the row. Inside a block, element ``e`` occupies bits
``[e * w + w - 1 : e * w]`` of the block read as a little-endian bit
string. This is the operand layout that GEMM reads (see `Array`_).

========== ============= =============
Format     Element bits  Block bytes
========== ============= =============
MXINT8     8             32
E5M2, E4M3 8             32
E3M2, E2M3 6             24
E2M1       4             16
========== ============= =============

The scale of block ``j`` of row ``r`` is the byte at ``scale_addr + r *
scale_pitch + j``. Scale addresses and pitches can have any alignment. Only
the bytes of elements and scales are written. The rest of a word that holds
the end of an element row, or a few scale bytes, keeps its old contents.

Scale choice
^^^^^^^^^^^^

The shared scale follows the OCP Microscaling Formats (MX) Specification,
version 1.0, section 6.3. Let ``m`` be the largest magnitude in the block
and ``emax`` the largest normal exponent of the element format.

* When the block holds a NaN or an infinity, the scale is 0xFF (NaN) and
  every element of the block is written as 0.
* When ``m`` is 0, the scale is 0x00 and the elements are zeros that keep
  their signs.
* Otherwise ``X = floor(log2(m)) - emax``, clamped to -127 to 127, and the
  scale byte is ``X + 127``. ``floor(log2(m))`` is the unbiased exponent of
  ``m``, also when ``m`` is subnormal (for example -149 for the smallest
  subnormal). For FP32 sources ``X`` never reaches the upper clamp.

============ ====== ================== ============ ==================
Format       emax   Largest finite     Encoding     Special values
============ ====== ================== ============ ==================
MXINT8       0      127 x 2^-6         0x7F         none
E5M2         15     57344              0x7B         Inf, NaN
E4M3         8      448                0x7E         NaN
E3M2         4      28                 0x1F         none
E2M3         2      7.5                0x1F         none
E2M1         2      6                  0x7          none
============ ====== ================== ============ ==================

Element conversion
^^^^^^^^^^^^^^^^^^

Each element ``x`` of a block with scale ``2^X`` becomes ``q = x * 2^-X``
converted to the element format. The division is exact, so ``q`` is rounded
only once. With ``round`` 0 the rounding is to nearest with ties to even,
with the format's subnormals, and the sign of ``x`` is kept also when ``q``
rounds to zero (so -0.0 and small negative values give the negative zero
encoding). When the rounded magnitude exceeds the largest finite value,
the element is set to the largest finite value of the same sign. The E5M2
and E4M3 special encodings are therefore never written. For the floating-point
formats the rounding is that of the ml-dtypes types ``float8_e5m2``,
``float8_e4m3fn``, ``float6_e3m2fn``, ``float6_e2m3fn`` and
``float4_e2m1fn``.

MXINT8 elements are two's complement integers ``n`` with the value ``n *
2^-6``. ``n`` is ``q * 64`` rounded to the nearest integer with ties to
even and clamped to -127 to 127, so -128 is never written and a negative
``q`` that rounds to zero gives 0.

Subnormal FP32 inputs are converted like any other value. Their block
scale can be small enough that they become normal element values.

Stochastic rounding
^^^^^^^^^^^^^^^^^^^

In the training build ``round`` 1 selects stochastic rounding in place of
round to nearest. Write the magnitude of ``q`` in units of the element
format's last place as ``S / 2^k``, where ``S`` is the 24-bit significand
of ``x`` as it is stored, with a hidden bit of 1 for a normal ``x`` and of
0 for a subnormal one, and ``k`` is the number of bits of ``S`` below the
last place. ``k`` is at least 17 for a normal ``x`` and can be smaller for
a subnormal one, which is not normalized first. The rounded magnitude is
``floor(S / 2^k)``, plus 1 when ``(S mod 2^k) + floor(R / 2^(32 - k))`` is
at least ``2^k``, where ``R`` is the 32-bit value of the lane's LFSR. When
``k`` is above 32 the magnitude is 0. The sign and the saturation are as
for round to nearest.

Each of the 16 lanes has a 32-bit Galois LFSR that shifts right and, when
the bit shifted out is 1, XORs 0x80200003 into the shifted value (the
maximal-length polynomial x^32 + x^22 + x^2 + x + 1). A lane uses its
current value ``R`` for one element and then steps once. At the start of
every QUANT with ``round`` 1, lane ``l`` (0 to 15) is loaded with ``seed
XOR K[l] XOR (index * 0x00010001)``, where ``seed`` is the job's seed,
``index`` is the descriptor's position in its job, and ``K[l] = (l + 1) *
0x9E3779B9 mod 2^32``. A value of 0 is replaced by 0xFFFFFFFF.

With ``axis`` 0, lane ``l`` converts the elements at block positions ``e``
with ``e mod 16 = l``, including the +0 padding past ``cols``, in row order
and, within a row, in column order. A lane steps once for each such
element, also in blocks that hold NaN or infinity. The LFSRs step only when
an element is converted, never per cycle, so stalls do not change the
result.

Column axis
^^^^^^^^^^^

In the training build ``axis`` 1 runs the blocks down the columns: column
``c`` of the source gives ``nb = ceil(rows / 32)`` blocks, and block ``j``
holds the elements of rows ``32 * j`` to ``32 * j + 31``, with rows at and
past ``rows`` taken as +0. The result is written transposed, so column
``c`` becomes element row ``c`` at ``dst_addr + c * dst_pitch`` and scale
row ``c`` at ``scale_addr + c * scale_pitch``. Element ``e`` of block ``j``
in element row ``c`` is the source element at row ``32 * j + e`` of column
``c``. Blocks, element bits and scale bytes are placed as for ``axis`` 0,
so block ``j`` starts at byte ``j * block_bytes`` of its element row and
its scale is byte ``j`` of its scale row. A GEMM can then read the result
as an operand with K running along the source rows.

With ``axis`` 1 and stochastic rounding, lane ``l`` converts every element
of the columns ``c`` with ``c mod 16 = l``: for each group of 16 columns in
turn, the lane takes its column's elements from row 0 down to the end of
its last block, padding included. Lanes whose column is at or past ``cols``
do not step.

Flags
~~~~~

VEC and QUANT raise four sticky flags, which are collected per
descriptor and reported to the command processor when it retires.

=========== ======================================== ========================
Flag        VEC sets it when                         QUANT sets it when
=========== ======================================== ========================
invalid     An enabled operation has a NaN operand   A block holds a NaN or
            or produces NaN                          an infinity
overflow    An operation with finite operands        Never
            rounds to an infinity
underflow   A multiply (row scale, scale or the GELU The scale of a block
            product) has a nonzero exact result      with a nonzero maximum
            below 2^-126 in magnitude that is not    is clamped at -127
            exact in FP32
saturate    Never                                    The rounded magnitude
                                                     of a finite element
                                                     exceeds the largest
                                                     finite value
=========== ======================================== ========================

Tininess is detected before rounding. An FP32 add with a tiny result is
always exact, so only multiplies can raise underflow. Elements past
``cols`` and the GELU cases ``|x| >= 8`` raise no flag.

``flag_mode`` decides what happens to the flags:

===== ======== ===========================================================
Value Mode     Effect
===== ======== ===========================================================
0     ignore   The flags are dropped
1     sticky   The flags are ORed into the job's completion record
2     trap     As sticky, and when invalid or overflow is set the
               descriptor retires with ``ERR_FP_TRAP``, which aborts the job
===== ======== ===========================================================

A trapping descriptor still writes all of its results before it retires.

Legality
~~~~~~~~

The command processor checks every VEC and QUANT when it is decoded. The
first rule of these tables that fails gives the error code. Fields of a
VEC operation that is not enabled are ignored and not checked.

================= ========================================================
Error             VEC rule that fails
================= ========================================================
``ERR_RESERVED``  A reserved field is not 0
``ERR_FIELD``     ``rows`` or ``cols`` is 0; ReLU and GELU are both
                  enabled; ``rowscale`` is 3; ``flag_mode`` is 3; ``rows`` is above 1 and
                  ``dst_pitch`` is below ``4 * cols``; a byte read or
                  written lies at or above the scratchpad size
``ERR_ALIGN``     ``src_addr``, ``dst_addr``, ``src_pitch`` or
                  ``dst_pitch`` is not a multiple of 32, or, for an enabled
                  operation, ``scale_addr``, ``bias_addr``, ``res_addr``
                  or ``res_pitch`` is not, or ``rowscale`` is 1 or 2 and
                  ``stats_addr`` is not
================= ========================================================

================= ========================================================
Error             QUANT rule that fails
================= ========================================================
``ERR_RESERVED``  A reserved field is not 0
``ERR_TRAINING``  ``axis`` or ``round`` is 1 in the inference build
``ERR_FORMAT``    ``fmt`` is 6 or above
``ERR_FIELD``     ``rows`` or ``cols`` is 0; ``flag_mode`` is 3; there is
                  more than one element row and ``dst_pitch`` is below
                  ``nb * block_bytes`` or ``scale_pitch`` is below ``nb``;
                  a byte read or written lies at or above the scratchpad
                  size
``ERR_ALIGN``     ``src_addr``, ``src_pitch``, ``dst_addr`` or
                  ``dst_pitch`` is not a multiple of 32
================= ========================================================

For QUANT, the element rows and ``nb`` are those of the result: ``rows``
rows of ``ceil(cols / 32)`` blocks for ``axis`` 0, and ``cols`` rows of
``ceil(rows / 32)`` blocks for ``axis`` 1.

The read footprint of a VEC is the union of the source, residual, scale,
bias and row-scale ranges of its enabled operations (the row-scale range is
the ``4 * rows`` bytes of its vector), and its write footprint is the
destination range. The read footprint of a QUANT is the source range, and
its write footprint is the union of the element and scale ranges. Each
range runs from the first byte of the first row to the last byte of the
last row.

The destination of a VEC can be its source or its residual exactly (same
address and pitch), because every element is read before it is written.
Any other overlap between a range that a descriptor writes and one that it
reads gives undefined results.

Rate
~~~~

A VEC takes one cycle per row of a 16-column stripe, plus two cycles per
stripe to read the scale and bias words. With ``rowscale`` the engine reads
the row factors of each stripe ahead of its rows, up to eight factor words
(64 rows) ahead, on the read ports that the source and residual words leave
free. A factor read is held back while its bank (see the scratchpad's
address map) is one that the engine's own reads and writes are about to use,
because a factor word that wins a bank from a source word delays the row
stream. A row waits only for a factor word that has not been requested yet.
Without a residual add two ports are left for the factor reads, so no row
waits. With a residual add every port carries source and residual words,
and a row that needs a factor word not yet requested leaves the ports to up
to four factor reads for one cycle, once per 32 rows of each stripe when all
four are read. A row takes 25 cycles from the datapath's input register to
its writes (29 with ``rowscale``): four for each multiply, five for each add
and ten for the activation, which is a polynomial followed by a multiply.
Every stage takes a new row each cycle. A row without the row scale that
follows rows with it closely, while they are still in the row-scale
multiply, takes the 29-cycle path too, so that rows leave in order. A QUANT with ``axis`` 0 takes one cycle per 16 elements of
the padded rows. The engine keeps 16 reads in flight on each read port, so
both rates hold, and the row scale costs no more than the cycles above,
while the scratchpad grants the engine's ports every cycle and returns read
data within about 12 cycles.

In the scratchpad a VEC's reads meet its own destination writes. When
nothing waits, the writes follow the reads by about 34 rows (38 with the row
scale), and where a row's source or residual word and a word being written
share a bank, one of them waits a cycle. A read that waits costs the row
stream a cycle. That lost cycle, like the row scale's cycle of factor reads,
brings the reads one row nearer the writes until the gap reaches the write
ports about 40 cycles later, and a write that waits holds the writes one row
further back until the write FIFO drains. Whether reads and writes meet at
the distances that follow depends on where the source, residual and
destination lie, and much less on where the statistics lie. The row scale's
cost in the banks is therefore set mainly by the placement of the source,
residual and destination. It can exceed the cycles above, and it can be
smaller, or negative, where the VEC without the row scale already loses
cycles in the banks.

The bank map repeats every 32 KiB, so the 1,024 placements of the
statistics at 32-byte steps in one 32 KiB span are every placement that the
banks tell apart. The table gives, for one VEC, what the row scale costs at
every placement of the statistics: the cycles from issue to retirement with
the row scale less those without it. The VEC is 256 x 64 with ReLU (source
0x10000, residual 0x20080, destination 0x70100, every pitch 256 bytes), at
the top level with the shipped scratchpad, started on an idle engine with
no other engine running.

=================== ================== ====================================
VEC                 Without row scale  Row-scale cost
=================== ================== ====================================
With residual add   1,100 cycles       68 to 151 cycles (alpha or recip),
                                       2.1 to 4.7 per 32 rows of a stripe
Without residual    1,141 cycles       -61 to +32 cycles (recip)
=================== ================== ====================================

A QUANT with ``axis`` 1 reads the source in tiles of 32 rows by 8 columns
(one word per row), two rows per cycle on two read ports, into one of two
tile buffers. While one tile fills, the other hands its columns to the
quantizer, one half block of 16 rows per cycle. A tile therefore takes 16
cycles to read and two cycles per column that it holds, so the rate is 16
elements per cycle (one block every two cycles) when ``cols`` is a multiple
of 8. A tile with fewer columns, at the right edge of the matrix, still
takes 16 cycles. Rows past ``rows`` in the last block of a column are not
read, but they take their cycle in the tile like any other row.

A chain of descriptors loses one cycle at each boundary. A descriptor's
writes can go out while the one before it still waits for its write
completions, because each write port counts its completions in the order it
accepted the writes. A QUANT that follows a VEC waits until the VEC's last
row has passed 16 of its 25 stages (20 of 29 through the row scale), and a
VEC that follows a column-axis QUANT waits until the tile buffers have
drained. The results of the two datapaths therefore reach the write ports in
descriptor order.

A SOFTMAX has the engine to itself. It starts once the VEC and QUANT
descriptors before it have left the read sequencer and both datapaths, and
a VEC or QUANT after it starts once it has handed its last result and
statistics word to the write ports. A boundary next to a SOFTMAX therefore
costs the read latency and the depth of the datapath that drains. In the
unit testbench, with every port ready, the next descriptor is issued about
23 cycles after the last read group of a QUANT, 38 after that of a VEC and
39 after that of a SOFTMAX. The writes of one descriptor can still wait for
their completions while the next one reads.

The table gives the cycles from the first issue to the last retirement in
the unit testbench, with every port ready, read data back in 6 to 10 cycles
and writes counted 3 to 7 cycles after they are taken (5 to 9 for a partial
write).

=========================================== ====== =======
Descriptors                                 Cycles Ideal
=========================================== ====== =======
QUANT 32 x 512 to E4M3, ``axis`` 0          1,054  1,024
QUANT 64 x 256 to E4M3, ``axis`` 1          1,072  1,024
QUANT 256 x 64 to E3M2, ``axis`` 1          1,072  1,024
QUANT 512 x 32 to E4M3, ``axis`` 1          1,074  1,024
VEC 64 x 128 with scale, bias and residual  567    528
VEC 64 x 128 with scale, bias, ``rowscale`` 572    528
As above, with a residual add               587    544
16 QUANTs of 4 x 64 to E4M3                 305    256
16 VECs of 16 x 16 with residual            318    256
8 QUANTs and 8 VECs as above, in turn       417    256
=========================================== ====== =======
