abt_parse
~~~~~~~~~

abt_parse is the first unit behind each ingress port. It takes the frame
from the MAC or the modem, reads its Ethernet header, finds its stream and
class, checks it, and writes it beat by beat into bufm. At the frame's last
beat it tells bufm whether to keep the frame (commit) or abort it, and
hands over the descriptor. The same module serves both ports. The parameter
``Radio`` selects the mode: 0 for Ethernet ingress (``u_e2r_parse``), 1 for
radio ingress (``u_r2e_parse``).

The port can never be stalled. Once the block is initialized ``s_tready``
stays high, and parse takes one beat every cycle. A frame that fails a
check is still written into bufm as far as it got and then ended with an
abort beat, so bufm returns its cells. Nothing in the unit waits on
anything else, and the decision for every frame comes a fixed number of
cycles after its tlast.

Structure
^^^^^^^^^

::

   s_t* --> input    --> header capture --> release --> delay --> delay --> output --> parse_bufm_*
            register     beats 0 to 2       (radio:     stage 1   stage 2   register
                         start-up discard   hold back
                                            2 beats)
                                 |                                            ^
                                 +--> frame end --> length   --> decision ----+--> parse_csr_drop_*
                                      record        checks       precedence,
                                      (trailer cut) (CRC, attr)  class, desc

   Ethernet: stream CAM, key at beat 1, result three cycles later
   Radio:    trailer CRC and attribute table read in frame-end stage 2

A beat accepted at the port is registered (stage s1). In s1 the unit keeps
the beat count of the current frame, ORs the error flags of its beats, and
captures the header bytes it needs from beats 0, 1 and 2. Each beat is then
released into a two-stage delay and the output register. Beside the beats
runs the frame-end pipeline. When tlast is in s1 it registers a record of
the frame (length, flags, header fields, lookup result). The next cycle
computes the length checks, and the one after that applies the precedence,
chooses the class and builds the descriptor. The decision is written into
the output register together with the frame's last beat, so commit and
descriptor come with the beat that carries ``last``.

In radio mode the release step holds back the two most recent beats of the
frame. The trailer is the last 16 bytes, so it covers the last beat and the
one before it. It starts in the beat two before the last, at the lane given
by the last beat's byte count, or at lane 0 of the beat before the last when
the last beat is full. When tlast arrives the unit therefore knows
that the held beat two back is the inner frame's last beat, with the same
keep as the tlast beat, and that the other held beat and the tlast beat
carry only trailer bytes. It releases the inner last beat with that keep
and drops the other two. The three beats are also the window from which
the trailer is cut out.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``s_tdata``, ``s_tkeep``, ``s_tlast``, ``s_tvalid``
     - in
     - Ingress stream. keep is contiguous from lane 0, and only a last beat
       may have fewer than eight lanes.
   * - ``s_tuser``
     - in
     - Ethernet: {timestamp[79:0], mac_error}, the timestamp valid on the
       first beat. Radio: modem error in bit 0. An error can be flagged on
       any beat.
   * - ``s_tready``
     - out
     - Low from reset until the first cycle after ``init_done`` is seen
       high, then high until the next reset.
   * - ``cfg``
     - in
     - ``max_len``, ``pcp_class[8]``, ``default_class``.
   * - ``table_write``, ``table_index``, ``table_entry``
     - in
     - Write of one whole table entry, one cycle.
   * - ``table_read_entry``
     - out
     - Entry at ``table_index``, registered.
   * - ``parse_bufm_valid``, ``parse_bufm_beat``
     - out
     - One beat toward bufm. bufm takes it unconditionally.
   * - ``parse_bufm_commit``
     - out
     - With a beat that has ``last``: 1 keeps the frame, 0 aborts it.
   * - ``parse_bufm_desc``
     - out
     - Descriptor, valid with ``parse_bufm_commit`` = 1. ``head`` and
       ``tail`` are 0 and are filled in by bufm.
   * - ``parse_csr_drop_valid``, ``parse_csr_drop_reason``
     - out
     - One pulse per dropped frame.

Latency and rate
^^^^^^^^^^^^^^^^

If tlast is taken at the port on clock edge n, the decision for the frame
is presented after edge n+3: the last forwarded beat with ``last``, the
commit and the descriptor, or the drop pulse, or both for a dropped frame
that was forwarded. bufm samples them on edge n+4. An oversize frame is
the exception, because its last forwarded beat left when the cut was made,
and only its drop pulse comes after edge n+3.

An Ethernet beat taken on edge n leaves after edge n+3. A radio beat leaves
three edges after the edge that took the frame's beat two places later, so
a bubble in the input delays the held-back beats with it. The inner last
beat of a radio frame, which is two beats before tlast, leaves after edge
n+3 like the Ethernet last beat.

The unit takes and forwards one beat every cycle with any mix of lengths,
including a 60-byte Ethernet frame every 8 cycles and a 76-byte radio frame
(60 bytes and the trailer) every 10 cycles. Two frame ends in consecutive
cycles, which only 1- to 8-byte frames can produce, are handled too.

Header fields
^^^^^^^^^^^^^

Byte n of a frame is lane n mod 8 of beat n/8. Fields are big-endian.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Field
     - Bytes
     - Use
   * - DA
     - 0 to 5
     - Stream lookup key (Ethernet). Byte 0 is bit 47:40 of the key, so
       01:80:C2:00:00:0E is 48'h0180C200000E.
   * - TPID
     - 12 to 13
     - 0x8100 marks one 802.1Q tag (``flags.vlan``). Any other value is
       the EtherType of an untagged frame.
   * - TCI
     - 14 to 15
     - PCP is bits 15:13 and VID bits 11:0, for tagged frames only.
   * - EtherType
     - 12 to 13, or 16 to 17 if tagged
     - Below 0x0600 it is an 802.3 length field. 0x88F7 is gPTP.
   * - gPTP messageType
     - low nibble of the first PTP byte (14, or 18 if tagged)
     - 0 is Sync and sets ``flags.sync``.
   * - gPTP messageLength
     - PTP bytes 2 to 3 (16 to 17, or 20 to 21 if tagged)
     - Early tlast check.

A second tag is not parsed. In a frame with 0x8100 at bytes 12 to 13 and
again at 16 to 17, the EtherType is 0x8100, which matches neither check.
On the radio side all of these come from the inner frame, which starts at
byte 0 of the radio frame.

Checks and precedence
^^^^^^^^^^^^^^^^^^^^^

Let L be the length in bytes of the frame as it is checked, that is the
whole frame on the Ethernet side and the inner frame without its 16-byte
trailer on the radio side (the radio frame's byte count minus 16). H is 14
for an untagged frame and 18 for a tagged one. Each frame gets at most one
drop reason, the first of this list that applies:

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - #
     - Reason
     - Condition
   * - 0
     - DropStartup
     - The frame is the first to end after initialization (see below).
   * - 1
     - DropMacError
     - tuser[0] was set on any beat of the frame, trailer beats included.
       The same code counts modem errors on the radio side.
   * - 2
     - DropRunt
     - L < 60. A radio frame of 16 bytes or less counts here.
   * - 3
     - DropEarlyLast
     - EtherType < 0x0600 and L < H + EtherType, or EtherType = 0x88F7
       and L < H + messageLength. No other EtherType is checked. Longer
       frames (padding) pass.
   * - 4
     - DropOversize
     - L > ``cfg.max_len``.
   * - 5
     - DropTrailerCrc
     - Radio only. CRC-16/CCITT-FALSE over trailer bytes 0 to 13 differs
       from trailer bytes 14 to 15.
   * - 6
     - DropTrailerVersion
     - Radio only. The low nibble of trailer byte 13 is not 1.
   * - 7
     - DropUnknownStream
     - Radio only. The stream index (trailer bytes 12 to 13, bits 15:4) is
       not 0xFFF, and it is 256 or more or its attribute entry is not
       valid.

Because runts are ruled out first, every field the early tlast check reads
(bytes up to 21) is inside the frame whenever it is evaluated. Note that
the early tlast check of a gPTP frame compares the messageLength with the
frame, not with the message's own type.

A frame that passes all checks is committed. bufm may still drop it as
DropNoBuffer, and that pulse comes from bufm, not from parse.

Forwarding and aborts
^^^^^^^^^^^^^^^^^^^^^

The unit writes frames into bufm while they arrive, before it knows the
outcome. What reaches bufm for each case:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Beats toward bufm
   * - Good frame
     - Bytes 0 to L-1. The last beat has ``last``, its keep covers the
       remaining bytes, and ``parse_bufm_commit`` = 1.
   * - Dropped, L at most ``max_len``
     - The same beats, but the last one has ``parse_bufm_commit`` = 0
       (abort). The drop pulse is in the same cycle.
   * - L over ``max_len``
     - Bytes 0 to ``max_len``-1 only. The beat holding byte ``max_len``-1
       gets ``last``, abort, and keep trimmed to end at that byte. The rest
       of the frame is discarded. The drop pulse (oversize or a reason
       before it) follows at the frame's real end.
   * - Start-up frame
     - Nothing.
   * - Radio frame of 16 bytes or less
     - Nothing (there is no inner byte). The drop pulse is sent as usual.

So every frame that reaches bufm has at least one beat, ends with exactly
one ``last`` beat, and never has more than ``max_len`` bytes. Data in the
lanes after the last kept lane is not defined (on the radio side it holds
trailer bytes). ``parse_bufm_desc`` is meaningful only with a commit.

``cfg.max_len`` is sampled at the first beat of each frame and used for the
whole frame, so a register write during a frame applies from the next one.
``pcp_class`` and ``default_class`` are read in the decision cycle. The
register range of ``max_len`` is 60 to 9,212, and the unit relies on it
being at least 1.

Descriptor
^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Field
     - Ethernet
     - Radio
   * - ``len``
     - L
     - L (inner frame)
   * - ``tclass``
     - Entry class on a hit, else ``pcp_class[PCP]`` if tagged, else
       ``default_class``
     - Attribute class if the stream is not 0xFFF, else as on a miss on the
       Ethernet side
   * - ``stream``
     - Entry number on a hit, else 0xFFF
     - Trailer stream index
   * - ``seq``
     - 0
     - Trailer bytes 10 to 11
   * - ``flags.sync``
     - gPTP Sync
     - gPTP Sync of the inner frame
   * - ``flags.vlan``
     - Tagged
     - Inner frame tagged
   * - ``flags.hold``
     - 0
     - Attribute HOLD if the stream is not 0xFFF, else 0
   * - ``ingress``
     - tuser timestamp of the first beat
     - Trailer bytes 0 to 7 (ns) and 8 to 9 (fraction)

Radio trailer
^^^^^^^^^^^^^

When tlast is in s1 the unit cuts the 16 trailer bytes out of the window
of the last three beats and registers them. The shift is the byte count of
the last beat, 1 to 8. For example, an 80-byte radio frame (a 64-byte inner
frame) has tlast in beat 9 with keep 0xFF, so the trailer is beats 8 and 9
and the inner last beat is beat 7, also with keep 0xFF. A 77-byte radio
frame has 5 bytes in beat 9, so the trailer starts at lane 5 of beat 7 and
the inner frame ends with 5 bytes in beat 7.

In the following cycle the CRC is computed over the 112 bits of bytes 0 to
13 as one XOR network. Each of the 16 result bits is the XOR of a constant
and a fixed subset of the message bits. The constant and the subsets are
derived at elaboration from the serial definition (polynomial 0x1021,
initial value 0xFFFF, no reflection, no final XOR). The check value is
0x29B1 for the ASCII string "123456789". In the same cycle the attribute
table is read at the stream index (bits 7:0).

Stream tables
^^^^^^^^^^^^^

Each instance has a 256-entry table of ``abt_stream_entry_t`` in flops.
Reset clears every VALID bit. The other fields are not reset and are
undefined until written. A mode stores only the fields it uses: the
Ethernet table keeps VALID, TCLASS, VLAN, VID and DA, and reads HOLD back
as 0. The radio table keeps VALID, HOLD and TCLASS, and reads VLAN, VID
and DA back as 0.

The Ethernet table is a CAM. The lookup key is the frame's DA, its tag flag
and, for a tagged frame, its VID. An entry matches when it is valid, its DA
equals the frame's DA, its VLAN bit equals the tag flag, and, if the frame
is tagged, its VID equals the frame's VID. An entry with VLAN = 0 matches
untagged frames of its DA whatever its VID. When several entries match the
lowest entry number wins.

The lookup is a three-cycle pipeline that starts when beat 1 (bytes 8 to
15) is in s1. The key is registered first. In the compare cycle all 256
entries are compared in parallel, and within each group of 16 the lowest
match and its class are registered. The cycle after picks the lowest of
the 16 groups. Every table field a lookup uses is read in its compare
cycle, so the number and the class always come from the same contents. The
result is ready long before the decision of any frame of 60 bytes or more.

The radio table is read once per frame, in frame-end stage 2, at the
trailer's stream index, and the result is registered.

Table access rules
""""""""""""""""""

A write takes effect at the clock edge that ends its cycle.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Requests that meet
     - Outcome
   * - Write and Ethernet lookup in the same cycle as the compare. If beat
       1 of the frame is taken at the port on edge n, the compare cycle is
       the cycle that ends with edge n+2.
     - The lookup sees the entry as it was before the write. A write
       taken on edge n+1 or earlier is seen. A write taken on edge n+2 or
       later is not.
   * - Write and radio attribute read. If tlast is taken on edge n, the
       read is in the cycle that ends with edge n+2.
     - As above: writes taken on edge n+1 or earlier are seen, later ones
       are not.
   * - Write and read-back of the same entry
     - ``table_read_entry`` is registered every cycle from the entry at
       ``table_index``. In the cycle of a write it still captures the old
       contents, and it shows the new contents one cycle later.
   * - Change of ``table_index``
     - ``table_read_entry`` shows the new entry one cycle later.
   * - Writes during a frame
     - Allowed. A frame's class, stream and hold flag come from exactly one
       lookup, so an entry rewritten in mid-frame gives either its whole
       old or its whole new contents.

Start-up and reset
^^^^^^^^^^^^^^^^^^

``s_tready`` rises in the cycle after ``init_done`` is first seen high, and
stays high until reset. From then on the unit discards every beat up to and
including the first beat with tlast. That frame, or the tail of a frame cut
by the reset, is dropped once as DropStartup, with no beat sent to bufm.
The rule does not look at whether the port was busy at reset, so the first
frame after initialization is always discarded, even after a long idle.
A reset clears every control flop, including the frame-end pipeline, so a
frame that was still inside the unit gives no commit and no drop pulse.
bufm is reset with it.

Implementation
^^^^^^^^^^^^^^

Both tables are packed arrays with a write enable per entry. Synthesis
then keeps them in flops, whereas an unpacked array would be inferred as a
15,616-bit memory, which the flow refuses. The unit was synthesized alone
on ASAP7 with the project's synthesis configuration and timed at the slow
corner on data pins, before placement:

.. list-table::
   :header-rows: 1
   :widths: 14 14 22 50

   * - Mode
     - Cells
     - Worst slack at 2,778 ps
     - Worst path
   * - Ethernet
     - 121,675
     - +1,610 ps
     - ``table_index`` to the read-back register
   * - Radio
     - 15,069
     - +1,640 ps
     - ``table_index`` to an attribute VALID flop

Most of the Ethernet cells are the CAM, which holds 256 entries of 65 bits
in flops and 256 comparators of 61 bits. The compare stage is not the
worst path. The radio figure was obtained with ``Radio`` set to 1 on the
same sources.

Verification
^^^^^^^^^^^^

The unit testbench (``dv/unit/parse``) runs both modes from the same
source, with the parameter set by the file list. It drives frames through
the port with random bubbles and gaps, models the checks, the forwarding
rules and the table lookups independently, and compares every forwarded
byte, the keep of each last beat, the commit flag, the descriptor and each
drop reason. It also checks that every decision comes exactly three edges
after tlast is taken, and that the table access rules above hold with
writes made while frames run.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Content
   * - directed
     - Table read-back, start-up discard, hits and misses with several
       matching entries, invalid entries and a lower invalid match, gPTP
       messages tagged and untagged, every drop reason, runts of 1 to 59
       bytes, every last-beat lane, lengths around ``max_len`` at 9,212,
       1,003 and 1,000 bytes, a reset in mid-frame followed by a table
       write in the first cycle after it and a read-back, and bubbles. Radio
       adds CRC, version and stream errors, their combinations with one
       another and with a modem error, and radio frames of 1 to 24 bytes,
       some of them shorter than the trailer.
   * - random
     - 3,000 frames of random length (0 to 2,040 bytes), tag, EtherType,
       gPTP fields, errors, trailer fields and gaps against a random full
       table, ``max_len`` 2,000.
   * - table
     - As random, with ``max_len`` 300 and one entry write per frame to
       entries 0 to 15 at a random time, then a read-back of all entries.
   * - jumbo
     - 300 random frames up to 9,252 bytes at ``max_len`` 9,212.
   * - rate
     - 2,000 back-to-back minimum frames. Each must commit, and the commits
       must be exactly 8 (Ethernet) or 10 (radio) cycles apart.

The checker ``abt_parse_checker`` is bound into every instance and asserts
that ``s_tready`` never falls and never rises before ``init_done``, that
keep is contiguous on both sides and full on every beat without ``last``,
that a commit only comes with a last beat and never with a drop pulse, that
parse reports only its own drop reasons, that no beat of the start-up frame
is released, that no beat past ``max_len`` is released, and that the
decision is always there when a frame's last beat reaches the output.

All ten tests of ``dv/unit/parse/tests.list`` (five per mode) pass with
Verilator 5.052 and assertions on. Each takes a few seconds.

.. list-table::
   :header-rows: 1
   :widths: 26 18 18 38

   * - Test
     - Frames
     - Commits
     - Measured
   * - parse_eth_rate
     - 2,001
     - 2,000
     - one 60-byte frame every 8.00 cycles
   * - parse_radio_rate
     - 2,001
     - 2,000
     - one 76-byte frame every 10.00 cycles
   * - parse_eth_random
     - 3,001
     - 2,245
     - every Ethernet drop reason seen
   * - parse_radio_random
     - 3,001
     - 1,545
     - every radio drop reason seen

