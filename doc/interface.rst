Albaldah-TSN interface
======================

The block has one clock, one asynchronous reset, two AXI4-Stream ingress
ports, two AXI4-Stream egress ports, an APB slave for configuration, an
interrupt and a time output. Everything is synchronous to ``clk``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Block clock, 360 MHz nominal. APB runs on it too.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset. Its release is synchronized inside
       the block by two flops.
   * - ``s_eth_tdata``
     - in
     - 64
     - Ethernet ingress data. Byte n of a frame is ``tdata[8*(n%8) +: 8]``
       of beat n/8. Frames carry no FCS.
   * - ``s_eth_tkeep``
     - in
     - 8
     - Byte enables, contiguous from lane 0. Only the last beat may have
       fewer than eight bytes.
   * - ``s_eth_tlast``
     - in
     - 1
     - Last beat of a frame.
   * - ``s_eth_tvalid``
     - in
     - 1
     - Beat valid.
   * - ``s_eth_tuser``
     - in
     - 81
     - Bit 0 is the MAC error flag, which may be set on any beat of a
       frame. Bits 80:1 are the start-of-frame timestamp (64 ns and 16
       fraction bits) in the block's time base, valid on the first beat.
   * - ``s_eth_tready``
     - out
     - 1
     - Low from reset until initialization is done, then high. The port
       never stalls the MAC afterwards.
   * - ``m_radio_tdata``, ``m_radio_tkeep``, ``m_radio_tlast``,
       ``m_radio_tvalid``
     - out
     - 64, 8, 1, 1
     - Radio egress. Each frame is followed directly by its 16-byte
       trailer. tvalid never falls inside a frame.
   * - ``m_radio_tready``
     - in
     - 1
     - Modem ready. Any duty cycle is allowed.
   * - ``s_radio_tdata``, ``s_radio_tkeep``, ``s_radio_tlast``,
       ``s_radio_tvalid``
     - in
     - 64, 8, 1, 1
     - Radio ingress, frames with their trailer.
   * - ``s_radio_tuser``
     - in
     - 1
     - Modem error flag, on any beat of a frame.
   * - ``s_radio_tready``
     - out
     - 1
     - As ``s_eth_tready``.
   * - ``m_eth_tdata``, ``m_eth_tkeep``, ``m_eth_tlast``, ``m_eth_tvalid``
     - out
     - 64, 8, 1, 1
     - Ethernet egress. tvalid never falls inside a frame.
   * - ``m_eth_tuser``
     - out
     - 1
     - Abort. A beat with tlast and tuser set tells the MAC to discard
       the frame it has open. The block sets it only on the closing beat
       after a reset.
   * - ``m_eth_tready``
     - in
     - 1
     - MAC ready. Any duty cycle is allowed, but the guard band assumes
       the MAC takes a beat at least every 2.3 cycles (10 Gb/s). A slower
       MAC can push a frame past the close of its gate.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB control.
   * - ``paddr``
     - in
     - 12
     - Byte address in the 4 KiB register window. Accesses are 32-bit
       words.
   * - ``pwdata``, ``prdata``
     - in, out
     - 32 each
     - APB write and read data.
   * - ``pready``
     - out
     - 1
     - Low during reset and until initialization is done.
   * - ``pslverr``
     - out
     - 1
     - Unmapped address or illegal access. An illegal write changes
       nothing.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits.
   * - ``time_o``
     - out
     - 80
     - Local time (64 ns and 16 fraction bits), for the MAC to stamp
       ingress frames.

Trailer
-------

Toward the radio every frame is followed directly by a 16-byte trailer,
with its fields in network byte order. The ingress time is the
``s_eth_tuser`` timestamp of the frame's first beat.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Field
   * - 0 to 7
     - Ingress time, nanoseconds
   * - 8 to 9
     - Ingress time, fraction of a nanosecond (units of 2^-16 ns)
   * - 10 to 11
     - Sequence number of the frame in its stream. Each stream counts from
       0 after reset and wraps at 2^16. Frames of stream 0xFFF carry 0.
   * - 12 to 13
     - Stream index (12 bits) followed by the version (4 bits, value 1).
       The stream index is the number of the matching Ethernet stream
       table entry, or 0xFFF when no entry matches.
   * - 14 to 15
     - CRC-16/CCITT-FALSE over bytes 0 to 13 (polynomial 0x1021, initial
       value 0xFFFF, no reflection, no final XOR)

Priority toward the radio
-------------------------

Frames that compete for ``m_radio`` leave by strict priority of their
traffic class (class 7 first), and frames of one class leave in the order
of their tlast on ``s_eth``. A frame takes part in this from at most 29
cycles after its tlast beat is taken on ``s_eth``. From that cycle on, no
frame of a lower class is selected ahead of it. It can still follow at
most four frames that were selected before that cycle, because the block
reads up to three frames ahead of the port and the one in front of them
may be waiting on ``m_radio_tready`` with its last beat. A frame counts as
taken out of that lookahead as soon as its last beat is presented, so how
long the modem stalls that beat does not matter.

The 29 cycles are the sum of the worst cases of the units on the path:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles, at most
   * - tlast taken on ``s_eth`` to the decision at the buffer (parse)
     - 4
   * - Frame end waiting for the admission slot (bufm)
     - 15
   * - Last beat to ``bufm_commit_valid`` (bufm)
     - 6
   * - Commit port held by a queue selection (stamp)
     - 1
   * - Commit to eligible for selection (stamp)
     - 3
   * - Total
     - 29

In the ``e2r_path`` test the path takes 11 or 12 cycles. A testbench can
check priority at every frame X that leaves ``m_radio``. Take the tlast
handshake of the frame that left four places before X. No frame of a
higher class than X whose ``s_eth`` tlast was taken more than 29 cycles
before that handshake may still be waiting. For example, if the frame
four places back left in cycle 1,000, every frame of a higher class with
its tlast in cycle 970 or earlier must have left before X.

Release toward Ethernet
-----------------------

Radio frames that pass the trailer and sequence checks leave on ``m_eth``.
A frame of a stream whose radio table entry has HOLD set is held until its
release time, and every other frame goes straight to the queue of its
class. Each of the eight class queues is first in, first out, in the order
in which frames reach it, and the block picks the next frame by strict
priority (class 7 first) among the queue heads that are eligible. A head is
eligible when all of these hold:

* its gate is open under the gate list in force (every gate is open while
  QBV_CTRL.ENABLE is 0, and until the first switch, while
  QBV_STATUS.OPER_VALID is 0),
* it passes the guard band below,
* for a held frame, its schedule release time S lies at most 160 ns ahead
  of schedule time.

A held frame's release time is R = ingress time (from the trailer) +
BRIDGE_DELAY, and S = R plus the schedule offset (SCHED_OFFSET). After a
backward step, a frame whose R is at or below the largest R admitted before
the step keeps the offset that was in force before the step, or the older
offset of an earlier step whose record still covers it, so S keeps the order
of R. The hold section of the specification gives the boundary records
behind this rule. When hold admits a frame it applies these tests in order:

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Case
     - Test
     - Outcome
   * - too early
     - R is above every R admitted so far and R > local time + MAX_HOLD
     - R2E_DROP_TOO_EARLY
   * - late
     - S < schedule time - LATE_TOLERANCE, or, after a third backward step
       while two boundary records are live, R at or below the oldest
       boundary
     - R2E_DROP_LATE
   * - overflow
     - SLOT_LIMIT frames were already admitted to S's 256 ns wheel slot in
       this turn of the wheel, including frames that have left
     - R2E_DROP_OVERFLOW
   * - normal
     - otherwise, even when S is already past
     - held, and counted in LATE_RELEASE if S is past

Held frames reach their class queue in S order, about 128 ns before S, and
a frame admitted with S already past reaches it at once. Selection starts
a read from the buffer, and the first beat can leave about 17 cycles later.
A held frame that is selected at least that long before S has its first
beat valid in the cycle after schedule time first reaches S, so within 2
cycles of S. This is the normal case on an idle port with an open gate,
because the frame becomes eligible 160 ns (58 cycles) before S. A held
frame selected later starts once its read is far enough along.

The guard band makes sure a frame leaves the wire before its gate closes.
A frame of len bytes (on the port, without FCS) needs

   need = ceil(0.8 x (len + 24)) + 128 ns

which is its wire time with preamble, FCS and gap, plus an allowance for
the time from selection to the first beat. A head passes when

   need + max(0, S - schedule time) <= close - local time

where the S term applies to held frames only and close is the instant its
gate next closes, counting every following entry in which it stays open.
While a Qbv change is pending, close is the earlier of this instant and
the first instant, at or after the switch, at which the new list has the
gate closed, as the Qbv section describes. With no list in force nothing
closes the gate before the switch, so while a first list is pending the
new list alone sets close. A head whose need plus 32 ns exceeds the longest
open run of its class in the running list (and, while a change is pending,
also in the new list) could never start. It is dropped and counted in
R2E_DROP_GATE_WINDOW. For example, a held 60-byte frame needs 196 ns.
If its gate closes at 10,000 ns and the schedule offset is 0, it starts
when S is at most 9,804 ns and otherwise waits for the next window.

Sync correction
---------------

Every gPTP Sync message that leaves on ``m_eth`` has its correctionField
rewritten, whether its stream is held or not. A frame is a Sync when its
EtherType is 0x88F7, untagged or after one 802.1Q tag, and the low nibble
of the first PTP byte (messageType) is 0. The field is at bytes 22 to 29
of an untagged frame and 26 to 33 of a tagged one, big-endian, in units of
2^-16 ns. The block writes, modulo 2^64,

   new = correctionField + egress - ingress

   egress = ``time_o`` in the cycle of the first beat's handshake +
   EGRESS_LATENCY

where ingress is the time from the frame's trailer and only the low 64
bits of the 80-bit times take part. No other byte of the frame changes,
and frames toward the radio are never modified. For example, a field of
1.5 ns (0x18000), an ingress time of 1,000 ns, a handshake at 1,500.25 ns
and an EGRESS_LATENCY of 16 ns (0x100000) give a new field of 517.75 ns
(0x205C000).

A Sync takes EGRESS_LATENCY when egate stages it, a few cycles before its
first beat can leave. A write of EGRESS_LATENCY while a Sync waits to
leave may therefore apply to it or not.

Reset and start-up
------------------

There is one clock domain, so a reset always resets the whole block. While
``rst_n`` is low every output handshake is idle: both ingress ports hold
tready low, both egress ports hold tvalid low, and ``pready`` is low. After
the release the block initializes its RAM-backed state (free lists, slot
table, sequence state), which takes about 2,100 cycles. The INIT_DONE status
bit then rises, and only then do the ingress ports raise tready and does
APB answer. An APB access that is presented earlier waits with ``pready``
low and completes in the cycle in which the ingress ports first raise
tready.

A reset can cut a frame on any port. Each ingress port therefore discards
the beats it sees after initialization up to and including the first
tlast, and counts this in its start-up discard counter. Note that the first
frame after initialization is discarded even when the source was idle,
because the block cannot tell a frame's start from its middle. Each egress
port closes any frame that the reset may have left open at the far side
before it sends traffic. On ``m_radio`` the block sends a 16-byte frame of
zeros in two beats, with tkeep 0xFF on both and tlast on the second. On
``m_eth`` it sends one beat with tdata 0, tkeep 0x01, tlast and the abort
flag. They become valid about 130 cycles (``m_eth``) and 260 cycles
(``m_radio``) after ``rst_n`` rises, well before INIT_DONE, and wait for
tready like any other beat. No frame leaves
ahead of them, and neither is counted in E2R_SENT or R2E_SENT.

The far end drops the radio closing frame whatever it follows, because
its last 16 bytes give version 0. It is counted by the usual precedence.
Alone it is a 16-byte frame and counts as a runt. Joined to the head of a
frame that a reset cut, it counts as a trailer CRC error (the CRC of 14
zero bytes is 0xA96A, not 0) unless the modem error, runt, early tlast or
oversize check drops the joined frame first.

Time steps and loads
--------------------

Software changes the time with a load (TBASE_LOAD_NS_HI) or a step
(TBASE_STEP_NS_HI). We apply each one alone, when the hold unit has fully
taken up the step before it and egate's remainder engine is idle, so a
written step or load can wait. The APB write completes as usual and
STATUS.STEP_PENDING reads 1 while the step waits. A load or step written
meanwhile is refused with ``pslverr`` and changes nothing, so software
writes the next one once STEP_PENDING reads 0 or IRQ_STATUS.STEP is set.
Trim, slew and increment writes never wait.

With p the cycle in which ``pready`` of the committing write is high:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Cycle
   * - STEP_PENDING reads 1
     - from p + 1
   * - STEP_PENDING reads 0 again
     - k + 1, where k is the commit cycle, at least p + 2 for a step and
       p + 5 for a load
   * - Step or load shows in ``time_o`` and the time registers, and
       raises the STEP interrupt cause
     - k + 7, so p + 9 for a step and p + 12 for a load when nothing
       holds them back

Note that STEP_PENDING clears six cycles before the step shows. Until the
step shows, ``time_o``, LOCAL_TIME, SCHED_TIME and SCHED_OFFSET return the
time without it, running at the current increment. A load is applied as
its value plus the time that passed while it waited: in cycle k + 7
``time_o`` equals the load value plus every increment from cycle p + 7 to
k + 7, both included, so a load that does not wait shows its value plus
six increments. For example, a load of 9,000,000,000 ns written while the
hold unit is busy for another 1,000 cycles shows as about 9,000,002,780 ns
at the reset increment. The step's size on the STEP event is the change
that was made, which for a load is the load value less the time it
replaced.

A step or load waits at most 13,500 cycles (37.5 us). The longest wait
follows a step of two wheel turns (1 ms) or more, which the hold unit takes
up with a sweep of its whole wheel, a queue of the frames that arrived
meanwhile and a walk back to schedule time:

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Part
     - Cycles
     - Basis
   * - Sweep
     - 9,100
     - 3 cycles for each of 2,048 slots, 1 for each held frame (at most
       2,048, one cell each) and 1 for each frame that joins the queue (at
       most one every 10 cycles on radio ingress)
   * - Queue
     - 2,300
     - 2 cycles for each queued frame, with new frames admitted between
       them
   * - Walk
     - 1,850
     - 3 cycles a slot from the restart slot (LATE_TOLERANCE and two
       slots before the sweep began) to schedule time, 1 a frame, with
       admissions between them
   * - Handshake
     - 10
     - commit to event, and hold's ready

The bound holds while egate takes every frame that hold releases as it
comes, no queued frame overflows its slot (each that does adds 3 cycles),
no Qbv change request is written (each adds up to 200 cycles of egate's
remainder engine), and LATE_TOLERANCE is at its reset value of 10 us. Each
further 256 ns of LATE_TOLERANCE adds about 4 cycles.

A reset clears a pending step or load. It is never applied, and software
writes it again after INIT_DONE.

.. include:: registers.rst
