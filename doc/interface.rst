Interface
=========

This document specifies what is seen at the ports and registers of
``mst_toe``. It is meant to be complete enough to verify the block from.
The design behind it is in the specification and the microarchitecture note.

The block has one clock, ``clk`` at 390.625 MHz, and every input is sampled
and every output changes on its rising edge. An edge here is a rising edge
of ``clk``. A beat is accepted on the edge where valid and ready are both
high.

Parameters
----------

==============  =======  =============================================================
parameter       default  meaning
==============  =======  =============================================================
``SPEC_EN``     1        speculative starts built. With 0 every order starts after its
                         commit, the session mode bit is ignored and the speculative
                         logic is not built
``INSTR_EN``    1        counters, timestamps and trace buffer built. With 0 their
                         registers read as zero and no order record is written
``N_SESSIONS``  64       sessions. The product is specified and tested at 64. Smaller
                         values serve layout and formal runs only
==============  =======  =============================================================

Ports
-----

================================  ======  =====  ===================================================
port                              dir     width  meaning
================================  ======  =====  ===================================================
``clk``                           in      1      clock
``rst``                           in      1      synchronous reset of the whole block but the AXI
                                                 isolation stage and the register port's handshake,
                                                 acting one edge after the port
``rst_bus``                       in      1      synchronous reset of the DMA, the AXI isolation stage,
                                                 the AXI link and the register port's handshake. It is
                                                 asserted with ``rst`` at power-on and whenever the
                                                 host interconnect is reset, and acts one edge after
                                                 the port
``m_mii_tx_data``                 out     64     25GMII transmit data, lane 0 in bits 7:0
``m_mii_tx_ctrl``                 out     8      25GMII transmit control, one bit per lane
``s_mii_rx_data``                 in      64     25GMII receive data
``s_mii_rx_ctrl``                 in      8      25GMII receive control
``s_strat_valid``                 in      1      strategy beat valid
``s_strat_ready``                 out     1      strategy beat ready
``s_strat_op``                    in      2      0 ARM, 1 FIELD, 2 CTRL
``s_strat_tag``                   in      2      order tag chosen by the strategy
``s_strat_session``               in      6      session of an ARM
``s_strat_template``              in      3      template of an ARM
``s_strat_field``                 in      2      late field index of a FIELD
``s_strat_value``                 in      64     late field value of a FIELD, two's complement
``s_strat_commit``                in      1      commit the order of this tag
``s_strat_abort``                 in      1      abort the order of this tag
``m_strat_status_valid``          out     1      one final status beat per order, no ready
``m_strat_status_tag``            out     2
``m_strat_status_order_id``       out     16
``m_strat_status_session``        out     6
``m_strat_status_code``           out     4      see Status codes
``s_axil_*``                      in/out         AXI4-Lite slave, 20-bit address, 32-bit data
``m_axi_*``                       in/out         AXI4 master, 64-bit address, 128-bit data, 4-bit ID,
                                                 INCR bursts of up to 256 bytes
``irq``                           out     1      level interrupt, ``IRQ_STATUS`` and ``IRQ_MASK``
================================  ======  =====  ===================================================

Both resets are registered once as they enter the block, in a copy for
each unit, before any logic sees them. A reset therefore acts one edge
after its port. Everywhere in this document, a reset is high on edge E when
its port was sampled high on the edge before E, and low on E otherwise. It
falls between its last high edge and its first low edge, so the first edge
after ``rst`` falls is the second edge on which its port is sampled low.
The outputs are unknown at power-on until an edge on which a reset is high
has passed.

Every neighbour of the block (the strategy, the host's master on the
register port, and the interconnect and memory on the AXI link) is either
reset on exactly the edges on which the reset that covers its port is high,
or reset by the port signal itself. In the second case every pulse of that
port lasts at least two edges. A one-edge pulse shared with a neighbour
leaves the block running on the edge on which the neighbour is in reset and
resets the block on the edge on which the neighbour is out of it, so a
beat raised on the first edge, such as an AXI address or a status beat,
would cross to a neighbour that has forgotten it or been reset under it.

From the first edge on which ``rst`` is high until it falls,
``s_strat_ready`` and ``m_strat_status_valid`` are low, and the transmit bus
carries idle characters (``0x07`` in every lane with every control bit set).
Every port that ``rst_bus`` does not cover accepts a transfer on the first
edge after ``rst`` falls. The register port answers the accesses that
``rst`` meets, and its rules for both resets are given under Registers
(Register port across resets). An open command's write waits about 20
cycles for its ISS hash.

25GMII transmit
---------------

Frames start on lane 0 or lane 4 with the start character ``0xFB``
followed by six ``0x55`` preamble bytes and the ``0xD5`` start-of-frame
delimiter, end with the 4-byte FCS and the terminate character ``0xFD``, and
are separated by idles. The deficit idle count keeps the average
inter-packet gap at 12 bytes. The gap, counted from the terminate character
(included) to the start character (excluded), is 9 to 15 bytes. Frames shorter than 60 bytes are padded with zeros
before the FCS.

An aborted frame is ended with one word of error characters (``0xFE`` in
every lane with every control bit set) in place of the word that was due,
followed by a word that starts with the terminate character. Its FCS is
never placed, so it can never be received as a good frame.

Strategy port
-------------

The strategy sends ``ARM`` (session, template), then ``FIELD`` beats with
late field values, then a commit or an abort. Each beat carries the order's
tag. The strategy chooses a free tag for each ARM, and up to four orders can
be open at once. A tag is busy from its ARM until the edge that queues the
order's final status beat, and an ARM on any later edge finds it free. The
beat leaves on the following edge or later, so a strategy that waits for it
never finds the tag busy. The ``commit`` and ``abort`` flags can ride on any beat of the order,
including its ARM and its FIELD beats. With both set, the abort wins.

``s_strat_ready`` is low in reset, while the status FIFO has fewer than
five free entries and, in a build with instrumentation, while the order event
queue to the instrumentation and its input stage hold more than 8 events (the
queue has 16 entries). It is high
otherwise. Every order ends with exactly one
status beat, and a beat that is refused or dropped gets one too.

Status codes
~~~~~~~~~~~~

======  ======================  ===========================================================
code    name                    meaning
======  ======================  ===========================================================
0       ``SENT``                the frame left with a good FCS
1       ``ABORTED``             aborted by the strategy, before or during the frame
2       ``LATE_MISS``           a late field or the commit missed its deadline, or the
                                commit came with a late field missing
3       ``RANGE``               a late field value was outside the template's limit
4       ``SESSION_RESET``       the session was reset while the order was open
8       ``REJ_TAG``             ARM on a busy tag. The open order of that tag is untouched
9       ``REJ_SESSION``         ARM on a session that is not ESTABLISHED or CLOSE-WAIT, or
                                after a close was requested
10      ``REJ_TEMPLATE``        ARM on a template that is not valid
11      ``REJ_BLOCKS``          ARM that finds too few free blocks for its payload
12      ``REJ_WAITING``         ARM on a session that already has an order waiting for its
                                window
13      ``PROTOCOL``            FIELD or CTRL on a tag with no open order, or a field index
                                that the template lacks. The beat is dropped
14      ``REJ_THROTTLED``       ARM on a session whose throttle is enabled and has no token
======  ======================  ===========================================================

Every ARM beat, accepted or rejected, takes the next order id, a 16-bit
count that starts at 0 after reset. A ``PROTOCOL`` status carries the last
order id that used its tag, or 0 if the tag has not been used since reset.
An ARM refused with ``REJ_TAG`` does not use its tag. The session field of a
beat's own status (``PROTOCOL``, ``REJ_TAG``) is ``s_strat_session`` of that
beat.

Order timing
~~~~~~~~~~~~

An ARM accepted on edge e of a speculative session, on an idle link with the
window open, has its start word leave on edge e+3 or earlier. A conservative
order whose commit is accepted on edge e has its start word leave on edge e+8
or earlier. A word leaves on the edge that loads it into the output register,
so it is seen on ``m_mii_tx_data`` in the cycle after that edge.

A binary late field accepted on edge e is in every word that leaves on edge
e+2 or later. An ASCII field accepted on edge e is in every word that leaves
on edge e+6 or later. Each late field therefore has a deadline edge, fixed
when the frame starts: the edge two (binary) or six (ASCII) edges before the
first word that holds a byte of the field leaves. A field accepted on its
deadline edge is sent. A field not accepted by its deadline edge aborts the
frame with ``LATE_MISS``. The commit of a speculative order must be accepted
by the edge that places the frame's last data word in the MAC's first
register, which is one edge before that word leaves. The specification gives
the deadline of every field position and of the TCP checksum.

Collisions
~~~~~~~~~~

==========================================================  ===================================================
case                                                        outcome
==========================================================  ===================================================
commit and abort on one beat                                the order aborts (``ABORTED``)
internal abort (range, deadline, session reset) on the      the order aborts with the internal cause
commit's edge
FIELD accepted on its deadline edge                         the field is sent
FIELD accepted one edge after its deadline                  the frame is aborted on that edge
                                                            (``LATE_MISS``) and the FIELD gets
                                                            ``PROTOCOL``. A FIELD that carries an abort
                                                            on an order not yet committed takes the
                                                            place of that end, and the order ends
                                                            ``ABORTED``
abort after the good decision (the last data word in the    the frame ends good and the order is ``SENT``.
MAC's first register with the commit taken)                 The abort beat finds no open order and gets
                                                            ``PROTOCOL``
template write while an open or queued order refers to      ``SLVERR``, the template is unchanged and the busy
the template                                                status bit is set
ARM on a template on the edge a host write to it is         the ARM sees the template as it was before the
accepted                                                    write, and the write gets ``SLVERR``
session configuration write while the session is not        ``SLVERR``, nothing changes
CLOSED
session reset while an order frame of that session is on    the frame is error-terminated, the order ends with
the wire                                                    ``SESSION_RESET``
ACK that covers a retransmission while it is on the wire    the retransmission is sent whole and identical to
                                                            the original. Its blocks are freed after it ends
session reset while a host segment or retransmission of     that frame is never sent. The session can be opened
that session is prepared and has not started                again at once and starts with empty lists
session reset on an edge from a segment lookup to its       the lookup answers not found, and no frame is
answer                                                      prepared from it
session reset on the edge on which its prepared host        the frame has started and is sent whole
segment or retransmission starts
session reset while its host segment or retransmission is   the frame is sent whole, identical to the original.
on the wire                                                 Its blocks return after it ends
order frame aborted on its first word while the payload     the aborted frame leaves no descriptor. The earlier
copy of the order frame before it is still being written    order's descriptor keeps its own SEQ, and every
                                                            retransmission of it carries that SEQ
==========================================================  ===================================================

Registers
---------

The AXI4-Lite slave decodes a 1 MiB space into regions. Reads and writes of
an address outside every region return ``DECERR``. A region of a feature left
out at build time reads as zero and ignores writes. Only 32-bit accesses are
defined. Bits outside a register's fields read as 0 and ignore writes. Write
strobes apply per byte, except in the template window's ``SELECT`` and
descriptor registers, which take the whole written word whatever its strobes.
The DMA's ring size registers take the whole word as well and clamp it.

==========  =======  ==============  ===============================================
base        size     region          contents
==========  =======  ==============  ===============================================
0x00000     4 KiB    global          identification, control, addresses, timer
                                     settings, interrupts, cycle counter
0x01000     4 KiB    ARP             8-entry ARP cache
0x02000     4 KiB    receive         reply limits, parser verdict counters, reply
                                     counters
0x10000     64 KiB   session         configuration and status, 256 bytes per session
0x20000     128 KiB  command         session commands
0x40000     128 KiB  template        template window
0x60000     64 KiB   counter         per-session counters
0x70000     64 KiB   trace           trace buffer
0x80000     64 KiB   DMA             ring registers
==========  =======  ==============  ===============================================

The address's two low bits are ignored. A region answers every request
exactly once.

Register port across resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port holds at most one write address, one write data beat and one read
address. A part is held from the edge that takes it until the edge on which
the host takes the response of its access, or until ``rst_bus`` ends it. On
an edge on which neither reset is high, ``s_axil_awready`` is high when no
write address is held, ``s_axil_wready`` when no write data is held and
``s_axil_arready`` when no read address is held. A part of a kind can
therefore be taken on the edge after the host takes the response that freed
the previous one.

The port serves one access at a time. A read is ready once its address has
been taken, and a write once both its address and its data have been taken,
in either order. The port starts a ready access on the first edge that comes
after the edge on which its last part was taken, after the edge on which the
host took the response of the previous access, and after the edge that ends
a wait for a region's answer (below). The access is in service from its
start until the host takes its response. When a read and a write can start
on the same edge, the kind that did not go last goes first, and after
``rst_bus`` that is the write. A response becomes valid on the edge that
raises ``s_axil_bvalid`` or ``s_axil_rvalid``, so the host can take it on
the next edge at the earliest. An access to the global region, to a region
left out at build time or to no region has its response valid on the edge
after it starts, and a DMA access two edges after it starts. The other
regions answer later, after a latency that this document does not bound.

``rst_bus`` resets the handshake of the port (the held parts, the access in
service and the response registers), and ``rst`` does not. The global
registers are reset by ``rst`` alone. While ``rst`` or ``rst_bus`` is high,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low. They
follow the registered resets without a further register, so no part of an
access is taken on an edge on which either reset is high.

These rules hold for ``rst``:

* An access meets ``rst`` on an edge R on which ``rst`` is high and
  ``rst_bus`` is low when some part of it was taken on an edge before R and
  its response had not become valid on an edge before R.
* An access that meets ``rst`` is answered with ``SLVERR``. A read returns
  0. A write leaves every register at the value that ``rst`` gives it. It is
  not carried out after R, and a region that took it before R is reset on R.
  A template payload write may have reached the payload memory before R
  (Template window).
* Let R be the first edge on which the access meets ``rst``. If the access
  started on an edge before R, its response becomes valid on R. Otherwise
  it starts on edge E by the start rule and its response becomes valid on
  edge E+1. E is R if the port is idle on R, the edge after R if R ends a
  wait for a region's answer, and later if a part or the previous response
  is still outstanding, which may be after ``rst`` falls.
* A write of which only the address or only the data was taken before R
  waits for its other part, which the port takes after ``rst`` falls, and is
  then answered as above.
* A response that became valid before R keeps ``BRESP``, ``RRESP`` and
  ``RDATA`` until the host takes it, while ``rst`` is high or after it falls.
  Its write was made before R, and ``rst`` then returned that register to
  its reset value.
* An access whose parts are all taken after the last edge of ``rst`` is
  served as usual.

These rules hold for ``rst_bus``, where X is the first edge of a pulse:

* On an edge on which ``rst_bus`` is high the port takes no beat on any
  channel. On X it ends every access that it holds without a response,
  whether parts of it were taken, it is in service or its response is
  valid. The one exception is a response whose valid and ready are both
  high on X. The host takes it on X, and it is delivered.
  ``s_axil_bvalid`` and ``s_axil_rvalid`` are low after X until the port
  answers an access taken after ``rst_bus`` falls.
* An ended access that started on an edge before X, and that ``rst`` did
  not meet, was carried out, with the outcome that its region gave it. A
  write that its region accepts was made, and one that it refuses with
  ``SLVERR`` changed only what the refusal sets (``STATUS`` bit 8 of a held
  template). A read had any effect that a read has (a read of ``CYCLE_LO``
  latches ``CYCLE_HI``). Such an ``ISS_KEY`` write takes effect for the
  open commands taken after X. An ended access that had not started
  was not carried out.
* On X the DMA's registers return to their reset values, and what the DMA
  did before that edge stands. The specification (Reset) gives the outcome
  for host segments and receive entries. The DMA applies a write on the
  edge on which it samples it, the edge after the access starts. A DMA
  access that started on the edge before X is therefore sampled on X, is
  answered ``SLVERR`` (DMA) and changes nothing.
* If a region had not answered an ended access on or before X, the port
  waits for that answer. The answer arrives on the edge that would have
  raised the access's response. The wait is kept through every later pulse
  of ``rst_bus`` and ends only on the edge on which the answer arrives or on
  an edge with ``rst`` high. No access starts before the edge after the one
  that ends the wait.
* On an edge on which both resets are high, the rules of ``rst_bus`` apply.

Because the port drops its responses on X without a handshake, ``rst_bus``
must be high on exactly the edges on which the host's master is in reset,
or shared with the master's reset in pulses of at least two edges (Ports).
A master that leaves reset before ``rst_bus`` rises can take an old
response as the answer to a new access, and a master that is not reset
waits forever for a dropped response. At power-on ``rst_bus`` is asserted
with ``rst``, and the two may fall on different edges. A part can first be
taken on the first edge after both are low.

Global registers
~~~~~~~~~~~~~~~~

==========  ===================  ======  ====================  ==========================================
offset      name                 access  reset                 meaning
==========  ===================  ======  ====================  ==========================================
0x000       ``ID``               RO      0x4D535430
0x004       ``VERSION``          RO      0x00010000
0x008       ``BUILD``            RO      0x3F03                bit 0 ``SPEC_EN``, bit 1 ``INSTR_EN``,
                                                               bits 15:8 sessions minus one
0x00C       ``CONTROL``          RW      0                     bit 0 transmit enable, bit 1 receive enable
0x010       ``LOCAL_MAC_LO``     RW      0                     MAC bits 31:0
0x014       ``LOCAL_MAC_HI``     RW      0                     MAC bits 47:32 in bits 15:0. Bits 47:40
                                                               are the first byte on the wire
0x018       ``LOCAL_IP``         RW      0
0x01C       ``TICK_CYCLES``      RW      391                   bits 15:0, timer tick in clock cycles
                                                               (about 1 us)
0x020       ``TS_PRESCALE``      RW      1000                  bits 15:0, timer ticks per TCP timestamp
                                                               tick
0x024       ``RTO_INIT``         RW      1,000,000             bits 31:0, timer ticks
0x028       ``RTO_MIN``          RW      1,000,000             bits 31:0, timer ticks
0x02C       ``RTO_MAX``          RW      60,000,000            bits 31:0, timer ticks
0x030       ``DELACK_TICKS``     RW      40,000                bits 31:0, timer ticks
0x034       ``KEEPALIVE_IDLE``   RW      7,200,000             bits 31:0, timestamp ticks, 0 disables
0x038       ``MSL_TICKS``        RW      30,000                bits 31:0, timestamp ticks
0x03C       ``SYN_RETRIES``      RW      5                     bits 3:0
0x040       ``STARVE_LIMIT``     RW      16                    bits 7:0, order frames before one
                                                               lower-class frame may go, 0 disables the
                                                               guard
0x044       ``ORDER_RESERVE``    RW      1024                  bits 11:0, retransmit blocks kept for
                                                               orders
0x048       ``IRQ_STATUS``       W1C     0                     a cause set on the edge of its clear wins
0x04C       ``IRQ_MASK``         RW      0
0x050       ``CYCLE_LO``         RO                            cycle counter bits 31:0, latches the upper
                                                               half
0x054       ``CYCLE_HI``         RO                            latched bits 63:32
0x058       ``ISS_KEY0``         WO      0                     ISS key bytes 3:0, byte 0 in bits 7:0
0x05C       ``ISS_KEY1``         WO      0                     ISS key bytes 7:4
0x060       ``ISS_KEY2``         WO      0                     ISS key bytes 11:8
0x064       ``ISS_KEY3``         WO      0                     ISS key bytes 15:12
0x068       ``THR_TICK_CYCLES``  RW      391                   throttle tick in clock cycles, bits 15:0,
                                                               64 or more
==========  ===================  ======  ====================  ==========================================

An undefined offset or a write to a read-only register gets ``SLVERR`` and
reads as 0. A read of a write-only register is answered ``OKAY`` with 0, so
the ISS key cannot be read back. The specification gives the ISS that the key
enters. A key write takes effect for the open commands taken after its
response. ``irq`` is the registered OR of ``IRQ_STATUS`` and ``IRQ_MASK``.
A write of ``THR_TICK_CYCLES`` below 64 gets ``SLVERR`` and changes nothing.
Write strobes merge into the old value before the check, which reads bits
15:0 alone. A valid write takes effect on the edge on which
``s_axil_bvalid`` of the write rises.

Interrupt causes
~~~~~~~~~~~~~~~~

===  ======================================================
bit  cause
===  ======================================================
0    the receive ring holds entries (``RX_PROD`` differs from ``RX_CONS``)
1    the event ring holds entries
2    a DMA error flag is set (``STATUS`` of the DMA region)
===  ======================================================

ARP cache
~~~~~~~~~

Eight entries of 16 bytes from 0x01000. Each entry holds the IP address
(+0x0), MAC bits 31:0 (+0x4), MAC bits 47:32 (+0x8) and a valid bit (+0xC).
An ARP reply received for an address that an entry holds sets that entry's
MAC and valid bit. A reply and a host write on the same edge are both
applied, and the reply wins, except that a reply is not applied to an entry
whose address is written on that edge. A session's peer MAC comes from the
lowest valid entry that holds its next hop, which is its peer IP when the
next hop register is 0. With no such entry the peer MAC is 0, and the
session's frames are still sent, so software resolves the next hop before it
opens a session. A MAC is committed whole. A write of MAC bits 31:0 (+0x4, or
``LOCAL_MAC_LO``) only stages the word. The next write of bits 47:32 of the
same MAC (+0x8, or ``LOCAL_MAC_HI``) commits both words on the edge u of that
write, so every frame carries either the old MAC or the new one. A write of
bits 47:32 with no staged low word commits the low word in force again. A
read returns the MAC in force, not a staged word. An ARP reply that sets an
entry's MAC leaves a low word staged for that entry in place, so the next
write of bits 47:32 commits the host's whole MAC over the reply's.

Receive registers
~~~~~~~~~~~~~~~~~

From 0x02000. The limits of challenge ACKs and reset replies, and the
receive counters. Every counter is 32 bits, wraps, and is cleared only by
``rst``, never by ``rst_bus``. ``RX_ENTRIES`` is 16 bits and counts on the
edge on which ``RX_PROD`` steps, so a read sampled on an edge returns the
steps before that edge. The specification gives its use after ``rst_bus``. A write to a counter, or to an undefined offset, gets ``SLVERR``
and an undefined offset reads as 0.

======  ===================  ======  =========  =================================================
offset  name                 access  reset      meaning
======  ===================  ======  =========  =================================================
0x000   ``CACK_LIMIT``       RW      10         bits 15:0, challenge ACKs granted per window
0x004   ``CACK_INTERVAL``    RW      5,000,000  challenge ACK window in timer ticks
0x008   ``RST_LIMIT``        RW      200        bits 15:0, reset replies accepted per window
0x00C   ``RST_INTERVAL``     RW      1,000,000  reset reply window in timer ticks
0x010   ``CACK_SENT``        RO      0          challenge ACKs granted
0x014   ``CACK_DROPPED``     RO      0          challenge ACKs suppressed by the limit
0x018   ``RST_SENT``         RO      0          reset replies accepted and queued
0x01C   ``RST_DROPPED``      RO      0          reset replies dropped by the limit or a full
                                                queue
0x020   ``RX_ENTRIES``       RO      0          bits 15:0, receive entries whose header write
                                                was answered (steps of ``RX_PROD``) since
                                                ``rst``, wraps
0x100   ``RX_FRAMES``        RO      0          frames from the receive MAC, runts included
0x104   ``RX_RUNT``          RO      0          frames of 56 bytes or less, which get no verdict
======  ===================  ======  =========  =================================================

Every frame of 57 bytes or more gets exactly one verdict, and each verdict
has a counter. The verdicts are tried in the order of the table, and the
first that applies is counted.

======  ======================  ===============================================================
offset  name                    verdict
======  ======================  ===============================================================
0x108   ``RX_BAD``              the MAC marked the frame bad (FCS, length, framing)
0x10C   ``RX_DMAC``             destination MAC neither ``LOCAL_MAC`` nor broadcast ARP
0x110   ``RX_ARP_REPLY``        ARP reply for ``LOCAL_IP``, taken into the ARP cache
0x114   ``RX_ARP_REQUEST``      ARP request for ``LOCAL_IP``, answered
0x118   ``RX_ARP_OTHER``        any other ARP frame, dropped
0x11C   ``RX_ETYPE``            neither ARP nor IPv4, dropped
0x120   ``RX_IP_HDR``           IPv4 version, header length or total length wrong
0x124   ``RX_IP_CSUM``          IPv4 header checksum wrong
0x128   ``RX_FRAG``             IPv4 fragment
0x12C   ``RX_PROTO``            IPv4 protocol not TCP
0x130   ``RX_IP_DST``           IPv4 destination not ``LOCAL_IP``
0x134   ``RX_TCP_HDR``          TCP data offset, length or options malformed
0x138   ``RX_TCP_CSUM``         TCP checksum wrong
0x13C   ``RX_NO_SESSION``       no session matches, a reset reply is requested
0x140   ``RX_VLAN``             VLAN ID differs from the matched session's
0x144   ``RX_CLOSED``           matched session is CLOSED, a reset reply is requested
0x148   ``RX_FIFO_FULL``        too few RX FIFO rows or no segment slot
0x14C   ``RX_SUM_FULL``         summary queue to the session engine full
0x150   ``RX_ACCEPTED``         summarized to the session engine
======  ======================  ===============================================================

A counter shows a verdict from the edge after the verdict is made, at the
latest 64 cycles after the last word of the frame is received.

Session registers
~~~~~~~~~~~~~~~~~

256 bytes per session from 0x10000. The writable registers other than the
throttle's (``THR_*``) can be changed only while the session is CLOSED. A
write at any other time gets ``SLVERR`` and changes nothing. The throttle's
registers can be written in every state.

======  ======  ===============================================================
offset  access  meaning
======  ======  ===============================================================
0x00    RW      peer IP
0x04    RW      peer port in bits 31:16, local port in bits 15:0
0x08    RW      bit 16 VLAN tag present, bits 15:0 tag control information
0x0C    RW      bits 15:0 MSS offered (0 means 536), bits 19:16 window scale
                offered (15 means none), bit 20 timestamps offered
0x10    RW      bit 0 speculative mode
0x14    RW      receive quota in bytes, bits 23:0
0x18    RW      next hop IP, 0 for an on-link peer
0x1C    RW      bit 0 the session's 4-tuple takes part in receive matching
0x20    RW      ``THR_EN``: bit 0 enables the session's message-rate throttle
0x24    RW      ``THR_BURST``: bucket size in tokens, bits 9:0, 1 to 1,023, reset 16
0x28    RW      ``THR_PERIOD``: throttle ticks per token, bits 15:0, 1 to 65,535,
                reset 1,000
0x2C    RW      ``THR_HOST``: bit 0, host segments of the session take tokens too
0x40    RO      TCP state (0 CLOSED to 10 TIME-WAIT, RFC 9293 order)
0x44    RO      SND.UNA
0x48    RO      RCV.NXT
0x4C    RO      SND.WND in bytes, with the window scale applied
0x50    RO      cwnd
0x54    RO      SRTT in eighths of a timer tick, 0 before the first sample
0x58    RO      RTO in timer ticks
0x5C    RO      resolved peer MAC bits 31:0
0x60    RO      resolved peer MAC bits 47:32
0x64    RO      effective send MSS, the longest host segment that is sent, 0 while
                the session is not ESTABLISHED or CLOSE-WAIT
0x68    RO      ``HOST_SEGMENTS``: host segments taken for sending (completion
                status ``OK``), 32 bits, wraps
0x6C    RO      ``HOST_BYTES``: payload bytes of those segments, 32 bits, wraps
0x70    RO      ``HOST_DESCRIPTORS``: transmit descriptors of the session that
                the DMA finished with any status, 32 bits, wraps
0x74    RO      ``THR_TOKENS``: the throttle's free count, bits 9:0
======  ======  ===============================================================

``HOST_SEGMENTS``, ``HOST_BYTES`` and ``HOST_DESCRIPTORS`` are cleared by
``rst`` and on the edge after an active or passive open of the session is
answered without error. ``rst_bus`` does not change them. A descriptor counts
from the edge after the one on which it finishes, which for a segment is the
edge on which the retransmit buffer takes its last payload beat. A segment
whose session the engine resets between its header and its last beat counts
in none of them. The specification gives the rules.

A write of ``THR_BURST`` outside 1 to 1,023 or of ``THR_PERIOD`` of 0 gets
``SLVERR`` and changes nothing. Write strobes merge into the old value before
the check, which reads the register's own bits (9:0 and 15:0), so a write of
0x401 sets ``THR_BURST`` to 1. A valid ``THR_*`` write takes effect on edge
b - 1, where b is the edge on which ``s_axil_bvalid`` of the write rises. A
read of a ``THR_*`` register returns its value as it stands after the edge
on which the access starts, so ``THR_TOKENS`` gives the free count of that
moment. The specification (Orders, Message-rate throttle) gives how the
registers act and what a write does when it meets other changes on its edge.

Frame headers after a write
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first two data words of a frame carry its destination MAC, its source
MAC and its VLAN tag or EtherType. They are taken in the cycle in which the
frame starts, from the ARP cache (through the session's next hop or peer IP),
the ``LOCAL_MAC`` registers and the session's VLAN register. The IPv4
addresses, the ports and the checksums built from them are taken on the
start edge. A write to any of these registers takes effect on a fixed edge u.
Every frame whose start word leaves on edge u+1 or later carries the new
value, with checksums that hold it, and every frame whose start word leaves
on edge u or earlier carries the old value. Let b be the edge on which
``s_axil_bvalid`` of the write rises:

====================================================  ======
register written                                      u
====================================================  ======
ARP cache entry (any word), session peer IP,          b - 2
ports, next hop or VLAN
``LOCAL_MAC_LO``, ``LOCAL_MAC_HI``, ``LOCAL_IP``      b
====================================================  ======

For a MAC, the write in the table is the one of bits 47:32, which commits
the staged low word with it. So a frame that starts on the response edge or
later always carries the new values. An ARP reply received from the wire is applied to the cache on
one edge and follows the same rule from that edge.

The timestamp option follows the session's negotiated state in the same way.
The engine records it in the update that moves the session's state at the
handshake, so the first frame that the new state allows (the SYN-ACK, the
handshake ACK or the first order) and every later frame carries it.

Session commands
~~~~~~~~~~~~~~~~

======  ======  ====================================================================
offset  access  meaning
======  ======  ====================================================================
0x000   WO      bits 2:0 command, bits 13:8 session, bit 16 use ``ARG`` as the ISS
                (otherwise the ISS is the RFC 6528 one of the specification)
0x004   RW      ``ARG``: the ISS of an active open, or the credit in bytes (23:0)
======  ======  ====================================================================

The commands are 1 active open, 2 passive open, 3 close, 4 abort and 5 credit
return. A write is answered when the command has been applied. It gets
``SLVERR`` for an open while the session is not CLOSED, for a close in CLOSED,
FIN-WAIT-1, FIN-WAIT-2, CLOSING, LAST-ACK or TIME-WAIT, and for codes 0, 6
and 7. An abort of a CLOSED session succeeds and does nothing.

Template window
~~~~~~~~~~~~~~~

From 0x40000. The host selects one template of one session, writes its
placeholder payload and descriptors, and commits it. The template store then
computes its payload sum and FIX byte sum, writes FIX BodyLength and checks
every rule.

============  ==========  =====================================================================
offset        access      meaning
============  ==========  =====================================================================
0x000         RW          ``SELECT``: bits 8:0 session times 8 plus template. A write clears
                          ``STATUS`` bit 8
0x004         WO          ``CMD``: 1 commit, 2 invalidate, other values ``SLVERR``
0x008         RO          ``STATUS``: bit 0 valid, bit 1 held by an order, bits 7:4 code of
                          the last commit, bit 8 a write was refused because the template was
                          held
0x00C         RW          ``LEN``: payload length, 1 to 256
0x010         RW          ``BODYLEN``: bit 31 enable, bits 9:8 digits (1 to 3), bits 7:0 offset
0x014         RW          ``TRAILER``: bit 31 enable, bits 7:0 offset of the first CheckSum
                          digit
0x018         RW          ``BALANCE``: bit 31 enable, bits 7:0 offset
0x01C         RO          ``SUMS``: bits 15:0 payload sum, bits 23:16 FIX byte sum. The FIX
                          byte sum covers the bytes in front of the ``10=`` tag, with the late
                          fields' placeholder bytes left out
0x020+16f     RW          ``FIELDf``: bit 31 enable, bits 23:20 scale, bits 17:16 kind
                          (0 binary big-endian, 1 binary little-endian, 2 ASCII), bits 12:8
                          width, bits 7:0 offset
0x024+16f     RW          ``LIMITf`` bits 31:0, the largest magnitude accepted
0x028+16f     RW          ``LIMITf`` bits 63:32
0x100-0x1FC   RW          payload, byte 4w+i in bits 8i+7:8i of word w
============  ==========  =====================================================================

``LEN`` to ``LIMITf`` are one staging set for every template. A read returns
the staged value, and a commit copies the set into the selected template
with that template's payload. A write that gets ``SLVERR`` leaves the set
unchanged.

Payload writes, invalidate and commit clear the valid bit on the edge they
are accepted. Every write to a template that an open or queued order holds
gets ``SLVERR`` and sets ``STATUS`` bit 8. A failed commit gets ``SLVERR`` and
leaves the template invalid.

``rst`` invalidates every template but does not clear the payload memory,
and a payload read returns the memory as it stands, valid or not. The
template store writes a payload word, and a commit its FIX BodyLength
digits, before it answers. A payload write or commit that ``rst`` meets may
therefore have reached the memory. A later read of such a word returns
either the word before the access or the word that the access gave it
(under the write's strobes). Software writes the payload again before it
commits the template after ``rst``.

Commit codes:

====  ============================================================================
code  rule broken
====  ============================================================================
1     length outside 1 to 256
2     field kind, width or scale not allowed
3     a field, the slot, BodyLength or the trailer reaches past the payload
4     two of them overlap
5     a limit that the field cannot hold (binary: at least 2^(8w-1), ASCII: at
      least 10^min(15, w-1-[s>0]))
6     balance slot less than 16 bytes after the last byte of a late field
7     trailer and balance slot together
8     FIX rules (BodyLength or trailer digits). BodyLength needs the trailer
====  ============================================================================

Counters
~~~~~~~~

From 0x60000, 0x40 bytes per session, two words per counter. Counter i of
session s is at s times 0x40 plus i times 8, low word first. Every counter
is 48 bits. Reading the low word captures all 48 bits and the high word
returns the captured upper bits, so a value is never torn.

=====  =================  ================================================================
index  counter            counts
=====  =================  ================================================================
0      arms               ARMs that pass their checks
1      commits            commit beats that an open order takes, and the commit on its ARM
                          unless an abort rides with it. A commit that ends the order
                          ``LATE_MISS`` for a missing field is counted
2      aborts             orders that end ``ABORTED``, ``RANGE`` or ``SESSION_RESET``. An
                          ARM that a session reset ends at its check is counted here and
                          not as an arm
3      late-field misses  orders that end ``LATE_MISS``
4      retransmits        retransmission frames sent
5      throttled ARMs     ARMs refused with ``REJ_THROTTLED``
=====  =================  ================================================================

The low-word read shares the counter memory's read port with the counter
updates and takes it on a cycle without an update. It returns the value
before any increment that is still in the update pipeline on the edge on
which it takes the port. Under any traffic the response of a low-word read
becomes valid 4 to 6 edges after the access starts, and that of every other
access to the counter region 2 edges after it starts. ``make test-instr``
checks the bound with an order event on every cycle that the instrumentation
leaves free.

======  ======  =================================================
offset  access  meaning
======  ======  =================================================
0x1000  WO      bit 0 clears every counter
0x1008  RO      cycle counter bits 31:0, captures the upper half
0x100C  RO      captured cycle counter bits 63:32
0x1010  RO      order records dropped
0x1014  RO      order contexts overwritten
======  ======  =================================================

A write to a counter, an unaligned address or an unknown offset gets
``SLVERR``.

Trace buffer
~~~~~~~~~~~~

From 0x70000. The buffer records 4,096 entries of 128 bits continuously from
reset. After the trigger entry it writes 4,095 minus ``PRE`` more entries and
stops. Reading during capture is allowed and returns the entry at
``READ_INDEX`` as it is at the read.

======  ======  ====================================================================
offset  access  meaning
======  ======  ====================================================================
0x00    RW      ``CTRL``: bit 0 writing 1 restarts recording with an empty buffer,
                bit 1 the next recorded event is the trigger. Writing 0 to both bits
                stops recording and keeps the entries. Writing 2 makes the next
                recorded event of a running capture the trigger without restarting
                it
0x04    RO      ``STATUS``: bit 0 running, bit 1 triggered, bit 2 done
0x08    RW      ``PRE``: pre-trigger depth, 12 bits
0x0C    RO      ``WRITE_INDEX``: the place of the next entry. A restart writes from 0
0x10    RO      ``FILL``, 0 to 4096
0x14    RO      ``TRIG_INDEX``
0x18    RO      events dropped
0x20    RW      ``ENABLE``: bit 0 event mask, bit 1 first-word latency, bit 2 last-word
                latency, bit 3 two-event sequence, bit 4 session. With bits 3:0 clear,
                bit 4 triggers on the first recorded event of ``SESSION``. Otherwise
                it restricts the enabled kinds to events of ``SESSION``
0x24    RW      ``MASK``: one bit per event type
0x28    RW      ``SESSION``
0x2C    RW      first-word latency threshold in cycles (trigger when above)
0x30    RW      last-word latency threshold in cycles
0x34    RW      ``SEQ``: event A type in bits 3:0, event B type in bits 7:4
0x38    RW      ``WINDOW``: B must follow A within this many recorded cycles
0x40    RW      ``READ_INDEX``
0x44    RO      ``DATA0`` (bits 31:0 of the entry). Reading it loads the entry
0x48    RO      ``DATA1``
0x4C    RO      ``DATA2``
0x50    RO      ``DATA3``. Reading it advances ``READ_INDEX``
======  ======  ====================================================================

An entry holds the timestamp in bits 127:64, the event type in bits 63:60,
the tag in bits 59:58, the session in bits 57:52, the order id in bits 51:36,
the status in bits 35:32 and 32 bits of data. The types are 0 to 5 for the
order events (arm, commit, abort, late-field miss, sent, rejected), 6 first
word, 7 last word and 8 retransmission. The data of a first-word or last-word entry is the latency
from the arm in cycles, saturated at 32 bits. Every entry of an order,
first-word and last-word entries included, carries the order id that the
strategy port reports in its status beat.

A first-word entry is stamped when the word passes the patch point, and a
last-word entry when the terminate word leaves the pins. An order event is
stamped when it leaves order control's event queue, a few edges after its beat
or decision, so entries are recorded in the order they reach the buffer and an
order event can follow a frame entry with a later timestamp.

DMA
~~~

======  ======  =====================================================================
offset  access  meaning
======  ======  =====================================================================
0x000   RW      ``CONTROL``: bit 0 transmit ring, bit 1 receive ring, bit 2 event
                ring
0x004   RW1C    ``STATUS``: bit 0 event record dropped, bit 1 transmit descriptor
                error, bit 2 (RO) AXI link quiet, bit 3 AXI write error
0x008   RO      event records dropped
0x010   RW      transmit ring base bits 31:0, 16-byte aligned
0x014   RW      transmit ring base bits 63:32
0x018   RW      transmit ring size as log2 of entries (1 to 15). A write of 0 gives
                1, and a value above 15 or with a bit of 31:5 set gives 15
0x01C   RW      transmit producer index (host)
0x020   RO      transmit consumer index
0x030   RW      receive ring base bits 31:0, 2 KiB aligned
0x034   RW      receive ring base bits 63:32
0x038   RW      receive ring size, log2 of entries, clamped as the transmit size
0x03C   RO      receive producer index
0x040   RW      receive consumer index (host)
0x050   RW      event ring base bits 31:0, 32-byte aligned
0x054   RW      event ring base bits 63:32
0x058   RW      event ring size, log2 of entries, clamped as the transmit size
0x05C   RO      event producer index
0x060   RW      event consumer index (host)
======  ======  =====================================================================

Every access to the region is answered on the edge after the DMA samples
it, which is two edges after the access starts. The DMA samples and answers
a request on an edge with ``rst_bus`` high as well. An access that it
samples, or whose answer arrives, on such an edge is answered ``SLVERR``
with read data 0. Only ``rst`` resets its answer.

Indices are free-running 16-bit counts, and entry i of a ring of 2^n entries
is at index i modulo 2^n. A ring's base and size can be written only while
that ring is disabled, and a write at any other time gets ``SLVERR``. A base
must be aligned to its entry, because the DMA reads a descriptor and writes a
header or record as whole aligned beats. A write of base bits 31:0 whose
value after its byte strobes has a bit set below the entry size gets
``SLVERR`` and leaves the register unchanged. These are bits 3:0 of the
transmit base, 10:0 of the receive base and 4:0 of the event base. The
producer and consumer index of a ring have one writer each, so the host's
doorbell write and the DMA's update never meet on one register.

* A transmit descriptor is 16 bytes: the payload address (bytes 0 to 7, 16-byte
  aligned), the length (bytes 8 and 9), the session (byte 10) and the TCP flags
  to add (byte 11). A descriptor with length 0, a length above 2047, a
  misaligned address or a session outside the block completes with an error
  and sends nothing. So does a length above the effective send MSS of the
  session, which the specification defines. A segment is never split.
* A receive entry is 2 KiB. Its first 16 bytes hold the length (bytes 0 and
  1), the session (byte 2), flags (byte 3) and the sequence number of the
  first byte (bytes 4 to 7). Flag bit 0 is set when a write of the entry's
  payload got an error response, and the other bits are 0. The payload
  follows at byte 16. The DMA writes the payload, then the header, then
  advances ``RX_PROD``. A full ring holds the payload in the RX FIFO, and
  nothing is dropped. An entry that ``RX_PROD`` did not cover when
  ``rst_bus`` rose is written again to the reprogrammed ring, as the
  specification describes.
* An event record is 32 bytes: type (byte 0), session (byte 1), state or status
  (byte 2), template (byte 3), order id or ring index (bytes 4 and 5), and for
  order records the arm, first-word and last-word timestamps (bytes 8, 16 and
  24). The types are 1 session state change, 2 transmit completion and 3 order
  record. The ring index of a transmit completion is the descriptor's
  free-running index. A record that finds the ring full is dropped, counted
  and flagged.
* Every ARM gets exactly one order record. An accepted order gets it once it
  is final and, if it started, its frame has ended. A rejected ARM gets it at
  its rejection, with its own order id, the edge of the ARM as its arm
  timestamp and first-word and last-word timestamps of 0. An ARM that a
  session reset ends at its check gets its record in the same way, with
  status ``SESSION_RESET``. A ``PROTOCOL`` beat gets none. A record is dropped and counted when the event ring writes
  records more slowly than they are made (the specification gives the rate),
  and like any event record when the event ring is full or disabled, or while
  the DMA is in reset.
* The DMA keeps up to eight write bursts open on one AXI ID. A producer
  index advances only when every write of the entries or records it covers
  has been answered, so an entry or record that software sees is in host
  memory unless its response was an error.

The status byte of a transmit completion record is one of these:

======  ==============  ==============================================================
status  name            meaning
======  ==============  ==============================================================
0       ``OK``          the segment was placed in the retransmit buffer for sending
1       ``TOO_LONG``    length above the effective send MSS of the session
2       ``BAD_DESC``    length 0 or above 2047, misaligned address or unknown session
3       ``BUS_ERROR``   an AXI read of the descriptor or the payload returned an error
======  ==============  ==============================================================

An AXI read or write response of ``SLVERR`` or ``DECERR`` has these outcomes:

* Descriptor read: nothing is sent, and the descriptor completes with
  ``BUS_ERROR``.
* Payload read: every beat of the segment is still taken, but the retransmit
  buffer drops the segment when its last beat arrives. Nothing is sent, no
  sequence number moves, its blocks return to the free list and the
  descriptor completes with ``BUS_ERROR``.
* Receive entry or event record write: ``STATUS`` bit 3 and the error
  interrupt cause are set. The DMA carries on as after a good response, so
  the producer index advances, the payload leaves the RX FIFO and the entry
  or record counts as written, although host memory may not hold it. A
  failed header write leaves no mark in the entry, so software checks each
  entry's sequence number against its session's stream. An
  error on a payload write of a receive entry also sets flag bit 0 in that
  entry's header, which is written after the payload, so software knows
  which entry of which session lost payload and resets the session.
