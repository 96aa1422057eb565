abt_hold
~~~~~~~~

abt_hold keeps the scheduled frames of the radio-to-Ethernet path until
their release time and then hands them to egate. A frame arrives from seq as
a descriptor. Its release time is R = ingress + BRIDGE_DELAY, and hold turns
it into schedule time, S = R + offset(R), where the offset is the schedule
offset that tbase keeps for backward steps. After the drop policies the
frame is placed in a timing wheel of 256 ns slots. Each slot is a linked
list in RAM. A loader runs one slot ahead of schedule time and moves the
next slot's list into a 16-entry sorter kept in exact time order, and the
sorter head goes to egate once its S is within the egress lead time.

A short example, with BRIDGE_DELAY 300 µs and the offset 0. A frame stamped
at 1,000.1 µs has R = S = 1,300.1 µs, which falls in slot 5,078
(1,300,100 / 256, rounded down). The frame is appended to that slot's list.
When schedule time enters slot 5,077 the loader walks slot 5,078 into the
sorter, and at 1,299.972 µs (S less the 128 ns lead time) the frame leaves
for egate, which starts it at S.

Structure
^^^^^^^^^

::

   seq_hold_* --> admission -------------------> list engine ------------> sorter ----> release ---> hold_egate_*
                  R, offset records, S           one arbiter:              16 x         due test,
                  too early, late                 admit (list or sorter)   (key, head)  info RAM,
                      |                           load slot, walk list                  out FIFO
                      |                           slot table, next RAM
                      +---- drops ----> free FIFO <---- overflow ------------+
                                           |
                                   hold_bufm_free_*, hold_csr_drop_*

The unit is split into admission (``abt_hold_admit``), the list engine with
the slot table, the next-pointer RAM and the loader (``abt_hold_list``), the
sorter (``abt_hold_sorter``) and the release stage with the info RAM
(``abt_hold_release``). ``abt_hold_add`` is an 80-bit adder in three 32-bit
stages and ``abt_hold_cmp`` a wrap-safe 80-bit compare in two stages. The top
module ``abt_hold`` samples time and holds the free-port FIFO.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``NumSlots``
     - param
     - Wheel slots, 2,048 in the block (524 µs) and 8 in the proof. A power of two.
   * - ``NumSorterEntries``
     - param
     - Sorter entries, 16 in the block and 4 in the proof.
   * - ``NumCells``
     - param
     - Cells of the buffer, 2,048 in the block and 16 in the proof. Head cells
       index the next-pointer and info RAMs through their low bits.
   * - ``init_done``
     - out
     - High once the slot table has been cleared (``NumSlots`` cycles after
       reset), and high until the next reset.
   * - ``csr_hold_cfg``
     - in
     - ``bridge_delay``, ``max_hold``, ``late_tolerance`` (ns) and
       ``slot_limit``. Software sets them before traffic. ``slot_limit`` must
       be at most half the sorter, and ``max_hold + late_tolerance`` at most
       the horizon less two slots (523,776 ns in the block).
   * - ``tbase_sched_time``, ``tbase_sched_offset``, ``tbase_step``
     - in
     - Schedule time, schedule offset and step events from tbase.
   * - ``tbase_step_busy``
     - in
     - High from the cycle after tbase commits a step up to and including
       the cycle of its step event.
   * - ``hold_tbase_ready``
     - out
     - Hold can take a step event (see steps below). Registered.
   * - ``seq_hold_*``
     - in/out
     - Frames from seq. Ready is low until ``init_done`` and otherwise only
       during the stalls listed under latency.
   * - ``hold_egate_*``
     - out/in
     - Frames to egate with ``hold_egate_sched`` = S. The descriptor carries
       head, tail, len, tclass and flags. Stream, seq and ingress are zero,
       because egate reads them from bufm.
   * - ``hold_bufm_free_*``
     - out/in
     - Return of dropped frames, {head, tail, abt_cells(len), tclass}.
   * - ``hold_csr_drop_valid``, ``hold_csr_drop_reason``
     - out
     - One pulse per dropped frame, ``DropTooEarly``, ``DropLate`` or
       ``DropOverflow``.
   * - ``hold_csr_late_release``
     - out
     - One pulse per frame admitted with S already past (within the late
       tolerance). Such a frame is released at once, in order, or after the
       sweep when it came during one.

Admission
^^^^^^^^^

Admission is a pipeline. R is formed in three stages, then the frame enters
the offset stage, where R is compared with the boundary records and with the
largest admitted R. A frame enters the offset stage only when the stage is
empty, so each frame sees the records and the largest R left by the frame
before it, and admission accepts at most one frame every two cycles. S is
formed in three more stages, and the late test closes the pipeline. Frames
leave it in order, either to the list engine or to the free FIFO.

The policies are applied in this order:

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Case
     - Test
     - Action
   * - too early
     - S is more than ``max_hold`` beyond schedule time
     - drop, ``DropTooEarly``
   * - late
     - S is behind schedule time by more than ``late_tolerance``, or R is at
       or below the floor (see below)
     - drop, ``DropLate``
   * - overflow
     - the frame's slot already holds ``slot_limit`` frames
     - drop, ``DropOverflow``
   * - normal
     - otherwise, even when S is already past
     - insert by slot; a past S pulses ``hold_csr_late_release``

Only a frame whose R is above every admitted R can be too early, because
every lower R has an offset no larger than the one that admitted that R.
The too-early test is therefore made in the offset stage, as R against local
time + ``max_hold``, and only a frame that passes it may raise the largest
admitted R. The late test is made six stages later against schedule time.
The slot count of the overflow test counts every frame admitted to the slot
in this turn of the wheel, including those that have already left.

The late test is made once, against schedule time as it was three cycles
before the frame entered the last stage. It is not repeated when the list
engine takes the frame. A frame that waits after the test, behind busy list
operations or in the sweep queue described below, is admitted even if it
has by then fallen more than ``late_tolerance`` behind schedule time. It is
released at once, or after the sweep, and counts as a late release if S was
past at the test. Behind list operations the wait is at most a few tens of
cycles (about 0.1 µs), and in the sweep queue it can reach the length of a
sweep and its queue, about 9,000 cycles or 25 µs. A frame that waits in
admission across a turn step is released as a stale frame, so it is
released once and never dropped for the wait.

Offset records
^^^^^^^^^^^^^^

The offset of a frame is chosen by its release time, not by its arrival.
On each backward step hold records a boundary, the largest R admitted so
far, together with the offset that was in force before the step. A frame
with R at or below a boundary uses the old offset of the oldest record that
covers it, and a frame above every boundary uses the current offset. Because
boundaries and offsets both grow from record to record, offset(R) never
decreases as R grows, and neither does S.

A record is retired once schedule time has passed its boundary plus the
next newer offset plus ``late_tolerance``. From then on any frame at or below
the boundary is late whether or not the record is there, because without the
record it would get the next newer offset. Retiring a few cycles after that
instant, as the pipelined compare does, changes nothing, except for a frame
whose R equals the boundary exactly. The next newer offset of a record is the offset in force
just after its own step, so its retire time is fixed when it is made.
Retiring a record or the floor changes no frame's fate at the ports, because
every frame it covers is late by then. The unit tests therefore compare the
record state inside the unit with their own model.

An example with ``late_tolerance`` 10 µs. The offset is 0, schedule time is
1,000 µs and the largest admitted R is 1,200 µs. A step of -100 µs records
boundary 1,200 µs with offset 0, and the offset becomes 100 µs. Frame X with
R 1,195 µs leaves at 1,195 µs. At schedule time 1,211 µs frame Y of the same
stream arrives with R 1,190 µs. The record is still live (it retires at
1,310 µs), so Y gets S = 1,190 µs and is dropped as late. Had the record been
retired at its boundary plus its own offset plus the tolerance (1,210 µs), Y
would have got S = 1,290 µs and left after X.

Hold keeps two records. A third backward step while both are live turns
the oldest record into a floor: frames with R at or below the floor's
boundary are dropped as late, and the two newer records and the new one
cover the rest. In effect offset(R) becomes minus infinity below the floor,
so it stays monotonic. The floor keeps the retire time of the record it came
from and retires by the same rule. A further step moves the floor up to the
next oldest record.

A backward step that comes while a record is live, and when no frame has
raised the largest R since the last backward step, adds no record, so
records are not used up. It only moves the newest record's retire time to
the new offset. With no record live, it records a boundary like any other
backward step. A step is applied when no frame is in the offset stage, and
its retire time is ready seven cycles later. Frames in later stages already
carry their offset, and the boundary includes them. Hold is not ready for
another step until the retire time is in place.

Wheel and loader
^^^^^^^^^^^^^^^^

The wheel has ``NumSlots`` slots of 256 ns. A slot is numbered absolutely
by ``S[ns] >> 8`` modulo eight turns of the wheel (14 bits in the block),
and its entry in the slot table is indexed by the low bits. An entry holds
valid, turn (the three high bits of the slot number), loaded, count, head,
tail and the offset of the head within the slot, 39 bits in all, one
2048x39 macro. The next-pointer RAM is indexed by head cell and holds the
next frame's head and its offset within the slot. The info RAM, also
indexed by head cell, holds S, tail, len, tclass and flags for the release.
An entry whose turn differs from the slot's is treated as empty, so entries
need no clearing between turns.

The list engine serializes every operation on the slot table and the next
RAM through one arbiter, alternating between the loader and the admission
when both wait. An admission reads the slot entry and in the next cycle
drops the frame (overflow), appends it to the slot's list, or, when the
loader has already passed the slot, inserts it straight into the sorter and
counts it. Every admission reads the entry, a stale one too, because the
next cycle decides on whatever the RAM returned last. Only an append to the
sweep queue (see below) reads nothing. A load reads the entry, marks it
loaded and then walks the list into the sorter, one frame a cycle. Because
the two never interleave, an insert and a load of the same slot always see
each other's result.

The loader loads slot k while slot k-1 is current, so a slot is in the
sorter at least half a slot before its first frame is due. After a forward
step it walks every skipped slot, one after the other, and frames of a
skipped slot join the sorter in the walk, so that a late frame that arrives
during the walk cannot overtake an earlier frame in a slot not yet walked.
A frame whose slot the loader has not reached goes into the slot's list
even when its S is past. A frame whose slot lies a turn or more ahead of
the loader waits in admission until the walk has moved on.

If the loader is more than a turn behind, or a forward step of two turns or
more (a giant step) arrives, the loader sweeps the whole wheel once,
loading every list in slot order and invalidating every entry. A sweep
takes about 3 cycles a slot, 6,150 cycles in the block, so admission does
not stop for it. Frames
that pass the policies during the sweep join a queue, a linked list through
the next-pointer RAM that keeps each frame's head, key and late-release
flag. An append takes one cycle of the arbiter, alternating with the sweep's
loads. The sweep cannot disturb the queue, and queued frames do not touch
the slot table.

When the sweep is done the loader restarts at the restart slot. That is the
slot of schedule time at the start of the sweep, less ``late_tolerance`` and
two slots, and no frame judged after the start can lie before it. The queue
is then admitted in arrival order, one frame per operation, with the usual
overflow test, alternating with new frames. While the queue is not empty,
new frames join its end, so slot counts are taken in arrival order. The
loader waits until the queue is empty, so every queued frame finds its slot
not yet loaded and goes into the slot's list. The loader then walks from the
restart slot to the current slot, and the queued frames leave in S order. A
queued frame that overflows is read back from the info RAM for its free
request, because the queue does not hold its tail, length and class.

A forward step of a turn or more (a turn step) leaves every frame held
before it due, because ``max_hold + late_tolerance`` is less than a turn.
Every frame judged before such a step therefore has a smaller S than every
frame judged after it. When the list engine takes a turn step up, and
whenever a sweep starts, the frames waiting in stage H and in the pend
register are marked stale. The mark is a sticky bit of the frame. The
sweep does not start until the stale frames have left admission. A stale
frame whose slot is in range of the loader goes ahead of the sweep and is
swept with its slot. A stale frame that is not in range joins the queue,
and its slot then lies after every listed slot. If that slot is before the
restart slot, or the sweep follows a giant step, the frame later goes
straight into the sorter, and otherwise it is admitted into its slot like
any other queued frame. While stale frames of the queue go into the
sorter, the sorter head waits, so that they leave in S order among
themselves. Outside a sweep a stale frame in range of the loader is
admitted like any other frame, against its own slot entry, and the walk
puts it in order. One out of range goes straight into the sorter. For
example, a step of a turn plus 100 ns leaves the loader 2,047 or 2,048
slots behind, so it walks rather than sweeps. A frame that waited in
admission across the step and whose slot lies a few slots past the loader
is appended behind the frames already listed there.

After a giant step the keys of the frames held before it may alias into
the future, so the sweep and the drain that follows it release every sorter
entry without the due test. This is the only release without the due test.
The loader waits for the drain, which ends once the sorter, the queue and
admission hold no frame from before the step. Frames judged during the
sweep are in the queue and reach their slots only after the sweep, so the
drain sees only frames judged before the step, all of them due. A lag
sweep keeps the due test, because the held keys are then less than three
turns behind schedule time, well inside the four turns over which keys
compare exactly.

A queued frame must lie within a turn of the restart slot. That holds when
``max_hold + late_tolerance`` leaves room below the horizon for the sweep
and its queue (about 100 slots, 26 µs). A frame beyond it waits in
admission until the loader has caught up.

Steps
^^^^^

tbase applies steps one at a time. A written step waits in tbase until
``hold_tbase_ready`` (and egate's ready) is high, and tbase then commits it,
raises ``tbase_step_busy`` and, a fixed number of cycles later, the step
event. Hold is ready when the previous step has been taken up in full:

* no walk, that is the loader has loaded the slot after the current one;
* no sweep, sweep queue or drain;
* no stale frame in admission;
* no backward step waiting to be applied, and no retire time being computed.

Ready is registered and also low in the two cycles after a step event and
while busy is high, so it falls in the cycle after busy rises and stays low
until the step shows in the state above. Because the loader has caught up
when a step comes, the step alone decides how it is taken up:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Taken up as
   * - backward
     - a new offset record, or a new retire time for the newest one
   * - forward, under a turn
     - loader lag. The loader walks the skipped slots.
   * - forward, one to two turns
     - loader lag with stale marks. Once the lag is over a turn (it nearly
       always is), a lag sweep that keeps the due test.
   * - forward, two turns or more
     - a sweep and a drain without the due test

Schedule time can jump as early as the cycle after the commit, before the
step event. While busy is high, and in the cycle after it, the loader
starts no load and no lag sweep, and no frame enters stage H, so the step
event finds the loader and the frames in admission as they were at the
commit. Frames already past stage H go on as frames of the earlier time.
Stage H stays closed for two more cycles after a turn step, so that every
frame judged against time before the step is marked stale.

For example, take a step of +400 µs. The loader is left 1,563 slots behind,
under a turn, so it walks. A frame that arrives during the walk with S
200 µs ahead of schedule time lies 2,344 slots ahead of the loader, more
than a turn, and its slot index would place it 296 slots ahead. It waits in
admission, and ``seq_hold_ready`` stays low, until the walk has come within
a turn of it, about 500 slots or 1,500 cycles later (``hold_step_400us``
measures 1,466 cycles). Hold is ready again once the walk reaches the
current slot, about 5,000 cycles after the step.

The longest time from a step event to ready is that of a giant step: a
sweep of the whole wheel, its queue, the drain and the walk from the
restart slot back to the current slot, with egate taking released frames.
The sweep takes 3 cycles a slot (6,144 cycles), plus a cycle for every
frame it walks or queues. The queue takes 2 cycles a frame, and frames that
arrive meanwhile join it. The walk back takes 3 cycles a slot over
``late_tolerance``, two slots and the time the sweep and its queue took.
With ``late_tolerance`` 20 µs and a frame every 10 cycles (the radio ingress
rate of minimum frames) throughout, ``hold_giant_traffic`` measures 11,189
cycles after a step of 2 ms. The bound is 12,000 cycles (33.3 µs) for
``late_tolerance`` up to 20 µs, and it grows by 3 cycles for every further
slot (11.7 cycles a µs) of ``late_tolerance``. The testbench checks it after
every step.

Sorter
^^^^^^

The sorter keeps up to ``NumSorterEntries`` pairs of key and head cell in
ascending key order. An insert compares the new key with every entry in
parallel, and the entries at or after the insert position shift up by one.
A removal of the head and an insert can happen in the same cycle. Equal keys
leave in the order they were inserted.

The key is the low ``log2(NumSlots) + 11`` bits of S in nanoseconds, 22 bits
in the block, and two keys compare by the sign of their difference. This is
exact while all live keys lie within 2^21 ns (four turns). Live keys run from
the oldest frame not yet handed to egate, at most ``late_tolerance`` plus a
few cycles behind schedule time, to the slot after the current one, or after
a walk to at most a turn ahead of the oldest. That is under two turns, given
``max_hold + late_tolerance`` within the horizon less two slots and an egate
that never holds the head for as long as a turn (524 µs). A step of under
two turns leaves the oldest key less than three turns behind. After a giant
step the sweep and the drain release without the due test, as described
above. The key drops the
16 fraction bits of S, so frames within the same nanosecond leave in the
order they were inserted.

The loader and the direct inserts wait while the sorter is full. Because a
slot holds at most ``slot_limit`` frames, at most half the sorter, and only
the current and the next slot can hold frames that are not due, a walk that
finds the sorter full always finds a due head, and the wait ends as soon as
egate takes a frame. The bound checker asserts this.

Release
^^^^^^^

The sorter head leaves when its key is below schedule time plus the egress
lead time, 128 ns (half a slot), compared in whole nanoseconds, so a frame
never reaches egate before S less the lead time. Its fields are read from
the info RAM and the descriptor enters a four-entry FIFO toward egate, so
egate can stall hold at any time. While a slot list is being walked, only frames of
earlier slots may leave, because a later frame of that list can still have a
smaller S than the head. The info RAM has one port. A read for the free
request of a queued frame goes first, then the admission write, and the head
waits one cycle, which keeps the due test out of the admission pipeline's
stall path.

Latency
^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - ``seq_hold`` handshake to the frame in a slot list or the sorter,
       uncontended
     - 11
   * - Admission rate
     - one frame every 2 cycles, a 2-frame input FIFO
   * - Due (S - 128 ns) to ``hold_egate_valid``, head of the sorter
     - 3 (the time sample and the due test are registered)
   * - Load of a slot of n frames
     - 3 + n
   * - Walk after a forward step
     - 3 cycles a slot + 1 a frame, alternating with admissions (2 cycles each)
   * - Sweep of the wheel
     - 3 cycles a slot + 1 a frame, ``NumSlots`` slots, alternating with
       queue appends (1 cycle each)
   * - Queue after a sweep
     - 2 cycles a frame (3 more for an overflow drop), alternating with new
       frames, then the walk from the restart slot
   * - Step event to ``hold_tbase_ready``
     - at least 3. After a giant step at most 12,000 (see steps)
   * - Init after reset
     - ``NumSlots``

Egate therefore receives a frame about 120 ns before S when the frame was
in the wheel before its slot was loaded. A frame admitted late (S past)
reaches egate 12 to 28 cycles after its handshake with seq, depending on the
list operations ahead of it.

Meeting points
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Insert into the slot being loaded
     - The arbiter orders them. An insert granted first is in the list the
       load walks. An insert granted after the load finds the entry loaded
       and goes straight into the sorter.
   * - Insert and load requested in the same cycle
     - The one that did not go last goes first.
   * - Release and walk in the same cycle
     - The head leaves only if its slot is before the slot being walked.
   * - Release and insert in the sorter in the same cycle
     - Both happen. The head removed is the one before the insert, even if
       the new key is smaller.
   * - Release read and admission write of the info RAM
     - The write goes first and the release waits one cycle.
   * - Overflow drop and admission drop into the free FIFO
     - The overflow drop goes first.
   * - Step written while hold handles the one before
     - It waits in tbase until ``hold_tbase_ready`` is high.
   * - Frame in stage H or the pend register when a step is committed
     - It goes on as a frame judged before the step. Frames before stage H
       wait until the step is taken up.
   * - Forward step of two turns or more
     - Sweep and drain. A frame judged before the step goes ahead of the
       sweep if its slot is in range, and otherwise through the queue into
       the sorter. Frames judged after the step join the queue.
   * - Sweep, of any kind, with frames in admission
     - The frames are marked stale and go ahead of the sweep or join its
       queue before it starts.
   * - Backward step with frames in admission
     - Applied when the offset stage is empty. Frames behind it see the new
       record, and frames ahead of it count in its boundary.
   * - Third backward step with two records live
     - The oldest record becomes the floor.

Protocol model
^^^^^^^^^^^^^^

``dv/model/hold_pipeline.m`` models the pipeline cycle by cycle with its
tables. A frame is judged (offset records, too-early and late tests) as it
enters stage H and moves on to the pend register, which it holds until its
list operation ends. The arbiter alternates between the loader and
admissions or queue replays. An admission reads the slot entry and in the
next cycle appends, inserts straight into the sorter or drops on overflow.
A load marks the entry loaded (or invalid in a sweep) and the walk inserts
one frame a cycle. The model has the sweep with its one-cycle queue
appends, the restart slot, the replay of the queue with the three-cycle
info RAM read for an overflow drop, the stale mark, the stale frames that
go ahead of the sweep or make it wait, the drain, the offset records and
the floor, and a sorter that accepts a removal and an insert in one cycle.
The release takes the head when it is due (or without the test in the
sweep and drain of a giant step), never while an earlier slot is walked,
never while stale frames of the queue go into the sorter, and never in a
cycle in which the info RAM is written or read for a free request.

Steps come the way tbase applies them. The model computes
``hold_tbase_ready`` from its state (no sweep, queue, drain, stale frame in
admission or step event, and the loader caught up), and tbase may commit a
step only in a cycle in which it is high and no other step is committed.
The step event, with the new schedule time, reaches the list engine 9
cycles later. That is the registered ready, tbase's 7 cycles from commit to
event and the unit's own time sample. Busy holds the loader and stage H
from the third cycle after the commit up to and including the cycle of the
event, in which only the event itself may start a sweep. Steps are a walk
step of 1.5 slots, a step of 0.875 turns, a turn step (1.5 turns, a lag
sweep, unless set otherwise), a giant step of two turns and a backward step
of half a slot.

The model keeps the unit's number widths, scaled to its 4 slots. Slot
numbers, the loader, the restart slot and the walk slot run modulo eight
turns (32 slots), a slot entry keeps the turn in 3 bits, and the sorter
keys run modulo 64 half slots, so they compare exactly over four turns as
the 22-bit keys of the block do. Every distance and compare in the list
engine and the release is taken the unit's way, by the sign bit of a
difference. Only the admission policies use whole time, as the unit's
80-bit compare does. A frame keeps its whole S beside its key, and the
checks use it.

Time runs in half slots and stands or advances half a slot in a cycle.
Before the first forward step it advances freely within the first 3 slots.
After it, time advances only while the loader has loaded the slot that time
moves into, as the unit sees it, with no sweep, queue or drain, and only
while the sorter head is at most ``late_tolerance`` and half a slot behind.
Steps wait for the same head. In the chip a slot lasts 92 cycles, a load
takes 3 + n and egate takes a due frame within a few cycles, so only steps
make the loader lag. Egate is ready or not in every cycle, but outside a
giant step's sweep and drain it takes a head that is more than
``late_tolerance`` and half a slot past its S. A frame arrives with its
release time from half a slot before local time to ``max_hold`` after it.

The model checks that every frame is in exactly one place (stage H, the
pend register, the queue, a replay, a slot list, a walk or the sorter),
following the next RAM for lists and the queue and comparing their counts.
It checks that a released frame has no smaller S in a list, the queue or
the sorter and that its S has come, which holds in the drain too, and that
every sorter entry is due while the due test is off. It checks that S is
monotonic in R over all admitted frames, that the sorter stays ordered and
never overflows, that no slot is loaded twice, that no frame is appended to
a loaded slot, that no list of another turn is left behind, that a queued
frame never finds its slot already passed, and that a step event never
finds a sweep, queue, drain, stale frame or earlier event still under way.
A unit with nothing to do (no operation, no frame in admission, no sweep,
queue, drain or busy, the loader ahead of time and the sorter head not
due, all as the unit sees them) must hold no frame whose S has come. This
is how aliasing shows, because a frame left behind by four turns looks a
turn ahead to the unit and would leave about a millisecond late in the
block. Deadlock (a state whose every successor is itself) is checked too. A
finished run restarts, so that only a stuck state stutters. With ``LIVE``
1, rumur also checks that from every state hold can become ready again.
Cover statements count the states of interest, and a cover that is never
reached fails the run.

``dv/model/models.list`` names the configurations and sets the model's
constants for each. ``dv/model/run.sh`` with no argument checks those of
status ``run`` and ``known``, as ``make model`` does, and with names it
checks those configurations. ``MODEL_THREADS`` sets rumur's thread count
(all hardware threads by default) and ``MODEL_TIMEOUT`` the time limit, 300 s
by default. A ``known`` configuration that ends in an error is reported
with the error and does not fail the run. Every configuration has two
frames at once and a sorter of two entries.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Configuration
     - Status
     - Scope
   * - ``hold_pipeline``
     - run
     - One forward step, either a walk step of 1.5 slots or a step of 0.875
       turns, and one backward step
   * - ``hold_pipeline_sweeps``
     - run
     - A turn step of 1.5 turns (a lag sweep) and a giant step, in either
       order
   * - ``hold_pipeline_turn_walk``
     - run
     - A step of 0.875 turns and a turn step of 1.25 turns, in either
       order. The turn step leaves the loader exactly a turn behind, so it
       walks the skipped slots with stale marks instead of sweeping
   * - ``hold_pipeline_ahead``
     - long
     - Up to two steps of 0.875 turns and one of 1.875 turns, in any order,
       the first three steps of ``hold_ahead_steps``. With four steps, as
       in the test, the model passed 2,470,000 states in 535 s
   * - ``hold_pipeline_records``
     - long
     - No forward step, three backward steps and four frames in a run (a
       frame that has left may come again), ``late_tolerance`` 1.5 slots
       and ``max_hold`` half a slot, so that two records and the floor are
       live. The step event reaches the list engine 2 cycles after the
       commit, because with 9 cycles the model passed 2,440,000 states in
       339 s
   * - ``hold_pipeline_live``
     - long
     - ``hold_pipeline_sweeps`` with ``LIVE`` 1

The unit's latency from commit to event is fixed, so the configurations
raise the event at exactly that latency (``EARLY`` 0). The ``run``
configurations end without an error and reach every cover point that
applies to them. The two ``long`` ones were still running at five minutes,
even cut down as above, so ``make model`` leaves them out. States and times
are listed in the Top-level verification document, section Protocol models.

What the model leaves out:

* More than two frames at once, so a full sorter holds two frames and a
  slot holds one. A frame can still be in admission when a step event
  comes, if it was judged just before busy rose, but its slot then lies
  behind the loader. No configuration therefore has a stale frame that
  goes ahead of a sweep into a slot list (cover
  ``stale frame ahead of the sweep``, which counts only with three frames).
  ``hold_stale_step`` and ``hold_stale_lag`` reach it in the unit, with a
  full sorter and egate stalled.
* A step of more than two turns, so sorter keys never alias in the model.
* More than one step of each size in a run, except in
  ``hold_pipeline_ahead``, more than three forward steps, a backward step
  in a run with a turn or giant step, and steps after the first 3 slots of
  local time.
* The admission stages before the late test. A frame dropped by a policy
  leaves at once instead of passing the pend register.
* The read enables of the slot table. Every admission in the model acts on
  the entry as it is, so the model cannot find a fault like the lost frame
  of ``steps_deep`` below, where a stale frame was admitted against an
  entry read for an earlier operation.
* The cycles in which a backward step is applied and its retire time is
  computed. A backward step changes the records at once.
* Waits long enough for a frame to fall behind ``late_tolerance``, because
  time stands still while the loader lags.
* The fraction bits, the lead time (zero in the model), the output FIFO and
  backpressure on the free port.

To see that the checks can fail, earlier forms of the model were run with
one fault each, and each fault was found: the loader not waiting for the
queue, the loader restarting at the current slot instead of the restart
slot, stale frames never going ahead of the sweep, the due test half a slot
late or early, and keys exact over two turns only. On this form we ran two
more faults in ``hold_pipeline_sweeps``, the lag sweep releasing without the
due test and the drain ending before the queue is empty, and neither was
found within 240 s. After a turn step every frame held before it is due,
and with two frames the queue never holds a stale frame in the drain, so
these two rules rest on the unit tests.

An earlier model without the sweep queue found the following, each covered
by the ``hold_counterexamples`` test:

* A slot list is in arrival order, not S order. When a slot is walked after
  it is already due, the first frame walked could leave before a later frame
  of the same list with a smaller S. While a list is walked, only frames of
  earlier slots leave.
* A frame that passed the policies just before a large forward step found,
  after the sweep, that its slot entry had been invalidated. It goes ahead
  of the sweep when its slot is in range, and otherwise into the sorter in
  the drain. A slot entry that is not live counts from zero.
* Making that frame wait for the sweep while the sweep waited for the frame
  deadlocked. The frame waits only if it can go ahead; otherwise the sweep
  goes first.
* A sweep started because the loader lagged by more than a turn also swept
  frames that were not yet due. Only a step of two turns or more drains the
  sorter as all due, and a lag sweep keeps the normal due test.
* An operation granted in the cycle a sweep starts finishes as a normal
  operation, and only sweep loads count toward the turn.

Proofs
^^^^^^

``dv/formal/hold/abt_hold.sby`` runs SymbiYosys on the harness
``abt_hold_formal`` at 8 slots, a 4-entry sorter and 16 cells. The slot
width is the parameter ``SlotWidthNs`` of ``abt_hold`` (256 ns in the
block). The proof sets it to 8 ns, so a turn is 64 ns and the egress lead
time, half a slot, is 4 ns. The harness sets ``slot_limit`` 2, ``max_hold``
32 ns and ``late_tolerance`` 16 ns (48 ns, the horizon less two slots).

The harness plays tbase and seq. Schedule time starts 22 ns before the
nanosecond field wraps, with an offset of 1,000 ns, and runs at 1 ns a
cycle, so a slot lasts 8 cycles and the field wraps at cycle 23 of every
run. tbase is modelled by its handshake. A step of 1 to 511 ns (up to eight
turns) is committed only in a cycle in which ``hold_tbase_ready`` is high
and ``tbase_step_busy`` is low. Busy is then high from the next cycle up to
and including the step event, which comes 1 to 8 cycles after the commit
(tbase uses 7). Schedule time and offset change in any cycle of busy up to
and including the event, because hold must not rely on when the change
shows. Tasks ``order`` and ``order_deep`` have forward steps only, and the
other tasks have steps in both directions. Frames arrive in any cycle, with
a release time within 64 ns of schedule time (4 fraction bits) and head
cells 0, 1, 2 and 3 in order of arrival. Egate's ready and the free port's ready are free in
every cycle, with no fairness bound, because no property needs progress
while egate stalls.

The proof is cut down in four ways to reach releases within its depth:

* Start time, offset and rate are fixed. With a free start time and 0 to 3
  ns a cycle, as in the earlier form of this proof, abc bmc3 took minutes a
  step from step 28. Time that stands still, and time that runs ahead of
  the loader, are not covered. In the block a slot lasts 92 cycles, so the
  loader only lags after a step.
* At most four frames and two steps per run.
* Head cells are not reused within a run.
* The start time is placed so that a slot begins as the slot table is
  cleared. The loader then catches up within 7 cycles and ready first
  rises at cycle 16.

Even so, frames need most of the depth to get through. The slot table is
cleared in cycles 1 to 8, and admission waits a further 8 cycles for its
early threshold, so no frame is judged before cycle 17. A frame is
released about 10 cycles after it is judged, at the earliest at cycle 27.

.. list-table::
   :header-rows: 1
   :widths: 46 24 30

   * - Property
     - Checked in
     - Assertion in ``abt_hold_checker``
   * - Every accepted frame leaves exactly once, to egate or to the free port
     - harness
     - ``a_accept_new_head``, ``a_release_once``, ``a_free_once``
   * - No frame reaches egate before S less the lead time
     - harness
     - ``a_not_early``
   * - The head that leaves the sorter has no larger key than any frame still
       in a slot list
     - ``abt_hold_formal_checker``
     - ``a_release_order``
   * - The sorter is in key order and takes no insert when full
     - ``abt_hold_formal_checker``
     - ``a_sorter_order``, ``a_sorter_room``
   * - No head leaves the sorter before it is due, except in the sweep and
       drain after a step of two turns or more
     - ``abt_hold_formal_checker``
     - ``a_pop_due``
   * - A due head leaves the sorter within 12 cycles, not counting cycles
       in which egate holds a frame back
     - ``abt_hold_formal_checker``
     - ``a_departure``

``abt_hold_formal_checker`` is bound into the unit by the proof only. Its
properties are immediate assertions over auxiliary state, because the Yosys
front end takes no implication, and ``abt_hold_checker`` states each of
them again as concurrent SVA, which every unit and top-level test runs.

A witness task asserts that an event never happens and expects the
assertion to fail. It runs abc bmc3 without the proof properties, because
smtbmc cover mode spends too long proving an event unreachable at the
steps before it. Every abc task maps the unit's memories to flops before
SymbiYosys writes the AIGER model, because the AIGER witness of an unmapped
memory cannot be read back. The steps in the table are those SymbiYosys
reports, one or two cycles after the event, because the witness flags are
registered and a clocked assertion is reported a step late.

.. list-table::
   :header-rows: 1
   :widths: 14 14 26 46

   * - Task
     - Target
     - Check
     - Result
   * - ``order``
     - ``make formal``
     - BMC, forward steps, depth 33
     - Pass. 119 s of CPU time, 165 s wall
   * - ``steps``
     - ``make formal``
     - BMC, steps both ways, depth 33
     - Pass. 176 s, 268 s wall
   * - ``cover``
     - ``make formal``
     - Cover, depth 33
     - All five cover points reached: a backward step event at step 17, a
       sweep after a step of two turns and one after a lag of a turn at
       step 19, a release at step 27 and a frame appended to the sweep
       queue at step 28. 30 s
   * - ``first``, ``second``
     - ``make formal``
     - Witnesses, depth 33
     - The first release after a forward step is at step 29, and two such
       releases at step 32. 31 s each
   * - ``release``
     - ``make formal``
     - Witness, depth 37
     - Three releases, one after a forward step and one after a backward
       step that came after it, at step 36. 33 s
   * - ``order_deep``, ``steps_deep``
     - ``make formal-long``
     - BMC as ``order`` and ``steps``, depth 37
     - ``steps_deep`` has no counterexample up to step 35 (3,025 s of CPU
       time) and then ends in the one-hour time-out, which is a failure.
       Before the fix below it failed at step 34. ``order_deep`` was not run
       to its end
   * - ``turn``, ``sweep``, ``replay``
     - ``make formal-long``
     - Witnesses, depth 48 to 52
     - A full turn of the loader completes at step 38, a sweep ends at step
       47 and the first queued frame is admitted at step 48. 23 s, 27 s and
       32 s

Times were measured on a machine shared with other jobs.

The ``release`` witness runs as follows. A step of +4 ns is committed at
cycle 16 and its event comes at cycle 17. The first frame is released at
cycle 30. A step of -8 ns is committed at cycle 27 with its event at cycle
33, and the second and third frames are released at cycles 33 and 34.

The bounded proofs in ``make formal`` stop at depth 33, which covers the
first two releases after a forward step but not the third release. From
step 31 on, each step about doubles the time of the proof. ``steps_deep``
took 437 s of CPU time for the steps up to 33, so at that rate depth 37
takes about an hour and a half, more than the hour that ``make
formal-long`` allows. The deep tasks may therefore end in a time-out,
which counts as a failure. What lies past depth 33 (the third release, a
full turn, the end of a sweep, the queue's admission and the offset
records' values) rests on the witnesses and on the unit tests, which check
every S against the reference model.

The deep tasks found a frame that was never released. In ``steps_deep``
frames 0 and 1 arrive in cycles 12 and 15 with S in slot 2, a slot or two
ahead of schedule time. A step of +65 ns, just over a turn, is committed in
cycle 24 and shows in cycle 26. It leaves the loader 8 slots behind, which
is not more than a turn, so no sweep starts, but frame 1, still in
admission, is marked stale. Frame 0 is appended to slot 2 in cycle 25. The
list engine then read the slot entry only for a frame that was not stale,
so frame 1 was admitted against the entry read for an earlier operation,
and in cycle 30 it started a new list in slot 2 that left frame 0 out. The
walk of slot 2 found only frame 1, which left in cycle 33 ahead of frame 0
(``a_release_order`` at step 34), and frame 0 stayed in the unit. Every
admission other than a queue append now reads its slot entry, and
``hold_stale_pair`` builds the same case at 2,048 slots.

The proof found one other fault, since fixed. The due test once compared
whole nanoseconds with "at or below", so with schedule time standing still
a frame could reach egate up to 1 ns before S less the lead time. The test
is now "below".

Verification results
^^^^^^^^^^^^^^^^^^^^

The unit testbench ``dv/unit/hold/tb_hold.sv`` has its own model of the
policies, the offset records and the slot counts, written from this
section. It checks every frame's fate, drop reason, free request and S,
checks that no frame reaches egate before S less the lead time or after a
frame held earlier with a smaller S, that no frame is held longer than
``max_hold`` plus one slot, and measures the wait from due (or from
admission, for a late frame) to egate. In ``hold_backward_step``,
``hold_record_case``, ``hold_floor_record`` and ``hold_sub_mixed`` it also
compares the unit's floor and records (boundary, offset and retire time)
with its model once 16 cycles have passed since the model last changed
them.

The testbench applies steps as tbase does. A written step waits until
``hold_tbase_ready`` is high, is committed with schedule time (or the
offset) changed from the next cycle on, and its step event follows
``StepLatency`` cycles after the commit (a testbench parameter, 4 by
default), with ``tbase_step_busy`` high until then. The testbench checks that
ready returns within 12,000 cycles of every step event.

``abt_hold_checker`` asserts the handshake: a step event only after a
commit (busy rising after a cycle with ready high), ready low from a step
event until the unit has taken it up (no sweep, queue, drain or stale
frame, the loader caught up and the records settled), and no frame judged
while busy is high. It also asserts that no frame leaves the sorter before
it is due except in the sweep and drain after a giant step, and that
outside a sweep the loader is at most a slot ahead of schedule time and
less than four turns behind it.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Content
   * - ``hold_random``
     - 3,000 frames, all policies, ``slot_limit`` 4
   * - ``hold_backpressure``
     - egate ready 15% of cycles
   * - ``hold_sorter_full``
     - eight frames in each of two neighbouring slots, ``slot_limit`` 8
   * - ``hold_forward_step``
     - steps of 100 µs and 300 µs with frames held and arriving
   * - ``hold_backward_step``
     - three steps of -100 µs with frames on both sides of the boundary
   * - ``hold_record_case``
     - the example above, then three backward steps with two records live
   * - ``hold_floor_record``
     - three steps of -20 µs, each after a new largest R, so the third makes
       the floor. After every step a frame under each boundary must get that
       record's offset (the floor's frame is dropped as late) and a frame
       above them the new offset. The floor must retire 30 µs before the
       record above it, at its boundary plus 20 µs plus ``late_tolerance``
   * - ``hold_wrap``
     - schedule time 400 µs before the wrap of the nanosecond field
   * - ``hold_counterexamples``
     - the model's counterexamples
   * - ``hold_reset``
     - reset in mid-traffic, a frame offered in the first cycle of
       ``init_done``
   * - ``hold_giant_step``
     - 31 frames held up to 100 µs ahead, then a forward step of five turns.
       Every held frame must leave in S order within 2,000 cycles.
   * - ``hold_giant_traffic``
     - frames held up to 250 µs ahead, a forward step of 2 ms, and a frame
       every 10 cycles from the step event until ready is high again. No
       frame may leave early or behind a frame with a smaller S.
   * - ``hold_sweep_traffic``
     - a frame every 10 cycles, with all policies and ``slot_limit`` 8,
       across forward steps of one and a half and of three turns.
       ``seq_hold_ready`` must never stay low for more than 40 cycles.
   * - ``hold_step_400us``
     - a step of +400 µs, then frames during the walk, most with S more than
       a turn ahead of the loader. Three rounds.
   * - ``hold_stale_step``, ``hold_stale_lag``
     - a step of three turns (a giant step) and of 1.5 turns (a lag sweep)
       that lands while frame A waits in the pend register for room in a
       full sorter, with egate stalled, and frame B waits in stage H. A must
       be marked stale at the step.
   * - ``hold_stale_pair``
     - two frames with S in one slot, the first listed and the second held
       in stage H behind a frame that waits for room in a full sorter. A
       step of a turn plus 1 to 151 ns marks the second stale without a
       sweep. Both must leave once and in S order. Four rounds.
   * - ``hold_ahead_steps``
     - steps of 0.95, 1.95, 0.95 and 0.95 turns written at once and applied
       as soon as ready is high, with frames held. Three rounds.
   * - ``hold_turn_run``
     - ten steps of one to two turns, five written at once and five with
       frames arriving between them
   * - ``hold_turn_steps_order``
     - two steps of 1.5 turns, the second written during the sweep of the
       first, with 200 frames judged between them and two more (X and Y,
       ``max_hold`` 503 µs) whose S lies more than a turn past the restart
       slot. Every frame must leave in S order.
   * - ``hold_small_steps``
     - a step of 1.5 turns, then five steps of 0.9 turns written 100 cycles
       apart during its sweep
   * - ``hold_pending_sweep``, ``_queue``, ``_drain``
     - three steps of 0.33 turns written during the sweep after a step of
       1.5 turns, during its queue, or during the drain after a step of
       three turns with egate stalled. None may be applied before the unit
       is ready.
   * - ``hold_sub_mixed``
     - four rounds of traffic with every policy, each followed by six steps
       written at random gaps, forward steps of 0.05 to 0.5 turns and
       backward steps of 10 to 100 µs, in alternate rounds during the
       sweep after a step of 1.5 turns. The records are compared with the
       model.

Measured with the seeds of ``dv/unit/hold/tests.list``:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Longest wait from due (or from admission, for a late frame) to
       egate, egate always ready
     - 28 cycles (bound checked: 48)
   * - Earliest release
     - never before S less 128 ns (checked on every frame)
   * - Longest hold, ``max_hold`` 260 µs
     - 91,734 cycles (bound checked: 93,684, ``max_hold`` plus one slot)
   * - Step event to ready, giant step of 2 ms with a frame every 10 cycles
       (``hold_giant_traffic``)
     - 11,189 cycles (bound checked: 12,000)
   * - Step event to ready, step of three turns with a frame every 10
       cycles (``hold_sweep_traffic``), and of five turns with no traffic
       (``hold_giant_step``)
     - 10,250 and 6,936 cycles
   * - Last frame held across a forward step of five turns, frames held up
       to 100 µs ahead
     - 1,172 cycles after the step (bound checked: 2,000)
   * - Longest run of ``seq_hold_ready`` low, a frame every 10 cycles across
       sweeps
     - 0 cycles (bound checked: 40)
   * - Longest run of ``seq_hold_ready`` low in a walk, frames more than a
       turn ahead of the loader (``hold_step_400us``, ``hold_ahead_steps``)
     - 1,466 and 1,810 cycles

The model decides a frame's fate at its handshake, and the unit decides it
when the frame enters stage H. That can be a few cycles later, or up to a
walk's admission stall (about 2,000 cycles) later, so the random frames
keep 8 µs from the policy thresholds. The testbench accepts no frame from
40 cycles before a commit until the step event, and frames already in the
unit by then have been judged. ``hold_stale_step`` and ``hold_stale_lag``
time their step so that A and B have been judged before the commit. Frames
admitted within 8,000 cycles of a step are left out of the wait bound. In
``hold_sweep_traffic`` that window is 12,000 cycles, which covers the sweep,
its queue and the walk from the restart slot, in ``hold_step_400us`` and
the stale tests 20,000, in ``hold_turn_steps_order`` 40,000, and in the
other step tests 60,000.
