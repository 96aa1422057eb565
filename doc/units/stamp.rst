abt_stamp
~~~~~~~~~

abt_stamp sends the frames of the Ethernet-to-radio buffer to the modem.
Bufm commits every frame it has stored to stamp, which keeps it in one of
eight strict-priority queues by traffic class (class 7 is served first).
When the radio port can take another frame, stamp takes the head of the
highest non-empty queue, asks bufm for it, numbers it with the next
sequence number of its stream, and sends it on ``m_radio`` with the 16-byte
trailer appended right after its last byte. Stamp never drops a committed
frame.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset (already synchronized).
   * - ``init_done``
     - out
     - 1
     - High once the sequence counters are cleared, until the next reset.
   * - ``bufm_stamp_commit_valid``, ``_ready``, ``_desc``
     - in, out, in
     - ``abt_desc_t``
     - Committed frames. Stamp uses ``head`` and ``tclass``.
   * - ``stamp_bufm_req_valid``, ``_ready``, ``_head``, ``_discard``
     - out, in, out, out
     - ``CellW``
     - Frame requests, in the order the frames will be sent. ``discard``
       is always 0.
   * - ``bufm_stamp_rdesc_valid``, ``_ready``, ``bufm_stamp_rdesc``
     - in, out, in
     - ``abt_desc_t``
     - Frame-table descriptor of each requested frame. Stamp uses
       ``len``, ``stream`` and ``ingress``.
   * - ``bufm_stamp_beat_valid``, ``_ready``, ``bufm_stamp_beat``
     - in, out, in
     - ``abt_beat_t``
     - Beats of the requested frames.
   * - ``m_radio_tdata``, ``_tkeep``, ``_tlast``, ``_tvalid``
     - out
     - 64, 8, 1, 1
     - Radio egress, driven from registers.
   * - ``m_radio_tready``
     - in
     - 1
     - Radio backpressure, any duty.
   * - ``stamp_csr_sent``
     - out
     - 1
     - One pulse per frame sent, in the cycle of its last beat's
       handshake. The closing frame is not counted.

The parameter ``NumCells`` (default ``Cells``, 2,048) sets the depth of the
next-pointer RAM.

Queues
^^^^^^

Each class queue is a linked list of frames through stamp's own
next-pointer RAM (``NumCells`` x ``CellW``, one 2048x39 macro at full
size), indexed by the frame's head cell. Head, tail, a non-empty flag and a
wait flag per class are flops. A frame is in one queue at a time, and bufm
does not reuse its head cell before the frame has been read, so entries
never collide. Nothing else is stored beside the link, because bufm hands
back the frame-table descriptor with every frame.

A commit is taken into a one-entry enqueue register. From there it is
linked in: into an empty queue by setting head and tail, or behind the tail
by writing the tail's link. Only a queue that is not empty gets a link
write, because the tail of an empty queue is stale and its cell may
already belong to another queue.

A dequeue (a selection) happens when no request is waiting, fewer than
three frames are in flight, and some queue is eligible, which means not
empty and not waiting for a link read. It takes the highest eligible
class, loads the head cell into the request register and reads the head's
link from the RAM. If the head was also the tail the queue becomes empty.
Otherwise the queue waits one cycle and takes the link as its new head.
The request register holds ``req_valid`` and ``req_head`` until bufm takes
them.

A frame is in flight from its selection until its last trailer beat is
loaded into the output register. It stops counting there and not at the
modem's handshake, so while ``m_radio_tready`` is low on that beat the
next frame can already be selected.

Trailer
^^^^^^^

The trailer is built from the descriptor and the stream's sequence number:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Field (big-endian)
   * - 0 to 7
     - ingress time, ns
   * - 8 to 9
     - ingress time, fraction
   * - 10 to 11
     - sequence number
   * - 12 to 13
     - stream (12 bits), then version (4 bits, 1)
   * - 14 to 15
     - CRC-16/CCITT-FALSE of bytes 0 to 13

A descriptor passes three stages. The first captures it and reads the
stream's counter from the sequence RAM. The second writes the counter back
plus one and forms the 14-byte message. The third computes the CRC and
places the trailer at its lanes, and the result goes into a four-entry
trailer FIFO. The CRC is an XOR matrix: bit j is the parity of the message
under a constant 112-bit mask, inverted where the CRC of an all-zero
message (0xA96A, the effect of the 0xFFFF preset) has a one. The masks are
a generated constant table in the RTL.

Because the sequence RAM has one port, the descriptor port is ready only
when the first two stages are empty, so stamp takes at most one descriptor
every three cycles. A frame takes at least ten cycles on the radio, so this
never limits the rate.

Sequence numbers
""""""""""""""""

There are 256 counters of 16 bits, addressed by ``stream[7:0]``. Stream
0xFFF always gets 0 and touches no counter. After reset the counters are
cleared, so the first frame of a stream gets 0, and numbers then wrap
modulo 2^16. Numbers are taken in the order frames are requested, which is
the order they are sent. The ``seq`` field of the descriptor is not used.

Realignment
"""""""""""

Let k be the number of bytes in the frame's last beat (``len`` mod 8, or 8).
The trailer starts in lane k of that beat. The last data beat therefore
carries its k frame bytes and trailer bytes 0 to 7 - k, the next beat
carries trailer bytes 8 - k to 15 - k, and the final beat carries the last
k trailer bytes with ``tkeep`` of k ones. A frame of N bytes thus always
takes ceil(N / 8) + 2 beats. For a 61-byte frame (k = 5), beat 7 carries
bytes 56 to 60 and trailer bytes 0 to 2, beat 8 carries trailer bytes 3 to
10, and beat 9 carries trailer bytes 11 to 15 with ``tkeep`` 0x1F.

The third stage shifts the 16 trailer bytes left by k lanes into a 24-byte
vector, so the output only ORs the first eight bytes into the masked last
data beat and sends the other two eight-byte parts as they are.

Sending
^^^^^^^

Beats from bufm go into a 16-beat FIFO. A frame may start on the radio
port only when its trailer is ready and either eight of its beats are in
the FIFO or its last beat is. Once started, the frame leaves one beat per
accepted cycle with no gap, provided that bufm, counted from the frame's
start, falls behind one beat a cycle by fewer than eight beats. This is a
requirement on bufm's read engine, which the architecture gives twice the
port's beat rate once a frame has started.

The output is one register stage. It loads a new beat whenever it is empty
or the modem takes the current one. The frame state goes from idle to data
(one FIFO beat per load, the last one merged with the first trailer part),
then to the two trailer beats, and back to idle. In the load after the
final trailer beat the next frame starts if it already meets the start
rule. With three frames in flight the next frame's beats arrive while the
current one leaves, so queued frames go back to back with no idle cycle
when ``m_radio_tready`` is high.

Closing frame
"""""""""""""

After initialization, before any other frame, stamp sends a closing frame
of two beats of zero bytes, ``tkeep`` 0xFF on both and ``tlast`` on the
second. A reset may have cut a frame on ``m_radio`` while the modem still
holds it open. The closing frame then ends that frame, and its last 16
bytes, which the far end reads as the trailer, have version 0, so the far
end always rejects the joined frame. If no frame was open, the far end gets
a 16-byte runt and drops it. The closing frame does not pulse
``stamp_csr_sent``.

Priority and latency
^^^^^^^^^^^^^^^^^^^^

Priority is decided at selection. A frame committed in cycle t is eligible
from cycle t + 2, or t + 3 if a selection used the RAM port in cycle t + 1,
and any selection from then on takes it before every frame of a lower
class. A frame of the highest class can therefore wait behind at most four
frames selected earlier: one whose last beat is waiting on the radio port
and three that have not started. Within a class, frames leave in commit
order.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Step
     - Cycles
   * - commit to eligible
     - 2 (3 when a selection takes the RAM port)
   * - selection to ``req_valid``
     - 1
   * - descriptor to trailer ready
     - 4
   * - start rule met to first beat on ``m_radio``
     - 1
   * - commit to first beat, idle port, testbench bufm (4 to 10 cycles to
       its first beat)
     - 18 to 23 (measured)

Where requests meet
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Selection and enqueue on the next-pointer RAM in one cycle
     - The selection reads, the enqueue waits a cycle in its register, and
       ``commit_ready`` is low for that cycle if the register is full.
   * - Enqueue to a class whose only frame is selected in the same cycle
     - The enqueue waits a cycle (RAM port), then finds the queue empty
       and makes the new frame head and tail.
   * - Enqueue to a class waiting for its link read
     - Allowed. The enqueue writes the tail's link and the tail register,
       and the link read only updates the head.
   * - Sequence RAM clear, read and write
     - Serialized. The clear runs alone before ``init_done``, and the
       descriptor port is held off while a read-modify-write is in flight.
   * - Two frames of one stream back to back
     - The second descriptor is accepted only after the first's counter
       write, so both get consecutive numbers.

Reset and initialization
^^^^^^^^^^^^^^^^^^^^^^^^

Reset empties the queues and the FIFOs and stops any frame on the radio
port (``m_radio_tvalid`` goes low). Stamp then clears the 256 sequence
counters, one per cycle, and raises ``init_done`` 256 cycles after reset.
``bufm_stamp_commit_ready`` and ``bufm_stamp_rdesc_ready`` stay low until
then, and the closing frame goes out after it.

Timing
^^^^^^

Selection is an eight-way priority encoder followed by multiplexers on
head and tail and an 11-bit compare. The CRC is a parity tree of at most
112 inputs per bit followed by an eight-way lane shift. The output path is
a 16-way FIFO read multiplexer, the lane mask and an OR into the output
register. No add wider than the 16-bit sequence increment sits in a loop.

Synthesized alone onto ASAP7 (slang front end, no ABC) and timed at the
slow corner before placement with the block's SDC, the unit has about
36,000 cells and one 2048x39 macro. Most of the cells are the sequence
counters, which stay in flops because they are 4,096 bits. The worst slack
is +1.59 ns at 2.778 ns, on the path from ``m_radio_tready`` to
``stamp_csr_sent`` with both port delays, and +1.87 ns into registers.

Verification
^^^^^^^^^^^^

The unit test (``dv/unit/stamp``) drives stamp from a behavioural bufm
written from the interface contract. It commits frames of 60 to 9,212
bytes in all classes with streams 0 to 255 and 0xFFF, serves requests in
order with a descriptor 2 to 6 cycles and a first beat 4 to 10 cycles after
the request, and leaves up to four one-cycle gaps in a frame's beats. Head
cells come from a pool of 128 reused last-freed first, so a stale link
shows up quickly. The monitor rebuilds every radio frame and compares it
with the frame's bytes followed by a trailer built in the testbench, with
sequence numbers from its own per-stream counters and the CRC from a
bit-serial implementation. It checks the closing frame, ``tkeep``,
stability under backpressure, no gap inside a frame, one ``sent`` pulse per
frame, class order, and strict priority at every request (no frame of a
higher class committed four or more cycles earlier may still be waiting).
Phases run at radio duties of 70, 15 and 100 percent, with a 60-frame
backlog released at full rate, and with a reset in mid-traffic followed by
commits from the first cycle after it. A separate run sends 65,576 frames
of one stream to check the wrap of its sequence number. The bound checker asserts the
AXI4-Stream rules on ``m_radio``, no underrun of the beat FIFO inside a
frame, request stability, the in-flight bound and room in the trailer
FIFO.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Test
     - Result
     - Figures
   * - ``stamp_traffic``
     - pass
     - 2,484 frames checked, 96 lost to the reset, no gap, backlog of 60
       frames sent as 1,536 beats in 1,536 cycles with no idle cycle,
       commit to first beat 18 to 23 cycles
   * - ``stamp_traffic_seed7``
     - pass
     - same phases, other random traffic
   * - ``stamp_seq_wrap``
     - pass
     - 65,576 frames of one stream at full rate, numbers wrap from 65,535
       to 0
