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
       the frame it has open.
   * - ``m_eth_tready``
     - in
     - 1
     - MAC ready. Any duty cycle is allowed.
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
with its fields in network byte order.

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
     - Sequence number of the frame in its stream
   * - 12 to 13
     - Stream index (12 bits, 0xFFF for frames of no stream) followed by
       the version (4 bits, value 1)
   * - 14 to 15
     - CRC-16/CCITT-FALSE over bytes 0 to 13 (polynomial 0x1021, initial
       value 0xFFFF, no reflection, no final XOR)

Reset and start-up
------------------

There is one clock domain, so a reset always resets the whole block. While
``rst_n`` is low every output handshake is idle: both ingress ports hold
tready low, both egress ports hold tvalid low, and ``pready`` is low. After
the release the block initializes its RAM-backed state (free lists, slot
table, sequence state), which takes about 2,100 cycles. The INIT_DONE status
bit then rises, and only then do the ingress ports raise tready and does
APB answer. An APB access that is presented earlier waits with ``pready``
low.

A reset can cut a frame on any port. Each ingress port therefore discards
the beats it sees after initialization up to and including the first
tlast, and counts this in its start-up discard counter. Note that the first
frame after initialization is discarded even when the source was idle,
because the block cannot tell a frame's start from its middle. Each egress
port closes any frame that the reset may have left open at the far side
before it sends traffic. On ``m_radio`` the block sends a 16-byte frame of
zeros, which the far end always rejects because its version field is 0.
On ``m_eth`` it sends one beat with tlast and the abort flag. Both are sent
a few hundred cycles after the reset ends, before INIT_DONE rises.

.. include:: registers.rst
