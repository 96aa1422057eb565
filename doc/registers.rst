Registers
---------

abt_csr is an APB slave on ``clk`` with a 4 KiB window. Every register is a
32-bit word at a word-aligned offset, and the C header
``include/abt_regs.h`` gives the same map. Bits not listed in a table read
as 0 and are ignored on a write, also by the range checks (a write of 0x10
to SLOT_LIMIT sets it to 0). Fields are unsigned unless the table says
signed.

APB timing
~~~~~~~~~~

A normal access has one wait state. The block registers the request at the
end of the setup phase, executes it in the first access cycle (reads take
their value, writes update the register) and raises ``pready`` in the
second access cycle, with ``prdata`` and ``pslverr``. A transfer therefore
takes three cycles, and a written value reaches the units in the cycle in
which ``pready`` is high. Command strobes are high for exactly that one
cycle.

``pready`` comes from a flop that is reset to 0, so it is low while the
block is in reset. An access presented before INIT_DONE waits in its first
access cycle with ``pready`` low and executes in the first cycle in which
initialization is done. An access may start in the first cycle after the
reset ends. A reset in the middle of an access abandons it, and a write that
had not executed changes nothing.

``pslverr`` is raised with ``pready`` for:

* an address that is not in the map, or not a multiple of 4,
* a write to a read-only register,
* a write of a value that the hardware cannot honour (each table gives the
  legal range),
* a write to TBASE_LOAD_NS_HI or TBASE_STEP_NS_HI while a step or load is
  pending.

A write that ends with ``pslverr`` changes nothing, not even a staging
register. Reads have no side effect except the snapshot described below,
and a read never fails on a mapped address.

Wide values
~~~~~~~~~~~

Values wider than 32 bits are split over consecutive words, lowest bits at
the lowest offset. Times and offsets use three words: the 16-bit fraction
(units of 2^-16 ns) in bits 15:0 of the first, then nanoseconds 31:0, then
nanoseconds 63:32.

Reading the low word of a live value (a time, an offset, a table entry or a
gate list entry) returns that word and copies the rest of the value into a
snapshot. The higher words read the snapshot, so software that reads low to
high always gets one coherent value. The value is taken in the cycle in
which the low-word read executes (the cycle before ``pready`` rises). The
higher words return the last snapshot, or 0 after reset, if the low word was
not read first.

Wide values that software writes (the time base commands and the Qbv base
time) are collected in staging registers. Only the write of the highest
word commits the whole value and, for the time base, raises its one-cycle
strobe in ``csr_tbase_ctl``. Reading any word of these registers returns
the committed value, never the staging register.
For example, a step of -1.5 ns is written as 0x0000_8000 to
TBASE_STEP_FRAC, 0xFFFF_FFFE to TBASE_STEP_NS_LO and 0xFFFF_FFFF to
TBASE_STEP_NS_HI, and the last write starts it.

Map
~~~

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Offset
     - Group
     - Contents
   * - 0x000
     - Global
     - ID, STATUS, CTRL, interrupts, free-cell levels
   * - 0x100
     - Time base
     - increment, trim, slew, load, step, time and offset read
   * - 0x200
     - Hold, seq and egress
     - BRIDGE_DELAY, MAX_HOLD, LATE_TOLERANCE, SLOT_LIMIT, sequence
       window, EGRESS_LATENCY
   * - 0x240
     - Parse
     - MAX_LEN, PCP map and default class per direction
   * - 0x280
     - Quotas
     - reservation and shared limit per class and direction
   * - 0x300
     - Qbv
     - control, status, change parameters, admin entries, read-back
   * - 0x380
     - Stream tables
     - indirect access to the Ethernet and radio tables
   * - 0x400
     - Counters
     - drops per reason and direction, sequence and frame counters

Every other offset is unmapped.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 12 8 13 38

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - 31:0
     - RO
     - 0x4142_0100
     - Bits 31:16 are 0x4142, bits 15:8 the major and 7:0 the minor
       version of the register map (1.0).
   * - 0x004
     - STATUS
     - 0 INIT_DONE
     - RO
     - 0
     - Initialization is done. It is always 1 when read, because accesses
       wait until it is.
   * -
     -
     - 1 TBASE_BUSY
     - RO
     - 0
     - A trim multiply or a slew is in progress in the time base.
   * -
     -
     - 2 STEP_PENDING
     - RO
     - 0
     - A written step or load waits in the time base for hold and egate.
   * - 0x008
     - CTRL
     - 0 COUNTER_CLEAR
     - W1, reads 0
     - 0
     - Writing 1 clears every counter at 0x400 to 0x490 at once.
   * - 0x010
     - IRQ_STATUS
     - 6:0
     - W1C
     - 0
     - Interrupt causes, see below.
   * - 0x014
     - IRQ_ENABLE
     - 6:0
     - RW
     - 0
     - Enable mask. ``irq`` is high while any bit is set in both
       IRQ_STATUS and IRQ_ENABLE.
   * - 0x018
     - E2R_FREE_THRESHOLD
     - 11:0
     - RW
     - 0
     - IRQ_STATUS.E2R_FREE_LOW is set in every cycle in which the
       Ethernet-to-radio free-cell count is below this value (cells).
       0 never sets it.
   * - 0x01C
     - R2E_FREE_THRESHOLD
     - 11:0
     - RW
     - 0
     - The same for the radio-to-Ethernet buffer.
   * - 0x020
     - E2R_FREE_CELLS
     - 11:0
     - RO
     - 2,048 once initialized
     - Free cells in the Ethernet-to-radio buffer, as bufm reported them
       in the cycle before the read executes.
   * - 0x024
     - R2E_FREE_CELLS
     - 11:0
     - RO
     - 2,048 once initialized
     - The same for the radio-to-Ethernet buffer.

Time base
~~~~~~~~~

The increment is added to the time in every cycle. Its reset value
0x02_C71C_71C7 is 2.777... ns, one cycle at 360 MHz. TRIM corrects the
frequency in units of 1/256 ppb, so 256 is +1 ppb. A load sets the time, a
step adds a signed offset to it, and a slew adds a signed offset gradually,
changing the increment by at most SLEW_RATE in every cycle. A load and a
step both raise ``tbase_step`` (the step applied interrupt).

.. list-table::
   :header-rows: 1
   :widths: 9 22 10 10 13 36

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x100
     - TBASE_INCR_FRAC
     - 31:0
     - RW staged
     - 0xC71C_71C7
     - Fraction of the increment (units of 2^-32 ns).
   * - 0x104
     - TBASE_INCR_INT
     - 7:0
     - RW commit
     - 0x02
     - Integer ns of the increment. The write commits both words and
       strobes ``incr_write``. An increment of 0 is refused.
   * - 0x108
     - TBASE_TRIM
     - 31:0
     - RW commit
     - 0
     - Signed frequency trim (1/256 ppb). The write strobes
       ``trim_write``.
   * - 0x10C
     - TBASE_SLEW_RATE
     - 23:0
     - RW
     - 4,096
     - Largest change of the increment per cycle during a slew (units of
       2^-32 ns). At the reset value, about 0.34 ppm, a slew of 1 us takes
       about 2.9 s. A slew written with a rate or an offset of 0 stops
       any slew in progress and starts nothing.
   * - 0x110
     - TBASE_LOAD_FRAC
     - 15:0
     - RW staged
     - 0
     - Time to load, fraction.
   * - 0x114
     - TBASE_LOAD_NS_LO
     - 31:0
     - RW staged
     - 0
     - Time to load, ns 31:0.
   * - 0x118
     - TBASE_LOAD_NS_HI
     - 31:0
     - RW commit
     - 0
     - Time to load, ns 63:32. The write strobes ``load_write``. Refused
       while a step or load is pending.
   * - 0x120
     - TBASE_STEP_FRAC
     - 15:0
     - RW staged
     - 0
     - Signed step, fraction.
   * - 0x124
     - TBASE_STEP_NS_LO
     - 31:0
     - RW staged
     - 0
     - Signed step, ns 31:0.
   * - 0x128
     - TBASE_STEP_NS_HI
     - 31:0
     - RW commit
     - 0
     - Signed step, ns 63:32 (two's complement over all 80 bits). The
       write strobes ``step_write``. Refused while a step or load is
       pending.
   * - 0x130
     - TBASE_SLEW_FRAC
     - 15:0
     - RW staged
     - 0
     - Signed slew offset, fraction.
   * - 0x134
     - TBASE_SLEW_NS
     - 31:0
     - RW commit
     - 0
     - Signed slew offset, ns (two's complement over 48 bits). The write
       strobes ``slew_write`` with the current SLEW_RATE.
   * - 0x140
     - LOCAL_TIME_FRAC
     - 15:0
     - RO snapshot
     - live
     - Local time, fraction. Reading it takes the snapshot.
   * - 0x144
     - LOCAL_TIME_NS_LO
     - 31:0
     - RO
     - 0
     - Local time snapshot, ns 31:0.
   * - 0x148
     - LOCAL_TIME_NS_HI
     - 31:0
     - RO
     - 0
     - Local time snapshot, ns 63:32.
   * - 0x150 to 0x158
     - SCHED_TIME_FRAC, _NS_LO, _NS_HI
     - as above
     - RO snapshot
     - live
     - Schedule time, read the same way.
   * - 0x160 to 0x168
     - SCHED_OFFSET_FRAC, _NS_LO, _NS_HI
     - as above
     - RO snapshot
     - live
     - Signed offset between schedule time and local time, read the same
       way.

A step or load is applied only when hold and egate are both ready for it,
as the interface section on steps describes. STATUS.STEP_PENDING is set
from the cycle after ``pready`` of the committing write until the step is
applied, and the next step or load must wait for it to clear. While it is
set, a write to TBASE_LOAD_NS_HI or TBASE_STEP_NS_HI is refused with
``pslverr`` and changes nothing. The same holds for a write that executes
while the strobe of the previous one is still on its way to the time base,
although with one wait state per access a second write never executes that
early. The staging words can be written while a step waits, so software can
prepare the next step and commit it once STEP_PENDING reads 0.

STATUS.TBASE_BUSY is there for software too. Trim, slew and increment
writes pass whatever the time base is doing, and the time base section
states what happens when one meets a slew or a trim multiply. Software
that wants one of them to finish before the next waits for BUSY to clear.

Hold, sequence and egress
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 8 8 11 44

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x200
     - BRIDGE_DELAY
     - 31:0
     - RW
     - 300,000
     - Release time is ingress time plus this (ns).
   * - 0x204
     - MAX_HOLD
     - 31:0
     - RW
     - 400,000
     - Frames due further ahead than this are dropped as too early (ns).
   * - 0x208
     - LATE_TOLERANCE
     - 31:0
     - RW
     - 10,000
     - Frames past due by more than this are dropped as late (ns).
       MAX_HOLD + LATE_TOLERANCE must not exceed 523,776 ns (the wheel's
       524,288 ns less two 256 ns slots), so a write to either register
       that breaks this is refused.
   * - 0x20C
     - SLOT_LIMIT
     - 3:0
     - RW
     - 8
     - Frames a wheel slot may hold, 0 to 8. Above 8 is refused.
   * - 0x210
     - SEQ_FORWARD_LIMIT
     - 15:0
     - RW
     - 1,024
     - Largest jump ahead of the highest sequence number that a frame may
       make and still be accepted, 1 to 16,384. The limit keeps twice the
       forward limit plus the frames in flight below 2^16, so that an old
       frame of a restarted sender can never look ahead of the window.
   * - 0x214
     - SEQ_RESYNC_RUN
     - 7:0
     - RW
     - 8
     - Out-of-window frames in a row that resynchronize a stream, 1 to
       255.
   * - 0x218
     - SEQ_TIMEOUT
     - 15:0
     - RW
     - 16
     - Stream timeout in slices of 65,536 ns, a slice number being
       schedule time in ns shifted right by 16. A frame that the sequence
       window would drop becomes its stream's new base when the slice
       number has advanced by at least this value since the stream's last
       accepted frame, however long ago that was. A silence of value x
       65,536 ns or more therefore expires, and one of (value - 1) x
       65,536 ns or less never does. 0 disables it. The reset value is
       about 1 ms.
   * - 0x220
     - EGRESS_LATENCY
     - 31:0
     - RW
     - 0
     - Added to the local time at the first beat's handshake to give the
       egress time of a Sync message (units of 2^-16 ns).

The hold registers are meant to be set before traffic. Hold reads them as
each frame passes admission, so a write under traffic applies to frames
admitted after it, and frames already held keep their S. A frame that is
inside admission when the write lands (about ten cycles) can be judged
with a mix of old and new values. Note that the limit on MAX_HOLD +
LATE_TOLERANCE is checked against the register values only. To avoid wheel
slots that alias, LATE_TOLERANCE is raised under traffic only once every
frame admitted under a larger MAX_HOLD has left, which is at most that
MAX_HOLD after the MAX_HOLD write.

Parse
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 22 8 8 13 40

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x240
     - E2R_MAX_LEN
     - 13:0
     - RW
     - 9,212
     - Longest Ethernet ingress frame in port bytes (no FCS), 60 to
       9,212.
   * - 0x244
     - E2R_PCP_MAP
     - 4p+2:4p
     - RW
     - 0x7654_3210
     - Class of a tagged frame with PCP p (p = 0 to 7) that misses the
       stream table.
   * - 0x248
     - E2R_DEFAULT_CLASS
     - 2:0
     - RW
     - 0
     - Class of an untagged frame that misses the stream table.
   * - 0x250
     - R2E_MAX_LEN
     - 13:0
     - RW
     - 9,212
     - Longest radio ingress frame without its trailer, 60 to 9,212.
   * - 0x254
     - R2E_PCP_MAP
     - 4p+2:4p
     - RW
     - 0x7654_3210
     - Class of a tagged radio frame of stream 0xFFF with PCP p.
   * - 0x258
     - R2E_DEFAULT_CLASS
     - 2:0
     - RW
     - 0
     - Class of an untagged radio frame of stream 0xFFF.

Quotas
~~~~~~

Each direction has one register per class c (0 to 7), in cells of 64
bytes. A frame is charged to its class reservation first and then to the
shared pool up to the shared limit. The eight reservations of a direction
may add up to at most 1,901 cells (2,048 less the 147-cell in-flight
reserve that the buffer manager keeps for the frame being written), so a
write that would exceed this is refused.

In a build with NumCells cells the reservations may add up to
NumCells - 147, and class 7 reserves half of that (rounded down) at reset
where 1,404 or 1,612 does not fit. The free-cell count, which the
free-cell registers show and the thresholds are compared with, then reads
NumCells where this map says 2,048. With 512 cells, for example, the
reservations may add up to 365 and class 7 reserves 182 in each direction.

A quota write is fully in effect for admissions from the fourth cycle
after its ``pready``, and cells already charged stay where they are. A
shared limit can be changed at any time. A class above its new limit takes
no further shared cells until it has freed enough. A reservation changed
while cells are charged can leave more than 1,901 cells charged, because
cells held beyond the new reservation, or shared cells beyond the new
pool, are not taken back. The in-flight reserve is then short, and a frame
can run out of cells while it is being written and be dropped as no
buffer although its class is within quota. To avoid this, reservations are
changed while the direction is idle (its free-cell register reads 2,048).

.. list-table::
   :header-rows: 1
   :widths: 12 16 12 8 18 34

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x280 + 4c
     - E2R_QUOTA[c]
     - 11:0 RESERVE
     - RW
     - 1,404 for c = 7, else 0
     - Cells reserved for class c toward the radio.
   * -
     -
     - 27:16 SHARED_LIMIT
     - RW
     - 2,047
     - Shared-pool cells class c may hold toward the radio.
   * - 0x2A0 + 4c
     - R2E_QUOTA[c]
     - 11:0 RESERVE
     - RW
     - 1,612 for c = 7, else 0
     - Cells reserved for class c toward Ethernet. Class 7 is the
       scheduled class, and 1,612 cells cover 272 us of hold with 65-byte
       frames.
   * -
     -
     - 27:16 SHARED_LIMIT
     - RW
     - 2,047
     - Shared-pool cells class c may hold toward Ethernet.

Qbv gate control
~~~~~~~~~~~~~~~~

The gate list has two banks of 64 entries. Software writes the admin bank
one entry at a time: it sets QBV_ENTRY_GATES and QBV_ENTRY_INTERVAL, then
writes QBV_ENTRY_CTRL with the index and WRITE set, which strobes
``entry_write``. It then sets the list length, cycle time and base time and
writes QBV_CTRL.CHANGE. Egate switches banks at the first cycle start at
or after the base time and raises the Qbv switched interrupt. While Qbv is
disabled all gates are open.

.. list-table::
   :header-rows: 1
   :widths: 9 20 13 10 11 37

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x300
     - QBV_CTRL
     - 0 ENABLE
     - RW
     - 0
     - Gate list in use. 0 keeps every gate open.
   * -
     -
     - 1 CHANGE
     - W1, reads 0
     - 0
     - Writing 1 strobes ``change_request``. The same write also sets
       ENABLE from bit 0, so a change to a running list is requested by
       writing 0x3.
   * - 0x304
     - QBV_STATUS
     - 0 OPER_BANK
     - RO
     - 0
     - Bank in operation.
   * -
     -
     - 1 CHANGE_PENDING
     - RO
     - 0
     - A change was requested and the switch has not happened yet.
   * -
     -
     - 2 OPER_VALID
     - RO
     - 0
     - The operational bank holds a list.
   * - 0x308
     - QBV_LIST_LENGTH
     - 6:0
     - RW
     - 1
     - Entries in the admin list, 1 to 64.
   * - 0x30C
     - QBV_CYCLE_TIME
     - 31:0
     - RW
     - 1,000,000
     - Cycle time (ns), 1 to 2^30 - 1 (1,073,741,823).
   * - 0x310
     - QBV_BASE_LO
     - 31:0
     - RW staged
     - 0
     - Base time, ns 31:0.
   * - 0x314
     - QBV_BASE_HI
     - 31:0
     - RW commit
     - 0
     - Base time, ns 63:32. The write commits both words.
   * - 0x320
     - QBV_ENTRY_CTRL
     - 5:0 INDEX
     - RW
     - 0
     - Admin entry to write.
   * -
     -
     - 31 WRITE
     - W1, reads 0
     - 0
     - Writing 1 strobes ``entry_write`` with INDEX and the two data
       registers.
   * - 0x324
     - QBV_ENTRY_GATES
     - 7:0
     - RW
     - 0
     - Gate states of the entry, bit q for the queue of class q (1 is
       open).
   * - 0x328
     - QBV_ENTRY_INTERVAL
     - 31:0
     - RW
     - 0
     - Interval of the entry (ns). Every value is taken, but a nonzero
       interval under 17 ns can show late or not at all, so software uses
       0 or at least 17. An entry of interval 0 is skipped, except the last
       (QBV_LIST_LENGTH - 1), which runs to the end of the cycle.
   * - 0x330
     - QBV_READ_CTRL
     - 5:0 INDEX
     - RW
     - 0
     - Entry to read back.
   * -
     -
     - 8 BANK
     - RW
     - 0
     - Bank to read back (0 or 1, compare with OPER_BANK).
   * - 0x334
     - QBV_READ_INTERVAL
     - 31:0
     - RO snapshot
     - live
     - Interval of the selected entry. Reading it takes the snapshot.
   * - 0x338
     - QBV_READ_GATES
     - 7:0
     - RO
     - 0
     - Gate states of the selected entry, from the snapshot.

Egate takes the base time, cycle time and list length with the change
request, so writing these registers has no effect until the next CHANGE.
abt_csr never holds back a request or an entry write, also while
CHANGE_PENDING is 1. Each write of CHANGE gives exactly one
``change_request`` strobe, with the values of this and all earlier writes on
``csr_qbv_ctl`` in that cycle. Egate states the outcome of a request or an
entry write during a pending switch (a new request replaces the pending
one).

Reads of QBV_READ_INTERVAL take ``egate_csr_qbv_entry`` as it is in the
cycle of the read, so egate must show the entry selected by QBV_READ_CTRL
within two cycles of a change of the selection (it shows it after one).

During a switch software sees the following. From the CHANGE write until
the switch, CHANGE_PENDING reads 1 and OPER_BANK still names the running
bank. In the clock of the switch OPER_BANK flips, OPER_VALID is 1,
CHANGE_PENDING falls and QBV_SWITCH is raised. Both banks read back as
they were written, and QBV_ENTRY_CTRL then writes the bank that was in
force before. The switch instant is the first cycle start of the new list
at or after the base time and at least 8,192 ns after the request, as
given in the egate section.

On the wire the change starts earlier than the switch. While a change is
pending, egate starts a frame only if it leaves the wire before its gate
closes under the running list and, if it runs past the switch instant,
before its gate closes under the new list. A window that spans the switch
instant is therefore not used across it, and the frame waits for the
switch instead. A head frame is counted in R2E_DROP_GATE_WINDOW only if
neither list has a window long enough for it. For 9 clocks after the
switch a class may start a frame only if the new list opens its gate at
the cycle start, and the frame must leave before that first window
closes. For about 85 clocks after a time step only classes whose gate is
open in every entry of the list in force may start a frame. Egate chooses
no frame in the cycle of a CHANGE write, of a QBV_ENTRY_CTRL write while
CHANGE_PENDING is 1, or of ENABLE being set, nor in the four cycles
after it, so every frame chosen later is judged against the new values.

A CHANGE while a change is pending, or an entry write to the pending list,
moves the switch to a cycle start at least 8,192 ns after the write. An
entry write counts as a new request with the same base time, cycle time
and length. The running list stays in force until the new instant. A
frame already chosen or on the wire is not recalled. It leaves the wire
before its gate closes under the running list, and before the new instant
because the margin is longer than a 9,212-byte frame on the wire
(7,389 ns) plus the 128 ns start allowance. Egate takes the switch in the
cycle after the first cycle in which local time is at or past the instant
(one cycle later in the rare case given in the egate section). A write
whose ``pready`` falls in any cycle from the first cycle at or past the
instant up to the switch cycle still moves the switch in the same way.

Stream tables
~~~~~~~~~~~~~

Both tables have 256 entries. In a build with fewer streams (NumStreams),
a TABLE_CTRL write whose INDEX is NumStreams or more is refused, with or
without WRITE. The Ethernet table gives the stream index
and class of a frame. An entry matches when VALID is set, its DA equals
the frame's DA and VLAN equals the frame's tag flag, and for a tagged frame
its VID equals the frame's VID too. An entry with VLAN 0 matches untagged
frames of its DA whatever its VID. When several entries match, the lowest
entry number wins and becomes the stream index. The radio attribute table
is indexed by the trailer's stream index. A radio frame of a stream other
than 0xFFF must carry an index below 256 whose entry has VALID set, or it
is dropped as an unknown stream. The entry's HOLD and TCLASS then apply to
the frame. Each table has its own
block of registers, the Ethernet one at 0x380 and the radio one at 0x3A0
(offsets below are from the block).

.. list-table::
   :header-rows: 1
   :widths: 9 18 13 10 8 42

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - +0x00
     - TABLE_CTRL
     - 7:0 INDEX
     - RW
     - 0
     - Entry to write and to read back.
   * -
     -
     - 31 WRITE
     - W1, reads 0
     - 0
     - Writing 1 strobes the table write with INDEX and the three data
       registers.
   * - +0x04
     - TABLE_DA_LO
     - 31:0
     - RW
     - 0
     - DA bits 31:0 of the entry to write.
   * - +0x08
     - TABLE_DA_HI
     - 15:0
     - RW
     - 0
     - DA bits 47:32. The first address byte on the wire is bit 15:8 here,
       so 00:11:22:33:44:55 is written as DA_HI 0x0011 and DA_LO
       0x22334455.
   * - +0x0C
     - TABLE_ATTR
     - 11:0 VID
     - RW
     - 0
     - VLAN ID.
   * -
     -
     - 12 VLAN
     - RW
     - 0
     - The key is tagged (1) or untagged (0).
   * -
     -
     - 18:16 TCLASS
     - RW
     - 0
     - Traffic class of the stream.
   * -
     -
     - 24 HOLD
     - RW
     - 0
     - Frames of the stream are held until their release time.
   * -
     -
     - 31 VALID
     - RW
     - 0
     - The entry is in use.
   * - +0x10
     - TABLE_READ_DA_LO
     - 31:0
     - RO snapshot
     - live
     - DA 31:0 of the entry at INDEX. Reading it takes the snapshot.
   * - +0x14
     - TABLE_READ_DA_HI
     - 15:0
     - RO
     - 0
     - DA 47:32, from the snapshot.
   * - +0x18
     - TABLE_READ_ATTR
     - as TABLE_ATTR
     - RO
     - 0
     - Attributes, from the snapshot. Each table keeps only the fields its
       side uses, so the Ethernet table reads HOLD back as 0 and the radio
       table reads DA, VLAN and VID back as 0.

The table index and entry outputs change only on APB writes, and the write
strobe is high for one cycle with both already stable, so the parse unit
always writes a whole entry at once. A write to the entry that a lookup is
comparing is therefore seen by that lookup either entirely or not at all,
and the parse unit states which. The read-back, like the Qbv one, must
follow INDEX within two cycles.

Counters
~~~~~~~~

Every counter is 32 bits and saturates at 0xFFFF_FFFF. Writing any value to
a counter clears it, and CTRL.COUNTER_CLEAR clears all of them. Drop
counters sit at the drop block's base plus four times the ``abt_drop_e``
code, so software can index them by reason. Ethernet-to-radio offsets for
reasons that path never reports are unmapped.

A dropped frame is counted exactly once. When it fails several checks, it
is counted under the lowest code among them, except that a frame caught by
the start-up discard is counted only there. For example, a radio frame
with a bad trailer CRC and the modem error flag counts as a modem error.

.. list-table::
   :header-rows: 1
   :widths: 12 24 9 55

   * - Offset
     - Counter
     - Code
     - Counts
   * - 0x400
     - E2R_DROP_MAC_ERROR
     - 0
     - Ethernet frames with the MAC error flag
   * - 0x404
     - E2R_DROP_RUNT
     - 1
     - Ethernet frames under 60 bytes
   * - 0x408
     - E2R_DROP_EARLY_LAST
     - 2
     - Ethernet frames shorter than their header implies. With L the
       frame's length and H its header length (14, or 18 with a tag), that
       is L < H + EtherType for an EtherType below 0x0600 and
       L < H + messageLength for 0x88F7. Other EtherTypes are not checked.
   * - 0x40C
     - E2R_DROP_OVERSIZE
     - 3
     - Ethernet frames over E2R_MAX_LEN
   * - 0x41C
     - E2R_DROP_NO_BUFFER
     - 7
     - Ethernet frames refused by the buffer quotas
   * - 0x438
     - E2R_DROP_STARTUP
     - 14
     - Start-up discards on Ethernet ingress
   * - 0x440
     - R2E_DROP_MODEM_ERROR
     - 0
     - Radio frames with the modem error flag
   * - 0x444
     - R2E_DROP_RUNT
     - 1
     - Radio frames under 60 bytes without the trailer, including every
       radio frame of 16 bytes or less
   * - 0x448
     - R2E_DROP_EARLY_LAST
     - 2
     - The same test on radio frames, without the trailer
   * - 0x44C
     - R2E_DROP_OVERSIZE
     - 3
     - Radio frames over R2E_MAX_LEN
   * - 0x450
     - R2E_DROP_TRAILER_CRC
     - 4
     - Trailer CRC errors
   * - 0x454
     - R2E_DROP_TRAILER_VERSION
     - 5
     - Trailer version other than 1
   * - 0x458
     - R2E_DROP_UNKNOWN_STREAM
     - 6
     - Stream index without a valid attribute entry
   * - 0x45C
     - R2E_DROP_NO_BUFFER
     - 7
     - Radio frames refused by the buffer quotas
   * - 0x460
     - R2E_DROP_DUPLICATE
     - 8
     - Sequence numbers already seen
   * - 0x464
     - R2E_DROP_OUT_OF_WINDOW
     - 9
     - Sequence numbers outside the window
   * - 0x468
     - R2E_DROP_TOO_EARLY
     - 10
     - Held frames due beyond MAX_HOLD
   * - 0x46C
     - R2E_DROP_LATE
     - 11
     - Held frames past due by more than LATE_TOLERANCE
   * - 0x470
     - R2E_DROP_OVERFLOW
     - 12
     - Held frames for a full slot
   * - 0x474
     - R2E_DROP_GATE_WINDOW
     - 13
     - Frames dropped at egress because no gate window could take them
   * - 0x478
     - R2E_DROP_STARTUP
     - 14
     - Start-up discards on radio ingress
   * - 0x480
     - SEQ_GAP
     - 
     - Sequence numbers that left the window unseen (adds
       ``seq_csr_gap_count``)
   * - 0x484
     - SEQ_RESYNC
     - 
     - Frames that became their stream's new base, either as the last of
       SEQ_RESYNC_RUN out-of-window frames in a row or after SEQ_TIMEOUT.
       The first frame of a stream is not counted.
   * - 0x488
     - LATE_RELEASE
     - 
     - Held frames whose release time had already passed, by no more
       than LATE_TOLERANCE, when hold admitted them. A frame that falls
       behind its release time while it is held, for example behind a busy
       port, is not counted.
   * - 0x48C
     - E2R_SENT
     - 
     - Frames sent toward the radio
   * - 0x490
     - R2E_SENT
     - 
     - Frames sent toward Ethernet

An event pulse at a unit's port in cycle c is added at the end of cycle c+1
and can be read from cycle c+2. Several units may report in the same cycle,
and every pulse is counted.

A clear executes in the first access cycle like any write. An increment
that lands in the same cycle is not lost: the counter takes the increment
instead of 0. Seen from the ports, a pulse in the setup cycle of the
clearing write or later is counted after the clear, and an earlier pulse is
cleared with the rest.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Name
     - Set by
   * - 0
     - E2R_DROP
     - any Ethernet-to-radio drop, start-up discards included
   * - 1
     - R2E_DROP
     - any radio-to-Ethernet drop, start-up discards and gate-window
       drops included
   * - 2
     - STEP
     - a time step or load applied (``tbase_step.valid``)
   * - 3
     - QBV_SWITCH
     - a switch of the operational gate bank
   * - 4
     - E2R_FREE_LOW
     - each cycle with E2R_FREE_CELLS below E2R_FREE_THRESHOLD
   * - 5
     - R2E_FREE_LOW
     - each cycle with R2E_FREE_CELLS below R2E_FREE_THRESHOLD
   * - 6
     - RESYNC
     - a stream resynchronization

A cause at a unit's port in cycle c sets its status bit at the end of cycle
c+1, and ``irq`` follows from the same clock edge. If a write of 1 to a
status bit and a new cause of it land in the same cycle, the bit stays set,
so no event is lost. For the same reason a low free-cell condition that
persists keeps its bit set through a clear. Masking a bit in IRQ_ENABLE removes it from
``irq`` but it still records causes.

Configuration meeting traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A configuration register changes all its fields at once, from the cycle in
which ``pready`` is high. The units sample it as they need it, and their own
sections state what a change during a frame does. The cases in which a
register access meets activity on the same state in abt_csr are:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Counter clear and increment in one cycle
     - The counter holds the increment.
   * - Status clear and new cause in one cycle
     - The status bit stays set.
   * - Snapshot read while the value changes
     - Every word comes from the cycle of the low-word read.
   * - Stream-table write during a lookup
     - The entry is written whole in one cycle, the parse unit states
       what the lookup sees.
   * - Trim, slew or increment write while the time base is busy or a
       step is pending
     - Passed on. One APB write gives at most one strobe, so two commands
       never share a cycle and arrive at least three cycles apart. The
       time base states the outcome.
   * - Load or step while a step or load is pending, or while its strobe
       is on its way to the time base (including consecutive accesses)
     - Refused with ``pslverr``. The pending one is applied as written,
       and the committed value and the staging words stay as they were.
   * - Staging word of a load or step while one is pending
     - Taken. It goes out with the next committing write.
   * - Qbv change request or entry write while a switch is pending
     - Passed on with its strobe, egate states the outcome.
   * - Counter or status read in the cycle in which an event is added
     - The read returns the value before the event.
