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
                         commit and the session mode bit is ignored
``INSTR_EN``    1        counters, timestamps and trace buffer built. With 0 their
                         registers read as zero and no order record is written
``N_SESSIONS``  64       sessions. The product is specified and tested at 64. Smaller
                         values serve layout and formal runs only
==============  =======  =============================================================

Ports
-----

================================  =====  =====  ===================================================
port                              dir    width  meaning
================================  =====  =====  ===================================================
``clk``                           in     1      clock
``rst``                           in     1      synchronous reset of the whole block but the AXI
                                                isolation stage
``rst_bus``                       in     1      synchronous reset of the AXI isolation stage. It is
                                                asserted with ``rst`` at power-on
``m_mii_tx_data``                 out    64     25GMII transmit data, lane 0 in bits 7:0
``m_mii_tx_ctrl``                 out    8      25GMII transmit control, one bit per lane
``s_mii_rx_data``                 in     64     25GMII receive data
``s_mii_rx_ctrl``                 in     8      25GMII receive control
``s_strat_valid``                 in     1      strategy beat valid
``s_strat_ready``                 out    1      strategy beat ready
``s_strat_op``                    in     2      0 ARM, 1 FIELD, 2 CTRL
``s_strat_tag``                   in     2      order tag chosen by the strategy
``s_strat_session``               in     6      session of an ARM
``s_strat_template``              in     3      template of an ARM
``s_strat_field``                 in     2      late field index of a FIELD
``s_strat_value``                 in     64     late field value of a FIELD, two's complement
``s_strat_commit``                in     1      commit the order of this tag
``s_strat_abort``                 in     1      abort the order of this tag
``m_strat_status_valid``          out    1      one final status beat per order, no ready
``m_strat_status_tag``            out    2
``m_strat_status_order_id``       out    16
``m_strat_status_session``        out    6
``m_strat_status_code``           out    4      see Status codes
``s_axil_*``                      in/out        AXI4-Lite slave, 20-bit address, 32-bit data
``m_axi_*``                       in/out        AXI4 master, 64-bit address, 128-bit data, 4-bit ID,
                                                INCR bursts of up to 256 bytes
``irq``                           out    1      level interrupt, ``IRQ_STATUS`` and ``IRQ_MASK``
================================  =====  =====  ===================================================

While ``rst`` is high, ``s_strat_ready``, ``m_strat_status_valid``,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axil_bvalid`` and ``s_axil_rvalid`` are low, and the transmit bus
carries idle characters (``0x07`` in every lane with every control bit set).
Every port accepts a transfer on the first edge after ``rst`` falls.

25GMII transmit
---------------

Frames start on lane 0 or lane 4 with the start character ``0xFB``
followed by six ``0x55`` preamble bytes and the ``0xD5`` start-of-frame
delimiter, end with the 4-byte FCS and the terminate character ``0xFD``, and
are separated by idles. The deficit idle count keeps the average
inter-packet gap at 12 bytes, with a minimum of 9 bytes between a terminate
and the next start. Frames shorter than 60 bytes are padded with zeros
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
be open at once. A tag is busy from its ARM until the order's final status
beat. The ``commit`` and ``abort`` flags can ride on any beat of the order,
including its ARM and its FIELD beats. With both set, the abort wins.

``s_strat_ready`` is low in reset and while the status FIFO has fewer than
five free entries, and high otherwise. Every order ends with exactly one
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
11      ``REJ_BLOCKS``          ARM without a block credit in the order reserve
12      ``REJ_WAITING``         ARM on a session that already has an order waiting for its
                                window
13      ``PROTOCOL``            FIELD or CTRL on a tag with no open order, or a field index
                                that the template lacks. The beat is dropped
======  ======================  ===========================================================

Every ARM beat, accepted or rejected, takes the next order id, a 16-bit
count that starts at 0 after reset. A ``PROTOCOL`` status carries order id 0.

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
FIELD accepted one edge after its deadline                  the frame was aborted on the deadline edge
                                                            (``LATE_MISS``). The FIELD itself is dropped
                                                            with ``PROTOCOL`` if the tag is free by then
abort after the good decision (the last data word in the    the frame ends good and the order is ``SENT``.
MAC's first register with the commit taken)                 The abort beat finds no open order and gets
                                                            ``PROTOCOL``
template write while an open or queued order refers to     ``SLVERR``, the template is unchanged and the busy
the template                                                status bit is set
ARM on a template on the edge a host write to it is         the ARM sees the template as it was before the
accepted                                                    write, and the write gets ``SLVERR``
session configuration write while the session is not        ``SLVERR``, nothing changes
CLOSED
session reset while an order frame of that session is on    the frame is error-terminated, the order ends with
the wire                                                    ``SESSION_RESET``
==========================================================  ===================================================

Registers
---------

The AXI4-Lite slave decodes a 1 MiB space into regions. Reads and writes of
a region that does not exist return ``DECERR``. A region of a feature left
out at build time reads as zero and ignores writes. Only 32-bit accesses are
defined, and write strobes apply per byte.

==========  ==============  ===============================================
base        region          contents
==========  ==============  ===============================================
0x00000     global          identification, control, addresses, timer
                            settings, interrupts, cycle counter
0x01000     ARP             8-entry ARP cache
0x10000     session         configuration and status, 256 bytes per session
0x20000     command         session commands
0x40000     template        template window
0x60000     counter         per-session counters
0x70000     trace           trace buffer
0x80000     DMA             ring registers
==========  ==============  ===============================================

The register tables of each region follow in the sections below.
