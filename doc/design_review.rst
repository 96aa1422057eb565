Design review
=============

The plan was reviewed twice from the requirements and the plan alone,
by working concrete cases through it. Only faults that could be shown
were kept. The table keeps each finding with its failing case, its
severity, the change made and the test or run that covers it. Rows 17
to 19 and 23 came from reading the RTL and from the top-level gate
checks. The changed gate list and sequence timeout then had the same
plan review, which gave rows 20 to 22 and 24. Row 25 came from the hold
pipeline model and the hold unit tests, and row 26 from a top-level hop
test. Row 27 records the changes to the buffer plan that cut bufm to half
its size, which had the same plan review. Rows 28 to 32 came from the plan
review of the change that applies time steps one at a time, queues
committed frames without a limit and moves the list switch 8,192 ns past
its request.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A -100 us step at the receiving end. Frame B (sequence n+1) arrives
       before the step and gets its schedule time with the old offset.
       Frame A (sequence n), delayed 200 us by the radio, arrives after it
       and is scheduled 100 us later, so B leaves first.
     - high
     - The offset is chosen by release time R, with boundary records at
       each backward step, so S grows with R.
     - hold_backward_step, hold_record_case, hold_floor_record (unit); hop_time_changes, held_floor_record (top); proof task steps (make formal)
   * - 2
     - A Qbv change with a base time far in the past (base 0 against PTP
       time, 1 ms cycle). Catching up one cycle a clock takes 82 minutes,
       and each step is a 64-bit add and compare in a loop.
     - high
     - Sequential shift-and-subtract remainder on 32-bit segments, about
       200 clocks. The same engine realigns after steps.
     - egate_gates (base 0 against local time near 1.7e18 ns, 1 ms cycle), egate_pending, egate_step
   * - 3
     - Scheduled hold counted in bytes. 65-byte frames take two cells, so
       2 Gb/s held 250 us needs 1,404 cells, not 977, and scheduled frames
       spill into the shared pool.
     - high
     - Budget in cells with 65-byte frames as the worst case.
     - hop_line_rate_small (65-byte scheduled frames under best-effort overload)
   * - 4
     - Reset in mid-frame. The source resumes in the middle of a frame, and
       a radio tail ends with a valid trailer, so it leaves as a frame.
     - high
     - Each ingress port discards up to and including the first tlast after
       initialization, with a start-up discard counter.
     - parse_eth_directed, parse_radio_directed, bufm_reset, reset_traffic, integ_reset
   * - 5
     - A +100 us step. The wheel walks 390 skipped slots in about 3 us. A
       late frame B admitted during the walk leaves at once while frame A of
       its stream, with an earlier S, still waits in a slot not yet walked.
     - high
     - A frame goes into its slot's list whenever the loader has not
       reached that slot, even if S is past.
     - hold_forward_step, hold_counterexamples; the hold pipeline model (make model)
   * - 6
     - Radio-side admission by PCP. An untagged scheduled stream shares a
       class with untagged best effort, which takes the reservation.
     - medium
     - Admission at commit in both directions with a one-frame in-flight
       reserve. On the radio side the class comes from the stream's
       attribute entry.
     - bufm_random, bufm_nobuf; parse_radio_random (class from the attribute entry)
   * - 7
     - A stream table of 64 buckets of 4 ways overflows for 256 random keys,
       and fails about 1% of the time even for 32.
     - medium
     - A 256-entry CAM in flops with a two-stage parallel compare.
     - parse_eth_table (several matching entries, writes during lookups)
   * - 8
     - 250 us of radio delay variation with scheduled jumbo frames needs a
       272 us hold range, more than 1,024 slots cover.
     - medium
     - 2,048 slots (524 us), still one 2048x39 macro.
     - hold_random, hold_wrap
   * - 9
     - Sync correction from a predicted egress time is wrong by up to 180
       LSBs when a trim or slew changes the increment in between, and by
       whole cycles when the MAC holds tready low on the first beat.
     - medium
     - No prediction. Low half added every cycle, high half with the
       registered carry one cycle after the handshake.
     - egate_sync (increment changed every clock), gptp, hop_gptp (tshark decode), integ_sync
   * - 10
     - A splice onto the free list while the prefetcher has taken the list's
       tail writes the same link entry as the write port.
     - low
     - The prefetcher never takes the last cell of the RAM list. Cell
       conservation is proved.
     - bounded proof of cell conservation at 16 cells (make formal), bufm_random
   * - 11
     - A gate list opens class 2 for 5 us a cycle and a 9,212-byte frame
       reaches the head of queue 2. It needs 7.39 us, fits in no window, and
       blocks the queue for ever while its class quota fills.
     - high
     - A queue head longer than its class's longest open window is dropped
       and counted as a gate-window drop, rechecked after each list change.
     - egate_guard, egate_banks
   * - 12
     - A reset while frame A is half sent on m_radio. The modem joins A's
       first beats to the next frame B and its trailer, which passes every
       check at the far end.
     - high
     - Each egress port closes an open frame after initialization: a
       16-byte zero frame with version 0 toward the radio, an abort beat
       toward Ethernet.
     - stamp_traffic, egate_startup, reset_traffic, integ_reset
   * - 13
     - The in-flight reserve of 144 cells is one short for a 9,212-byte
       frame when the pool is full, because the prefetcher never takes the
       list's last cell. A writer without an empty check reuses a stale
       pointer.
     - high
     - The in-flight reserve is 147 cells: 144 for the frame, the list's last cell, and two cells the next frame can take before a dropped chain is back on the list. The writer also checks for an empty list and drops the frame as no buffer. abt_csr refuses reservations above 1,901 cells.
     - bufm_jumbo (1,901 cells charged, a 9,212-byte frame right after a dropped one), bufm_nobuf
   * - 14
     - Offset records retire when schedule time passes the boundary plus
       LATE_TOLERANCE. A frame Y with R just below the boundary, arriving
       after that, takes the new offset, passes the late test and leaves
       after a frame X of its stream with a later R.
     - high
     - A record retires only after schedule time passes its boundary plus
       the next newer offset plus LATE_TOLERANCE.
     - hold_record_case (the failing case above), hold_backward_step
   * - 15
     - The plan reserves 1,404 cells for scheduled traffic, but 2 Gb/s of
       65-byte frames held for its own 272 us range need 1,528 cells, and
       about 1,570 with a best-effort jumbo blocking the port.
     - medium
     - The scheduled class reserves 1,570 cells in the radio-to-Ethernet
       buffer at reset (1,612 since row 26).
     - hop_sched_reserve (minimum radio delay, BRIDGE_DELAY for the full
       272 us range, 2 Gb/s of 65-byte scheduled frames, shared pool full,
       a best-effort jumbo blocking the port), csr_reset (reset values),
       hop_line_rate_small
   * - 16
     - A sender restarts at sequence 0 after the receiver has accepted 0 to
       40. Its new frames fall inside the 64 behind the highest and are all
       dropped as duplicates, and resync never counts them.
     - medium
     - A per-stream timeout, longer than the radio's delay spread, after
       which the next frame becomes the new base.
     - seq_review (0 to 40 accepted, sender restarts at 0, a frame per millisecond)
   * - 17
     - The gate list after a time step. The engine finds the running entry
       by walking the list RAM, about 79 + 4 x (k + 1) clocks for entry k,
       a loop that searches a RAM.
     - medium
     - Both banks and the end offset of every entry are kept in flops. A
       three-clock parallel compare and priority encode finds the entry
       whatever its index.
     - egate_lookup (steps and switches into entries 0, 31 and 63, a step onto an entry boundary), egate_step
   * - 18
     - A 9,212-byte class-2 frame due 6 us before a list switch. The guard
       band looks only at the running list, so the frame starts and runs
       1,394 ns into a gate that the new list closes at the switch.
     - high
     - While a change is pending, a class that is open at the switch closes
       where the new list first closes it. Until the switch instant is
       known the earliest possible switch is used.
     - egate_switch_guard, gates_jumbo_switch (top)
   * - 19
     - A jumbo frame too long for the running list but short enough for a
       pending list is dropped as too long for its window.
     - medium
     - A head is dropped only if neither the running nor the pending list
       has a window long enough for it.
     - egate_switch_guard, gates_jumbo_switch (top)
   * - 20
     - 64 entries of 15 ns in a 960 ns cycle. Every entry takes at least 6
       clocks, so the engine falls 107 ns further behind every cycle, and
       60-byte frames of a class open for 480 ns never pass the guard
       band.
     - medium
     - An entry that has already ended when it is taken makes the engine
       look the position up again. The minimum entry length is stated.
     - egate_short
   * - 21
     - A +1,000 ns step 1,200 ns before an armed switch that closes class
       3. During the realignment a 1,500-byte frame is judged against a
       bound past the switch and runs into the closed gate.
     - medium
     - A step drops the known switch instant in its own clock, and the guard
       band falls back to the earliest possible switch.
     - egate_step, gates_step (top, a list pending across a forward step)
   * - 22
     - An entry write to the pending list 1 us before the switch closes
       class 5 for 2 us. A frame judged against the old entry runs into
       the new gate, or the whole list starts 1.1 us late.
     - medium
     - An entry write to a pending list counts as a new change request.
     - egate_pending (late entry write)
   * - 23
     - A stream silent for a multiple of 2^32 slices (about 3.3 days), or a
       time load of that size. The 32-bit difference aliases, so the
       timeout is missed and a restarted sender's frames are dropped as
       duplicates.
     - medium
     - A stale bit per stream, set by a scrub of the state RAM in free
       cycles and by a forward jump of schedule time, makes any longer
       silence expire.
     - seq_age (jumps just past the alias period, a slow climb through it, the scrub against a write-back)
   * - 24
     - A kept head whose longest window opens at a switch instant. Selection
       sees the new gates about 36 ns after the switch, more than the
       32 ns drop slack, so the head misses that first window.
     - low
     - None. The frame leaves in the next cycle's window. The limit is
       stated in the egate specification.
     - none
   * - 25
     - Eight forward steps of a turn or more while frame A waits in hold's
       pend register behind a walk stalled on a full sorter. The 3-bit count
       of such steps aliases, A looks judged after the last step and lies
       outside the sweep queue's range, and the sweep waits for the frame
       behind A for ever. Two such steps during one sweep also let a frame
       judged between them leave before frames of the first queue that have
       a smaller S.
     - high
     - A sticky stale bit per waiting frame. Steps now reach hold one at a
       time and only while it is ready (row 28), so no step comes while an
       earlier one is handled.
     - hold_stale_step, hold_turn_run (ten turn steps), hold_turn_steps_order,
       steps_hold_ahead (top); the hold pipeline model (make model)
   * - 26
     - A best-effort jumbo on the sending end's Ethernet ingress delays
       the scheduled frames due during its 7.39 us, so they are stamped
       back to back after it. At the far end their release times then
       crowd into the window that the reservation of row 15 must hold,
       which needs 20.75 frames more than even pacing, 1,612 cells
       instead of 1,570. With the shared pool full, 38 of 3,001
       scheduled frames were refused.
     - high
     - The scheduled class reserves 1,612 cells toward Ethernet at reset.
       The shared pool keeps 289 cells, enough for two jumbos.
     - hop_sched_bunch, csr_reset (reset values)
   * - 27
     - The plan alternates data RAM writes and reads and reads the frame
       table once. Rows now go to the RAM straight from the gather
       registers, writes first, and the commit path reads the descriptor
       back from the frame table, so a row read can wait behind writes.
     - low
     - Writes come at most two in a row, so a read waits at most two
       cycles, and a read row FIFO of three keeps one beat a cycle out.
       The checker asserts the two-cycle bound. Committed frames wait in a
       list linked through a next-frame RAM, which passes a frame every
       three cycles or so and never fills while cells remain.
     - bufm_rate (1.000 beat a cycle each way), bufm_commit_hold,
       bufm_commit_quota, hop_line_rate, hop_line_rate_small, the bufm
       checker
   * - 28
     - A +400 us step leaves the loader 1,563 slots behind. A frame with S
       781 slots past schedule time is 2,344 slots ahead of the loader but
       296 by slot index, so the walk moves it into the sorter 200 us
       early. With the loader allowed a turn of lag before a step, the keys
       can reach past four turns.
     - high
     - Hold is ready for a step only with the loader caught up, and tbase
       waits for it. A frame whose slot lies a turn or more ahead of the
       loader waits in admission.
     - steps_ahead_of_loader (frames a turn ahead of the loader during the
       walk), steps_hold_ahead (steps of 0.95, 1.95, 0.95 and 0.95 turns
       and ten turn steps, each written as soon as STEP_PENDING clears)
   * - 29
     - +50 us and then -50 us written during a lag sweep. Merged into one
       waiting step they cancel, while applied one by one they release
       frames early and raise the offset, so the model cannot tell the
       outcome. A load merged over a waiting step would also add that
       step.
     - medium
     - No merging. A step or load written while one waits is refused with
       pslverr and changes nothing. A load shows its value plus every
       increment from seven cycles after its write, so the wait is included.
     - steps_refused (committing writes in adjacent transfers), steps_load_wait
   * - 30
     - Two -20 us steps 40 cycles apart. Hold is ready again at once, and
       the second lands in egate's realignment after the first, which
       takes 130 to 200 clocks.
     - medium
     - A step is applied only when egate's remainder engine is idle as
       well.
     - steps_qbv_busy (steps written right after a change request, and
       pairs 40 cycles apart with and without a change pending)
   * - 31
     - A 2 ms load while frames arrive. A frame admitted during the sweep
       into a slot not yet swept is passed on by the drain, which has no
       due test, and holds up due frames at its class head for 150 us.
     - medium
     - Frames admitted during a sweep join the sweep queue and reach their
       slots after the sweep and its drain, so the drain sees only frames
       judged before the step.
     - steps_load_sweep (60-byte frames at line rate through the sweep, due
       5 us and 150 us after arrival)
   * - 32
     - At the full 272 us hold range, 2 Gb/s of 65-byte frames needs 1,528
       cells, not the 1,404 of the budget. A scheduled frame can then fall
       into the shared pool and, with no-buffer drops only by quota, be
       dropped.
     - medium
     - The budget states 1,528 cells, and the scheduled class toward
       Ethernet reserves 1,612 at reset.
     - hop_sched_reserve (BRIDGE_DELAY for the full hold range, shared pool
       full), csr_reset (reset values)
