Softmax
-------

SOFTMAX computes a row softmax with online normalization, so that you can
run attention over a long key sequence one key tile at a time. It runs on
the VQ queue and in the VQ engine, like VEC and QUANT, and it is present in
both builds (``BUILD.SOFTMAX`` reads 1). A SOFTMAX reads ``rows`` by
``cols`` FP32 scores, keeps four statistics per row in the scratchpad, and
writes the row's powers of two, optionally normalized, in FP32 or in an MX
element format.

Scores and rows
~~~~~~~~~~~~~~~

Score (``r``, ``c``) is the FP32 word at ``src_addr + r * src_pitch + 4 *
c``. Each score ``x`` is turned into ``y = x * scale * log2(e)`` in fixed
point, and the row's results are powers of two of ``y`` minus the row's
running maximum. For ``scale`` equal to ``1 / sqrt(dk)`` this gives the
usual ``exp((x - max) / sqrt(dk))`` weights.

With ``causal`` set, score (``r``, ``c``) is masked when ``k0 + c > q0 +
r``, where ``q0`` and ``k0`` are the sequence positions of row 0 and column
0 of the tile. A masked score counts as -Inf whatever its value, NaN
included.

Every row has four statistics, each an FP32 value:

========== ===============================================================
Statistic  Meaning
========== ===============================================================
``M``      Running maximum, an integer in the log2 domain (or -Inf, +Inf,
           NaN)
``d``      Normalizer: the sum of ``2^(y - M)`` over every score seen so far
``alpha``  Rescale factor ``2^(M_old - M)`` of this descriptor
``recip``  Reciprocal ``1 / d``
========== ===============================================================

They are stored as four vectors of ``rows`` packed FP32 values at
``stats_addr``, in the order ``M``, ``d``, ``alpha``, ``recip``. Vector
``k`` starts at ``stats_addr + k * V``, where ``V`` is ``4 * rows`` rounded
up to a multiple of 32 bytes, and the statistic of row ``r`` is the word at
byte ``4 * r`` of its vector. The statistics range runs from
``stats_addr`` to ``stats_addr + 4 * V - 1``. The bytes between ``4 *
rows`` and ``V`` in each vector are not written.

Without ``init`` the descriptor reads the old ``M`` and ``d`` of each row
and continues from them. With ``init`` it takes ``M_old = -Inf`` and
``d_old = 0`` and reads no statistics. In both cases it writes all four
vectors, so a chain of SOFTMAX descriptors over the key tiles of one set of
query rows, the first with ``init``, leaves the softmax statistics of the
whole key sequence in the vectors.

Results
~~~~~~~

For each row, the descriptor forms the new statistics ``M'`` and ``d'``
from the old ones and the row's scores (see `Statistics arithmetic`_),
then ``alpha = 2^(M_old - M')`` and ``recip = 1 / d'``. It then writes
result (``r``, ``c``) for every ``c`` below ``cols``:

* ``2^(y - M')`` without ``norm``,
* ``2^(y - M') * recip`` with ``norm``.

A single SOFTMAX with ``init`` and ``norm`` over whole rows is therefore an
ordinary softmax of ``scale * x``. With ``fmt`` 7 the results are FP32
words at ``dst_addr + r * dst_pitch + 4 * c``. With ``fmt`` 0 to 5 each row
of results is converted to MX blocks of 32 along the row exactly as a QUANT
with ``axis`` 0 converts an FP32 row of ``cols`` columns, with the same
element and scale layouts at ``dst_addr``, ``dst_pitch``, ``scale_addr``
and ``scale_pitch`` (see `QUANT`_). A row whose ``cols`` is not a multiple
of 32 ends in a partial block: the positions past ``cols`` are +0, so they
do not change the block's scale, and their elements are written as zero.
``round`` 1 selects stochastic rounding for the conversion in the training
build, with the LFSRs loaded and stepped as for a QUANT with ``axis`` 0 and
``round`` 1. With ``fmt`` 7 the training build ignores ``round``, and the
inference build still refuses ``round`` 1 (see `Legality`_).

Attention
~~~~~~~~~

Attention of query rows ``Q`` over key tiles ``K_j`` and value tiles
``V_j`` runs with one output accumulator ``O`` in FP32. For each tile ``j``
in order:

#. GEMM: ``S_j = Q K_j^T`` into FP32.
#. SOFTMAX of ``S_j`` with ``init`` on the first tile only, no ``norm``,
   writing ``P_j`` in MXFP8 (with ``causal`` on the tiles that cross the
   diagonal).
#. VEC with ``rowscale`` alpha on ``O``, skipped on the first tile.
#. GEMM: ``O = P_j V_j`` with ``acc`` 1 (``acc`` 0 on the first tile).

A last VEC with ``rowscale`` recip scales ``O`` by ``1 / d``. Semaphores
order the GEMMs against the VQ descriptors as usual, and the footprint
rules order a VEC after the SOFTMAX whose statistics it reads.

A fully masked query row keeps ``M = -Inf`` and ``d = 0``, writes ``P =
0``, ``alpha = 1`` and ``recip = 0``, and ends with ``O = 0``.

Statistics arithmetic
~~~~~~~~~~~~~~~~~~~~~

The arithmetic is fixed bit for bit. ``floor`` rounds towards minus
infinity and ``RNE`` rounds to the nearest FP32 value, ties to even, with
subnormals.

Fixed-point scores
^^^^^^^^^^^^^^^^^^

The constant ``c = scale * log2(e)`` is formed once per descriptor. Let
``S`` be the 24-bit significand of ``scale`` (hidden bit 1 for a normal
value, 0 for a subnormal one) and ``L = 0xB8AA3B29``, which is ``log2(e) *
2^31`` rounded to an integer. The product ``S * L`` is rounded to 32
significant bits, ties to even, which gives ``c`` with a relative error
below 2^-31. ``c`` is 0 when ``scale`` is zero.

Each score that is finite and not masked gives the integer ``Y``, its value
``y`` in units of 2^-24: ``|Y| = floor(|x * c| * 2^24 + 1/2)`` (the nearest
integer, ties away from zero), limited to ``2^47 - 1``, with the sign of
``x * c``. Scores above ``2^23 / |c|`` in magnitude therefore saturate. The
product is exact before this one rounding.

Each score falls into one of four classes: finite (with its ``Y``), -Inf
(a -Inf score, a masked score, or a column at or past ``cols``), +Inf and
NaN. An infinite score is classed by its own sign, whatever the
sign of ``scale``.

Powers of two
^^^^^^^^^^^^^

A power ``2^t`` for an integer ``T = t * 2^24`` with ``T <= 0`` is formed
as ``P * 2^(n - 23)``, where ``n = floor(T / 2^24)`` and ``P`` is the
24-bit value of ``2^f`` for the fraction ``u = T mod 2^24``:

#. ``s = u >> 18`` selects the segment (0 to 63), and ``h = u mod 2^18``.
#. ``p1 = C1[s] + floor(C2[s] * h / 2^24)``.
#. ``p0 = C0[s] + floor(p1 * h / 2^24)``.
#. ``P = floor(p0 / 2^7)``, which lies in ``2^23`` to ``2^24 - 1``.

The coefficients are integers in units of 2^-30 (table below). ``C0[0]`` is
exactly 2^30, so ``2^0`` is exactly 1. The largest relative error of ``P *
2^-23`` against ``2^f`` over every ``u`` is 1.32e-7 (2^-22.85). The table
is generated, with this check, by ``rtl/vq/dv_smx_pow2_table.py``.

Chunks and partial pairs
^^^^^^^^^^^^^^^^^^^^^^^^

A row is read in chunks of 16 scores: chunk ``k`` holds columns ``16 * k``
to ``16 * k + 15``, and columns at or past ``cols`` are -Inf. Each chunk
gives a pair (``Mc``, ``dc``):

* (NaN, NaN) when it holds a NaN,
* otherwise (+Inf, NaN) when it holds a +Inf,
* otherwise (-Inf, +0) when it holds no finite score,
* otherwise ``Mc = ceil(max Y / 2^24)`` over its finite scores, and ``dc =
  RNE(D * 2^-40)``, where ``D`` is the sum over its finite scores of
  ``floor(P * 2^(n + 17))`` for the power ``2^t`` with ``T = Y - Mc *
  2^24``. ``D`` is an exact integer below 2^45.

Two pairs merge into one by the operation ``A + B`` below, which is
commutative:

#. When either ``M`` is NaN, the result is (NaN, NaN).
#. Otherwise, when either ``M`` is +Inf, the result is (+Inf, NaN).
#. Otherwise ``M = max(Ma, Mb)``, where -Inf is below every integer, and
   ``d = RNE(ta + tb)``, an FP32 addition. The term ``ta`` is ``da`` when
   ``Ma`` equals ``M`` (also when both are -Inf), +0 when ``Ma`` is -Inf and
   ``M`` is not, and ``da * 2^(Ma - M)`` otherwise, except that a finite
   ``da * 2^(Ma - M)`` below 2^-126 in magnitude becomes zero of the same
   sign. ``tb`` is formed in the same way.

(-Inf, +0) is therefore the identity: merging it never evaluates a power of
-Inf minus -Inf, and it leaves the other pair unchanged (except that a
``d`` of -0, which only old statistics can hold, becomes +0).

Each row keeps four partial pairs, all (-Inf, +0) at its start. Chunk ``k``
merges into partial ``k mod 4``, as ``partial + chunk``. At the end of the
row the row pair is ``(p0 + p1) + (p2 + p3)``. The old statistics then
merge with it: ``(M', d') = old + row``. The old ``M`` is taken as
``ceil(M_old)`` limited to ``-2^23`` to ``2^23`` when it is finite, and as it
is when it is an infinity or NaN. The old ``d`` is taken as it is.

Row statistics
^^^^^^^^^^^^^^

From ``M_old`` (after the ceiling above), ``M'`` and ``d'``:

* ``alpha`` is NaN when ``M'`` is NaN or +Inf, 1 when ``M_old`` equals
  ``M'`` (also both -Inf), 0 when ``M_old`` is -Inf and ``M'`` is not, and
  otherwise ``2^(M_old - M')``, which is exact down to 2^-149 and 0 below.
* ``recip`` is NaN when ``d'`` is NaN, +0 when ``|d'|`` is below 2^-126
  (zero or subnormal), zero of the sign of ``d'`` when ``|d'|`` is 2^126 or
  more (an infinity included), and otherwise ``RNE(1 / d')``.

The stored ``M'`` is the FP32 value of the integer, or -Inf, +Inf or NaN.
Every NaN that the descriptor writes is 0x7FC00000.

Outputs
^^^^^^^

A row whose ``d'`` is NaN writes NaN for every column below ``cols``. A row
whose ``M'`` is -Inf writes +0. Otherwise the result for a score of class
-Inf is +0, and for a finite score it is formed from the power ``2^t`` with
``T = Y - M' * 2^24``:

* without ``norm``, ``RNE(P * 2^(n - 23))``,
* with ``norm``, ``RNE(P * R * 2^(n - 23 + e - 23))`` with the sign of
  ``recip``, where ``|recip| = R * 2^(e - 23)`` with its 24-bit significand
  ``R``. The product is rounded once, and a ``recip`` of -0 gives -0.

MX output then converts these FP32 values (see `Results`_).

Accuracy
~~~~~~~~

The table gives the limits that the tests check against NumPy float64 on
the same FP32 scores, for results whose exact value is at least 2^-126 in
magnitude. Below 2^-126 each limit becomes an absolute error of the
relative limit times 2^-126, which is 2^-142 for the outputs and 2^-146
for the powers of two.

=============================================== ==========================
Quantity                                        Limit
=============================================== ==========================
Each power of two ``P * 2^(n - 23)`` against    2^-20 relative
``2^(Y / 2^24 - M)``
FP32 output of one SOFTMAX with ``init`` and    2^-16 relative
``norm`` against the float64 softmax of
``scale * x``, rows of 1 to 4,096 scores with
``|scale * x|`` up to 2^14
=============================================== ==========================

The output limit follows from these sources, each a relative error of the
final result:

* The scores: ``c`` has a relative error below 2^-31 and each ``Y`` is
  within 2^-25 of ``x * c``, so a weight ``2^(y_i - y_j)`` moves by at most
  ``ln(2) * (2^-24 + |y_i - y_j| * 2^-31)``. A weight that changes an
  output by more than 2^-30 has ``|y_i - y_j|`` below 160, so this is below
  2^-23.7.
* The output's own power of two: 2^-22.85.
* ``d'``: each term carries the power's error (2^-22.85), the truncation of
  the terms to 2^-40 is below 2^-35 of ``d'`` (which is at least 1/2), and
  each RNE step adds 2^-24. A row of ``C`` scores takes ``ceil(C / 64)``
  additions in its longest partial, one conversion per chunk and three
  merges, so the rounding part is at most ``(ceil(C / 64) + 4) * 2^-24``,
  2^-17.9 for 4,096 scores. The flush below 2^-126 in a merge loses less
  than 2^-125 of ``d'``.
* ``recip`` and the final product: one RNE each, 2^-24 each.

The sum is below 2^-17.6 for rows of up to 4,096 scores, inside the
2^-16 limit. The model measures 2^-20.3 at worst over rows of 1 to 4,096
scores (``make model-report``).

Below 2^-126 the same sources give an absolute error. Every source above
except the rounding to the subnormal grid scales with the exact result, so
for a result below 2^-126 they add up to less than 2^-17.6 times 2^-126,
and the final rounding adds at most 2^-150. The sum is below 2^-143.5,
inside the 2^-142 limit. The same step gives at most 2^-148.3 for a power
of two rounded to FP32 (its own 2^-22.85 times 2^-126, plus 2^-150),
inside its 2^-146 limit. An absolute limit stricter than the relative
limit at 2^-126 could not be met by arithmetic that keeps ``d'`` and
``recip`` in FP32, whose roundings alone reach 2^-149 for results above
about 2^-130. The model measures at most 1.85 x 2^-149 for normalized
results and 0.54 x 2^-149 for exact powers of two below 2^-126
(``make test-model_softmax_subnormal``).

For a tiled attention job the error of ``O`` against float64 attention on
the dequantized ``Q``, ``K`` and ``V`` comes mostly from the MXFP8 ``P``.
Let ``w_k`` be the exact softmax weight of key ``k``, ``d`` the exact
normalizer relative to the row's final maximum, and ``delta_S`` the bound
of the score GEMM (see `Numerics`_). Each element of ``O`` is then within

``sum_k (2^-3 * w_k + 2^-18 / d) * |V_k| + (2^-14 + 2 * |scale * log2(e)| * ln(2) * delta_S) * sum_k w_k * |V_k|``

of the float64 result. The first term is the E4M3 conversion of ``P``
(relative error 2^-4 when rounded and up to 1/8 when clamped to 448, and an
absolute error of ``2^-18`` times the block's largest power below the
normal range), and the second covers the softmax limits, the FP32 GEMM
accumulation of ``P V`` and the rounding of the ``rowscale`` VECs.

Flags
~~~~~

A SOFTMAX raises invalid when a row's ``d'`` is NaN (a NaN or +Inf score,
or old statistics that give NaN), and saturate by the rule of QUANT. It
never raises overflow or underflow: powers of two that underflow are
normal in a softmax. With ``flag_mode`` 2 the descriptor therefore traps
only on invalid.

Legality
~~~~~~~~

The command processor checks every SOFTMAX when it is decoded, with the
same order of error codes as every descriptor. The output rows of an MX
``fmt`` hold ``nb = ceil(cols / 32)`` blocks.

================= ========================================================
Error             SOFTMAX rule that fails
================= ========================================================
``ERR_RESERVED``  A reserved field is not 0
``ERR_TRAINING``  ``round`` is 1 in the inference build
``ERR_FORMAT``    ``fmt`` is 6 or above 7
``ERR_FIELD``     ``rows`` or ``cols`` is 0; ``flag_mode`` is 3; ``scale``
                  is an infinity or NaN; there is more than one row and
                  ``dst_pitch`` is below ``4 * cols`` (``fmt`` 7) or below
                  ``nb * block_bytes``, or ``scale_pitch`` is below ``nb``
                  (MX); a byte read or written lies at or above the
                  scratchpad size; the statistics range overlaps the
                  source, element or scale range
``ERR_ALIGN``     ``src_addr``, ``src_pitch``, ``dst_addr``,
                  ``dst_pitch`` or ``stats_addr`` is not a multiple of 32
================= ========================================================

``q0`` and ``k0`` are not checked when ``causal`` is 0, nor are
``scale_addr`` and ``scale_pitch`` with ``fmt`` 7. The reserved bits of
their words are checked as always. The scratchpad size is checked on the
statistics bytes written, up to ``stats_addr + 3 * V + 4 * rows - 1``, and
the overlaps on the whole statistics range.

The read footprint of a SOFTMAX runs from the lowest to the highest byte of
the source range and the statistics range, and its write footprint from
the lowest to the highest byte of the element range, the scale range (MX)
and the statistics range. The statistics range is in both, also with
``init``, so a later SOFTMAX or VEC that uses the same vectors waits for
this one to retire. The destination can be the source exactly (same
address and pitch) when ``fmt`` is 7, because every score is read twice
before its result is written. Any other overlap between the source and the
element or scale ranges gives undefined results.

Rate
~~~~

The engine reads every row twice, once for the statistics and once for the
output, 16 scores per cycle, and interleaves the two passes by groups of
rows on one 16-lane datapath, so the ideal is ``2 * rows * ceil(cols /
16)`` cycles. The old statistics, the statistics writes and the MX scales
use ports and cycles that the score reads leave free.

The rows are taken in groups of 16, and the statistics pass runs up to two
groups ahead of the output pass: the statistics of groups 0 and 1 come
first, and each output group is then followed by the statistics of the
group two ahead. A row's statistics are ready before its output pass
starts when each row holds two chunks or more (17 scores or more), so the
row end latency is hidden. With one chunk per row, the first and the last
output group wait for their statistics, and with FP32 results a statistics
group can also wait until the statistics words of the group two back are
written, because the results then hold both write ports for half of the
cycles. The engine keeps the statistics of 32 rows, reads the old ``M`` and
``d`` of 8 rows in one word each, and writes each vector 8 rows to a word
once those rows are done. An MX row of an odd number of chunks takes one
more cycle in the output pass for the +0 half block that ends it.

=================================================== ========== ==========
SOFTMAX, MXFP8 E4M3 output                          Ideal      Limit
=================================================== ========== ==========
256 rows of 256 scores, with and without ``init``   8,192      9,011
256 rows of 64 scores, with and without ``init``    2,048      2,457
=================================================== ========== ==========

The limits count the cycles from the descriptor's issue to the VQ engine to
its retirement, with every scratchpad port ready. The figures measured at
the top level are in the README.

The unit testbench measures them with every port ready, read data back in
6 to 10 cycles and writes counted 3 to 7 cycles after they are taken
(``make test-vq_softmax_throughput``):

=================================================== ========== ==========
SOFTMAX, MXFP8 E4M3 output                          ``init``   Cycles
=================================================== ========== ==========
256 rows of 256 scores                              1          8,236
256 rows of 256 scores                              0          8,240
256 rows of 64 scores                               1          2,094
256 rows of 64 scores                               0          2,095
=================================================== ========== ==========

Power-of-two table
~~~~~~~~~~~~~~~~~~

The coefficients in units of 2^-30, as ``rtl/vq/dv_smx_pow2_table.py --rst``
prints them:

======= ============= ============= =============
Segment C0            C1            C2
======= ============= ============= =============
0       1073741824    744252912     259341365
1       1085434113    752357295     262165407
2       1097253716    760549929     265020201
3       1109202025    768831775     267906082
4       1121280443    777203804     270823388
5       1133490387    785666998     273772461
6       1145833288    794222351     276753648
7       1158310594    802870865     279767298
8       1170923770    811613556     282813764
9       1183674294    820451448     285893404
10      1196563662    829385579     289006579
11      1209593386    838416995     292153654
12      1222764994    847546758     295334999
13      1236080032    856775937     298550986
14      1249540061    866105615     301801993
15      1263146660    875536887     305088402
16      1276901425    885070859     308410596
17      1290805970    894708648     311768968
18      1304861926    904451387     315163909
19      1319070940    914300217     318595819
20      1333434681    924256293     322065100
21      1347954833    934320784     325572159
22      1362633099    944494871     329117407
23      1377471200    954779746     332701261
24      1392470878    965176615     336324140
25      1407633892    975686700     339986470
26      1422962020    986311231     343688680
27      1438457060    997051456     347431204
28      1454120831    1007908635    351214482
29      1469955168    1018884040    355038957
30      1485961931    1029978960    358905078
31      1502142995    1041194696    362813298
32      1518500260    1052532562    366764076
33      1535035644    1063993891    370757875
34      1551751086    1075580024    374795163
35      1568648547    1087292323    378876415
36      1585730010    1099132160    383002108
37      1602997478    1111100925    387172728
38      1620452976    1123200020    391388763
39      1638098552    1135430867    395650707
40      1655936276    1147794898    399959061
41      1673968239    1160293565    404314329
42      1692196558    1172928334    408717023
43      1710623371    1185700686    413167660
44      1729250838    1198612120    417666761
45      1748081145    1211664150    422214854
46      1767116501    1224858308    426812472
47      1786359138    1238196140    431460155
48      1805811313    1251679212    436158448
49      1825475309    1265309105    440907902
50      1845353432    1279087418    445709075
51      1865448014    1293015767    450562528
52      1885761411    1307095785    455468832
53      1906296006    1321329125    460428563
54      1927054209    1335717456    465442301
55      1948038453    1350262465    470510636
56      1969251201    1364965859    475634160
57      1990694941    1379829363    480813477
58      2012372187    1394854720    486049192
59      2034285484    1410043692    491341921
60      2056437400    1425398061    496692284
61      2078830535    1440919628    502100908
62      2101467516    1456610214    507568429
63      2124350997    1472471660    513095486
======= ============= ============= =============
