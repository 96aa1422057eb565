abt_tbase
~~~~~~~~~

abt_tbase keeps the block's time. It exports local time, which is the
clock itself and is used for stamping, the gate list and gPTP, and schedule
time, which hold and egate use for release decisions. Schedule time follows
local time through every increment and every forward step, but ignores
backward steps. The difference between the two is exported as the schedule
offset, and it only grows.

Internally the time has 96 bits: 64 bits of nanoseconds, the 16 exported
fraction bits and 16 hidden fraction bits. Every cycle we add the effective
increment, which has 8 integer and 32 fraction bits of nanoseconds, so the
increment lines up with the 32 fraction bits of the counter. The hidden
bits keep the accumulated error of a 2.777... ns increment below
2^-32 ns a cycle.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 8 12 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset (already synchronized).
   * - ``csr_tbase_ctl``
     - in
     - ``abt_tbase_ctl_t``
     - Commands. Each value is read only in the cycle its write strobe is
       high.
   * - ``hold_tbase_ready``
     - in
     - 1
     - Hold can take a step event.
   * - ``egate_tbase_ready``
     - in
     - 1
     - Egate's remainder engine is idle.
   * - ``tbase_local_time``
     - out
     - ``abt_time_t``
     - Local time, 64 ns and 16 fraction bits.
   * - ``tbase_sched_time``
     - out
     - ``abt_time_t``
     - Schedule time.
   * - ``tbase_sched_offset``
     - out
     - ``abt_offset_t``
     - Schedule time minus local time, 80 bits, never negative.
   * - ``tbase_step``
     - out
     - ``abt_step_t``
     - ``valid`` for one cycle when a step or load first shows in
       ``tbase_local_time``, with the signed 80-bit ``size`` of the change.
   * - ``tbase_csr_busy``
     - out
     - 1
     - A trim multiply or a slew is in progress.
   * - ``tbase_step_busy``
     - out
     - 1
     - From the cycle after a commit up to and including the cycle of its
       step event.
   * - ``tbase_csr_step_pending``
     - out
     - 1
     - A step or load waits for its commit.

All three times are registered and come from the same instant in every
cycle, so ``tbase_sched_time - tbase_local_time == tbase_sched_offset``
holds in every cycle, also in the cycle of a step.

Counter structure
^^^^^^^^^^^^^^^^^

A 96-bit add does not fit in a 2.78 ns cycle, so each time is held by an
accumulator (``abt_tbase_accum``) of three 32-bit segments with registered
carries. Segment 0 holds the 32 fraction bits, segment 1 holds ns 31:0 and
segment 2 holds ns 63:32. Each segment runs one cycle behind the segment
below it: the addend of segment 1 is delayed by one cycle and that of
segment 2 by two, and each segment adds the carry that the segment below
produced in the previous cycle. Delayed copies of segments 0 and 1 then put
together a coherent value three cycles after the addend went in. Segments
0 and 1 add three operands (the value, the increment and a step) plus the
carry, so their carries are two bits wide. No add inside the loop is wider
than 32 bits, and a carry is never torn between segments because the
output is assembled from one instant only.

There are three accumulators:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Accumulator
     - Increment
     - Adjustments
   * - local
     - effective increment
     - every committed step or load (added), and the measurement of a load
   * - schedule
     - the same increment, three cycles later
     - the size of a forward step or load
   * - offset
     - none
     - minus the size of a backward step or load

A load has to find the size of its change, and the sign of that size is
known only when segment 2 has been compared, three cycles after the load
went into segment 0. The same holds for a step, since its size goes to
schedule time or the offset by its sign from the local accumulator's
change report. This is why the schedule and offset accumulators run three
cycles behind the local one, and why local time goes through three more
registers before it is exported. Everything that leaves the unit is taken
from this later timeline.

Effective increment
^^^^^^^^^^^^^^^^^^^

The effective increment is the trimmed base increment plus or minus the
slew adjustment of the cycle. Both parts are registers, so the 40-bit add
that combines them sits between flops and outside any loop. The increment
is assumed positive at all times. Software must not set a base increment or
a trim that would make it wrap.

Trim
""""

The trimmed increment is

``incr = base + sign(trim) * floor(base * |trim| * 18014399 / 2^62)``

where ``trim`` is signed in units of 1/256 ppb and 18014399 is
round(2^62 / (256 * 10^9)). A write of TRIM or of the base increment starts
a sequential shift-add multiply. It first forms ``base * |trim|`` over 32
cycles and then multiplies the product by the constant over 25 cycles. The
accumulator of the multiply is again three 32-bit segments with registered
carries, and two extra cycles after each pass let the carries settle. One
cycle then adds or subtracts the result from the base. There is no
multiplier and no divider in the design.

As an example, with the reset increment 0x02_C71C_71C7 and a trim of
25,600 (+100 ppb) the change is 1,193 units of 2^-32 ns, so the increment
becomes 0x02_C71C_7670. The trim resolves to one unit of the increment,
which is about 0.084 ppb at the nominal increment. The finer units of the
register only round away.

Slew
""""

A slew spreads a signed offset (48 bits, 32 ns and 16 fraction bits) over
time. The remaining offset is kept in units of 2^-32 ns. In every cycle the
slew takes ``a = min(rate, remaining)`` from it and adds ``a`` to the
increment (or subtracts it, for a negative offset). When nothing remains
the slew ends. The slew of 1.5 ns at a rate of 2^20 (1/4096 ns a cycle)
therefore lasts 6,144 cycles, each adding exactly 2^20.

The remaining offset has up to 63 bits. It is kept as two 32-bit halves
with a registered borrow between them. While the high half shows that at
least 2^32 units remain the slew takes the full rate from the low half, and
the borrow reaches the high half a cycle later. When the high half has run
out, the low half alone holds what is left and the last cycle takes the
remainder. Every compare and subtract in the loop is therefore 32 bits
wide, and the sequence of adjustments is exactly the one given above.

Schedule time follows local time through trims and slews, because both only
change the increment.

Steps and loads
^^^^^^^^^^^^^^^

A step adds its signed 80-bit size to local time. A load sets the exported
80 bits of local time and keeps the hidden bits. We turn a load into a step
as soon as it arrives: the local accumulator measures the load value
against local time (the same skewed subtract that a direct load would use,
without changing the value) and keeps the difference as the pending size.
When the load is later committed, that difference is added like any step,
so the time that passed while it waited is kept. Both are handled the same
way after that:

* A forward step (size bit 79 clear, including a size of zero) is added to
  schedule time too. The offset does not change.
* A backward step leaves schedule time running. Its magnitude is added to
  the offset, so schedule time never runs backward.

For example, with local and schedule time at 1,000,000 ns and an offset of
0, a step of -100,000 ns gives local time 900,000 ns, schedule time
1,000,000 ns and an offset of 100,000 ns. A following step of +30,000 ns
gives 930,000 ns, 1,030,000 ns and the same offset.

``tbase_step.valid`` pulses in the cycle the change first shows in
``tbase_local_time``, and ``size`` is the change that was made. The local
time of that cycle is the local time of the cycle before plus one increment
plus ``size``. Hold and egate read it in the same cycle as the new offset.

The nanosecond field wraps from 2^64 - 1 to 0 like any other carry, and the
signed size of a load is taken modulo 2^80, so a load from just below 2^64
ns to just above 0 is a small forward step. The offset is never negative as
long as the sum of the magnitudes of all backward steps since reset stays
below 2^63 ns.

Waiting for hold and egate
^^^^^^^^^^^^^^^^^^^^^^^^^^

Hold and egate must never see a step while they are still taking up the one
before, so a step or load waits in the unit until both can take it. A
strobe sets ``tbase_csr_step_pending`` in the next cycle. The step is
committed in the first cycle in which all of these hold:

* ``tbase_csr_step_pending`` is high and the size is known (from the cycle
  after the strobe for a step, four cycles after it for a load, once the
  measurement is back),
* ``hold_tbase_ready`` and ``egate_tbase_ready`` are both high,
* ``tbase_step_busy`` is low.

The commit clears ``tbase_csr_step_pending`` and raises ``tbase_step_busy``
in the next cycle, and the size enters the local accumulator in that cycle
as well. The step event follows 7 cycles after the commit and is the last
cycle of ``tbase_step_busy``. Hold and egate can therefore treat a rising
``tbase_step_busy`` as notice that an event is on its way, and nothing that
they do after the commit cycle can reach the step.

Trim, slew and increment writes never wait. A step or load strobe that
arrives while one is pending is dropped. abt_csr refuses the write that
would send it, so this only happens when the unit is driven directly.

While a step waits, every export runs on without it. For a load, the value
shown with the step event is the load value plus every increment from cycle
c + 7 to the event, both included. For example, a load of 9,000,000,000 ns
that waits 1,000 cycles at the nominal increment shows as about
9,000,002,780 ns.

Latency
^^^^^^^

A command strobe in cycle c acts on the exported values as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Effect
   * - ``step_write``
     - ``tbase_csr_step_pending`` from c + 1. Committed in cycle k >= c + 2
       once the readies allow it, first shown with ``tbase_step.valid`` in
       cycle k + 7, so c + 9 with both readies high.
   * - ``load_write``
     - As a step, but committed in cycle k >= c + 5, so first shown in
       c + 12 with both readies high.
   * - ``slew_write``
     - The first adjusted increment is the difference between cycles
       c + 9 and c + 10. A slew of n cycles has its last adjustment in the
       difference between c + 8 + n and c + 9 + n.
   * - ``trim_write``, ``incr_write``
     - The new increment is the difference between cycles c + 71 and
       c + 72.
   * - ``tbase_csr_busy``
     - High from cycle c + 2 to c + 64 after a trim or increment write.
       High from cycle c + 2 to c + 1 + n for a slew of n cycles. A slew
       with a zero offset or a zero rate does not raise it. Steps and
       loads never raise it.
   * - ``tbase_step_busy``
     - High from cycle k + 1 to k + 7 after a commit in cycle k.

Commands that meet
^^^^^^^^^^^^^^^^^^

Every command goes through one registered stage, so any mix of strobes in
one cycle and any strobe in any cycle is accepted, except for steps and
loads that meet a pending one. Where commands meet on the same state the
outcome is:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Load and step in the same cycle
     - The load is taken and the step is dropped.
   * - Step or load while one is pending, up to and including its commit
       cycle
     - Dropped. One cycle after the commit a new one is taken, and it waits
       at least until the earlier event has been raised.
   * - Load measured while an earlier step has been committed but not yet
       shown
     - The measurement includes that step.
   * - Trim and increment writes in the same cycle
     - One multiply with both new values.
   * - Trim or increment write up to 63 cycles after another
     - The multiply restarts with the latest base and trim. The earlier
       write never changes the increment on its own.
   * - Slew write during a slew
     - The new slew replaces what remains of the old one, which is dropped.
       The old slew's last adjustment is in the difference ending at cycle
       c + 8, cycle c + 9 has no adjustment, and the new slew starts at
       c + 10.
   * - Slew with a zero offset or zero rate
     - Cancels any slew in progress and starts nothing.
   * - Step or load during a slew or trim
     - Independent. The step is applied at its own latency and the slew's
       remaining offset is not changed by it.

Reset
^^^^^

Reset clears every time and the offset to zero, sets the base and effective
increment to 0x02_C71C_71C7, the trim to zero, and stops any slew or
multiply. A pending step or load is dropped and never applied, and
``tbase_step_busy`` falls with the rest. The exported times read zero until the sixth rising edge after
the reset is released, and one reset increment after that edge.

Timing
^^^^^^

The loops of the unit and their widest operation:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Loop
     - Logic in one cycle
   * - accumulator segment
     - three-operand 32-bit add plus a two-bit carry
   * - trim multiply segment
     - 32-bit add with a one-bit carry, operand gated by one multiplier
       bit
   * - slew low half
     - 32-bit subtract, a zero compare of its result and a multiplexer
   * - slew high half
     - 32-bit decrement and a compare with one

The 40-bit add of the effective increment, the 40-bit add or subtract of
the trim result and the negations of the trim (32 bits) and the slew offset
(48 bits) are all feed-forward between registers. The commit is a gate of
the two ready inputs and three flops, and it feeds a flop (the size enters
the accumulator a cycle later), so the readies have a full cycle from
hold and egate.

Synthesized alone onto ASAP7 (slang front end, no ABC) and timed at the
slow corner before placement with the block's SDC, the unit has about
15,000 cells and a worst slack of +1.55 ns at 2.778 ns. The worst path is
the carry of segment 1 in the schedule accumulator. These figures were
taken before the wait for hold and egate was added (about 90 flops and the
removal of the load multiplexers) and have not been taken again.

Verification
^^^^^^^^^^^^

The unit test (``dv/unit/tbase``) compares the three exports, the step
event, ``tbase_csr_busy``, ``tbase_step_busy`` and
``tbase_csr_step_pending`` with an exact model in every cycle. The model
keeps the time with 96-bit arithmetic on 128-bit integers, computes the
trim with the formula above and the slew sequence from ``min(rate,
remaining)``, and applies each command at the latency given above. It
decides each commit from the readies that the testbench drives, and runs a
waiting load forward by the model's own increments from cycle c + 7, so
the waiting load is not checked against the measurement in the RTL.

The test covers loads near the carry of ns bit 31 and near the 2^64 ns
wrap, steps of both signs (including sizes past 2^62 ns), loads and steps
in the same and in consecutive cycles, trims of both signs including the
extreme values, base increments up to 0xFF_FFFF_FF00, slews of both signs
through the high and low halves, a slew replacing another, a reset during
a trim, slew and step, and 3,000 random commands with the readies mostly
high and now and then low for up to 400 cycles. For the wait it checks the
event at c + 9 and c + 12 with both readies high, a step held back by each
ready and by both, a load that waits 1,000 cycles, 200 steps and loads
with both readies random in every cycle, a strobe in the commit cycle and
one in the cycle after, and a reset with a step and with a load pending.
The checker bound to the unit asserts coherence, a non-negative offset,
schedule time never running backward, offset changes only with step
events, bounded advance of local time between steps, and for the wait that
every commit saw both readies high and ``tbase_step_busy`` low, that a
pending step stays pending while either ready is low, and that the event
comes exactly 7 cycles after each commit and never otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Test
     - Result
     - Figures
   * - ``tbase_model``
     - pass
     - 198,048 cycles, 643 steps, 355 loads, 545 backward, 148 increment
       changes, 187,842 slew cycles, 999 commits, 567 strobes dropped as
       pending, longest wait 1,000 cycles
   * - ``tbase_model_seed7``
     - pass
     - same directed part, other random commands (986 commits)
