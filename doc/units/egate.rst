abt_egate
~~~~~~~~~

abt_egate is the last unit of the radio-to-Ethernet path. Frames from seq
arrive as ordinary entries and frames from hold arrive as time-gated
entries that may not start before their schedule time S. Egate keeps them
in eight traffic-class queues, picks the next frame by strict priority
under an IEEE 802.1Qbv gate control list, reads it from bufm into a small
staging buffer and sends it on ``m_eth``. On the way out it rewrites the
correctionField of every gPTP Sync message in one step.

The unit never drops a frame for lack of room. Its queues are linked lists
in its own RAM indexed by head cell, so they hold every frame bufm holds.
The only drop is a frame that can never fit the open window of its class
(``DropGateWindow``).

Structure
^^^^^^^^^

::

   seq_egate_*  --+--> queue -----> select ---------> bufm request -----> bufm
   hold_egate_* --+    8 lists      strict priority   (discard for drops)   |
                       next RAM     gate, guard band,                       |
                       entry RAM    lead time           frame record        |
                       heads in       ^                     |               v
                       flops          |                     v          rdesc, beats
                                      |                  staging and transmit --> m_eth_*
                  gcl: list RAM,   ---+                  beat FIFO, due compare,
                       switch, remainder,                correctionField patch
                       cycle engine, lookup,
                       run table

=========================  ============================================================
file                       contents
=========================  ============================================================
abt_egate.sv               unit top, start-up gating of the inputs
abt_egate_pkg.sv           queue entry, frame record and run table row types
abt_egate_queue.sv         class queues (next RAM, entry RAM, heads and tails)
abt_egate_select.sv        eligibility pipeline, strict priority, bufm request, drops
abt_egate_gcl.sv           gate list top: list RAM, run table, merge of both lists for selection
abt_egate_switch.sv        change requests, remainder engine, switch instant and its bound
abt_egate_engine.sv        cycle engine and its lookup
abt_egate_list.sv          both gate list banks in one RAM, read-back port
abt_egate_lookup.sv        two-level search of the running entry by position
abt_egate_runs.sv          end offsets, run table and longest window per class, table RAM
abt_egate_remainder.sv     sequential 64-by-32-bit remainder
abt_egate_tx.sv            staging, release, correction, closing beat
=========================  ============================================================

Ports
^^^^^

=============================  =====  ====================================================
port                           dir    meaning
=============================  =====  ====================================================
``init_done``                  out    gate list banks cleared (128 clocks after reset)
``csr_egate_latency``          in     EGRESS_LATENCY, 16.16 ns (units of 2\ :sup:`-16` ns)
``csr_qbv_ctl``                in     enable, entry write, change request (``abt_qbv_ctl_t``)
``csr_qbv_read_bank/index``    in     entry to read back
``egate_csr_qbv_entry``        out    entry read back
``egate_csr_qbv_status``       out    oper bank, change pending, oper valid
``egate_csr_qbv_switched``     out    one-clock pulse when a new list comes into force
``tbase_local_time``           in     local time, runs the gate list and the correction
``tbase_sched_time``           in     schedule time, compared with S
``tbase_step``                 in     step event, starts a realignment
``tbase_step_busy``            in     a step committed by tbase has not yet raised its event
``egate_tbase_ready``          out    remainder engine idle, tbase may commit a step
``seq_egate_*``                in     ordinary frames, valid/ready with ``abt_desc_t``
``hold_egate_*``               in     time-gated frames, with ``hold_egate_sched`` = S
``egate_bufm_req_*``           out    read or discard request by head cell
``bufm_egate_rdesc_*``         in     full descriptor of a requested frame
``bufm_egate_beat_*``          in     the frame's beats
``m_eth_*``                    out    Ethernet egress, ``tuser[0]`` = abort
``egate_csr_sent``             out    one pulse per frame, at its last beat
``egate_csr_drop_*``           out    one pulse per frame dropped (``DropGateWindow``)
=============================  =====  ====================================================

Of an incoming descriptor egate uses only head, length, class and the
Sync and VLAN flags. Stream, sequence number and ingress time are taken
from ``bufm_egate_rdesc`` when the frame is read.

Class queues
^^^^^^^^^^^^

Each class has a head, a tail and an empty flag in flops. The next
pointers sit in a ``NumCells`` x 11 RAM and the per-frame entry in a
``NumCells`` x 67 RAM, both indexed by head cell. An entry holds what
selection needs and nothing else:

=============  ======  ======================================================
field          bits    meaning
=============  ======  ======================================================
need           16      ns on the wire plus the start allowance (see below)
gated          1       entry came from hold
sched_ns       32      low word of S in ns
sched_fr       16      fraction of S
sync, vlan     2       Sync message, one 802.1Q tag
=============  ======  ======================================================

The head entry of every class is copied into flops, so selection sees all
eight heads at once. An enqueue into an empty class loads the head flops
directly. Otherwise it writes the entry and links the old tail in one
clock. A dequeue reads the next pointer, then the new head's entry, and the
class has a valid head again three clocks later.

Inputs go through one register. When both are valid hold is taken first.
The register waits while a dequeue uses a RAM (two clocks), so an input
sees ``ready`` low for at most a few clocks at a time. Both ``ready``
outputs stay low until ``init_done``.

Selection
^^^^^^^^^

A frame is committed when egate requests it from bufm, because bufm
delivers frames in request order. Selection therefore commits at most one
frame ahead of the one on the wire. It takes a new frame when no frame is
outstanding, or when one frame is outstanding, has started on ``m_eth`` and
has at most 12 beats left. A head is eligible when all of these hold:

* its gate is open,
* it passes the guard band,
* if time-gated, S lies at most 160 ns (``LeadNs``) ahead of schedule time.

The highest eligible class wins. Each head runs through a three-stage
pipeline (time to close, total need, verdict) and becomes eligible four
clocks after it arrives at the head of its queue. Once a time-gated head
has been within the lead time it stays so, which keeps the 32-bit compare
of S wrap-safe for a frame that waits long behind a closed gate.

A time-gated frame committed before S holds the port until S, so the port
is never idle for a scheduled frame for longer than the lead time plus
the fetch.

Selection pauses for five clocks when the verdicts go stale. In the clock
of a change request, of an entry write while a change is pending, of a
step or of ``enable`` being set, and in the four clocks after it, no frame
is requested and no head is dropped. Each of these moves the close
instants or the longest windows, and the new values reach the verdict
five clocks later. A head that passes stays at its queue head and is
requested in the first clock after the pause, so the pause costs at most
five clocks (14 ns).

Guard band
^^^^^^^^^^

A frame may start only if it leaves the wire before its gate next closes,
counting every following entry in which the gate stays open, in this cycle
and the next. Its time on the wire is (len + 24) x 0.8 ns for len bytes
without FCS (preamble, FCS and inter-frame gap make the 24). We add a
start allowance of 128 ns (``GuardAllowanceNs``) for the time from the
request to the first beat. The need is computed at enqueue as

   need = ceil(0.8 x (len + 24)) + 128 ns

with the division by 5 done as a multiplication by 52429 / 2\ :sup:`18`,
which is exact for every frame length the block accepts. A head passes when

   need + max(0, S - schedule time) <= close - local time

where the S term applies to time-gated heads only. Selection takes schedule
time and local time from the same clock, in whole nanoseconds, so with the
schedule offset at 0 a held frame passes exactly when S + need <= close.
For example, a held 60-byte frame (need 196 ns) due at S = close - 196 ns
starts 1 clock after S, and one due 1 ns later waits for the next window.
The allowance covers a MAC that takes a beat at least every 2.3 clocks
(10 Gb/s). A slower MAC can push a frame past the close by the extra time it
takes for the last beats of the frame before.

The close instant of each class comes from a run table. For every entry
of the list and every class the table gives how long the gate stays open
from the entry's start, through the following entries and the next cycle.
The cycle engine reads a row with the entry itself, so gates and close
instants change together.

Guard band across a switch
^^^^^^^^^^^^^^^^^^^^^^^^^^

While a change is pending, a frame that starts before the switch instant W
must fit both lists. We judge each head against the earlier of two
instants: the close of its gate under the running list, and W + r, where r
is how long the new list keeps the gate open from its cycle start. r is 0
if the new list starts with the gate closed, and there is no W + r if the
new list never closes the gate. A class that never closes under the
running list takes W + r, and a class whose gate closes before W keeps its
running close, which is the earlier one anyway. The head then passes the
same test as above, so a frame started before W ends before its gate closes
under the running list and, if it runs past W, before its gate closes under
the new list.

For example, take a running list that keeps class 2 open throughout, and
a switch at W to a list whose cycle starts with class 2 closed for 2 us and
then open for 10 us. A 9,212-byte class 2 frame (7,389 + 128 ns) is at the
head 3 us before W. Its close is W, 3 us away, so it waits, and it starts
once the new list opens class 2 at W + 2,000 ns. If the new list instead
kept class 2 open for its first 10 us, the close would be W + 10,000 ns,
13 us away, and the frame would start at once and leave the wire at about
W + 4,400 ns.

Before the first switch no list runs, so a first request gives every
class the close W + r alone. The cycle engine has no entry to find until
the switch, and selection does not wait for it while no list is in force.
A head that fits before W therefore starts as soon as it reaches its
queue. For example, take a first list with a 20 us cycle that closes
class 0 for its first 14 us, requested 300 us before W. An 859-byte
class 0 frame needs ceil(0.8 x 883) + 128 = 835 ns and its close is W, so
it starts at once. The same frame at the head 600 ns before W waits and
starts at W + 14,000 ns, when the new list opens class 0.

Until W is known (75 clocks after the request, or after a realignment), we
use the earliest instant the switch can have, T + 8,192 ns with T the local
time when the computation starts, and r = 0. Until the new list's run
table is ready we use r = 0. Both only delay frames. A step, a new request
and an entry write to the pending list make W unknown again in their own
clock, so a known W never outlives the time base or the list it was
computed from. The bound applies while ``enable`` is 1 and W lies within
2\ :sup:`30` ns of local time.

We need the running close as well as W + r because W can still move after
a frame has been committed. A change request that replaces the pending
change, or an entry write to the pending list, drops W and computes a new
instant at least 8,192 ns after the write, and the running list stays in
force until then. A frame committed before the write is not judged again.
It ends before its gate closes under the running list, and it ends before
the new instant, because no frame takes 8,192 ns from its request to its
end (9,212 bytes take 7,389 ns on the wire, plus the 128 ns allowance). It
therefore never runs into a closed gate, wherever the switch ends up.

The price is a window that spans the switch, open at the end of the running
list and at the start of the new one. A frame that starts before W cannot
use it across W. It waits and starts at the switch, where selection takes
the new list's first run at once (see Finding the running entry).

For example, take a running list with an 8 us cycle that closes class 0
for the first 4 us and opens it for the second, and a new list with the
same cycle that opens class 0 for its first 4 us. W lies 100 ns before the
running list closes class 0. A 400-byte class 0 frame (340 + 128 ns) is at
the head 140 ns before W. Its close is the earlier of W + 100 ns and
W + 4,000 ns, 240 ns away, so it waits. If the switch happens at W, the
frame starts about 50 ns after W and leaves the wire by W + 400 ns. If an
entry write 35 ns before W moves the switch to W + 16,000 ns, the running
list closes class 0 at W + 100 ns as planned and the frame starts in its
next window, 4,100 ns after W. Judged against W + 4,000 ns alone, it would
have started about 100 ns before W and stayed on the wire 140 ns into the
closed gate.

Selection pauses in the clock of ``change_request`` (or of the entry
write) and the four clocks after it, so every frame whose bufm request is
raised after that clock is judged against the new bound. A frame whose
request is raised in that clock or earlier was chosen before the request
and leaves as committed, as described above. For example, a 9,212-byte
class 0 frame is requested while the running list keeps class 0 open, and
a change request follows 2 clocks later with a switch at W = T + 8,392 ns
to a list that closes class 0 for its first 2 us. The frame starts within
the 128 ns allowance of its request and leaves the wire at least 850 ns
before W.

Gate-window drop
^^^^^^^^^^^^^^^^

A frame longer than the longest open window of its class can never pass
the guard band and would block its queue for ever. A head is dropped when

   need + 32 ns > longest open run of its class

in the running list. While a change is pending the head is dropped only if
it is also longer than the longest run of its class in the new list,
because it may start after the switch. No head is dropped until the new
list's run table is ready. The 32 ns (``DropSlackNs``) covers the clocks
between a gate opening and the first verdict, so any head that is kept
passes at the start of its longest window. This includes a window that
opens at a switch instant. From the switch on, selection takes the gates
of the new list's first run, so a head whose gate opens at W is requested
4 clocks after ``egate_csr_qbv_switched`` pulses, and its verdict uses a
local time at most 12 ns past W. A dropped head is requested from bufm
with ``discard`` set, and ``egate_csr_drop_valid`` pulses the clock after
the request is taken. A class whose gate never closes has no limit. The
longest runs are computed with the run table and replaced at every switch,
so every head is checked against every new list. With the list disabled,
or before any list is in force, nothing is dropped. A frame that fits only
a window that spans the switch instant (open at the end of the running
list and at the start of the new one) is longer than the longest run of
either list, so it is dropped at the head as soon as the new list's run
table is ready.

For example, with class 2 open for 5 us per cycle the longest kept frame
is 6,026 bytes (4,840 + 128 + 32 = 5,000 ns). A 9,212-byte frame needs
7,389 + 128 ns and is dropped.

Gate control list
^^^^^^^^^^^^^^^^^

The list has 64 entries of ``gates[7:0]`` and ``interval`` (ns) in two
banks. ``csr_qbv_ctl.entry_write`` writes ``entry`` at ``entry_index`` of
the admin bank, which is always the bank that is not in force. Writes
before ``init_done`` are lost. ``egate_csr_qbv_entry`` shows the entry at
``csr_qbv_read_bank`` and ``csr_qbv_read_index`` one clock after they
change.

The list runs on local time, in whole nanoseconds. Cycle starts are
base + n x cycle_time. In a cycle, entry i starts where entry i-1 ended and
ends at the sum of the intervals so far. The first entry whose end reaches
cycle_time ends at cycle_time, and entries after that one are not used.
The last entry of the list ends at cycle_time even when its interval is 0.
Entries of interval 0 other than the last, entries after the one that
reaches cycle_time and entries past ``list_length`` last no time, so
they never run, take no part in the run table and do not count when we ask
whether a gate is open in every entry. For example, with 0x81 for 5 us,
0x00 for 0 and 0x81 for 5 us in a 10 us cycle, classes 0 and 7 never
close, and a 9,212-byte class 0 frame is sent. With ``enable`` low, and
with ``enable`` set until the first switch brings a list into force, every
gate is open and the running list closes no class.

For example, take a 10 us cycle with these entries:

=====  ======  ========  ====================  ====================
entry  gates   interval  open classes          end in the cycle
=====  ======  ========  ====================  ====================
0      0x81    3,000     0, 7                  3,000
1      0x06    2,000     1, 2                  5,000
2      0x78    2,500     3, 4, 5, 6            7,500
3      0xFF    2,500     all                   10,000
=====  ======  ========  ====================  ====================

Class 0 is open from 7,500 ns to 3,000 ns of the next cycle, a run of
5,500 ns. Class 1 has two runs, 2,000 ns and 2,500 ns. A 1,500-byte class 1
frame needs 1,220 + 128 = 1,348 ns. At 3,500 ns into the cycle it has
1,500 ns left and starts. At 3,700 ns it has 1,300 ns left and waits for
entry 3.

The entries of both banks sit in one RAM as software wrote them
(``abt_egate_list``). Writes go first, then the read-back port, which reads
only when its address changes or an entry has been written. The run-table
passes take the clocks that are left.

Everything the cycle engine and the lookup read sits in the table RAM, one
fakeram7_256x256 macro. A table row holds the runs of one entry (31 bits
per class, because a run never reaches 2\ :sup:`31` ns) and the entry's
gates. An end row holds the end offsets of eight entries in the same
layout. The end offset of every eighth entry is also kept in flops for the
first step of the lookup. The table RAM holds both banks, because the
engine keeps reading the oper bank while the admin bank is built. The
engine and the lookup never read it in the same clock, and a run pass
waits for a clock in which neither does.

====================  ==========  ====================================  ==========================
array                 shape       read by                               implementation
====================  ==========  ====================================  ==========================
entries               128 x 40    read-back, forward pass               two fakeram7_256x32
table rows            128 x 256   cycle engine, backward passes         fakeram7_256x256
end rows              16 x 256    lookup (oper bank)                    same macro, rows 128-143
group ends            16 x 30     lookup (oper bank)                    flops
====================  ==========  ====================================  ==========================

Change requests
^^^^^^^^^^^^^^^

``change_request`` latches ``base_time``, ``cycle_time`` and
``list_length``, sets ``change_pending`` and starts two computations, the
switch instant and the run table of the admin bank. The switch instant is
the first cycle start of the new list at or after both the base time and
T + 8,192 ns, where T is local time in the clock the computation starts.
That is the clock after the request (an entry write to the pending list
counts as a request with the same base, cycle time and length), or after
a step the clock the remainder engine is free again:

* base >= T + 8,192: the switch is at base.
* otherwise: the switch is at T' + (cycle_time - r), or at T' if r = 0,
  where T' = T + 8,192 and r = (T' - base) mod cycle_time.

The remainder comes from a restoring shift-and-subtract over the 64-bit
difference, one bit per clock, with one 32-bit subtract per step. The
instant is known 75 clocks after the request. The run table takes about
4 clocks per entry in each of three passes (768 clocks for 64 entries,
2.1 us), which the 8,192 ns margin covers. The first pass walks the entries
forward and finds each entry's end offset, which is the interval sum
clamped to the cycle time as described above. It writes the offsets in
rows of eight and leaves the gates and duration of each entry in its table
row. The two backward passes read those rows back and build the table.

The switch is taken once the run table is ready, in the clock after the
first clock in which local time is at or past the instant, because the
compare uses local time registered once. If the high word of local time
changes from the clock before that first clock to the first clock itself,
the switch comes one clock later, because the high words are compared a
clock late. From the clock after the switch clock the banks are swapped,
``egate_csr_qbv_switched`` pulses, ``change_pending`` is low and the engine
looks up the running entry of the new list (see below), which is the first
entry with a nonzero interval, or the last entry if every entry before it
has interval 0.

A change request or an entry write to the pending list that egate sees after
local time has reached the instant, in any cycle from the first cycle at or
past the instant up to the switch cycle, still replaces the pending change.
Local time is then less than three clocks (8.3 ns) past the instant. The
switch does not happen there but at the new instant, at least 8,192 ns after
the write, and the running list stays in force until then.

For example, a request with base 0 and a 1 ms cycle made when local time
is 1,700,000,000,867,968,428 ns gives T' = ...867,972,524 ns and a switch at
1,700,000,000,868,000,000 ns. In the testbench the switch pulse follows the
instant by 5 to 8 ns.

Cycle engine
^^^^^^^^^^^^

The engine keeps the running entry's gates, end offset and close instants
in flops and compares the position in the cycle (local time minus the
cycle start, registered) with the end offset every clock. Gates follow
local time by three clocks. While an entry runs, the engine prefetches the
one after it: it looks up the entry at the running entry's end offset (at
offset 0 of the next cycle if the running entry ends the cycle), reads that
entry's offsets and run-table row, and adds the runs to its start instant.
The lookup skips entries of interval 0 other than the last by itself. The prefetch takes
6 clocks, so an entry shorter than 6 clocks (16.7 ns) is lengthened and the
next one still ends on time.

Finding the running entry
^^^^^^^^^^^^^^^^^^^^^^^^^

After a switch or a realignment the engine knows the cycle start and must
find the entry that local time is in. The entry at offset p is the first
entry whose end offset is greater than p, and because end offsets never
decrease, it lies in the first group of eight whose last end offset is
greater than p. ``abt_egate_lookup`` compares p with the eight group ends
in flops and reads that group's end row in one clock. In the next it
compares p with the eight end offsets of the row and picks the lowest hit
with a priority encoder. A position at or beyond the cycle time is a miss.
The search takes 3 clocks whatever the entry, and no loop walks the list.

===========  ==============================================================
clock        after a switch in clock s (or the end of a realignment)
===========  ==============================================================
s+1          position registered into the lookup
s+2, s+3     compare, priority encode
s+4          entry's offsets and run-table row read
s+5, s+6     start instant, close instants
s+7          position compared with the entry's end, the entry is taken
s+8          the entry's gates and close instants are in force
s+10         selection uses them for classes whose gate can close
===========  ==============================================================

In clocks s+1 to s+9 after a switch, selection does not wait for the
lookup. Every class takes its gate and close instant from the new list's
first run, which the run table already holds. A class whose gate is open
at the cycle start is open, and closes at W + r, where r is how long the
new list keeps it open from the cycle start. Every other class counts as
closed, even if the new list opens it a few nanoseconds into the cycle.
W + r is exact while local time lies in that first run and lies in the
past after it, so the rule can only hold frames back. From s+10 the
engine's own gates and close instants take over. A new request, an entry
write to the pending list or a step ends this early.

After a step, from the clock after the step until the lookup is done,
only classes whose gate is open in every entry of the running list may
start a frame, and every other class counts as closed. With no list in
force every class stays open.
Frames already on the wire go on. Because the guard band has judged every
frame requested after the change request against the new list, such a
frame never runs into a gate that the new list closes.

A switch is taken a few clocks after its instant, or later if the run
table was still being built. If the position is then a whole cycle or more
past the switch instant, the lookup misses and the engine realigns as after
a step. A miss after a realignment means that the position passed the
cycle end during the lookup, and the engine moves to the next cycle and
looks again.

Steps and realignment
^^^^^^^^^^^^^^^^^^^^^

A step moves local time, so the running cycle must be found again. In the
clock after ``tbase_step.valid`` the engine stops and starts the remainder
of d = (local time - current cycle start) by the cycle time. For d >= 0 the
offset into the cycle is d mod cycle_time, for d < 0 it is
cycle_time - (-d mod cycle_time), or 0. The cycle start is local time minus
that offset, and the engine then finds the running entry as above.

A realignment takes 85 clocks from the step to selection using the new
entry, whatever the entry. The testbench measured 85 clocks for every
single step of +-100 us, into the first, a middle and the last of 64
entries and onto an entry boundary.

Steps are applied one at a time, so a step never lands in a realignment
or in the computation of a switch instant. ``egate_tbase_ready`` is high
while the remainder engine is idle and neither a realignment nor a switch
instant waits to start, and tbase commits a step only in a clock in which
it is high. From the clock after the commit up to the step event tbase
holds ``tbase_step_busy`` high, and in that time we start no remainder
computation. A change request that arrives then waits until busy falls,
and the step event restarts it anyway. After the event ready stays low
until the realignment and any switch instant it drops have been computed
again, which takes about 75 clocks for each.

Release
^^^^^^^

A time-gated frame is committed up to 160 ns before S, so its first cell
is in the staging FIFO (24 beats) well before S. The first beat of a frame
is offered when the frame's record is ready, at least 4 of its beats (or
all of them) are staged and, for a time-gated frame, schedule time has
reached S. The last test is a registered 32-bit compare of the low word of
schedule time with S, with the fraction breaking a tie. No other condition
waits for it, so the first beat follows in the next clock::

   clock            k-1       k         k+1       k+2
   sched_time       < S       >= S
   due_q                                1
   m_eth_tvalid     0         0         1
   m_eth_tready     1         1         1
   first beat                           taken

The release delay is 1 clock on an idle port with an open gate. The
testbench measured 1 clock for all 400 held frames of its release test.
Behind another frame the first beat follows the last beat of that frame by
2 clocks, provided its last 12 beats take longer than the fetch (about 17
clocks with 8 clocks of bufm latency). At 10 Gb/s they take about 27.

A frame never has a gap. Its first beat leaves only with 4 beats staged,
and bufm gives every later beat of the frame in the clock after the one
before, which is faster than the port takes them.

The staging FIFO keeps only the 64 data bits of each beat. tlast and tkeep
follow from the frame length in the read descriptor, which is how bufm
forms them, and the checker asserts that every beat from bufm matches.

Because only one frame is committed ahead, short frames are limited by the
fetch. The next frame is requested in the clock after the first beat of a
60-byte frame, and it must be staged by the time the MAC is free again.
At 10 Gb/s a 60-byte frame takes 84 bytes on the wire, one every 24.19
clocks. With the MAC always ready and 8 clocks of bufm latency the
testbench measured 16.97 clocks per 60-byte frame. The results against a
MAC paced at exactly 10 Gb/s (``line_rate``, 300 back-to-back 60-byte
frames each) are below, where L is the delay of the testbench's bufm model
from request to read descriptor. A frame counts as late when the MAC is
ready in a clock between two frames and no beat is offered.

====================  ===  ==================  ===========
source                L    clocks per frame    late frames
====================  ===  ==================  ===========
seq, hold, both       8    24.194              0
seq, hold, both       11   24.194              0
seq                   15   24.194              0
hold                  16   25.000              149
====================  ===  ==================  ===========

Egate therefore keeps up for L up to 15, about 17 clocks from request to
first beat, where bufm needs at most 11. Before the start rule went from
8 staged beats to 4 it kept up only for L up to 11.

Correction
^^^^^^^^^^

The correctionField of a Sync (``flags.sync``) is at bytes 22 to 29 of an
untagged frame and 26 to 33 of a tagged one, big-endian, signed, in units of
2\ :sup:`-16` ns. The 80-bit time values count the same units, so the new
field is, modulo 2\ :sup:`64`,

   new = correctionField + egress - ingress

   egress = local time at the handshake of the first beat + EGRESS_LATENCY

with ingress from ``bufm_egate_rdesc.ingress``. Only the low 64 bits of
the times take part.

While the frame is staged, egate captures the field from the incoming
beats and computes pre = correctionField + EGRESS_LATENCY - ingress in
32-bit halves over three clocks. The latency register is sampled then.
Every clock it adds the low 32 bits of local time to pre. At the first
beat handshake it keeps that sum, its carry and the high 32 bits of local
time, and one clock later it adds the high half::

   clock     h (beat 0 taken)            h+1 (beat 1)                  h+2 (beat 2)
   low       pre[31:0] + t[31:0] kept
   high                                  pre[63:32] + t[63:32] + carry
   field                                                               bytes 22, 23 leave

The first field bytes are in beat 2, which leaves at h+2 at the earliest,
so the value is exact whatever the increment does between staging and the
handshake.

For example, with a field of 1.5 ns (0x18000), an ingress time of
1,000 ns, a handshake at local time 1,500.25 ns and a latency of 16 ns
(0x100000), the residence time is 516.25 ns and the new field is 517.75 ns
(0x205C000).

Start-up
^^^^^^^^

After ``init_done`` and before any frame, egate sends one closing beat:
``tlast`` = 1, ``tuser[0]`` = 1 (abort), ``tkeep`` = 8'h01, data zero. A
reset may have cut a frame on ``m_eth``, and the MAC would otherwise join
its first half to the next frame. The abort flag makes the MAC discard
whatever frame is open. ``egate_csr_sent`` does not pulse for this beat.

Where requests meet
^^^^^^^^^^^^^^^^^^^

=========================================================================================  ===============================================================================================================================
case                                                                                       outcome
=========================================================================================  ===============================================================================================================================
change request while another is pending                                                    the new request replaces it, the old list never comes into force, and the running list stays in force until the new instant
entry write while a change is pending                                                      a new request with the same base, cycle time and length, so the switch moves to a cycle start at least 8,192 ns after the write
entry write while no change is pending                                                     the admin bank changes, the running list does not
change request or pending entry write after local time reaches W, before the switch clock  no switch at W, it replaces the pending change like any other, and the running list stays in force until the new instant
change request or pending entry write in the switch clock                                  the same, the switch waits and the new request is computed
step while a change is pending                                                             the instant is dropped in the step's clock and computed again after the realignment
step written while a realignment runs                                                      held in tbase until the remainder engine is idle, settled 167 clocks after the first
change request while tbase_step_busy is high                                               its computation starts once busy falls, and again after the step
step and change request together                                                           realignment first, then the switch instant
switch while a realignment runs                                                            cannot happen, a step drops the instant and a miss follows a switch
``enable`` toggled                                                                         takes effect in the next clock, the list keeps running
read-back of the address being written                                                     the old value, then the new one a clock later
read-back address change with an entry write                                               the entry shows one clock later, abt_csr never does both
seq and hold valid together                                                                hold first
enqueue during a dequeue                                                                   the enqueue waits one or two clocks
drop candidate and send candidate together                                                 the drop goes first
entry shorter than 6 clocks                                                                lengthened, the next entry ends on time
switch or step between a frame's request and start                                         the frame leaves as committed, its gate is not checked again
change request or pending entry write, frame on wire                                       the frame leaves as committed, it ends before its gate closes under the running list and before the new instant
frame request near a change request or rewrite                                             one requested in that clock or earlier leaves as committed, a later one is judged against the new list
head eligible within 4 clocks of a request or step                                         chosen 5 clocks after it, once the verdict is current
=========================================================================================  ===============================================================================================================================

Limits
^^^^^^

* A change request with ``cycle_time`` 0 or 2\ :sup:`30` ns or more, or
  ``list_length`` 0 or over 64, is ignored. ``change_pending`` stays as it
  was and no switch follows. csr refuses such values with ``pslverr``, so
  this guard only matters for a unit testbench that drives egate directly.
* Every interval that is not 0 should be at least 17 ns (6 clocks). A
  shorter entry shows late or not at all, because the engine looks up the
  position afresh when it takes an entry that has already ended, so the
  gates never lag local time by more than one lookup (7 clocks). Frames
  are still judged against the list's close instants.
* A time-gated frame must reach the head of its queue within 2\ :sup:`31`
  ns of S for the 32-bit compares.

Synthesis
^^^^^^^^^

The unit alone was synthesized onto ASAP7 and timed at the slow corner
with ``bash syn/run_synth.sh abt_egate`` (2.778 ns, before placement), on
the RTL of ``a35bc26``.

=========================  ===========================================================
cells                      54,607
macros                     6 (3 fakeram7_2048x39, 1 fakeram7_256x256, 2 fakeram7_256x32)
worst slack                +770.7 ps, TNS 0
worst slack, gate list     +790.9 ps
=========================  ===========================================================

The three fakeram7_2048x39 macros hold the queues' next-pointer and entry
RAMs, the fakeram7_256x256 the run table and the end rows, and the two
fakeram7_256x32 the entries of both banks. The worst path lies in the
class queues (``hold_egate_valid`` to the enqueue register), with the
selection 55.4 ps behind (``tbase_local_time`` to the drift register).

A hierarchical run (``SYNTH_HIERARCHICAL=1``) gives the cells of each
block. It keeps the blocks apart, so its total of 58,442 is higher than
a flat run gives. It was run before the selection pause and the opening of a new
list were added (637 cells in the flat run) and has not been run since.

=================================  ======  =====  ============================================
block                              cells   flops  largest parts
=================================  ======  =====  ============================================
gcl (cycle engine, switch bound)   15,084  2,001  per-class runs, close and bound datapaths
select                             8,765   1,002  per-class time left, time ahead and verdict
runs (run table passes)            8,605   1,137  per-class accumulators, group end offsets
staging FIFO                       8,229   1,551  24 beats of 64 bits
queue                              6,026   823    head entries of eight classes
tx                                 5,155   765    frame records, correction
lookup                             3,830   140    16 comparators of 30 bits
remainder                          1,525   176    one 33-bit adder and its operands
RAM wrappers                       1,219   378    read data held between reads
=================================  ======  =====  ============================================

Verification
^^^^^^^^^^^^

The testbench (``dv/unit/egate``) contains behavioural models of bufm's
reader port, seq, hold, the time base and the MAC, and an independent model
of the gate list written from this section. It checks every frame byte by
byte, with the expected correctionField computed from the local time it
sampled at the first beat. When a list is in force it checks that each
frame starts with its gate open and leaves the wire before the close
(``check_gate``), except a frame requested before a step or within 250
clocks after it, which leaves as committed. It also checks that no held
frame is requested more than 160 ns before its S. A gate monitor compares
the engine's gates and close instants with the model in every clock once
the entry is found, except within 30 ns of an entry boundary. The checker
module adds the handshake, no-gap and lookup assertions, and checks that
every beat from bufm matches its frame's length and that the engine and the
lookup never read the table RAM in the same clock. It also asserts that no
bufm request is raised in the five clocks after a change request, a pending
entry write, a step or ``enable`` being set. The switch tests keep their
own reference of the running list up to W and the new list after it, and
check each frame against it, except one requested in the clock of the
change request or earlier, which leaves as committed. ``switch_move``
checks every frame, with W the instant at which the new list actually came
into force.

The tests that check gates use a MAC model paced like a 10 Gb/s MAC, a
beat every 2.3 clocks on average and 6 idle clocks after each frame,
because the start allowance assumes that pace. With a MAC that takes beats
at a random 45% duty a frame was seen to end 2 ns after its gate closed in
one run of 32. The other tests drive ``m_eth_tready`` at random duty from
5% to 100%, except ``line_rate``. Its MAC runs at exactly 10 Gb/s
(125/36 bytes a clock). It keeps its byte credit in 1/36 byte, charges the
last beat of a frame 24 more bytes for FCS, preamble and gap, and raises
``tready`` in the clock the wire becomes free. A ready clock without a
beat counts as idle.

===============  ==============================================================================================================================================
test             scenario
===============  ==============================================================================================================================================
startup          closing beat first, then frames
priority         60 frames of mixed classes queued behind a jumbo leave in strict class order
gates            base 0 with local time near 1.7e18 ns, pending change replaced, 1 ms cycle, read-back
guard            3,526 bytes kept and 3,527 dropped for a 3 us window, the 9,212-byte case, a drop after a switch, frames just inside and outside the time left, a held frame whose S leaves too little
release          400 held frames on an idle port, release delay distribution
jumbo            a 9,212-byte best-effort frame on the wire when a held frame falls due
sync             300 Syncs, tagged and untagged, random times, increment changing every clock
backpressure     ``m_eth_tready`` duty from 5% to 100%
step             six steps of +-100 us, the last two each followed 10 to 60 clocks later by a step that must wait in tbase until the realignment is done
reset            reset in mid-frame, an offer in the first clock after reset
pending          entry writes while a change is pending, one of them 1 us before the switch instant, a step past a pending base time
rate             300 frames of 60 bytes back to back with 8 clocks of bufm latency
banks            64-entry lists in both banks, read-back of all 128 entries, the drop limit of a class with eight windows, traffic while the other bank's table is built
staging          long queues of mixed lengths on a paced MAC, the 4-beat start rule and the one-ahead request rule
lookup           64-entry list: steps of +-100 us into the first, a middle and the last entry, a step whose lookup position equals the end of entry 31, switches into entries 0, 31 and 63 behind entries of interval 0, lookup to settled within 9 clocks
short            64 entries of 15 ns with 60-byte frames of the two classes they open, requests outside the limits
switch_guard     a 9,212-byte class 0 frame ready 3 us before a switch to a list that closes class 0 at W, at W + 3 us and at W + 10 us, and a 5,000-byte frame kept for the new list instead of dropped
switch_request   a 9,212-byte class 0 frame and a change request, or an entry write to the pending list, from 6 clocks before its bufm request to 6 clocks after, with a new list that closes class 0 at W and one that keeps it open, 52 runs, every frame left as committed off the wire before any gate the new list closes
guard_edge       held frames of 60, 1,514, 4,937 and 9,212 bytes whose S + need lies 3 or 1 ns before, at, or 1 or 3 ns after the close of their window
switch_open      class 2 heads of 6,026 (the longest kept), 6,020, 5,000 and 1,000 bytes whose only window is the first 5 us of the new list, each sent in that first window
switch_move      a 400-byte class 0 frame at the head 140 ns before W, with W 100 ns before the running list closes class 0 and the new list open for 4 us, and no event, an entry write 35 ns or a change request 6 ns before W, an entry write in the first clock at W, a change request in the switch clock or an entry write after it, each frame in the window the rule gives and off the wire before its gate closes under the list in force
first_request    ENABLE set with no list in force, then a first list that closes every class but 7 at W for 14 us, requested with W 300 us ahead and again with W 20 us ahead, with two steps and an ENABLE toggle while it is pending. Heads that fit before W leave at once, held heads within 2 clocks of S, and heads that would run past W start when the new list opens them at W + 14 us
line_rate        300 back-to-back 60-byte frames from seq, from hold and from both into a MAC at exactly 10 Gb/s, with 8 and with 11 clocks of bufm latency, each frame started in the first clock the MAC is ready
===============  ==============================================================================================================================================
