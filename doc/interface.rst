Davit-NPU interface specification
==================================

Davit-NPU is a single-clock compute tile that your runtime drives through a
ring of 64-byte descriptors in system memory. The command processor fetches
the ring over the AXI4 master port, sorts descriptors into three in-order
queues (DMA, array, and vector/quantizer, called VQ below) and runs the
queues at the same time. Only the eight hardware semaphores order one queue
against another. Every tensor an engine computes on lives in the 1 MiB
scratchpad, and the DMA moves data between system memory and the
scratchpad. The AXI4-Lite slave holds the ring registers, the doorbells,
interrupt control, the error log and the counters.

This document specifies everything that is visible at the ports and in
memory. Its later sections cover the `Scratchpad`_, the `DMA`_, the
operand layouts and the array (`Array`_), the number formats and the
arithmetic (`Numerics`_), the vector unit and quantizer
(`Vector unit and quantizer`_), the softmax (`Softmax`_) and sparse
weights (`Sparsity`_).

Builds and parameters
---------------------

The top module is ``dv_npu_top``.

=============== ============ ============================================
Parameter       Shipped      Meaning
=============== ============ ============================================
``TRAINING``    0 or 1       0 is the inference build, 1 the training build
``ROWS``        16           PE rows of the array
``COLS``        8            PE columns of the array
``BANKS``       32           Scratchpad banks
``BANK_WORDS``  1024         256-bit words per bank
=============== ============ ============================================

``ROWS``, ``COLS``, ``BANKS`` and ``BANK_WORDS`` can be reduced (powers of
two) for layout runs and fast tests. Every figure in the documents is for
the shipped values. The scratchpad size is ``BANKS * BANK_WORDS * 32``
bytes, and a scratchpad address at or above that size is illegal in a
descriptor.

The training build adds BF16 operands, FP32 result stores to system memory
(``out=mem``), column-axis quantization and stochastic rounding. In the
inference build a descriptor that asks for any of them is illegal
(``ERR_TRAINING``).

Ports
-----

================= ======= ===== ==============================================
Port              Dir     Width Description
================= ======= ===== ==============================================
``clk``           in      1     Clock, 400 MHz
``rst_n``         in      1     Asynchronous reset, active low
``m_axi_aw*``     out/in        AW channel: ``awid`` (6), ``awaddr`` (64),
                                ``awlen`` (8), ``awsize`` (3), ``awburst``
                                (2), ``awlock``, ``awcache`` (4), ``awprot``
                                (3), ``awvalid``, ``awready``
``m_axi_w*``      out/in        W channel: ``wdata`` (512), ``wstrb`` (64),
                                ``wlast``, ``wvalid``, ``wready``
``m_axi_b*``      in/out        B channel: ``bid`` (6), ``bresp`` (2),
                                ``bvalid``, ``bready``
``m_axi_ar*``     out/in        AR channel: same fields as AW
``m_axi_r*``      in/out        R channel: ``rid`` (6), ``rdata`` (512),
                                ``rresp`` (2), ``rlast``, ``rvalid``,
                                ``rready``
``s_axil_aw*``    in/out        ``awaddr`` (12), ``awprot`` (3), ``awvalid``,
                                ``awready``
``s_axil_w*``     in/out        ``wdata`` (32), ``wstrb`` (4), ``wvalid``,
                                ``wready``
``s_axil_b*``     out/in        ``bresp`` (2), ``bvalid``, ``bready``
``s_axil_ar*``    in/out        ``araddr`` (12), ``arprot`` (3), ``arvalid``,
                                ``arready``
``s_axil_r*``     out/in        ``rdata`` (32), ``rresp`` (2), ``rvalid``,
                                ``rready``
``irq``           out     1     Level interrupt, active high
================= ======= ===== ==============================================

The AXI4 master issues INCR bursts of 64-byte beats (``awsize`` and
``arsize`` are 6) of at most 32 beats that never cross a 4 KiB boundary.
``awlock`` and ``arlock`` are 0, ``awcache`` and ``arcache`` are 0b0011
and ``awprot`` and ``arprot`` are 0. The master uses these IDs:

============ ========== ================================================
Requester    IDs        Use
============ ========== ================================================
DMA          0 to 31    Loads, one ID per read burst in flight
DMA          0 to 15    Stores, one write ID per burst in flight
Command      32         Ring fetch (read) and completion records (write)
Drain        33         ``out=mem`` result stores, training build (write)
============ ========== ================================================

The drain keeps up to 512 single-beat stores in flight on ID 33.
The DMA also keeps the read beats in flight of every descriptor but the
oldest under a cap that follows the measured round trip, at most 512 beats
(see the DMA page).

Responses can return in any order between IDs. The master always accepts R
and B beats: ``rready`` and ``bready`` can be deasserted for a few cycles
while a requester's buffer drains, but a requester only issues a read burst
for which it has reserved room.

Clock and reset
---------------

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer, so the logic leaves reset on the second rising edge of
``clk`` after ``rst_n`` rises. While reset is asserted, and until that
edge, the master drives no ``awvalid``, ``wvalid`` or ``arvalid`` and
holds ``rready`` and ``bready`` low, the AXI4-Lite slave holds ``awready``,
``wready`` and ``arready`` low and drives no ``bvalid`` or ``rvalid``, and
``irq`` is low. An access that is presented in the first cycle after that
edge is accepted normally.

Reset returns every register to its reset value and empties every queue,
semaphore and engine. It does not clear the scratchpad, whose contents are
undefined after power-up and unchanged by reset. The block has one reset
domain. A reset in the middle of AXI traffic is allowed only if the AXI
interconnect and memory on the master side and the AXI4-Lite master are
reset with the block, because responses to requests issued before reset are
not expected afterwards.

Registers
---------

The register window is 4 KiB. Every access is one 32-bit word: the low two
address bits are ignored, and a write with a partial ``wstrb`` updates only
the enabled bytes. A read returns the register as it stands in the cycle of
its AR handshake. An access to an address that holds no register returns
SLVERR, and such a write has no effect. A write to an RO register returns
OKAY and has no effect. A write to an RWS register returns SLVERR and has
no effect when ``STATUS.STOPPED`` is 0, and so does a write that would set
``RING_LOG2`` to 0. ``AWPROT`` and ``ARPROT`` are not checked. The C header
``include/dv_npu_regs.h`` gives the same map, with the access type, reset
value and fields of every register.

=========== ==================== ====== ==========================================
Offset      Name                 Access Description
=========== ==================== ====== ==========================================
0x000       ``ID``               RO     0x44560102
0x004       ``BUILD``            RO     [0] ``TRAINING``, [1] ``SOFTMAX``,
                                        [2] ``SPARSE``, [15:8] ``ROWS``,
                                        [23:16] ``COLS``, [31:24] ``BANKS``
0x008       ``CONTROL``          RW     [0] ``ENABLE``
0x00C       ``STATUS``           RO     [0] ``STOPPED``, [1] ``HALTED``,
                                        [2] ``JOB_ACTIVE``
0x010       ``RING_BASE_LO``     RWS    Ring base address [31:6]; [5:0] read 0
0x014       ``RING_BASE_HI``     RWS    Ring base address [63:32]
0x018       ``RING_LOG2``        RWS    [3:0] log2 of the ring's entry count,
                                        1 to 15
0x020       ``HEAD``             RWS    [14:0] index of the oldest JOB whose
                                        completion record is not yet written
0x024       ``TAIL``             RW     [14:0] index one past the last
                                        descriptor that software has written
0x030       ``IRQ_STATUS``       W1C    [0] ``JOB_DONE``, [1] ``JOB_ERROR``,
                                        [2] ``RING_HALT``, [3] ``RECORD_ERROR``
0x034       ``IRQ_ENABLE``       RW     Same bits as ``IRQ_STATUS``
0x038       ``WATCHDOG``         RW     Cycle limit per job, 0 disables
0x040       ``ERR_CODE``         RO/W1C [7:0] error code, [23:8] descriptor
                                        index, [31] ``VALID`` (write 1 to clear
                                        the log)
0x044       ``ERR_JOB``          RO     Job ID of the logged error
0x048       ``ERR_ADDR_LO``      RO     Faulting address [31:0]
0x04C       ``ERR_ADDR_HI``      RO     Faulting address [63:32]
0x050       ``JOBS_DONE``        RW     Jobs completed with status OK
0x054       ``JOBS_ABORTED``     RW     Jobs completed with another status
0x058       ``DESC_RETIRED``     RW     Descriptors retired
0x060       ``JOB_CYCLES_LO``    RO     Cycles of the last completed job [31:0]
0x064       ``JOB_CYCLES_HI``    RO     Cycles of the last completed job [63:32]
0x068       ``ARRAY_STEPS_LO``   RW     K-steps taken by array row 0 [31:0]
0x06C       ``ARRAY_STEPS_HI``   RW     K-steps taken by array row 0 [63:32]
=========== ==================== ====== ==========================================

Every field that is not listed reads 0 and ignores writes. All registers
reset to 0 except ``ID``, ``BUILD`` and ``STATUS``, which reads 0x1
(``STOPPED``) after reset. The command processor uses only the low
``RING_LOG2`` bits of ``HEAD`` and ``TAIL``, and it writes ``HEAD`` only
with values below the entry count.

A write to a counter (``JOBS_DONE``, ``JOBS_ABORTED``, ``DESC_RETIRED``,
``ARRAY_STEPS_LO`` or ``ARRAY_STEPS_HI``) clears it whatever the data and
strobes, and an event in the same cycle as the write is counted after the
clear. A 64-bit counter is cleared whole by a write to either half. Reading
``ARRAY_STEPS_LO`` captures the high half, which the next read of
``ARRAY_STEPS_HI`` returns, and likewise for ``JOB_CYCLES``. The counters
count these events:

==================== ========================================================
Counter              Event
==================== ========================================================
``JOBS_DONE``        B response of a completion record with status 0
``JOBS_ABORTED``     B response of a completion record with another status
``DESC_RETIRED``     B response of a completion record with status 0, which
                     adds the job's ``length``. An aborted job adds nothing,
                     whatever its engines had finished, so the counter does
                     not move while a job runs.
``JOB_CYCLES``       Cycles from the JOB's dispatch to the B response of its
                     completion record (the difference of the two cycle
                     numbers), loaded at that B response
``ARRAY_STEPS``      K-steps that array row 0 takes
==================== ========================================================

A completion record counts in ``JOBS_DONE`` or ``JOBS_ABORTED`` by its
status, also when its write returns SLVERR or DECERR.

``irq`` is the registered OR of ``IRQ_STATUS & IRQ_ENABLE``. A status bit
that is set by hardware in the same cycle as software clears it stays set.
The bits are set by these events:

================= ===========================================================
Bit               Set when
================= ===========================================================
``JOB_DONE``      The B response of a status 0 record arrives and the job's
                  SIGNAL has ``irq``
``JOB_ERROR``     The B response of a record with status 1 or 2 arrives
``RING_HALT``     The ring halts
``RECORD_ERROR``  A completion record write returns SLVERR or DECERR
================= ===========================================================

The error log captures the first error after it was last cleared: every
error of the table in `Errors and abort`_, including completion-record
write errors and ring halts. An abort is logged when it begins, a halt
without a record when the ring halts, and a record write error at its B
response. Later errors do not change the log until you write 1 to
``ERR_CODE.VALID``, which clears ``ERR_CODE``, ``ERR_JOB`` and ``ERR_ADDR``
to 0. An error that arises in the same cycle as that write is logged.

================ ============================================================
Field            Value
================ ============================================================
code             The error code
index            The position in the job of the failing descriptor, as in
                 the completion record; 0 for a JOB, a semaphore overflow, a
                 watchdog abort and a record write error
``ERR_JOB``      The job ID from the JOB; 0 when the first descriptor could
                 not be read or is not a JOB
``ERR_ADDR``     The faulting system address as in the completion record;
                 for a ring-fetch error the address of the descriptor that
                 could not be read, for a record write error the record
                 address, and 0 otherwise
================ ============================================================

Starting and stopping
~~~~~~~~~~~~~~~~~~~~~

After reset ``CONTROL.ENABLE`` is 0 and ``STATUS.STOPPED`` is 1. You set
up ``RING_BASE``, ``RING_LOG2`` and ``HEAD`` (normally equal to ``TAIL``),
then set ``ENABLE``. The command processor fetches from ``HEAD`` towards
``TAIL`` whenever they differ, and it may fetch ahead of the job it runs.
``STATUS.JOB_ACTIVE`` is 1 from the dispatch of a JOB until ``HEAD`` has
moved past the job or the ring has halted.

When you clear ``ENABLE``, the job in progress runs to its completion
record, including the discard after an abort, and no further job is
started. The command processor then drops the descriptors it has fetched
ahead, waits for its outstanding ring fetches and for every engine to be
idle, and sets ``STOPPED``. Setting ``ENABLE`` again before ``STOPPED`` is
1 takes effect once it is. Fetching always restarts at ``HEAD``. ``HALTED``
is set by a ring halt (see below), which also clears ``ENABLE``; setting
``ENABLE`` again clears ``HALTED``.

The first ring fetch (AR valid) comes 3 cycles after ``STATUS.STOPPED``
falls. A write to ``RING_BASE``, ``RING_LOG2`` or ``HEAD`` takes effect in
the cycle after its AW and W handshakes, or later while an earlier B
response waits for ``bready``. It is checked against ``STOPPED`` as a read
taken in the cycle before would return it. A write that takes effect even
in the first cycle in which ``STOPPED`` reads 0 is therefore accepted and
used by every fetch that follows, and a later one answers SLVERR. Each
descriptor is checked in a decode pipeline that takes one descriptor per
cycle, so a descriptor whose queue is empty and whose engine is ready is
issued to that engine 11 cycles after the R beat that carries it, at the
earliest.

Ring and descriptors
--------------------

The ring is an array of ``2^RING_LOG2`` descriptors of 64 bytes at
``RING_BASE``. Entry ``i`` is at ``RING_BASE + 64 * i``. You write
descriptors at ``TAIL`` and then advance ``TAIL`` modulo the entry count.
The ring is full when advancing ``TAIL`` would make it equal to ``HEAD``.
Every descriptor is 16 little-endian 32-bit words (word 0 at the lowest
address). Fields that are not listed are reserved and must be 0, or the
descriptor is illegal (``ERR_RESERVED``).

Every descriptor starts with the same header in word 0:

======= ================ ==================================================
Bits    Field            Meaning
======= ================ ==================================================
[7:0]   ``opcode``       See the table below
[8]     ``signal_en``    Increment semaphore ``signal_sem`` when the
                         descriptor retires (DMA, compute, VEC, QUANT and
                         SOFTMAX only)
[11:9]  ``signal_sem``   Semaphore to increment
[12]    ``irq``          SIGNAL only: set ``IRQ_STATUS.JOB_DONE`` after the
                         completion record is written
======= ================ ==================================================

``signal_en``, ``signal_sem`` and ``irq`` must be 0 where they do not
apply.

========= ========== ======= =============================================
Opcode    Name       Queue   Function
========= ========== ======= =============================================
0x01      JOB        none    Starts a job
0x02      SIGNAL     none    Ends a job and writes its completion record
0x03      WAIT       named   Blocks a queue until a semaphore holds a count
0x10      DMA.LD3D   DMA     System memory to scratchpad
0x11      DMA.ST3D   DMA     Scratchpad to system memory
0x20      GEMM       array   Matrix multiply
0x21      CONV       array   Convolution with implicit im2col
0x22      DWCONV     array   Depthwise convolution
0x30      VEC        VQ      FP32 vector operations
0x31      QUANT      VQ      FP32 to MX quantization
0x32      SOFTMAX    VQ      Row softmax with online normalization
========= ========== ======= =============================================

Format codes, used by GEMM, CONV, DWCONV, QUANT and SOFTMAX:

==== ============ ==== ============
Code Format       Code Format
==== ============ ==== ============
0    MXINT8       4    MXFP6 E2M3
1    MXFP8 E5M2   5    MXFP4 E2M1
2    MXFP8 E4M3   6    BF16 (training)
3    MXFP6 E3M2   7    FP32 (results)
==== ============ ==== ============

JOB
~~~

===== ======= ================ ============================================
Word  Bits    Field            Meaning
===== ======= ================ ============================================
1     [31:0]  ``job_id``       Copied to the completion record
2     [31:0]  ``length``       Descriptors in the job, JOB and SIGNAL included
3, 4  [63:0]  ``record_addr``  Completion record address, 64-byte aligned
5     [31:0]  ``seed``         Stochastic-rounding seed of the job
===== ======= ================ ============================================

SIGNAL
~~~~~~

SIGNAL has only the header. It must be the last descriptor of its job.

WAIT
~~~~

===== ======= ================ ============================================
Word  Bits    Field            Meaning
===== ======= ================ ============================================
1     [1:0]   ``target_queue`` 0 DMA, 1 array, 2 VQ (3 is illegal)
1     [4:2]   ``sem``          Semaphore
2     [7:0]   ``count``        Count to wait for and subtract
===== ======= ================ ============================================

DMA.LD3D and DMA.ST3D
~~~~~~~~~~~~~~~~~~~~~

===== ======= ===================== =======================================
Word  Bits    Field                 Meaning
===== ======= ===================== =======================================
2, 3  [63:0]  ``mem_addr``          System memory address, any alignment
4     [19:0]  ``spm_addr``          Scratchpad byte address, any alignment
5     [19:0]  ``bytes``             Bytes per row, 1 or more
6     [15:0]  ``rows``              Rows per plane, 1 or more
6     [31:16] ``planes``            Planes, 1 or more
7     [31:0]  ``mem_row_stride``    System memory bytes between rows
8     [31:0]  ``mem_plane_stride``  System memory bytes between planes
9     [19:0]  ``spm_row_stride``    Scratchpad bytes between rows
10    [19:0]  ``spm_plane_stride``  Scratchpad bytes between planes
===== ======= ===================== =======================================

Byte ``x`` of row ``r`` of plane ``p`` moves between system address
``mem_addr + p * mem_plane_stride + r * mem_row_stride + x`` and scratchpad
address ``spm_addr + p * spm_plane_stride + r * spm_row_stride + x``. The
destination (the scratchpad for a load, system memory for a store) must not
overlap itself: when ``rows`` is more than 1 its row stride must be at least
``bytes``, and when ``planes`` is more than 1 its plane stride must be at
least ``(rows - 1) * row stride + bytes``. The source may overlap itself.
The last scratchpad byte must lie below the scratchpad size and the last
system byte below 2^64. A descriptor that breaks any of these rules is
illegal (``ERR_FIELD``).

GEMM
~~~~

===== ======= ===================== =======================================
Word  Bits    Field                 Meaning
===== ======= ===================== =======================================
1     [3:0]   ``fmt_a``             Format of A
1     [7:4]   ``fmt_b``             Format of B
1     [8]     ``acc``               0 start from zero, 1 load partial sums
                                    from ``out_addr``
1     [9]     ``out_kind``          0 FP32 to the scratchpad, 1 FP32 to
                                    system memory (training)
1     [10]    ``sparse``            B is 2:4 compressed
1     [15:12] ``panel``             Panel height in 16-row stripes, 1 to 15
1     [16]    ``trans_a``           A is stored transposed, [K][M]
                                    (training, BF16 only)
1     [17]    ``trans_b``           B is stored transposed, [K][N]
                                    (training, BF16 only)
2     [15:0]  ``m``                 Rows of A and C
2     [31:16] ``n``                 Rows of B, columns of C
3     [15:0]  ``k``                 Reduction length
4     [19:0]  ``a_addr``            A elements
5     [19:0]  ``a_scale_addr``      A scales
6     [19:0]  ``b_addr``            B elements
6     [31:20] ``idx_addr[11:0]``    Index tensor address, low 12 bits
7     [19:0]  ``b_scale_addr``      B scales
7     [27:20] ``idx_addr[19:12]``   Index tensor address, high 8 bits
8     [19:0]  ``out_addr``          C in the scratchpad (and partial sums)
8     [31:20] ``idx_pitch[11:0]``   Bytes between index rows, low 12 bits
9     [19:0]  ``a_pitch``           Bytes between rows of A
9     [27:20] ``idx_pitch[19:12]``  Bytes between index rows, high 8 bits
10    [19:0]  ``b_pitch``           Bytes between rows of B
11    [19:0]  ``out_pitch``         Bytes between rows of C
12    [15:0]  ``a_scale_pitch``     Bytes between rows of A scales
12    [31:16] ``b_scale_pitch``     Bytes between rows of B scales
13-14 [63:0]  ``out_mem_addr``      C in system memory (``out_kind`` 1)
===== ======= ===================== =======================================

C[m][n] is the dot product of row m of A and row n of B over K. Layouts,
legal format pairs and the further legality rules are in `Array`_.

``idx_addr`` and ``idx_pitch`` are 20-bit byte values, each split over two
words: bits [11:0] sit in bits [31:20] of words 6 and 8, and bits [19:12]
in bits [27:20] of words 7 and 9. Bits [31:28] of words 7 and 9 are
reserved. With ``sparse`` 0 the index fields are ignored and not checked,
as ``out_mem_addr`` is with ``out_kind`` 0, so they need not be 0. The
reserved bits of words 7 and 9 are checked whatever ``sparse`` holds. The
compressed B and the index tensor are specified in `Sparsity`_.

CONV and DWCONV
~~~~~~~~~~~~~~~

===== ======= ===================== =======================================
Word  Bits    Field                 Meaning
===== ======= ===================== =======================================
1     [3:0]   ``fmt_a``             Format of the input feature map
1     [7:4]   ``fmt_b``             Format of the weights
1     [8]     ``acc``               As for GEMM
1     [9]     ``out_kind``          As for GEMM
1     [10]    ``sparse``            Weights are 2:4 compressed (CONV)
1     [31:16] ``ifm_scale_pitch``   Bytes between input pixels' scales
2     [2:0]   ``kernel_h_m1``       Kernel height minus 1 (up to 7x7)
2     [6:4]   ``kernel_w_m1``       Kernel width minus 1
2     [10:8]  ``stride_m1``         Stride minus 1 (stride 1 to 4)
2     [14:12] ``pad``               Zero padding at the top and left
2     [31:16] ``w_scale_pitch``     Bytes between weight rows' scales
3     [15:0]  ``c_in``              Input channels
3     [31:16] ``c_out``             Output channels (CONV)
4     [15:0]  ``in_h``              Input height
4     [31:16] ``in_w``              Input width
5     [15:0]  ``out_h``             Output height
5     [31:16] ``out_w``             Output width
6     [19:0]  ``ifm_addr``          Input feature map, NHWC
6     [31:20] ``idx_addr[11:0]``    Index tensor address, low 12 bits
7     [19:0]  ``ifm_scale_addr``    Input scales
7     [27:20] ``idx_addr[19:12]``   Index tensor address, high 8 bits
8     [19:0]  ``w_addr``            Weights
8     [31:20] ``idx_pitch[11:0]``   Bytes between index rows, low 12 bits
9     [19:0]  ``w_scale_addr``      Weight scales
9     [27:20] ``idx_pitch[19:12]``  Bytes between index rows, high 8 bits
10    [19:0]  ``out_addr``          Output, FP32 (and partial sums)
11    [19:0]  ``pixel_pitch``       Bytes between input pixels
12    [19:0]  ``w_pitch``           Bytes between weight rows
13    [19:0]  ``out_pitch``         Bytes between output pixels
14-15 [63:0]  ``out_mem_addr``      Output in system memory (``out_kind`` 1)
===== ======= ===================== =======================================

Input row ``oy * stride - pad + ky`` and column ``ox * stride - pad + kx``
feed output pixel (``oy``, ``ox``) through kernel tap (``ky``, ``kx``). A
position outside the input is zero, so padding at the bottom and right
follows from ``out_h`` and ``out_w``. Layouts are in `Array`_. The
``sparse`` bit and the index fields sit at the same positions as in GEMM and
follow the same rules, and a DWCONV with ``sparse`` set is illegal.

VEC, QUANT and SOFTMAX
~~~~~~~~~~~~~~~~~~~~~~

The VEC, QUANT and SOFTMAX fields are given here, and their operations,
layouts and legality rules in `Vector unit and quantizer`_ and `Softmax`_.

===== ======= ===================== =======================================
Word  Bits    Field                 Meaning (VEC)
===== ======= ===================== =======================================
1     [4:0]   ``ops``               [0] scale, [1] bias, [2] residual,
                                    [3] ReLU, [4] GELU
1     [6:5]   ``rowscale``          Per-row scale: 0 none, 1 ``alpha``,
                                    2 ``recip`` (3 is illegal)
1     [10:9]  ``flag_mode``         0 ignore, 1 sticky, 2 trap
2     [15:0]  ``rows``              Rows
2     [31:16] ``cols``              Columns (channels)
3     [19:0]  ``src_addr``          Source, FP32
4     [19:0]  ``dst_addr``          Destination, FP32
5     [19:0]  ``res_addr``          Residual, FP32
6     [19:0]  ``scale_addr``        Per-channel scales, FP32
7     [19:0]  ``bias_addr``         Per-channel biases, FP32
8     [19:0]  ``src_pitch``         Bytes between source rows
9     [19:0]  ``dst_pitch``         Bytes between destination rows
10    [19:0]  ``res_pitch``         Bytes between residual rows
11    [19:0]  ``stats_addr``        Softmax statistics (``rowscale`` 1
                                    or 2)
===== ======= ===================== =======================================

===== ======= ===================== =======================================
Word  Bits    Field                 Meaning (QUANT)
===== ======= ===================== =======================================
1     [3:0]   ``fmt``               Element format (codes 0 to 5)
1     [4]     ``axis``              0 blocks along rows, 1 along columns
                                    (training)
1     [5]     ``round``             0 RNE, 1 stochastic (training)
1     [9:8]   ``flag_mode``         0 ignore, 1 sticky, 2 trap
2     [15:0]  ``rows``              Rows of the FP32 source
2     [31:16] ``cols``              Columns of the FP32 source
3     [19:0]  ``src_addr``          Source, FP32
4     [19:0]  ``dst_addr``          Elements
5     [19:0]  ``scale_addr``        Scales
6     [19:0]  ``src_pitch``         Bytes between source rows
7     [19:0]  ``dst_pitch``         Bytes between element rows
8     [19:0]  ``scale_pitch``       Bytes between scale rows
===== ======= ===================== =======================================

===== ======= ===================== =======================================
Word  Bits    Field                 Meaning (SOFTMAX)
===== ======= ===================== =======================================
1     [3:0]   ``fmt``               Result format: 0 to 5 MX element
                                    format, 7 FP32
1     [5]     ``round``             0 RNE, 1 stochastic (training)
1     [9:8]   ``flag_mode``         0 ignore, 1 sticky, 2 trap
1     [12]    ``init``              Start the statistics afresh
1     [13]    ``norm``              Multiply the results by ``1 / d``
1     [14]    ``causal``            Mask scores with ``k0 + c > q0 + r``
2     [15:0]  ``rows``              Rows of scores
2     [31:16] ``cols``              Scores per row
3     [19:0]  ``src_addr``          Scores, FP32
4     [19:0]  ``dst_addr``          Results (elements for MX)
5     [19:0]  ``scale_addr``        MX scales
6     [19:0]  ``src_pitch``         Bytes between score rows
7     [19:0]  ``dst_pitch``         Bytes between result rows
8     [19:0]  ``scale_pitch``       Bytes between MX scale rows
9     [19:0]  ``stats_addr``        Row statistics
10    [31:0]  ``scale``             FP32 factor of the scores
11    [15:0]  ``q0``                Sequence position of row 0
11    [31:16] ``k0``                Sequence position of column 0
===== ======= ===================== =======================================

Jobs
----

A job is a run of descriptors that starts with a JOB and ends with a
SIGNAL. The JOB's ``length`` counts both. Jobs run one at a time: a JOB is
not dispatched until the previous job's completion record has been written
and ``HEAD`` has moved past that job. The command processor may fetch ahead
into the next job while the current one runs. All eight semaphores are
cleared when a JOB is dispatched, and each descriptor of the job reaches
its engine with the JOB's ``seed`` and its own position in the job (the
JOB is position 0).

A JOB is checked before anything else. The ring halts, without a
completion record, when the JOB has reserved bits set (``ERR_RESERVED``),
a record address that is not 64-byte aligned (``ERR_ALIGN``), or a length
below 2 or not below the ring's entry count (``ERR_JOB_LENGTH``), with the
code of the first of these in that order. A descriptor in a job's first
position that is not a JOB halts the ring the same way with
``ERR_OPCODE``.

The descriptor at position ``length - 1`` must be a SIGNAL, and no other
position may hold a JOB or a SIGNAL. A JOB or SIGNAL at an earlier position
aborts the job with ``ERR_PLACEMENT``. Any other descriptor at the last
position aborts the job with ``ERR_JOB_NO_SIGNAL`` and halts the ring (see
`Ring halt`_), whether or not that descriptor is legal.

Queues and semaphores
~~~~~~~~~~~~~~~~~~~~~

Every other descriptor is checked when it is decoded and then goes to its
queue. DMA.LD3D and DMA.ST3D go to the DMA queue, GEMM, CONV and DWCONV to
the array queue, VEC, QUANT and SOFTMAX to the VQ queue, and a WAIT to the queue it
names. Each queue holds 8 descriptors and executes them in ring order. The
dispatcher places descriptors in ring order and stalls when the target
queue is full.

A WAIT at the head of its queue stalls that queue until semaphore ``sem``
holds at least ``count``, and then subtracts ``count`` in the same cycle.
A WAIT with ``count`` 0 passes at once. A satisfied WAIT costs no cycle, so
the next descriptor of the queue can issue in the cycle after the WAIT
reaches the head. A WAIT compares ``count`` with the semaphore's value at
the start of the cycle, so an increment is seen from the cycle after the
done that caused it. When WAITs of several queues ask for one semaphore in
the same cycle, the first of them in the order DMA, array, VQ whose
``count`` is held passes, and the others wait at least one more cycle. At
most one WAIT passes per semaphore per cycle.

A descriptor with ``signal_en`` increments semaphore ``signal_sem`` by 1
when it retires. Increments from several engines and one decrement can land
on one semaphore in the same cycle, and none is lost. A semaphore holds 0
to 255; an increment beyond 255 aborts the job (``ERR_SEM_OVERFLOW``).

You must order the ring so that every WAIT can be satisfied by descriptors
that come earlier in the ring, whatever the queue depth. A job that breaks
this rule can hang until the watchdog expires, because the dispatcher
fills the waiting queue and stops placing the later descriptors that would
signal.

Retirement and footprints
~~~~~~~~~~~~~~~~~~~~~~~~~

A DMA load, GEMM, CONV, DWCONV, VEC, QUANT or SOFTMAX retires when its last
scratchpad write has been committed to the SRAM. A DMA store, and a GEMM, CONV or
DWCONV with ``out_kind`` 1, retires when the B responses of all its writes
have arrived. Descriptors of one queue retire in order.

An engine starts its next descriptor while earlier ones of the same queue
are still in flight only when their footprints do not conflict. A
descriptor's footprint is the bounding byte range it reads and the one it
writes, in the scratchpad and, for DMA descriptors and ``out_kind`` 1, in
system memory. A descriptor whose read range overlaps an earlier in-flight
write range, or whose write range overlaps an earlier in-flight read or
write range, waits until that earlier descriptor retires. Two descriptors of
one queue therefore give the same memory image as if they had run one after
the other. The queues are not ordered against each other except by
semaphores; where two queues touch the same bytes without a semaphore
between them, the outcome is undefined.

The ranges of each descriptor are these. A DMA descriptor reads its source
and writes its destination, each from its first byte to its last (see
`DMA.LD3D and DMA.ST3D`_). The ranges of GEMM, CONV, DWCONV, VEC, QUANT
and SOFTMAX are given with their legality rules in `Array`_, `Vector unit
and quantizer`_ and `Softmax`_. At most eight descriptors of a queue are in flight at a time, which is enough
for a stream of 4 KiB DMA loads to cover 400 cycles of read latency (see
`Rates`_).

SIGNAL and the completion record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SIGNAL is a fence. When every earlier descriptor of the job has retired in
all three queues, the command processor writes the 64-byte completion
record to ``record_addr`` with one burst on write ID 32 (all 64 strobes
set). After its B response, ``HEAD`` advances past the job, and
``IRQ_STATUS.JOB_DONE`` is set if the SIGNAL has ``irq``. ``HEAD`` moves
only past whole jobs, so it always points at a JOB or equals ``TAIL``.

===== ======= ===================== =======================================
Word  Bits    Field                 Meaning
===== ======= ===================== =======================================
0     [31:0]  ``job_id``            From the JOB
1     [7:0]   ``status``            0 OK, 1 aborted, 2 ring-fetch error
1     [15:8]  ``error``             Error code, 0 when OK
2     [15:0]  ``index``             Position in the job of the descriptor
                                    that failed (JOB is 0), 0 when OK
3, 4  [63:0]  ``fault_addr``        Faulting system address for AXI
                                    errors, 0 otherwise
5     [3:0]   ``flags``             Sticky flags: [0] invalid, [1] overflow,
                                    [2] underflow, [3] saturate
===== ======= ===================== =======================================

The other words are 0. ``flags`` collects the flags of every VEC, QUANT and
SOFTMAX of the job with ``flag_mode`` 1 or 2. In an aborted job it holds those of
the descriptors that retired before the abort, which depends on timing, so
compare it only for status 0. The job's cycle count is in the
``JOB_CYCLES`` register rather than the record, so that the memory image
does not depend on memory latency.

Errors and abort
----------------

======================================== ============ ======================
Error                                    Code         Result
======================================== ============ ======================
Unknown opcode                           0x01         Job aborted
Reserved field not 0                     0x02         Job aborted
Illegal format or format pair            0x03         Job aborted
Field out of range                       0x04         Job aborted
Address or pitch misaligned              0x05         Job aborted
Training feature in the inference build  0x06         Job aborted
JOB or SIGNAL out of place               0x07         Job aborted
SLVERR on a DMA read                     0x10         Job aborted
DECERR on a DMA read                     0x11         Job aborted
SLVERR on a DMA write                    0x12         Job aborted
DECERR on a DMA write                    0x13         Job aborted
SLVERR on an ``out=mem`` result write    0x14         Job aborted
DECERR on an ``out=mem`` result write    0x15         Job aborted
SLVERR on a ring fetch                   0x20         Job aborted, ring halts
DECERR on a ring fetch                   0x21         Job aborted, ring halts
SLVERR on a completion record write      0x22         Logged, ring continues
DECERR on a completion record write      0x23         Logged, ring continues
Semaphore overflow                       0x30         Job aborted
Job watchdog expired                     0x31         Job aborted
FP exception with ``flag_mode`` 2        0x32         Job aborted
Bad JOB length                           0x40         Ring halts
Job does not end in SIGNAL               0x41         Job aborted, ring halts
======================================== ============ ======================

An illegal descriptor is found when it is decoded, before it runs; the
descriptors before it in ring order may still run. When a descriptor breaks
several rules, its code is the first of ``ERR_OPCODE``, ``ERR_RESERVED``,
``ERR_TRAINING``, ``ERR_FORMAT``, ``ERR_FIELD`` and ``ERR_ALIGN`` that
applies. The header fields ``signal_en`` and ``signal_sem`` must be 0 in a
JOB, SIGNAL or WAIT, and ``irq`` must be 0 in every descriptor but a SIGNAL
(``ERR_RESERVED``). A WAIT with ``target_queue`` 3 is ``ERR_FIELD``.

The first error of a job decides its record; later ones are ignored. When
several errors arise in the same cycle, the record takes the first of an
engine error (DMA, then array, then VQ), a semaphore overflow, a watchdog
expiry, and an error of the descriptor at the dispatch point. The record's
``index`` is the failing descriptor's position for decode, engine and
ring-fetch errors, and 0 for a semaphore overflow or a watchdog expiry. A
descriptor that has already been placed in a queue when an abort begins
does not run.

An abort stops dispatch and tells every engine to stop at its next safe
point. Engines issue no new AXI requests and no new scratchpad writes, wait
for every outstanding AXI response, and return to idle. The queues are
flushed, the semaphores are cleared, the completion record is written with
the error status, the error log captures the error if it is empty, and
``IRQ_STATUS.JOB_ERROR`` is set at the record's B response whatever the
SIGNAL asked for. The command processor then keeps fetching, following
``TAIL`` and never passing it, and discards descriptors up to the end of
the job given by the JOB's length. The discarded descriptors are not
checked, and a ring-fetch error on one of them is ignored. ``HEAD`` then
advances past the job, and the next job starts normally. Until the discard
reaches the job's end, ``HEAD`` stays at the job's JOB and
``STATUS.JOB_ACTIVE`` stays 1. Scratchpad regions and system memory that
the aborted job was writing are undefined afterwards. So are the ``flags``
of the aborted job's record.

The job watchdog counts cycles from the dispatch of the JOB. The count is
1 in the cycle after the dispatch and grows by one every cycle. When
``WATCHDOG`` is not 0 and the count reaches it while descriptors of the job
are still being dispatched or while its SIGNAL waits for the job to retire,
the job is aborted with ``ERR_WATCHDOG``. The SIGNAL waits until the cycle
in which the completion record write begins, so the cycles between the last
retirement and the record write still count. The watchdog does not apply
once the completion record write has begun or an abort is under way.

Ring halt
~~~~~~~~~

A ring halt stops fetching, because the command processor can no longer
trust the ring. ``HEAD`` stays at the JOB of the job that caused it,
``CONTROL.ENABLE`` is cleared, ``STATUS.HALTED`` and
``IRQ_STATUS.RING_HALT`` are set, and the error log captures the error if
it is empty. The descriptors fetched ahead are dropped, and
``STATUS.STOPPED`` rises when every engine is idle and every ring fetch
has returned.

* A malformed JOB (see `Jobs`_) halts the ring at once. No record is
  written.
* A job whose last descriptor, by the JOB's length, is not a SIGNAL is
  aborted with ``ERR_JOB_NO_SIGNAL``, its record is written, and then the
  ring halts.
* SLVERR or DECERR on a ring fetch aborts the current job with status 2 and
  its record is written, and then the ring halts. The record's
  ``fault_addr`` is the address of the descriptor that could not be read.
  When the failing fetch belongs to no job yet (the JOB itself could not be
  read), no record is written and ``ERR_JOB`` is 0. A fetch error is acted
  on only when the dispatcher reaches that descriptor in ring order, so a
  failed fetch ahead of the running job does not disturb it.

You can then correct the ring, rewrite ``HEAD`` if you want, and set
``ENABLE`` to restart at ``HEAD``.

.. include:: scratchpad.rst
.. include:: dma.rst
.. include:: array.rst
.. include:: numerics.rst
.. include:: vq.rst
.. include:: softmax.rst
.. include:: sparsity.rst
