abt_bufm
~~~~~~~~

abt_bufm holds the frames of one direction. It is instantiated twice:
``u_e2r_bufm`` between Ethernet parse and stamp, and ``u_r2e_bufm`` between
radio parse and seq, hold and egate. Parse writes a frame beat by beat, and
bufm stores it in 64-byte cells taken from a free list. At the frame's last
beat bufm decides whether the frame's class may keep those cells. An
admitted frame waits in the commit queue until the next unit takes its
descriptor, and a dropped or aborted frame gives its cells straight back.
Later a reader (stamp or egate) asks for the frame by its head cell and gets
the descriptor and the beats, or asks for it to be discarded. The chain of
cells goes back to the free list in one link write, whatever its length.

The write port can never stall parse, so every queue on the write side is
sized for one beat a cycle and asserted never to overflow. The next unit, on
the other hand, can stall for as long as it likes. Admitted frames wait in a
list linked by head cell, which has room for every frame that owns cells, so
a frame is dropped as no buffer only when its class is out of quota. Wide
state is kept out of flops where a RAM already holds it: a row goes to the
data RAM straight from the gather registers, and the descriptor of an
admitted frame is read back from the frame table instead of being queued.

Structure
^^^^^^^^^

::

   parse_bufm_* --> write port --------------------> data RAM <-------- read engine --> bufm_rdesc_*
                    gather 4 beats/row   row writes  4096 x 256 row reads  lookup,        bufm_beat_*
                    take cell per 2 rows (first)                          chain walk,
                      |    ^       |                                      row FIFO, beats
                      |    |       +--> frame table (at last beat) ---------^    |
                      |    |                 |                                   |
                      |  prefetch FIFO <-- free list (link RAM) <-- splice       |
                      |    4 cells         head, tail, count          ^          |
                      v                      v descriptor             |          |
                    end FIFO --> admission slot --> commit queue -> bufm_commit_*|
                                 (decide, apply)    (linked by        |          |
                                      |             head cell)        |          |
                                      |  drop: chain -----------> free arbiter <-+
                                      +<-- class credit <-- splice    ^
                                                                      |
                                                   free_valid/free_req[1:0]

The unit is split into the write port (``abt_bufm_write``), the free list
with the link RAM and the prefetch FIFO (``abt_bufm_freelist``), admission
(``abt_bufm_admit``), the commit queue with the next-frame RAM
(``abt_bufm_commit``), the free-request arbiter (``abt_bufm_free_arb``), the
read engine (``abt_bufm_read`` and ``abt_bufm_read_beat``) and the data RAM
with its port arbiter (``abt_bufm_data``). The frame table sits in the top
module ``abt_bufm``. Shared types are in ``abt_bufm_pkg``.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``NumCells``
     - param
     - Cells in the buffer, 2,048 in the block and 16 in the proof. A power
       of two. Pointers inside the unit are ``$clog2(NumCells)`` bits wide,
       and the low bits of every ``CellW`` field are used.
   * - ``init_done``
     - out
     - High once the free list is built, ``NumCells`` cycles after reset,
       and stays high until the next reset.
   * - ``quota_cfg``
     - in
     - Class reservations and shared limits in cells (see Admission).
   * - ``parse_bufm_valid``, ``parse_bufm_beat``
     - in
     - One beat a cycle at most, no backpressure. Must stay low until
       ``init_done``.
   * - ``parse_bufm_commit``, ``parse_bufm_desc``
     - in
     - Valid with the beat whose ``last`` is set. Commit 1 keeps the frame,
       0 aborts it. ``head`` and ``tail`` of the descriptor are ignored.
   * - ``bufm_commit_valid/ready/desc``
     - out
     - Admitted frames in order of their last beats, with ``head`` and
       ``tail`` filled. Frames wait in the commit queue for as long as
       ``bufm_commit_ready`` stays low and are never dropped for it. While
       frames wait, one is passed every three cycles (see Commit queue).
   * - ``reader_req_valid/ready/head/discard``
     - in
     - Request for a committed frame by its head cell. A two-entry FIFO
       takes requests ahead of the frame being read.
   * - ``bufm_rdesc_valid/ready``, ``bufm_rdesc``
     - out
     - Frame-table descriptor of each request with ``discard`` 0, in
       request order.
   * - ``bufm_beat_valid/ready``, ``bufm_beat``
     - out
     - Beats of those frames in request order, ``last`` on the final beat
       and ``keep`` rebuilt from the length.
   * - ``free_valid/ready[1:0]``, ``free_req[1:0]``
     - in
     - Return of a committed frame that will not be read (seq and hold
       drops). Tied off in ``u_e2r_bufm``.
   * - ``bufm_csr_drop_valid``
     - out
     - One-cycle pulse per committed frame dropped for lack of buffer
       (reason ``DropNoBuffer``), whether its class was over quota or the
       write port ran out of cells.
   * - ``bufm_csr_free_cells``
     - out
     - Cells owned by no frame: the free list plus the prefetch FIFO.

Cells and RAMs
^^^^^^^^^^^^^^

A cell is 64 bytes, two 256-bit rows of the data RAM. Row ``2c`` holds bytes
0 to 31 of cell ``c`` and row ``2c + 1`` bytes 32 to 63. A frame starts at
byte 0 of its head cell and fills its cells in chain order, so byte ``n`` of
a frame is in the ``n / 64``-th cell of the chain, row half ``(n / 32) % 2``,
lane ``(n / 8) % 4`` of that row.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - RAM
     - Size (full build)
     - Contents
   * - data
     - 4,096 x 256
     - Frame bytes, 32 per row. Fourteen 2048x39 macros, two banks of seven
       columns. At 512 cells (the layout build) four 256x256 macros.
   * - cell link
     - 2,048 x 11
     - Next cell of a frame's chain, and of the free list. One 2048x39
       macro.
   * - frame table
     - 2,048 x 139
     - The descriptor less its head, indexed by head cell. Four 2048x39
       macros side by side.
   * - next frame
     - 2,048 x 11
     - Head cell of the frame behind each frame in the commit queue. One
       2048x39 macro, and one at 512 cells too (512 x 9 is over 4,096
       bits).

All four RAMs are built without the wrapper's hold register
(``HoldReadData`` 0), because every user takes the read data in the cycle
after the read.

The link entry of a chain's last cell is never written by the write port.
Its value only matters once the cell is the tail of the free list, where the
next splice writes it.

After reset the free list is built by writing ``link[i] = i + 1`` for every
cell, one per cycle. The list then runs from cell 0 to cell ``NumCells - 1``
with all cells in it, and ``init_done`` rises.

Write port
^^^^^^^^^^

Beats are gathered into four lane registers, one per beat of a row. When a
row is complete, or at a committed last beat, the row is written in the
next cycle straight from the lane registers, with its address registered
beside them. The data RAM gives row writes priority (see Data RAM port), so
the write never waits. The lane registers need no copy, because the beat
that follows a row lands in lane 0 at the end of the write cycle. In a
partly filled last row the lanes past the last beat still hold bytes of an
earlier row, which the read side never hands out. An aborted frame does not
write its last partial row. Whole rows are written because the macros have
no write mask.

A cell is taken from the prefetch FIFO when the first row of that cell is
written, at beat ``8k + 3`` of the frame for its ``k``-th cell, or at a
committed last beat that falls earlier. Taking a cell other than the first
loads one pending link write (previous cell to new cell) that the link RAM
grants in the next cycle. A frame aborted within its first four beats takes
no cell at all.

If the prefetch FIFO is empty when a cell is needed, the frame is marked
no-buffer. It writes no more rows and takes no more cells, and its remaining
beats are discarded. This cannot happen while the reservations leave the
in-flight reserve free (see below), and the checker asserts that.

At the last beat the write port pushes one end event into a four-entry FIFO
for admission: commit, abort or no-buffer, with the head, tail, class and
cell count. An aborted frame that took no cell pushes nothing. The push does
not look at the FIFO's ready, because admission takes every end within a
few cycles (see Admission). A committed frame also writes its frame-table
entry in the next cycle, before admission has decided, because a dropped
frame's entry is never read.

Data RAM port
"""""""""""""

The data RAM has one port. A row write takes it whenever one is pending,
and a row read takes any other cycle. A committed frame has at least eight
beats, so its rows are written after beats 3, 7, 11 and so on, and after a
committed last beat. Two writes fall in consecutive cycles only when the
last beat opens a new row (beat ``4k``), and the next frame's first write
comes four beats after its first beat. A read therefore waits at most two
cycles, and then finds the port free for at least three.

For example, a 65-byte frame has nine beats. With its beat 0 at cycle 0 its
rows are written in cycles 4, 8 and 9, and a frame that follows at once
writes its first row in cycle 13. With 65-byte frames at full rate both ways
the port carries 3 writes and 3 reads every 9 cycles.

Free list and prefetch
^^^^^^^^^^^^^^^^^^^^^^

The free list in RAM is kept as head, tail and count registers. A prefetch
reads ``link[head]`` to learn the next head and moves the old head into a
four-cell prefetch FIFO. It starts only when the list holds at least two
cells, so the tail cell always stays in the list. The new head comes back
one cycle later, so prefetches are at most every other cycle, which is four
times the rate at which the write port takes cells.

A chain (head ``h``, tail ``t``, ``n`` cells) is freed by a splice: one
write of ``link[tail] = h``, then ``tail = t`` and ``count += n``. Because
the prefetcher never holds the tail, the splice and the write port can never
both own the link entry being written.

Link RAM port
"""""""""""""

The link RAM has one port shared in fixed priority, one access a cycle:

1. initialization writes (only before ``init_done``)
2. the write port's chain link (always granted, asserted)
3. the read engine's chain walk
4. a prefetch while fewer than two cells are prefetched
5. a splice (a credited chain also needs room in the credit FIFO)
6. any other prefetch

With 65-byte frames at full rate both ways, a frame of two cells costs two
prefetch reads, one chain link, one walk read and one splice, five accesses
every nine cycles. The testbench measures 55.6 % of cycles. The write port
never writes the last cell's link and the read engine never reads it, which
is why this is below the seven accesses in nine cycles (78 %) that the
architecture budgets.

Admission
^^^^^^^^^

Admission runs one event at a time through a two-cycle slot. The first cycle
decides from registered headroom values, and the second applies the change
to the class counters and registers the new headroom, so every decision sees
all earlier charges and credits. Events are frame ends from the write port
and credits of spliced committed chains. A frame end goes first when both
wait, provided the previous dropped chain has left for the arbiter.
Otherwise the credit goes.

For each class ``c`` the counters are ``reserve_used[c]``,
``shared_used[c]`` and, for all classes, ``pool_used``. The shared pool is

   pool = NumCells - InFlightReserve - sum of quota_cfg.reserve[c]

(0 if that is negative), recomputed over three pipeline stages from the
configuration. A committed frame of ``n`` cells in class ``c`` is charged

   to_reserve = min(n, reserve[c] - reserve_used[c])
   to_shared = n - to_reserve

and admitted if ``to_shared`` fits both the class's shared room,
``shared_limit[c] - shared_used[c]``, and the pool's room, ``pool -
pool_used``, where a room below 0 counts as 0. A frame that takes no shared
cells is always admitted, even while the pool is over its size after a
reservation change. Otherwise it is dropped with one ``bufm_csr_drop_valid`` pulse and its
chain goes to the arbiter. A no-buffer frame that parse committed is
dropped the same way, and an aborted frame is only freed, without a pulse.

A frame end never waits for the commit port, because an admitted frame
always finds room in the commit queue. It waits at the head of the end FIFO
only for the slot to finish the event before it, one cycle, and for the
chain of the frame dropped before it to enter the arbiter. That chain goes
first there and waits only for the splice ahead of it, which the link RAM
grants within a few cycles. Frame ends come at least five cycles apart,
because a committed frame has at least eight beats and an aborted frame
takes its first cell at its fourth beat and ends one beat later at the
earliest. So the four-entry end FIFO never fills. The checker asserts that
no end waits 16 cycles or more and that the FIFO never overflows, and the
unit tests see at most one end in it and a wait of at most one cycle.

A credit of ``n`` cells takes them from the class's shared count first,
then from its reservation. The split held by a class therefore depends only
on its total ``T``: ``reserve_used = min(T, reserve)``, which the testbench
model relies on.

Example. Class 3 has ``reserve = 100`` and ``shared_limit = 50``, the pool
is 500 cells of which other classes use 480, and class 3 holds ``T = 90``.
A 1,500-byte frame needs 24 cells. Ten go to the reservation and 14 to the
shared pool. The 14 cells are within the class limit of 50, and
480 + 14 = 494 is within the pool, so the frame is admitted with
``reserve_used = 100`` and ``shared_used = 14``. A second such frame needs
24 shared cells. 14 + 24 = 38 is still within the class limit, but
494 + 24 = 518 exceeds the pool, so the frame is dropped and its 24 cells go
back to the free list. If class 3 then frees a 24-cell frame, the credit
takes 14 cells from its shared count and 10 from its reservation, which
leaves ``T = 90`` as before.

In-flight reserve
"""""""""""""""""

Charged cells never exceed ``NumCells - InFlightReserve`` as long as the
reservations are changed only while the buffer is idle (a reservation
changed under traffic keeps the cells already charged). The write port
takes cells before the class of a frame is known, so the reserve must let a
MAX_LEN frame be written when every other cell is charged. It is

   InFlightReserve = 144 + 1 + 2 = 147 cells

144 cells hold a 9,212-byte frame. One more is the free list's tail, which
the prefetcher never takes. Two more cover the cells a frame can take before
the chain of the frame just before it is back in the list. That earlier
frame, if it was aborted or dropped, can hold up to 144 uncharged cells that
are not yet reusable when the new frame starts.

The worst case is a dropped jumbo followed at once by another. The reader is
stopped and small frames fill the buffer until 2,048 - 147 = 1,901 cells
are charged, leaving 147 free. A 9,212-byte frame J1 arrives and takes 144
of them, and admission drops it, so 3 cells remain in the list and the
prefetch FIFO, one of them the tail. J2 starts in the cycle after J1's last
beat. It takes its first cell at its beat 3 and its second at beat 11, both
from the two usable cells. J1's drop is decided two cycles after its last
beat, its chain reaches the arbiter in the cycle after that with the highest
priority, and it is spliced and prefetchable within about ten cycles, well
before J2's third cell at beat 19. The unit testbench runs this case, with an
aborted jumbo as J1 too, and sees at least 3 free cells at all times and no
no-buffer mark. With a reserve of 144 the same fill leaves 1,904 charged
cells and 144 free, of which the prefetcher can take only 143, so a single
jumbo would already be cut.

Software must keep the sum of the reservations at or below
``NumCells - 147`` (1,901 cells). With larger reservations the pool is 0 and
frames can run out of cells while being written, which is then reported as a
no-buffer drop.

Commit queue
^^^^^^^^^^^^

Admitted frames wait for the next unit in a list linked through the
next-frame RAM. The RAM is indexed by head cell, and the entry of a frame
holds the head cell of the frame admitted after it. Every frame in the
queue owns its head cell, so the list can never need more entries than
there are cells, and a push is never refused. Registers hold the list's
head, tail and length, and the head cell of the second frame in the list.
The descriptors stay in the frame table.

A push comes from the admission slot in its apply cycle, so at most every
other cycle. If the list is empty, counting a fetch in the same cycle, the
pushed frame becomes the head. Otherwise we write ``next[tail] = h`` and
the pushed head ``h`` becomes the tail. If the pushed frame is the second
in the list, it also goes straight into the second-frame register.

The front frame moves to the output register once that register is empty
and the second frame is known. We read the frame table at the head cell
for the descriptor, the second frame becomes the head, and
``bufm_commit_valid`` rises two cycles after the read. In the next free
cycle of the next-frame RAM we read the link of the new head, so the frame
behind it is known again two cycles later. When the next unit takes a
frame in cycle ``t`` and another frame waits, the next one is valid in
cycle ``t + 3`` if nothing else needs the RAMs.

The frame table read goes after the table write and the read engine's
lookup. Lookups come at most every other cycle and table writes once per
committed frame, so the fetch is held off for three cycles in a row at most
(a lookup, a write and a lookup). A push takes the next-frame RAM first,
and since pushes never come in consecutive cycles, it delays the read of a
link by one cycle at most. A waiting frame is therefore valid by ``t + 6``
at the latest.

Each frame costs one link write and at most one link read, or a quarter of
the next-frame RAM's cycles at the minimum frame interval of 8 cycles.
Nothing in the queue depends on the rate of the next unit, which only
decides how long the list gets.

Example. The next unit is stalled with frame A (head 5) in the output
register and frame B (head 9) alone in the list. Frame C (head 2) is
admitted, so the queue writes ``next[9] = 2``, makes 2 the tail and puts 2
in the second-frame register. Frame D (head 7) follows with ``next[2] = 7``.
When the next unit takes A, the queue reads B's descriptor, the head
becomes 2, and one cycle later ``next[2]`` is read to learn that D is
second. B is valid two cycles after its read, and C can follow three
cycles after B is taken.

Free arbiter
^^^^^^^^^^^^

Chains come back from four places: admission (dropped and aborted frames,
never charged), the read engine (sent and discarded frames) and the two free
ports (two-entry FIFO each). Admission's chain always goes first, because
the in-flight reserve counts on it. The other three share the rest round
robin. The winner waits in one output register for its splice, and a
charged chain is spliced only when its credit can be queued. The credit is
applied in the admission slot after the splice, so cells are never counted
free by admission before they are back in the list.

Read engine
^^^^^^^^^^^

A request looks up the frame table at its head cell, one request every two
cycles. With ``discard`` 1 the chain goes to the arbiter at once. Otherwise
the descriptor goes into a two-entry descriptor FIFO for ``bufm_rdesc`` and
the frame into a two-entry job FIFO for the row engine.

The row engine takes one job at a time and issues its row reads in order,
``ceil(len / 32)`` of them, while the row FIFO (three rows) has room
counting the read in flight. It walks the chain one cell ahead: as soon as
a cell is current, it reads that cell's link. The second row of a cell is issued only
when the next cell is known or arriving. When the last row read of a frame
is issued, the chain (head, tail, ``abt_cells(len)``, class) goes to the
arbiter, and the next job starts in the same cycle. A freed cell is
therefore never rewritten before its read, because a row is read one cycle
after its issue and a freed cell needs a splice, a prefetch, a take and a
row write before it is written again.

The beat side splits rows into beats through a two-entry beat FIFO. A
frame's first beat waits until two of its rows are in the row FIFO or
landing, or its only row is. From then on a row is read at least every four
cycles while each lasts four beats, so the beats of a frame follow each
other with no gap whenever ``bufm_beat_ready`` is high. Bytes past the
frame's length in its last beat have no defined value.

Row FIFO depth
""""""""""""""

A row's place in the row FIFO is taken when its read is issued and given
back when its last beat leaves, at cycle ``t`` say. The engine sees the
room at ``t + 1`` and issues the next read then, or up to two cycles later
behind row writes. The row arrives one cycle after its read and can give
its first beat one cycle after that, so the row issued for the freed place
is ready between ``t + 3`` and ``t + 5``.

Inside a frame two places would do: while one row gives its four beats
(``t + 1`` to ``t + 4``), the row for the freed place arrives by ``t + 5``.
Between frames they do not. A frame's short last row gives its place back
after one beat, and the next frame must then wait for two of its own rows
to be held before it starts. ``bufm_rate`` run on a build with two places
measured 0.857 beats a cycle out with 65-byte frames at full rate both
ways. That is still
far above 10 Gb/s, but it breaks the architecture's budget of one beat a
cycle each way. With three places a third row is issued while the frame
before still has beats to give, and the same test measures 1.000 beats a
cycle for 60-byte, 65-byte and 9,212-byte frames (``bufm_rate``). The row
FIFO therefore has three places.

Latencies
^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - reset released to ``init_done``
     - ``NumCells`` (2,048)
   * - last beat to ``bufm_commit_valid``, admission slot idle
     - 5, or 6 when a lookup takes the frame table first
   * - frame taken to the next ``bufm_commit_valid``, frames waiting
     - 3, and 6 at most when the frame table and the next-frame RAM are
       busy
   * - last beat to ``bufm_csr_drop_valid``, admission slot idle
     - 2
   * - request handshake to first beat valid, read side idle (measured)
     - 8
   * - the same with 65-byte frames at full rate both ways (measured)
     - 11 at most
   * - cell taken from the prefetch FIFO, frame's ``k``-th cell
     - beat ``8k + 3``

A reader that must start a frame on its port without a gap inside it needs
no lead of its own beyond waiting for the first beat: once
``bufm_beat_valid`` is high for a frame, every following beat of that frame
is valid in the next cycle. A reader that wants the first beat at a given
cycle must request the frame at least 11 cycles ahead when nothing is
queued before it, plus the remaining beats of any frame still in the read
engine.

Rates
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case (testbench ``bufm_rate``)
     - Measured
   * - 65-byte frames in and out at once
     - 1.000 beat per cycle each way, one frame every 9 cycles
   * - 60-byte frames in and out at once
     - 1.000 beat per cycle each way, one frame every 8 cycles
   * - 9,212-byte frames in and out at once
     - 1.000 beat per cycle each way
   * - data RAM use with 65-byte frames
     - 66.7 % of cycles (3 writes, 3 reads per 9)
   * - link RAM use with 65-byte frames
     - 55.6 % of cycles (5 accesses per 9)
   * - commit port with frames waiting, after a hold of about 600 cycles
       with 65-byte frames in and out at once
     - one frame every 3.01 cycles on average, 4 at most
   * - the same after a hold of 8,000 to 10,000 cycles with minimum frames
       (``bufm_commit_hold``)
     - one frame every 3.22 cycles on average, 4 at most

Where requests meet
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Row write and row read on the data RAM
     - The write goes, the read retries next cycle. A read waits at most
       two cycles.
   * - Table write, lookup and commit-port read on the frame table
     - The write goes first, then the lookup, then the commit-port read.
       The others retry next cycle.
   * - Splice while a prefetch is in flight
     - The prefetch reads ``link[head]`` with at least two cells in the
       list, and the splice writes ``link[tail]`` in a later cycle. The two
       entries differ, so neither sees the other. With one cell in the list
       (head equal to tail) the prefetcher waits, and reads the spliced link
       at the earliest one cycle after the splice wrote it.
   * - Splice of a chain while the write port takes the list's last cell
     - Cannot happen: the list's last cell is never prefetched.
   * - Committed frame end while the next unit stalls
     - The frame is admitted or dropped by its quota alone and waits in
       the commit queue.
   * - Push onto the commit queue and fetch of its front frame
     - Both go. The push finds the list as the fetch leaves it, so with one
       frame in the list the pushed frame becomes the head, and with two it
       becomes the second frame.
   * - Push and read of a link on the next-frame RAM
     - The push writes, and the read goes in the next cycle.
   * - Free of a class while a frame of that class is admitted
     - Both events need the admission slot. The frame end goes first and is
       judged without that credit. The credit is applied in the next slot,
       two cycles later.
   * - Dropped chain, read-engine chain and free-port chains at the arbiter
     - The dropped chain goes first, the others round robin.
   * - Discard and end of a sent frame in the read engine
     - The sent frame's chain is queued first, the discard one cycle later.
   * - Take from and refill of the prefetch FIFO in one cycle
     - Both happen.
   * - Splice and take in one cycle
     - ``bufm_csr_free_cells`` adds the chain and subtracts the cell.
   * - Request for a frame whose commit is still being written
     - Cannot happen: a frame is handed on at least five cycles after its
       last beat, and its table entry is written in the first of them.

Synthesis
^^^^^^^^^

The unit alone was synthesized onto ASAP7 and timed at the slow corner with
``bash syn/run_synth.sh abt_bufm`` (full size) and
``bash syn/run_synth.sh abt_bufm LAYOUT_SIZES=1`` (512 cells), at 2.778 ns
before placement.

.. list-table::
   :header-rows: 1
   :widths: 28 18 34 20

   * - Build
     - Cells
     - Macros
     - Worst slack
   * - full size, 2,048 cells
     - 19,495
     - 19 fakeram7_2048x39 (14 data, 1 link, 4 table)
     - +1,272.9 ps
   * - layout build, 512 cells
     - 20,188
     - 4 fakeram7_256x256 (data), 5 fakeram7_2048x39
     - +1,311.6 ps

Total negative slack is 0 in both. These figures were taken with a
four-entry FIFO of head cells in place of the commit queue. The queue adds
the next-frame RAM (one more 2048x39 macro at either size), its list
registers take about as many flops as the FIFO had, and it has not been
synthesized yet.

The layout build is the larger of the two because its data RAM is four
256x256 banks behind a four-way select, where the full-size one is two banks
of 2048x39 columns. With ``SYNTH_HIERARCHICAL=1`` the layout build splits
into admission (about 7,200 cells, most of them the class counters and their
headroom registers), the beat side of the read engine (about 4,900, most of
them the three-row FIFO), the rest of the read engine (about 3,200), the
data RAM's bank select (about 2,000) and the write port, free list and
arbiter (about 3,600).

With rows and descriptors in flops the unit had 41,322 cells and 21 macros
at full size, and 33,618 cells and 9 macros in the layout build. The table
lists what was taken out.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Removed
     - How
   * - write port's row FIFO, 4 x 268 bits
     - rows written from the lane registers, row writes first at the data
       RAM
   * - one of the four rows of the read row FIFO
     - three rows keep one beat a cycle (see Row FIFO depth)
   * - descriptor fields of frames waiting for admission and for the next
       unit, about 130 bits each
     - read back from the frame table when the frame is handed on
   * - hold registers of the data RAM and the frame table, 256 and 139
       bits
     - ``HoldReadData`` 0, every read is taken in the next cycle
   * - 16-way bank select of the full-size data RAM
     - 2048x39 columns, two banks

Verification
^^^^^^^^^^^^

The unit testbench (``dv/unit/bufm``) drives parse beats with idle cycles
inside frames, takes commits with random stalls and now and then a stall of
100 to 400 cycles, and hands every committed frame back by a read, a discard
or one of the free ports, with backpressure on every output. Each frame's
bytes are a function of its number, so every byte read back is checked,
along with ``keep``, ``last`` and the read descriptor. Admission is checked
against a model of the class totals that the testbench keeps from the
specification. A credit lands at a time the testbench can only bound, so a
decision that differs between the fewest and the most credits possible is
accepted either way and counted. A frame can be handed on thousands of
cycles after its decision, so the model judges it by the credits that can
have landed within 32 cycles of its last beat, twice the longest wait of a
frame end that the checker allows. At the end of every test the buffer is
drained and ``bufm_csr_free_cells`` must be 2,048.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Content
   * - ``bufm_random``, ``_s2``, ``_s3``
     - 3,000 frames of 1 to 9,212 bytes with aborts, generous quotas, then
       1,500 frames with tight quotas and half the cycles stalled
   * - ``bufm_jumbo``
     - The full-buffer jumbo case of the in-flight reserve, with a dropped
       and an aborted jumbo each followed at once by another
   * - ``bufm_rate``
     - 65-byte, 60-byte and 9,212-byte frames back to back in and out, and
       the read lead of a frame alone. Then the commit port is held for
       about 600 cycles while 65-byte frames go on in and out. The interval
       between frames passed while others wait is printed, and it fails
       above 8 cycles, the minimum Ethernet frame interval
   * - ``bufm_nobuf``
     - Reservations larger than the buffer, so that the write port runs out
       of cells and marks frames no-buffer
   * - ``bufm_reset``
     - Reset in the middle of traffic, requests and frees offered in the
       first cycles after it, then traffic again
   * - ``bufm_commit_hold``
     - Minimum frames at line rate with aborts of up to 59 bytes, twice
       with ``bufm_commit_ready`` held low for 8,000 to 10,000 cycles and a
       pool that holds them all. No frame may be dropped, at least 800 must
       wait at the end of each hold, and all are passed once and in order
       afterwards, with the interval checked as in ``bufm_rate``
   * - ``bufm_commit_quota``
     - 1,200 60-byte frames at line rate in classes 0, 1 and 2 in turn
       while ``bufm_commit_ready`` is held low. Class 0 reserves 200 cells,
       class 1 none and class 2 50 with no shared limit, and class 3
       reserves 1,500 so that the pool is 151 cells. Class 1 fills the pool
       with its first 151 frames before class 0 has used its reservation,
       so exactly 200, 151 and 50 frames must be admitted and 799 dropped
       during the hold, each at the frame the quota model predicts

Assertions and proof
^^^^^^^^^^^^^^^^^^^^

The bound checker (``abt_bufm_checker``) keeps an owner for every cell (free
list, prefetch FIFO, or the chain of a frame) and asserts that each move
takes a cell from where it is: a prefetch from the list and never its tail,
a take from the prefetch FIFO, a splice of a whole chain with its exact cell
count. It also asserts that the design's list count, prefetch count and
``bufm_csr_free_cells`` equal the cells in those places, that a row write
never waits and a row read waits at most two cycles, that the write side
FIFOs never overflow, that admission takes every frame end within 16 cycles,
that the outputs hold still while stalled, that a frame has no gap once
started, that charged cells stay within the buffer less the reserve, and
that the write port never runs out of cells. These last two hold while the
reservations are within bounds and none has changed since the buffer was
last idle. A reservation written while any cell is taken suspends them
until every cell is free again, because the register map allows that write
and the reserve can then be short. For the commit queue it asserts that a
frame enters only while it owns its chain and is in the queue at most once,
that frames leave in the order they entered, that the design's count
(list, fetch in flight and output register) equals the frames inside, that
a push and a read of a link never use the next-frame RAM in the same cycle,
and that the output register is empty for at most five cycles while frames
wait.

The SymbiYosys proof (``dv/formal/bufm``, run by ``make formal``) checks the
cell properties at 16 cells (each move takes a cell from where it is, the
design's counts equal the cells in each place, and no cell has two owners)
as immediate assertions over auxiliary state in ``abt_bufm_formal``. Every cell carries its owner, and a cell of the free
list also its place in the list, a cell of a frame its chain and its place
in the chain. Besides the properties above, the checker asserts the
invariants that an induction needs: the free list is linked in order from
head to tail, every chain is linked in order (counting the write port's
pending link), the FIFO pointers agree with their fill levels, the write
port's cell count agrees with the beats sent, the frame table describes
every committed frame, and every place that holds a frame (FIFOs,
registers, the commit queue, frames held outside) names a whole chain that
no other place names. Every frame in the commit queue also carries its
place in the queue. The harness checks that a frame enters the queue only
when it is not in it and leaves only from place 0, that the design's count
equals the frames inside, that the list is linked in order from head to
tail through the next-frame RAM, and that the second-frame register and a
link read in flight hold the link of the head.

The proof build differs from the block in three ways. The data RAM is
abstracted: its read data are unconstrained, because no property depends on
frame bytes. The link RAM, the frame table and the next-frame RAM use a
stand-in for the RAM
wrapper with the same behaviour that keeps each word in a register of its
own, so that the checker can read it. The quotas are arbitrary but fixed
for a run, and descriptor fields other than length and class are tied to
zero. The environment gives frame lengths that match their beat count, at
most 9,212 bytes, and hands back only frames it holds, each once.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Task
     - Target
     - Result
   * - ``bmc``
     - ``make formal``
     - Pass, bounded, depth 24 (the free list is built in the first 16
       cycles, so about 8 cycles of traffic). 163 s of CPU time, against
       146 s for the unit with the commit FIFO on the same machine the
       same day.
   * - ``cover``
     - ``make formal``
     - All seven cover points reached by cycle 28: a drop, a splice of a
       dropped and of a credited chain, a splice while a prefetch is in
       flight, a second cell taken by a frame, a push that links onto the
       list tail (cycle 23) and a read of a link (cycle 28). 129 s.
   * - ``bmc30``
     - ``make formal-long``
     - Pass, bounded, depth 30 (about 14 cycles of traffic). 563 s of
       CPU time.
   * - ``pdr``
     - ``make formal-long``
     - Undecided, and not run again on this version of the unit. abc pdr
       ran 81 minutes on a machine shared with other jobs (18 minutes of
       CPU time) and reached frame 18 with neither a proof nor a
       counterexample. ``make formal-long`` gives it 45 minutes and
       reports a time-out as a failure.

Times are CPU time, measured on a machine shared with other jobs.
``bmc30`` and ``pdr`` are left out of ``make formal`` because they take
longer than CI allows. Note that a read of a link first happens in cycle
28, past the depth of ``bmc``, so only ``bmc30`` checks the properties
after one. For ``pdr`` every assertion feeds one property
(``JoinProperties``), so that PDR can use the invariants together. Run with
one property per assertion instead, abc pdr had proved 122 of the 1,663
outputs after 20 minutes and was still at frame 16. k-induction with smtbmc
at depth 1 (bitwuzla) had not finished after 40 minutes. Earlier runs with
fewer invariants gave induction counterexamples from unreachable states,
each closed by the invariants listed above. The proof is therefore bounded
only.
