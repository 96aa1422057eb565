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
   * - ``seq_hold_*``
     - in/out
     - Frames from seq. Ready is low until ``init_done`` and otherwise only
       during the short stalls listed under latency, and during the rare
       sweep cases named under wheel and loader.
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
sweep and its queue, about 9,000 cycles or 25 µs. A frame queued before a
second turn step waits for that step's sweep too, about twice as long.
A frame that waits in admission across a turn step is released as a stale
frame, whatever the number of further steps, so it is released once and
never dropped for the wait.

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

Two refinements keep records from being used up. A backward step that comes
when no frame has raised the largest R since the last step adds no record.
It only moves the newest record's retire time to the new offset. A step
that comes before the previous one has been applied is merged with it. A
step is applied when no frame is in the offset stage, and its retire time is
ready seven cycles later. A step that comes in those seven cycles waits for
them. Frames in later stages already carry their
offset, and the boundary includes them.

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
counts it. A load reads the entry, marks it loaded and then walks the list
into the sorter, one frame a cycle. Because the two never interleave, an
insert and a load of the same slot always see each other's result.

The loader loads slot k while slot k-1 is current, so a slot is in the
sorter at least half a slot before its first frame is due. After a forward
step it walks every skipped slot, one after the other, and frames of a
skipped slot join the sorter in the walk, so that a late frame that arrives
during the walk cannot overtake an earlier frame in a slot not yet walked.
A frame whose slot the loader has not reached goes into the slot's list
even when its S is past. A frame whose slot lies a turn or more ahead of
the loader waits in admission until the walk has moved on.

If the loader is more than a turn behind, or a forward step of two turns or
more arrives, the loader sweeps the whole wheel once, loading every list in
slot order and invalidating every entry. A sweep takes about 3 cycles a
slot, 6,150 cycles in the block, so admission does not stop for it. Frames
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
register are marked stale. The mark is a sticky bit of the frame, so no
number of further steps can clear it. The sweep does not start until the
stale frames have left admission. A stale frame whose slot is in range of
the loader goes ahead of the sweep and is swept with its slot. A stale frame
that is not in range joins the queue. Its slot then lies after every listed
slot. If that slot is before the restart slot, or the sweep follows a step of
two turns or more, the frame later goes straight into the sorter, and
otherwise it is admitted into its slot like any other queued frame. While
stale frames of the queue go into the sorter, the sorter head waits, so that
they leave in S order among themselves. Outside a sweep a stale frame in
range of the loader is admitted like any other frame, so the walk puts it in
order, and one out of range goes straight into the sorter.

The list engine takes forward steps up one at a time. A step is taken up in
the cycle it arrives unless an earlier one is still being handled, that is
while a sweep, its queue or a drain is under way or a stale frame is still
in admission. A step of less than a turn that is taken up at once only
makes the loader lag, and the loader walks the skipped slots or sweeps. A
step of any size that comes while an earlier one is handled waits, and any
further steps merge into it. The unit keeps two sums of the waiting steps
in nanoseconds, each saturating at a turn. The first counts every waiting
step. The second starts with the step that brings the first to a turn and
counts the steps after it. Frames go on being judged, and the loader goes on
as before, while the first sum is under a turn. Once it reaches a turn:

* No frame enters stage H, so none is judged against time after steps that
  the list engine has not taken up. Frames already in stage H and in the
  pend register go on as frames of the earlier step.
* The loader stays where it is.
* Once the second sum also reaches a turn, every frame in the unit was
  judged at least a turn of schedule time ago and is due, so the release
  skips the due test.

Waiting steps whose second sum reaches a turn are taken up once the sweep,
its queue and the drain are done, no stale frame is left in admission and
the sorter is empty. They are always taken up as a step of two turns, with a
sweep and a drain, because they can add up to any number of turns and the
loader's position means nothing after that. Stage H stays closed for two
more cycles, so that every frame judged against time before the step is
marked stale. Any other waiting steps add up to less than two turns, and
they are taken up as soon as the earlier step is handled, as lag of the
loader. The loader is then less than four turns behind schedule time, the
range over which slot numbers compare, and it walks the skipped slots or
starts a lag sweep. A single step of a turn or more that comes while an
earlier one is handled fills both sums at once, as does any step that
waits after it.

Without the sums, several steps of less than a turn during one sweep could
carry schedule time four turns past the loader and the sorter keys, which
then alias, and the frames held before the steps would leave about a
millisecond late. ``hold_small_steps`` sends a step of 1.5 turns and five
steps of 0.9 turns during its sweep. The second of them brings the first sum
to a turn and the third brings the second sum to a turn, so they are taken
up as a giant step. The last frame held before the steps leaves 483 cycles
after the last step. A single step of 50 µs during a sweep, as in the
top-level test ``steps_mixed``, only waits, and admission goes on.

The sums count only steps that wait, so the unit also counts every forward
step since the loader last caught up with schedule time, saturating at two
turns. The loader has caught up when it is not behind schedule time and no
sweep, queue, drain, waiting step or stale frame is left. A turn step that
is taken up at once when this count, with the step itself, reaches two turns
is taken up as a step of two turns, with a sweep and a drain. Every frame
judged before a turn step is due after it, so the drain releases nothing
early. Without the count, a frame judged before a step under a turn and a
turn step taken up at once could still be in the unit when two more steps
wait in the lag sweep, the first bringing the first sum to a turn and the
second sum staying under a turn. The waiting steps would then be taken up as
lag, with schedule time about four turns past the frame's key, which would
read as in the future and leave the frame about 2 ms late.
``hold_ahead_steps`` sends a step of 0.95 turns, one of 1.95 turns 3 cycles
later and two of 0.95 turns 3 to 5 cycles apart after it. The first step
comes as the last frame judged before it enters stage H. Every frame held
before the steps must leave within 30,000 cycles. On the unit without the
count they stay in the sorter and the loader falls out of range.

The count only changes how a turn step taken up at once is handled.
Waiting steps are still taken up as lag when their second sum is under a
turn, because a frame judged just before the last of them need not be due,
so the drain of a giant step could release it early. Steps that are each
under a turn can therefore still carry schedule time close to four turns
past a frame's key: two that start a lag sweep and two that wait in it.
The key aliases only if the four steps, plus the time by which the frame's
S was already past when it was judged (at most ``late_tolerance``), reach
four turns. This is a limit of the unit, and no test reaches it.

After a step of two turns or more, sorter keys of the frames held before it
may alias into the future, so the sweep and the following drain release
every sorter entry without the due test. The loader waits for the drain,
which ends once the sorter, the queue and admission hold no frame from
before the step. Frames admitted after the step are then in slot lists, and
the due test applies again. A sweep after a step of one to two turns that
was taken up at once keeps the due test, because the held frames' keys are
less than three turns behind, well inside the four turns over which keys
compare exactly.

For example, take two steps of 1.5 turns about 3,100 cycles apart, as in
``hold_turn_steps_order``. The first is taken up at once and starts a
sweep. Frames judged after it join the queue. The second arrives during the sweep and waits, so from then on the
sorter releases without the due test and admission holds new frames before
stage H. A frame that was judged before the second step joins the queue as
usual, as a frame of the first step. Once the sweep and its queue are done
and the sorter is empty, the second step is taken up and a second sweep
walks the queued frames in slot order, while the frames held back meanwhile
join its queue. Every frame judged between the two steps therefore leaves in
S order. This matters because those frames can belong to one stream, whose
order the block keeps across time changes. ``seq_hold`` is stalled from the second step until the first
queue is admitted and the sorter is empty, 3,694 cycles in that test.
While it is stalled, frames back up through seq into bufm, whose commit
FIFO holds only a few, so frames from the radio are then dropped as no
buffer although cells are free. The same holds for the other stalls of
``seq_hold``, such as the walk after a step of about a turn, and the
steps of less than a turn that wait during a sweep and add up to a turn or
more. Steps under a turn in all stall admission only for a frame whose S
lies more than a turn past the restart slot, which waits until the loader
has caught up (5,826 cycles in ``hold_sub_sweep_under``). Steps of a
turn or more in quick succession can therefore cost scheduled frames.

Finally, a queued frame must lie within a turn of the restart slot. That
holds when ``max_hold + late_tolerance`` leaves room below the horizon for
the sweep and its queue (about 100 slots, 26 µs). A frame beyond it waits in
admission until the loader has caught up.

A sweep can also start because the loader falls a turn behind through
several forward steps of less than a turn each, for example two steps of
0.6 turns while a walk waits for room in the sorter. A frame judged before
the second step may then wait in admission with an S below the restart
slot, while frames with a larger S wait in slot lists. The sweep marks it
stale, so it goes ahead of the sweep into its slot and leaves before them
(``hold_sub_lag_order``).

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
that never holds the head for as long as a turn (524 µs). After steps of two
turns or more the sweep and the drain release without the due test, as
described above. The key drops the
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
   * - Forward step that arrives while an earlier one is handled
     - waits for the rest of that sweep, its queue and drain. Waiting steps
       that reach a turn and then a further turn also wait for an empty
       sorter, then sweep like a step of two turns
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
   * - Forward step during a walk
     - The walk continues to the new current slot. If it then lags by more
       than a turn, it becomes a sweep.
   * - Forward step of two turns or more
     - Sweep and drain. A frame judged before the step goes ahead of the
       sweep if its slot is in range, and otherwise through the queue into
       the sorter. Frames judged after the step join the queue.
   * - Forward step of any size during a sweep, its queue or a drain, or
       while a stale frame is in admission
     - The step waits until they are done. Once the waiting steps add up to
       a turn, stage H is closed, and once a further turn has come, the due
       test is off and the steps also wait for an empty sorter and are taken
       up as a step of two turns. Otherwise they are taken up as lag of the
       loader.
   * - Sweep, of any kind, with frames in admission
     - The frames are marked stale and go ahead of the sweep or join its
       queue before it starts.
   * - Further forward steps while one waits
     - Merged into the waiting step.
   * - Forward step of a turn or more while frames judged before an earlier
       one are still in admission
     - The step waits until those frames have left admission. Their stale
       mark stays set.
   * - Backward step with frames in admission
     - Applied when the offset stage is empty. Frames behind it see the new
       record, and frames ahead of it count in its boundary.
   * - Backward step during another one
     - Merged, the record keeps the first old offset.
   * - Third backward step with two records live
     - The oldest record becomes the floor.

Protocol model
^^^^^^^^^^^^^^

``dv/model/hold_pipeline.m`` models the pipeline cycle by cycle with its
tables. A frame is judged (offset records, too-early and late tests) as it
enters stage H and moves on to the pend register, which it holds until its
list operation ends. Stage H is closed while a turn step waits. The arbiter
alternates between the loader and admissions or queue replays. An admission
reads the slot entry and in the next cycle appends, inserts straight into the
sorter or drops on overflow. A load marks the entry loaded (or invalid in a
sweep) and the walk inserts one frame a cycle. The model has the sweep with
its one-cycle queue appends, the restart slot, the replay of the queue with
the three-cycle info RAM read for an overflow drop, turn steps taken up one
at a time with the stale mark, the stale frames that go ahead of the sweep
or make it wait, the drain, and a sorter that accepts a removal and an
insert in one cycle. The release takes the head when it is due (or without
the test in a sweep after a giant step, in the drain and while a turn step
waits), never while an earlier slot is walked, never while stale frames of
the queue go into the sorter, and never in a cycle in which the info RAM is
written or read for a free request. Step
events reach the loader one cycle after the time, as in the unit.

The model keeps the unit's number widths, scaled to its 4 slots. Slot
numbers, the loader, the restart slot and the walk slot run modulo eight
turns (32 slots), a slot entry keeps the turn in 3 bits, and the sorter
keys run modulo 64 half slots, so they compare exactly over four turns as
the 22-bit keys of the block do. Every distance and compare in the list
engine and the release is taken the unit's way, by the sign bit of a
difference. Only the admission policies use whole time, as the unit's
80-bit compare does. A frame keeps its whole S beside its key, and the
checks use it.

Time runs in half slots. In one cycle time may stand, advance half a slot,
take a forward step of 1.5 slots (a walk), of 0.875 turns, of 1.25 turns (a
lag sweep) or of two turns (a sweep and drain), or a backward step of half a
slot. Before the first forward step time advances within the first 3 slots.
After it, time advances only while the loader has loaded the slot that time
moves into, as the unit sees it, with no sweep, queue, drain or waiting
step, and only while the sorter head is at most ``late_tolerance`` and half
a slot behind. Forward steps wait for the same head. In the chip a slot
lasts 92 cycles, a load takes 3 + n and egate takes a due frame within a
few cycles, so only steps make the loader lag. Time that raced ahead of the
loader would start lag sweeps with no step, which the chip cannot do. Egate
is ready or not in every cycle, but takes a head that is more than
``late_tolerance`` and half a slot past its S.

The model checks that every frame is in exactly one place (stage H, the
pend register, the queue, a replay, a slot list, a walk or the sorter),
following the next RAM for lists and the queue and comparing their counts.
It checks that a released frame has no smaller S in a list, the queue or
the sorter and that its S has come, that every sorter entry is due while
the due test is off, that S is monotonic in R over all admitted frames,
that the sorter stays ordered and never overflows, that no slot is loaded
twice, that no frame is appended to a loaded slot, that no list of another
turn is left behind, and that a queued frame never finds its slot already
passed. A unit with nothing to do (no operation, no frame in admission, no
sweep, queue, drain or waiting step, the loader ahead of time and the
sorter head not due, all as the unit sees them) must hold no frame whose S
has come. This is how aliasing shows, because a frame left behind by four
turns looks a turn ahead to the unit and would leave about a millisecond
late in the block. Deadlock (a state whose every successor is itself) is
checked too. A finished run restarts, so that only a stuck state stutters.
Cover statements count the states of interest, and a cover that is never
reached fails the run.

The constants at the top of the model select what a run covers and which
unit it models. ``DESIGN`` 1, the default, is the unit as it is, in which
every forward step that comes while an earlier one is handled waits, as
described below, except for the count of steps since the loader caught
up. ``DESIGN`` 0 is the earlier unit, which took up only steps of a turn
or more. The file
``dv/model/models.list`` names the configurations. ``dv/model/run.sh``
with no argument checks those of status ``run`` and ``known``, as ``make
model`` does, and with names it checks those configurations. A ``known``
configuration that ends in an error is reported with the error and does
not fail the run.

.. list-table::
   :header-rows: 1
   :widths: 22 10 40 28

   * - Configuration
     - Status
     - Scope
     - Result
   * - ``hold_pipeline``
     - run
     - Two frames, one forward step of any kind and, while it is handled,
       one of 1.25 turns, one backward step
     - No error, 1,232,966 states, 68 s (107 s with rumur and the
       compiler). With ``DESIGN`` 0 the same states in 155 s
   * - ``hold_pipeline_substeps``
     - long
     - Up to five forward steps, steps of 0.875 turns at any time,
       including a sweep, its queue, a drain and a waiting turn step
     - Fails: a due frame left while the unit is idle, after 7,051,616
       states (373 s). With ``DESIGN`` 0 the same error after 229,551
       states (20 s)
   * - ``hold_pipeline_records``
     - long
     - ``DESIGN`` 0. No forward step, three backward steps and four frames
       in a run (a frame that has left may come again), ``late_tolerance``
       1.5 slots and ``max_hold`` half a slot, so that the oldest record is
       still live at the third step and two records and the floor are live.
       ``DESIGN`` 1 changes only how forward steps wait, and its covers of
       waiting steps cannot be reached without one, so this configuration
       keeps ``DESIGN`` 0
     - No error, 1,670,344 states, 61 s (71 s with rumur and the compiler)
   * - ``hold_pipeline_wait``
     - long
     - Up to four forward steps, one of them a turn or more, steps of 0.875 turns at
       any time, no backward step, arrivals and steps in the first 1.5
       slots
     - Fails: a due frame left while the unit is idle, after 2,876,628
       states (206 s), described below

The times were measured on a machine shared with two layout runs and
several simulations. With ``DESIGN`` 1 a forward step of any size waits
while an earlier one is handled, and the model keeps two sums of the
waiting steps modulo a turn, each with a turn bit. Stage H is closed and
the loader frozen once the first sum reaches a turn, and once the second,
which starts with the step that brought the first to a turn, does too, the
release skips the due test and the steps are taken up as a giant step.
Otherwise they are taken up as lag. Frames in admission are marked stale
when any sweep starts, and a stale queued frame goes straight into the
sorter only when its slot lies before the restart slot or the sweep
followed a giant step. In the scope of ``hold_pipeline`` only a step of
1.25 turns waits, and it fills both sums at once, so both designs give
the same states there. ``hold_pipeline_substeps`` has not been looked at
with ``DESIGN`` 1 beyond its first error, so we do not know whether that
error is one that the count of steps closes or the open case of waiting
steps taken up as lag.

The substeps configuration stops at its first error, which depends on how
the run's threads share the states. In ``make model`` frame F2 (S 11) joins
the queue of a lag sweep after a step of 1.25 turns, and three steps of
0.875 turns and one of 1.25 turns come during the sweep. The loader
restarts four turns behind time, F2 is listed in its slot, and the loader
reads as ahead of time, so the unit idles with F2 due. In another run F1
(S 0) was still in admission while a step of 1.25 turns and four of 0.875
turns came one a cycle, and went into the sorter with a key that read as
in the future. Both are the ``hold_small_steps`` failure. A working form of the model with three
forward steps and steps of 1.5 slots at any time also found a lag sweep
that releases a listed frame before a frame with a smaller S that waits in
admission, which ``hold_small_step_order`` reproduces in the unit. Both are
limits stated under wheel and loader.

``hold_pipeline_wait`` finds the same idle state with ``DESIGN`` 1. F1 (S 0) and F2 (S 2) are judged, then steps of 0.875, 1.25,
0.875 and 0.875 turns come one a cycle. The 1.25-turn step is taken up at
once and starts a lag sweep, the last two wait with their first sum at a
turn and their second under a turn, and F1 and F2 go ahead of the sweep
into the sorter in the cycle of the last step, four turns after F1's S.
Their keys read as in the future, the waiting steps are taken up as lag,
and the unit idles with both due. It needs a frame to stay in admission
across four steps, so the steps come within a few cycles, as in the
``hold_turn_train_*`` tests. The unit now takes the 1.25-turn step up as a
giant step, because the steps since the loader caught up reach two turns
with it (see wheel and loader). ``DESIGN`` 1 does not model that count, so
the configuration still reports this state. A copy of the model with the
count added explored 1,260,000 states without an error before it was
stopped, which is short of the 2,876,628 states at which the failure was
found, so the model has not shown the count to close the case.

What the model leaves out:

* More than two frames at once, so a full sorter holds two frames and a
  slot holds one. Only the records configuration lets a frame come again,
  and with ``late_tolerance`` half a slot the oldest record retires before
  a third step can make the floor, so only that configuration reaches it.
* The admission stages before the late test, and with them the three
  cycles that a sweep waits for frames judged before its step. A frame
  dropped by a policy leaves at once instead of passing the pend register.
* In ``hold_pipeline``, steps under a turn after the first step. A stale
  frame always lies within a turn of the loader at these sizes, so the
  queue's path for stale frames (straight into the sorter after the sweep)
  is not reached. ``hold_turn_steps_order`` reaches it in the unit.
* Steps of any size between those listed, and more than five forward steps
  in a run.
* Waits long enough for a frame to fall behind ``late_tolerance``, because
  time stands still while the loader lags.
* The fraction bits, the lead time (zero in the model), the output FIFO and
  backpressure on the free port.

To see that the checks can fail, we ran copies of the model with one fault
each: the loader not waiting for the queue, the loader restarting at the
current slot instead of the restart slot (both found as a queued frame that
finds its slot passed), stale frames never going ahead of the sweep
(found as a release out of S order), and stage H left open while a turn
step waits (found in 6 s as a frame released without the due test before
it was due). For the checks added with the unit's widths we ran three
more, with the constants of ``hold_pipeline``: the due test half a slot
late (found as a due frame left while the unit is idle, 3,057 states), half
a slot early (a frame released before its S, 1,733 states), and keys
modulo 32 half slots, so exact over two turns only (a due frame left while
the unit is idle, 50,718 states). A cover that is never reached fails the
run too, as ``floor live`` did in the records configuration with a late
tolerance of half a slot.

An earlier copy with two forward steps found a deadlock in a unit that
marked stale frames with an epoch bit flipped by every turn step. Frame A
was judged before a step of 1.25 turns and waited in the pend register
while a load was walked, and frame B was judged after it. A second such
step flipped the bit back before the sweep started, so A looked current and
lay outside the queue's range, and B looked marked, so the sweep waited for
B. ``hold_epoch_steps`` reproduces it in the unit. A 3-bit count instead of
the bit only moved the hang to eight steps (``hold_turn_steps_8``), which is
why the unit now takes turn steps up one at a time with a sticky stale
mark.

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
other tasks have steps in both directions. Frames arrive in any cycle, with a release time
within 64 ns of schedule time (4 fraction bits) and head cells 0, 1, 2 and
3 in order of arrival. Egate's ready and the free port's ready are free in
every cycle, with no fairness bound, because no property needs progress
while egate stalls.

The proof is cut down in four ways to reach releases within its depth:

* Start time, offset and rate are fixed. With a free start time and 0 to 3
  ns a cycle, as in the earlier form of this proof, abc bmc3 took minutes a
  step from step 28. Time that
  stands still, and time that runs ahead of the loader, are not covered. In
  the block a slot lasts 92 cycles, so the loader only lags after a step.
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
     - Pass. 159 s, 211 s wall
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
     - ``steps_deep`` fails at step 34 (a frame lost, see below), after
       431 s of CPU time, 479 s wall. ``order_deep`` was not run to its end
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
formal-long`` allows. Once the fault below is fixed, the deep tasks may
therefore end in a time-out, which counts as a failure. What lies past
depth 33 (the third release, a full turn, the end of a sweep, the queue's
admission and the offset records' values) rests on the witnesses and on
the unit tests, which check every S against the reference model.

The deep tasks find a frame that is never released. Frames 0 and 1 arrive
in cycles 13 and 16 with S in slot 2, a slot or two ahead of schedule time.
A step of +64 ns, one turn, is committed in cycle 24 and its event comes in
cycle 25. It leaves the loader 8 slots behind, which is not more than a
turn, so no sweep starts, but frame 1, still in admission, is marked stale.
Frame 0 is appended to slot 2 in cycle 25. Outside a sweep the list engine
reads the slot entry only for a frame that is not stale, so frame 1 is
admitted against the entry read for an earlier operation, and in cycle 30
it starts a new list in slot 2 that leaves frame 0 out. The walk of slot 2
then finds only frame 1, which leaves in cycle 33 ahead of frame 0
(``a_release_order`` at step 34), and frame 0 stays in the unit. A step of
one to two turns that leaves the loader no more than a turn behind, with a
frame in admission, is enough. The deep tasks fail until the unit is
fixed.

The proof found one earlier fault, since fixed. The due test once compared
whole nanoseconds with "at or below", so with schedule time standing still
a frame could reach egate up to 1 ns before S less the lead time. The test
is now "below".

Verification results
^^^^^^^^^^^^^^^^^^^^

The unit testbench ``dv/unit/hold/tb_hold.sv`` has its own model of the
policies, the offset records and the slot counts, written from this
section. It checks every frame's fate, drop reason, free request and S,
checks that no frame reaches egate before S less the lead time or after a
frame held earlier with a smaller S, and measures the wait from due (or from
admission, for a late frame) to egate. In ``hold_backward_step``,
``hold_record_case``, ``hold_floor_record`` and ``hold_sub_mixed`` it also
compares the unit's floor and records (boundary, offset and retire time)
with its model once 16 cycles have passed since the model last changed
them. ``abt_hold_checker`` also asserts that no frame enters stage H while
waiting steps of a turn or more are held, and that outside a sweep and such
a wait the loader is at most a slot ahead of schedule time and less than
four turns behind it.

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
   * - ``hold_sweep_traffic``
     - a frame every 10 cycles, with all policies and ``slot_limit`` 8,
       across forward steps of one and a half and of three turns.
       ``seq_hold_ready`` must never stay low for more than 40 cycles.
   * - ``hold_stale_step``
     - a step of three turns that lands just after a frame's late test, so
       the frame goes ahead of the sweep
   * - ``hold_epoch_steps``
     - the model's deadlock: two steps of 1.5 turns about 20 cycles apart while a
       walk is stalled on a full sorter, with one frame judged before the
       first step and one between them. Every frame must leave within
       60,000 cycles.
   * - ``hold_turn_steps_8``, ``_9``, ``_16``
     - the same with 8, 9 and 16 steps of 1.5 turns, 20 cycles apart. Frame
       A waits in the pend register from before the first step, and frame B
       is judged after the first step. Every frame must leave within 60,000
       cycles and in S order.
   * - ``hold_turn_train_8``, ``_9``, ``_16``
     - the same with the steps after the first back to back, one a cycle
   * - ``hold_turn_burst_8``, ``_16``
     - all steps back to back, with A and B both judged before the first
   * - ``hold_small_steps``
     - a step of 1.5 turns and five steps of 0.9 turns 140 cycles apart
       during its sweep. Every held frame must leave within 60,000 cycles
       of the last step.
   * - ``hold_sub_sweep_under``, ``_over``
     - three steps of 0.33 and of 0.35 turns (0.99 and 1.05 turns in all),
       20 cycles apart, during the sweep after a step of 1.5 turns. Every
       frame held before them must leave within 30,000 cycles, and frames
       sent after them get the usual checks of fate, S and order.
   * - ``hold_sub_queue_under``, ``_over``
     - the same steps, 5 cycles apart, while the queue of that sweep is
       admitted
   * - ``hold_sub_drain_under``, ``_over``
     - the same steps during the drain after a step of three turns, with
       egate stalled from near the end of the sweep so that ten frames are
       still in the sorter
   * - ``hold_sub_lag_order``
     - two steps of 0.6 turns while a walk waits for room in the sorter,
       frame A in the pend register and frame B in stage H, and frames with
       a larger S in slot lists. The lag sweep must release A and B first.
   * - ``hold_sub_mixed``
     - four rounds of traffic with every policy, each followed by six
       forward steps of 0.05 to 0.5 turns and backward steps of 10 to
       100 µs at random, in alternate rounds during the sweep after a step
       of 1.5 turns. The records are compared with the model.
   * - ``hold_turn_steps_order``
     - two steps of 1.5 turns about 3,100 cycles apart, the second during the
       sweep of the first, with 200 frames judged between them and two more
       (X and Y, ``max_hold`` 503 µs) whose S lies more than a turn past the
       restart slot, so they wait in admission across the second step. Every
       frame must leave in S order.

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
   * - Last frame held across a forward step of three turns (a sweep), frames
       held up to 100 µs ahead
     - 1,202 cycles after the step
   * - Last frame held across a forward step of five turns, frames held up to
       100 µs ahead
     - 1,169 cycles after the step (bound checked: 2,000)
   * - Longest run of ``seq_hold_ready`` low, a frame every 10 cycles across
       sweeps
     - 0 cycles (bound checked: 40)
   * - Last frame held across a 300 µs forward step
     - 3,242 cycles after the step
   * - Last frame held across 8, 9 or 16 steps of 1.5 turns, egate stalled
       until 40 cycles after the last step (``hold_turn_steps_*`` and
       ``hold_turn_train_*``)
     - 7,505 cycles after the last step (bound checked: 60,000)
   * - Longest run of ``seq_hold_ready`` low across a second turn step that
       waits (``hold_turn_steps_order``)
     - 3,694 cycles
   * - Last frame held before steps of under a turn that wait, after the
       last of them (``hold_small_steps``, ``hold_sub_*``)
     - 483 cycles (five steps of 0.9 turns in a sweep), 2,060 (in a sweep),
       4,428 (in a queue of 553 frames), 11 (in a drain), 2,907 (lag sweep
       of two steps of 0.6 turns). Bound checked: 30,000
   * - Longest run of ``seq_hold_ready`` low while steps of under a turn
       wait in a sweep (``hold_sub_sweep_*``)
     - 5,853 cycles

The model decides a frame's fate at its handshake, and the unit decides it
a few cycles later, so the tests keep steps 40 cycles clear of frames in
admission and keep release times 500 ns clear of the policy thresholds.
``hold_stale_step`` is the exception. Its step lands 6 cycles after the
handshake, after the late test, so the unit's decision matches the model's.
Frames admitted within 8,000 cycles of a step are left out of the wait
bound. In ``hold_sweep_traffic`` that window is 12,000 cycles, which covers
the sweep, its queue and the walk from the restart slot, and in
``hold_turn_steps_order`` it is 40,000 cycles, which covers two sweeps, and
in ``hold_small_steps`` and the ``hold_sub_*`` tests it is 60,000 cycles. These
tests send no frame while steps come, because stage H can be closed while
steps wait and a frame in admission would be judged later than the model
assumes. The
``hold_turn_*`` tests wait 20,000 cycles after the last frame has left
before they send more, because a step that waited gets a sweep of its own
and frames held back by it would be judged later than the model assumes.
