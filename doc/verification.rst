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

A test is chosen with ``+test=NAME``. ``+frames=N`` sizes the stimulus,
``+seed=S`` changes the stimulus seed (in ``abt_tb_hop`` also the seeds of
the MAC and modem models) and ``+max_cycles=N`` sets the watchdog, which
fails the test when it expires. Every generator draws from
its own seeded xorshift generator, so a run repeats exactly.

After the start-up load of the time the tests wait 25 us before traffic,
because hold sweeps its wheel after a forward step of more than two turns
(about 6,144 cycles) and holds admission back meanwhile. Only
held_after_load sends frames in that window. Because the runner starts
from random initial state, the testbench raises ``rst_n`` for 1 ps at time
0 before asserting it, so that the asynchronous reset sees a falling
edge.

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
       discarded frame.
   * - Modem
     - Delays each frame uniformly over 20 to 250 us, which reorders them.
       It can gather frames into bursts, duplicate, truncate and flag them,
       and changes its input rate (10, 7.5, 5 and 2.5 Gb/s) on a period.
   * - Time source
     - Writes the increment, trim, slew, load and step registers through
       APB and waits for STATUS.TBASE_BUSY to clear between commands.
   * - APB master
     - Three-cycle transfers, waits for ``pready``, reports ``pslverr``.

Monitors on all four streams rebuild frames from the beats that were
transferred and check the AXI4-Stream rules (stable beats until the
handshake, no tvalid gap inside a frame, contiguous tkeep). A time monitor
follows ``time_o`` every cycle and keeps schedule time as local time plus
the sum of the backward steps it has seen.

Reference model
---------------

Each stimulus frame carries an 8-byte tag in its last bytes (a magic word
and a 32-bit id), so that the scoreboards can find it after reordering.

Ethernet to radio
   The model applies the drop precedence (MAC error, runt, early tlast,
   oversize, no buffer), looks the frame up in its copy of the stream table
   (lowest matching entry, as the table stood in the compare cycle two
   edges after beat 1) and queues it by class. At ``m_radio`` a frame
   must be the oldest of its class. The trailer must carry the tuser
   timestamp, the next sequence number of the stream (0 for stream
   0xFFF), the stream index, version 1 and a correct CRC-16/CCITT-FALSE.
   Stamp selects a frame only while fewer than three are in flight, so a
   frame of a higher class committed 16 cycles before the frame three
   places earlier had left must not be overtaken.

Radio to Ethernet
   The model applies the radio precedence through the sequence window and
   hold. The window model keeps the highest number, a 64-bit history and
   the run of out-of-window frames per stream, and counts gaps and
   resynchronizations. Hold computes R = ingress + BRIDGE_DELAY and
   S = R + offset(R) with the boundary records of backward steps. Frames
   of a class are sent in order, held frames are checked against S, and
   every Sync leaves with correctionField + (egress - ingress), where
   egress is ``time_o`` in the cycle of the first beat's handshake plus
   EGRESS_LATENCY.

Buffer admission depends on timing, so the model keeps an upper bound on
the cells in use per class. A frame that fits under this bound must be
sent. Any other frame may be refused, and the no-buffer counter must then
equal the number of such frames that never appeared. Hold decisions within
2 us of MAX_HOLD or LATE_TOLERANCE are treated the same way. After a drain
every counter is read through APB and compared with the model, and both
free-cell counts must be 2,048.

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
       write and by COUNTER_CLEAR.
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
   * - e2r_path
     - Every ``m_radio`` frame and trailer under 30% backpressure, all
       Ethernet drop reasons, jumbo frames, frames from
       ``dv/tests/cases/e2r_mix.pcap``, a reset in mid-traffic.
     - jumbo frames, drops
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
   * - hold_floor_record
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
     - Use case 3: both directions at 10 Gb/s with 2 Gb/s scheduled and
       60 to 9,212-byte frames. No class-7 frame refused, drops only of
       best effort.
     - offered rate, refusals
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

The CI list is ``dv/top/tests.list``. ``dv/top/long/tests.list`` holds the
longer runs of the line-rate tests and of hop_sched_reserve.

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
and the largest delay of the others is printed. After a forward step every frame whose S was skipped leaves at
once, so frames with S up to one step size after the step queue behind
that burst and are exempt from the bound as well. They are still checked
for order and for the hold limit.

Order is checked per stream by ingress time. A frame that reaches the
block only after a frame of its stream with a later ingress time has been
committed to egate (possible within LATE_TOLERANCE) cannot be put back in
order, so it is counted and not failed. The frame counts as in time when
its last beat came more than 716 ns before the other frame's S, which
covers 200 cycles from ``s_radio`` to egate and egate's commit up to
160 ns before S.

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
     - fail
     - SEQ_FORWARD_LIMIT refuses values above 16,384 that the register
       map allows (1 to 32,768). Quota writes with a shared limit above
       2,047, or that bring the reservations to between 1,902 and 1,904
       cells, are refused, although the register map gives 1,904 as the
       limit and no range for the shared limit. TBASE_SLEW_RATE accepts 0,
       which the register map refuses. Initialization takes 2,052 cycles.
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
   * - hop_constant_delay
     - pass
     - 1,498 held frames, all on an idle port, all within 1 cycle of S,
       largest hold 278,966 ns
   * - hop_line_rate, hop_line_rate_small
     - pass
     - 2.0 Gb/s scheduled and 8.0 Gb/s best effort offered each way, no
       class-7 frame refused, largest release delay 2,637 cycles
   * - hop_time_changes, hop_gptp
     - pass
     - two backward and two forward steps seen, largest hold 335,318 ns
       (limit 400,256 ns), 212 Sync values equal across the hop
   * - hold_floor_record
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

Use case 1 at full size was run with ``make test-long-hop`` (four shards at
once, 79 minutes on the shared machine):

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
     - 279,672 ns

The 438 frames that were not released are those the modem truncated or
flagged. Their 451 copies were dropped (221 modem errors, 92 runts and 138
trailer CRC errors), and 13 frames still arrived through a good duplicate.
The other 1,132 duplicates were dropped as duplicates. Every counter
matched the model in every shard.

hold_floor_record and hop_sched_reserve were run alone
(``python3 dv/run_tests.py --list dv/top/tests.list --only NAME``), and
hop_sched_reserve_long from the long list. The long run released all 20,001
scheduled frames through 51 jumbo blocks (1,323 scheduled frames queued
behind them, largest delay 2,660 cycles). Class 7 again held at most 1,570
cells by the model's bound and at least 149 cells were free, so the
reservation covers this case with no cells to spare. Run
against two altered copies of the hold model, one without the floor and
one that retires a record at its boundary plus its own offset,
hold_floor_record fails on frames that the block dropped as late and the
altered model expected on ``m_eth``.

Stimulus files
--------------

``dv/tests/cases/gen_pcaps.py`` writes the pcaps with scapy from fixed
seeds. Frames carry no FCS, and their last 8 bytes are left zero for the
tag. The tshark check needs tshark on the path and fails the test when it
is missing.

Cover points
------------

The scoreboards count, and the tests print, these events:

* every drop reason on each path, and start-up discards after each reset,
* frame lengths 60, 61 to 127, 128 to 1,514, 1,515 to 9,211 and 9,212,
* each class on each path, tagged and untagged Sync, Sync of a held stream,
* releases on an idle port, behind another frame and after a forward step,
* sequence gaps and resynchronizations, late releases within tolerance,
* a reset with a frame open on each port.
