Specification
=============

Masirah-TOE is a TCP order-entry engine for one 25 Gb/s Ethernet port and 64
sessions. It sends a triggered order either speculatively, starting the frame
before the strategy has decided, or conservatively, after the commit. Late
fields are patched into the frame at the last stage before the MAC, and the
checksums stay exact because every change is added as a one's-complement
update. TCP runs in hardware for every session, and every order is time
stamped at the wire.

The block runs on one clock, ``clk``, at 390.625 MHz, which is the 64-bit
word rate of 25 Gb/s Ethernet. One 64-bit word is one 25GMII transfer. The
ports and registers are given in the interface document. This document gives
the behaviour behind them and every number that verification needs.

Data flow
---------

::

                 strategy port                       AXI4-Lite        AXI4
                      |                                  |              |
                +-----v------+   +-----------+      +----v-----+   +----v-----+
                | order ctrl |<--| templates |<-----| registers|   |   DMA    |
                +-----+------+   +-----+-----+      +----+-----+   +-+------+-+
                      |                |                 |           |      ^
    +-----------+  +--v----------------v--+   +----------v--+        |      |
    | session   |->| scheduler, builder   |<--| retransmit  |<-------+      |
    | engine    |  +----------+-----------+   | buffer      |               |
    | timers    |             |               +------^------+               |
    +--^-----^--+      +------v------+               | tap                  |
       |     |         |   patcher   |---------------+                      |
       |     |         +------+------+                                      |
       |     |          patch point                                         |
       |     |         +------v------+                                      |
       |     |         |  MAC tx     |--> 25GMII transmit                   |
       |     |         +-------------+                                      |
       |  +--+--------+   +---------+   +---------+                         |
       |  | RX parser |<--| MAC rx  |<--| 25GMII  |                         |
       |  +--+--------+   +---------+   +---------+                         |
       |     |                                                              |
       +-----+--> RX FIFO ---------------------------------------------------+

Transmit frames leave the scheduler and builder one word per cycle, already
placed in the wire lanes of their start lane. The patcher writes late fields
and the TCP checksum of order frames at the patch point, which is the last
combinational stage in front of the MAC. The MAC has exactly two registers
between the patch point and the pins. The retransmit buffer copies order
payload from the patch point, so a retransmitted order is byte-identical to
the original.

Received frames are checked by the MAC and parsed in cut-through. Payload
goes into the RX FIFO as it arrives, and the session engine decides at the
end of the segment whether it is committed to the host.

Reset
-----

There is one synchronous reset for the block, ``rst``, and one for the AXI
isolation stage and the register port's handshake, ``rst_bus``. Both are
active high. Each is registered once as it enters the block, so it acts on
the edge after the one on which its port is sampled high. Here and in the
interface, a reset is high on edge E when its port was sampled high on the
edge before E. The interface, under Ports, gives the rule for the
neighbours that share a reset with the block.

* ``rst`` returns every control register of the block to its reset value:
  every session goes to CLOSED, order slots and the status FIFO are emptied,
  templates are invalid, the retransmit buffer is empty, counters and the
  trace buffer are cleared, and the register file takes its default values.
  Memory contents are not cleared, and no engine reads a location before
  writing it after reset. A host read of template payload returns the
  memory as it stands (Interface, Template window). While ``rst`` is high the transmit bus carries
  idles and no port accepts a transfer.
* ``rst`` alone does not reset the AXI isolation stage. If a burst is open on
  the AXI link when ``rst`` rises, the stage finishes it: write bursts are
  completed with every strobe low, and the beats and responses of open reads
  and writes are taken and discarded. The DMA starts no transfer until the
  stage has finished.
* ``rst_bus`` resets the DMA, the isolation stage, the AXI link outputs and
  the handshake of the AXI4-Lite register port, and nothing else. It is asserted together with ``rst`` at power-on, and on
  its own whenever the host interconnect is reset. While it is high every AXI
  valid and ready output is low, and the DMA's ring registers return to their
  reset values, so software programs the rings again afterwards. Event
  records produced while it is high are dropped.
* Received payload is never lost to ``rst_bus``. The RX FIFO keeps every
  entry until the DMA reports that the entry's header write was answered,
  which is the event that lets ``RX_PROD`` cover it. On ``rst_bus`` the
  FIFO's read position returns to the oldest entry that it still keeps, and
  those entries are written again, whole and in their order, once software
  has programmed and enabled the receive ring again. The FIFO starts no read
  between ``rst_bus`` and that return. An entry whose header write was
  answered before ``rst_bus`` is never written again, and every other entry
  is written again, whole, to the new ring and ahead of any newer entry. Its
  header may also stand in the old ring's memory, because the write was
  issued but not answered.
* ``rst_bus`` clears ``RX_PROD``, so an entry answered just before it can be
  complete in the old ring although software never read a producer index
  that covers it. ``RX_ENTRIES`` in the receive registers counts every step
  of ``RX_PROD`` since ``rst`` and is left by ``rst_bus``. Software keeps its
  own count of the entries it has taken since ``rst``. After ``rst_bus``, and
  before it programs the receive ring again, it reads ``RX_ENTRIES``. The
  entries of the old ring from its own count up to ``RX_ENTRIES`` (modulo
  2^16) are complete in host memory, and it takes them from there. Every
  later entry is written again to the new ring, first. Software that follows
  this rule sees every received byte exactly once.
* A host segment whose payload was still being read when ``rst_bus`` rose is
  discarded by the retransmit buffer on the first edge of the reset. Its
  blocks return to the free list, it is not sent and it moves no sequence
  number. A host segment whose payload was complete before that edge is kept
  and sent. The descriptors of a session are taken in ring order and never
  split. ``HOST_DESCRIPTORS`` counts those of the session that the DMA
  finished since the open, with any status, and ``HOST_SEGMENTS`` those of
  them that were kept. After ``rst_bus`` software takes the first
  ``HOST_DESCRIPTORS`` descriptors it submitted for the session since the
  open as finished, and submits the rest again. If the failures among the
  finished ones that software saw in completion records are fewer than
  ``HOST_DESCRIPTORS`` minus ``HOST_SEGMENTS``, the record of a failed
  descriptor was lost, and software finds it from ``HOST_BYTES`` or resets
  the session.
* ``rst`` leaves the handshake and response state of the register port, so
  an access that the host started before ``rst`` rose is still answered and
  the host's register bus never hangs. An access that ``rst`` meets before
  its response is valid is answered with ``SLVERR``, reads 0 and leaves
  every register at its reset value. A write of which only the address or
  only the data was taken waits for its other part after ``rst`` falls. A
  response that was valid before ``rst`` rose is kept and delivered.
* ``rst_bus`` ends every access that the register port holds without a
  response, except a response that the host takes on its first edge. The
  host's master must therefore be reset on the same edges as ``rst_bus``.
  While either reset is high the port takes no address or data. The
  interface document, under Register port across resets, gives which ended
  accesses were carried out, and the edge of the response of a global, DMA
  or unmapped access and of every access that a reset meets. The other
  regions answer after a latency that depends on the unit and that the
  interface does not bound.
* The cycle counter is 0 while ``rst`` is high. It counts the edges since
  ``rst`` fell, so it reads n in the cycle after the n-th edge, and the
  timestamp of an edge is the count that the edge loads. The first edge
  after ``rst`` falls, which loads 1, is the second edge on which the port
  is sampled low.
* Every other port accepts a transfer on the first edge after the reset that
  covers it falls. The register port takes an address or data beat on the
  first edge after both resets are low on which it holds no part of that
  kind.

Transmit frames
---------------

Every TCP frame is Ethernet II with an optional 802.1Q tag, IPv4 without
options, and TCP with the timestamp option when the session negotiated it.
The frame's fields are placed as follows (byte offsets from the first byte of
the destination MAC).

==========================  ===========  ===========
field                       untagged     tagged
==========================  ===========  ===========
destination MAC             0            0
source MAC                  6            6
802.1Q tag                               12
EtherType 0x0800            12           16
IPv4 header                 14           18
IPv4 total length           16           20
IPv4 identification         18           22
IPv4 header checksum        24           28
TCP header                  34           38
TCP sequence number         38           42
TCP acknowledgment number   42           46
TCP window                  48           52
TCP checksum                50           54
TCP options (timestamps)    54           58
payload, no timestamps      54           58
payload, with timestamps    66           70
==========================  ===========  ===========

The IPv4 header carries version 4, header length 5, DSCP and ECN 0, the
don't-fragment flag, TTL 64 and protocol 6. The identification field is a
block-wide 16-bit count that advances by one for every IPv4 frame started,
aborted frames included. The timestamp option is sent as NOP, NOP, kind 8,
length 10, TSval and TSecr. A SYN or SYN-ACK carries, in this order: MSS
(kind 2, length 4), then NOP and window scale (kind 3, length 3) unless the
session offers none (scale 15) or, on a SYN-ACK, the peer offered none, then
NOP, NOP and the timestamp option when it is offered (SYN) or negotiated
(SYN-ACK). Order frames carry the flags ACK and PSH. Host segments and
retransmissions carry ACK and the flags of their descriptor.
Frames shorter than 60 bytes are padded with zero bytes by the MAC. The
padding is not part of the IPv4 total length.

Wire position
~~~~~~~~~~~~~

A frame starts in lane 0 or lane 4 of its start word, as the MAC's deficit
idle count chooses. Let the lane shift L be 0 for a lane-0 start and 4 for a
lane-4 start. Frame byte b is carried in data word floor((b + L) / 8) and in
lane (b + L) mod 8 of that word, where data word 0 is the word after the
start word. If the start word leaves on edge s, data word i leaves on edge
s + 1 + i.

Orders
------

Order life
~~~~~~~~~~

An order opens when an ARM is accepted. The ARM is rejected, with its own
status code and no other effect, if the tag is busy, the session is not
ESTABLISHED or CLOSE-WAIT or has a close pending, the template is not valid,
too few retransmit blocks are free for its payload, the session already has
an order waiting for its window, or the session's throttle has no token.

An order starts when all of these hold:

* every older order of the same session has started and been decided,
* the link is free (no frame in progress, and the MAC can take a start),
* the session is still sendable,
* the usable send window, min(SND.WND, cwnd) - (SND.NXT - SND.UNA), is at
  least the template's payload length,
* the order is speculative, or its commit has been accepted.

An order is speculative when the session's mode bit is set and the block was
built with ``SPEC_EN``. A build with ``SPEC_EN`` = 0 leaves the speculative
start out of order control and the on-wire field deadline and late-commit
checks out of the patcher. Its orders behave exactly as conservative orders
of the default build. A speculative order whose window is short at its turn
falls back to conservative and waits for its commit. Orders of different
sessions start oldest first. Same-session orders start in arm order.

The order reads SND.NXT at its start and uses it as the segment's sequence
number.

Decision
~~~~~~~~

An order is decided on the first of these edges:

* good: the edge that places the frame's last data word into the MAC's first
  register, if the commit was accepted on or before that edge and no abort
  meets it,
* abort: the edge on which a strategy abort, a range failure, a deadline miss
  or a session reset takes effect.

At the good decision SND.NXT advances by the payload length and the segment
becomes a retransmit descriptor. Nothing moves before it, so an aborted frame
never moves SND.NXT, never creates a descriptor and never consumes window.
An abort that arrives while the frame is on the wire makes the MAC end the
frame with error characters, so it never carries a good FCS. An abort before
the start sends nothing.

The order's final status beat is queued on the edge of its decision, with
one exception. The patch point reports the end of a frame on the wire that
is sent, or that is cut by a strategy abort, a session reset or a commit
with a field missing, and its beat is queued on the edge after the
decision. A frame on the wire that misses a field or commit deadline or
fails a range check has its beat queued on the decision edge, because the
patch point finds these itself, also when a commit with a field missing
comes on that edge. The tag becomes free on the edge after the beat is
queued, so an ARM on the edge after the decision can still find it busy.

Late field deadlines
~~~~~~~~~~~~~~~~~~~~

A binary late field accepted on edge e is in every word that leaves on edge
e+2 or later: the input register takes it on e, the patch multiplexer places
it in the next cycle, and the two MAC registers follow. An ASCII field takes
four more edges for the conversion, so it is in every word that leaves on
edge e+6 or later.

Let the start word leave on edge t, so data word k leaves on edge t+1+k. Let
P be the wire position of a field's first payload byte, counted from lane 0
of data word 0 (the lane shift L, the headers and the field's payload offset
added), W = floor(P / 8) its word, and C = floor(Pc / 8) the word of the TCP
checksum field, whose wire position Pc is 50 + 4 (with a VLAN tag) + L. The
last edge on which each input is accepted is:

===================================================  ==================
input                                                last accepted edge
===================================================  ==================
binary field, for its own word                       t + W - 1
ASCII field, for its own word                        t + W - 5
every binary field of a template without a slot      t + C - 3
every ASCII field of a template without a slot       t + C - 7
the same on a template with a FIX CheckSum trailer   t + C - 4 and
                                                     t + C - 8
commit of a speculative order                        t + N - 1
===================================================  ==================

N counts the data words of the frame before the MAC's padding, so edge
t + N - 1 places the last data word into the MAC's first register. An input
accepted on its last edge is sent. One that is missing by then aborts the
frame with ``LATE_MISS`` on the edge after. A range failure is found on the
edge after the FIELD beat and aborts the order on that edge, so a commit on
the same beat as an out-of-range value never sends it. For a speculative
order armed on edge a on an idle link, t = a + 3.

Templates with a balance slot send the TCP checksum of the placeholder
payload, and the slot's two bytes receive the sum of every change: the
one's-complement sum of the slot's placeholder word, the placeholder words of
every late field and trailer byte, and the complement of the sent words of
each enabled field, each word rotated for its alignment. Like every sum here,
it is 0x0000 only when every operand is 0x0000. The slot
must start at least 16 payload bytes after the last byte of any late field.
That leaves two words for the slot sum in both start lanes, with or without
the VLAN tag and the timestamp option, which are known only when the session
is open. Template commit refuses a closer slot.

Status codes at the arm
~~~~~~~~~~~~~~~~~~~~~~~

``REJ_TAG`` is decided on the edge of the ARM. The other checks are made on
the edge after it, in this order: the session is being reset
(``SESSION_RESET``), ``REJ_SESSION``, ``REJ_TEMPLATE``, ``REJ_WAITING``,
``REJ_THROTTLED``, ``REJ_BLOCKS``. A throttled ARM reserves no block. An ARM
that carries an abort ends ``ABORTED``. An ARM that
carries a commit on a template with late fields ends ``LATE_MISS``. For a
frame already on the wire, a strategy abort or session reset takes precedence
over ``RANGE``, which takes precedence over ``LATE_MISS``. ``PROTOCOL`` is
returned for a FIELD or CTRL on a tag with no open order (including one that
ends on that edge), a field index that the template lacks, a repeated field
index, a FIELD after the commit and a repeated commit. It carries the last
order id that used the tag. A CTRL beat with neither flag on a tag
with an open order is ignored and gets no status.

An order is "waiting for its window" from the turn at which it was found short
of window until it starts. A FIELD after the commit of an order that has not
started is ``PROTOCOL``, like any FIELD after a commit.

On a FIX template without a balance slot, the ASCII deadline t + C - 8 falls
on the edge after the ARM for a speculative order on an idle link, so such a
template can take only one ASCII field in time when it starts speculatively.
A template with more ASCII fields suits a conservative session, whose fields
arrive before the commit. Template commit does not refuse it.

A tag is free for an ARM accepted on any edge after the one that queues the
order's final status beat. That beat leaves on the following edge or later, so
a strategy that waits for it never finds the tag busy.

Message-rate throttle
~~~~~~~~~~~~~~~~~~~~~

Exchanges cap the message rate of each session, so every session has a token
bucket. A throttled ARM is refused at its check, before any byte leaves,
instead of being queued and sent stale. The throttle is part of every build,
with or without ``SPEC_EN`` and ``INSTR_EN``.

Each session has a free count F (0 to 1,023), a period countdown D, a host
credit C (0 or 1) and a host phase bit. Its holds are its open orders that
took a token (each marks its order slot) and its prepared host frame if that
took one. The session's level is F + C + holds. The registers are ``THR_EN``,
``THR_BURST`` (B), ``THR_PERIOD`` and ``THR_HOST`` of each session, and the
global ``THR_TICK_CYCLES``. The interface document gives their offsets.

Tokens move as follows. Every change below takes effect on the edge named,
and the changes of one edge combine exactly:

* An ARM is checked on the edge after it is accepted. On a session with
  ``THR_EN`` set and F = 0 it ends ``REJ_THROTTLED``. An ARM that passes
  every check and opens an order moves one token from F to a hold on its
  check edge. An ARM that ends on its check edge for any cause (a reject, an
  abort that it carries, a commit that it carries on a template with late
  fields) takes no token. With ``THR_EN`` clear an order takes no token and
  marks no hold.
* An order that ends ``SENT`` spends its token: the hold ends and nothing
  returns. Every other end of an order that holds a token returns it to F.
  Both happen on the edge after the one on which the order ends, and the
  hold counts in the level until then. An order ends on the edge that
  queues its final status beat, which the Decision section gives. Several
  orders of one session can end on one edge, and each returns its own
  token.
* With ``THR_EN`` and ``THR_HOST`` set, a host segment of the session is
  prepared only when C = 1 or F is at least 1, and never on an edge on which
  an ARM of the session is checked. Preparation takes the credit if C = 1 and
  a token of F otherwise, and the prepared frame holds it. The token is spent
  when the frame starts. A preparation that is cancelled or dropped returns
  it to F. A host segment that waits for a token is passed over like one
  that waits for the window, but it raises no blocked event, so it never
  starts the persist timer.
* Retransmissions and control segments take no token.

The refill runs from the throttle tick. A tick counter, cleared by ``rst``,
counts edges. On an edge on which the counter's next value would reach
``THR_TICK_CYCLES`` or pass it (after a write that lowered it) the counter
returns to 0 and the tick fires. With the
register unchanged since ``rst``, the tick therefore fires on every edge
whose timestamp is a multiple of ``THR_TICK_CYCLES``. A scan visits session
s on edge t + 1 + s after the tick on edge t. A visit to a session with
``THR_EN`` clear does nothing. Otherwise a visit that finds D = 1 (or 0)
reloads D with ``THR_PERIOD`` and makes a refill, and any other visit
decrements D. A refill adds one token if the level before the edge is below
B, and is lost otherwise. A token added on edge v is seen by the check of an
ARM accepted on edge v or later.

A host segment of a session waits when ``THR_EN`` and ``THR_HOST`` are set,
the session has a host segment queued and not prepared, and C = 0. Every
refill made while a host segment waits toggles the phase bit, whether it adds
a token or is lost, and a token added while the phase bit is set (before
its toggle on that edge) goes to C instead of F. So every second refilled
token is kept for the host segments, which ARMs never take, and neither a
flood of ARMs nor a queue of host segments starves the other. Every other
refill goes to F.

Level and bounds. Takes and returns move tokens between F, C and the holds
and leave the level unchanged. Only a refill raises it, and only spends and
the clamp below lower it, so 0 <= F and F + C + holds <= B hold at every edge
unless a write lowered B below the holds. Then F and C are 0 until enough
holds end, and a returned token that would take the level above B is
dropped.

Loads and writes:

* ``rst`` clears every F, D, C, phase bit and hold and returns the ``THR_*``
  registers to their reset values, so every throttle is disabled.
* The edge after an active or passive open of the session is answered
  without error, and the edge of a write that sets ``THR_EN`` from 0 to 1,
  load F with B less the holds (0 if the holds exceed B), D with
  ``THR_PERIOD`` and C and the phase bit with 0. The load counts the holds
  as they stand after its edge, the take of an ARM checked on that edge
  included, and uses B as it was before a ``THR_BURST`` write of the same
  edge, which then clamps. Holds taken while ``THR_EN`` was clear are not
  marked, so they never return a token.
* A write of ``THR_PERIOD`` loads D with the new value on its edge. The
  visit on that edge, if any, has already made its refill decision from the
  old D.
* A write of ``THR_BURST`` applies on its edge after every other change of
  that edge. If the level then exceeds the new B, F is lowered first, to no
  less than 0, and then C.
* A write that clears ``THR_EN`` stops the checks, takes, and refills of the
  session. Marked holds still end as above. Checks, takes and refills on the
  edge of any ``THR_EN`` write use the value before it.

The ``THR_*`` registers can be written while the session is open. The
interface document gives the edge on which a write takes effect.

Templates and late fields
-------------------------

Each session has eight templates of up to 256 payload bytes. A template holds
the placeholder payload and up to four late-field descriptors, an optional
2-byte balance slot, and an optional FIX BodyLength and CheckSum trailer. The
store computes the payload sum and the FIX byte sum when the host commits the
template, and writes the BodyLength digits. The host never supplies a sum.

* Binary fields are 1, 2, 4 or 8 bytes, big- or little-endian, and carry the
  low bytes of the two's-complement value. The scale of a binary field is
  ignored.
* ASCII fields have a fixed width of 2 to 20 characters and a scale of 0 to
  15, with a width of at least the scale plus 2 when the scale is above 0. The value is an
  integer in units of 10^-scale. The digits are right-aligned and padded with
  zeros to the full width. With a scale s above 0, a point sits s characters
  from the right end and counts in the width. A negative value puts ``-`` in
  the first character. For example, width 8 and scale 2 give ``00123.45`` for
  12345 and ``-0123.45`` for -12345.
* Every field has a limit on its magnitude, checked on the binary value in the
  stage after the FIELD beat. A value above the limit aborts the order with
  ``RANGE``.
* The FIX CheckSum trailer is three ASCII digits of the byte sum modulo 256
  of every payload byte before the ``10=`` tag, with late fields counted as
  sent. The tag must occupy the three bytes in front of the digits. Commit
  does not check the tag bytes, which the host writes. A template cannot
  have both a trailer and a balance slot, because a
  one's-complement word sum equals the byte sum modulo 255 while the trailer
  fixes it modulo 256.

Checksums
---------

All checksum arithmetic is modulo 2^16-1 on the structure of the parallel
prefix adders in "Design of efficient modulo 2^n+1 multipliers" (section 2.3),
with the end-around carry not inverted. The carry is fed back at every prefix
level, so there is no ripple and no second addition. Multi-operand sums use
carry-save trees whose carry vector rotates left by one bit. A field at an odd
byte offset is rotated by 8 bits, which is multiplication by 2^8 modulo
2^16-1. The receive side accumulates 64-bit words modulo 2^64-1 in carry-save
form and folds them to 16 bits in three stages.

The arithmetic keeps the two zeros of one's complement exactly as a serial
RFC 1071 sum does. A sum is 0x0000 only when every operand is 0x0000, and a
sum whose value is a nonzero multiple of 0xFFFF gives 0xFFFF, so a segment
whose sum is 0xFFFF is sent with checksum 0x0000.

* The IPv4 header checksum is a per-session constant sum plus the total
  length and the identification.
* The TCP checksum of an order is the per-session pseudo-header and port sum,
  plus the template payload sum, plus the per-frame terms (length, SEQ, ACK,
  flags, window, TSval, TSecr), plus one RFC 1624 update for each late field,
  rotated by its alignment, plus one for the FIX CheckSum digits.
* A received segment's checksum is good when the folded sum over the header
  and payload, checksum field included, is 0xFFFF.

Sequence accounting and retransmission
--------------------------------------

SND.NXT of each session is owned by the sequence accounting unit. It moves
only at the good decision of new data (an order or the first transmission of
a host segment), by the payload length, and at the first good FIN, by one.
An active open sets it to ISS + 1. A usable-window register per session holds
min(SND.WND, cwnd) - (SND.NXT - SND.UNA), saturated at zero, and the arm
decision compares the template length with it. Every comparison of sequence
numbers is modulo 2^32.

The retransmit buffer holds 256 KiB in 2,048 blocks of 128 bytes. An order
takes a block credit at its ARM, one block per started 128 payload bytes.
Orders take their blocks from every free block. The DMA takes the blocks of
a host segment only when at least ``ORDER_RESERVE`` (1,024 by default) free
blocks remain after it, so orders always have at least that many. At one
64-byte order frame per 10.5 words (26.9 ns) with one block each, the default
reserve holds the orders of a round trip of up to 27.5 us. A longer round trip
at the full order rate is outside the specification, and its ARMs can be
rejected with ``REJ_BLOCKS``.

The payload of an order is copied from the patch point, so the copy is
byte-identical to the wire. A retransmission resends one whole original
segment with its original SEQ and payload and a fresh header (ACK, window,
timestamps), and its TCP checksum comes from the stored payload sum. It never
reads the template, so a template reloaded after the original was sent does
not change it. A segment's blocks return to the free list when SND.UNA passes
its end, except while the segment is pinned.

A segment is pinned from the lookup that prepares its frame (a retransmission
or the first transmission of a host segment) until that frame ends, with its
last word or an abort, or until the prepared frame is cancelled before it
starts. Each of the two frames that can hold a segment at once, the one
prepared and the one being sent, keeps its own pin. A lookup for the next
frame therefore never unpins the frame on the wire, and an ACK that covers a
segment while its retransmission streams frees the blocks only after that
frame has ended. The frame is sent whole and identical to the original.

The session engine asks for a retransmission or a control segment by raising
a request, and the scheduler sends one frame for each raise. A request that
is withdrawn and raised again before the transmit event of its frame gets
exactly one more frame (``test-tx_sched-requeue``).

A session reset (an accepted RST or a host abort) flushes the session's
segments. Everything the buffer accepted up to the reset's edge leaves the
session's lists at once and returns its blocks in the background, at the
normal release rate, once no stream holds them. A DMA segment or an order copy
still in flight at the reset is dropped when it completes. A host segment or
retransmission of the session that is prepared but has not started when the
session is reset is cancelled and never sent. The cancel releases its pin, so
the segment returns with the others and the background release does not wait
for a later frame of the session. SND.UNA becomes
SND.NXT and the usable window is zero until the next open, which starts from
empty lists even while the old blocks are still being returned.

A FIN is sent only after every order armed before the close has its final
status and every pending host segment of the session has been sent. An ARM
after a close is rejected with ``REJ_SESSION``. When an order or host segment
waits for the peer's window while nothing is in flight, the scheduler reports
it to the session engine, which starts the persist timer, for a short window
as well as a zero window.

Protocol model results
~~~~~~~~~~~~~~~~~~~~~~

The send-sequence accounting was model-checked in Murphi before its RTL was
written (``make model``, the models and what they leave out are described
beside them in ``dv/murphi``). Both models pass: the message model over
448,224 states and the pipeline model over 422,656, with no deadlock. The
models led to these rules, each now part of this specification and covered by
the test named:

* The persist request is raised whenever the head order or host segment waits
  for the window with nothing in flight, not only when it is first refused,
  or a lost window update leaves the session waiting for ever
  (``test-top-persist-probe``).
* The persist timer stops at every good transmission of new data or a FIN and
  at an ACK that ends the blocking, or probes continue below the peer's
  RCV.NXT (``test-top-stale-persist``).
* No frame samples SND.NXT or the usable window in the cycle in which its
  session's previous transmit event is presented, or two frames carry one SEQ.
  The builder holds a session's next frame for two cycles after its event
  (``test-frame_builder``, ``test-top-sustained-rate``).
* The release of acknowledged blocks yields to a pending retransmission
  lookup of the same session, and a lookup waits while its list head is being
  removed, or a freed block is streamed (``test-rtx_buf``, whose ownership
  assertion checks it, and ``test-top-release-lookup``).
* Only the oldest undecided order of a session may start, and an abort is
  honoured until the good decision even after the commit
  (``test-top-order-spec-abort``, ``test-seq_acct``).

Session engine
--------------

The session engine is the only writer of the connection state. It takes one
event every two cycles, the same session back to back included, from four
sources in this priority: received segment summaries, transmit events, host
commands and timer expiries. It follows RFC 9293 from CLOSED to TIME-WAIT
with simultaneous open and close, RFC 7323 window scaling and timestamps with
PAWS, RFC 5961 challenge ACKs for RSTs in the window and for SYNs, and RFC 5681
congestion control with fast retransmit on the third duplicate ACK.

* In-order payload is committed to the host, trimmed at the front to RCV.NXT
  and at the end to the window. An out-of-order segment is dropped and
  answered with an immediate duplicate ACK.
* The receiver avoids the silly window syndrome as RFC 9293 section
  3.8.6.2.2 describes, with Fr = 1/2. Available is the session's receive
  quota less the bytes the host has not yet returned as credit, and
  R = RCV.NXT + available is the right edge that the space allows. The
  engine keeps R.adv, the rightmost edge that a frame with a good FCS has
  shown the peer (RCV.NXT of that frame plus its window field shifted left
  by the receive scale). A field that the scale rounds down shows an edge up
  to 2^scale - 1 bytes left of R.adv, and R.adv stays where it is, as RFC
  7323 section 2.4 allows. Every ACK advertises R when R - R.adv is at least
  min(quota / 2, MSS), where MSS is the MSS that the session offers (536 when
  its register holds 0), and keeps R.adv otherwise. The window field is
  min((edge - RCV.NXT) >> receive scale, 65535) for the edge chosen. R.adv
  never moves left, so the window is never shrunk. SYN and SYN-ACK segments
  carry min(available, 65535) unscaled and set R.adv. For the SYN of an
  active open, R.adv becomes IRS + 1 plus that window when the peer's SYN
  gives IRS. A credit return asks
  for a window update when it brings R - R.adv to the threshold above.
* The first in-order segment arms the delayed ACK. A second one, or a segment
  trimmed by the window, asks for an immediate ACK. The delayed ACK is
  requested when the timer tick count reaches its value at the segment plus
  ``DELACK_TICKS``, so between ``DELACK_TICKS`` - 1 and ``DELACK_TICKS`` ticks
  after the segment, and the timer scan adds up to 64 cycles. A pending ACK
  is cleared only by the good end of a frame whose ACK and window cover the
  current values, and only a good end updates Last.ACK.sent.
* Every ACK carries the window of the rule above at the time its header is
  built, so a credit return that needs no window update shows in the first
  ACK, sent for another reason, that finds R - R.adv at the threshold.
* Data on a SYN. The payload of the SYN-ACK that moves a session from
  SYN-SENT to ESTABLISHED is taken as in ESTABLISHED (RFC 9293 section
  3.10.7.3): it starts at IRS + 1, is trimmed to the window, is committed to
  the host and is acknowledged by the ACK that completes the handshake. The
  payload of a SYN without ACK (in LISTEN, or in SYN-SENT at a simultaneous
  open) is neither committed nor acknowledged. RCV.NXT becomes IRS + 1, so
  the peer sends that data again once the handshake is complete. RFC 9293
  section 3.10.7.2 lets a receiver queue it instead. The engine keeps no data
  for a session whose peer has not answered the SYN-ACK, because the source
  of a lone SYN is not yet proven.
* FIN on a SYN-ACK. A SYN-ACK that completes the active open and carries FIN
  moves the session to ESTABLISHED, and the engine then takes its payload and
  its FIN as in ESTABLISHED (RFC 9293 section 3.10.7.3). When the whole
  payload fits the window, the session ends in CLOSE-WAIT with
  RCV.NXT = SEG.SEQ + 1 + payload length + 1, and the ACK that completes the
  handshake carries that RCV.NXT, so it acknowledges the FIN. The state
  change event reports CLOSE-WAIT. When the window cuts the payload, the FIN
  lies beyond it and is not taken, so the session stays in ESTABLISHED.
* The initial congestion window follows RFC 5681 and ssthresh starts at
  0xFFFFFFFF. MSS in this bullet is the sender MSS (SMSS) of RFC 5681, which
  is the session's effective send MSS as Send MSS defines it. In congestion
  avoidance, cwnd grows by one MSS each time the acknowledged bytes reach
  cwnd. On the third duplicate ACK, ssthresh =
  max(flight / 2, 2 MSS) and cwnd = ssthresh + 3 MSS, each further duplicate
  adds one MSS, and the next new ACK sets cwnd to ssthresh. On a
  retransmission timeout, ssthresh = max(flight / 2, 2 MSS) and cwnd = MSS.
* Keepalive sends one probe per idle interval and resets the session after 8
  unanswered probes. After the configured number of SYN retries the session
  closes and is reported as reset. TIME-WAIT lasts 2 MSL and restarts on a
  retransmitted FIN.

Initial sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~

An open command with bit 16 clear gets its ISS as RFC 6528 section 3
describes: ISS = M + F. F is bits 31:0 of SipHash-2-4 (the SipHash paper,
"SipHash: a fast short-input PRF", section 2), keyed by the ``ISS_KEY``
registers, over 12 bytes: ``LOCAL_IP``, the session's local port, its peer
IP and its peer port, each most significant byte first. Key byte i is bits
8(i mod 4)+7:8(i mod 4) of ``ISS_KEY`` (i div 4), and the 64-bit result is
read as SipHash defines it, least significant byte first. M counts the timer
ticks since ``rst`` fell, divided by four (one step every 4 us at the reset
value of ``TICK_CYCLES``), modulo 2^32.

F is computed once for each open command, from the registers in force when
the command is taken, and the command is answered when F is known. M is
read when the engine takes the event that chooses the ISS, one edge before
it writes the session's state: the active open's command, or the SYN that a
passive session takes in LISTEN, which gives a passive
session that returns to LISTEN a new ISS for its next SYN. An active open
with bit 16 set takes ``ARG`` as its ISS, as before. Software writes a
random key after power-on, before the first open.

Resets and challenge ACKs
~~~~~~~~~~~~~~~~~~~~~~~~~

A received RST resets the session only when its SEQ equals RCV.NXT. An RST
elsewhere in the window, and any SYN in a synchronized state, draws a
challenge ACK (RFC 5961 sections 3 and 4). In a synchronized state a segment
whose SEG.ACK is below SND.UNA - MAX.SND.WND is dropped and answered with a
challenge ACK (RFC 5961 section 5), where MAX.SND.WND is the largest scaled
window seen since the open. A segment whose SEG.ACK is above SND.NXT (and
not below SND.UNA - MAX.SND.WND, which is tested first), and one without
SYN or RST that fails the sequence or PAWS test, is dropped and answered
with an ordinary ACK.

A SYN without RST that arrives in SYN-RCVD and passes the sequence and PAWS
tests returns the session to LISTEN when SYN-RCVD was entered from LISTEN
(RFC 9293 section 3.10.7.4). This is handled like an exact RST in that
state: the SYN-ACK retransmission stops, pending control segments are
dropped, nothing is sent, and the session is reported as reset. A SYN that
fails the sequence test gets an ordinary ACK. In a SYN-RCVD entered from
SYN-SENT (simultaneous open) a SYN draws a challenge ACK.

Challenge ACK limit
~~~~~~~~~~~~~~~~~~~

Challenge ACKs are limited for the whole block, as RFC 5961 section 7
recommends. At most ``CACK_LIMIT`` challenge ACKs are granted in each window
of ``CACK_INTERVAL`` timer ticks. The reset values give the RFC's 10 in
5 seconds. A challenge ACK beyond the limit is not requested, and its
segment is dropped without a reply. Granted and suppressed challenge ACKs
are counted. A limit of 0 suppresses every challenge ACK. Ordinary ACKs are
never limited. A granted challenge ACK sets the session's ACK request, so it
can share one ACK segment with an ACK that was already pending.

The windows of both limiters in the block (this one and the reset reply
limiter below) are counted in timer ticks from reset. A window ends on a tick
when the ticks since the window started, that tick included, are at least
the interval, and an interval of 0 counts as 1. So with an interval of I the
windows restart on ticks I, 2I, 3I and so on, an interval of 0 or 1 restarts
them on every tick, and a window that is already older than a newly written
interval ends on the next tick. A request on the edge of a restart belongs to
the new window. A written interval is used from the edge after its write.

The engine answers these segments with a reset and leaves the session state
unchanged (RFC 9293 section 3.10.7):

* LISTEN: any segment with ACK and without RST,
* SYN-SENT: ACK set, RST clear, and SEG.ACK at or below ISS or above SND.NXT,
* SYN-RCVD: an acceptable segment without SYN or RST whose SEG.ACK is at or
  below SND.UNA or above SND.NXT.

The reply is ``<SEQ=SEG.ACK><CTL=RST>``. A host abort in a synchronized state
sends ``<SEQ=SND.NXT><CTL=RST>``. Each session keeps one pending reset, and a
later reply replaces an earlier one that has not been sent. Segments that
match no session or a CLOSED session never reach the engine, and are
answered by the parser's reset replies described under the receive path.

A FIN is requested two cycles after the session has no order armed and no
host segment pending, and the request is withdrawn in the cycle after either
reappears.

Timers
~~~~~~

A timer tick is ``TICK_CYCLES`` clock cycles (391 by default, 1.0 us). The
TCP timestamp clock advances once every ``TS_PRESCALE`` ticks (1 ms by
default). The timer unit scans the sessions round robin, one per cycle, and
each expiry is checked again against the current deadline inside the engine,
so a deadline rewritten after the scan read it is never acted on.

Persist timer
~~~~~~~~~~~~~

The persist timer shares the retransmission deadline and backoff count of
its session. It starts when the scheduler reports that the head order or
host segment waits for the window while nothing is in flight and the
retransmission timer is not running. It starts with a backoff count of 0 and
a deadline of the current tick count plus the interval below.

At each expiry the engine requests a window probe, an ACK segment with SEQ =
SND.UNA - 1 and no payload, raises the backoff count by one (saturating at
15) and sets the next deadline to the tick count of the expiry plus the new
interval. The interval in ticks is

* min(base x 2^b, ``RTO_MAX``), where b is the backoff count,
* base is ``RTO_INIT`` before the session's first RTT sample and the
  estimator's RTO after it, limited to ``RTO_MAX``.

The first probe therefore follows the start by base ticks and probe k + 1
follows probe k by min(base x 2^k, ``RTO_MAX``) ticks. An expiry is acted on
in the tick in which the tick count reaches the deadline, after at most one
scan of the sessions (64 cycles) and the two-cycle event slot of the engine,
and the probe then waits for the link like any control segment.

The persist timer stops, and the backoff count returns to 0, at an ACK that
updates the send window to a nonzero value. It also stops at the good
transmission of new data or a FIN, whose retransmission timer replaces it. A
window that is nonzero but still short of the head leaves the head waiting,
so the scheduler reports it again and the timer starts afresh. Order control
and the scheduler report a waiting head again after every window update of
its session, and the ACK that stops the timer counts as one even where it
leaves the window unchanged.

RTT estimator
~~~~~~~~~~~~~

The estimator follows RFC 6298 in fixed point, in timer ticks. It keeps
S = 8 x SRTT and V = 4 x RTTVAR in 31 bits each. Every shift truncates.

* A sample R is the tick count at the ACK minus the tick count when timing
  started, modulo 2^32, saturated at 2^28 - 1. One segment is timed at a time,
  from the good end of an order or a host segment's first transmission, and
  the sample is taken when the ACK covers that segment's end. Karn's rule
  applies: a retransmission, a fast retransmit or a timeout cancels the
  measurement.
* First sample: S = 8R, V = 2R.
* Later samples: V' = V - (V >> 2) + (abs(S - 8R) >> 3) with the old S, then
  S' = S - (S >> 3) + R.
* RTO = (S' >> 3) + max(1, V'), computed in 33 bits, clamped first to
  ``RTO_MAX`` and then raised to ``RTO_MIN``.
* The retransmission timeout is min(base << backoff, ``RTO_MAX``), where base
  is ``RTO_INIT`` before the first sample and RTO after it, and the backoff
  count doubles the timeout on each expiry and saturates at 15.

Receive path
------------

The receive MAC aligns a lane-4 start to lane 0, strips the preamble and FCS,
and marks a frame bad for a bad FCS, a frame under 64 or over 1,522 bytes
(FCS included), an error character, a missing terminate or a wrong SFD. A
frame ends at its terminate. An error character inside it counts as a frame
byte, and a start, idle or other control character ends the frame without a
terminate. The parser checks the frame in cut-through and writes TCP payload into the RX
FIFO as it arrives. It sends one summary per good segment that matches a
session, at the end of the frame. Every frame of 57 bytes or more gets exactly
one verdict, which is counted. The verdicts and their counters are listed in
the interface document.

* Ethernet: our MAC, or broadcast for ARP. One 802.1Q tag is accepted.
* ARP: a reply updates the ARP cache. A request for our IP is answered.
* IPv4: version 4, header length 5 to 15 words (options skipped), our
  address. Fragments are dropped.
* TCP: every legal option layout. Unknown kinds are skipped by their length,
  EOL ends the walk, a later copy of an option wins and a window scale above 14
  counts as 14. A malformed length drops the segment.
* Session match: the 4-tuple (peer IP, peer port, local port) of a session
  whose match bit is set, then its VLAN ID, then its state.
* The RX FIFO keeps 16 KiB in 32-byte rows and 32 segment slots. A segment
  takes one slot and one row for every started 32 bytes of its payload. A
  segment that finds too few rows or no slot is dropped before the engine
  sees it, so RCV.NXT does not move and the peer retransmits. Committed
  payload is never dropped, and waits until the receive ring takes it.
* In front of the receive ring the FIFO has an output queue of four rows.
  Committed segments are read into it in order as it has room, whether or
  not the ring is enabled. A segment keeps its slot and rows after it has
  been read, until the DMA reports that the header write of its entry was
  answered, so that ``rst_bus`` can have it read again. Slots and rows are
  freed in segment order, so those of a segment that is not delivered are
  freed once every older segment has been freed and the read has passed it.
  A segment that finds too few rows or no slot is dropped before it takes
  any.

A good TCP segment gets the first of these verdicts that applies, in this
order:

#. no session matches its 4-tuple (no session, answered with a reset),
#. its VLAN ID differs from the session's (VLAN mismatch, dropped),
#. the session is CLOSED (closed session, answered with a reset),
#. the RX FIFO has too few rows or no slot (FIFO full, dropped),
#. the summary queue to the engine is full (summary full, dropped),
#. accepted, and summarized to the engine.

VLAN check
~~~~~~~~~~

The VLAN ID of a received frame is the low 12 bits of its 802.1Q TCI, or 0
when the frame is untagged. The VLAN ID of a session is the low 12 bits of
its configured TCI when its tag bit is set, or 0 otherwise. A segment whose
VLAN ID differs from that of the session it matches is dropped, counted as a
VLAN mismatch, and gets no reply. The priority and DEI bits are not
compared, so a priority-tagged frame (VLAN ID 0) matches an untagged
session.

Reset replies
~~~~~~~~~~~~~

A good TCP segment that matches no session, or matches a session in CLOSED,
is dropped and counted under its own verdict. Unless it carries RST, it is
answered with a reset built from the segment alone (RFC 9293 section
3.10.7.1):

* SEG.ACK set: ``<SEQ=SEG.ACK><CTL=RST>``, with an acknowledgment field of
  zero,
* ACK clear: ``<SEQ=0><ACK=SEG.SEQ+SEG.LEN><CTL=RST,ACK>``, where SEG.LEN
  counts the payload bytes, the SYN and the FIN.

The reset is addressed to the segment's source MAC, IP address and port,
from ``LOCAL_MAC``, ``LOCAL_IP`` and the segment's destination port. It
carries the segment's 802.1Q TCI when the segment was tagged and is
untagged otherwise. Its window is 0, it has no TCP options, and its IPv4
header is that of every other frame, with the identification taken from the
block-wide count.

The session state is sampled at the verdict. A session that leaves CLOSED
just after the verdict of its segment never sees that segment.

A session can also enter CLOSED while summaries of it wait for the engine,
for example when a data segment is queued behind the RST that closed it.
The engine takes no such segment, and asks for the reset above for each one
that does not carry RST. Because the segment matched the session's 4-tuple
and VLAN, this reply is built from the session's registers instead of the
segment. It is addressed to the session's peer MAC (from the lowest valid
ARP entry that holds its next hop, or 0 with none), peer IP and peer port,
from ``LOCAL_MAC``, ``LOCAL_IP`` and the session's local port, and carries
the session's VLAN tag when its VLAN register enables one. These registers
are read a few cycles after the engine takes the summary, so a write to them
in that time may or may not show in the reply. The segment was already
counted as ``RX_ACCEPTED``, and no verdict counter changes.

Reset replies are sent as control segments, which rank below orders, so a
flood of them cannot delay an order by more than one frame, and the
starvation guard bounds how long they wait. They are also limited, so that
a flood cannot take the link from host segments and retransmissions. At most
``RST_LIMIT`` resets are accepted in each window of ``RST_INTERVAL`` timer
ticks (200 per second with the reset values), with windows as for challenge
ACKs. A queue holds up to two accepted resets until the link takes them. A
request is offered to the limiter and the queue on the edge after its verdict
is counted, and a request of the engine a few edges after the engine takes
the summary. When requests of both kinds meet, the parser's is offered
first. One beyond the limit, or one that finds two resets queued on that
edge, is dropped, even if the oldest leaves on the same edge. The accepted
and the dropped requests are counted. A segment with RST is counted in
neither. A reset frame is never aborted, because only order frames are, so
every accepted reset leaves unless ``rst`` empties the queue first.

Host rings
----------

The DMA serves three rings in host memory, whose formats are given in the
interface document. The transmit ring carries host segments, whose payload is
read into retransmit blocks with its sum taken on the way in. The receive ring
carries committed payload with its session, length and sequence number. The
event ring carries session state changes, transmit completions and one order
record per order when instrumentation is built. The DMA keeps one read burst
open at a time and up to eight write bursts, all on one AXI ID, so their
responses return in order. A ring's producer index advances only when every
write of the entries or records that it covers has been answered. Event
records that wait together and are contiguous in the ring go in one burst of
up to eight records. A burst that would hold fewer records than fit waits for
more while other write bursts are open, for at most 96 cycles. Bursts never
cross a 4 KiB boundary.

A host segment any of whose payload reads returns an AXI error is dropped by
the retransmit buffer when its last beat arrives, so it is never sent and
moves no sequence number. The interface document gives the outcome of every
AXI error response.

A receive entry whose header write gets an error response is still released
from the RX FIFO and covered by ``RX_PROD``, as after a good response, but
its header may not be in host memory. Software therefore checks each entry's
sequence number against its session's stream. ``STATUS`` bit 3 of the DMA
region tells that some write failed.

Every host segment that the retransmit buffer takes for sending is counted
in its session's ``HOST_SEGMENTS``, and its length in ``HOST_BYTES``. These
are exactly the segments whose transmit completion has the status ``OK``.
Every transmit descriptor that the DMA finishes, with any status, is counted
in ``HOST_DESCRIPTORS`` of the session it names. A descriptor finishes on the
edge on which its completion record is made, whether or not the record later
reaches the event ring. For a descriptor with payload this is the edge of its
last payload beat. A descriptor counts for the session that its completion
record names, which for a failed descriptor read is the session field that
the read returned. A descriptor whose session field is outside the block
(``BAD_DESC``) is counted nowhere. A descriptor cut by ``rst_bus`` before it
finished is not counted.

The counts belong to the block's core, so ``rst_bus`` leaves them, and they
are cleared by ``rst`` and when an active or passive open of the session is
accepted. Both kinds are counted on the edge after the one on which the
descriptor finishes, which comes before the completion record. The retransmit
buffer drops a segment whose session the engine resets (session reset, abort
or RST) on any edge from the one on which the buffer takes the segment's
header up to the one of its last beat. Such a descriptor is counted in
neither ``HOST_SEGMENTS`` nor ``HOST_DESCRIPTORS``, even when the session is
opened again before the last beat, because it belongs to the connection
before the open.

Send MSS
~~~~~~~~

Host segments are never split. Each is checked, when its descriptor has
been read, against the effective send MSS of its session:

* The session MSS is the smaller of the MSS that the peer announced on its
  SYN or SYN-ACK (536 when it announced none) and the MSS that the session
  offers (536 when its register holds 0).
* The effective send MSS is the session MSS, limited to 1,460 (a 1,500-byte
  IPv4 MTU), less 12 when the session negotiated timestamps, because every
  segment then carries the 12-byte option. It is taken as 0 when the
  subtraction would go below 0.
* The effective send MSS is 0 while the session is in any state but
  ESTABLISHED and CLOSE-WAIT, and after reset. A session that is opening
  takes no host segment, because a segment checked before the handshake
  could exceed the MSS that the handshake brings.

Software reads the effective send MSS of a session in its session registers
and cuts its segments to it. A descriptor whose length is above the effective
send MSS completes with the status ``TOO_LONG`` in its transmit completion
record. Its payload is not read, nothing is sent and no sequence space is
used. The value that applies is the one after the engine's last update of the
session, which follows the segment that carried the peer's MSS by a few
cycles.

Instrumentation
---------------

A free-running 64-bit cycle counter is the only timebase. The arm timestamp
is the edge that accepted the ARM, the first-word timestamp is the edge on
which the order's start word leaves, and the last-word timestamp is the edge
on which its terminate word leaves, so latency is measured at the wire. An
order that never started has first-word and last-word timestamps of 0. The
per-session counters are 48 bits in RAM, updated by a read-modify-write
pipeline that forwards back-to-back updates of one session. Host reads of a
counter share the RAM's read port with the updates. The trace buffer and its
triggers are given in the interface document.

Order control passes its order events (arm, commit, abort, late-field miss,
sent and rejected) to the instrumentation through a 16-entry queue that
sends one event per cycle. A commit that rides on an accepted ARM without an
abort is a commit event of its own, on the edge of the arm event and right
after it. A commit that ends an order ``LATE_MISS`` because a field is
missing is a commit event too. An ARM refused at the arm records its
rejection event only, with no arm event, and one that a session reset ends
at its check records an abort event only. The events of one edge enter the
queue in this order: the arm, its commit, the final events by tag, and the
event of the strategy beat.

The events of one edge are registered once before they enter the queue, to
keep the slot logic off the queue's write decode. An event is therefore
presented on ``ord_evt_valid`` at the earliest after the second edge that
follows the edge deciding it.

No event is ever dropped. At most eight events can enter from the edge of an
accepted beat until the next beat is accepted: the final events of the four
tags, the arm and commit events of an order still resolving, and the events
of the beat itself (two for an ARM with a commit). Order control therefore
holds ``s_strat_ready`` low while the queue and its input stage hold more
than 8 events, and the bound checker asserts that the queue never overflows. In a build without
instrumentation the queue is left out and does not hold the port.

The instrumentation takes the event at the head of the queue in every cycle
in which one is presented, and the queue drains one event per cycle except
around host reads of the order counters. A read that finds the counter RAM's
read port taken by an update in its first cycle raises ``ins_evt_hold`` for
that cycle. The instrumentation takes no event in it, the queue keeps its
head on ``ord_evt_valid`` for the next cycle, and the port is free for the
read two cycles later at the latest. The hold is
never raised on two cycles in a row and at most once per counter read, so the
queue loses at most one cycle to each read. The ready rule above still keeps
the queue from overflowing. Counter reads can therefore hold
``s_strat_ready`` low only while the strategy fills the queue faster than it
drains.

Order records go to the DMA with a handshake. The instrumentation holds up
to four records and the DMA's order record queue eight more. A record that
finds the instrumentation's four places taken is dropped and counted
(counter block, offset 0x1010). With eight write bursts of up to eight
records open, up to 64 records are in flight. At one order per
minimum frame time (about 10.5 cycles) every record is kept while the event
ring's write round trip, from a burst's address to its response, is 625
cycles (1.6 us) or less, as ``make test-dma-order-rate`` measures. A longer
round trip at that order rate loses records, never arms, events, counts or
trace entries.

Trace entries of order events carry the edge on which the event reaches the
instrumentation, which can be later than its decision while the queue holds
it back. The record of a rejected ARM carries the edge of the ARM as its arm
timestamp. Its event brings the low 24 bits of that edge, so the timestamp is
exact while the event waits less than 2^24 cycles (43 ms) in the queue.

The MAC
-------

The start word holds idles before the start lane, the start character in the
start lane and preamble bytes after it. The last preamble bytes and the
start-of-frame delimiter follow in the next word. The FCS follows the last
frame byte directly, and the terminate character follows the FCS. After a
terminate in lane t, the next start lane follows from a deficit idle count of
0 to 3, so the gap is 12 bytes on average. A frame shorter than 60 bytes is
padded to 60 bytes before the FCS. After a missed slot or an idle gap, the
next frame starts in the lane planned at the end of the previous frame.

An abort ends a frame with one word of error characters in place of the word
that was due, then a word that starts with the terminate character. The FCS is
not placed.
