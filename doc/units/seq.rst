abt_seq
~~~~~~~

abt_seq sits between the radio-side bufm and hold/egate. For each committed
frame it looks up the sequence window of the frame's stream, decides whether
the frame is new, a duplicate or out of the window, and updates the window.
Accepted frames go on to hold (``flags.hold`` set) or to egate (``flags.hold``
clear), in commit order. Dropped frames give their cells back to bufm and
raise one drop pulse towards the counters. Frames of stream 0xFFF carry no
sequence number and pass without a check.

The window of a stream is the highest number accepted so far (``high``) and a
64-bit history of the numbers ``high`` down to ``high - 63``. Every
difference is taken modulo 2^16, so the window works across the wrap of the
16-bit number without special cases.

Ports
^^^^^

=========================== ====== ============================================
Port                        Dir    Meaning
=========================== ====== ============================================
``init_done``               out    Window state ready, one cycle after reset
``csr_seq_cfg``             in     ``forward_limit``, ``resync_run``, ``timeout``
``tbase_sched_time``        in     Schedule time, bits 63 to 16 of ns are used
``bufm_seq_commit_*``       in     Committed frames (valid/ready, ``abt_desc_t``)
``seq_hold_*``              out    Accepted frames with ``flags.hold`` set
``seq_egate_*``             out    Accepted frames with ``flags.hold`` clear
``seq_bufm_free*``          out    Cells of dropped frames (``abt_free_t``)
``seq_csr_drop_valid``      out    One pulse per dropped frame
``seq_csr_drop_reason``     out    ``DropDuplicate`` or ``DropOutOfWindow``
``seq_csr_gap_valid``       out    One pulse per accepted frame with a gap
``seq_csr_gap_count``       out    Numbers lost, valid with the pulse
``seq_csr_resync``          out    One pulse per re-base (resync or timeout)
=========================== ====== ============================================

The free request carries ``head``, ``tail``, ``cells = abt_cells(len)`` and
``tclass`` of the dropped frame. The drop, gap and resync pulses of one frame
come in the same cycle, and a frame never has both a drop and a gap or resync.

The window rule
^^^^^^^^^^^^^^^

For a frame with number ``n`` we form ``ahead = n - high`` and
``behind = high - n``, both modulo 2^16. The first rule that matches decides:

==== ================================================= ==================== ==========================
#    Condition                                         Outcome              State change
==== ================================================= ==================== ==========================
1    stream 0xFFF                                      accepted (bypass)    none
2    stream not valid yet                              accepted (first)     new base at ``n``
3    ``behind`` <= 63 and bit ``behind`` clear         accepted (in window) set bit ``behind``
4    ``behind`` > 63 and ``ahead`` <= forward_limit    accepted (slide)     ``high = n``, shift
5    timeout expired                                   accepted (timeout)   new base at ``n``
6    ``behind`` <= 63 (bit set)                        ``DropDuplicate``    none
7    ``run + 1 >= resync_run``                         accepted (resync)    new base at ``n``
8    otherwise                                         ``DropOutOfWindow``  ``run = run + 1``
==== ================================================= ==================== ==========================

A new base sets ``high = n``, clears the history except bit 0, and clears the
run and the span described below. Every accepted frame (rules 2 to 5 and 7)
clears ``run`` and records the acceptance time. Rules 5 and 7 pulse
``seq_csr_resync``. ``run`` counts out-of-window frames since the last
accepted frame, and duplicates neither count nor clear it, so duplicates of
old frames in flight cannot delay the recovery from a sender restart.
``resync_run`` values 0 and 1 both make the first out-of-window frame the new
base.

Because rule 3 is tested before rule 4, a forward limit above 65,472 has no
further effect. The limit must also satisfy the bound in
`What the model found`_.

Examples, with ``forward_limit`` 1000 and ``resync_run`` 3, after 100 to 110
were accepted in order (``high`` is 110):

* 111 slides the window by one. 110 and 105 are duplicates.
* 60 is 50 behind and was never accepted, so it is accepted once. 46 is 64
  behind and out of window.
* 1110 slides by 1000. 1111 instead would be 1001 ahead and out of window,
  and so would 5000. A third out-of-window frame in a row (say 5001) becomes
  the new base.
* Across the wrap: with ``high`` at 65,530, frame 3 is 9 ahead and slides.

Gap counting
^^^^^^^^^^^^

On a slide by ``ahead = d``, the numbers ``high - 63`` to ``high - 64 + d``
leave the window (all 64 if ``d`` is 64 or more). Each of them that was never
accepted counts as one lost number. A slide of more than 64 also jumps over
``d - 64`` numbers that never enter the window, and they count too. The sum
is reported once, with ``seq_csr_gap_valid``, on the frame that slides. A sum
of zero gives no pulse.

Numbers behind the base were never expected, so they do not count. For that
the window keeps a span, ``high`` minus the base, saturated at 63. A leaving
number at history position ``i`` counts only if ``i`` is at most the span.
A base does not report the numbers lost before it. Examples:

* 100 is the first frame, then 101 to 164 in order. The numbers 37 to 99 leave
  the window over these slides, but they are behind the base, so no gap is
  reported.
* ``high`` is 1065 with every number since the base seen except 1002 to 1063.
  Frame 1129 slides by 64, and 1002 to 1063 leave unseen, a gap of 62. Frame
  1194 then slides by 65 and reports 1 for the jump, plus the unseen numbers
  1066 to 1128.
* The restart to 0 in the example of `What the model found`_ slides by 65,426
  and reports 65,362 jumped numbers. The numbers 100 to 110 that leave were
  all seen, and those behind 100 do not count.

Timeout
^^^^^^^

A sender that restarts at a low number after a link loss sends numbers that
fall inside the 64 behind ``high``. They are all duplicates, so rule 7 never
sees them. The timeout breaks this. Time is counted in slices of 65,536 ns,
the slice number being ``ns >> 16`` of schedule time. The timeout has
expired when ``timeout`` is not 0 and schedule time has advanced by at least
``timeout`` slices since the stream's last accepted frame, however long the
silence has been.

Each accepted frame stores the low 32 bits of its slice number,
``tbase_sched_time.ns[47:16]``, in ``last``. For a silence under 2^16 slices
(4.3 s) the 32-bit difference of slice numbers is exact, and that covers
every value of ``timeout``. A longer silence is marked by the stream's stale
bit (see `Stale bits`_), and a stale stream has expired for any non-zero
``timeout``. The test is therefore

``stale or (slice_now - last) mod 2^32 >= timeout``

with the subtract in s1 and the compare in s2.

The timeout applies only to a frame that rules 1 to 4 do not accept. A stream
that merely paused keeps its history, its duplicate protection and its gap
count. A frame that arrives after the timeout and would have been a duplicate
or out of window becomes the new base. Dropped frames do not refresh the
acceptance time, so a restarted sender is accepted again at the first frame
after ``timeout`` slices, whatever numbers it sends. ``timeout`` must be
larger than the radio's largest delay variation (250 µs, so at least 4), or a
late retry duplicate can be taken as a new base.

The review case: 0 to 40 accepted one per millisecond, then the sender
restarts at 0. With ``timeout`` 8 (524 µs) the first 0 is taken at once as
the new base. With ``timeout`` 40 (2.6 ms), 0 and 1 are dropped as
duplicates and 2 becomes the base.

The acceptance time is the schedule time in the cycle in which the frame
leaves s1. For a frame that did not wait, that is the cycle after the commit
handshake.

Stale bits
^^^^^^^^^^

Each stream has a stale bit in flops (``abt_seq_age``), cleared by reset. The
bit says that the stream's last acceptance lies 2^16 slices or more in the
past. It is set in two ways:

* The scrub reads the state word of one stream at a time, in turn, in a
  cycle in which neither a commit nor a write-back uses the RAM, and at most
  once every 4 cycles. Two cycles after the read it sets the stream's bit if
  the stream is valid and ``slice_now - last`` is 2^16 or more.
* A jump of schedule time. When the slice number moves by 2^16 or more from
  one cycle to the next, every bit is set in that cycle, because every
  stream has then been silent longer than any timeout.

The write-back in s4 of an accepted frame clears its stream's bit, unless a
jump came after the frame took its acceptance time. A dropped frame leaves
the bit as it is.

The scrub must visit a stream often enough that the 32-bit difference is
still exact when it looks. When 12 cycles have passed since the last scrub read without a
free cycle, the commit port is refused until it has read, and the
write-backs still in the pipeline hold it off for at most 4 more cycles. No
more than 16 cycles pass without a scrub read, so every stream is read at
least once in 256 x 17 = 4,352 cycles (12.1 µs). With radio traffic at one
frame in 10 cycles the RAM is free in 8 of them, the refusal never happens,
and a pass over all streams takes little more than the 1,024 cycles of an
idle port. Between two reads of
a stream, schedule time can advance by at most 4,352 x (2^16 - 1) slices,
under 2^29, because a larger move in one cycle is a jump. A stream whose bit
is clear has therefore been silent for less than 2^30 slices, so its
difference never wraps. Note that the scrub period does not delay an
expiry. The exact difference decides up to 2^16 slices, and the bit only
takes over beyond that.

The jump test compares the 48-bit slice number with that of the previous
cycle. The move is under 2^16 exactly when the upper 32 bits (``ns[63:32]``)
are unchanged and the lower 16 (``ns[31:16]``) have not decreased, or when
the upper bits have gone up by one and the lower 16 have decreased. Two
32-bit equality compares and one 16-bit compare do this without a 48-bit
subtract. A single step of the time base is under 2^63 ns, so the 48-bit
difference does not alias.

Schedule time never runs backward, but steps and loads move it as follows:

* A forward step or load of under 2^16 slices counts as silence, like time
  passing. With ``timeout`` 16 (1 ms), a step of +2 ms expires every stream,
  and the next frame of each that would be dropped becomes its new base.
* A forward step or load of 2^16 slices or more sets every stale bit. For
  example, a load that moves schedule time forward by 2^48 ns plus 3 slices
  (one alias period of the 32-bit difference, about 3.26 days) leaves a
  difference of 3, but the stream has expired.
* A backward step or load leaves schedule time running. The timeout keeps
  counting the silence in schedule time, so no stream expires earlier or
  later because of it. The time base takes the size of a load modulo 2^80,
  so a load more than 2^63 ns below local time is a forward step, and seq
  treats it as one.

Pipeline and bypass
^^^^^^^^^^^^^^^^^^^

The window state of a stream is one 126-bit word of a 256-entry one-port RAM
(``abt_ram_sp``, tiled onto 256x32 macros): ``history``, ``high``, ``last``,
``run`` and ``span``. The valid bits are 256 flops, cleared by reset, so
``init_done`` rises one cycle after reset and the RAM needs no initialization.

====== ===========================================================================
Stage  Work
====== ===========================================================================
s0     Commit handshake, RAM read and valid-bit read for the stream
s1     Window from the RAM or forwarded from s4, ``ahead``, ``behind``, elapsed time
s2     Compares, history bit, decision
s3     New window (64-bit shift by ``ahead``), numbers leaving unseen
s4     RAM write and valid bit, unseen numbers counted in groups of 8
s5     Gap count summed
s6     Pulses, push to the hold, egate or free queue
====== ===========================================================================

The RAM has one port. s4 writes in every cycle in which it holds a stream
frame, and the commit port is not ready in that cycle. The scrub reads in
cycles that neither a write nor a commit uses. A frame of the same
stream as a frame in s2 or s3 waits in s1 (and the port is not ready). When
the older frame reaches s4, the waiting frame takes the new window from the
s4 register instead of the RAM. The RAM data of a waiting frame is never used,
because the write in s4 replaces the read data. Two frames of one stream
therefore pass at one every three cycles, and frames of different streams at
one every two cycles, less the cycles in which the scrub claims the port.
Both are well above the one frame per 10 cycles that bufm can deliver. The
testbench measured 2.99 and 2.10 cycles a frame.

Outcomes where requests meet:

* Two back-to-back frames of one stream: the second waits two cycles in s1
  and is decided on the state written by the first. Frame 5 followed by 5
  gives an acceptance and a duplicate, in that order.
* A frame of the same stream three or more cycles later: it was read after
  the write, or it forwards from s4. Both give the same result.
* A stream frame and a frame of stream 0xFFF: 0xFFF frames do not use the RAM
  and never wait, but they are still refused in s4's write cycles.
* A scrub read of a stream and the write-back of an accepted frame of the
  same stream one or two cycles later: the scrub has read the old
  acceptance time, so its result is discarded. Without this the bit would
  be set after the write-back had cleared it, and a copy of the frame that
  follows within the timeout would be taken as a new base.
* A scrub read and a later write-back of an accepted frame: the write-back
  clears the bit that the scrub set.
* A scrub read and the write-back of a dropped frame: the scrub's result
  stands, because a drop does not change ``last``.
* A frame that leaves s1 in the cycle in which the scrub sets its stream's
  bit: the frame does not see the bit, but its own difference is 2^16 or
  more as well, so the decision is the same.
* A frame that forwards from s4 takes the stale bit that s4 leaves behind.
* A jump in the cycle a frame leaves s1 counts for that frame's decision,
  because its previous acceptance came before the jump. The frame's own
  acceptance time is taken after the jump, so its write-back still clears
  the bit.
* A jump and a write-back in the same cycle: the jump wins, because the
  frame took its time before it.

The outputs go through three 8-entry queues. A commit is taken only if every
queue has room for it and for every frame already in s1 to s6, so the
pipeline never stalls on its outputs and backpressure reaches bufm as a low
``bufm_seq_commit_ready``. One queue per destination keeps commit order, so
frames of one stream never overtake each other.

Synthesized alone onto ASAP7 (``syn/run_synth.sh abt_seq``), the unit has
27,221 cells and four 256x32 macros, and its worst path has 1.46 ns of slack
at the slow corner before placement. That path is the increment of the
upper slice bits in the jump test. Layout was not run.

Decisions use ``csr_seq_cfg`` as it is in the cycle the frame is in s2. A
reset clears the valid bits and the queues. Frames in the pipeline are lost,
as are their cells in bufm, which is reset with it.

The protocol model
^^^^^^^^^^^^^^^^^^

``dv/model/seq_window.m`` is a Murphi model, run with rumur (``make model``).
It has one stream under a sender and a radio, at modulus 8 in place of 2^16,
a window of 2 in place of 64, a forward limit of 3 (larger than the window,
so a slide can jump past it), a resync run of 2 and a timeout of one slice.
The sender sends in order and can restart at any number. The radio holds two
frames, reorders them, duplicates, loses and truncates them. A truncated
frame is dropped by parse and bufm, so to seq it is lost. A frame may stay
on the radio while the sender sends one more. A frame of stream 0xFFF can be
committed in any cycle in which a stream frame is in the pipeline and no
other 0xFFF frame is past s1. Time passes in any step.

The receiver is the pipeline above, cycle by cycle, with the one-port RAM
(write first, read data lost on a write), the s1 wait, the s4 forward and the
commit refusal in write cycles. Next to it runs a reference of the rule
written with a set of accepted numbers instead of a history register,
stepped when a frame leaves s1. The model checks:

* the decision and gap count of every frame equal the reference's;
* the RAM equals the reference whenever the pipeline is empty;
* a stalled frame resumes only on forwarded state, and the RAM is never read
  and written in one cycle;
* an unseen number in the window is always accepted, whatever the order, and
  a seen one is dropped unless the timeout takes it as a base;
* no sent frame is accepted twice between two re-bases (exactly once within
  the window);
* recovery: no frame is dropped once the timeout has expired, and no run of
  out-of-window frames reaches ``resync_run``;
* no deadlock.

It explores 2,110,216 states without an error, in about two minutes on a
loaded 8-core machine. A model with one wrong line fails within a second:
no forward, no wait in s1, the jump count off by one, gaps counted behind
the base, or the acceptance time taken in s3.

Left out: more than one frame of stream 0xFFF in flight, a second stream
(forwarding between streams is matched by index, which the testbench covers
with interleaved streams), the output queues and the credit, configuration
changes, and the stale bits with their scrub and jumps. The model's time
never reaches 2^16 slices, so the stale bits would not change its outcomes,
and the unit test ``seq_age`` covers them. The sender sends only while the pipeline is empty, so at most
two frames are in the pipeline at once, which is enough to exercise the wait
and the forward.

What the model found
^^^^^^^^^^^^^^^^^^^^

* The acceptance time must be taken at one defined point. A first version
  stamped the time of s3 while the reference used s1, and after a time step
  between the two the RAM differed from the reference. The time is now taken
  in s1 and carried with the frame.
* With a sender restart, the window can jump forward by up to the forward
  limit while frames of the old epoch are still on the radio. One of them,
  already accepted and ``a`` numbers behind the old ``high``, is then
  ``a + d`` behind the new one, and if that is at least 2^16 minus the
  forward limit it looks ahead and is accepted a second time. The model found
  this at modulus 8 with the forward limit 3 and a radio that lets a frame
  wait three sends (``AGE`` 3, "sent frame accepted twice"). The model now
  keeps ``2F + AGE < M`` and runs with ``AGE`` 1. To avoid it the forward limit must stay below half of
  2^16 minus the number of frames the sender can send while one frame is on
  the radio. 16,384 is safe for any radio delay of this block. In the
  example with a limit of 65,472 after 100 to 110, a restart at 0 slides and
  a late copy of 105 is accepted again. With a limit of 16,384, 0 is out of
  window and the late 105 is a duplicate.
* Gaps were at first counted for the numbers behind a base, because a
  cleared history says they are unseen. A stream starting at 100 reported 63
  lost numbers over its first 63 frames. The span field fixes this.

Decisions
^^^^^^^^^

* Rule order: in-window first, then forward, then the timeout, then the
  resync run.
* Duplicates neither count towards nor clear the resync run.
* The timeout is checked only when the window would drop the frame, and is
  measured from the last accepted frame.
* The stale bit stands for a silence of 2^16 slices, not for an expired
  timeout, so a change of ``timeout`` takes effect at once for every
  stream.
* The scrub only reads the RAM and keeps its result in flops. A scrub that
  wrote the RAM would need the same wait and forward as a frame.
* A re-base (resync or timeout) does not report the gap it leaves.
* The numbers behind a base can still be accepted once, and they never count
  as lost.
* Exactly-once holds between two re-bases. After a re-base, an old frame that
  falls into the new window is accepted, because nothing tells it apart from
  a new one.

Verification
^^^^^^^^^^^^

The testbench ``dv/unit/seq/tb_seq.sv`` keeps its own model of the rule above,
with the accepted numbers as a set and schedule time as a 64-bit count of
slices that never wraps. It checks every hold, egate and free transfer in
order with all fields, and every drop, gap and resync pulse in order. Time
moves only while the pipeline is empty, except in the cases that place a
time change at a given cycle of a frame and in the climb of ``seq_age``,
where only streams whose decisions do not depend on time have traffic.

============== =========================================================================
Test           Content
============== =========================================================================
seq_random_N   About 88,000 frames over 6 to 40 streams and stream 0xFFF, with reorder,
               duplicates, loss, jumps, restarts to low numbers, 16-bit wrap, bursts of
               one stream, four configurations, outputs ready 100, 60, 20 and 85 percent
               of cycles, and a reset in mid-traffic followed by a commit at once
seq_review     0 to 40, restart to 0, one frame a millisecond, timeouts 8 and 40
seq_directed   The model's findings, the acceptance time, one stream at every distance
               through the pipeline, interleaved streams, gap counts at the window edges,
               a first frame near the wrap, and throughput
seq_age        Restarts after jumps of 2^16 - 1 and 2^16 slices, just short of and just
               past one and two alias periods (2^32 slices) and across the 2^64 ns wrap,
               a jump at every distance behind a frame in the pipeline and in the
               cycle of a forward, a climb through the alias period in steps under
               2^16 slices with bursts of other streams that make the scrub refuse
               commits, the scrub read at 16 offsets before a write-back of the same
               stream, and loads backward and forward by an alias period through
               ``abt_tbase``
============== =========================================================================

The assertions of ``dv/checkers/abt_seq_checker.sv`` cover the handshakes,
the start-up, the one RAM access a cycle, resumption on forwarded state, a
wait of at most two cycles, room in the queues at every push, one outcome
per frame, at most 16 cycles without a scrub read, and that only the
write-back of a frame accepted before any later jump clears a stale bit.
