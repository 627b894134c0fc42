DMA
---

The DMA runs DMA.LD3D and DMA.ST3D descriptors from the DMA queue. It walks
each descriptor into contiguous segments, cuts the segments into AXI
bursts, and moves each burst between the AXI4 master port and the
scratchpad through two write ports (``DMA_WR0``, ``DMA_WR1``) and two read
ports (``DMA_RD0``, ``DMA_RD1``). Loads and stores can be in flight at the
same time, and up to eight descriptors can be held at once, so the next
descriptor starts while the bursts of the previous one are still out.

Segments and bursts
~~~~~~~~~~~~~~~~~~~

A segment is a byte range that is contiguous on both sides. Rows merge into
one segment when ``rows`` is 1 or when both row strides equal ``bytes``, and
the planes of such a descriptor merge too when ``planes`` is 1 or when both
plane strides equal ``bytes * rows``. When the rows merge and the planes do
not, each plane is a segment. Otherwise every row is a segment of its own.
Rows that are contiguous on one side only are not merged.

The DMA takes legal descriptors only, because the command processor rejects
the others with ``ERR_FIELD``. A merged range of a legal descriptor lies
inside the scratchpad, so a segment is at most 1 MiB long, and the DMA
forms only that many bits of its length. An illegal descriptor given to the
DMA directly moves undefined bytes.

Each segment is cut into INCR bursts of 64-byte beats, in address order. A
burst ends at the earliest of the segment's end, the 4 KiB boundary above
its first byte, and 32 beats from its first beat. So the first burst of a
segment whose start is not 64-byte aligned is shorter, and the later ones
start on a beat boundary. The address on AR or AW is the first byte of the
burst, which need not be aligned. A read burst fetches whole beats, so it
can read up to 63 bytes before and after the bytes it moves. A write burst
sets ``wstrb`` for exactly the bytes it moves.

============== ================================================================
Item           Rule
============== ================================================================
Read IDs       0 to 31, a free ID per read burst, lowest first
Write IDs      0 to 15, a free ID per write burst, lowest first
In flight      32 read bursts and 16 write bursts at most, and for every
               descriptor but the oldest with reads in flight no more read
               beats than the read cap (see `Read beats in flight`_)
AR issue       only when an ID is free and, for a younger descriptor, the
               burst's beats fit under the read cap; the R channel then
               waits only on the scratchpad write ports
AW issue       only when an ID is free; its W data follows from scratchpad
               reads and never waits on another AXI master
W order        W beats in AW order, ``wlast`` on each burst's last beat
R and B        ``bready`` is always high; ``rready`` drops only while the
               scratchpad write ports are full
============== ================================================================

Loads
~~~~~

Every read ID has a burst context: the scratchpad word the next beat starts
in, the byte rotation between the two sides, the first and last byte
offsets, and a carry of the previous beat's top 31 bytes. An R beat is
written as soon as it arrives, with the context its ID selects, so bursts
and their beats of different IDs can arrive in any order and interleaved.
A beat writes at most two whole 32-byte words, and the last beat of a burst
can add a third. Only the first and the last word of a burst can be partial
writes. Words go to whichever write port has room, and up to two words wait
in a spill register when both are busy. The two write ports carry no order
between them, which is safe because the destination of a load never
overlaps itself. Each of the two scratchpad ports takes the words into a
reorder window (see `DMA write window`_), so a word whose bank an operand
lane holds does not stop the words behind it.

A load retires when all its beats have been written and the scratchpad has
counted every one of its words as committed (``wdone``). Each write port
counts its writes in the order it took them, so the DMA numbers the words it
sends to each port and keeps, for every descriptor, the number of its latest
word on each port. The descriptor's words are committed once ``wdone`` has
counted past both numbers and none of its words waits in the spill register.
R beats of later descriptors are written meanwhile, so loads that follow
each other run at the full rate.

An R beat with SLVERR or DECERR is not written.

Read beats in flight
~~~~~~~~~~~~~~~~~~~~

The DMA counts the read beats it has requested and not yet received. When
every read in flight belongs to the descriptor that is issuing, which is
then the oldest with reads in flight, its next burst issues as soon as a
read ID is free. Any other burst issues only when its beats fit under the
read cap, which follows the round trip of the memory.

One burst at a time is timed from its AR to its first R beat. The DMA keeps
the shortest and the longest trip of each group of eight, and after the
eighth it sets the cap 64 beats above the mid-point of the two. The first
trip after reset sets the cap to the trip plus 64 at once. The cap is 512
beats after reset and stays between 64 and 512, so a burst always fits once
the reads before it are back. A trip is timed up to 1,023 cycles and
counts as 1,023 when it takes longer, so trips of 448 cycles or more give
the cap of 512.

The cap keeps the memory from holding many more ready bursts than it needs
to keep the R channel busy. A memory can return ready bursts of different
IDs in any order, so with a deep backlog the bursts of a younger descriptor
overtake the last bursts of an older one, and the older descriptor is done
late. This matters when software loads the operands of two GEMM tiles back
to back and the array waits for the first tile only. The oldest descriptor
has nothing to overtake, so a single long load keeps up to 32 bursts in
flight whatever the cap.

The cap settles because a backlog in the memory lengthens the longest trip
by about the backlog and leaves the shortest near the latency. With a fixed
latency L and a backlog of B beats above it, a group gives a cap of about
L + B/2 + 64, so the next backlog is about B/2 + 64. The backlog therefore
settles near 128 beats, and each group halves its distance from there,
from above or below. The longest trip alone would feed its own backlog back
into the cap and drive it to 512. When the latency changes from burst to
burst, the mid-point follows the middle of the spread rather than its
shortest trip, which keeps enough reads in flight for the full rate. A drop
in the latency takes a few groups to reach the cap, because the backlog it
leaves behind lengthens the trips of those groups.

Stores
~~~~~~

Stores run in order through one path. A burst gets its ID, goes out on AW,
and then its scratchpad words are read over both read ports, two words a
cycle in alternating order. Each read port reserves room for 12 words of
read data, so a read is sent only when its data has room. The data returns
in request order, is realigned through one carry word into beats, and is
written on W with ``wstrb`` set for the bytes that move. Bursts of one
segment share the realignment, so a word that two bursts need is read once.
A store retires when the B responses of all its bursts have arrived.

Descriptors, done and abort
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Descriptors are taken while a slot is free and the DMA is neither halted nor
aborting, and they report done in the order taken. The done of a load comes
after its last scratchpad write is committed, the done of a store after its
last B response.

On an SLVERR or DECERR response the DMA issues no further burst of that
descriptor or of any later one, and it takes no new descriptor. A
descriptor taken in the cycle that the error reaches the descriptor slots
counts as a later one. Earlier descriptors still complete and report done.
Once every burst of the failing descriptor is back, it reports done with
``error`` set, the code and, as ``fault_addr``, the first byte address of
the burst that failed (the AR or AW address). When several of its bursts fail, the first response to arrive
decides. Bursts of later descriptors that are already out are drained.

============================= ======= ==========================================
Response                      Code    Fault address
============================= ======= ==========================================
SLVERR on an R beat           0x10    First byte of the read burst
DECERR on an R beat           0x11    First byte of the read burst
SLVERR on a B response        0x12    First byte of the write burst
DECERR on a B response        0x13    First byte of the write burst
============================= ======= ==========================================

While ``cmd_dma_abort`` is high the DMA takes no descriptor, reports no
done, issues no new AR or AW (a request already waiting in its two-entry AR
or AW output queue still goes out), writes nothing more to the scratchpad,
and drops the descriptors it holds. The write ports come from flops, so a
write can still be offered in the first cycle of the abort, and a write
that a port was offered and has not taken yet stays offered until it is
taken. The DMA still completes the W data of every AW it has issued,
reading the scratchpad for it, and it waits for every R beat, B response
and scratchpad read it has outstanding. ``dma_cmd_idle`` then rises.
After an abort the bytes that the aborted descriptors were writing, in the
scratchpad or in system memory, are undefined.

Reset empties every queue and context. No AXI or scratchpad request is
driven while ``rst_n`` is low, and a descriptor offered in the first cycle
after reset is taken.

An AR carries an ID only when no burst on that ID is outstanding, and an
AW likewise (from AW to B). The bound checker asserts this at the DMA's
ports in every DMA and top-level test, and SymbiYosys proves it with PDR,
so without a depth bound, in ``dv/formal/dma``. The harness's memory returns
R beats only for read IDs in flight and a B response only after the last W
beat of its burst. Read and scratchpad data are tied to zero, because the
ID logic does not depend on them.

============================ ============ ======== =========
Run                          IDs          Result   Time
============================ ============ ======== =========
``dv_dma_ld.sby ids4``       4 read       Proved   27 s
``dv_dma_ld.sby ids32``      32 read      Proved   258 s
``dv_dma_st.sby ids4``       4 write      Proved   79 s
``dv_dma_st.sby ids16``      16 write     Proved   87 s
============================ ============ ======== =========

AXI port
~~~~~~~~

``dv_axi_mux`` shares the master between the DMA, the command processor and,
in the training build, the drain writer. AR is arbitrated round robin
between the DMA and the command processor, and AW round robin among all
three. A W order queue of 32 entries records the owner of each granted AW,
and W beats are taken only from the owner at its head, so W follows AW
order. R beats go to the DMA for IDs 0 to 31 and to the command processor
for ID 32. B responses go to the DMA for IDs 0 to 15, the command processor
for ID 32 and the drain writer for ID 33. A response with any other ID is
taken and dropped. Every channel passes through a two-entry queue in the
mux, so each AXI output comes from flops.

Rates
~~~~~

The figures below were measured by the ``dma_rates`` test, with a memory
model that returns read data 400 cycles after AR, B responses 400 cycles
after the last W beat, no stalls, and scratchpad ports that are always
ready with 6 to 9 cycles of read latency and commit writes in order 3 to 7
cycles after taking them (5 to 9 for a partial write). The stream rate
counts beats from the first to the last data beat. The total rate also
counts the latency from the first descriptor to the last done. The rows
with 32 descriptors issue them back to back at consecutive addresses.

===================================== ====== =========== ==========
Transfer                              Beats  Stream rate Total rate
===================================== ====== =========== ==========
Load 128 KiB, aligned                 2048   1.000       0.829
Load 128 KiB, offsets 7 and 19        2049   0.985       0.819
Load 1 KiB rows, strided              2048   1.000       0.829
Load 1 KiB rows, strided, misaligned  2176   1.000       0.837
Load 256 B rows, strided              1024   0.342       0.300
Load 64 B rows, contiguous            1024   1.000       0.709
Load 4 KiB, 32 descriptors            2048   1.000       0.829
Store 128 KiB, aligned                2048   1.000       0.827
Store 128 KiB, offsets 7 and 19       2049   1.000       0.827
Store 2 KiB rows, strided             2048   0.999       0.827
Store 1 KiB rows, strided             2048   0.623       0.551
Store 64 B rows, contiguous           2048   0.999       0.827
Store 256 B rows, strided             1024   0.160       0.150
Store 4 KiB, 32 descriptors           2048   1.000       0.827
===================================== ====== =========== ==========

A misaligned load writes 65 words for 32 beats, one more than the two write
ports can take in 32 cycles, so it runs at 64 of 65 beats. Short rows that
do not merge are bound by the IDs: a load runs at ``32 * beats / 400`` beats
a cycle and a store at ``16 * beats / (400 + beats)``, so stores need rows of
27 beats or more, and loads 13 or more, to reach the full rate.

Two top-level tests measure loads through the command processor and into a
busy scratchpad, with 400 cycles of read latency and no stalls. The rate
counts R beats from the first to the last.

========================================== ====== ========== =========================
Transfer                                   Beats  Rate       Test
========================================== ====== ========== =========================
Load 4 KiB, 64 descriptors in one job      4096   0.992      ``top_dma_stream``
Load 16 KiB, 16 descriptors, beside an     4096   1.000      ``top_dma_under_gemm``
MXFP8 GEMM of 128x128x1024
========================================== ====== ========== =========================

The DMA queue keeps eight descriptors in flight, which covers the latency
for descriptors of 4 KiB and more (four in flight gave 0.545 for the first
row). Beside the GEMM the operand lanes win every bank they ask for, and
the load words wait in the scratchpad's reorder windows for free banks.
The array issued a K-step in every cycle of the 4,097 cycles that the load
data took. From its first to its last K-step the GEMM kept 99.96% of its
cycles busy beside the loads and 99.99% alone, 8,195 and 8,193 cycles for
8,192 K-steps.

The read cap was measured with the tiled form of the MXFP8 GEMM of
256x256x1024 (``top_perf_tiled``): 16 output tiles of 64x64 whose operand
panels are loaded into double buffers, so the loads of the second tile are
queued right behind those of the first. The memory returns reads after 200
cycles, stalls 10% of R cycles and returns ready bursts in any order. The
table counts cycles from the first read request to the last store response.

=================== ======= ================== ===================
Read limit          Seed    First K-step after Array busy
=================== ======= ================== ===================
32 read IDs only    116     3,557 cycles       89.1%
Read cap            116     2,576 cycles       91.5%
Read cap            117     2,856 cycles       91.0%
Read cap            118     2,596 cycles       91.6%
=================== ======= ================== ===================

A memory whose latency changes from burst to burst is measured by
``dma_latency_spread``: aligned loads with a read latency drawn for each
burst, 10% R stalls and ready bursts returned in any order. The rate counts
R beats from the first to the last, and the floor is the rate with the 32
read IDs as the only read limit, less 0.02.

============================ ========== ====== ======================
Transfer                     Latency    Rate   32 read IDs only
============================ ========== ====== ======================
Load 256 KiB, one descriptor 0 to 400   0.894  0.894
Load 4 KiB, 64 descriptors   0 to 400   0.862  0.836
Load 256 KiB, one descriptor 200 to 400 0.906  0.907
Load 4 KiB, 64 descriptors   200 to 400 0.872  0.691
============================ ========== ====== ======================
