Top-level verification
======================

The top-level testbench drives abt_top through its ports only. A
transaction-level model in SystemVerilog classes predicts the fate of every
frame from what the ingress monitors saw, and scoreboards compare it with
what leaves the block. Expected values come from the model, from the
register map and from tshark, never from the design.

Testbench
---------

There are two testbench tops that share one package (``dv/top``):

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Top
     - Contents
   * - ``abt_tb_one``
     - One block. A MAC model on the Ethernet ports and a directed radio
       source and modem sink on the radio ports.
   * - ``abt_tb_hop``
     - The two ends of a hop (A and B) on one clock, with a modem model in
       each direction. Both ends load the same time in the same cycle.

``abt_tb_one`` takes the three size parameters of abt_top and passes them
on to the model, the scoreboards and the register view, so the free-cell
count, the class 7 reservation at reset and the number of stream table
entries follow the build. ``dv/top/abt_tb_one.f`` builds it at full size.
``dv/top/abt_tb_small.f`` builds it at the sizes of the layout build
(NumCells 512, NumSlots 2,048 and NumStreams 16, as ``LAYOUT_PARAMS`` in
the Makefile), and small_table_range, gates_first_request_small and
gates_before_switch_small are the tests that run on it.

A test is chosen with ``+test=NAME``. ``+frames=N`` sizes the stimulus,
``+seed=S`` changes the stimulus seed (in ``abt_tb_hop`` also the seeds of
the MAC and modem models) and ``+max_cycles=N`` sets the watchdog, which
fails the test when it expires. Every generator draws from
its own seeded xorshift generator, so a run repeats exactly.

After the start-up load of the time the tests wait 25 us before traffic,
because hold sweeps its wheel after a forward step of more than two turns
(about 6,144 cycles), and frames admitted meanwhile wait in its sweep
queue. Only
held_after_load sends frames in that window. Because the runner starts
from random initial state, the testbench raises ``rst_n`` for 1 ps at time
0 before asserting it, so that the asynchronous reset sees a falling
edge.

The runner passes ``+verilator+rand+reset+2 +verilator+seed+1`` ahead of
the plusargs of a test's line in ``tests.list``, so every test starts from
the same random power-up pattern. Verilator takes the last value of each
of these arguments, and a line that gives them again chooses another
pattern (0 for all zeros, 1 for all ones, or 2 with a new seed).

The bus-functional models are:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Behaviour
   * - MAC source
     - Paces frames at 10 Gb/s: a frame of L port bytes occupies
       (L + 24) x 0.8 ns, and each beat is presented once its bytes have
       arrived on the wire. tuser carries ``time_o`` sampled at the first
       beat and the MAC error flag on a chosen beat.
   * - MAC sink
     - Drives ``m_eth_tready`` at the same pacing, with optional random
       stalls, and treats a beat with tlast and the abort flag as a
       discarded frame. ``tready`` rises for the first clock edge at or
       after the instant the wire is free.
   * - Modem
     - Delays each frame uniformly over 20 to 250 us, which reorders them.
       It can gather frames into bursts, duplicate, truncate and flag them,
       and changes its input rate (10, 7.5, 5 and 2.5 Gb/s) on a period.
   * - Time source
     - Writes the increment, trim, slew, load and step registers through
       APB and waits for STATUS.TBASE_BUSY to clear between commands.
       Before a step or load it waits for STATUS.STEP_PENDING to clear.
       A step or load whose last word ends with ``pslverr`` is reported
       to the test as refused and changes nothing in the model.
   * - APB master
     - Three-cycle transfers, waits for ``pready``, reports ``pslverr``.

Both MAC models keep the wire as a schedule in picoseconds rather than in
clock edges. A frame that waits for the wire starts on it at the instant
the previous one ends, so frames back to back lose no part of a clock and
the average rate is exactly 10 Gb/s (a 60-byte frame every 24.19 cycles).

Monitors on all four streams rebuild frames from the beats that were
transferred and check the AXI4-Stream rules (stable beats until the
handshake, no tvalid gap inside a frame, contiguous tkeep). A time monitor
follows ``time_o`` every cycle and keeps schedule time as local time plus
the sum of the backward steps it has seen. It also adds up every forward
move of schedule time, loads included, in a 112-bit count that never
wraps.

A written step or load waits in tbase until hold and egate are ready, so
the model never takes the write as the instant it is applied. The time
monitor takes that instant from ``time_o``, in the cycle where local time
jumps, and checks three things. The wait is counted from the cycle in
which the step would show without one, 9 cycles after ``pready`` of the
committing write for a step and 12 for a load. It must not be negative and
must stay within the interface's 13,500 cycles, plus 200 cycles for every
Qbv change request or entry write to a pending list, 3 for every queued
frame that overflows its slot and 4 for every 256 ns of LATE_TOLERANCE
above 10 us during the wait. A step must show with the size written
(within 0.1 ns, for trim and slew). A load must show as the value written
plus every increment from 7 cycles after ``pready``, within 2 increments.
A step too small to see at ``time_o`` is taken as applied when
STATUS.STEP_PENDING reads 0.

Reference model
---------------

Each stimulus frame carries an 8-byte tag in its last bytes (a magic word
and a 32-bit id), so that the scoreboards can find it after reordering.

Ethernet to radio
   The model applies the drop precedence (MAC error, runt, early tlast,
   oversize, no buffer), with oversize judged by the E2R_MAX_LEN in force
   at the frame's first beat, looks the frame up in its copy of the stream table
   (lowest matching entry, as the table stood in the compare cycle two
   edges after beat 1) and queues it by class. At ``m_radio`` a frame
   must be the oldest of its class. The trailer must carry the tuser
   timestamp, the next sequence number of the stream (0 for stream
   0xFFF), the stream index, version 1 and a correct CRC-16/CCITT-FALSE.
   A frame follows at most four frames selected earlier, so a frame of a
   higher class whose tlast came more than 29 cycles before the frame four
   places earlier had left must not be overtaken (the interface's priority
   bound).

Radio to Ethernet
   The model applies the radio precedence through the sequence window and
   hold. The window model keeps the highest number, a 64-bit history and
   the run of out-of-window frames per stream, and counts gaps and
   resynchronizations. It takes slice numbers for SEQ_TIMEOUT from the
   never-wrapping count of the time monitor, so the timeout is exact for a
   silence of any length, as the specification requires. Hold computes R = ingress + BRIDGE_DELAY and
   S = R + offset(R) with the boundary records of backward steps. Frames
   of a class are sent in order, held frames are checked against S, and
   every Sync leaves with correctionField + (egress - ingress), where
   egress is ``time_o`` in the cycle of the first beat's handshake plus
   EGRESS_LATENCY.

Buffer admission depends on timing, so the model keeps an upper bound on
the cells in use per class. A frame that fits under this bound must be
sent. Any other frame may be refused, and the no-buffer counter must then
equal the number of such frames that never appeared. Hold decisions within
2 us of MAX_HOLD or LATE_TOLERANCE are treated the same way. A frame that
may be refused never reaches hold, so a late release by such a frame is
open as well. The block keeps a held frame that it took until S, so a
drain waits until the S of every held frame left open has passed, and then
for quiet ports. After a drain every counter is read through APB and
compared with the model, and both free-cell counts must equal the
build's cell count (2,048 at full size).

Forward steps need two more allowances. A frame that is still on its way
to hold when a step lands, or that arrives while the step waits in tbase,
can be judged on either side of it. The tests therefore tell the hold
model of a forward step about 400 cycles before they write it, and a frame
that arrives between that notice and the step gets the fates of both
sides. Where they differ the frame may be sent or dropped, and where both
sides drop it the counter may be either one. A notice for a write that
tbase refuses is withdrawn. Hold may also keep a frame in admission after
a step, and judge it later. During the walk after a step under a turn, a
frame a turn or more ahead of the loader waits for the walk (3 cycles a
skipped slot, plus 3,000 cycles for the frames). After a larger step a
frame waits only if it can lie beyond a turn of the sweep's restart slot.
Such a frame's policies are judged at both ends of its wait. There is no
allowance for no-buffer drops around steps. A frame refused as no buffer
while its class is within its quota fails the test, because bufm never
drops a frame for want of room between units.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Figures printed
   * - apb_regs
     - Reset value of every register, read-back of every read-write
       register, pslverr and no change for unmapped offsets, read-only
       registers and refused values, staged and committing time
       registers, snapshots, table and gate list read-back, interrupt set,
       mask and clear.
     - init_cycles
   * - counters
     - Every drop counter, SEQ_GAP, SEQ_RESYNC (by a run of out-of-window
       frames and by SEQ_TIMEOUT), LATE_RELEASE and the sent counters
       driven by real frames and equal to the model, then cleared by a
       write and by COUNTER_CLEAR. The drop and resync interrupt causes
       raise ``irq`` through their enable bits only.
     - drops per reason
   * - reset_alone
     - Idle ports and pready low in reset, initialization time, the
       closing frame on ``m_radio`` and the abort beat on ``m_eth``,
       traffic after three resets.
     - init_cycles
   * - reset_first_cycle
     - An APB read and a frame on each ingress port in the first cycle
       after the reset ends, start-up discards, and a reset in the access
       phase of a write.
     - APB wait in cycles
   * - reset_traffic
     - Resets in the middle of frames on all four ports, recovery and
       start-up discard counts.
     - drops per reason
   * - reset_held
     - A reset while frames wait in hold, behind a stopped modem in the
       Ethernet-to-radio buffer and behind a stopped MAC in the
       radio-to-Ethernet buffer, with both egress ports inside a frame and
       the configuration away from its reset values. Every register then
       reads its reset value, every table entry that was written reads as
       invalid and ``irq`` is low. The time is loaded back to where it
       would have been, and no frame from before the reset may leave
       either port. Radio frames of the old streams are then dropped as
       unknown, and traffic resumes once the tables are written again.
     - free cells, held frames and frames waiting before the reset
   * - powerup_zero, powerup_ones, powerup_seed_2, powerup_seed_3,
       powerup_seed_4
     - A flop without its reset value keeps its power-up value, and a
       suite that always starts from one pattern can miss it. These runs
       repeat one test from all zeros, all ones and the random patterns of
       seeds 2, 3 and 4. The test first checks that an undriven probe in
       the testbench shows the pattern that ``+powerup`` names. After reset
       400 frames go each way at 10 Gb/s, seven in eight of 1,500 bytes and
       the rest of 60 to 127 bytes, on held and unheld streams and as best
       effort, while ``m_radio`` is always ready. That is about 8,500 cells
       per direction, and fewer than four times the 2,048 cells fail the
       test. After the drain every frame must have left as the model
       predicts, every drop counter must read 0 except the one start-up
       discard on each port, and both free-cell registers must read 2,048.
     - power-up probe, cells per direction
   * - e2r_path
     - Every ``m_radio`` frame and trailer under 30% backpressure, all
       Ethernet drop reasons, jumbo frames, frames from
       ``dv/tests/cases/e2r_mix.pcap``, a reset in mid-traffic.
     - jumbo frames, drops
   * - e2r_quota_exact
     - With ``m_radio`` stopped nothing is freed, so the test charges
       every frame by the quota rules itself and reads E2R_FREE_CELLS
       after each one. Class 1 (100 reserved, 50 shared) and class 2 (30
       shared) are filled to their shared limits exactly and then missed
       by one and two cells, class 3 fills the pool of 397 cells, and
       class 7 is filled to two cells short of its reservation. Two
       refused jumbos then follow each other with 149 cells uncharged,
       and a 9,300-byte frame, MAC errors and an early tlast are cut after
       taking cells. Every admitted frame must leave ``m_radio`` once and
       no refused one at all, E2R_DROP_NO_BUFFER must equal the refusals,
       and the same limits must hold again after a drain.
     - frames admitted and refused
   * - e2r_reserve_change
     - With ``m_radio`` stopped, class 0 holds 1,888 shared cells of a
       1,901-cell pool when class 7's reservation is raised to 100 and
       later to 400 cells. The test sends one frame at a time, charges it
       by the quota rules with the cells already charged kept across each
       quota write, and reads E2R_FREE_CELLS after it. A frame that fits
       its reservation is admitted even while the pool is over its new
       size. A frame that needs more than the free cells less one (the free
       list's last cell) runs out and is dropped as no buffer, so a class 7
       jumbo within its reservation is dropped with 144 cells free and a
       143-cell frame fits. The scoreboard takes each frame's fate from
       this charge instead of its 8-cell bound. After a drain every
       admitted frame must have left ``m_radio`` once and no dropped one
       at all, E2R_DROP_NO_BUFFER must have risen by the drops, E2R_SENT by
       the admitted frames and no other counter at all, and E2R_FREE_CELLS
       must read 2,048. A round as in e2r_quota_exact then meets a pool of
       1,501 cells and class 7's 400 exactly and misses each by one cell.
     - frames admitted, refused and run out in each round, most cells
       charged, fewest free
   * - r2e_reserve_change
     - The same toward Ethernet with ``m_eth`` stopped and a reservation
       lowered. Class 7 holds 1,488 cells of its 1,500 and class 0 holds
       400 of the 401-cell pool when class 7's reservation drops to 100.
       A class 1 jumbo then goes into the larger pool (2,032 cells
       charged), a class 1 frame of 16 cells runs out with 16 free and one
       of 15 fits, and frames of classes 0 and 7 run out with one cell
       free. The drain checks follow, with R2E_DROP_NO_BUFFER and
       R2E_FREE_CELLS, and a round that meets a pool of 1,801 cells and
       class 7's 100 exactly.
     - as e2r_reserve_change
   * - e2r_ready_patterns
     - Frames of 60 to 251, 1,514 to 1,521 and 9,205 to 9,212 bytes
       (every length modulo 8) under ``m_radio_tready`` high on every
       other edge, held low for the first edges at which a frame's first
       beat is offered, stopped for 20,000 cycles while traffic arrives,
       and stalled at random for up to 3,000 cycles. Stream, best-effort,
       double-tagged and Sync frames.
     - frames checked
   * - e2r_drop_burst
     - Every Ethernet drop reason at full beat rate on ``s_eth``: runs of
       1- to 8-byte frames ending on consecutive edges, MAC errors on the
       last or any other beat, frames over an E2R_MAX_LEN of 1,000 bytes
       that are cut after taking cells, 802.3 length fields and gPTP
       messageLength values one byte past the frame, at its end or short
       of it, and no-buffer drops of class 2 (40 shared cells) among them.
     - drops
   * - e2r_table_inflight
     - Ethernet table entries rewritten while frames of their streams
       wait behind a stopped ``m_radio``: a class change, an entry made
       invalid and valid again, an entry moved to the key of another
       stream and back, and a lower entry taking the key of a higher one.
       Queued frames keep the class and stream of their own lookup, and
       every stream index numbers its frames on without a break. More
       class changes are written while the queue drains.
     - drops
   * - e2r_max_len_change
     - E2R_MAX_LEN is rewritten 10 to 60 cycles after the first beat of a
       frame whose length lies between the old and the new value. The
       frame must be judged by the value at its first beat, and a frame
       of the same length that follows by the new value.
     - frames oversize by the value at their start
   * - e2r_reset_stalled
     - ``m_radio_tready`` held low from before the reset, so the closing
       frame waits with tready low while frames queue behind it. Then a
       reset while a frame is stalled half sent on ``m_radio`` (the cut
       frame joined to the closing frame must end in 16 zero bytes), and
       the same again. Every frame queued after each reset must follow
       the closing frame intact.
     - none
   * - e2r_full_rate
     - ``s_eth`` at full beat rate into an ``m_radio`` that is always
       ready. First 1,200 class-7 frames, mostly of 65 bytes (the
       buffer's worst case), which must all leave, then lengths one byte
       either side of cell and row boundaries, then frames of every class
       with ready on every other edge, where the priority bound is
       checked.
     - ``m_radio`` beats per cycle while the 65-byte backlog drains
   * - bad_radio
     - Use case 2: truncation (also after cells are taken), bad CRCs,
       version 0, unknown streams, retry duplicates, sequence resets,
       timestamps off by plus and minus 1 s, late frames, modem errors and
       oversize frames, each in exactly one counter. Good frames must be
       unaffected, the free cells return to 2,048, and frames still pass
       after the drain.
     - frames of each kind, drops
   * - gptp
     - Use case 5 on one block: Sync correction with trim and slew running
       and ``m_eth`` stalls, other PTP messages unchanged, and the same
       values decoded by tshark (``dv/top/ptp_check.py``).
     - Sync frames checked
   * - corner_wrap
     - Traffic on both paths while the nanosecond field wraps.
     - release figures
   * - corner_backward_step
     - A -100 us and a +100 us step with frames held: no release before S,
       order per stream, nothing held beyond MAX_HOLD + 256 ns.
     - release figures
   * - corner_jumbo_block
     - A scheduled release behind a best-effort 9,212-byte frame starts no
       later than one maximum frame plus 2 cycles after S.
     - release figures
   * - corner_sorter_full
     - Eight frames in each of two neighbouring slots fill the sorter, a
       ninth in the first slot is dropped as overflow, and the rest leave
       in time order.
     - release figures
   * - corner_sorter_equal
     - Eight frames due in the same nanosecond in one slot and eight in
       the next fill the sorter with equal keys. Each slot's frames must
       leave in the order they arrived, and a ninth frame for the first
       slot is dropped as overflow.
     - releases checked for order
   * - held_basic
     - Held frames on three streams with 5 to 200 us of hold, at line rate
       on the radio port. Release within 2 cycles on an idle port, order
       and the hold limit.
     - release figures
   * - held_after_load
     - As held_basic with 60-byte frames on one stream, sent at once after
       the start-up load of the time (a forward step of more than two wheel
       turns, during which hold sweeps its wheel). The frames fit the
       class-7 reservation and no drop rule applies to them, so every one
       must be held and released, and no queue may overflow.
     - release figures
   * - held_jumbo_line_rate
     - As held_basic with held frames of 200 to 9,212 bytes at line rate
       and 20 to 260 us of hold (seed 5). Held frames queue behind each
       other on ``m_eth``, the quota refuses some of them, and the drain
       waits for the S of those it may have taken.
     - release figures, frames behind held frames
   * - held_spaced
     - Rounds of 12 held frames of 60 to 1,518 bytes, on one stream or
       four, whose S values follow each other by the wire time of the
       frame ahead (its length plus 24 bytes at 10 Gb/s) plus 3 ns,
       exactly that, 1, 3, 10 and 30 ns less, a half and a quarter of it.
       No gap is under 256 ns divided by SLOT_LIMIT, so no slot
       overflows. A frame whose S comes after the wire is free must start
       within 2 cycles of S, and so must every frame of the two gaps that
       keep a 10 Gb/s MAC's pace. A frame behind the wire is measured from
       the instant the wire is free.
     - delay after S on an idle port, delay after the wire was free
   * - held_floor_record
     - Three -100 us steps with held frames of four streams arriving
       between them, each raising the largest R, so that the third step
       finds two records live and turns the oldest into the floor. Frames
       follow with R below the floor (dropped as late), under the two
       records and at the new offset. After the floor has retired, frames
       at or below the oldest record's boundary, sent between its
       boundary plus its own offset and its retire time, must still be
       late. Release times and order per stream are checked against the
       model's offset(R).
     - floor drops, late frames under the oldest record
   * - hop_constant_delay
     - Use case 1 through the modem with bursts, duplicates, truncation,
       modem errors and rate changes.
     - share within 2 cycles, misses, largest delay
   * - hop_line_rate
     - Use case 3: both directions at 10 Gb/s with 2 Gb/s scheduled,
       best-effort frames of 60 to 9,212 bytes and scheduled frames of 60
       to 1,514 bytes. No class-7 frame refused, drops only of best
       effort.
     - offered rate, refusals
   * - hop_line_rate_jumbo
     - As hop_line_rate with scheduled frames of 60 to 9,212 bytes too,
       the whole size range of use case 3.
     - offered rate, scheduled frames over 1,514 bytes, refusals
   * - hop_line_rate_small
     - Use case 3 with scheduled frames of 65 port bytes (two cells each,
       the buffer's worst case) and the radio at 5 Gb/s, so best effort
       overflows its quota. BRIDGE_DELAY is 280 us in both line-rate runs,
       which keeps the hold within the 272 us the class-7 reservation
       covers.
     - offered rate, refusals
   * - hop_time_changes
     - Use case 4: trim, slew and plus and minus 100 us steps at B while
       frames are held. Order per stream and the hold limit.
     - steps seen, largest hold
   * - hop_gptp
     - Use case 5 across the hop, residence time from A's ingress stamp to
       B's egress, checked by the model and by tshark.
     - Sync frames checked
   * - hop_sched_reserve
     - The class-7 budget of the radio-to-Ethernet buffer. The modems
       have a fixed 20 us delay and BRIDGE_DELAY is set from the measured
       transit of a lone frame, so every frame is held for 272 us. A
       sends 2 Gb/s of 65-byte scheduled frames and, from the second
       140 us period on, 60-byte fillers of held best-effort streams
       (class 0) from 10 to 110 us into each period. A held 9,212-byte
       best-effort frame enters B's radio port at the start of every
       period, stamped as if it had crossed with the minimum transit.
       Sent through A it would hold A's scheduled frames back, and they
       would reach B only after its block. Each jumbo leaves B at its S
       and blocks the port while the shared pool holds two jumbos and 43
       filler cells. No scheduled frame may be refused.
     - class-7 cells (model), least free cells, refusals
   * - hop_sched_bunch
     - hop_sched_reserve with scheduled frames bunched at the sending end.
       In every third 140 us period a 9,212-byte best-effort frame of class
       1 enters A's ``s_eth``, and the scheduled frames due while it is on
       the wire follow it back to back, so about 26 of them carry stamps
       within 1.9 us. B's jumbo of the next period is stamped 300 ns ahead
       of the first of them, so at B the bunch and the frames due after it
       wait behind that jumbo while the shared pool is full. B's class 1
       has a shared limit of 100 cells, so B refuses the sender's jumbos.
       No scheduled frame may be refused.
     - class-7 cells per period (model), frames in each bunch and behind
       each aligned jumbo, refusals
   * - seq_timeout_load
     - With SEQ_TIMEOUT at 16 slices, a stream restarts at number 0 after
       40 in order, 15 slices and 61.5 us after its last accepted frame
       (a duplicate) and after 16 slices (a new base). Then the time base
       is loaded so that schedule time moves forward by 2^48 ns plus 3
       slices, one alias period of a 32-bit slice difference, and once by
       five such periods, while held and unheld streams are silent. Their
       restarts at 0 must be accepted as after a timeout. SEQ_RESYNC and
       the duplicate counter are read around every restart.
     - elapsed slices, also modulo 2^32
   * - seq_wrap_window
     - Four streams at the receiving block cross the wrap of the 16-bit
       sequence number: pairs swapped across it, copies from before it
       arriving after it, frames 63 and 64 behind the highest number, a
       late frame taken once inside the window, a jump of exactly
       SEQ_FORWARD_LIMIT from 65,009 to 497 and one of a frame more, and a
       resync run from 65,532 to 3. The test plans 5 duplicates, 10
       out-of-window frames, 985 gaps and one resync, and the model and
       the block must both agree with that.
     - SEQ_GAP
   * - hop_seq_wrap
     - 66,000 frames of one held stream from A to B, 60 bytes each and
       back to back at 10 Gb/s, so that A's sequence number wraps. The modem has 20
       to 21 us of delay, and duplicates, cuts and flags frames only
       within 40 numbers of the wrap. A's numbers must run on through the
       wrap, B must release exactly one copy of every frame that reached
       it whole, in A's order, and B's duplicate, gap and drop counters
       must equal the model. It is in the long list, because it
       simulates about 5.3 ms of two blocks.
     - wraps, modem faults, frames released
   * - gates_switch
     - A 20 us list from a base in the past, then a switch to a 12 us list
       on another grid while held frames (class 7) and best effort of
       every other class flow. 4,000-byte class-1 frames and 9,212-byte
       class-0 frames fit only the first list. Every frame inside its
       windows, the switch instant, gate-window drops.
     - frames checked, the three gate cover points (each must be hit)
   * - gates_jumbo_switch
     - A held 9,212-byte class-2 frame due 6 us or 9 us before a switch to
       a list that closes class 2 at once. Due 6 us before, it must wait
       and is then dropped (4 us window) or sent in the new list's 14 us
       window. Due 9 us before, it leaves before the switch. Each round
       switches back to the first list with another jumbo due 3 us
       before. It must wait for that list when the 4 us window is in
       force, and may cross the switch when both gates are open.
     - guard band and drop cover points (must be hit)
   * - gates_step
     - A 10.3 us list running through a -100 us and a +100 us step, with
       best effort queued behind closed gates at each step. A second list
       is pending across the forward step, which passes its base.
     - frames left as committed at a step, closed-gate cover point (must
       be hit)
   * - hop_gates
     - Use case 1 traffic with 1 Gb/s scheduled and 2 Gb/s best effort
       (60 to 9,212 bytes) through the modem, a list at B and a switch to
       another list in mid-run.
     - the three gate cover points (each must be hit)
   * - gates_request_sweep
     - A held 1,500-byte class-7 frame A, and a held class-3 frame B of
       4,936 to 9,212 bytes due 500 ns after it, so B can be requested
       only once A has 12 beats left on ``m_eth`` (instant X). A change
       request is placed at every clock from 12 clocks before to 12
       after X, and 1, 2.5, 4, 5.5 and 7 us before X, with the switch at
       the earliest instant it allows (about 8.2 us later), to a list
       that closes class 3 there for 2 us or keeps it open. B must never
       run into the closed gate. When the request came at or after X, B
       may have been chosen before it and must be off the wire by the
       switch. With the request microseconds ahead, the switch falls
       inside B's wire time, and at least one B must wait for the new
       list's window.
     - one SWEEP line per point (strobe from X, B's start from X and
       from the switch), frames held back, frames possibly chosen before
       the request, frames held past a closing switch
   * - gates_entry_sweep
     - gates_request_sweep with the list already pending when A starts,
       and an entry write to the pending list placed around X instead of
       the request. The write closes class 3 for the first 4 us of the
       new cycle, or closes another class.
     - as gates_request_sweep
   * - gates_switch_window, gates_switch_window_edge
     - A class-5 frame (60, 1,514, 3,526 and 9,212 bytes, best effort or
       held and due 2 us before the switch) arrives while a change is
       pending, under a list that never opens class 5. The new list opens class 5 at the switch instant W for
       the frame's need plus 32 ns plus a margin, alone or with a shorter
       second window. The frame must not be dropped and must start in
       that first window. The margins are 5 to 64 ns in
       gates_switch_window and 0 to 4 ns in gates_switch_window_edge,
       each with W at three places between two clocks.
     - one WINDOW line per frame (start after W)
   * - gates_guard_edge
     - Held class-4 frames of 60, 61, 62, 1,000, 1,514, 4,937 and 9,212
       bytes, each due so that S plus its need lies 7, 3, 2 or 1 ns before,
       exactly at, or 1, 3 or 7 ns after the close of its 10 us window. At
       or before the close the first beat must follow S within 2 cycles.
       After it the frame must wait for the next window, 10 us later.
     - one EDGE line per frame, frames held for the next window
   * - gates_min_window
     - Held class-6 frames of 60, 1,514 and 9,212 bytes in a window of
       exactly their need plus 32 ns, which must start within 160 ns of
       its opening, and in one of a nanosecond less, which must be
       dropped (R2E_DROP_GATE_WINDOW). Then a list of 40 entries of
       17 ns and one of 2 us, with class 1 open for 340 ns and 323 ns
       either side of one closed 17 ns entry, and best-effort traffic of
       classes 1 and 2 (class 1 frames over 201 bytes fit no window).
     - the three gate cover points (each must be hit)
   * - gates_gptp
     - gptp traffic through a 10 us list that holds every class back at
       times, then a switch to a 12 us list, with trim and slew. Every
       Sync correctionField must equal the model, and tshark must decode
       the same values.
     - Syncs checked, closed-gate cover point (must be hit)
   * - gates_moved_random
     - Best-effort radio frames of 60 to 9,212 bytes in all eight classes
       (stream 0xFFF, class from the PCP map) at line rate on the radio
       port, through random lists of 2 to 8 entries with windows of 200 ns
       to 30 us. R2E_QUOTA gives every class room to queue behind closed
       gates. Each round requests a list with a base time from 40 us
       before to 15 us after local time, and then moves its switch up to
       three times by a CHANGE write that replaces it or by an entry write
       to the pending list, three in four of them in the last 5 us before
       the planned instant W. No write lands less than 20 ns before W or
       in the 16 ns after it, which gates_moved_late covers clock by
       clock. Every frame must stay inside the windows of
       the list in force at each instant, and each request must give
       exactly one switch. The test fails if it checked no frame or moved
       no switch.
     - requests, CHANGE and entry writes, switches moved, writes in the
       last 5 us, frames on the wire at a moved W that started before the
       write, offered rate, frames checked
   * - gates_moved_rewrite
     - The running list closes class 0 or 7 for the first half of each
       8 us cycle (20 us for frames over 4,776 bytes), and a list
       requested about 20 us ahead opens it for the first half from its
       switch instant W, which lies 100 ns before the running list
       closes it. A best-effort frame of that class arrives shortly
       before W, and an entry write rewrites the pending list with the
       same values 39 ns before W, so the switch moves by at least
       8,192 ns. A 400-byte class 0 frame at its queue head about 140 ns
       before W is swept over 24 clocks of arrival against three write
       instants 4 clocks apart, so that it is chosen on either side of
       the write. Frames of 60 to 9,212 bytes of both classes follow,
       the long ones arriving about 2 us before W. Every frame must leave
       the wire before its gate closes under the list in force, and
       OPER_BANK and CHANGE_PENDING must show the outcome the model
       gives.
     - one MOVED line per point (write and frame from W, switch moved or
       taken), frames held for the running list, frames checked (must be
       every point's)
   * - gates_moved_change
     - gates_moved_rewrite with a CHANGE write of the same length, cycle
       time and base instead of the entry write. Its ``pready`` is swept
       clock by clock from 12 clocks before to 12 clocks after the
       instant 6 ns before W, and the frame's arrival over 24 clocks with
       the write fixed there. A write in the first two clocks at or past
       W still moves the switch, and a later one requests a new change.
     - as gates_moved_rewrite
   * - gates_moved_late
     - Both kinds of write in every clock from 2 before to 5 after W,
       with a 400-byte class 0 frame and a 7,955-byte class 7 frame about
       2 us ahead, and W at three places between two clocks. Then 20
       points with W on a multiple of 2^32 ns, where the switch comes a
       clock later, and the write 0 to 9 ns after W. A write before W
       must move the switch and one 3 clocks after W must not.
     - as gates_moved_rewrite, switches taken back by a write in each
       clock after the first at W
   * - gates_list_off
     - A list keeps classes 1 to 6 closed for 90 us of every 100 us.
       Once it has run, QBV_CTRL is written with ENABLE 0 while three
       frames wait behind the closed gates. They must leave one after
       another, each within 1 us after the write plus the wire time of
       the frames that left ahead of it, and none earlier. Frames of the
       closed classes (60 to 9,212 bytes) then arrive on an idle path
       while the list, still running with ENABLE low, would keep them
       closed for 10 us or more, usually over 40 us. Each must start
       within 1 us of its last beat on ``s_radio``, which covers the 200
       cycles to egate that the order check allows, the verdict and the
       fetch. Held frames due in that closed time must start within 2
       cycles of S. With ENABLE low QBV_STATUS must read OPER_VALID 1,
       CHANGE_PENDING 0 and OPER_BANK 1. ENABLE 1 alone must bring the
       list back at its running phase, and a CHANGE written with ENABLE
       1 after another stop must keep that list in force until the
       switch. A frame sent into a closed gate then must start within
       160 ns of the opening it waits for, and 100 frames follow under
       the new list.
     - one LISTOFF line per measured frame, longest delay with ENABLE
       low, least closed time ahead of such a frame
   * - gates_before_switch
     - No list is in force before the first switch, so every gate must be
       open. The test sets ENABLE with no request, and then requests a
       first list whose base lies 300 us ahead. That list closes classes
       0 to 6 for 14 us of every 20 us and has no window for a 9,212-byte
       class 0 frame. In both intervals each class sends a best-effort
       and a held frame alone on an idle path, and a class 0 jumbo of each
       kind follows while the change is pending, all at least 40 us
       before the switch. A best-effort frame must start within 360
       cycles of its tlast on ``s_radio`` (the unit latencies add up to
       about 65), a held frame within 2 cycles of S, and
       R2E_DROP_GATE_WINDOW must not move. QBV_STATUS must read 0 with
       ENABLE alone and 0x2 while the change is pending. After the
       switch the gate model checks traffic of every class against the
       list.
     - one BEFORE line per frame (delay after tlast or S), largest
       delays, status reads while pending
   * - gates_first_request
     - A first list requested with ENABLE already set. Time is loaded to
       5,000,000,000 ns and streams 1, 2 and 3 are held in classes 5, 0
       and 7. The list is 0x80 for 14,000 ns and 0xFF for 6,000 ns in a
       20,000 ns cycle with base W = 5,000,384,000 ns, and CHANGE is
       written near 5,000,084,444 ns. QBV_STATUS must read 0, then 0x2,
       then 0x5. Until W every frame must start within 360 cycles of its
       tlast and every held frame within 2 cycles of S, among them an
       859-byte class 0 frame and a held class 0 frame that ends about
       3 us before W, and R2E_DROP_GATE_WINDOW must not move. A 1,500-byte
       class 0 frame whose tlast comes 800 ns before W must start at
       W + 14,000 ns, and after the switch frames of classes 0 to 6 must
       start in the first window of the new list that fits them.
     - one FIRST line per frame (delay after tlast or S), start after
       the window opens
   * - gates_first_request_small, gates_before_switch_small
     - gates_first_request and gates_before_switch on ``abt_tb_small.f``,
       at the layout sizes.
     - as the full-size tests
   * - gates_first_guard
     - With ENABLE set and no list in force, a first list is requested
       four times, each request replacing the last, and the fourth comes
       into force 40 us later. The new list closes class 0 at W and opens
       it at W + 3 us, keeps classes 2 and 3 open at W for 3 us and 1 us,
       opens classes 4 and 5 only from W + 8 us to W + 12 us and never
       closes class 7. Held frames due 150 to 350 ns after a CHANGE
       write, and a 6,000-byte and a 9,212-byte frame at their heads about
       50 ns after one (W 8,692 ns ahead for the jumbo), must leave at
       once while W is not yet known. A frame that fits before its close
       under the new list, including held frames whose S + need lies
       exactly at W or at W + r, must start within 360 cycles of its tlast
       or 2 cycles of S. One that would run 1 ns or more past it must
       start in the window the new list opens, within 360 cycles of the
       opening. A frame too long for the new list is sent when it fits
       before W, is not dropped before the switch and is counted once in
       R2E_DROP_GATE_WINDOW after it. QBV_STATUS must read 0, then 0x2,
       then 0x5.
     - one FIRST line per frame (delay after tlast, S or the opening)
   * - gates_first_changes
     - No list is in force and a first list is pending. It closes classes
       0 and 1 for the first 50 us of its 100 us cycle and classes 2 to 6
       for the third quarter, and never closes class 7. Six rounds, each
       from reset, apply one change while the list is pending: steps of
       +5 and +100 us, steps of -5 and -100 us, an entry write and a
       second CHANGE 4 us before W, ENABLE cleared and set again, and a
       base in the past. After each, every class sends a best-effort and
       a held frame alone on an idle path. A best-effort frame must start
       within 360 cycles of its tlast and a held frame within 2 cycles of
       the model's S. QBV_STATUS must read 0x2, the model's switch instant
       must be the one the specification gives, and R2E_DROP_GATE_WINDOW
       must not move. At W a held class 1 frame and a class 0 jumbo that
       cannot end before W must start within 2 us of the window 50 us
       later. A held class 4 frame that runs past W inside its window,
       and arrives at least 1 us before its S behind the jumbo, must start
       within 2 cycles of S. The gate model checks every frame and the
       traffic after each switch.
     - one FIRST line per frame, largest delays after tlast, S and the
       window opening
   * - hop_reset
     - Two resets of A in mid-traffic, each with a frame open on
       ``m_radio``, both directions running. The cut frame joined to the
       closing frame must be dropped at B, and B must resync to A's
       sequence numbers, which start again at 0. A's time is then loaded
       from B's.
     - frames cut and joined, resyncs at B
   * - reconfig_traffic
     - Both stream tables rewritten at random while both paths run.
       Ethernet entries change key, class and valid, so that lower entries
       take over keys. Half of these writes take the key of the next frame
       and are issued from 4 cycles before its first beat to 1 cycle
       after, so that they meet its lookup on both sides of the compare
       cycle (a model that sees writes one edge late fails). Radio entries
       change hold and valid, and held streams are class 7.
     - table writes
   * - parse_config
     - E2R_MAX_LEN and R2E_MAX_LEN drawn from 60 to 2,000 with frames one
       byte under, at and over each, random PCP maps and default classes
       on both paths, and an untagged Ethernet entry that must take
       untagged frames of its DA and no tagged ones.
     - the two MAX_LEN values
   * - egress_priority
     - Rounds of 40 frames of random class behind a stopped MAC. Once it
       runs, frames must leave ``m_eth`` highest class first, from the
       third frame of a round on.
     - frames checked for order
   * - seq_config
     - SEQ_FORWARD_LIMIT from 65 to 4,000 and SEQ_RESYNC_RUN from 1 to 12,
       with jumps of exactly the limit and one more, duplicates, frames
       behind the window, and runs of out-of-window frames one short of
       the resync run or reaching it. Drops, gaps and resyncs equal to
       the model.
     - the two settings, gaps and resyncs
   * - qbv_ignored
     - Writes of a cycle time of 2^30 ns or more, first with no list in
       force and then with one, and of a list length of 0, must be
       refused with ``pslverr`` and leave QBV_STATUS and the stored values
       as they were. A legal request between them switches, and traffic
       then runs through the list in force.
     - frames checked against the windows
   * - slew_rate_zero
     - A slew written with TBASE_SLEW_RATE at 0 must leave TBASE_BUSY low
       and the increment unchanged over 10,000 cycles. A slew of +10 ns at
       the largest rate must then add exactly 10 ns.
     - none
   * - steps_forward_many
     - Thirteen forward steps at both ends, 60 to 120 us apart, of one turn
       (524,288 ns), 600 us, two, five and eight turns, 10 ms, 1 s and a
       turn and one slot, a pair (1 ms and 0.7 ms) and a run of three
       3-turn steps 36 cycles apart. Held frames of four streams arrive
       every 300 to 900 cycles throughout.
     - frames passed over, longest wait after a step, order checks
   * - steps_close_pair
     - Six pairs of forward steps of one to 19 turns, 1, 2, 5, 10, 15 and
       20 us apart, with frames judged between them.
     - frames passed over, longest wait after a step
   * - steps_mixed
     - Backward steps of 100, 150 and 50 us at this block alone, each
       undone later by a forward step at this block alone, and forward
       steps of 1.5 and 2.5 turns at both ends with up to two offset
       records live. Frames arrive with R below, between and above the
       boundaries, and through the 2.5-turn step.
     - records live at the forward steps
   * - steps_edge
     - Steps of 100 us, 300 us, one, 1.5, two and eight turns, each landed
       in a chosen cycle, with frames held whose S is the last instant
       before the step (T0), the first one after it (T1, for the two steps
       shorter than MAX_HOLD) and a nanosecond to each side. T0 and T1 are
       predicted from ``time_o`` and checked after the step.
     - step latency, edge frames
   * - steps_random
     - Two backward steps of 100 us with held traffic between them, then
       twenty seeded bursts. Most are one to four forward steps of 100 us
       (1 to 100 us for one in five), drawn from nothing between writes (a
       step of the same size then needs only its committing write and
       is written once STEP_PENDING reads 0) to 12,000 cycles apart.
       The others are backward steps of the same sizes at this block
       alone, written with arrivals paused, often a second one 15 to 40 us
       after the first and sometimes forward steps closely after. Trim
       changes of up to 25 ppm and slews of up to 30 ns come between the
       bursts. Held frames of four streams arrive throughout. The step
       checks below apply, every forward step must show at ``time_o`` with
       the size written, and two offset records must be live at once by
       the model (sampled every 64 cycles).
     - steps written, records live, frames passed over
   * - steps_sub_turn
     - Six episodes of two to five forward steps of 0.3 to 0.95 turns, up
       to 3,000 cycles apart. Every second episode starts with a step of
       1.2 to 3 turns and puts the others in its sweep. A backward step of
       100 us comes before some episodes, so a record is live across them.
     - as steps_random
   * - hop_steps_random, hop_steps_sub_turn
     - The same at B while A sends 2 Gb/s of scheduled traffic of 16
       streams through a modem of 20 to 100 us delay, with BRIDGE_DELAY
       230 us at B. Forward steps are taken by both ends or by B alone,
       two at most in a burst, because frames in the modem lose the hold
       that a common step passes. Backward steps are taken by B alone with
       the modem paused, and hop_steps_random starts with two of them.
     - as steps_random
   * - steps_refused
     - Eight pairs of committing step and load writes in adjacent APB
       transfers, four right after a 2.5-turn step and four from an idle
       block. The second of each pair must get ``pslverr`` and change
       nothing: one change at ``time_o``, the committed values read back,
       IRQ_STATUS.STEP and the counters as the model has them.
     - refusals, longest wait
   * - steps_load_wait
     - A load from an idle block, then four loads written 0 to 4,500 cycles
       into a sweep. Each must land at its value plus every increment
       from 7 cycles after ``pready``, computed from ``time_o``, and LOCAL_TIME must read the time without the load
       while it waits.
     - waits
   * - steps_qbv_busy
     - Steps of 30 us written right after a Qbv change request with a base
       time in the past, and pairs of -20 us steps 40 cycles apart with and
       without a change pending. The gate model checks every window.
     - waits, refusals
   * - steps_hold_ahead
     - Forward steps of 0.95, 1.95, 0.95 and 0.95 turns, twice, then ten
       one-turn steps, each written as soon as STEP_PENDING reads 0, with
       frames held. No no-buffer drop.
     - frames passed over, longest wait
   * - steps_ahead_of_loader
     - Three +400 us steps, each followed during the walk by 36 frames, 27
       of them due 290 to 390 us ahead, so more than a turn ahead of the
       loader.
     - frames a turn ahead of the loader
   * - steps_load_sweep
     - A 2 ms load with 60-byte held frames at radio line rate from 10 us
       before to 30 us after it. Every release is checked against its S,
       and no frame admitted after the load may hold up a due one.
     - frames through the sweep
   * - csr_clear_race
     - A read and a clear in back-to-back transfers placed around one
       drop (an Ethernet runt, a bad trailer CRC and a duplicate), over
       eleven offsets each. The clear is a write to the counter,
       COUNTER_CLEAR or a write of 1 to IRQ_STATUS. With the drop's
       interrupt cause enabled, ``irq`` gives the edge at which the drop
       was added, so every trial has an exact expected read and final
       value. Each kind of clear must meet a drop in its own execute cycle
       and in the execute cycle of the read at least once.
     - trials in each relation, cycles from the first beat to ``irq``
   * - csr_map_sweep
     - Every word offset of the window (mapped ones read without error,
       the rest fail both ways), byte offsets 1 to 3 of every register,
       and no change from any refused write. Reserved bits set on every
       writable field read back as 0, and the range checks of SLOT_LIMIT,
       the sequence window, MAX_LEN, the list length, the reservations
       (1,901 accepted, 1,902 refused) and the increment see only their
       field. Writes without the command bit of CTRL, QBV_ENTRY_CTRL and
       TABLE_CTRL change nothing.
     - unmapped words
   * - small_table_range
     - In the 16-stream build, TABLE_CTRL writes to both tables with
       INDEX 16, 17, 31, 32, 64, 128, 200, 254, 255 and two random values
       past the table, with and without WRITE, must get ``pslverr`` and
       leave INDEX, the read-back and all 16 entries unchanged. So must
       INDEX 16 with reserved bits set, while selects of entries 0, 5
       and 15 are accepted. Staging words of any value are taken and read
       back, including words whose low byte reads as 16 or more (DA_LO
       0xFFFF_FFFF or 0x0000_001F), and they land in the entry. Frames to
       entries 0, 7 and 15 must then carry the entry's stream index and,
       queued behind class 0 frames at a stopped port, leave by the
       entry's class. Radio frames for entry 9, written without VALID,
       and for indices 16, 17, 200 and 255 are dropped as unknown stream,
       and a held frame of entry 15 leaves at its S.
     - table accesses, entries compared
   * - csr_reset_access
     - A reset 1,000 cycles into a write waiting for INIT_DONE, one in the
       setup phase and one in the pready cycle, each followed by a correct
       transfer. Fifteen back-to-back transfers from the first cycle after
       two resets, the first answered in the cycle after ``s_eth_tready``
       rises and each of the rest in exactly three cycles. A reset while a
       load waits behind hold's sweep clears it, and it never shows at
       ``time_o`` in the 15,500 cycles after. A reset during a slew and
       during a trim multiply brings back the reset increment exactly.
     - cycles to the first answer
   * - csr_time_read
     - 900 snapshot reads of LOCAL_TIME, SCHED_TIME and SCHED_OFFSET across
       a carry into NS_HI, with a trim running and a fractional schedule
       offset. Each value must equal ``time_o`` (plus the offset) in the
       cycle of the low-word read, also when the higher words follow after
       a pause or are read twice. Fifteen more reads execute from two
       cycles before to two cycles after the cycle in which a step shows,
       and take the offset of their own cycle. Gate list and Ethernet
       table entries are read in the transfer right after a new index, and
       the higher words of a read-back come from its snapshot after a new
       index or a rewrite of the entry.
     - reads of each kind
   * - csr_tbase_rate
     - The increment at ``time_o`` after trims of 25,600, -1, -3,000,000
       and 2^31 - 1 (the first two over 2^17 cycles, which resolves one
       unit of 2^-32 ns) and after a new base increment with a trim,
       against the trim formula of the time base section. Slews of +1.5,
       -0.75 and +2 ns plus one unit, a slew replaced by another and one
       cancelled by rate 0, checked in every cycle against the documented
       first and last adjusted cycles and in total. A SLEW_RATE written
       during a slew must not change it.
     - adjusted cycles of each slew
   * - csr_free_level
     - Frames parked behind a stopped egress port in each direction. The
       FREE_LOW bit stays clear with the threshold equal to the free cells
       and is set with one more, survives a clear while the level
       persists, and clears once the frames have left. ``irq`` follows
       IRQ_ENABLE from the pready cycle of its write.
     -
   * - csr_staging_pending
     - While a load waits behind hold's sweep, the low words of a step and
       of a load are written and taken, and both high words are refused.
       The committed values read back unchanged. The step and the load
       are then committed by their high words alone and must land with
       the words staged during the wait (time_o, the committed values and
       SCHED_OFFSET).
     -
   * - csr_step_status
     - Steps of +1 and -1 us and loads 5 ms ahead and 300 us back on an
       idle block, and a step behind the load's sweep, each followed by
       back-to-back STATUS reads. STEP_PENDING must read 1 in the first
       read, the change must show at ``time_o`` 7 cycles after the last
       read of 1 at the earliest and 6 after the first read of 0 at the
       latest (exactly 9 or 12 cycles after pready on an idle block), and
       ``irq`` must rise two cycles after it shows.
     - cycles from pready to the change
   * - r2e_cut_sweep
     - Radio frames cut at every byte of the trailer and of the last inner
       beat, with the trailer gone, and runs of 1- to 34-byte frames (some
       with the modem error flag), for inner lengths of 60 to 2,990 bytes.
       The same cuts around an R2E_MAX_LEN of 1,000 and of 9,212 bytes,
       where a cut that leaves the inner frame over the limit is oversize
       and one that does not is a CRC error. Each cut frame is followed by
       a good frame of the same stream. The radio port runs at full beat
       rate with bubbles inside frames, so the shortest cut frames end in
       consecutive cycles, and ``m_eth`` stalls 25% of the time. The test
       counts its own cut frames against the parse drop counters and its
       good frames against R2E_SENT.
     - drops per reason
   * - r2e_slot_overflow
     - Held frames of six streams in classes 6 and 7, SLOT_LIMIT plus 3 in
       one slot and SLOT_LIMIT in the next, so that the sorter holds two
       full slots. Some are due in the same nanosecond, and every third is
       a Sync. Six bad frames due in the same slot and four retry copies
       arrive among them, and exactly 3 frames must overflow and 4 be
       dropped as duplicates. SLOT_LIMIT is 0 to 8 over eleven rounds. The
       frames arrive 80 us ahead, 3 us late (straight into the sorter of a
       slot already passed), split with the last five 1 us late, or split
       with the last five sent 1,000, 600 or 300 ns before the slot, so
       that they meet its load.
     - release figures, late releases
   * - r2e_sweep_overflow
     - Three slots of held frames (11, 11 and 8 at SLOT_LIMIT 8) with bad
       frames and retry copies, sent while hold sweeps its wheel after the
       start-up load and after two loads of 2 ms, so that the overflow test
       runs on the sweep queue. The test checks that the batch ended within
       5,500 cycles of the load, and that exactly 6 frames overflow.
     - release figures
   * - r2e_slot_turns
     - One slot index filled past SLOT_LIMIT 6 in turns 0, 1, 2, 8 and 9
       of the wheel, turn 1 in real time and the others after forward
       steps of at most 0.9 turns. Eight turns later a slot entry carries
       the same turn bits. Rounds alternate between frames listed 60 us
       ahead and frames 3 us late, and each must give exactly 3 overflow
       drops.
     - release figures, steps
   * - r2e_policy_edges
     - Held frames 500 ns and 2 us either side of MAX_HOLD and of
       LATE_TOLERANCE, sent one at a time, at 100 us and 2 us and then at
       503,776 ns and 20 us, the largest sum the wheel allows. Each setting
       must give exactly 2 too-early drops, 2 late drops, 2 late releases
       and 12 frames sent, tighter than the model's 2 us margin.
     - release figures
   * - r2e_pool_full
     - ``m_eth`` stops for 300 us while best-effort frames of stream 0xFFF
       fill the shared pool of the radio-to-Ethernet buffer, and 120 frames
       follow, most of them bad (oversize and cut jumbo frames, CRC and
       version errors, unknown streams, modem errors and runts). Each bad
       frame must count under its own reason and never as no buffer, which
       the test checks against the parse counters, and held class-7 frames
       due after the restart must fit their reservation. After the restart
       best effort must be admitted again.
     - drops per reason
   * - r2e_bad_mix
     - Use case 2 with eight streams and stream 0xFFF: cuts anywhere and
       inside the trailer, bad CRCs (also of stream 0xFFF), bad versions,
       unknown streams, retry copies of one of the last 16 good frames,
       modem errors on any beat, early tlast, timestamps 1 s off, late
       frames inside and beyond LATE_TOLERANCE, frames beyond and just
       inside MAX_HOLD, oversize frames at R2E_MAX_LEN 2,000 and held Syncs
       with EGRESS_LATENCY 1,234, at full beat rate with bubbles, ``m_eth``
       stalls and a gate list that closes every class for 3 us in each
       20 us. Stream 3 falls silent for 420 us (SEQ_TIMEOUT 5 slices) and
       restarts 20,000 numbers back, which must count exactly one resync.
     - frames of each kind, drops
   * - r2e_max_len_change
     - R2E_MAX_LEN is rewritten 10 to 60 cycles after the first beat of a
       radio frame, or 8 to 16 beats before its tlast, at full beat rate
       and at 10 Gb/s. The inner length lies between the old and the new
       value, either one byte over the lower value or within 16 bytes
       under the higher one, so that the frame with its trailer is longer
       than a value that its inner frame meets. The frame must be judged
       by the value at its first beat, and a frame of the same length that
       follows by the new value, so exactly one frame of each pair is
       dropped as oversize and the other leaves ``m_eth``.
     - frames oversize by the value at their start and at their end
   * - egate_cycle_remainder
     - Three lists whose cycle time is not the sum of their intervals,
       under ``m_eth`` stalls. The first (10,007 ns) ends 2,507 ns short,
       so its last entry runs to the cycle end, and has a closed entry of
       interval 0 between two open ones. Class 1 then keeps a 7,007 ns
       run, so its 7,000-byte frames must be sent and no frame dropped.
       The second (9,999 ns) overruns its cycle, so entry 2 is cut to
       1,999 ns and entry 3 never runs, and it switches in at a base off
       the first list's grid. The third has six 17 ns entries in a row,
       is requested while another change is pending and is changed by an
       entry write before it switches. The model must see three switches.
     - the three gate cover points (each must be hit)
   * - egate_closed_jumbo
     - Every gate closed for 12 us of a 30 us cycle, longer than a jumbo
       on the wire. Held frames of classes 1 to 7 fall due 1 to 3 us into
       the closed time, and a 9,212-byte and a 1,000-byte best-effort
       frame of class 0 queue behind the closed gate. At the opening the
       first frame must start within 160 ns, all nine must start in the
       18 us window, and they must leave in class order 7 to 1, then the
       two class 0 frames in arrival order. Six rounds.
     - one CLOSED line per frame
   * - egate_sync_classes
     - Tagged Syncs with every PCP and untagged Syncs, 61 to 299 bytes
       and odd, with ``m_eth`` stalls and a nonzero EGRESS_LATENCY. Then
       held Syncs on an idle port whose S plus need lies 2 or 1 ns
       before, at, or 1 or 2 ns after the close of their 10 us window,
       with the same rule as gates_guard_edge. Every correctionField
       must equal the model, tshark must decode the same values, and
       every Sync sent must be checked.
     - one EDGE line per held Sync
   * - egate_stall_window_end
     - Class 4 open for 10 us of every 20 us and ``m_eth`` stalling 30%
       of clocks. A held frame A of 1,000 to 9,212 bytes is due with 2 ns
       of its window to spare, and a held frame B, 200 bytes longer, is
       due 100 ns later and fails the guard band. B must start in the
       next class 4 window and nothing may be dropped, while class 5
       best effort waits for the close.
     - one STALL line per round

Every step test reads the R2E no-buffer counter and fails on any drop.
Steps now reach hold one at a time, so a test whose case was a step
arriving while another is handled can no longer run. steps_epoch_alias,
which stepped a turn or more in runs 36 cycles apart, was replaced by
steps_refused, and the hold unit tests of that kind by those listed in the
hold unit document.

The CI list is ``dv/top/tests.list``. ``dv/top/long/tests.list`` holds the
longer runs of the line-rate tests, of hop_sched_reserve and of
steps_random (100 bursts), hop_seq_wrap, and hop_steps_sub_turn_long, which
runs hop_steps_sub_turn with 1 Gb/s of traffic, a modem delay of 20 to
150 us, BRIDGE_DELAY 200 us and 300 us of settling before the first step.

Each acceptance figure of the requirements' use cases is measured at the
top level by these tests:

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Use case
     - Acceptance
     - Tests
   * - 1
     - 99.9% of 100,000 scheduled frames on an idle port and open gate
       start within 2 cycles of their release time, none later than one
       maximum frame plus 2 cycles, and misses are printed
     - ``make test-long-hop`` (100,000 frames or more),
       hop_constant_delay, and the bound in every test with held frames
       (corner_jumbo_block stresses it)
   * - 2
     - every bad frame in exactly one drop counter, good frames unaffected,
       2,048 free cells after the drain, no hang
     - bad_radio, r2e_bad_mix, r2e_cut_sweep, r2e_slot_overflow,
       r2e_sweep_overflow, r2e_slot_turns, r2e_policy_edges,
       r2e_pool_full. Every traffic test compares all counters and both
       free-cell counts after its drain, and the watchdog fails a hang.
   * - 3
     - no scheduled frame lost, drops only of best effort over quota
     - hop_line_rate, hop_line_rate_small, hop_line_rate_jumbo,
       hop_sched_reserve, hop_sched_bunch
   * - 4
     - order kept, and no frame held beyond MAX_HOLD plus one slot, with
       trim and 100 us steps while frames are held
     - hop_time_changes, corner_backward_step, held_floor_record,
       steps_random, hop_steps_random, steps_sub_turn,
       hop_steps_sub_turn
   * - 5
     - every Sync correctionField equal to the model's residence time
     - hop_gptp and gptp, both also decoded by tshark

Use case 1 runs at full size with ``make test-long-hop``.
``dv/run_shards.py`` builds the hop testbench with ``-O3`` and runs
hop_constant_delay as eight shards of seeds 101 to 108, each with 14,000
frames of 60 to 512 bytes at 4 Gb/s. ``--jobs`` sets how many shards run at
once (``SHARD_JOBS``, 4 by default), and ``--jobs 1`` runs them one after
another. Each shard makes every check of the CI test. The summing step then
adds the shards' release counts and fails when a shard is missing, crashed,
timed out or printed no count line, when fewer than 100,000 frames were
measured on an idle port, when fewer than 99.9% of them started within 2
cycles, or when a delay exceeds the limit. It prints the misses of every
shard.

Release measurement
-------------------

For a held frame the scoreboard takes schedule time at the handshake of
its first beat and subtracts S. The delay in cycles is that difference
divided by the increment. A release before S is an error. A frame counts
as on an idle port when the previous frame's wire time ((L + 24) x 0.8 ns
from its first beat) ended before S and the MAC sink had no random stalls.
Use case 1 passes when at least 99.9% of those frames start within 2
cycles, and no held frame starts later than one maximum frame
((9,212 + 24) x 0.8 ns, 2,662 cycles) plus 2 cycles after S. Misses are
printed with their stream and S.

Three kinds of frame are left out of the 2-cycle share. A frame that
reaches hold less than 2 us before S cannot be staged in time, and one
that arrives with S already past (within LATE_TOLERANCE) is measured from
its last beat on ``s_radio``. Such frames can bunch up behind each other,
so the bound applies only to frames that arrive at least 2 us before S,
and the largest delay of the others is printed. Held frames due close
together leave one after another. A frame whose S falls inside the wire
time of the frame ahead of it, when that frame was also held and due no
later, is measured from the end of that wire time instead of from S, with
the same bound, and these frames are counted on a line of their own. After a forward step every frame whose S was skipped leaves at
once, so frames with S up to one step size after the step queue behind
that burst and are exempt from the bound as well. They are still checked
for order and for the hold limit. A frame due just before a forward step
that starts after it is measured in cycles, without the step.

Order is checked per stream by ingress time. A frame that reaches the
block only after a frame of its stream with a later ingress time has been
committed to egate (possible within LATE_TOLERANCE) cannot be put back in
order, so it is counted and not failed. The frame counts as in time when
its last beat came more than 716 ns before the other frame's S, which
covers 200 cycles from ``s_radio`` to egate and egate's commit up to
160 ns before S.

The step tests (``steps_*``) check more:

* A frame held before a forward step that passes its S must start within
  12,000 cycles of the step, not counting the wire time of the frames that
  left ``m_eth`` since the step. 12,000 cycles cover a sweep, its queue and
  the walk from the restart slot. For a run of steps less than 12,000
  cycles apart the limit counts from the last one, and is at least 18,000
  cycles after the first.
* Held frames of one class share an egate queue, so they must leave in S
  order across streams, with the same allowance for late arrivals.
* Only frames with S up to 60 us after a step are exempt from the release
  bound, instead of one step size.
* Frames due in the same nanosecond may leave in either order, because the
  sorter key has whole nanoseconds.

Gate windows
------------

Each end has a gate model that follows the Qbv registers from the APB
writes it sees (entries of the admin bank, list length, cycle time, base
time, ENABLE and CHANGE) and local time from ``time_o``. It computes the
switch instant from the specification (the first cycle start of the new
list at or after both the base time and T + 8,192 ns), computes it again
for an entry write to the pending list as for a new request, and keeps,
for every stretch of local time between steps, which list was in force.
Every frame
on ``m_eth`` must start with its class's gate open and leave the wire
((L + 24) x 0.8 ns after its first beat, at the pace of the MAC model)
before the gate closes, under whichever list runs at each instant. Until
the first switch, and while ENABLE is low, every gate is open, so the
check passes trivially in the tests without a list. The check does not
catch a frame that waits behind a gate that should be open.
gates_list_off, gates_before_switch, gates_first_request,
gates_first_guard and gates_first_changes measure that delay directly. The
model builds each list as the specification runs it: an entry of interval
0 lasts no time unless it is the last, the last entry and the first to
reach the cycle time end at the cycle time, and later entries are not
used.

Some instants are known only within a window, and the checker skips the
frames that touch one. These are the only allowances it makes:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Allowance
   * - APB write of CHANGE
     - None. The strobe is in the cycle in which ``pready`` is high, and T
       is local time in the clock after it.
   * - frame chosen before a change request
     - None. A frame chosen up to 5 clocks after the change request, or
       after an entry write to the pending list, is not judged against
       the new list. It must leave the wire before its gate closes under
       the list in force at each instant, like every other frame, and,
       because the 8,192 ns margin is longer than the longest frame,
       before the switch. The gates
       tests added with gates_request_sweep find every frame that may
       have been chosen by the strobe (a held frame from S less hold's
       128 ns lead, another frame from its last beat, or from an instant
       the test saw on ``m_eth``) and fail it if it is still on the wire
       at the switch.
   * - write just after the switch instant
     - None. The model takes the switch in the first clock at or past W
       and notes the switch clock, the clock after it (two after it when
       the high word of the nanoseconds changes into that first clock). A
       CHANGE or pending-list entry write whose strobe comes up to the
       switch clock takes the switch back, and the running list stays in
       force. Frame checks wait until the switch clock has passed.
   * - APB write of ENABLE
     - It acts in the clock after the strobe. Frames on the wire then, and
       frames that start within 288 ns after it, may have been committed
       before it and are skipped.
   * - step of local time
     - Frames on the wire at the step, and frames that start within
       288 ns after it (the 160 ns lead plus the 128 ns start allowance),
       may have been committed before it and leave as committed. Until
       85 clocks after the step only classes whose gate never closes may
       start.
   * - step with a change pending
     - The instant is computed again from local time after the
       realignment, taken anywhere from the step to 85 clocks after it.
       If that moves the instant by a cycle, frames between the two
       instants are skipped.
   * - MAC stalls
     - After a stall of the MAC model (random or disabled ``tready``)
       within 4,096 clocks, a frame may end past the close. Only its start
       is checked then.
   * - entry shorter than 6 clocks
     - The list is not checked while it is in force.

``wait_gate_switch`` polls QBV_STATUS and requires CHANGE_PENDING to fall
no earlier than the model's instant and no later than 3 clocks after it.

The gate-window drop is predicted when a frame enters the model. It is
certain when the list in force (or, with a change pending, also the new
list) has no window of the frame's class that holds its need plus 32 ns.
A frame that fits the list in force but not a pending or later requested
list may be dropped. A frame predicted certain to be dropped must not
appear on ``m_eth``. The drop counter must lie between the certain drops
and the certain plus possible ones, as for the other timing-dependent
reasons.

Held frames of a class whose gate closes in the list in force at S are
left out of the release figures, because the release target applies to an
open gate. They are still checked for order, the hold limit and the
window.

Proofs
------

``make formal`` runs the SymbiYosys proofs of bufm and hold at small sizes,
at most three tasks at a time, each with a limit of 480 s. A task passes
only on the result it expects, so a time-out or an undecided proof fails.
``make formal-long`` runs the deeper tasks, with limits of up to an hour.
The hold harness, its abstractions and the witnesses' steps are described
in the abt_hold unit document (section Proofs).

.. list-table::
   :header-rows: 1
   :widths: 20 16 14 50

   * - Hold task
     - Target
     - Depth
     - Shows
   * - ``order``
     - ``make formal``
     - 33, bounded
     - The hold properties with forward steps through the tbase handshake
   * - ``steps``
     - ``make formal``
     - 33, bounded
     - The same with steps in both directions
   * - ``cover``
     - ``make formal``
     - 33
     - Both kinds of sweep, the sweep queue, a backward step and a release
   * - ``first``, ``second``
     - ``make formal``
     - 33
     - One and two releases after a forward step
   * - ``release``
     - ``make formal``
     - 37
     - Three releases, one after a forward step and one after a backward
       step that follows it
   * - ``order_deep``, ``steps_deep``
     - ``make formal-long``
     - 37, bounded
     - As ``order`` and ``steps``, to the depth of the third release
   * - ``turn``, ``sweep``, ``replay``
     - ``make formal-long``
     - 48 to 52
     - A full turn of the loader, the end of a sweep and the admission of
       its queue

Results
-------

The CI list was run with seed 1 against the integrated design
(``python3 dv/run_tests.py --list dv/top/tests.list``, 5.1 minutes on 8
cores including both builds, with other jobs on the machine). The longest
tests are hop_constant_delay (264 s) and hop_time_changes (216 s).

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Result
     - Figures
   * - apb_regs
     - pass
     - every register's reset value and read-back equal to the register
       map, each out-of-range value it writes refused with ``pslverr``,
       initialization 2,052 cycles
   * - counters, reset_alone, reset_first_cycle, reset_traffic
     - pass
     - every drop reason equal to the model, APB read in the first cycle
       after reset done after 2,051 cycles, resets with all four ports in
       mid-frame
   * - e2r_path, bad_radio, gptp, corner_wrap, corner_backward_step,
       corner_jumbo_block, corner_sorter_full, held_basic, held_after_load
     - pass
     - 216 Sync values equal to the model and to tshark, largest release
       delay behind a jumbo 2,170 cycles (limit 2,662)
   * - held_spaced
     - pass
     - run with ``--only`` on one core, 57 to 75 s: 768 held frames, 69 on an
       idle port at S and all of them within 1 cycle of S, 699 behind the
       wire and all within 1 cycle of it being free (0 for every gap at
       or under the wire time), and at most 2 cycles after S at the
       MAC's pace
   * - e2r_quota_exact, e2r_ready_patterns, e2r_drop_burst,
       e2r_table_inflight, e2r_max_len_change, e2r_reset_stalled,
       e2r_full_rate
     - pass
     - run with ``--only`` on one core, 5 to 26 s each: 37 frames
       admitted and 16 refused exactly as the quota rules predict, every
       E2R_FREE_CELLS reading equal to the charged cells, 520 frames
       under the ready patterns, 28 of 60 frames oversize only by the
       E2R_MAX_LEN at their first beat, ``m_radio`` at 1.000 beats a
       cycle while a backlog of 65-byte frames drains
   * - e2r_reserve_change, r2e_reserve_change
     - pass
     - run with ``--only``, 8 and 11 s, on plain and coverage builds.
       After the change 120 frames admitted, 1 refused and 3 run out
       toward the radio, and 120 admitted and 3 run out toward Ethernet,
       with up to 2,047 cells charged and 1 free. Every free-cell reading
       equal to the charge, and 8 and 7 no-buffer drops in all. In the
       round after the drain 14 frames admitted and 4 refused each way at
       exactly 1,901 charged cells. The bufm checker's reserve flag is set
       and cleared once in each, and with the bound of
       a_charged_within_buffer made one cell stricter both tests fail in
       that round
   * - hop_constant_delay
     - pass
     - 1,498 held frames, all on an idle port, all within 1 cycle of S,
       largest hold 278,966 ns
   * - hop_line_rate, hop_line_rate_small
     - pass
     - 2.0 Gb/s scheduled and 8.0 Gb/s best effort offered each way, no
       class-7 frame refused, largest release delay 2,637 cycles
   * - hop_line_rate_jumbo
     - pass
     - run with ``--only``: 2.0 Gb/s scheduled and 8.0 Gb/s best effort
       offered each way, 41 scheduled frames over 1,514 bytes, 195 held
       frames released and no class-7 frame refused, 19 best-effort
       frames refused, largest release delay 2,590 cycles
   * - hop_time_changes, hop_gptp
     - pass
     - two backward and two forward steps seen, largest hold 335,318 ns
       (limit 400,256 ns), 212 Sync values equal across the hop
   * - held_floor_record
     - pass
     - 36 frames dropped at the floor, 15 frames late under the oldest
       live record, 325 releases on an idle port, all within 1 cycle
   * - hop_sched_reserve
     - pass
     - 2,001 scheduled frames, all released. Class 7 held up to 1,570
       cells (the model's bound, equal to the reservation). 912 held
       best-effort frames refused, at least 151 free cells, six jumbo
       blocks with 131 scheduled frames queued behind them, largest
       release delay 2,632 cycles
   * - hop_sched_bunch
     - fail with the former 1,570-cell reservation, now passes
     - With 1,570 cells, 38 of 3,001 scheduled frames were refused by B's
       buffer, 19 at each of the two aligned blocks inside the traffic.
       With the reset value of 1,612 cells every frame is released. Bunches of 26 and 26
       frames at A, 52 and 51 frames queued behind B's aligned jumbos.
       Class 7 needs up to 1,610 cells by the model, 40 more than its
       reservation, and at least 145 cells were free
   * - seq_timeout_load
     - pass
     - restart after 15 slices dropped as a duplicate, after 16 accepted,
       restarts after loads of 4,294,967,300 and 21,474,836,484 slices
       (4 modulo 2^32) accepted as new bases
   * - gates_switch, gates_step, hop_gates
     - pass
     - run with ``--only``: 389, 313 and 388 frames inside their windows,
       3 left as committed at a step, frames held back by a closed gate
       226, 120 and 208, by the guard band 21, 18 and 15, gate-window
       drops 11, 0 and 11
   * - gates_jumbo_switch
     - pass
     - run with ``--only``: one jumbo dropped after a switch to a 4 us
       window, one held back by the pending switch and sent in the new
       list's window, four sent before or across a switch
   * - gates_request_sweep
     - pass
     - with the 8,192 ns margin every frame B starts 97 ns after X. With
       the request within 12 clocks of X, B leaves the wire before the
       switch whichever side of X the request falls (29 of 60 points may
       have chosen B before it). With the request 2.5 to 7 us ahead and a
       closing list, B of 6,000 to 9,212 bytes waits and starts 2,058 to
       2,060 ns after W, and with an open list it starts at once and
       crosses W. The 8,000-byte B of the 1 us point fits before W
   * - gates_entry_sweep
     - pass
     - run with ``--only``: the same with the entry write, and the frame
       waits for the window 4 us after the switch (4,070 ns after W).
       Before the change the write 3, 2 or 1 clocks before X let the frame
       run up to 2,422 ns into the closed gate
   * - gates_switch_window, gates_switch_window_edge
     - pass
     - run with ``--only``: all 48 and 60 frames, best effort and held,
       start 86 to 88 ns after the switch, in the first window, also with
       the window exactly the need plus 32 ns
   * - gates_guard_edge
     - pass
     - run with ``--only``: frames with S plus need up to and exactly at
       the close start 1 cycle after S, and those 1 to 7 ns after it wait
       for the next window, for all seven lengths. Before egate took time
       ahead and time left in the same clock, those 1 ns before and
       exactly at the close waited for the next window
   * - gates_min_window, gates_gptp
     - pass
     - run with ``--only``: frames in a window of their need plus 32 ns
       start 69 to 71 ns after it opens, 23 gate-window drops, 183 frames
       checked inside their windows. 200 Syncs through gates equal to the
       model and to tshark, 123 frames held back by a closed gate
   * - gates_moved_random
     - pass
     - run with ``--only``, seed 1: 1,500 frames offered at 9.94 Gb/s,
       1,405 sent and all checked inside their windows, 75 gate-window and
       20 no-buffer drops. 46 requests, then 36 CHANGE and 40 entry writes
       with a change pending, which moved 70 switches. 58 of these writes
       came in the last 5 us before W, and 16 frames that had started
       before such a write were still on the wire at the W it moved.
       74 s of simulation on a plain build, and the same figures in 119 s
       on a coverage build. Seeds 2, 3 and 4 pass too on plain builds, with
       1,336, 1,382 and 1,366 frames checked and 63, 72 and 55 switches
       moved
   * - gates_moved_rewrite, gates_moved_change, gates_moved_late
     - pass
     - run with ``--only``, 34, 36 and 52 points, 51 to 85 s each on a
       plain build. Every frame was checked inside its windows and none
       was on the wire across W. With the switch moved, frames start
       when the running list opens their class again (W + 4,100 ns in
       the 8 us cycle, W + 10,100 ns in the 20 us cycle), 58 to 61 ns
       later. With the switch taken at W they start 52 to 77 ns after W.
       A write in the clock after the first at W took the switch back 9
       times, and one in the clock after that 6 times, all with W on a
       multiple of 2^32 ns
   * - r2e_cut_sweep, r2e_slot_overflow, r2e_sweep_overflow,
       r2e_slot_turns, r2e_policy_edges, r2e_pool_full, r2e_bad_mix
     - pass
     - run with ``--only`` (seed 1, about 1.5 million cycles together).
       An earlier version of r2e_cut_sweep, r2e_slot_overflow and
       r2e_bad_mix also passed with seeds 2 to 4. 455 cut or oversize
       frames in the parse counters (20 modem error, 126 runt, 11
       oversize, 298 CRC) and 423 good frames sent. 33 overflow drops
       and 44 duplicates in r2e_slot_overflow, 18 overflow drops from
       the sweep queue, 15 over five turns of one slot index, 84 held
       Syncs of full slots equal to the model. Too-early, late and
       late-release counts exactly as planned at both settings of
       r2e_policy_edges. 36 no-buffer drops and 89 bad frames under
       their own reasons in r2e_pool_full. In r2e_bad_mix 386 frames
       sent, 33 retry copies dropped as duplicates, one resync after the
       link loss and 34 Sync values equal to the model. Of the mutants
       in the mutant table, m21 (hold list) fails r2e_slot_overflow,
       r2e_sweep_overflow and r2e_slot_turns, and m16 (bufm admission)
       fails r2e_pool_full and r2e_bad_mix through the bufm checker. m12
       (parse) passes r2e_cut_sweep and r2e_bad_mix, and m25 (hold
       admission) passes r2e_policy_edges and r2e_bad_mix. Their unit
       tests catch both.
   * - r2e_max_len_change
     - pass
     - run with ``--only`` on one core, 25 s. Of 60 pairs, 31 first frames
       are oversize only by the R2E_MAX_LEN at their first beat and 29
       only by the value at their end, and 18 lie within 16 bytes under
       the higher value. R2E_DROP_OVERSIZE and R2E_SENT each rise by 60,
       and both buffers hold 2,048 free cells after the drain.
       With the model judging by the value at tlast instead, the test
       fails on frames sent to ``m_eth`` that the model had dropped.
       r2e_cut_sweep, r2e_bad_mix and parse_config, which also write
       R2E_MAX_LEN, pass with the model change.
   * - egate_cycle_remainder, egate_closed_jumbo, egate_sync_classes,
       egate_stall_window_end
     - pass
     - run with ``--only`` (seed 1, about 1.1 million cycles together).
       274 frames inside their windows across three switches, no
       7,000-byte class 1 frame dropped, 26 gate-window drops as the
       model predicted. After 12 us of closed gates the first frame
       starts 58 to 60 ns after the opening and all nine leave in class
       order. 205 Syncs equal to the model and to tshark, and held Syncs
       with S plus need at the close start 1 cycle after S while those
       1 or 2 ns after it wait for the next window. Frame B starts 10,059
       to 10,075 ns after the close in all 12 stall rounds

Use case 1 at full size was run with ``make test-long-hop`` (four shards at
once, 73 minutes on a machine shared with a layout run and other
simulations) on the design with steps applied one at a time and bufm's
commit queue. The one RTL change made after that run reads the slot entry
for stale frames in hold's admission, which only a forward step of a turn
or more makes, and this run has no step:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Scheduled frames sent, in 8 shards
     - 112,000
   * - Held frames released, all on an idle port
     - 111,562
   * - Started within 2 cycles of S
     - 111,562 (100%), none later than 1 cycle
   * - Misses
     - 0
   * - Largest delay (limit 2,662 cycles)
     - 1 cycle
   * - Largest hold (limit 400,256 ns)
     - 279,666 ns

The 438 frames that were not released are those the modem truncated or
flagged. Their 451 copies were dropped (221 modem errors, 92 runts and 138
trailer CRC errors), and 13 frames still arrived through a good duplicate.
The other 1,132 duplicates were dropped as duplicates. Every counter
matched the model in every shard.

held_floor_record and hop_sched_reserve were run alone
(``python3 dv/run_tests.py --list dv/top/tests.list --only NAME``), and
hop_sched_reserve_long from the long list. The long run released all 20,001
scheduled frames through 51 jumbo blocks (1,323 scheduled frames queued
behind them, largest delay 2,660 cycles). Class 7 again held at most 1,570
cells by the model's bound and at least 149 cells were free, so the
reservation covers this case with no cells to spare. Run
against two altered copies of the hold model, one without the floor and
one that retires a record at its boundary plus its own offset,
held_floor_record fails on frames that the block dropped as late and the
altered model expected on ``m_eth``.

The five step tests were run alone with seed 1 (``python3 dv/run_tests.py
--list dv/top/tests.list --only NAME``), against this tree and against the
hold unit before it took turn steps up one at a time (a 3-bit count of
turn steps, and a second turn step during a sweep started another sweep
after the first one's queue).

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 54

   * - Test
     - This tree
     - Earlier hold
     - Figures
   * - steps_forward_many
     - pass
     - fail
     - This tree: 722 held frames offered, 484 passed over by a step and
       released at most 568 cycles after it, 206 on an idle port all
       within 2 cycles, one late drop. Earlier hold: from 56 us after the
       three 3-turn steps, admission stalled for about 190 us, 75 frames
       were refused as no buffer with 1,927 cells free and 15 dropped as
       late, and frames admitted after the steps left up to 6,731 cycles
       after S and out of S order.
   * - steps_close_pair
     - pass
     - pass
     - 889 to 890 frames passed over, at most 1,759 cycles after the step,
       all in S order, 4 frames (1 with the earlier hold) refused as no
       buffer while admission was stalled
   * - steps_mixed
     - pass
     - pass
     - 221 frames passed over, at most 252 cycles after the step, 43 late
       drops, four offset records live by the model at the forward steps
   * - steps_edge
     - pass
     - pass
     - 24 edge frames, every step landed in its cycle with the predicted T0
       and T1, passed-over frames released at most 3,390 cycles after the
       step (the walk after the 300 us step)

All five also pass against this tree with seed 2 (``+seed=2`` added to the
test's plusargs).

hop_sched_bunch and seq_timeout_load were run alone in the same way.
hop_sched_bunch failed while the class-7 reservation was 1,570 cells, which
does not cover frames that reach the sending end bunched behind a jumbo. The
model's peak of 1,610 cells is exact only up to the first refusal, because
refused held frames stay in its count until the end of the run. With
``+class7_reserve=1610`` (R2E_QUOTA[7] written at B) the same run releases
every scheduled frame at a model peak of 1,610 cells. The bunch moves
7.39 us x 2.809 frames/us = 20.75 frames into the window that B must hold,
so the reservation this case needs is 1,612 cells (805.6 frames in
279.39 us), which is now the reset value. Run against a copy of the window model that takes the timeout
difference modulo 2^32 slices, seq_timeout_load fails on the 16 frames
after the two loads, which that model expects to be duplicates.

reset_held, corner_sorter_equal and seq_wrap_window were run alone with
seed 1, on a plain and on a coverage build (``python3 dv/run_tests.py
--list dv/top/tests.list --only NAME``, with ``--coverage`` for the
second), and both builds took the same path. hop_seq_wrap was run from the
long list (``python3 dv/run_tests.py --list dv/top/long/tests.list --only
hop_seq_wrap``).

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Result
     - Figures
   * - reset_held
     - pass
     - Before the reset 727 cells were in use toward the radio and 844
       toward Ethernet, 45 held frames were due 20 us or more later and
       142 frames were waiting in all. Every register then read its reset
       value, no frame left either port before 30 us after the latest
       stale S, and the 8 radio frames of the old streams were dropped as
       unknown
   * - corner_sorter_equal
     - pass
     - 64 releases in arrival order over four rounds, 4 overflow drops,
       largest release delay 299 cycles
   * - seq_wrap_window
     - pass
     - 5 duplicates, 10 out-of-window frames, SEQ_GAP 985 and one resync,
       equal to the plan and to the model, in 51,478 cycles
   * - hop_seq_wrap
     - pass
     - 66,000 frames back to back at 10 Gb/s and one wrap of A's number.
       Within 40 numbers of the wrap the modem duplicated 21 frames, cut 4
       copies and flagged 6. B dropped 17 duplicates, 6 modem errors and 4
       runts, counted 6 gaps (the model 6), and released 65,994 frames (one
       for every frame of which a whole copy arrived) in A's order, at
       most 2 cycles after S while ``m_eth`` ran at line rate. 1,636,022
       cycles

reset_held and corner_sorter_equal also pass with seeds 2 and 3, and
seq_wrap_window with seed 2. Run against a copy of the window model that
takes ``ahead`` and ``behind`` without the modulo 2^16 (a number across the
wrap counts as far away), seq_wrap_window fails with 32 errors: frames
that the block sends and the model drops, the planned totals against the
model's (3 duplicates, 35 out-of-window frames, no gap and 4 resyncs), and
the block's counters against the model's.

hop_seq_wrap sends at the full 10 Gb/s, a 60-byte frame every 24.19
cycles, now that both MAC models keep their wire schedule between clock
edges. B's egress keeps up with it, so the release delay stays within 2
cycles over all 66,000 frames.

The random step tests were run alone with seed 1 (``python3
dv/run_tests.py --list dv/top/tests.list --only NAME``), and again with
``+seed=2`` where stated, on plain builds.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Test
     - Result
     - Figures
   * - steps_random
     - pass
     - 41 forward steps (26 of them three cycles after the one before), 10
       backward steps, 9 trims and 5 slews. Two records live at once, and
       5 forward steps taken with both live. 1,534 held frames offered,
       621 passed over by a step and released at most 1,419 cycles after
       it, 322 released on an idle port, all within 1 cycle, largest hold
       220,617 ns (limit 400,256 ns), 74 late drops, 682,125 cycles. With
       seed 2 it passes too: 37 forward and 6 backward steps, at most 2,062
       cycles after a step.
   * - steps_sub_turn
     - pass
     - 28 forward steps (10 of them written during the sweep after a turn
       step) and 3 backward steps. 785 frames passed over leave at most
       8,801 cycles after their step, once and in order per stream and
       class, largest hold 298,923 ns, 3 frames refused as no buffer while
       admission stalls after the steps, which the model allows, 597,541
       cycles. Before hold took up forward steps of under a turn, one frame
       judged between the small steps of a sweep left after a frame of its
       class with an S 160 us larger.
   * - hop_steps_random
     - pass
     - 12 forward and 5 backward steps at B, two records live at once and 3
       forward steps taken with both live, 61 frames passed over and
       released at most 943 cycles after their step, 91 held frames on an
       idle port all within 1 cycle, largest hold 257,437 ns, 26 late and
       3 too-early drops, 346,969 cycles.
   * - hop_steps_sub_turn
     - pass
     - 14 forward steps (4 written during a sweep), frames passed over
       released at most 3,264 cycles after their step. With ``+frames=800``
       it passes too, with 29 forward steps, 12 of them during a sweep.
   * - steps_random_long
     - pass
     - long list, run by hand from the plain build with the list's
       plusargs: 217 forward steps (134 three cycles apart), 38 backward
       steps, 34 trims and 23 slews, two records live at once, 6,048 held
       frames offered, 2,874 passed over and released at most 2,106 cycles
       after their step, largest hold 317,783 ns, 2,436,884 cycles
   * - hop_steps_sub_turn_long
     - pass
     - long list: 37 forward steps at B, 16 of them written during a
       sweep, frames passed over released at most 3,449 cycles after their
       step, 122 held frames on an idle port all within 1 cycle. Before hold
       took up forward steps of under a turn, four frames passed over by
       the seventh step left 63,482 cycles after it (limit 18,000) and out
       of S order.

The four CI tests give the same figures on coverage builds
(``--coverage``), and steps_random and steps_sub_turn again after the gate
tests of main were merged. steps_sub_turn and hop_steps_sub_turn_long were
run again on plain builds once hold took up forward steps of under a turn. The five earlier step tests still pass with seed 1 after
the model's stall windows were widened for steps during a walk or a sweep.

Runs on other seeds
-------------------

CI runs every random top-level test on one seed. Before the release we ran
fifteen of them on other seeds, on plain builds and one simulation at a
time, 98 runs and 101 minutes of CPU time in all. Most runs also changed
the frame count, and some the seed of Verilator's random initial state, the
stream count, the frame lengths, the hold range, the scheduled load or the
modem delay, each within what the specification allows.

.. list-table::
   :header-rows: 1
   :widths: 28 10 12 30 20

   * - Test
     - Runs
     - Failed
     - Seeds
     - Cause of failures
   * - hop_constant_delay
     - 3
     - 0
     - 2 to 4
     -
   * - hop_line_rate
     - 3
     - 0
     - 1 to 3
     -
   * - hop_line_rate_small
     - 2
     - 0
     - 2, 3
     -
   * - hop_sched_reserve
     - 2
     - 0
     - 2, 3
     -
   * - hop_sched_bunch
     - 1
     - 0
     - 1
     -
   * - hop_steps_random
     - 3
     - 0
     - 2, 3, 5
     -
   * - steps_random
     - 14
     - 3
     - 1 to 9
     - testbench
   * - bad_radio
     - 9
     - 0
     - 2 to 9, 11
     -
   * - reset_traffic
     - 9
     - 0
     - 2 to 9, 11
     -
   * - hop_reset
     - 3
     - 1
     - 2, 3, 5
     - frame count too small
   * - reconfig_traffic
     - 8
     - 0
     - 2 to 9
     -
   * - gates_switch
     - 8
     - 0
     - 2 to 9
     -
   * - hop_gates
     - 3
     - 0
     - 2, 3, 5
     -
   * - held_basic
     - 21
     - 7
     - 1 to 10
     - testbench
   * - e2r_path
     - 9
     - 0
     - 2 to 9, 11
     -

No run showed a fault of the design. Every failure came from the
testbench, which was fixed, and each failing run passes on the fixed
testbench. held_basic with held frames up to 9,212 bytes at line rate
failed the release bound for frames that waited on ``m_eth`` behind other
held frames, counted a late release as certain for a frame the quota
might refuse, and read the free cells before the last held frames that
the quota had left open were due. held_jumbo_line_rate keeps that case in
the list. steps_random missed two live offset records on seeds 3, 6 and 8,
first because it sampled them only at step writes, and on seed 8 because
its bursts never made them. hop_reset with ``+frames=600`` sends fewer
numbers per stream than the window holds before it resets the sender, so
the restarted numbers are duplicates and no resync follows. The test needs
well over 680 frames (64 numbers for each of four streams in 3/8 of them),
and the list runs it with 800.

Stimulus files
--------------

``dv/tests/cases/gen_pcaps.py`` writes the pcaps with scapy from fixed
seeds. Frames carry no FCS, and their last 8 bytes are left zero for the
tag. The tshark check needs tshark on the path and fails the test when it
is missing.

Coverage
--------

Line and branch coverage is measured on the RTL under ``rtl/`` with
Verilator (``--coverage-line``, and ``--coverage-user`` for the cover
properties of the checkers) over the tests that ``make test`` runs. The
target is 90% of lines and 90% of branches in total, and every cover point
below must be hit.

``make test`` builds every testbench with coverage into ``build/cov`` and
keeps, for each test, its data file, its log and a digest of the build
command and of every source file Verilator read (``build/cov/manifest.json``).
``make coverage`` does not repeat that run. It checks that every test of
the lists has data whose digest still matches the sources, runs the tests
that have none or stale data (all of them when it is run alone on a clean
tree), merges the data with ``verilator_coverage`` and prints the figures
per unit and in total. It fails when a figure is below target, when a
test still has no fresh data after that, when a cover point is not hit,
or when it cannot parse a data file, a ``COVER`` line, the exclusion file
or the cover-point table of this document.

We run the tests once on coverage builds instead of running them twice,
because a second run of the CI lists costs more than the slower
simulation does. The mutants still build without coverage. Both targets
take ``JOBS=N`` (``dv/run_tests.py --jobs``, the CPU count by default) to
limit the builds and simulations that run at once on a shared machine.

Note that a coverage build can draw a different random path than a plain
build of the same test with the same seed (bufm_reset reset its block at
cycle 177,940 on one and 184,019 on the other). A test must therefore pass
on both. ``make test`` runs the coverage build, while ``dv/run_tests.py``
without ``--coverage`` and the mutants run the plain one.

What the figures count
~~~~~~~~~~~~~~~~~~~~~~

Verilator 5.052 has no branch figure of its own. ``--coverage-line`` puts
a counter on every statement block and on every arm of a decision, and
``verilator_coverage --write-info`` turns the block counters into line
records. We take the two figures from the merged data as follows.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Figure
     - Counted
   * - Line
     - Every line of ``rtl/`` with a line record (``DA``) in the lcov
       output of ``verilator_coverage``, that is every line inside the
       statement range of a counter. A line is hit when its count is at
       least one.
   * - Branch
     - Every arm counter. These are the then arm and the else arm of an
       ``if`` (labelled ``if`` and ``else``, the else arm counted even
       where the source has no ``else``), each arm of an ``if``/``else
       if`` chain from the first one on (``elsif``, the last ``if`` of
       the chain getting ``if`` and ``else``), each item of a ``case``
       including ``default`` (``case``), and both results of a ``?:``
       operator (``cond_then``, ``cond_else``). Arms are merged by source
       position, and an arm is hit when its count, summed over all
       instances and tests, is at least one.

Some decisions have no arm counter, so they are not in the branch figure:
a ``case`` without ``default`` has no counter for no item matching, a
``?:`` inside an assignment pattern gets none, and the terms of ``&&``
and ``||`` are not counted (that would need ``--coverage-expr``). The
``BRDA`` records that ``verilator_coverage`` writes are not used, because
it writes them only for source lines with more than one counter of any
kind, so they mix statement blocks with arms and leave out lines with a
single arm.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage_exclusions.tsv`` with the file,
the exact text of the source line (or ``*`` for a whole file) and the
reason. The text must match exactly one line of the file, so an
exclusion follows its line when the file is edited and fails when the
line is gone. Excluding a line removes the counters on it and everything
nested in the statements they cover, so the header line of a function
takes the whole function. Only code that no input can reach, functions
that Verilator evaluates at elaboration, and the simulation models of the
RAM macros may be excluded.

Results
~~~~~~~

``.ci/run`` was run on ``18228e5`` in a fresh clone on a machine with 8
cores. Its ``make test`` step built the testbenches for coverage and ran
the 215 tests of the lists, which all passed, and ``make coverage`` then
reported from their data in a few seconds. A coverage build used 28% more CPU time than a plain build on
bufm_random (29.1 s against 22.7 s) when that was last measured.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - parse
     - 331 of 331, 100%
     - 127 of 127, 100%
   * - tbase
     - 260 of 260, 100%
     - 103 of 103, 100%
   * - stamp
     - 189 of 189, 100%
     - 82 of 82, 100%
   * - bufm
     - 389 of 389, 100%
     - 194 of 194, 100%
   * - seq
     - 205 of 205, 100%
     - 83 of 83, 100%
   * - hold
     - 523 of 525, 99.6%
     - 200 of 203, 98.5%
   * - egate
     - 839 of 843, 99.5%
     - 355 of 363, 97.8%
   * - csr
     - 648 of 648, 100%
     - 305 of 305, 100%
   * - common (``rtl/common``)
     - 35 of 35, 100%
     - 26 of 26, 100%
   * - Total
     - 3,419 of 3,425, 99.8%
     - 1,475 of 1,486, 99.3%

There are 16 exclusions: the three RAM macro models, five constant
functions and the defaults of eight state cases. All 76 cover points of
the plan and all six cover properties of the checkers were hit.
``dv/coverage_report.py --missed`` lists the lines and arms that no test
reaches.

Cover points
------------

The scoreboards count the events below, and every top-level test prints
its counts as ``COVER name = count`` lines when it ends. ``make coverage``
sums them over the CI tests and fails when one of them was never hit.
Counters that a test prints but that are not listed here are shown as
extra and do not count.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Counters
     - Event
   * - ``e2r_drop_DropMacError``, ``e2r_drop_DropRunt``,
       ``e2r_drop_DropEarlyLast``, ``e2r_drop_DropOversize``,
       ``e2r_drop_DropNoBuffer``
     - Each drop reason of the Ethernet-to-radio path
   * - ``r2e_drop_DropMacError``, ``r2e_drop_DropRunt``,
       ``r2e_drop_DropEarlyLast``, ``r2e_drop_DropOversize``,
       ``r2e_drop_DropTrailerCrc``, ``r2e_drop_DropTrailerVersion``,
       ``r2e_drop_DropUnknownStream``, ``r2e_drop_DropNoBuffer``,
       ``r2e_drop_DropDuplicate``, ``r2e_drop_DropOutOfWindow``,
       ``r2e_drop_DropTooEarly``, ``r2e_drop_DropLate``,
       ``r2e_drop_DropOverflow``, ``r2e_drop_DropGateWindow``
     - Each drop reason of the radio-to-Ethernet path
   * - ``e2r_drop_DropStartup``, ``r2e_drop_DropStartup``
     - A frame discarded at start-up after a reset
   * - ``e2r_length_60``, ``e2r_length_61_127``, ``e2r_length_128_1514``,
       ``e2r_length_1515_9211``, ``e2r_length_9212``, ``r2e_length_60``,
       ``r2e_length_61_127``, ``r2e_length_128_1514``,
       ``r2e_length_1515_9211``, ``r2e_length_9212``
     - Frame length in port bytes on each path (60, 61 to 127, 128 to
       1,514, 1,515 to 9,211 and 9,212)
   * - ``e2r_class_0``, ``e2r_class_1``, ``e2r_class_2``, ``e2r_class_3``,
       ``e2r_class_4``, ``e2r_class_5``, ``e2r_class_6``, ``e2r_class_7``,
       ``r2e_class_0``, ``r2e_class_1``, ``r2e_class_2``, ``r2e_class_3``,
       ``r2e_class_4``, ``r2e_class_5``, ``r2e_class_6``, ``r2e_class_7``
     - A frame accepted in each class on each path
   * - ``e2r_sync_tagged``, ``e2r_sync_untagged``, ``r2e_sync_tagged``,
       ``r2e_sync_untagged``, ``r2e_sync_held``
     - A Sync with and without a VLAN tag, and a Sync of a held stream
   * - ``release_idle_port``, ``release_busy_or_short_lead``,
       ``release_after_forward_step``
     - A held frame released on an idle port, behind another frame or
       short of lead time, and after a forward step
   * - ``seq_jump_ahead``, ``seq_resync``, ``seq_timeout``
     - A sequence gap, a resynchronization after a run of out-of-window
       frames, and one after SEQ_TIMEOUT
   * - ``r2e_late_release``
     - A frame released late but within LATE_TOLERANCE
   * - ``hold_step_either_side``, ``r2e_arrival_in_hold_stall``
     - A held frame whose fate depends on the side of a forward step on
       which it is judged, and one that arrives while hold may keep
       seq_hold low after a step
   * - ``reset_with_s_eth_open``, ``reset_with_m_eth_open``,
       ``reset_with_s_radio_open``, ``reset_with_A.m_radio_open``
     - A reset with a frame open on each port
   * - ``gate_held_closed``, ``gate_held_guard_band``,
       ``gate_window_drop``
     - A frame held back by a closed gate (the gate of its class was
       closed when it became ready, S for a held frame and 556 ns after
       its last beat on ``s_radio`` for others, and it started later), a
       frame held back by the guard band (the gate was open when it became
       ready but closed within its need of (L + 24) x 0.8 ns + 128 ns, and
       it started after that close), and a frame dropped as too long for
       its class's windows (counted when such a frame never appears)
   * - ``csr_race_mode0_same_cycle``, ``csr_race_mode1_same_cycle``,
       ``csr_race_mode2_same_cycle``
     - A drop added in the execute cycle of a counter write, of
       COUNTER_CLEAR and of a write of 1 to IRQ_STATUS
   * - ``csr_reset_with_load_pending``, ``csr_staging_while_pending``
     - A reset while a load waits in the time base, and staging words
       written while one waits
   * - ``csr_snapshot_in_step_cycle``
     - A time snapshot taken in the cycle in which a step shows
   * - ``reserve_ran_out``, ``reserve_refused``
     - In the reserve-change tests, a frame that runs out of cells while
       it is written, and one refused by its quota

The three gate cover points are printed by every test, and the gate tests
fail when one they name stays at zero.

Mutants
-------

We plant one-line faults in the RTL to check that the unit tests see
them. ``dv/mutants/table.tsv`` holds one row per fault: the unit, the file
and line, the class (control or data), the old and the new text, and the
unit tests expected to catch it. ``dv/mutants/draw_mutants.py`` drew the
first 30 lines with ``shuf`` from a fixed seed, 15 in control logic and 15
in data paths. A line counts as control when it holds a condition or a
valid, ready, state, last, commit, grant, full, empty, done or drop name.
Each drawn line gets the first operator of a fixed list that matches it,
for example ``==`` becomes ``!=``, ``&&`` becomes ``||``, ``1'b0`` becomes
``1'b1`` and a leading ``!`` is dropped.

The table is committed before any run. A row leaves it only when its
fault does not build or its line is gone, and later draws only add rows.
Every row must be killed or proved equivalent, and at most two rows may
be waived, each with its reason in ``dv/mutants/waivers.tsv``.

Running the table
~~~~~~~~~~~~~~~~~

``make mutants`` runs ``dv/mutants/run_mutants.py`` over the rows of
``table.tsv`` and ``reported.tsv`` for the units in
``dv/mutants/landed.txt``, which now lists all eight. For each row it
copies the tree to ``build/mutants/<id>``, replaces the line and runs the
row's tests on plain builds, taking them from the unit's ``tests.list``
and from ``dv/top/tests.list``. The line is taken at its number or, when
the text there differs, where the old text appears exactly once in the
file, so a row follows its line when code above it moves. The old text is
compared with the line stripped of its indent, so a continuation line
(r02) is given without its leading spaces.

A row is killed only when ``dv/run_tests.py`` prints a ``FAIL`` line for
one of the row's own tests. A row that names a test found in neither list
is reported as ``test missing`` before anything is built, because running
the tests that are there would judge the row on part of its tests. A run
that stops for another reason (a failed build, no test matched, a test
name used twice across the two lists) exits non-zero as well, but it is
reported as ``does not build`` or ``run failed`` and never as a kill.
Each of these fails ``make mutants``, as does a survivor that is not
waived. A test that runs into its wall-clock limit prints a ``FAIL`` line
too, so we read the first error of every killed row in its test logs,
which are kept under ``build/mutants/<id>/build/sim/logs``.

Rows listed in ``dv/mutants/equivalent.tsv`` are not simulated.
``dv/mutants/eqy/run_eqy.sh`` proves with eqy that the unit with the
fault matches the unit without it, using ``dv/mutants/eqy/<id>.eqy``,
whose header gives the argument. The proof passes only when eqy reports
every partition equivalent within 50 minutes.

With ``JOBS=N``, ``make mutants`` runs N rows at once, each with its tests
one after another. Without it, four rows run at once, each with as many
simulations as there are CPUs. ``EQY_JOBS`` sets the number of partitions
eqy proves at once (3 by default).

Changes to the table
~~~~~~~~~~~~~~~~~~~~

m13 left the table when the admission pipeline's busy term of
``abt_hold_admit.sv`` was removed, and m31 was drawn in its place. When
steps began to wait in tbase and bufm gained its commit queue, no row's
line was removed. Thirteen rows (m02, m03, m05, m07, m10, m11, m15, m16,
m20, m21, m25, m29 and m31) moved with their text unchanged and now give
their new line numbers.

Three rows were added on the new logic. Each line was picked from those
that ``draw_mutants.py`` accepts, and each got the first operator that
matches it, as a draw would.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Line
     - Fault
   * - m32
     - ``abt_hold.sv:318``
     - ``hold_tbase_ready`` is high whenever the list engine has settled,
       even while the records or an earlier step event are still being
       taken up or tbase is busy.
   * - m33
     - ``abt_csr_time.sv:87``
     - The pending term of the refusal only counts together with a load
       strobe, so a step or load written while one waits in tbase is
       accepted. The strobe terms were not chosen, because they are high
       only in the cycle after a committing write, which the next APB
       access never reaches.
   * - m34
     - ``abt_bufm_commit.sv:68``
     - The commit queue reads the next-frame RAM whenever two or more
       frames are queued, even when the frame behind the front one is
       already known or a read is in flight, and a read can then fall in
       the cycle of a push.

Reported faults
~~~~~~~~~~~~~~~

Faults that were reported against the block from outside the draw are
kept in ``dv/mutants/reported.tsv``, so that ``table.tsv`` stays as drawn.
The file has the same columns as the table, and its ids run from r01.
Each of these faults is seen at the ports of ``abt_top``, so its row names
top-level tests from ``dv/top/tests.list``. The rows are run and judged
like drawn rows and share the waiver limit, but they are not part of the
30 drawn lines.

.. list-table::
   :header-rows: 1
   :widths: 7 25 46 22

   * - Row
     - Line
     - Fault
     - Tests
   * - r01
     - ``abt_egate_gcl.sv:263``
     - The gates follow the list when either the list is enabled or the
       oper bank is valid. A list that software has turned off still
       closes gates once it has run, and with the list enabled before the
       first switch a pending first list holds back every class that it
       closes until the switch.
     - gates_list_off, gates_before_switch
   * - r02
     - ``abt_csr_table.sv:76``
     - The index check of the control register is applied to every other
       address instead. A control write with an index past the table is
       accepted, and a write anywhere else whose low data bits exceed the
       table size gets ``pslverr``. At the full 256 streams every index
       is in range, so the fault shows only in a smaller build.
     - small_table_range
   * - r03
     - ``abt_bufm_free_arb.sv:116``
     - The round-robin pointer of the free arbiter is not reset and keeps
       its power-up value. From all zeros no shared free request is ever
       granted, and the bufm checker's ``a_beat_no_bubble`` is the first
       check to fail.
     - powerup_zero, powerup_seed_2

Results
~~~~~~~

``make mutants`` was last run by ``.ci/run`` on ``18228e5``, on an
8-core machine. Of the 33 rows, 27 were killed and 6 were proved
equivalent. None survived and none is waived. The 3 rows of
``reported.tsv`` were killed in the same run.
Every kill came from a check of the testbench, a bound checker or a
cycle watchdog, never from a wall-clock limit or a failed build. Earlier
in the same run ``make test`` passed every test that the rows name, on
the RTL without a fault.

.. list-table::
   :header-rows: 1
   :widths: 7 8 27 17 41

   * - Row
     - Unit
     - Line
     - Change
     - Result
   * - m01
     - parse
     - ``abt_parse_trailer.sv:43``
     - ``1'b0`` to ``1'b1``
     - killed by parse_radio_directed, parse_radio_random
   * - m02
     - egate
     - ``abt_egate_select.sv:96``
     - ``||`` to ``&&``
     - killed by egate_guard, egate_release, egate_sync
   * - m03
     - csr
     - ``abt_csr.sv:378``
     - ``1'b0`` to ``1'b1``
     - killed by csr_errors, csr_staged, csr_counters, csr_irq, csr_random
   * - m04
     - bufm
     - ``abt_bufm_read_beat.sv:104``
     - ``+`` to ``-``
     - killed by bufm_random, bufm_jumbo, bufm_nobuf
   * - m05
     - hold
     - ``abt_hold_admit.sv:583``
     - ``!`` removed
     - killed by hold_random, hold_forward_step, hold_backward_step, hold_record_case
   * - m06
     - egate
     - ``abt_egate_tx.sv:381``
     - ``1'b1`` to ``1'b0``
     - killed by egate_priority, egate_gates, egate_guard, egate_release, egate_sync
   * - m07
     - tbase
     - ``abt_tbase.sv:441``
     - ``||`` to ``&&``
     - killed by tbase_model
   * - m08
     - egate
     - ``abt_egate_tx.sv:303``
     - ``1'b0`` to ``1'b1``
     - equivalent (eqy)
   * - m09
     - egate
     - ``abt_egate_tx.sv:331``
     - ``!=`` to ``==``
     - killed by egate_priority, egate_gates, egate_guard, egate_staging
   * - m10
     - bufm
     - ``abt_bufm_admit.sv:168``
     - ``&&`` to ``||``
     - killed by bufm_random, bufm_jumbo, bufm_nobuf
   * - m11
     - egate
     - ``abt_egate_select.sv:136``
     - ``&&`` to ``||``
     - killed by egate_priority, egate_gates, egate_guard, egate_release, egate_sync
   * - m12
     - parse
     - ``abt_parse.sv:445``
     - ``&&`` to ``||``
     - equivalent (eqy)
   * - m14
     - stamp
     - ``abt_stamp.sv:511``
     - ``1'b0`` to ``1'b1``
     - killed by stamp_traffic
   * - m15
     - egate
     - ``abt_egate_select.sv:177``
     - ``1'b0`` to ``1'b1``
     - killed by egate_priority, egate_gates, egate_guard, egate_release, egate_sync
   * - m16
     - bufm
     - ``abt_bufm_admit.sv:198``
     - ``||`` to ``&&``
     - killed by bufm_random, bufm_jumbo, bufm_nobuf
   * - m17
     - seq
     - ``abt_seq.sv:390``
     - ``|`` to ``&``
     - killed by seq_random_1, seq_directed
   * - m18
     - hold
     - ``abt_hold_cmp.sv:32``
     - ``-`` to ``+``
     - killed by hold_cmp
   * - m19
     - parse
     - ``abt_parse_trailer.sv:90``
     - ``<`` to ``<=``
     - equivalent (eqy)
   * - m20
     - tbase
     - ``abt_tbase_accum.sv:69``
     - ``1'b0`` to ``1'b1``
     - equivalent (eqy)
   * - m21
     - hold
     - ``abt_hold_list.sv:277``
     - ``==`` to ``!=``
     - killed by hold_random, hold_forward_step, hold_backward_step, hold_record_case
   * - m22
     - egate
     - ``abt_egate_tx.sv:410``
     - ``==`` to ``!=``
     - killed by egate_staging
   * - m23
     - csr
     - ``abt_csr_config.sv:309``
     - ``&`` to ``|``
     - killed by csr_errors, csr_staged, csr_counters, csr_irq, csr_random
   * - m24
     - egate
     - ``abt_egate_runs.sv:276``
     - ``-`` to ``+``
     - killed by egate_gates, egate_guard
   * - m25
     - hold
     - ``abt_hold_admit.sv:572``
     - ``1'b0`` to ``1'b1``
     - equivalent (eqy)
   * - m26
     - csr
     - ``abt_csr_counter.sv:21``
     - ``+`` to ``-``
     - killed by csr_counters, csr_random
   * - m27
     - stamp
     - ``abt_stamp.sv:530``
     - ``1'b0`` to ``1'b1``
     - killed by stamp_traffic
   * - m28
     - seq
     - ``abt_seq.sv:603``
     - ``+`` to ``-``
     - killed by seq_random_1
   * - m29
     - tbase
     - ``abt_tbase.sv:144``
     - ``+`` to ``-``
     - killed by tbase_model
   * - m30
     - seq
     - ``abt_seq.sv:435``
     - ``<`` to ``<=``
     - equivalent (eqy)
   * - m31
     - hold
     - ``abt_hold_admit.sv:523``
     - ``||`` to ``&&``
     - killed by hold_backward_step, hold_record_case, hold_floor_record
   * - m32
     - hold
     - ``abt_hold.sv:318``
     - ``&&`` to ``||``
     - killed by hold_random, hold_forward_step, hold_backward_step, hold_small_steps, hold_ahead_steps
   * - m33
     - csr
     - ``abt_csr_time.sv:87``
     - ``|`` to ``&``
     - killed by csr_random, csr_step_pending
   * - m34
     - bufm
     - ``abt_bufm_commit.sv:68``
     - ``&&`` to ``||``
     - killed by bufm_random, bufm_jumbo, bufm_nobuf, bufm_commit_hold, bufm_commit_quota

Protocol models
---------------

``make model`` checks the Murphi models in ``dv/model/`` with rumur,
outside CI. ``dv/model/run.sh`` compiles the C that rumur writes with
``-O2 -mcx16`` and stops a configuration that runs past five minutes, which
then fails. The sequence window model is described in the seq unit
document and the hold pipeline model in the hold unit document, each under
its protocol model section, together with what each configuration covers.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Configuration
     - Result
   * - ``seq_window``
     - No error, 123 s
   * - ``hold_pipeline``
     - No error, 871,098 states, 224 s
   * - ``hold_pipeline_sweeps``
     - No error, 835,679 states, 159 s
   * - ``hold_pipeline_turn_walk``
     - No error, 841,671 states, 170 s
   * - ``hold_pipeline_ahead`` (long)
     - Stopped at the 300 s limit after 910,000 states, no error until then
   * - ``hold_pipeline_records`` (long)
     - Stopped at the 300 s limit after more than 900,000 states, no error
       until then
   * - ``hold_pipeline_live`` (long)
     - Not run on the model as it now is

Times are wall times with rumur and the compiler included, with two rumur
threads (one for the two long configurations) on a machine shared with
other jobs at a load of 14 to 20. ``make model`` leaves the long
configurations out, so it does not check the sequence of
``hold_ahead_steps`` or two live records with the floor. Those rest on the
unit tests ``hold_ahead_steps`` and ``hold_floor_record``.

The hold configurations are small. They have two frames at once and a
sorter of two entries, steps of fixed sizes up to two turns, and at most one
step of each size in a run, except for the steps of 0.875 turns in
``hold_pipeline_ahead``. With two frames no stale frame goes ahead of a
sweep into a slot list, so that case is left to the unit tests. The
admission stages before the late test, the cycles of a backward step, the
fraction bits, the lead time, the output FIFO and the slot table's read
enables are left out as well. Because every admission in the model reads
the slot entry it acts on, the model could not show the lost frame that
the steps_deep proof found (fixed since, covered by hold_stale_pair).
