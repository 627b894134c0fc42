Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was worked through it
later. Each row below is a fault that held for the plan, with its failing
case, its severity, the fix now in the specification and the test or run
that covers it. The state column says whether that test runs in the
regression today.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 16 8

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - 1
     - Two descriptors of one queue touch the same scratchpad bytes: a
       store of X followed by a load into X, a load into X followed by a
       store of X, or a K-split GEMM pair whose second half reloads the
       first half's output while it is still being drained. The result
       depends on AXI timing.
     - High
     - The command processor lets a descriptor start early only when its
       read and write footprints do not conflict with those still in flight
       in its queue.
     - ``cmd_footprint`` (command processor), ``top_hazards`` (top level)
     - Runs
   * - 2
     - An E4M3 x E2M3 GEMM: a B block spans two scratchpad words, the
       second word loses arbitration, a bubble falls between the block's
       halves, and the first half is aligned to its own maximum.
     - High
     - A block's K-steps enter the array back to back. The first starts
       only when every lane holds the whole block and its scale.
     - PE checker assertion on back-to-back block steps (``pe_training``), ``array_contention``
     - Runs
   * - 3
     - The array queue is full behind a WAIT whose signaller is a DMA load,
       and ring-fetch data reaches the R channel ahead of the load's beats
       and is not accepted, so the load never finishes.
     - High
     - Every AXI read requester reserves room for a whole burst before it
       issues AR, including the ring fetcher.
     - ``cmd_fetch_reserve``, ``top_fetch_behind_wait``
     - Runs
   * - 4
     - Abort cases: HEAD jumped past TAIL for a job still being written, a
       JOB of length 0 was aborted forever, and an aborted job whose SIGNAL
       was never fetched raised no interrupt.
     - High
     - After an abort the command processor discards up to the job's end
       while following TAIL. A malformed JOB halts the ring, and a job not
       ending in SIGNAL is aborted and then halts it. Every abort sets
       ``JOB_ERROR``.
     - ``cmd_abort_tail_late``, ``cmd_abort_length0``, ``cmd_abort_no_signal``, ``top_ring_faults``
     - Runs
   * - 5
     - A ring-fetch SLVERR inside a job left a WAIT pending on a signaller
       that was never fetched, wrote no record, and a restart met loads
       still in flight.
     - High
     - A fetch error aborts the job first with a fetch-error record, then
       halts the ring with HEAD at the job's JOB. The stopped state begins
       only when every engine is idle.
     - ``cmd_fetch_error_restart``, ``top_ring_faults``
     - Runs
   * - 6
     - CONV with C=3 or C=24 in an MX format: an im2col block spans two
       pixels with two scales, so one pixel's products get the other's
       scale.
     - High
     - Each kernel tap contributes whole blocks with the channels past C
       zeroed, and pixel and tap pitches are multiples of 32 bytes.
     - ``array_conv`` (C=3 with 7x7 stride 2, and C=24), model self-test against onnxruntime
     - Runs
   * - 7
     - A misaligned DMA load split each 64-byte beat into three word
       writes, two of them read-modify-writes, which limited the load to
       two thirds of port rate.
     - Medium
     - Each burst context keeps a carry of up to 31 bytes, so a beat writes
       whole words and only burst ends are partial.
     - ``dma_align`` and ``dma_rates`` (misaligned load at 0.985 beats per cycle)
     - Runs
   * - 8
     - Target 4 was counted only from the first K-step, so AXI latency and
       stalls never counted, and a stripe-first walk needed all of B at two
       beats per cycle.
     - High
     - Panel tile walk, and utilization counted from the first operand read
       request to the last store's B response.
     - ``top_perf`` (first panel grown as operands arrive) and
       ``top_perf_tiled`` (equal 64x64 tiles)
     - Runs; ``top_perf`` 95.3%, ``top_perf_tiled`` 91.5%
   * - 9
     - A same-cycle grant across 36 ports and 32 banks takes about 2.7 ns,
       over the 2.5 ns period.
     - High
     - Ports are valid/ready with a two-entry queue at the crossbar, banks
       register requests and drive the macros from flops, and the
       read-return mux is registered.
     - ``make synth-dv_spm``
     - Runs outside CI; +92.1 ps before repair at 2.5 ns with the DMA write
       windows
   * - 10
     - Transposed BF16 needs four words per lane per cycle on one-word
       ports, which gives a quarter of the BF16 rate.
     - Medium
     - Each side has a transpose stage that reads four stored rows per
       cycle, spread over every lane port of that side, and builds one
       K-step for all lanes per cycle. Each reader holds 32 cycles of
       stored rows, and a tile starts once every reader holds its words
       of the first 24 stored rows, so random stalls are ridden out as in
       a lane, at up to 2 cycles of start latency.
     - ``array_transpose``, ``array_transpose_rate`` (100% busy transposed
       and untransposed with ideal, 20%-stall and 32-bank models, and on
       stall seeds 35 and 61 in every mode),
       ``top_transpose``, ``top_transpose_rate``, ``top_transpose_limits``,
       ``top_backward_chain``
     - Runs; seeds 35 and 61 lost K-steps with B transposed under a wait
       for 16 stored rows
   * - 11
     - Depthwise convolution reads a new pixel word per tap per row and is
       bound by scratchpad reads at about one tap per PE per cycle.
     - Low
     - None, because no requirement sets a depthwise rate. The
       specification states the measured rate.
     - ``array_conv_rate`` reports the DWCONV rate
     - Runs
   * - 12
     - Sixteen outstanding writes of 25 beats do not cover 400 cycles of
       latency, so 1 KiB row stores reach only 62% of port rate.
     - Medium
     - Contiguous rows merge into bursts of up to 32 beats, and the
       specification states the rate for shorter rows.
     - ``dma_rates``, contiguous and strided stores
     - Runs
   * - 13
     - WAITs of two queues on one semaphore in the same cycle had no
       defined winner.
     - Low
     - Fixed order DMA, array, VQ, with at most one decrement per semaphore
       per cycle.
     - ``make formal`` (semaphore proof), semaphore checker in every command processor test
     - Runs
   * - 14
     - Scratchpad writes had no completion response. A DMA load's last
       word could still wait in a busy bank's queue when the load signalled
       its semaphore, and the next GEMM's operand lane, which has priority,
       read the stale word.
     - High
     - Each port reports committed writes (``wdone``). Engines count
       outstanding writes and retire, signal or report idle only at zero.
     - ``spm_eight_banks`` (``wdone`` accounting), done-after-commit checks in ``dma_*``, ``vq_*`` and ``array_*``
     - Runs
   * - 15
     - With a queue depth of 8, software that emits ten WAIT and load pairs
       ahead of the GEMMs that signal them fills the DMA queue, so the
       GEMMs are never placed and the job hangs.
     - High
     - Software must order the ring so that every WAIT can be satisfied by
       earlier descriptors. The reference model and the test generator
       check the rule.
     - Model self-test ``test_order``
     - Runs
   * - 16
     - HEAD was published per descriptor, so after a ring-fetch error it
       moved back over entries that software had already reused for later
       jobs.
     - High
     - HEAD advances only past whole jobs, after the completion record's B
       response, and a job must be shorter than the ring.
     - ``cmd_fetch_error_restart``
     - Runs
   * - 17
     - A training GEMM with ``out=mem`` had no error path for its result
       writes and could retire before their B responses, so SIGNAL reported
       success while gradient writes were missing or still in flight.
     - High
     - Such a GEMM retires only after every B response, and SLVERR or
       DECERR on those writes aborts the job.
     - ``array_out_mem``, ``top_out_mem`` (GEMM), ``array_conv_out_mem``,
       ``top_conv_out_mem``, ``top_conv_store_error`` (CONV and DWCONV)
     - Runs
   * - 18
     - A DMA load with two rows whose destination rows overlap gives a
       result that depends on which row's read data returns first.
     - Medium
     - A DMA descriptor whose destination rows or planes can overlap is
       illegal.
     - ``cmd_dma_overlap``, model self-test
     - Runs
   * - 19
     - ``RING_BASE`` or ``HEAD`` written in the last cycle of the stopped
       state was missed by the fetcher's copy, so the first fetch after
       ``ENABLE`` used the old base or head.
     - High
     - The fetcher holds one cycle past its flush and takes both copies in
       that cycle.
     - ``cmd_ring_base_restart``, ``cmd_head_restart``
     - Runs
   * - 20
     - CONV and DWCONV reads and results were not checked against the
       scratchpad size, so a descriptor past the end wrapped instead of
       being refused.
     - Medium
     - The decoder finds the highest input row and column read, with stride
       gaps and padding, and checks every range. The footprint is now the
       bounding range on each side instead of the whole scratchpad.
     - ``cmd_conv_bounds``, ``cmd_conv_bounds_random``,
       ``cmd_conv_footprint``, ``top_overlap_inference``,
       ``top_overlap_conflicts``
     - Runs
   * - 21
     - A BF16 CONV summed only the first four channels of each 32-channel
       block of a tap, and a BF16 DWCONV gave zero.
     - High
     - A BF16 tap runs as eight groups of four channels, and a BF16
       depthwise block is read at its channel offset.
     - ``array_conv_bf16``, ``array_dwconv_bf16``, ``top_bf16_conv``
     - Runs
   * - 22
     - DMA loads stalled behind one busy bank while operand lanes streamed
       (0.55 beats per cycle), and four descriptors in flight per queue
       limited streams of 4 KiB loads.
     - Medium
     - DMA write ports issue through an eight-entry window to any free
       bank, and each queue keeps eight descriptors in flight.
     - ``top_dma_under_gemm`` (1.000 beats per cycle), ``top_dma_stream``
       (0.992 beats per cycle)
     - Runs; the array-busy check of ``top_dma_under_gemm`` is a known issue
       (on an 8x4 build the bank arbiters' state at the GEMM's start loses
       the cycles, not the loads)
   * - 23
     - With two entries, the DMA write window counted one write completion
       twice, so a semaphore could be signalled before every write was
       committed.
     - High
     - Completions are counted per tag in request order, at most three a
       cycle, and never before the bank commits the write.
     - ``make formal`` (window proofs, bounded at depth 12),
       ``dv_spm_window_checker`` in every scratchpad test
     - Runs
   * - 24
     - An array descriptor behind a disjoint one that stores to system
       memory starts only after that one's last B response, so the array
       idles for the write latency.
     - Medium
     - The writer numbers its scratchpad writes and its stores, queues each
       descriptor's last numbers in a four-entry retire FIFO and retires the
       oldest once its commits and B responses are in, so the next
       descriptor drains meanwhile.
     - ``top_overlap_store_latency``, ``array_out_mem_overlap``
     - Runs
   * - 25
     - A merge operand registered a stage early made the accumulator's
       reversed difference take the block value unshifted, which is wrong
       when a block exponent below 1 meets a subnormal phase (extreme
       scales).
     - High
     - The reversed difference shifts its operand as the forward one does.
       A unit test rounds the largest subnormal up to the smallest normal.
     - ``top_corners``, ``pe_training`` (``test_subnormal_round_up``)
     - Runs
   * - 26
     - The vector unit's FP32 multiplies and the GELU's Horner steps put
       the partial-product selects, each driving a full row, and a carry
       chain in one stage, so the full-size synthesis missed 2.5 ns by
       19.5 ps at 16 endpoints.
     - Medium
     - The partial products are reduced to a sum and a carry row by 3:2
       adders in one stage and added in the next, at the same latency. The
       clamp of Phi was shown never to fire over every input and removed.
     - ``make synth`` (vector unit +43.3 ps), ``vq_vec_gelu_accuracy``
     - Runs outside CI
   * - 27
     - Under abort a DMA load offered a scratchpad write that was already
       queued for its port in the second abort cycle, against the rule that
       nothing more is written once the abort is seen. Only the aborted
       load's own destination was written.
     - Low
     - From the second abort cycle on, queued words that a port has not
       yet seen are dropped and their completion counts given back. A write
       already offered stays until it is taken.
     - ``dma_abort_walk`` (144 aborts swept over a strided walk),
       ``dma_stress_1`` to ``dma_stress_4``
     - Runs
   * - 28
     - A double-buffered job of equal 64x64 tiles, whose next tile's loads
       are queued right behind the current tile's, missed target 4
       (89.1%), because the memory chose at random among a deep backlog of
       ready bursts and the younger descriptor's bursts overtook the older
       one's last ones.
     - Medium
     - The DMA holds the read beats in flight of every descriptor but the
       oldest under a cap that follows the measured round trip, so the
       memory never holds much more than the round trip needs.
     - ``top_perf_tiled``, ``dma_read_cap``, the read-cap assertions of
       ``dv_dma_ld_checker``
     - Runs
   * - 29
     - A GEMM storing its results to system memory at a 400-cycle write
       latency was bound by its stores, because the writer kept 16 stores
       in flight and took a burst only every second cycle.
     - Medium
     - The writer keeps up to 512 stores in flight, tracks their addresses
       as runs in a 32-entry table and reloads its AW/W register in the
       cycle it is taken.
     - ``array_out_mem_rate_1`` to ``array_out_mem_rate_3``
     - Runs
   * - 30
     - A store error on an early row of a descriptor with more than 2,048
       later stores retired as clean, because the 12-bit difference of the
       write numbers wrapped.
     - High
     - The writer stops issuing once 1,024 writes are ahead of the oldest
       waiting descriptor, and a held error's number is kept within 1,536
       of the issued stores, so every difference stays below 2,048.
     - ``array_out_mem_writer`` (``long_store_error``,
       ``sequence_stall``)
     - Runs
   * - 31
     - A read cap set from the shortest recent round trip sinks to its
       floor of 64 beats when the memory latency varies from burst to burst
       (0 to 400 cycles), and loads fall to 0.33 to 0.45 beats per cycle.
     - High
     - The oldest descriptor in flight reads uncapped, and the cap of the
       others follows the mid-point of the shortest and longest of eight
       timed trips, whose backlog settles near 128 beats.
     - ``dma_latency_spread``, ``dma_read_cap``, ``top_perf_tiled``
     - Runs
   * - 32
     - The depthwise channel offset, a multiply of the channel group by
       the block size, sat in front of every lane's tile address, and the
       full-size synthesis missed 2.5 ns by 16.2 ps there.
     - Medium
     - The offsets are registered together with the channel.
     - ``make synth`` (+8.4 ps), ``array_dwconv``, ``array_dwconv_bf16``,
       ``top_dwconv``
     - Runs; ``make synth`` outside CI
   * - 33
     - A DMA descriptor taken in the same cycle as an SLVERR or DECERR of
       an earlier one was not killed. It issued its bursts inside the
       aborted job, so a later store wrote system memory.
     - High
     - The descriptor slot taken in the error cycle is killed with the
       later ones, and the DMA checker asserts that no done follows an
       error done before the abort.
     - ``dma_error_take`` (48 offers), ``top_dma_error_take`` (82
       offsets; the old RTL fails 4), ``dma_long_trip``
     - Runs
   * - 34
     - ``DESC_RETIRED`` after an aborted job depended on how many
       descriptors of other queues had finished before the abort, so no
       model could predict it and no test compared it.
     - Medium
     - The counter grows by a job's length at the B response of its
       status 0 record and not at all for an aborted job. The model
       predicts it for every ring, and a command-processor assertion ties
       each increment to the job's length.
     - ``top_dma_errors``, ``top_ring_faults``, the command-processor abort
       tests, every netlist ring (``make gate-test``)
     - Runs; the netlist rings outside CI
   * - 35
     - The operand lanes of a GEMM that starts after another met on one
       half of the banks in its first K-steps, because every lane first
       read the scales of four tiles and the first K-step started with a
       single block in the slowest lane. Gaps of 1 to 4 cycles followed, 14
       to 50 K-steps in.
     - Medium
     - A lane reads a later tile's scales only in cycles without a data
       read, and a tile that starts from an idle array waits until every
       MX floating-point lane holds three words beyond its block (2 cycles
       of start latency).
     - ``top_dma_under_gemm`` (busy 1.0000 beside the loads and alone),
       ``array_rate``, ``top_perf``
     - Runs
   * - 36
     - With M not a multiple of the array's rows, the drain marked a PE
       row that stores nothing as the descriptor's last, so the retire
       queue held that row while the descriptor's real last row went out
       with four descriptors waiting.
     - Medium
     - The drain marks the last row that the descriptor stores. The
       writer checker asserts that a descriptor's last write waits for
       room in the retire queue.
     - ``top_retire_queue``, ``array_out_mem_writer``
       (``out_mem_retire_partial``)
     - Runs
   * - 37
     - The specification did not say whether a transposed operand with a
       pitch of 0, or with stored rows that overlap, is legal.
     - Low
     - Both are legal, and each element reads the bytes at its own
       address.
     - ``top_transpose_limits``
     - Runs
   * - 38
     - A ``HEAD`` or ``RING_BASE`` write that took effect in the last cycle
       in which a ``STATUS`` read returned ``STOPPED`` = 1 was refused with
       SLVERR, because the write was checked against the stopped state a
       cycle later than a read saw it, and the first ring fetch came 4
       cycles after ``STOPPED`` fell instead of 3.
     - Medium
     - Ring register writes are checked against the same registered
       ``STOPPED`` that a read returns, and the fetcher takes ``HEAD``,
       ``RING_LOG2`` and ``RING_BASE`` from the registers in the cycle after
       its hold, so the first fetch comes 3 cycles after ``STOPPED`` falls.
     - ``top_doorbell_enable_race``, the register checker's
       ``a_status_stopped`` and ``a_rws_status``
     - Runs
   * - 39
     - The full-size synthesis missed 2.5 ns in three places this round:
       by 100.9 ps from the issue's busy flag (fanout 102) through the tile
       start into the transpose stages' counters, by 61.3 ps from the
       store engine's B ID through its slot lookup and the error age
       compare into the DMA fault fields, and by 37.2 ps in the
       convolution walker's wrap compare.
     - Medium
     - The issue keeps a registered free-slot flag, the store engine
       registers the B response's slot with its ID, the fault fields load
       without the age compare, and the walker decides each lane's wrap a
       stripe ahead. The drain's FP32 adder is kept whole in synthesis, so
       its eight copies come out alike.
     - ``make synth`` (+46.7 ps, TNS 0), ``array_transpose_rate``,
       ``top_transpose_rate``, ``dma_error_take``, ``top_dma_error_take``,
       ``array_conv_rate``
     - Runs; ``make synth`` outside CI

Softmax
-------

The softmax plan was reviewed before design work by a reviewer who had only
the requirements and the plan. The reviewer found the tiled recurrence
correct (no ``alpha`` on the first tile with ``acc`` 0, a last VEC by
``1 / d``), ``d`` always between 1 and the key count, and the footprint
rules enough to order the statistics. The rows S1 to S7 are that review's
findings. S8 is a fault of the plan's limits found when the results below
2^-126 were tested, and the rows after it are faults found while the
feature was built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 16 8

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - S1
     - Scores near 10^4 with ``scale`` 1/sqrt(128): rounding ``scale * x``
       to FP32 before the maximum is subtracted moves an output by 2^-14.2,
       over the 2^-16 limit. An FP32 product with log2(e) breaks the power
       limit, and a power 2^-20 low compounds over 4,096 rescales of an
       ascending row to 2^-15.
     - High
     - ``y`` is one fixed-point product with 24 fraction bits and a 32-bit
       constant, the running maximum is an integer in the log2 domain, so
       every rescale is an exact exponent shift, and the specification
       derives the output limit.
     - ``softmax_rows_short``, ``softmax_rows_long``, ``model``
     - Runs
   * - S2
     - A row [0, -100] with ``init`` and ``norm``: the exact output
       3.7e-44 is subnormal and no FP32 value is within 2^-16 of it, and
       for [0, -200] the FP32 result is 0.
     - Medium
     - Relative limits apply to results of at least 2^-126, and an
       absolute error below, which S8 corrects to the relative limit times
       2^-126.
     - ``softmax_rows_short``; the band below 2^-126 in
       ``softmax_rows_subnormal``, ``softmax_model_subnormal`` and
       ``model_softmax_subnormal``
     - Runs
   * - S3
     - A causal tile on the diagonal with ``q0 = k0`` and C = 64: a
       partial pair of row 0 sees only masked columns, merging (-Inf, 0)
       with (-Inf, 0) gives exp(-Inf + Inf) = NaN, and the row's ``d``,
       ``1 / d`` and O become NaN although the row has a valid element.
     - High
     - The merge factor is exactly 1 for equal maxima and exactly 0 when
       the smaller maximum is -Inf, so (-Inf, +0) is the identity, and a
       fully masked row keeps (-Inf, 0) and ends with O = 0.
     - ``softmax_attention_masked``, ``softmax_attention_open``,
       ``softmax_specials``, ``vq_softmax_rowscale``, ``smx_rows_merge_directed``
     - Runs
   * - S4
     - Attention over 197 keys in tiles of 64: the last tile has C = 5, an
       MX output with C not a multiple of 32 was illegal, and zero padding
       gives the padded keys weight in ``d`` and P.
     - Medium
     - MX output allows a partial last block: columns past C are -Inf in
       the statistics, and their elements are written as zero without
       changing the block's scale.
     - ``softmax_attention_open``, ``softmax_attention_masked``,
       ``softmax_specials``, ``vq_softmax_mx``
     - Runs
   * - S5
     - The rate limit of 8,192 x 1.1 cycles for 256 x 256 also passed a
       design with no overlap of the two passes, and passes that fully
       overlap would need 32 powers and all four read ports, more with the
       statistics reads.
     - Medium
     - One 16-lane datapath interleaves the statistics pass and the output
       pass by groups of 16 rows, two reads per cycle with room for the
       statistics. The ideal stays 8,192 cycles.
     - ``softmax_rate_init``, ``softmax_rate_continue``,
       ``softmax_rate_short``, ``vq_softmax_throughput``
     - Runs
   * - S6
     - A row [0, -100] with ``flag_mode`` 2: the power of -100 underflows,
       sets underflow and aborts an ordinary softmax.
     - Low
     - SOFTMAX raises no underflow and traps only on invalid.
     - ``softmax_specials``, ``vq_softmax_specials``
     - Runs
   * - S7
     - VEC walks stripes of 16 columns, so with a row scale every cycle
       needs a new row's factor, and 16-byte records add half a read per
       cycle, which with a residual add cuts the rate to 89%.
     - Low
     - The statistics are four packed FP32 vectors, the factors are read
       ahead on ports that the source leaves free, and the stated rate
       allows one lost cycle in 32 with a residual add.
     - ``softmax_rate_vec``, ``vq_rowscale_throughput``
     - Runs
   * - S8
     - Rows whose outputs fall between 2^-130 and 2^-126: with ``d'`` and
       ``recip`` held in FP32 their roundings alone give an absolute error
       of up to 1.85 x 2^-149, over the plan's absolute limit of 2^-149.
       That limit was stricter below 2^-126 than the relative limit is at
       2^-126 (2^-16 of 2^-126 is 2^-142), so no arithmetic with FP32
       statistics could meet it.
     - Medium
     - Below 2^-126 the limit is the relative limit times 2^-126, as an
       absolute error: 2^-142 for the outputs and 2^-146 for the powers of
       two. The Accuracy section derives at most 2^-143.5 for the outputs.
     - ``model_softmax_subnormal``, ``softmax_model_subnormal``,
       ``softmax_rows_subnormal``
     - Runs
   * - 40
     - At the top level the VQ engine's command ready went unknown while
       the command processor's queue offered no descriptor: the ready
       term was chosen by the opcode of the unreset queue entry, and the
       SOFTMAX and VEC/QUANT terms differ after an abort and while a VEC
       runs.
     - High
     - The opcode selects the ready term only under a valid command. The
       VQ unit testbench now drives unknown descriptor fields whenever it
       offers none.
     - ``top_registers``, ``top_vq_edges``, ``softmax_chain_timing``,
       ``vq_softmax_rowscale``, ``vq_vec_ops``, the checker's ``a_known``
     - Runs
   * - 41
     - The command processor refused reserved bits in the fields of VEC
       operations that a descriptor does not enable, where the
       specification says those fields are not checked.
     - Low
     - Reserved bits of a VEC field are checked only when its operation is
       enabled, as the model does.
     - ``cmd_softmax_decode``, ``cmd_all``
     - Runs
   * - 42
     - A row-scaled VEC of 256 x 64 without a residual add took 8 cycles
       more than the same VEC without the row scale, 4 more than its
       deeper pipeline, because a factor word read in the same group as a
       source row held that row at the head of the queue when it lost its
       bank, and a factor read that won a bank filled the source port's
       queue.
     - Medium
     - The factors of each stripe are read up to eight words ahead on the
       ports the current group leaves free, tagged per port into an
       eight-word buffer, and held back from banks the engine's own words
       are about to use.
     - ``softmax_rate_vec``, ``vq_rowscale_throughput``, the VQ checker's
       factor tag and slot assertions
     - Runs
   * - 43
     - The first full-size synthesis with the softmax stage missed 2.5 ns by
       140.2 ps in the score's shift and rounding increment, by 96.9 ps in
       the scale constant's normalization and by 129.4 ps in a row-end
       adder's exponent compare.
     - Medium
     - The score and the scale constant take one more stage each, and the
       adder aligns both operands in place so that the compare runs beside
       the shifts.
     - ``make synth``, the ``smx_*`` and ``vq_softmax_*`` tests
     - Runs; ``make synth`` outside CI
   * - 44
     - The reciprocal's second Newton-Raphson step (a signed multiply and
       an add in one stage) met 2.5 ns by only 20.4 ps in the release 1.1
       full-size synthesis, and slacks of unchanged logic move by tens of
       picoseconds between netlists. With that step split alone, the first
       step (also a signed multiply and an add) missed by 4.7 ps.
     - Medium
     - Both steps multiply unsigned: the first by 2^24 + e1 as one product,
       the second by e2 + 2^15 into a carry-save pair that the next stage
       adds with the rest of the step. The row end takes 20 cycles, one
       more. The merge adder counts leading zeros on each difference ahead
       of the borrow select, the row close is decoded a cycle early, and the
       VQ sequencer steps its row-factor address by every count ahead of
       the read-port claims. Every result bit is unchanged.
     - ``make synth``, ``make synth-dv_vq``, ``smx_rows_recip_sweep``, the
       ``smx_*``, ``vq_softmax_*`` and ``softmax_rate_*`` tests
     - Runs; ``make synth`` outside CI

2:4 structured weight sparsity
------------------------------

The sparsity plan was reviewed before design work by a reviewer who had
only the requirements and the plan. The reviewer checked its bounds by hand
and with a small queue model of the ports, their two-entry queues and the
three-class arbiter. The rows P1 to P4 are that review's findings, and the
rows after them are faults found while the feature was built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 16 8

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - P1
     - Sparse E4M3 GEMM with K = 512: operand requests hold a bank in about
       70% of cycles, a single in-order drain port finds its bank free in
       about 30%, the next tile waits for a free accumulator buffer, and the
       array settles near 0.57 of its peak (0.85 at K = 1,024). The reload
       port has the same limit with ``acc=load``.
     - High
     - The drain and the reload each have a second port and send a tile's
       pending rows to either port, below the operand class.
     - ``array_sparse_streams`` (``sparse_rate``), ``array_sparse_rate``
       (32 tiles with the reload and drain ports in the bank model),
       ``array_rate``, ``array_out_mem_rate_*``, ``top_perf_sparse``
     - Runs; ``array_sparse_rate`` misses 90% at K = 1,024 with
       ``acc=load`` (see the known issues)
   * - P2
     - Sparse E4M3 GEMM with K = 1,024 and A at its 1 KiB pitch: with the
       bank map ``w[4:0] XOR w[9:5]`` the 16 lockstep A lanes use the 16
       banks of one half, which also take 2 B words a step, capping the
       array at 16/18 of its peak and the sparse target-4 job at about
       19,800 cycles against 19,275.
     - High
     - The bank map is ``w[4:0] XOR w[9:5] XOR (w[5] << 4)``, still a
       permutation within every 1 KiB, which places 8 A lanes in each half
       at a 1 KiB pitch.
     - ``array_sparse_streams`` (``sparse_rate``), ``top_perf_sparse``,
       every dense rate test, the scratchpad tests and proofs
     - Runs; ``top_perf_sparse`` misses its limit (see the known issues)
   * - P3
     - Sparse 3x3 CONV with MXFP6 weights and C = 128: a compressed tap is
       48 bytes, which the 32-byte tap rule refuses. Padded taps break the
       block layout, and at C = 32 in MXFP8 a padded tap needs 1.16 words a
       cycle from the B port, capping the rate at 86%.
     - Low
     - Compressed taps follow each other with no padding, so a sparse
       weight row is laid out as a sparse GEMM B row. Only rows start on
       32-byte boundaries.
     - ``sparse_conv`` against the model and onnxruntime on the
       decompressed weights, ``array_sparse_streams``
       (``sparse_conv_streams``), ``array_sparse_conv_speedup``,
       ``model_sparse``
     - Runs
   * - P4
     - A row holds NaN (or an E5M2 Inf) at a position that its group's
       indices leave out: the dense descriptor on the decompressed B and
       float64 give NaN, while a plain selection drops the element and
       returns a finite value, outside the bound of target 1.
     - Medium
     - A NaN-or-Inf flag per A position is formed once per row at the left
       edge and carried on the row bus, and each PE ORs the flags of its
       unselected positions into the block's NaN. Sparse then equals dense
       on the decompressed B on any data.
     - ``sparse_dense_equal`` (sparse and dense on the RTL),
       ``pe_training`` and ``pe_inference`` sparse special-value cases,
       ``model_sparse``
     - Runs
   * - 45
     - The full-size synthesis missed 2.5 ns before repair by 9.7 ps in every
       PE in the first merge cycle, from the operand's exponent through the
       exponent compare, the alignment shifters and the adders into
       ``u_fadd.magnitude_main_s1``. Its slack had moved between -93.7 and
       +16.4 ps across runs.
     - Medium
     - The operand's alignment against the block is registered with the
       operand, and the adder's second cycle aligns its own result for the
       bypass. The merge adders are Kogge-Stone trees, and the operand
       select no longer takes a same-cycle reload, which the reload rules
       exclude.
     - ``make synth``, ``make synth-dv_pe``, ``pe_training`` and
       ``pe_inference`` with the checker's ``a_merge_align_early``
     - Runs; ``make synth`` outside CI
   * - 46
     - The target-4 job with a 2:4 B took 20,274 cycles against 19,275.
       Its operand lanes read twice as often as in the dense job, so each
       store read waited at the head of a DMA read port until it aged after
       16 cycles, the stores fell behind the array, and 87 store requests
       were still to issue after the last K-step.
     - Medium
     - The DMA read ports age each request from its acceptance and after 4
       cycles, so the stores keep pace with the array. With the kept scale
       words of row 60 the job takes 19,061 cycles and meets its limit.
     - ``top_perf_sparse``, ``spm_reduced``,
       ``spm_eight_banks``, ``spm_full``, the arbitration proofs
     - Runs

Faults found after release 1.2
------------------------------

These faults were found in the release 1.2 tree and in the changes after
it, by tests and reviews of its claims. Joined reads change the scratchpad's arbitration, so their rule was
fixed before the RTL and the array testbench's bank model was written from it
apart from the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 16 8

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - 47
     - A CONV with more than 32 output channels, dense or 2:4 sparse, in any
       format pair: from the column tile that holds channel 32 on, A block
       ``j`` of a pixel is scaled by byte ``j + c0 / 32``, the next block's
       scale or the next pixel's. Every output of channels 32 and up is
       wrong. No test had more than 32 output channels.
     - High
     - The walk adds the channel tile's block offset to the A scale address
       only in DWCONV, whose lanes read the one block that holds the tile's
       channels. The other per-tile offsets of the walk were already
       DWCONV-only or right for CONV.
     - ``array_conv_wide``, ``array_conv_wide_small``,
       ``array_sparse_conv_wide``, ``array_sparse_conv_wide_small``,
       ``top_conv_wide_inference``, ``top_conv_wide_training``,
       ``top_conv_wide_shipped``
     - Runs
   * - 48
     - A 3x3 E4M3 CONV with C = 64 and packed input scales (2 bytes a
       pixel): every A lane reads its pixel's scale word at every tap, the
       16 lanes of a stripe ask one bank for the same word, and a tap takes
       about 16 cycles. 0.363 busy against full rate, DWCONV 0.123 and
       0.097, and the sparse CONV speedup 1.13 against 1.6. The rate figures
       had been measured against a scratchpad model without banks.
     - Medium
     - Joined reads: a read of a granted word on the second A ports is
       served by the grant (Scratchpad, Arbitration). That gave 0.932 for
       the CONV and 0.429 and 0.351 for the DWCONVs at the top level, and
       rows 60 and 61 mend the rest.
     - ``top_conv_rate_packed``, ``top_dwconv7_rate_packed``,
       ``top_dwconv3_rate_packed``, ``array_conv_bank_rate``,
       ``array_sparse_conv_speedup``, ``spm_join``, the scratchpad
       checker's join assertions
     - Runs
   * - 49
     - Reset asserted for 1 to 4 cycles with R beats and B responses
       outstanding: ``m_axi_rready`` and ``m_axi_bready`` are 1 from the
       first edge in reset, because the emptied R and B FIFOs show room.
     - Medium
     - Both readies are ANDed with the synchronized reset, and the Clock and
       reset section names them. A top checker holds every handshake signal
       that section names low while in reset.
     - ``top_reset_ready_inference``, ``top_reset_ready_training``, the top
       checker in ``top_reset``, ``top_reset_inference`` and
       ``top_reset_training``
     - Runs
   * - 50
     - Reset asserted during a scratchpad access: the macro enables are
       cleared by the asynchronous reset, so CE and WE move at any time in
       the cycle, inside the macro's setup and hold window, and a macro may
       write part of a word. Neither zero-delay simulation nor timing
       analysis can show it.
     - High
     - The flops that drive the macro enables are cleared at the first clock
       edge in reset. An access registered before reset is carried out
       whole, and a merge whose write half is still pending is not carried
       out (Scratchpad, Reset).
     - ``spm_reset_cut``, the SRAM pin checker in every scratchpad and top
       test, ``make gate-reset`` with the same check on the netlist macros
     - Runs; ``make gate-reset`` outside CI
   * - 51
     - The training build had no layout: ``make pnr`` laid out the PE and
       the tile with ``TRAINING = 0``, so the BF16 decode, the transpose
       stages and the result-store writer had no hold repair or routed
       equivalence.
     - Medium
     - ``make pnr`` lays out the training build of the PE and the tile, with
       the two transpose stages as proof units of their own.
     - ``make pnr``
     - Outside CI
   * - 52
     - The sparse CONV speedup was measured on an 8 x 8 input with 16 output
       channels against a scratchpad model without banks, not on the case
       that the Sparsity section states.
     - Medium
     - The check runs the stated CONV (C = 128, 16 x 16 outputs, 64 output
       channels) against the 32-bank model with packed input scales, and
       checks both results against the model.
     - ``array_sparse_conv_speedup``
     - Runs
   * - 53
     - A test on the known-issue list passed CI whatever it failed on, a
       data mismatch, a time-out or no result included, and a mutant whose
       test was listed counted as survived without a run.
     - High
     - A listed test passes only when every failure it shows matches the
       rate miss that its line allows. Rate figures are judged after every
       data check, and the MXINT8 sparse rate is a test of its own.
     - ``make test``, ``make mutants``
     - Runs
   * - 54
     - The coverage step judged only the line and branch percentages, so a
       missed cover point or an exclusion that matched nothing passed.
     - Medium
     - The report fails on any bin or cover property that is not hit and
       not excluded, and on an exclusion that matches no point.
     - ``make coverage``
     - Runs
   * - 55
     - The Registers passage said that a write to ``RING_BASE``,
       ``RING_LOG2`` or ``HEAD`` is checked against ``STOPPED`` as a read in
       the cycle the write takes effect would return it. The design checks
       it against the cycle before, so a write that takes effect in the
       first cycle in which ``STOPPED`` reads 0 is accepted, where the text
       said it answers SLVERR.
     - Low
     - The passage gives the cycle before. The STATUS read assertion's
       comment names the AR handshake cycle, as its property does.
     - ``a_rws_status``, ``top_doorbell_enable_race``
     - Runs
   * - 56
     - The run-table passage of the result stores put the moment a store
       stops waiting after its AW handshake. It comes two cycles before that
       handshake at the earliest.
     - Low
     - The passage says so. Read from the writer's RTL, not measured.
     - None
     - Text only
   * - 57
     - The address of a failing result store was stated as known five
       cycles after its error response, and a descriptor with a store error
       as retiring up to five cycles late. It is known six cycles after the
       B handshake at the AXI port, and the descriptor retires four cycles
       late when its last store fails and at most four otherwise.
     - Low
     - The passage gives the measured figures.
     - ``top_store_fault_timing``
     - Runs
   * - 58
     - The reference model gave the zero blocks of taps outside the input
       the scale 0x7F, where the specification and the RTL use 0x00. No
       result differs, because the elements are zero.
     - Low
     - The model uses 0x00.
     - ``model`` and every CONV test against the model
     - Runs
   * - 59
     - The Rate passage of the vector unit gave the row-scale cost over 72
       placements of the statistics as its only figure and named the factor
       reads as the cause. Over all 1,024 placements that the banks tell
       apart the cost is 68 to 151 cycles with a residual add, outside the
       stated 90 to 137, and the cycles are lost where the engine's reads
       meet its own destination writes.
     - Medium
     - The passage states how reads and writes meet and the cost at every
       placement of the statistics for its VEC.
     - ``softmax_rowscale_place`` (four placements), ``make rowscale-sweep``
       (all 1,024, outside CI)
     - Runs
   * - 60
     - A 3x3 E4M3 CONV with C = 64 and packed input scales was 0.932 busy at
       the top level against full rate, 0.857 with one scale word a pixel,
       and the 7x7 DWCONV 0.429 against 45%. Every lane read its scale word
       again at every kernel tap, the B lanes of neighbouring columns read
       the same scale word on ports that do not join, and one late lane
       stalls the array.
     - High
     - Each lane keeps its last scale word and takes it again without a
       read when the next scale word has the same address within one
       descriptor. The first scale word of a descriptor is always read.
     - ``top_conv_rate_packed``, ``top_conv_rate_scale_word``,
       ``top_dwconv7_rate_packed``, ``array_conv_bank_rate``,
       ``array_scale_reuse``, ``array_scale_rewrite``,
       ``top_scale_rewrite``, ``top_scale_layouts``, ``top_scale_abort``
     - Runs
   * - 61
     - The 3x3 DWCONV with C = 64 was 0.353 busy against 37%. Its 9-step
       tiles waited for the whole drain of the tile before them before
       their last block, because a PE showed each finished tile at once
       and a later one would have replaced a row still unread.
     - High
     - A PE keeps showing a finished tile until the drain has read its row,
       and a later finished tile waits in the other buffer. Only a tile's
       first block waits, for the drain of the tile two before it.
     - ``top_dwconv3_rate_packed``, ``array_conv_bank_rate``,
       ``array_pileup``, ``array_pileup_small``, ``array_pileup_dwconv``,
       ``top_short_tiles_inference``, ``top_short_tiles_training``,
       ``array_tile_sweep_1``, ``array_tile_sweep_2``
     - Runs
   * - 62
     - A GEMM, CONV or DWCONV whose results range overlaps one of its own
       scale ranges reads a kept scale word where a new read would return
       a result the descriptor has just written.
     - Low
     - The Lane ports passage states that such a descriptor gives undefined
       results.
     - None, the outcome is undefined
     - Not tested

   * - 63
     - The joined reads of the second A ports put a path from another
       port's queue head through its bank's grant and the join into the
       queue count that missed 2.5 ns by 2.8 ps in the full-size synthesis.
     - Medium
     - The join takes each bank's operand pick, which does not wait for the
       bank's class choice, and gates it with the bank's open bit last. The
       queue count picks between two values prepared ahead, the round-robin
       arbiters find their winner by a prefix OR, and the write window
       decodes a granted slot's tag one cycle after the grant. Arbitration
       and every port cycle are unchanged.
     - ``make synth`` (the join path +282.9 ps), ``spm_join``,
       ``make formal``, the scratchpad and DMA tests
     - Runs
   * - 64
     - Every PE's A input registers missed 2.5 ns by up to 939.0 ps in the
       full-size synthesis. One skew register per row drove the step
       markers into all eight PEs of the row, and row 0 took them from the
       issue stage's tile register and busy flag, through nets of 120 to
       900 pins that synthesis leaves unbuffered for layout.
     - High
     - Every PE takes its step markers from a register of its own: one
       copy per column of each row's last skew stage, and for row 0 copies
       of the tile fields, the busy flag and the sparse marker in the issue
       stage, whose tile field copies also gate row 0's B indices. The copies are kept apart in synthesis,
       equal their sources in every cycle and add no cycle.
     - ``make synth`` (PE input registers +433.5 ps), the copy assertions
       of the array checker, ``top_step_switch_inference``,
       ``top_step_switch_training``, ``top_step_switch_shipped``, the rate
       tests of the Array section
     - Runs
   * - 65
     - With the PE inputs mended, the worst full-size paths moved into
       logic that had met before: the VQ column walk into the read tag
       queues (-166.8 ps), the softmax FP32 adders' second stage
       (-53.2 ps), the lanes' scale word loads (-54.4 ps), the DMA
       load contexts (-66.1 ps), the softmax tag queue into the score path
       (-16.3 ps) and the softmax row close into the partials' merge
       (-78.5 ps). Each ran through nets of 20 to 60 pins on x1 cells or
       through a FIFO read mux.
     - Medium
     - The VQ factor reads check banks against registered claims and push
       read tags a cycle after the load from registers. The lanes split
       their scale loads in four groups, each from its own copy of the
       started flag. The DMA splitter registers a load burst's placement
       beside the burst. The softmax engine holds its tag queue's head in a
       register and empties a closing chunk under three copies of the close
       flags, and its FP32 adder adds the low bits of its sums in the first
       stage and counts leading zeros by a tree. No cycle of any operation
       moved.
     - ``make synth``, the VQ, softmax, lane, DMA and top-level rate tests,
       the copy and claim assertions of the lane, VQ, softmax and DMA
       checkers
     - Runs
