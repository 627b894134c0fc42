Array
-----

The array engine runs the array queue: GEMM, CONV and DWCONV. It is an
output-stationary grid of ``ROWS`` by ``COLS`` PEs
(16 by 8) fed by 16 A operand lanes and 8 B operand lanes. Each lane has its
own address generator and FIFOs. A B lane reads through one scratchpad port
and an A lane through two (see `Lane ports`_). The engine computes one
output tile of 16 rows by 8 columns at a time and runs the whole K loop for
it before the tile is drained to the scratchpad. While one tile accumulates
in a PE's active buffer, the previous tile is drained from the other buffer
and, for ``acc=load``, the next tile's partial sums are reloaded into it.

GEMM operands
~~~~~~~~~~~~~

A GEMM computes C[M][N] from A[M][K] and B[N][K]. Both operands are stored
row by row with K contiguous. Row ``m`` of A starts at ``a_addr + m *
a_pitch`` and row ``n`` of B at ``b_addr + n * b_pitch``. A row of an MX
operand is a run of ``ceil(K / 32)`` blocks of 32 elements, packed without
gaps, so block ``j`` of a row starts at byte ``j * block_bytes`` of the row.
With ``sparse`` set, the elements of B are stored compressed as `Sparsity`_
specifies, and the rules of this section apply to A and to the scales of
both operands.

======================= ============== ============= ====================
Format                  Element bits   Block bytes   Scale
======================= ============== ============= ====================
MXINT8                  8              32            E8M0, one per block
MXFP8 E5M2, E4M3        8              32            E8M0, one per block
MXFP6 E3M2, E2M3        6              24            E8M0, one per block
MXFP4 E2M1              4              16            E8M0, one per block
BF16 (training build)   16             8 per 4       none
======================= ============== ============= ====================

Element ``e`` of a block occupies bits ``[e * w + w - 1 : e * w]`` of the
block read as a little-endian bit string, where ``w`` is the element width.
An FP6 block therefore fills 24 bytes exactly, and an FP6 block can straddle
two 32-byte words. A BF16 row holds ``K`` elements of 2 bytes, in groups of
4 that each form one K-step.

The last block of a row is always read whole. Its elements at and past
``K`` (and, for BF16, the elements past ``K`` in the last group of 4) are
replaced by zero before they reach the PEs, whatever the scratchpad holds
there. The scale of that block is used as stored.

The scales of A are a separate byte tensor. The scale of block ``j`` of row
``m`` is the byte at ``a_scale_addr + m * a_scale_pitch + j``, and likewise
for B with ``b_scale_addr`` and ``b_scale_pitch``. Scale addresses and
pitches can have any byte alignment. BF16 operands have no scales, and the
scale fields are ignored for them.

A lane reads whole 32-byte words. A row of an operand is read from its
first word up to the word that holds the last byte of its last block, so
the bytes read per row are ``32 * ceil(ceil(K / 32) * block_bytes / 32)``
(for BF16, ``32 * ceil(8 * ceil(K / 4) / 32)``). Bytes read that hold no
element are ignored.

Lane ports
~~~~~~~~~~

An A lane reads through two scratchpad ports. It splits the words of each
row between them by their position in the row: the words at even positions,
counting the first word read as 0, go to its first port, and the words at
odd positions and every scale word go to its second port. Each port keeps
its own FIFO of 8 words, and the lane takes the words of a row alternately
from the two FIFOs, so the blocks leave the lane in row order. The ports
issue independently, so a stall on one port holds back only that port's
reads until its FIFO is full. A B lane reads its words and scales through
its one port, with a FIFO of 12 words, and for a sparse descriptor also its
index words, with a FIFO of 4.

A lane keeps the address of the last scale word it took and a copy of that
word. When the next scale word it needs has the same address, the lane
takes the copy and makes no read. Consecutive taps of a convolution lane
mostly need the same word, because the scales of neighbouring pixels and of
a weight row's taps are stored next to each other. The first scale word of
a descriptor is always read, so a scale byte that another queue rewrites
between two descriptors is seen by the later one. Within a descriptor the
kept copy is used, so a GEMM, CONV or DWCONV whose results range overlaps
one of its own scale ranges gives undefined results.

Sparse operands
~~~~~~~~~~~~~~~

With ``sparse`` set, a GEMM or CONV reads its B operand in the compressed
2:4 layout, while A is read as for a dense descriptor. Each sparse K-step
carries the A elements of the dense K-steps it replaces (two, or one for
E2M1 x E2M1), and the issue stage marks it with ``sparse`` in the step's
control. An A row also carries
one flag per position of the step, which the issue stage sets where the
element is a NaN or an Inf (an E5M2 exponent of all ones, or an E4M3
magnitude of ``0x7F``). The other formats have no such elements and their
flags are 0, as are the flags and ``elems_hi`` of every dense step.

============================== ======== ========================== ====================
Format pair                    K-steps  A row per K-step           B column per K-step
                               per
                               block
============================== ======== ========================== ====================
Two MX floating-point formats  1        The block's elements 0 to  The block's 16 stored
                                        15 in ``elems``, 16 to 31  values and its 32
                                        in ``elems_hi``            index bits
E2M1 x E2M1                    1        The block's 32 elements    The same
                                        in ``elems``
MXINT8 x MXINT8                4        Elements ``8s`` to         Stored values ``4s``
                                        ``8s + 3`` in ``elems``,   to ``4s + 3`` and
                                        ``8s + 4`` to ``8s + 7``   their index bits, in
                                        in ``elems_hi``            bits 7 to 0
============================== ======== ========================== ====================

Here ``s`` is the K-step within the block. The stored values take the
places of the first values of a dense B K-step of the same pair.

A B lane reads three streams through its one port: the stored values, the
index words and the scales. The lane reads a compressed row from its first
word to the word that holds the last byte of its last block, and the index
row of column ``n`` from ``idx_addr + n * idx_pitch`` in ``ceil(blocks /
8)`` words. Scale reads go first, then index reads, then value reads, and
the scale and index words of a later tile wait for cycles without a value
read. In a sparse CONV the B lanes read the whole compressed weight row of
a tile as one run of ``taps * ceil(C / 32)`` blocks, while the A lanes still
read one input pixel per tap.

A stored value whose position is at or past ``K``, or at or past ``C`` in
the last block of a CONV tap, is replaced by zero before it reaches the
PEs, whatever the scratchpad holds. The index bits are passed on as stored.

Transposed operands
~~~~~~~~~~~~~~~~~~~

In the training build a GEMM can read a BF16 operand that is stored
transposed, as a backward pass needs it. With ``trans_a`` set, A is stored
[K][M] and element A[m][k] is the BF16 value at ``a_addr + k * a_pitch + 2 *
m``, so ``a_pitch`` is the distance between stored rows. ``trans_b`` does
the same for B with ``b_addr``, ``b_pitch`` and N. Only BF16 operands can be
transposed, and CONV and DWCONV have no transpose.

Each stored row ``k`` below K is read in whole words from its first word up
to the word that holds element M-1 (N-1 for B), which is ``32 * ceil(2 * M /
32)`` bytes per stored row. Stored rows at and past K are never read, and the
elements past K in the last K-step are zero, as for an untransposed
operand. Elements at and past M (N) that share a word with a tile's
elements are read and ignored.

A transposed operand does not pass through the lanes. Each side has a
transpose stage, which only the training build contains. The A stage has
one reader per A lane, and reader ``r`` reads the stored rows ``k`` with ``k
mod 16 = r`` through the first scratchpad port of lane ``r``. A lane lends that port
whenever it has no read of its own, and during a transposed tile it has
none. The B stage works the same way with 8 readers on the B lanes' ports.
One stored row gives one word per tile: for the stripe of A that starts at
row ``m0``, word ``(a_addr + k * a_pitch + 2 * m0) / 32`` holds the 16
elements of stored row ``k``. The 8 columns of a B tile fill half a word,
and the B stage keeps that half. The stage collects the words of stored
rows ``4b`` to ``4b + 3`` from four readers and hands every lane the four
elements of its own row or column as K-step ``b``, one K-step per cycle.
The first K-step of a tile waits until every reader holds its words of the
tile's first 24 stored rows (the first 6 K-steps), or receives the last of
them in that cycle. A tile with fewer stored rows waits for all of them.
Each reader sends its first read in the cycle its tile arrives, as a lane
does. A B reader must then deliver one word every two cycles, so a reader
that started with only its words of the first 4 K-steps could run dry a
few K-steps into the tile when a run of stalls on its port follows its
first reads. The two further K-steps give it time to catch up.

The wait costs start latency. A reader takes one read per cycle while its
port is ready and its words return in order, one per cycle. The wait
therefore ends on the third word of each B reader and the second word of A
readers 0 to 7, at most two cycles after an untransposed lane receives the
first word that it starts on. Later tiles find their words already read
ahead. With the shipped 16 by 8 array, a transposed GEMM whose reads are
not held back by ready takes at most 2 cycles more from issue to retirement
than the same GEMM untransposed.

================================ =========================================
Buffer                           Size
================================ =========================================
Words per reader, in flight or   8 of 256 bits for A, 16 of 128 bits
waiting                          for B
K-step assembly register         4 words
Tiles queued per stage           8, the same as the lanes
================================ =========================================

A transposed side therefore reads 4 words per cycle. Each A lane port
carries one read every four cycles, the load of an untransposed BF16
operand, and each B lane port one read every two cycles. A read that waits
for ready holds back the reads behind it on its port, and a B port, which
is twice as busy, takes twice as long to catch up after a run of stalls,
so a B reader holds 16 words against 8 for an A reader. Each side requests
16 consecutive stored rows in every four cycles, and each bank serves one of
them per cycle. Stored row ``k`` of a tile is word ``w0 + k * P``, where
``P`` is the pitch in words, so the pitch decides how these rows spread over
the banks of `Scratchpad`_. The table gives the largest number of 16
consecutive stored rows that share a bank, over every start address, and
the rate that this bounds.

================================ ============= ===========================
Pitch of the stored rows         Rows in one   Rate bound from the banks
                                 bank, of 16
================================ ============= ===========================
64 B to 2 KiB, a power of two    1             full
32 B, 4 KiB                      2             full
8 KiB                            4             full for one side alone
16 KiB                           8             half
992 B, 1,056 B, 1,984 B,         16            a quarter
2,112 B, 32 KiB
================================ ============= ===========================

Of the 1,024 pitches from 32 bytes to 32 KiB, 392 put at most 2 of 16 rows
in one bank, 954 at most 4, and 9 put all 16 in one bank. Pad the pitch of
a tensor that is read transposed to a power of two, or to another value
with at most 2 rows in one bank, because the reads of A and B share the
banks when both operands are transposed.

In a reduced build with ``L`` lanes on a side and ``L`` below 4, that side's
stage reads at most ``L`` words per cycle, so a transposed operand there runs
at no more than ``L / 4`` of the full rate. With ``L`` below 8 each reader
waits for ``ceil(24 / L)`` words before the first K-step, so the start takes
longer than in the shipped array.

GEMM result
~~~~~~~~~~~

C[m][n] is an FP32 value at ``out_addr + m * out_pitch + 4 * n``. The array
writes each row of a tile as one 32-byte word, with the byte mask covering
only the columns below ``N``, so bytes past column ``N - 1`` of a row are
never written. C rows at and past ``M`` are never written either.

With ``acc=zero`` each result is the dot product of row ``m`` of A and row
``n`` of B computed as `Numerics`_ specifies, with both accumulation phases
starting at +0. With ``acc=load`` the array first reads C[m][n] from the
same address and uses it as the initial value of accumulation phase 0, so a
GEMM over a K range can continue the sum of an earlier GEMM over the
previous K range. The partial sums are read before any result of the tile
is written, so ``out_addr`` is both the source of the partial sums and the
destination of the results.

Result stores to system memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the training build a GEMM, CONV or DWCONV with ``out_kind`` 1 stores its
results to system memory instead of the scratchpad. C[m][n] of a GEMM is
then the FP32 value at ``out_mem_addr + m * out_pitch + 4 * n``, and the
result of output pixel ``p`` and channel ``o`` of a convolution is the FP32
value at ``out_mem_addr + p * out_pitch + 4 * o``. Each row of a tile (the
up to 8 results of one C row or output pixel) is one AXI burst of a single
64-byte beat on write ID 33, whose address is the row's first byte and whose
WSTRB covers exactly its columns. Rows are stored in the order of the tile
walk. With ``acc=load`` the partial sums are still read from ``out_addr`` in
the scratchpad, with the same ``out_pitch``.

The drain keeps up to 512 stores outstanding. Since it reads at most one
row per cycle, this covers the 400-cycle write latency of the
specification's system memory with room for the interconnect. A long GEMM
or CONV therefore keeps the array as busy with ``out_kind`` 1 as with
``out_kind`` 0. The engine's testbench measured E4M3 GEMMs of 8 tiles per
stripe against a scratchpad model without stalls and a memory model that
answers every store 400 cycles after it takes it, counting busy cycles as
`array rate`_ does:

====== ====== =========== =========== =========== ==================
K      Tiles  K-steps     Busy,       Busy,       Most stores in
              per tile    out_kind 0  out_kind 1  flight
====== ====== =========== =========== =========== ==================
448    64     28          100%        100%        232
1,024  32     64          100%        100%        112
64     64     4           15.0%       15.0%       240
====== ====== =========== =========== =========== ==================

With 4 K-steps per tile both runs are bound by the drain, at 0.6 rows per
cycle. From issue to retirement each run with ``out_kind`` 1 took 397 or
398 cycles longer, the latency of its last stores.

To report the first failing store, the drain keeps the address of every
store in flight in a table of 32 runs. A run holds a start address, a step
below 1 MiB and a count, so the rows of one tile, which lie ``out_pitch``
apart, take one entry, and a run ends where the next row does not continue
its step. A store waits while 30 runs are in the table. A run enters the
table three cycles after its first store stops waiting (two cycles before
that store's AW handshake at the earliest) and leaves it four cycles after
the B handshake of its last store, or one cycle after a newer run enters if
that is later. With tiles of 16 rows that allows about 480 stores in
flight, and with fewer rows per tile proportionally fewer. The address of
a failing store is known six cycles after the B handshake of its error
response at the AXI port. A descriptor whose last store fails therefore
retires four cycles later than one without a store error, and one whose
failing store comes earlier retires at most four cycles later.

The descriptor retires once the B responses of all its stores have arrived.
A store that gets SLVERR or DECERR does not stop it. It retires with
``ERR_OUT_WR_SLVERR`` or ``ERR_OUT_WR_DECERR`` and, as the faulting
address, the address of the first failing burst in store order, and the
command processor then aborts the job.

Legality
~~~~~~~~

The command processor checks every GEMM when it is decoded. The first rule
of this table that fails gives the error code.

================= ========================================================
Error             Rule that fails
================= ========================================================
``ERR_RESERVED``  A reserved field is not 0
``ERR_TRAINING``  ``out_kind`` is 1, either format is BF16, or
                  ``trans_a`` or ``trans_b`` is set, in the inference
                  build
``ERR_FORMAT``    A format code is 7 or above; MXINT8 is paired with
                  anything but MXINT8; BF16 is paired with anything but
                  BF16; ``trans_a`` is set and ``fmt_a`` is not BF16, or
                  ``trans_b`` is set and ``fmt_b`` is not BF16; ``sparse``
                  is set and either format is BF16 or ``trans_a`` or
                  ``trans_b`` is set
``ERR_FIELD``     ``m``, ``n`` or ``k`` is 0; ``panel`` is 0; ``M`` is
                  above 1 and ``out_pitch`` is below ``4 * N``; ``sparse``
                  is set, ``N`` is above 1 and ``b_pitch`` is below the
                  compressed row, ``ceil(K / 32) * cb``; a byte read
                  or written in the scratchpad (the rows of A and B as
                  read, the scale bytes, the index rows when ``sparse`` is
                  set, and C) lies at or above the scratchpad size; for
                  ``out_kind`` 1, the last byte of C lies at or above 2^64
``ERR_ALIGN``     ``a_addr``, ``b_addr``, ``out_addr``, ``a_pitch``,
                  ``b_pitch`` or ``out_pitch`` is not a multiple of 32;
                  ``out_kind`` is 1 and ``out_mem_addr`` is not;
                  ``sparse`` is set and ``idx_addr`` or ``idx_pitch`` is
                  not
================= ========================================================

Here ``cb`` is the compressed block size of `Compressed B rows`_. A
transposed operand must be BF16, so a sparse descriptor with ``trans_a`` or
``trans_b`` set also breaks the BF16 rule. Its code is ``ERR_TRAINING`` in
the inference build and ``ERR_FORMAT`` in the training build.

With ``sparse`` set, the rows of B as read are the compressed rows, from
``b_addr`` to ``b_addr + (N - 1) * b_pitch + 32 * ceil(ceil(K / 32) * cb /
32) - 1``. The index rows are the ``4 * ceil(K / 32)`` bytes at ``idx_addr
+ n * idx_pitch`` for every row ``n`` of B, so the index range runs from
``idx_addr`` to ``idx_addr + (N - 1) * idx_pitch + 4 * ceil(K / 32) - 1``.

The formats MXFP8 E5M2 and E4M3, MXFP6 E3M2 and E2M3, and MXFP4 E2M1 can be
paired in any combination, including mixed ones such as E4M3 against E2M3.

A transposed operand (training build) is read as ``K`` stored rows of
``32 * ceil(2 * M / 32)`` bytes for A, or ``32 * ceil(2 * N / 32)`` for B,
so its rows as read run from ``a_addr`` to ``a_addr + (K - 1) * a_pitch +
32 * ceil(2 * M / 32) - 1`` (likewise for B). The scratchpad rule of
``ERR_FIELD`` applies to that range.

Every pitch that is a multiple of 32 is legal for a transposed operand,
including 0 and pitches shorter than a stored row, so stored rows can
coincide or overlap. Each element is still read from the bytes at its own
address, A[m][k] at ``a_addr + k * a_pitch + 2 * m`` (likewise for B). With
a pitch of 0 every stored row reads the same bytes, so A[m][k] is the same
for every k, and overlapping stored rows read their shared bytes for each
row that covers them.

The GEMM footprint that the command processor compares is the union of the
A and B rows as read (for a transposed operand, the range above), both
scale ranges, the index range when ``sparse`` is set and, for
``acc=load``, the C range in the scratchpad on the read side, and the C
range on the write side, in the scratchpad or, for ``out_kind`` 1, in
system memory. Each range runs from the first byte of
the first row to the last byte of the last row.

Tile walk
~~~~~~~~~

The output is cut into tiles of 16 rows (a stripe) by 8 columns. A panel is
``panel`` consecutive stripes. The array runs the tiles in this order:

.. code-block:: text

   for each panel of stripes, top to bottom
     for each 8-column tile of C, left to right
       for each stripe of the panel, top to bottom
         run the tile over the whole of K

B rows therefore stream once for each panel, and A rows are needed one
panel at a time, which lets the DMA load the next panel while the current
one runs. Operands are read afresh for every tile. The walk does not change
the results, only the order in which C rows are written and the traffic.

Rows of a tile at and past ``M`` and columns at and past ``N`` read no
operand data, feed zeros to their PEs and write nothing.

Convolution
~~~~~~~~~~~

CONV runs as a GEMM whose A rows are built on the fly from the input
feature map (implicit im2col). Output pixel ``p = oy * out_w + ox`` is row
``p`` of the GEMM, output channel ``o`` is column ``o``, and K runs over the
kernel taps in the order ``(ky, kx)`` and, within each tap, over the input
channels in whole blocks of 32. A tap contributes ``ceil(C / 32)`` blocks,
where ``C`` is ``c_in``, and channels at and past ``C`` in its last block
are replaced by zero in both operands. No block therefore holds channels of
two pixels. A BF16 block of 32 channels takes 64 bytes and enters the array
as 8 K-steps of 4 channels, so a BF16 tap takes ``8 * ceil(C / 32)``
K-steps.

The input is stored NHWC. Pixel (``y``, ``x``) starts at ``ifm_addr + (y *
in_w + x) * pixel_pitch`` and holds its channels as blocks, packed like a
GEMM row. The scale of block ``j`` of that pixel is the byte at
``ifm_scale_addr + (y * in_w + x) * ifm_scale_pitch + j``. A lane reads the
pixel from its first word up to the word that holds its last block.

The weights of output channel ``o`` start at ``w_addr + o * w_pitch``. Tap
``t = ky * kw + kx`` of that row starts at byte ``t * tap_bytes``, where
``tap_bytes`` is the pixel's read length, ``32 * ceil(ceil(C / 32) *
block_bytes / 32)`` for the weight format, and holds the tap's channel
blocks like an input pixel. The scale of block ``j`` of tap ``t`` is the
byte at ``w_scale_addr + o * w_scale_pitch + t * ceil(C / 32) + j``.

Input row ``oy * stride - pad + ky`` and column ``ox * stride - pad + kx``
feed output pixel (``oy``, ``ox``) through tap (``ky``, ``kx``). When that
position is outside the input, the tap's A blocks hold zero elements with
the scale 0x00, and nothing is read. A zero element times an Inf or NaN
weight still gives NaN, as `Numerics`_ specifies. The result of output
pixel ``p`` and channel ``o`` is an FP32 value at ``out_addr + p *
out_pitch + 4 * o``, or in system memory for ``out_kind`` 1, and
``acc=load`` reads it from ``out_addr`` first, as for GEMM.

The output pixels are cut into stripes of 16 and the output channels into
tiles of 8. The array runs every channel tile of a stripe before the next
stripe.

DWCONV applies one kernel per channel. ``c_out`` must equal ``c_in``. The
input is laid out as for CONV. The weights are stored tap by tap, so tap
``t`` holds the weights of every channel at ``w_addr + t * w_pitch``, in
blocks packed like an input pixel, and the scale of block ``j`` of tap
``t`` is the byte at ``w_scale_addr + t * w_scale_pitch + j``. A tile is 16
output pixels by 8 consecutive channels that start at a multiple of 8. Each
tap is one K-step, in which PE (``i``, ``j``) multiplies channel ``j`` of
pixel ``i`` by the same channel of the tap's weights, with the scales of
both blocks. Every product is a block of its own, and block ``t`` is the
product of tap ``t``. A tap outside the input has zero A elements, as for
CONV. For BF16 a lane reads the tile's 8 channels as the 16 bytes at byte
``2 * c0`` of the pixel or tap, where ``c0`` is the tile's first channel,
and there are no scales. The result of output pixel ``p`` and channel
``c`` is at ``out_addr + p * out_pitch + 4 * c``, or in system memory for
``out_kind`` 1.

The command processor checks CONV and DWCONV like GEMM, with these rules:

================= ========================================================
Error             Rule that fails
================= ========================================================
``ERR_RESERVED``  A reserved field is not 0
``ERR_TRAINING``  ``out_kind`` is 1, or either format is BF16, in the
                  inference build
``ERR_FORMAT``    The format pair is refused, as for GEMM, or ``sparse``
                  is set and either format is BF16
``ERR_FIELD``     ``stride_m1`` is above 3; ``kernel_h_m1`` or
                  ``kernel_w_m1`` is 7; ``c_in``, ``c_out``, ``in_h``,
                  ``in_w``, ``out_h`` or ``out_w`` is 0; a DWCONV's
                  ``c_out`` differs from ``c_in``; a DWCONV has ``sparse``
                  set; there is more than one output pixel and
                  ``out_pitch`` is below 4 times the output channels;
                  ``sparse`` is set, ``c_out`` is above 1 and ``w_pitch``
                  is below the compressed row, ``taps * ceil(C / 32) *
                  cb``; a byte read or written in the scratchpad lies at or
                  above the scratchpad size; for ``out_kind`` 1, the last
                  byte of the output lies at or above 2^64
``ERR_ALIGN``     ``ifm_addr``, ``w_addr``, ``out_addr``, ``pixel_pitch``,
                  ``w_pitch`` or ``out_pitch`` is not a multiple of 32;
                  ``out_kind`` is 1 and ``out_mem_addr`` is not;
                  ``sparse`` is set and ``idx_addr`` or ``idx_pitch`` is
                  not
================= ========================================================

The scratchpad rule of ``ERR_FIELD`` counts the input pixels that some
output uses and no others. Along the rows, the highest input row read is the
largest ``oy * stride - pad + ky`` below ``in_h``. When the output does not
reach past the input, that is ``(out_h - 1) * stride - pad + kernel_h - 1``.
When it does, it is ``in_h - 1``, unless the stride is larger than the
kernel and ``r = (in_h - 1 + pad) mod stride`` is ``kernel_h`` or more, in
which case it is ``in_h - 1 - (r - kernel_h + 1)``. Columns follow the same
rule with ``in_w``, ``out_w`` and ``kernel_w``. When no row or no column is
read, neither the pixels nor their scales are. With ``P`` the highest row
read times ``in_w`` plus the highest column read, the ranges of a CONV or
DWCONV run from their base address to these last bytes:

==================== ==========================================================
Range                Last byte
==================== ==========================================================
Input pixels         ``ifm_addr + P * pixel_pitch + pixel_bytes - 1``
Input scales         ``ifm_scale_addr + P * ifm_scale_pitch + ceil(C / 32) - 1``
                     (not read for BF16)
CONV weights         ``w_addr + (c_out - 1) * w_pitch + taps * tap_bytes - 1``
CONV weight scales   ``w_scale_addr + (c_out - 1) * w_scale_pitch + taps *
                     ceil(C / 32) - 1`` (not read for BF16)
DWCONV weights       ``w_addr + (taps - 1) * w_pitch + tap_bytes - 1``
DWCONV weight scales ``w_scale_addr + (taps - 1) * w_scale_pitch + ceil(C /
                     32) - 1`` (not read for BF16)
Sparse CONV weights  ``w_addr + (c_out - 1) * w_pitch + 32 * ceil(taps *
                     ceil(C / 32) * cb / 32) - 1``, in place of the CONV
                     weights
Indices (sparse)     ``idx_addr + (c_out - 1) * idx_pitch + 4 * taps *
                     ceil(C / 32) - 1``
Results              ``out_addr + (out_h * out_w - 1) * out_pitch + 4 * K - 1``
==================== ==========================================================

Here ``C`` is ``c_in``, ``K`` is ``c_out`` for CONV and ``c_in`` for
DWCONV, ``taps`` is ``kernel_h * kernel_w``, and ``pixel_bytes`` and
``tap_bytes`` are the read lengths of a pixel in ``fmt_a`` and of a tap in
``fmt_b``. The results range is read for ``acc=load`` and written for
``out_kind`` 0. With ``out_kind`` 1 the output goes to system memory,
where its last byte is
``out_mem_addr + (out_h * out_w - 1) * out_pitch + 4 * K - 1``.

The CONV and DWCONV footprint that the command processor compares is the
bounding range of the ranges read in the scratchpad on the read side, and
the results range on the write side, in the scratchpad or, for ``out_kind``
1, in system memory.

.. _array rate:

Rate
~~~~

Each K-step is one cycle of the array. The products that a PE takes per
K-step, and so the number of K-steps in one 32-element block, follow from
the format pair:

============================== ========= ============ ===============
Format pair                    Products  K-steps per  MACs per cycle
                               per PE    block        (16 x 8 array)
============================== ========= ============ ===============
MXINT8 x MXINT8                4         8            512
Two MX floating-point formats  16        2            2,048
E2M1 x E2M1                    32        1            4,096
BF16 x BF16 (training)         4         1 (4 elem.)  512
MXINT8 x MXINT8, sparse        4         4            1,024
Two MX floating-point formats, 16        1            4,096
sparse (E2M1 x E2M1 included)
============================== ========= ============ ===============

The MACs of a sparse row are dense-equivalent: a sparse K-step covers
twice the K positions of its products.

The first K-step of a block starts only when every lane holds the whole
block and its scale, and the K-steps of one block enter the array in
consecutive cycles. A lane that is late therefore costs whole blocks, never
half a block. Tiles of different descriptors and different modes follow
each other without a gap when the next descriptor has been issued to the
engine in time.

A tile that starts while the array has nothing queued waits longer. Its
first K-step also waits until every lane has, beyond the block it is
unpacking, three more words of its row in its FIFOs, or has received every
word of the tiles it has queued. That is about six K-steps, one read's
round trip through the scratchpad. MXINT8 and BF16 lanes read at most one
word every four K-steps and skip this wait. The lanes of a new job all
start reading at once and meet on the same banks, and a lane that started
with a single block could fall behind a few tens of K-steps into the job.
Each lane reads the scales of its later tiles only in cycles in which the
port that carries its scales has no data read to make, so that the first
data words of a job are not queued behind them.

Each PE accumulates a tile in one of its two buffers and shows one finished
tile to the drain at a time. A tile that finishes while the PE still shows an
unread tile waits in the other buffer, and the PE shows it one cycle after
the drain has read the older tile's row. A tile's first block therefore
starts only after the drain has read every row of the tile two before it,
which frees that tile's buffer, while its last block does not wait for the
drain. The drain reads one row of 8 results per cycle, so a tile drains in
16 cycles once its last row is final. With ``acc=load`` the reload port
writes the partial sums of the tile after next into each row as soon as the
drain has read that row, so the reload does not add to the drain time.

The reload and the drain each have two scratchpad ports in the engine
class. Each sends a tile's rows in row order, one row per cycle, to its
two ports in turn, starting with the first port after reset. When the port
whose turn it is holds a request that waits for its bank, the row goes to
the other port, so a waiting row holds back only its own port. The rows can therefore complete in any order. The reload keeps
eight rows in flight in numbered slots and writes them into the PEs in row
order. The drain counts the commits of each port on its own, and a
descriptor retires only when both ports have committed its writes. No two
rows of one descriptor share a word, and a later descriptor that writes or
reads the same bytes waits for the earlier one to retire (see
`Retirement and footprints`_), so the order between the two ports does
not change a result.

A tile therefore keeps the array at full rate when it has at least 28
K-steps, in both ``acc`` modes, and with ``acc=zero`` from 26. At 28 K-steps
that is K of at least 128 for MXINT8, 448 for two MX floating-point formats
and 896 for E2M1 against E2M1. Shorter tiles leave bubbles between tiles.

The engine's testbench measured these figures against a scratchpad model
that answers every read after 6 cycles, commits every write after 3 and
never drops ready, on a GEMM of
32 by 16 outputs (four tiles):

============================== ====== =========== ============ ==========
Format pair                    K      K-steps     Busy cycles  MACs per
                                      per tile    of the array cycle [#]_
============================== ====== =========== ============ ==========
MXINT8 x MXINT8                512    128         100%         467
E4M3 x E4M3                    1,024  64          100%         1,697
E4M3 x E2M3                    1,024  64          100%         1,697
E2M1 x E2M1                    2,048  64          100%         3,393
E4M3 x E5M2, ready dropped on  1,024  64          100%         1,670
20% of cycles, reads 6 to 8
cycles
============================== ====== =========== ============ ==========

.. [#] From the cycle the descriptor is issued to the engine to the cycle it
   retires, so the first reads and the last drain are included.

Busy cycles are the K-steps that enter the array between its first and
last K-step, divided by the cycles between them. A sweep of E4M3 GEMMs of
eight tiles measured 98.5% busy at 24 K-steps per tile and 100% from 26
with ``acc=zero``, 95.5% at 24, 98.6% at 26 and 100% from 28 with
``acc=load``, and 16 cycles for every tile's drain. With ``acc=load`` the
reload of the tile after next waits for the drain of each row, which holds
back the shorter tiles.

A sparse K-step also takes one cycle, so a sparse MX floating-point GEMM
covers one block per cycle and a sparse MXINT8 GEMM one block every four.
The testbench measured sparse GEMMs of 32 by 16 outputs (four tiles) with A
rows at their natural pitch, 1 KiB for E4M3 at K = 1,024, against the
scratchpad model above and against a model of the 32 banks. The bank model
has the scratchpad's address map and a two-entry queue on every operand,
reload and drain port, and each bank grants one request per cycle in the
class order of `Scratchpad`_ (Arbitration), with the reload and drain in
the engine class, aged after 16 cycles at the head of their queues. It
joins reads of one word on the A lanes' second ports as the Arbitration
section describes. Reads are answered 5 cycles after their grant and full
writes counted 2 cycles after it. MACs are counted as the dense GEMM on the
decompressed B would count them.

=============== ====== =========== ============ ============ ============
Format pair     K      K-steps     Model        Busy cycles  MACs per
                       per tile                 of the array cycle
=============== ====== =========== ============ ============ ============
E4M3 x E4M3     1,024  32          Ideal        100%         2,834
E4M3 x E4M3     1,024  32          Banks        92.8%        2,533
MXINT8 x MXINT8 512    64          Ideal        100%         846
MXINT8 x MXINT8 512    64          Banks        100%         822
=============== ====== =========== ============ ============ ============

The rate requirements of `Sparsity`_ are measured on GEMMs of 64 by 64
outputs (32 tiles), so that every tile's drain, and with ``acc=load`` its
reload, meets the operand lanes in the banks. A rows are at their natural
pitch, 1 KiB at K = 1,024 and 512 bytes at K = 512, and every result is
checked against the model's dense GEMM on the decompressed B. The E4M3
runs are in ``make test-array_sparse_rate`` (172 s of CPU) and the MXINT8
runs in ``make test-array_sparse_rate_mxint8`` (169 s of CPU).

=============== ====== ======== ====== ====== ======= ========= ============
Format pair     K      K-steps  acc    Model  Busy    Cycles,   Requirement
                       per tile                       issue to
                                                      done
=============== ====== ======== ====== ====== ======= ========= ============
E4M3 x E4M3     1,024  32       zero   Banks  90.7%   1,198     At least 90%
E4M3 x E4M3     1,024  32       load   Banks  88.1%   1,240     At least 90%
E4M3 x E4M3     512    16       zero   Banks  72.7%   769       None
E4M3 x E4M3     512    16       load   Banks  54.3%   1,022     None
E4M3 x E4M3     512    16       zero   Ideal  79.1%   703       None
E4M3 x E4M3     512    16       load   Ideal  73.4%   764       None
MXINT8 x MXINT8 1,024  128      zero   Banks  100%    4,160     At least 95%
MXINT8 x MXINT8 1,024  128      load   Banks  100%    4,174     At least 95%
=============== ====== ======== ====== ====== ======= ========= ============

The E4M3 GEMM at K = 1,024 meets its requirement with ``acc=zero`` and
misses it with ``acc=load``. Without joined reads (``SPM_JOINS=0``, run by
hand) the bank model gave 89.7% and 88.4%, since few of the A lanes' scale
reads meet on one word (21 and 11 joined reads in the two runs with joins).
The reload and drain requests waited 1.5 to 1.9 cycles for a grant on
average and at most 16, and 5 of the 1,536 requests of both runs were
granted aged. At K = 512 a tile of 16 K-steps is shorter than the 26 or 28
of full rate, so the ideal model gives 79.1% with ``acc=zero`` and 73.4%
with ``acc=load``. With the banks they fall to 72.7% and 54.3%, because the
reload and the drain then make two requests for every row of a 16-cycle
tile.

A sparse CONV tile has half the K-steps of the dense one in the MX
floating-point pairs. The testbench ran the CONV of the speedup requirement
in `Sparsity`_ (3x3 E4M3, C = 128, 16 by 16 output pixels, stride 1, pad 1,
``c_out`` of 64, input scales packed at 4 bytes a pixel) dense and sparse on
the same input and decompressed weights, against the 32-bank model
(``make test-array_sparse_conv_speedup``). It took 9,313 cycles from issue
to done dense and 5,121 sparse, 1.82 times as fast, and both results match
the model. Without joined reads in the bank model (``SPM_JOINS=0``, run by
hand) the same CONV took 9,319 and 5,874 cycles, 1.59 times as fast.

A CONV tile has ``kernel_h * kernel_w * ceil(C / 32)`` blocks, and the same
28-step rule applies. A DWCONV tile has one K-step per tap. At every tap
each lane reads the word that holds its pixel's or tap's channels, and a
scale word only when the tap's scales lie in another word than those of the
lane's last tap (see `Lane ports`_). One B lane reads the tap's weights for
all 8 columns through its single port. The 9-step tiles of a 3x3 DWCONV are
bound by the drain, which takes 16 cycles a tile. The cases below must keep
the array at least as busy as their requirement.

Every A lane reads its pixel's scale words on its second port. With packed
input scales (``ifm_scale_pitch`` of ``ceil(C / 32)``, the layout that a
QUANT of the activations writes) the taps of one kernel row fall on
neighbouring pixels, whose scales mostly share a word, and where the 16
lanes of a stripe read a new word in the same cycle they ask one bank for
one or two words, which the bank serves as joined reads. With one 32-byte
word of scales a pixel (``ifm_scale_pitch`` of 32) every tap reads a word of
its own. The scales of a weight row's taps lie side by side, so a B lane of
a CONV reads a new scale word about once every ``32 / ceil(C / 32)`` taps.
The testbench
measured E4M3 convolutions of an 8 by 8 input with stride 1, 16 output
channels for CONV, and packed input scales, against the scratchpad model
above and against the 32-bank model with and without joined reads. Busy
counts as in `array rate`_, and MACs per cycle run from issue to done:

============ ==== ======== ================ ====== ======== ============
Case         C    K-steps  Model            Busy   MACs per Requirement
                  per tile                         cycle
============ ==== ======== ================ ====== ======== ============
CONV 3x3     64   36       Ideal            100%   1,544    100%
CONV 3x3     64   36       Banks, joins     100%   1,524    100%
CONV 3x3     64   36       Banks, no joins  99.7%  1,497    100%
DWCONV 3x3   16   9        Ideal            56.7%  41       37%
DWCONV 3x3   64   9        Banks, joins     53.8%  58       37%
DWCONV 3x3   64   9        Banks, no joins  38.9%  44       37%
DWCONV 7x7   16   49       Ideal            79.4%  85       45%
DWCONV 7x7   64   49       Banks, joins     68.2%  84       45%
DWCONV 7x7   64   49       Banks, no joins  58.4%  72       45%
============ ==== ======== ================ ====== ======== ============

The DWCONV requirements are stated in whole percent and are judged at that
precision. Against the bank model with joined reads all three cases meet
their requirements (``make test-array_conv_bank_rate``). Without joined
reads (``SPM_JOINS=0``, run by hand) the CONV misses full rate by one cycle
(288 K-steps in 289 cycles). The runs against
the ideal model are in ``make test-array_conv_rate``.

Transposed BF16 operands keep the BF16 rate. The testbench ran a BF16 GEMM
of 32 by 16 outputs with K = 1,024 (256 K-steps per tile) untransposed and
with A, B or both transposed. The stored rows of a transposed A were 64
bytes apart and those of a transposed B 32 bytes apart. Each run was made
against three scratchpad models: the one above, the same with ready dropped
on 20% of cycles and reads answered after 6 to 8 cycles, and a model of the
32 banks with the XOR mapping, two-entry port queues, one round-robin grant
per bank and cycle, and reads answered 5 cycles after their grant.

=================== ============== ============ ============== ============
Operands            Model          Busy cycles  MACs per       Untransposed
                                   of the array cycle          busy
=================== ============== ============ ============== ============
A transposed        Ideal          100%         489            100%
B transposed        Ideal          100%         488            100%
Both transposed     Ideal          100%         488            100%
Both transposed     20% stalls     100%         486            100%
Both transposed     Banks          100%         488            100%
=================== ============== ============ ============== ============

The untransposed GEMM gave 489, 487 and 488 MACs per cycle from issue to
done in the three models. The testbench also runs every mode under 20%
stalls on two streams of fixed seeds, 35 and 61. They are the two of 54
streams searched on which a B reader that starts with only its words of
the first 16 stored rows runs dry, and B alone or both transposed were then
99.9% busy (seed 35) and 99.8% busy (seed 61). With the wait for 24 stored
rows every run is 100% busy:

====== ============ ============ ============ ============
Seed   Untransposed A transposed B transposed Both
====== ============ ============ ============ ============
35     100%         100%         100%         100%
61     100%         100%         100%         100%
====== ============ ============ ============ ============

The wait does not bound the stalls that a reader can ride out. A longer
run of stalls on one B port early in a tile can still empty that reader.
The bank table under `Transposed operands`_ comes
from the address mapping, not from a run, and the same pitch rule applies to
the rows of an untransposed operand, whose 16 lanes each read one word every
four K-steps.

Laying out a GEMM job
~~~~~~~~~~~~~~~~~~~~~

The array keeps full rate once its operands are in the scratchpad, so the
utilization of a whole job, counted from its first load request to the B
response of its last store, depends on how the job feeds the array. The
figures below come from the target-4 job (MXFP8 E4M3, M = N = 256, K =
1,024, reads answered after 200 cycles with 10% R stalls, out-of-order
read data).

Operand placement matters little. With 1 KiB row pitches the XOR bank
mapping puts some A and B lanes on one bank at the same K-step, but a lane
needs only one word every two K-steps and its FIFO covers the wait. In
every layout measured (A at address 0, B right after A), the array lost
under 1% of its cycles to a lane that lacked its block while the
descriptor was in the engine. Operand placement is therefore left free.

The DMA is what limits a job. Operand lanes win every bank they request,
so a load runs at about 0.55 beats per cycle while the array streams MXFP8
operands, against 0.9 while the array is idle. Each DMA descriptor also
holds one of the four in-flight places of the DMA queue until it
completes, completions are in order, and a memory that returns bursts out
of order finishes the descriptors in flight at about the same time. A GEMM
starts only after the WAIT for all of its operands has passed. Follow these
rules to keep the array busy:

* Start small. Load one stripe of A (16 rows) and one tile of B (8 rows)
  with their scales first and run the first GEMM on that one tile, so that
  the array starts after 25 KiB instead of a whole panel.
* Grow the first panel as its operands arrive. Let each load add one A
  stripe or a group of B tiles, and follow it with one GEMM over the tiles
  that this load makes computable.
* Stream B once, through a panel at least 8 stripes high. A B tile then
  feeds at least 512 cycles of work while its 8 KiB take about 240 cycles
  to load, which leaves the DMA room for the next panel's A rows.
* Give every GEMM its own C range. The footprint check compares bounding
  ranges, so two GEMMs that write interleaved columns of the same C rows
  run one after the other. A GEMM over a column slice can write a block of
  its own with ``out_pitch`` equal to ``4 * N``, and a DMA store with a
  row stride puts it back in place.
* Place each load a few descriptors ahead of the WAIT that needs it. The
  ring is dispatched in order, so a load placed far behind the GEMMs waits
  for room in the array queue.
* Keep stores behind the last load in the DMA queue, because a store that
  waits for its GEMM holds every descriptor behind it. End the job with
  small GEMMs, so that the last store is short.

The target-4 test follows these rules with a first panel of 8 stripes,
grown one stripe and one or two B tiles at a time, then B in groups of 4
tiles, the other 8 stripes as full-width GEMMs, and the last stripe cut
into four GEMMs of 64 columns. The table compares it with two layouts that
cut the GEMM into equal square pieces. Each row comes from one run of the
job with a testbench monitor on the block issue, outside the regression,
which counted the cycles from the first load request to the first K-step
(start), the cycles without a K-step in between, and the cycles from the
last K-step to the last B response (tail).

================================= ====== ========= ===== ======== ===========
Layout                            Start  Idle      Tail  Cycles   Utilization
                                         inside
================================= ====== ========= ===== ======== ===========
32 x 32 GEMMs, 32-row loads       1,416  3,377     672   38,232   85.7%
64 x 64 GEMMs, 64-row loads       2,583  1,454     1,076 37,880   86.5%
Growing 8-stripe panel            676    2,219     116   35,778   91.6%
================================= ====== ========= ===== ======== ===========

Nearly all of the idle cycles of the growing panel fall in its first 6,000
cycles, while the DMA cannot yet load operands as fast as the array uses
them. The ``top_perf`` test runs the growing panel without the monitor,
and on the current RTL it measured 35,743 cycles (91.7%), with the memory
image matching the reference model. The same job with the memory model's
random stalls drawn from seeds 1 and 7 instead of the test's 112 measured
91.8% and 91.9%.

Retirement, abort and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The array runs its descriptors in issue order and starts the next one while
the tiles of the previous one are still in the array. The BF16 format pair
of the training build runs as a GEMM of one K-step per group of four
elements. A GEMM retires when
the last row of its last tile has been committed to the scratchpad, or with
``out_kind`` 1 when the B responses of all its stores have arrived. The drain
writes the rows of the next descriptor while the writes of earlier ones are
still waiting for their commit or B response, so the array does not wait for
the write latency. Up to four descriptors can wait to retire this way.
While four wait, the last row that the next descriptor stores waits for
the first of them to retire, and the rows behind it wait too. That is the
last output row of its last tile, which is not the array's last row when M
is not a multiple of the array's rows. Descriptors retire in
issue order. After a descriptor retires with a store error, the engine
reports no further descriptor until the abort.

The drain counts the scratchpad writes of each of its two ports and its
stores with 12-bit sequence numbers and keeps, for each waiting
descriptor, the numbers of its last writes on each port and of its last
store. A descriptor can retire once the completed count has reached them,
which the drain decides from the sign of the difference. To keep that sign
exact, the drain stops issuing writes of one kind (scratchpad writes of
both ports together, or stores) once 1,024 of them have been issued after
the oldest waiting descriptor's last writes of that kind, and resumes when
that descriptor retires. A store descriptor waits for at most the write
latency after its last store, and the drain issues at most one write of
each kind per cycle, so the stall happens only when write responses take
longer than about 1,000 cycles. It never happens at the specified
400-cycle latency.

An abort stops the engine at the next block boundary. A tile that has
started is closed with one block of zeros, because a PE needs the end of a
tile to free its buffer, and its rows are read and dropped. The engine
issues no new scratchpad request once the abort is seen, except a request
that was already waiting for ready, which it holds until it is taken. It
waits for the read data of every read in flight, reports no more
descriptors and then raises idle. C rows of an aborted GEMM may have been
written or not.

Reset empties every queue of the engine. The PE buffers keep stale values,
which no later tile uses, because a tile's first K-step sets its buffer.
The engine takes no descriptor in the first cycle after reset. After that
it takes the next descriptor as soon as its tile walk has moved past the
previous one, which can be long before the previous one retires.
