Scratchpad
----------

The scratchpad (``dv_spm``) holds ``BANKS`` banks of ``BANK_WORDS`` words of
256 bits, 1 MiB in all when shipped. Each bank is built from single-port
256x256 SRAM macros behind the ``dv_ram_sp`` wrapper, four of them when
shipped. Every engine reaches the scratchpad through its own ports, 54 in
all. A port carries one word request per cycle to a crossbar, and each bank
arbitrates among the ports aimed at it. Read data comes back on the same
port in request order, and every write is reported once it has been
committed to the SRAM. The two ports that take the DMA's load data hold
their requests in a reorder window instead of a queue, so that a load
can write into whichever banks the operand lanes leave free.

Requests pass through a fixed pipeline:

======== ============================================================
Cycle    Stage
======== ============================================================
n        The requester presents the request and the port accepts it
n+1      The request is at the head of the port queue and competes in
         its bank (grant cycle ``g`` = n+1 when nothing is in its way)
g+1      The bank pulls the granted request across the crossbar into
         the flops that drive its macros
g+2      The macro is read or written
g+3      The bank registers the read word
g+4      The port registers the word from its bank
g+5      ``rvalid`` and ``rdata`` are presented on the port
======== ============================================================

A write with a partial mask reads the word at ``g+2``, merges the new bytes
at ``g+3`` and writes the merged word at ``g+4``. The bank grants nothing in
the two cycles after it grants such a write, so no other request comes
between the read and the write of the merge.

Address map
~~~~~~~~~~~

A request carries a word address ``w`` (the byte address shifted right by
5). The bank and the row within it are

* bank = ``w[4:0] XOR w[9:5] XOR (w[5] << 4)``
* row = ``w[14:5]``

For a fixed ``w[9:5]`` the bank is ``w[4:0]`` XOR a constant, so the map is
a permutation of the banks within every 1 KiB, and a sequential stream
visits every bank once per 32 words. The term ``w[9:5] XOR (w[5] << 4)`` is
itself a permutation of the 32 values of ``w[9:5]``, so rows at a pitch
that is a multiple of 1 KiB still fall in different banks, and 32 rows at
an odd multiple of 1 KiB use all 32 banks. The last term moves every other
1 KiB row to the other half of the banks. Lanes that read 16 consecutive
rows at a 1 KiB pitch at one offset therefore use 8 banks of each half when
the first row has ``w[5]`` = 0, and 7 and 9 otherwise, instead of the 16
banks of one half. In a bank, row bits ``[9:8]`` select the macro and bits
``[7:0]`` the word in it.

With reduced sizes, let ``B`` be log2(``BANKS``) and ``R`` be
log2(``BANK_WORDS``). Then the bank and the row are

* bank = ``w[B-1:0] XOR w[2B-1:B] XOR (w[B] << (B-1))``
* row = ``w[B+R-1:B]``

Both parameters must be powers of two, with ``BANKS`` at least 2,
``BANK_WORDS`` at least 256, ``R`` at least ``B`` and ``B+R`` at most 15.
The top refuses other sizes when it is elaborated. With two banks the last
term cancels the middle one, so the bank is ``w[0]``. Address bits at and
above ``B+R`` are ignored, so such addresses alias into the scratchpad.

Row pitches
~~~~~~~~~~~

Lanes that step together read rows at one pitch and the same offset, so the
pitch decides how many of them meet in one bank. The table gives, for 16
and for 8 rows that follow each other at a pitch, the largest number that
share a bank over every start address, at the shipped size. It lists every
pitch from 32 B to 32 KiB that puts at least 8 of 16 or at least 6 of 8
rows in one bank. When ``m`` lanes share a bank and each of them needs one
word every ``c`` cycles, they run at no more than ``c / m`` of their rate.

====== ===== ==================================================
Of 16  Of 8  Pitch in bytes
====== ===== ==================================================
16     8     1,984, 2,112, 15,328, 15,392, 17,376, 17,440,
             30,656, 30,784, 32,768
11     8     13,216, 13,408, 19,360, 19,552
8      8     3,968, 4,224, 28,544, 28,800
8      5     992, 1,056, 31,712, 31,776
8      4     6,080, 6,208, 10,176, 10,304, 14,272, 14,400,
             16,384, 18,368, 18,496, 22,464, 22,592, 26,560,
             26,688
7      7     11,104, 11,424, 21,344, 21,664
6      6     2,976, 3,168, 5,952, 6,336, 26,432, 26,816,
             29,600, 29,792
====== ===== ==================================================

Powers of two from 64 B to 2 KiB put each of 16 rows in its own bank, 4 KiB
puts 2 of 16 in one bank and 8 KiB puts 4. Of the 1,024 pitches that are
multiples of 32 B up to 32 KiB, 392 put at most 2 of 16 rows in one bank,
954 at most 4, and 9 put all 16 in one bank.

Ports
~~~~~

=========== ============== ========= =========================================
Ports       Requester      Class     Use
=========== ============== ========= =========================================
0 to 15     A lanes        Operand   A operand and scale reads, one per row
16 to 31    A lanes        Operand   Second A reads, one per row
32 to 39    B lanes        Operand   B operand and scale reads, one per column
40          Array          Engine    Partial-sum reload
41          Array          Engine    Second partial-sum reload
42          Array          Engine    Drain writes
43          Array          Engine    Second drain writes
44 to 47    VQ engine      Engine    Reads
48, 49      VQ engine      Engine    Writes
50, 51      DMA            DMA       Reads for stores
52, 53      DMA            DMA       Writes for loads, through a reorder window
=========== ============== ========= =========================================

The numbering is in ``dv_pkg`` (``SPM_PORT_*``). Any port can read and
write, and the class depends only on the port number.

=================== ===== ===== ===============================================
Signal              Dir   Width Description
=================== ===== ===== ===============================================
``port_spm_valid``  in    54    Request valid, one bit per port
``spm_port_ready``  out   54    Request accepted when valid and ready are high
``port_spm_req``    in          ``dv_spm_req_t`` per port: ``addr`` (15, word
                                address), ``write``, ``mask`` (32, one bit per
                                byte), ``data`` (256, byte 0 in bits [7:0])
``spm_port_rsp``    out         ``dv_spm_rsp_t`` per port: ``rvalid``,
                                ``rdata`` (256), ``wdone`` (2)
=================== ===== ===== ===============================================

A requester must hold ``valid`` and the request unchanged until ``ready``
is high. ``ready`` comes from flops: it is high while the port's two-entry
queue has room. A read ignores ``mask`` and ``data``. A write stores byte
``i`` of ``data`` where ``mask[i]`` is set. A write whose mask has every
bit set is a full write. Every other write, including one with an empty
mask, is a partial write and is carried out as a read-modify-write. Read
responses have no backpressure, so a requester must have room for every
read it has in flight.

Responses
~~~~~~~~~

``rvalid`` is high for one cycle per read, and reads of one port return in
the order they were accepted, at most one per cycle. ``wdone`` gives the
number of the port's writes counted in this cycle, 0 to 3. Writes are
counted in the order they were accepted. A write is counted in the cycle at
whose closing clock edge the SRAM takes it. A full write granted in the
cycle after a partial write of the same port is counted one cycle late,
together with that partial write, so that the count stays in order. An
engine that signals a semaphore after its writes counts the writes it has
issued and waits until ``wdone`` has covered all of them.

=============================== ===================== ======================
Request accepted in cycle n     Earliest response     Latest response
=============================== ===================== ======================
Read                            ``rvalid`` in n+6     n+204 (engine and DMA
                                                      ports), n+484 (operand)
Full write                      ``wdone`` in n+3      n+202, n+482
Partial write                   ``wdone`` in n+5      n+203, n+483
=============================== ===================== ======================

The latest responses follow from the wait bounds below, for a request that
enters a queue behind one other request. On a DMA write port a write can
also wait for the older writes of its window to be counted. Without contention a port carries
one request per cycle, and each bank serves one request per cycle or one
partial write every three cycles.

Arbitration
~~~~~~~~~~~

Each bank chooses one request per cycle from the heads of the port queues
aimed at it. Only the head of a queue competes, so one port's requests are
granted in order. Classes are served in this order:

1. An aged request (below).
2. Operand ports, round robin among them.
3. Engine ports (reload, drain and VQ), round robin among them.
4. DMA ports, round robin among them.

A request of an engine port that has been at the head of its queue for 16
cycles without a grant is aged, and so is an entry of a DMA write window
that has competed for 16 cycles. A request of a DMA read port (50, 51) is
aged 4 cycles after the port accepted it, whether or not it has reached the
head. This keeps the stores in pace with the array beside a sparse GEMM,
whose operand lanes read twice as often as a dense one's, and a read that
has aged behind the head takes its bank as soon as it reaches the head.
Aged requests are served ahead of
every class, round robin among them, with one exception. When the last
grant of the bank went to an aged request and a request that is not aged
is waiting, the next grant follows the class order instead. So aged and
other requests alternate, and aged traffic alone cannot starve the operand
lanes.

The second A ports (16 to 31, ``SPM_PORT_A_SECOND0`` and the fifteen after
it) take part in joined reads. In a cycle in which a bank grants one of
these ports a read of word ``w``, every other one of these ports whose queue
head in that cycle is a read of the same word ``w`` is served by that grant.
Such a joined read leaves its queue in the same cycle as if it had been
granted, and its response returns in the same cycle as the granted read's,
with the same data. The arbitration of the bank is unchanged. It still
grants exactly one request per cycle by the class order and round robin
above, and its round-robin state and aging move only by that grant. A
joined read is never also granted by a bank. Joins apply only to reads,
only among ports 16 to 31, and only within one bank in one cycle, which
holds every read of one word. At each kernel tap of a CONV or DWCONV the A
lanes read the scale word of their own pixel, and with packed scales the
pixels of a stripe share one or two words, so one grant serves them all.

Every request is granted within a bound, counted in cycles from the first
cycle it is at the head of its queue to its grant cycle, or to the cycle in
which it joins a granted read:

============== =========== =====================================================
Class          Bound       Reason
============== =========== =====================================================
Operand        239 cycles  At most 39 other operand grants and one aged grant
                           before each, each holding the bank for up to 3
                           cycles, after up to 2 cycles of an earlier merge
Engine, DMA    99 cycles   16 cycles to age, up to 2 cycles of a merge, then
                           at most 13 other aged grants with one other grant
                           before each and one before its own. The DMA read
                           ports age within 4 cycles, so the bound holds for
                           them with 12 cycles to spare
============== =========== =====================================================

DMA write window
~~~~~~~~~~~~~~~~

Ports 52 and 53 (``SPM_PORT_DMA_WR0`` and the next) each hold up to eight
waiting requests in a reorder window, and keep up to 32 requests in flight
from acceptance until they are counted. ``ready`` is high while both an
entry and a place in flight are free. An entry competes in its bank from
the cycle after it is accepted, as long as no older waiting entry of the
window aims at the same bank and no older read is waiting. A read competes
only when it is the oldest waiting entry. So a window can hold requests in
several banks at once, each of them competes like the head of a queue, and
several banks can grant the same window in one cycle. An entry is freed in
its grant cycle, so one request that waits for its bank holds one entry
only. The wait bound above holds for each entry from the first cycle it
competes.

The window keeps request order where it matters:

* Requests to one bank, and so to one word, are granted in request order.
* Reads are granted, and return, in request order, and no request passes
  a read.
* ``wdone`` counts writes in request order, at most three in a cycle. A
  write is counted in the cycle in which the SRAM takes it or later, once
  every earlier write of the port has been counted.

The DMA sends only writes to these ports, so in use the window reorders
writes to different banks and nothing else.

Ordering
~~~~~~~~

Requests of one port to the same word take effect in request order. Requests
of one port to different banks are granted in request order too, except on
the DMA write ports (see `DMA write window`_), but a full write can reach
the SRAM one cycle before an earlier partial write of the same port to
another bank. The ``wdone`` count stays in order on every port.

The scratchpad does not order requests of different ports, even to the same
word. You order them with the two rules below, which hold between any ports:

* A request accepted in or after the cycle in which ``wdone`` counts a write
  is carried out after that write.
* A write accepted in or after the cycle in which a read returns is carried
  out after that read.

When two requests of different ports are not ordered by these rules, either
can go first. Each write, including the read, merge and write of a partial
write, is carried out whole, and a read returns the word as it stood at one
point between its acceptance and its return. So:

* A read returns, in every byte, the value of some write to that byte that
  is not ordered after the read and not overwritten by a write that is
  itself ordered before the read, or the earlier content.
* Two partial writes with disjoint masks both take effect, whatever their
  order.
* Where two unordered writes cover the same byte, the byte ends with the
  value of either.

Reset
~~~~~

``ready`` is low while ``rst_n`` is low and in the first cycle after it
rises. A request presented from the second cycle on is accepted normally.
Reset drops every request in the queues and every response still due, so
no ``rvalid`` or ``wdone`` is given for a request accepted before reset.
A write that was in flight at reset is either carried out whole or not at
all. A full write or the merge half of a read-modify-write that the bank has
already registered for its macro when reset is asserted is carried out whole
at the next rising edge, and a read-modify-write whose merge half is still
pending is not carried out at all. Reset does not clear the SRAM, and its
contents after power-up are undefined.

Verification
~~~~~~~~~~~~

The testbench ``dv/tests/spm/dv_spm_tb.sv`` drives random traffic on all 54
ports and checks every read against a model of the ordering rules above.
It also runs reset under traffic, class priority, wait bounds, the address
map and partial writes from several ports to one word. With
``+join_rounds`` (``spm_join``) it reads one word on 2 to 16 second A ports
at once, staggered by up to four cycles, and beside first A port reads of
other words of its bank, between writes of that word. Without other traffic
in the bank every one of these reads must return in 6 cycles, which only a
join allows, and the reads that return together in one cycle are counted as
joins. The bound checkers in ``dv/bind/spm/`` assert the grant, priority,
wait and merge rules on every bank during these runs, and the join rule on
the second A ports. The longest head wait of a read over each run, measured
from the port timing on the default simulator with ``make test-spm_reduced
test-spm_eight_banks test-spm_full``, was:

==================== ====== =========== ========= ========= ========= ======
Test                 Banks  Bank words  Operand   Engine    DMA       Seed
==================== ====== =========== ========= ========= ========= ======
``spm_reduced``      4      256         171       67        62        11
``spm_eight_banks``  8      512         171       66        63        23
``spm_full``         32     1024        173       65        71        37
==================== ====== =========== ========= ========= ========= ======

In the class priority phase the testbench checks that no DMA read port is
served ahead of a waiting operand or engine request until 4 cycles after
acceptance, and no other lower-class port until 16 cycles at the head.

A checker bound to every SRAM wrapper flags a macro input that moves
between two rising edges of ``clk``. ``make test-spm_reset_cut`` asserts
reset between clock edges while full and partial writes to distinct words
are in flight (200 rounds, eight banks of two macros), then reads the words
back and checks that each holds its old or its new value whole, and reads
every word of the scratchpad after each 50 rounds to check that no other
word changed.

SymbiYosys proves the arbitration properties of one bank with PDR, so the
proofs are unbounded. Run ``sby -f dv_spm_arb.sby TASK`` in
``dv/formal/spm``. The harness models each port head as the port queue
does: held until granted and aged while it waits. A new head starts at any
age up to the limit, which covers the DMA read ports, whose requests age
from acceptance and after 4 cycles.

================== ====================== ============================= ==========
Task               Ports (operand,        Properties                    Result
                   engine, DMA), age
================== ====================== ============================= ==========
``reduced``        3, 2, 1, age 4         One grant, grants only to     Proved
                                          requesters, class priority,
                                          waits within 17 and 21 cycles
``medium``         6, 3, 2, age 8         The same, waits within 35     Proved
                                          and 37 cycles
``shipped_safety`` 40, 10, 4, age 16      One grant, grants only to     Proved
                                          requesters, class priority
``shipped_wait``   40, 10, 4, age 16      The same, waits within 239    Not
                                          and 99 cycles                 finished
================== ====================== ============================= ==========

The shipped wait bounds are therefore proved at the two smaller sizes only.
The ``shipped_wait`` task was stopped undecided after 15 minutes, with PDR
at frame 85.
At the shipped size they are asserted in simulation by the bound checker on
every bank, and the testbench measures them as above.

SymbiYosys also checks the DMA write window (``dv_spm_window.sby`` in the
same folder). The harness offers reads and writes at will, tags each one
in its data, and puts the window in front of a model of its banks that
grants at will and has the bank's timing. It checks that reads return in
request order, each once, that every write is committed once and counted
once, in request order and never before its commit, and that nothing is
left once no entry has waited for eight cycles. Non-reset data flops start
at zero in these runs. The runs are bounded, because PDR did not finish on
this harness within 25 minutes.

========== ========================================== ====== ======== =========
Task       Window                                     Depth  Result   Time
========== ========================================== ====== ======== =========
``slots2`` 2 banks, 2 entries, 4 requests in flight   12     Passed   3 s
``slots4`` 2 banks, 4 entries, 8 requests in flight   12     Passed   8 s
========== ========================================== ====== ======== =========

The bound checker ``dv_spm_window_checker`` asserts the same rules on both
DMA write windows in every scratchpad and top-level test. It also checks
that the entries allowed to compete are exactly those that the order of
their tags allows, because the window keeps that order as a matrix of
blocking entries set at each push, and that its oldest tag in flight,
which it keeps one-hot, is exactly one tag.
