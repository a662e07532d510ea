Test plan
=========

The top-level testbench drives ``mst_toe`` through bus-functional models and
checks it against one transaction-level reference model. The model and the
tests were written from the specification and the interface document, without
the RTL. Where the model and the RTL disagree, the specification decides
which one is fixed.

Testbench
---------

The testbench is module-based SystemVerilog with tasks. It runs in the
simulator for the test targets and in Verilator for line and branch coverage,
so it avoids constructs that Verilator refuses (queue slices, ``randomize()``
with size constraints, passing queue elements by reference).

=========================  ======================  ==================================================
part                       file                    job
=========================  ======================  ==================================================
reference model            dv/model                frames, checksums, late fields, FIX, balance slot,
                                                   deadlines, order outcomes, RTT estimator
25GMII PCS                 dv/bfm/mst_pcs_bfm.sv   transmit monitor (lane-0 and lane-4 starts,
                                                   preamble, SFD, FCS, /E/, missing /T/, gap),
                                                   receive driver, pcap files
exchange peer              dv/bfm/mst_bfm_pkg.sv   TCP endpoint with its own checksum code. It answers
                                                   SYN, ACKs cumulatively, keeps out-of-order data,
                                                   advertises a window, closes, resets, sends data,
                                                   and can delay, drop, duplicate and reorder segments
                                                   in both directions
host memory                mst_axi_mem_bfm.sv      AXI4 slave, 128-bit INCR bursts, latency and
                                                   backpressure, 4 KiB and 256-byte burst checks. It
                                                   takes no W beat before its AW, and is in reset on
                                                   the edges on which ``rst_bus`` is high. SLVERR or
                                                   DECERR can be given to the read beats and write
                                                   bursts of an address range.
                                                   It counts the write bursts open from AW to B, and
                                                   can hold the bytes of a burst until its response
register master            mst_axil_master_bfm.sv  AXI4-Lite read and write tasks, in reset on the
                                                   edges on which ``rst_bus`` is high
strategy driver            mst_strat_bfm.sv        beats aimed at an exact edge, status monitor
scoreboard                 dv/tb/mst_tb_pkg.sv     wire against model byte for byte, status beats
                                                   against model outcomes, stream invariants
top                        dv/tb/tb_top.sv         clock (2.56 ns), reset ports and the resets as
                                                   the engine sees them, watchdog, cover groups,
                                                   test selection by ``+TEST=name``
=========================  ======================  ==================================================

Edges are numbered from time zero. A beat counts as accepted on the edge
where valid and ready are both high, and a word leaves on the edge that
loads it into the MAC output register, so the monitor sees it in the cycle
after that edge. The strategy driver raises valid half a cycle before the
edge a beat is aimed at and records the edge on which it was taken, so a
beat that meets a low ready is reported as late.

The engine registers each reset port once, so its reset is high on an edge
when the port was sampled high on the edge before, as the interface document
sets out under Ports. The testbench forms both resets of the engine from the
ports, and every monitor, model and check reads these, while the tests drive
the ports. The strategy driver, the register master and the host memory are
in reset on the edges on which the engine's reset that covers their port is
high, one of the two ways that the interface allows a neighbour. In this
plan a reset that is high or low on an edge is the engine's, and the first
edge after a reset falls is its first low edge. A
test that aims a reset at an edge, such as the edge after a chosen beat,
raises the port one edge earlier, when it sees the beat's valid and ready
before its edge.

The scoreboard takes a strategy beat only after its edge has passed, and
takes the status beats that left on that edge first. A status beat that
left on edge e was queued on an earlier edge, so its tag is free for an ARM
on edge e. The tests reuse a tag only after its status beat has been seen
and no beat of that tag waits in the driver.

Two plusargs help with a failing run. ``+TRACE_STRAT`` prints every strategy
beat, status beat and transmitted frame with its edge, and ``+TRACE_FRAMES``
prints the wire and model bytes of an order frame that differs from the
model, with the template's fields.

Reference model
---------------

The model computes every byte of an order frame from the session settings,
the template and the accepted late fields: Ethernet, the optional 802.1Q tag,
IPv4, TCP with the timestamp option when negotiated, padding and FCS. Its
checksum code is a plain RFC 1071 sum, and the peer has a second, separate
implementation. A handful of header fields are chosen by the engine at run
time (ACK, window, TSval, TSecr and IP identification). The scoreboard takes
them from the wire, checks their rules (ACK and TSval never go back, the IP
identification advances by one per IPv4 frame) and then predicts the rest of
the frame with them, both checksums included.

The order outcome is a pure function of the edges: ARM, each FIELD, commit,
abort, session reset and the observed start word and lane. Every possible
end of the order is a candidate (edge, rank) pair and the earliest wins. On
one edge a strategy abort or session reset outranks a range failure, which
outranks a late-field miss, which outranks the good decision. The deadline
of each input is taken from the specification's table of last accepted edges
(own word, TCP checksum word, FIX trailer, commit). A FIELD or CTRL beat on
the edge on which its order ends gets ``PROTOCOL`` unless it caused the end
(an abort, or a commit that found a late field missing).

A miss can take effect before the start word leaves. This happens on a FIX
template without a slot, whose ASCII deadline t + C - 8 is edge t - 2 except
with the VLAN tag on a lane-4 start (t - 1). A field missing on t - 2 ends
the order ``LATE_MISS`` on its start decision edge t - 1, no frame is sent and
no sequence space is used, and later beats of the order get ``PROTOCOL``. The
start edge of such an order is not seen on the wire, so the scoreboard looks
for the latest start edge and lane that end the order before its start with
the reported code. The search runs from the status edge down to the earliest
start the specification allows (three edges after the ARM for a speculative
order, the edge after the commit for a conservative one). The order's field
slips are then counted against that start.

An ASCII field holds a digit in every position but the sign and the point,
so a full field has no zero in front of the point (width 4 and scale 2 give
``-.24`` for -24). The model and the scapy case generator follow the same
rule.

A test that knows how many blocks the order reserve has left gives the count
to the scoreboard. An ARM whose template needs more blocks (one per started
128 payload bytes) is then expected to be refused with ``REJ_BLOCKS``, after
the other rejections, and an order that ends without being sent gives its
blocks back. The specification does not say when acknowledged blocks return,
so the count is followed only while the peer holds its ACKs. The test that
uses it fills the buffer until the free blocks equal the reserve, so the same
ARMs are refused whether the credit is counted against the reserve alone or
against the free blocks as well.

The instrumentation model counts the arms, commits, aborts, late-field misses
and retransmits of each session from the orders that the scoreboard judges,
and builds each order's record and trace events. An accepted ARM counts an
arm, and a rejected one counts nothing. A commit counts on every beat that
carries it without an abort and is not refused, the ARM included. An order
that ends with ``RANGE`` or ``SESSION_RESET`` counts as an abort.

Timestamps are edge numbers less the last edge on which ``rst`` is high.
First-word and last-word entries must carry the exact edge of the start word
and of the terminate word (the word after the /E/ of an aborted frame), and
their latency from the ARM. An order event is stamped a few edges after its
beat or decision, and the interface gives no bound, so those entries are
matched within 16 edges after it. The interface does not say when a
retransmission is stamped, so its entry is matched anywhere from the start of
its frame to 16 edges after its terminate word. The status of first-word,
last-word and retransmission entries and the tag and order id of a
retransmission entry are not given, and are not compared. The trigger model
takes the mask, latency and sequence conditions as alternatives. The session
bit restricts them to one session, or triggers on its own when it is the only
enable bit set. A sequence fires on an entry of type B whose timestamp is
within ``WINDOW`` of the latest earlier entry of type A.

The RFC 6298 estimator is one function, ``rtt_update``, which holds every
rounding of the specification (S = 8 SRTT and V = 4 RTTVAR, truncating
shifts, sample saturation, RTO clamps). ``rto_timeout`` gives the backed-off
timeout.

The ISS of an open without ``ARG`` is M + F of RFC 6528. SipHash-2-4 is
written from the SipHash paper (section 2) and checked in the model self-test
against the paper's appendix vector (key 00 to 0f, message 00 to 0e,
0xa129ca6149be45e5). F is bits 31:0 of the hash of the 4-tuple, and M is the
timer tick count since ``rst`` fell divided by four. The tick phase is not
seen at the ports, so a test bounds M by the edges of the open command's
write, or of the SYN and its SYN-ACK for a passive session, with one tick of
slack on each side. At 1,564 cycles per step of M, the bound holds one or two
values.

The receive window model keeps R and R.adv of each session. Every ACK of the
engine is taken in wire order: its window field must be the model's, and its
RCV.NXT and window give the new R.adv. A SYN-ACK sets R.adv to RCV.NXT plus
its unscaled window. The specification defines R.adv as the edge that the
last ACK showed, so where the scale truncates, R.adv can fall below the edge
chosen. The tests keep every length and credit of a scaled session a
multiple of 2^scale, so both readings agree. The SYN of an active open has no
RCV.NXT yet, and the tests give that session a quota far above 65,535 bytes,
so its first ACK shows R under any reading. The model also gives the bytes
of a SYN that are taken: those of a SYN-ACK up to the window of the engine's
SYN, and none of a SYN without ACK.

The model also builds the host ring formats from the interface document: the
transmit descriptor, the receive entry header and the 32-byte event record.
An order record comes from the judged order and its final status, with the
arm, first-word and last-word edges turned into cycle counts from the last
edge on which ``rst`` is high. Only the bytes that a record type defines are
compared. The specification gives no completion status codes, so a good
completion must read 0 and a refused one anything else.

The register port model follows the AXI4-Lite port edge by edge, with both
resets as they are on each edge, and keeps a register file model of the
registers that the reset tests use: identification, the global timer
settings, the receive limits, the ARP addresses and the DMA ring registers,
each with its reset value and the resets that return it. From these it gives
every response and its read data. Where the interface fixes the edge that
raises a response, the model checks it: one edge after the access starts for
the global region and for no region, two for the DMA region, and for an
access that ``rst`` meets, the first edge of ``rst`` if the access had
started or the edge after its start otherwise. Such an access must get
``SLVERR`` with 0 and change no register. ``rst_bus`` ends every access the
port holds. An ended write that had started is carried out, and one that had
not is not. A waiting response must keep its value, and a response that no
access is owed, a part taken on an edge of either reset and a ready high on
such an edge are errors. The interface gives no reset value for the ARP
addresses and the transmit ring size, so the model knows them only after a
write. An access outside the model is counted and not judged.

The host tasks keep what software knows: the descriptors submitted, the
bytes the peer sent on each session and the ring indices. A host segment
leaves the scoreboard's queue for its session when a frame of new data
carries exactly its payload, with ACK and the descriptor's flags. With host
checks on, new data that no order or host segment owns is an error.

Checks in every test
--------------------

* Every good frame's IPv4 and TCP checksums verify, in the scoreboard and
  again by tshark on the pcap files.
* An order frame that ends with a good FCS matches the model byte for byte,
  padding and FCS included, and its order's model outcome is ``SENT``.
* An order frame whose model outcome is not ``SENT`` ends with /E/ and never
  carries a good FCS, and SND.NXT does not move (the next order frame of the
  session carries the same SEQ).
* New data always starts at the model's SND.NXT, and a retransmission carries
  bytes identical to the original, checked by the scoreboard and by the peer.
* The peer's received stream equals the committed byte stream of each
  session at the end of the test.
* Every order ends with exactly one status beat, with the model's code, the
  order's session and its order id. Rejections and ``PROTOCOL`` beats are
  matched to the beat that caused them.
* The transmit bus carries only idles, well-formed frames and a gap of at
  least 9 bytes from a terminate, which counts, to the next start. An abort
  may replace the word that ends the preamble.
* AXI bursts are INCR, 16 bytes per beat, at most 256 bytes and never cross
  4 KiB.
* A watchdog ends a run that passes its edge budget with ``$fatal``.

Directed tests
--------------

Each test is a make target ``test-top-<name>`` in ``dv/tests/tests.mk`` and
runs the pcap check after the simulation. R1 to R4 are the priorities of the
customer's requirements, T the targets, C the corner cases, I the invariants
and RST the reset clause. DR1.n and DR2.n are rows n of the first and second
design review tables.

==============================  =========================================  ===============================  ===============
target                          what it does                               cover points                     answers
==============================  =========================================  ===============================  ===============
open-close                      four sessions (VLAN and timestamps in      peer closes first, host closes   R3
                                every combination) open, exchange data     first
                                and close from either side
open-close-scapy                handshake, data, FIN and last ACK from     SYN options, TSecr echo, ISS     R3
                                scapy frames, SYN compared with the model  near 2^32
order-conservative              binary fields of 1 to 8 bytes, both        lane, VLAN, timestamps, kind     R1, R2
                                byte orders, odd offsets, with and         and width, balance slot, FIX
                                without slot, FIX, four sessions
order-spec-commit               the same with speculative starts           mode x outcome                   R2
order-spec-abort                aborts two edges before the start, on the  abort phase (before start,       R2, I, DR2.5
                                start edge, in the header, in the          start edge, header, payload,
                                payload and on the decision edge, each     decision edge)
                                followed by a good order
abort-commit-same-beat          commit and abort on one beat in flight     ``ABORTED``, ``RANGE``           C, DR1.7
                                and before the start, out-of-range binary
                                and ASCII values with commit
field-deadline                  a field of every kind on its deadline      slip 0 and +1 for binary, ASCII  C, DR1.9,
                                edge and one edge late, slot and no slot,  and FIX, lane                    DR1.10, DR2.1
                                FIX, both start lanes. The lane planned
                                by the MAC is not visible, so a case that
                                starts on the other lane is tried again,
                                up to four times. The late FIX field ends
                                its order at the start decision with no
                                frame, and that case counts as hit when
                                the model puts the end on the edge before
                                the aimed start word
csum-ffff                       a field value chosen so that the TCP sum   checksum 0x0000                  C, R1
                                is 0xFFFF
seq-wrap-retx                   ISS 0xFFFFFF00, the order that spans 2^32  retransmission across the wrap   C, R1
                                is lost and resent. Retransmissions are
                                counted on the wire in every test
rto-resend                      the peer drops an order and the RTO        one retransmission               DR1.1
                                resends it
retx-reloaded-template          the template is reloaded before the        retransmission from the buffer   C
                                retransmission, which must keep the
                                original bytes
dupack3                         one of six orders lost, three duplicate    fast retransmit before RTO       R3
                                ACKs bring it back
rtt-estimator                   four orders with round trips of 3 to 15    SRTT and RTO registers after     T
                                ticks, each below the RTO of the samples   each sample
                                before it. SRTT and RTO must equal the
                                model for samples within two ticks of the
                                delay
zero-window                     a conservative order waits on a zero       order after the window update    DR1.2
                                window and leaves when it opens
persist-probe                   the same with the window update lost, a    probe seen by the peer, base,    DR1.1, DR2.2
                                probe recovers it. Seven probes come       doubling, ceiling
                                first (``RTO_INIT`` 4, ``RTO_MAX`` 40
                                ticks). The first must follow the commit
                                by the base interval and each later one
                                must follow the one before it by the
                                model's persist interval within 120
                                cycles, so the doubling and the ceiling
                                are both seen
blocked-arms-stream             arms to a window-blocked session between   ``REJ_WAITING``, no lost arm     DR1.8, DR2.3
                                60 orders on another session
status-fifo                     four open orders end by a host abort       ``SESSION_RESET``, rejections    DR1.13
                                while rejected arms keep arriving
fin-after-orders                close while a committed order waits for    FIN after the order              DR1.14, DR2.4
                                its window
reset-core                      ``rst`` three words into a frame, quiet    outputs in reset, first edge     RST
                                outputs from the first edge on which       after reset
                                ``rst`` is high, a register read and an
                                ARM on the first edge after it
reset-core-random               the same from a random start state         random start                     RST
rx-replies                      segments to a CLOSED session (untagged     ACK and RST,ACK forms, VLAN,     R3
                                and tagged) and to no session draw         limit reached
                                resets of both forms, a RST and a segment
                                on the wrong VLAN draw none, and a reset
                                limit of two drops the rest. The receive
                                counters are read back. With transmit
                                off, ``rst`` empties the reply queue and
                                the registers read their reset values
rx-challenge                    in-window RSTs and a SYN on an open        limit reached, new window,       R3
                                session under a challenge ACK limit of     LISTEN again
                                two, an ordinary ACK beyond it, a new
                                window after a short interval, and a SYN
                                that returns a passive SYN-RCVD to LISTEN
reset-bus                       ``rst_bus`` alone while order records      AXI link quiet in reset          RST, DR2.6
                                stream to the event ring and orders keep
                                flowing. The DMA registers read their
                                reset values afterwards, the event ring
                                is programmed again, and two more orders
                                must reach it
regs-rst-core                   ``rst`` placed on every phase of writes    access met by rst on each part   RST
                                and reads of ``RTO_MIN`` (global),         and each edge to its response,
                                ``CACK_LIMIT`` (receive) and the transmit  response kept across rst, first
                                ring base (DMA): the address alone or the  edge after rst
                                data alone taken, with the other part
                                offered in ``rst`` and taken on the first
                                edge after it, both parts taken and
                                ``rst`` 1, 2 and more edges later until
                                the response came first, a response
                                waiting with ready low and taken in or
                                after ``rst``, and an access offered in
                                ``rst`` and taken on the first edge after
                                it. A read of no region, a write of
                                ``ID`` and an active open that ``rst``
                                meets while its ISS is hashed as well.
                                The register port model gives every
                                response, its data and its edge. Every
                                accepted access must get exactly one
                                response, and a read-back after each case
                                must show that no access met by ``rst``
                                changed its register. Four orders on two
                                sessions follow
regs-rst-bus                    the same phases with ``rst_bus`` alone,    access ended by rst_bus on each  RST
                                with the host's master in reset on the     part and each edge to its
                                edges of ``rst_bus``. Every access that    response, first edge after
                                the port holds must end without a          rst_bus
                                response, no response may follow, and the
                                read-back must show the write of an ended
                                access only where it had started
latency-targets                 arm to start word and commit to start      worst case of 16 each            T
                                word on an idle link, on a speculative
                                and a conservative session set up before
                                the open
sustained-rate                  200 orders of 64-byte frames aimed at one  edges per order, arms taken on   T, DR1.11
                                per 10.5 words on one session              their edge
instr-counters                  every order outcome, a refused ARM, a      each counter, clear, outcome     R4
                                repeated commit, a commit on the ARM, a
                                retransmission and a session reset on
                                three sessions. The five counters of each
                                session are read after each group and
                                compared with the model, then cleared and
                                counted again. The order tests above end
                                with the same comparison
instr-timestamps                arm, first-word and last-word timestamps   order record per outcome and     R4
                                of the event ring's order records against  mode
                                the strategy driver and the PCS model,
                                for speculative, conservative, aborted
                                and late-missed orders, started or not
instr-registers                 trace registers read back what was         ``INSTR_EN`` = 1                 R4
                                written, counters and six order records
                                against the model
instr-registers-noinstr         the same without instrumentation. Trace    ``INSTR_EN`` = 0                 shipped builds
                                registers, counters and the counter
                                region's cycle counter read 0 and no
                                order record is written
trace-triggers                  event mask, session, mask with session,    trigger kind, pre-trigger        R4
                                first-word latency, last-word latency, a   depth, stop
                                two-event sequence, a mask on
                                retransmissions and a forced trigger,
                                each with a pre-trigger depth. After each
                                stop every entry is matched to a model
                                event, none is missing, the trigger entry
                                is the model's first triggering event,
                                and the buffer stays stopped
trace-wrap                      about 4,500 entries ahead of a late-miss   capture wrap                     R4
                                trigger with a pre-trigger depth of 300,
                                so the write index wraps, then all 4,096
                                entries read back and matched
lane4-deadline                  the cases of field-deadline on sessions    slip 0 and +1 in lane-4 frames,  C, DR1.10,
                                with and without VLAN, the FIX ASCII case  FIX with VLAN                    DR2.1
                                included, each aimed at a lane-4 start. A
                                conditioning frame of 10 to 17 payload
                                bytes ends ahead of each case and sets
                                the MAC's lane plan, and the next length
                                is tried until the case starts in lane 4.
                                Each case prints the lane the PCS model
                                saw. The late FIX case without VLAN ends
                                before its start, and its lane is not
                                visible
stale-persist                   zero window, a waiting order draws a       persist stopped by the FIN       protocol model
                                persist probe, the order is aborted and a
                                close sends the FIN. Once the FIN is
                                acknowledged the engine must send nothing
                                for 12,000 edges
release-lookup                  180 one-block orders whose ACK is delayed  ACK against retransmission       protocol model
                                by 720 to 899 edges against a timeout
                                held at 800 edges, so ACKs meet the
                                retransmission lookup of their own
                                segment. Every retransmission is compared
                                with the original
delack-abort                    peer data arms the delayed ACK, and a      pending ACK after an abort       DR1.4
                                speculative frame that carries the new
                                ACK is aborted in its payload. The peer
                                must still receive the ACK
host-blocks                     twelve 1,040-byte host segments on one     order credit with the DMA        DR1.5
                                session while the peer holds its ACKs for  starved of blocks
                                3,000 edges and the order reserve leaves
                                the DMA 16 blocks, so one segment is on
                                the wire before the first ACK. 24 orders
                                on another session all leave, one of them
                                is lost and resent from its copy, and
                                every host segment leaves in the end
host-h2c                        32 host segments of 1 to 1,400 bytes on    host and order frames on one     R3
                                four sessions between 64 orders on the     session, window-blocked host
                                same and other sessions, then a host       segment
                                segment held by a closed peer window
                                while 24 orders go out on the others,
                                each within 3 edges of its ARM.
                                Completions, state and order records are
                                checked
host-h2c-early-order            the same with orders armed right after     order at the open                R3
                                the last open
host-sustained                  200 orders on one session at one per 10.5  orders and host frames on one    T, R3
                                words while host segments wait on three    link, both limits
                                others, with STARVE_LIMIT 16 and then 0.
                                Both rates are printed, no arm is lost,
                                no host frame passes an order that has
                                waited 8 edges, and no more orders than
                                the limit go in a row
host-c2h                        16 peer segments of 1 to 1,460 bytes       ring wrap, ring full, window     DR1.3
                                through a receive ring of four, then 24    after credit
                                small segments with the ring held full
                                (RCV.NXT moves, the window shrinks,
                                delivery resumes), then credit returns
host-events                     state records of opens, a peer-first       every event record type and      R4
                                close and a host abort, order records of   order outcome, irq
                                every outcome, good and refused
                                completions (length 0, above 2,047,
                                misaligned, session 64, above the MSS),
                                irq masking and clearing for each cause,
                                a full event ring that drops and counts
host-axi-error                  SLVERR, then DECERR, on a payload read, a  error responses, flag of the      R3
                                descriptor read, a receive entry write,    entry
                                the payload writes alone of a receive
                                entry and an event record write. Error
                                flag, error cause, and normal service
                                afterwards. The entry whose payload
                                write failed must carry flag bit 0 with
                                its length, session and SEQ, and every
                                other entry flags of 0
host-reset-core                 rst alone while a payload read is open     outputs in reset, first edge     RST
                                and peer data arrives. No strobed write    after reset, AXI link quiet
                                and no new burst after the reset edge, a
                                DMA register read and an ARM on the first
                                edge after it, then full service again
host-reset-bus                  rst_bus alone during a receive write       payload across rst_bus           RST, DR2.6
                                while orders go on. Payload waits and
                                reaches a new ring, unsent host segments
                                are submitted again, a DMA register read
                                on the first edge after it
host-rx-bus-reset               peer segments of 1,460, 1,201 and 999      no received byte lost or         RST
                                bytes to one session, 250 edges apart,     doubled at any cut, no hang,
                                while host write responses come 200        AXI outputs low in reset, no
                                edges late, so two or three entries are    RX FIFO drop, order path
                                in flight. rst_bus is raised on the edge
                                after a chosen point of a receive entry:
                                its second payload beat, the beat before
                                its last, its last payload beat, its
                                header beat, and the response to its
                                header. After each reset the rings are
                                programmed again on a new base and the
                                peer keeps sending. Software takes
                                entries up to ``RX_PROD``, and after the
                                reset the entries that the old ring holds
                                with their header in sequence. The first
                                entry of the new ring must continue the
                                stream or repeat, whole and with the same
                                SEQ, a tail of those old-ring entries. An
                                old-ring entry whose header was not
                                answered must be repeated, and nothing
                                may be missing. One round runs with host
                                memory that stores a write beat at once,
                                where the header of the cut entry stands
                                in the old ring unanswered. The four
                                rounds of the next row then run as well
host-rx-bus-reset-ring-off      the receive ring is turned off, then       payload waits across rst_bus,    RST
                                rst_bus is raised once every write is      no gap, no hang
                                answered, and once 20 edges later with
                                bursts open, while the peer keeps
                                sending. The ring stays off for a while
                                after the reset and is then enabled. The
                                same rules as the row above, and nothing
                                may be lost
host-segments-bus-reset         host segments on two sessions with         ``HOST_SEGMENTS`` and            RST
                                payload reads 40 edges late, rst_bus       ``HOST_BYTES`` across rst_bus,
                                raised on the first, a middle and the      cleared at an open
                                last payload beat of the sixth of twelve
                                segments, and on its descriptor read.
                                Once the wire is quiet,
                                ``HOST_SEGMENTS`` and ``HOST_BYTES`` of
                                each session must equal the segments and
                                bytes that reached the peer since the
                                open. Software then submits every later
                                segment again, and the peer must hold
                                each host byte exactly once. The
                                registers read 0 after reset and after an
                                open, keep their values across a quiet
                                rst_bus and an abort, and clear at a
                                passive and an active open
ring-base-align                 writes of the receive ring base with each  base write rules, aligned bases   RST
                                of bits 10:0 set and of the event ring     that the rings use
                                base with each of bits 4:0 set, and
                                single-lane and upper-half writes, must
                                get ``SLVERR`` and leave the register
                                exactly when the value after the strobes
                                has a low bit set. Every write with the
                                ring enabled is refused. The transmit
                                base must refuse its lowest bits or take
                                and hold them (``+TX_BASE_LOW_BITS=n``
                                demands bits n-1:0). Rings placed at
                                0x0000000200500800 and 0x0000000300010020
                                must then receive their entry and state
                                records there
syn-ack-fin                     active opens whose scapy SYN-ACK carries   FIN on the SYN-ACK, with and     R3
                                FIN and the timestamp option, with no      without data, ACK across the
                                data and with 10 bytes, both with the      wrap
                                peer ISN just below 2^32. The handshake
                                ACK must acknowledge SEG.SEQ + 1 + len +
                                1, the session must be in CLOSE-WAIT with
                                that RCV.NXT without the FIN being sent
                                again, the data must reach the receive
                                ring, the host close must send FIN with
                                the same ACK, and the state records must
                                read SYN-SENT, CLOSE-WAIT (ESTABLISHED
                                may come between), LAST-ACK and CLOSED
segment-behind-rst              an exact RST from the peer and, back to    reply to a segment whose         R3
                                back, a scapy segment with ACK, without    session closed while its
                                ACK, a FIN without ACK and an RST, each    summary waited, limiter
                                on its own session, then the first with
                                ``RST_LIMIT`` 0. Each must draw the reset
                                of RFC 9293 section 3.10.7.1 (none for
                                the RST, none and ``RST_DROPPED`` with
                                limit 0), counted in ``RST_SENT``, and
                                the verdict counters must show whether
                                the segment waited for the engine or
                                found the session CLOSED. A host abort is
                                then moved earlier one edge at a time
                                across a 10-byte segment whose ACK field
                                is ISS. A segment that was accepted but
                                not committed waited while the abort
                                closed the session, and must draw
                                ``<SEQ=ISS><CTL=RST>`` and move
                                ``RST_SENT``. At least one must be found
rx-entries-bus-reset            peer segments of 1,460, 1,201 and 999      ``RX_ENTRIES`` after rst_bus,    RST
                                bytes to one session with host write       entry answered but unseen at
                                responses 200 edges late, and rst_bus      the reset
                                raised on the edge of a header's
                                response and on each of the four edges
                                after it, at the four cuts inside an
                                entry of host-rx-bus-reset, and once
                                with memory that stores a beat at once.
                                Software keeps its own count of entries
                                taken, and after each reset takes the
                                old ring's entries up to ``RX_ENTRIES``
                                and then programs a new ring, whose
                                first entry must continue the stream
                                exactly. Every byte must reach software
                                once and in order. ``RX_ENTRIES`` must
                                equal the entries taken whenever nothing
                                is in flight, keep its value across a
                                quiet rst_bus and read 0 after rst
host-descriptors-bus-reset      one descriptor of every completion         ``HOST_DESCRIPTORS`` across      RST
                                status on session 0, whose records and     rst_bus, failure with a lost
                                ``HOST_DESCRIPTORS``, ``HOST_SEGMENTS``    record, session reset during a
                                and ``HOST_BYTES`` must match the model.   payload read
                                Session 1 is aborted and opened again
                                while its segment's payload is read
                                slowly, and the segment must not be sent
                                or counted. Then three rounds of five
                                descriptors on session 0, the second
                                ending with ``BUS_ERROR``, ``TOO_LONG``
                                or ``BAD_DESC``, with rst_bus raised on
                                a middle payload beat of the fourth
                                while every completion record of the
                                round is still unanswered. Software
                                must find the failed descriptor from the
                                three counts, submit the rest again, and
                                the peer must hold each kept byte once
                                and none of a failed one. The counts
                                keep their values across rst_bus and an
                                abort and clear at both opens
dma-register-bus-reset          register reads and writes of the DMA       register port in rst_bus, first  RST
                                region taken one and two edges before      edge after rst_bus
                                ``rst_bus`` rises must be ended without a
                                response, and those offered on its first,
                                a middle and its last edge are not taken,
                                are dropped by the master's reset and are
                                served when offered again. The same for
                                the global and ARP regions in the middle
                                of ``rst_bus``, and a global write and an
                                ARP write taken two and one edges before
                                it. Accesses to the DMA region on the
                                first edge after ``rst_bus`` must be
                                served. The register port model gives
                                every response and the value read back
                                after each write
order-conservative-nospec       order-conservative in the build without    ``SPEC_EN`` = 0                  shipped builds
                                speculation
order-conservative-noinstr      the same without instrumentation           ``INSTR_EN`` = 0                 shipped builds
order-spec-commit-nospec        order-spec-commit in the build without     ``SPEC_EN`` = 0, mode bit set    shipped builds
                                speculation. The mode bit is set, so
                                every order must wait for its commit
abort-commit-same-beat-nospec   abort-commit-same-beat in the build        ``SPEC_EN`` = 0                  shipped builds
                                without speculation
unmatched-rst                   scapy segments to an unknown port and to   ACK set and clear, SEG.LEN of    R3
                                the CLOSED session 1, with and without     SYN, FIN and payload, tagged
                                ACK, with payload, SYN, FIN and an 802.1Q  reply
                                tag. Each segment without RST draws
                                exactly one reset with the model's SEQ,
                                ACK and flags (RFC 9293 section
                                3.10.7.1), sent back to its source with
                                window 0 and the segment's tag. A segment
                                with RST draws none. The verdict and
                                reset counters must match
rst-flood                       64 scapy segments to unknown ports at the  limit at reset values and        R3, T
                                receive rate under the reset values of     changed, commit to start during
                                the limit, then ``RST_LIMIT`` 4 and        the flood (at most 19 edges)
                                ``RST_INTERVAL`` 8 ticks with bursts of 8
                                in the middle of three windows, then a
                                flood beside a conservative order every
                                60 edges. The limiter model gives the
                                number of resets, which the wire,
                                ``RST_SENT`` and ``RST_DROPPED`` must
                                match
syn-rcvd-listen                 passive open of session 2. A SYN takes it  SYN inside and outside the       R3
                                to SYN-RCVD (SYN-ACK against the model),   window
                                a SYN outside the window draws an ACK, a
                                SYN inside returns it to LISTEN with
                                nothing sent for four RTOs (RFC 9293
                                section 3.10.7.4), and a new SYN opens it
                                for two orders
challenge-ack-limit             16 in-window RSTs and SYNs 150 edges       limit at reset values, changed   R3
                                apart under the reset values (10 per       and 0, window restart
                                5,000,000 ticks), then ``CACK_LIMIT`` 3
                                and ``CACK_INTERVAL`` 8 ticks with bursts
                                of 5 in the middle of three windows, then
                                a limit of 0. Each trigger draws a
                                challenge ACK exactly when the limiter
                                model grants one, and ``CACK_SENT`` and
                                ``CACK_DROPPED`` must match the model
vlan-mismatch                   four payload bytes to an untagged session  VLAN ID differs, tag missing or  R3
                                and a VLAN 100 session with another VLAN   extra, priority bits
                                ID, without a tag, with a tag on the
                                untagged session, with a priority tag
                                (VLAN ID 0) and with other priority bits.
                                A mismatch is dropped without a reply and
                                RCV.NXT stays, a match is taken and
                                acknowledged. ``RX_VLAN`` and
                                ``RX_ACCEPTED`` must match the cases
parser-verdicts                 one scapy frame for each parser verdict,   every verdict but summary full   R3
                                sent alone (MAC, ARP reply, request and
                                other, EtherType, IPv4 header, checksum,
                                fragment, protocol, address, TCP header
                                and checksum, no session, VLAN, CLOSED
                                session, bad FCS and a runt), then
                                1,024-byte segments with the receive ring
                                off until the RX FIFO is full. Each
                                verdict counter and the frame counter
                                must move by exactly one frame. Summary
                                full is not provoked and must read 0
host-mss                        both peers announce MSS 536, session 1     send MSS with and without        R3
                                with timestamps. Host segments of 1,000    timestamps, ``TOO_LONG``
                                bytes, the effective send MSS plus one,
                                the MSS and less are submitted. The
                                longer ones complete with ``TOO_LONG``
                                and send nothing, no segment above the
                                model's MSS leaves, and the others reach
                                the peer
reset-prepared-host             a 1,000-byte host segment of session 0     abort with a waiting host        I
                                waits behind the orders of two other       frame, flush complete
                                sessions (starvation guard off) when
                                session 0 is aborted, at six points. It
                                must never leave. After each reopen a
                                1,000-byte segment with the order reserve
                                at 2,040 of 2,048 blocks must be sent,
                                which needs every block back, and orders
                                follow
retx-ack-race                   one order on each of two sessions, whose   ACK during the copy, second      I
                                ACKs are held until the first RTO copy     copy prepared
                                starts (RTO fixed at 3 ticks), so the
                                second copy is prepared while the first
                                streams. The ACKs are released 0 to 5
                                edges into the first copy. Every copy
                                must equal its original, and some rounds
                                must see the ACK during its copy and the
                                two copies back to back
retx-ack-host                   the same with 1,400-byte host segments on  ACK during a long copy, DMA      I
                                two sessions, whose copies stream for      writes beside it
                                about 180 edges, while the DMA writes
                                four new host segments of a third session
                                into free blocks
header-after-write              an ARP cache MAC, ``LOCAL_MAC`` and        old and new value on each side   R1
                                ``LOCAL_IP`` written beside a speculative  of u, staged low word, ARP
                                order whose start word is aimed at edge u  reply over a staged word and
                                                                           on a write's edge, no mixed MAC
                                and u + 1 of the interface's rule (u = b
                                - 2 for the ARP cache, u = b for the
                                others). A MAC changes in both words: the
                                low word is staged first, and the timed
                                write is the one of bits 47:32. The frame
                                must carry the whole old value on u and
                                the whole new one on u + 1, with
                                checksums that hold it. The response
                                latency of each register is measured
                                first, and a missed case is tried up to
                                four times. Then a low word alone must
                                change neither the frames nor the value
                                read, a high word must commit the staged
                                word, and a scapy ARP reply must leave
                                the low word staged for its entry in
                                place, so the next high word commits the
                                host's whole MAC. Then ARP replies of
                                other MACs are swept across an ARP
                                entry's high word write, one edge at a
                                time, while orders stream every few
                                edges. The outcome must change once, from
                                the host's MAC to the reply's, which
                                finds the offset at which a reply lands
                                on a write's edge. A second sweep places
                                replies from three edges before the low
                                word's edge to the edge before the high
                                word's, and each must end with the host's
                                whole MAC. Every frame must carry one
                                whole MAC. Session registers can be
                                written only in CLOSED, so no frame of
                                their session can meet such a write
iss-rfc6528                     a key is written and reads back 0 with     active and passive open, bit 16  R3
                                ``OKAY``. Two sessions open actively       with ``ARG``, second key, back
                                without ``ARG`` (which holds another       to LISTEN
                                value), one passively, and one with bit
                                16 and ``ARG``, which must be its ISS.
                                Each SYN or SYN-ACK must carry M + F of
                                the model, M bounded as above. The key
                                is changed before the passive session's
                                SYN, which must still use the key of its
                                command. A SYN in its window takes it
                                back to LISTEN, and the next SYN, twelve
                                ticks later, must get the same F with a
                                later M. Session 0 is aborted and opened
                                again under the second key
rx-silly-window                 a passive session without window scale     small and large credit, scale 0  R3
                                (quota 8 KiB) and an active one with       and 7, credit hidden until an
                                scale 7 (quota 256 KiB), each with a       ACK
                                threshold of 1,460 bytes. The peer sends
                                data, and the host returns credit in
                                pieces below, at and above the threshold.
                                Every ACK's window must equal the
                                model's, the right edge never moves
                                left, and each credit return must bring
                                exactly one window update when the model
                                reaches the threshold and none before
syn-data                        SYN-ACKs with 200 bytes, and with 1,400    data on a SYN-ACK, trimmed to    R3
                                bytes against a quota of 1,000. The part   the window, data on a SYN
                                inside the window must reach the ring
                                once and be covered by the handshake
                                ACK. A scapy SYN with 96 bytes to a
                                listening session must get a SYN-ACK of
                                the SYN alone and put nothing in the
                                ring, and the same bytes sent again
                                after the handshake must reach it once
event-ring-slow-300             400 orders at one per 10.5 edges on one    round trip inside the bound,     T, R4
                                session while the event ring's write       near it and beyond it
                                responses come 300 edges after the last
                                data beat (``event-ring-slow-540``: 540,
                                ``event-ring-slow-1000``: 1,000). Host
                                memory holds each burst's
                                bytes until its response, and the ring
                                is poisoned, so an entry that the
                                producer index covers before its write is
                                answered is seen. No arm may be refused
                                or late, at most eight write bursts may
                                be open, all on one ID, and each record
                                must equal the model. Below a latency of
                                600 every record must arrive, at 1,000
                                every missing record must be counted as
                                dropped
order-event-flood               160 ARMs, one every other edge on all      every rejection, abort, commit   R4
                                four tags, with commit or abort on the     on the ARM
                                ARM, on a busy tag, a closed session or
                                an invalid template, on a speculative and
                                a conservative session. The trace buffer
                                holds every event of the flood, and each
                                entry must be a distinct model event,
                                first and last word on their exact edge
                                and order events on their edge or later,
                                since the event queue may hold them back.
                                Each order record on the event ring, one
                                per ARM with rejected ones included, must
                                equal the model, the instrumentation must
                                count every record it drops, the DMA may
                                drop none, and every counter must equal
                                the model
spec-session-reset              Session 0 is speculative. A committed      speculative order reset on the   R2, I
                                256-byte order is on the wire and a        wire and while it waits
                                second one waits for its decision when
                                the host aborts the session. After a
                                reopen, an uncommitted order waits for
                                the link behind 256-byte orders of three
                                conservative sessions when the session is
                                aborted again. Each cut order must end
                                SESSION_RESET with its order id, the cut
                                frame with /E/, the three other orders
                                must be sent, SND.UNA must equal the
                                model's SND.NXT and the reset segment
                                carry it, the peer must hold no byte of
                                the cut orders, and after each reopen an
                                order must leave
order-reserve-full              ``ORDER_RESERVE`` 8 while the peer holds   ``REJ_BLOCKS``, block count of   R2, DR1.5
                                its ACKs. 170 host segments of 1,460       a template, credit of an
                                bytes (12 blocks each) leave exactly 8 of  aborted order
                                the 2,048 blocks free. Six one-block
                                orders, one order aborted in its payload,
                                which gives its block back, and one more
                                take 7 blocks. A two-block ARM must then
                                be refused with REJ_BLOCKS and a
                                one-block ARM taken. Further ARMs of a
                                speculative and a conservative session
                                must be refused, and one on an invalid
                                template with REJ_TEMPLATE first.
                                SND.UNA, SND.WND and cwnd must not move
                                across a refused ARM. Once the ACKs come,
                                every host segment must leave and 24 more
                                orders all be taken. The order record of
                                every ARM is checked
syn-mss-default                 Active and passive opens with the MSS      MSS option of SYN and SYN-ACK,   R3
                                register at 0, 1,200 and 9,000. The SYN    register 0
                                and SYN-ACK carry 536 for 0 and the
                                register otherwise, and each frame equals
                                the model byte for byte
cwnd-smss                       cwnd read once ESTABLISHED in seven cases  SMSS from the peer, from the     R3
                                of session MSS, peer MSS, timestamps and   register, with and without
                                open side, each equal to the RFC 5681      timestamps
                                initial window for SMSS, the effective
                                send MSS
cwnd-rto-smss                   Peer MSS 8,960 and a lost order. After     loss window                      R3
                                the timeout cwnd is one SMSS (1,460), and
                                after the next ACK it lies within RFC
                                5681 slow-start growth
cwnd-dupack-smss                Three duplicate ACKs after a dropped       fast retransmit and recovery     R3
                                order. cwnd is ssthresh plus three SMSS,
                                grows one SMSS per further duplicate, and
                                equals ssthresh after the ACK of the
                                retransmission
short-window-probe              A conservative order committed on its ARM  probe after a short window       R3
                                needs 100 bytes and the peer shows 50.
                                The first probe is answered with 50 and
                                the update that opens the window is lost.
                                A second probe must come RTO_INIT ticks
                                after the answer, one tick either side,
                                then the order's frame equal to the
                                model, and no probe while data is in
                                flight or after
short-window-spec, short-       The same with a speculative order, a       head kind of a short-window      R3
window-late-commit, short-      commit three ticks after the ARM, a        wait
window-uncommitted, short-      speculative order committed only after
window-host                     the first answer, and a host segment from
                                the transmit ring
persist-short-window, host-     A 200-byte order and a 300-byte host       same-window answer               R3
persist-short                   segment wait on a window of 128 bytes.
                                The first probe is answered with the same
                                window and the update is lost. A second
                                probe must follow and the head leave
reset-arm-record                A host abort with ARMs on every edge       ARM ended at its check, tag      R4
                                around its write, and the tag of an ARM    reused
                                ended at its check taken again two or
                                three edges later by a committed order of
                                another session. Every ARM must get
                                exactly one order record equal to the
                                model, at least one ARM must end
                                SESSION_RESET at its check, and each such
                                ARM counts as an abort and not as an arm
rx-error-char                   Frames of 60, 354 and 1,054 bytes with     error character in every part    R3
                                one error character (byte 30, byte 58,     of a frame, both lanes
                                payload, FCS) on lane-0 and lane-4
                                starts, each followed by a good segment
                                at the same SEQ, and two 40-byte pieces
                                with one. Each frame must move RX_BAD by
                                one and RX_RUNT by none (the pieces count
                                as runts only), leave RCV.NXT, the
                                receive ring and the wire alone, and the
                                good segment must be taken and
                                acknowledged
ack-order-race, ack-order-      Session 1 owes an ACK for two segments.    ACK request withdrawn as an      R3, I
race-spec                       Its orders (conservative, and speculative  order of its session starts
                                with the commit after the ARM) are swept
                                over ARM edges, alone, behind a
                                1,400-byte host segment of session 0, and
                                two at a time with a cut speculative
                                order of session 0 between them whose
                                abort is swept. No bound assertion may
                                fail, the order bytes must equal the
                                model, at most one pure ACK may leave per
                                raise, and the new ACK must reach the
                                peer
counter-read-events             Back-to-back counter reads against ARMs    a counter read while the event   R4
                                at one per minimum frame time, then        queue holds
                                against host aborts that each end four
                                open orders on one edge. Each low-word
                                read must be answered in 4 to 6 edges and
                                every other counter read in 2, order
                                events must reach the trace once, in
                                queue order, and every ARM must have one
                                event-ring record equal to the model
reserve-same-edge               The retransmit buffer is filled with host  reservation refused beside       R3
                                segments until 3 blocks remain, then six   opens on the next edges
                                ARMs on consecutive edges ask for 2, 2,
                                2, 1, 1 and 1 blocks. The opens and
                                REJ_BLOCKS refusals, the order of the
                                checks, the records and the counters must
                                equal the model
reload-beside-abort             An order waits on template 6 while the     template write and commit        R2, R4
                                host writes a new descriptor and payload   beside an abort
                                into it, and is then aborted mid-frame
                                with a commit write placed from 6 edges
                                before to 4 after the abort. Every write
                                to the held template must get SLVERR. A
                                commit that gets OKAY takes the staged
                                descriptors, last written for template 7,
                                with template 6's own payload, and the
                                next frames must equal the model.
                                Template 7, which no order holds, must
                                reload
field-deadline-abort            A late field that carries the abort, or    abort on the deadline edge       C, R2
                                the commit and the abort, on its deadline
                                edge and one edge after, binary with and
                                without a balance slot and ASCII, on both
                                sessions. Every case must end ABORTED
                                with an error-terminated frame and no
                                change of SND.NXT
==============================  =========================================  ===============================  ===============

Message-rate throttle
---------------------

The throttle has a model of its own, ``mst_throttle_model`` in
``dv/model/mst_throttle_pkg.sv``, written from the specification (Orders,
Message-rate throttle) and the interface document. It keeps every session's
free count, countdown, host credit, phase bit and holds, and the tick
counter, and steps them edge by edge in the order that the specification
gives: the tick and the visit decide from the state before the edge, then
the checks, takes, ends and host moves of the edge, then loads and writes,
and the burst clamp last. The testbench tells it the edge of every event
that the top shows:

==========================  ==============================================================
event                       edge, and where the testbench finds it
==========================  ==============================================================
``rst``                     the last edge that samples it high. The cycle count of edge e
                            is e less that edge
``THR_TICK_CYCLES`` write   the edge that raises ``s_axil_bvalid`` of the write
``THR_*`` write             one edge before the edge that raises ``s_axil_bvalid``
open command                the edge after the one that raises ``s_axil_bvalid`` of an open
                            answered ``OKAY``
ARM                         the edge that accepted it on the strategy port. The model
                            checks it one edge later
order end                   the decision edge from the scoreboard's outcome model, and the
                            cause. A session reset, and a miss before a start that the wire
                            did not show, end between that edge and the one before the
                            status beat. An order whose start word was seen on the wire ends
                            on the edge after its decision, unless a field or commit
                            deadline miss ended it, and every other order ends on its
                            decision edge. A ``LATE_MISS`` is a short commit when the
                            decision falls on the order's own commit beat with a field
                            missing, and a deadline miss otherwise. The token moves on the
                            edge after the end
host segment                queued from the doorbell's response and prepared before its
                            start word, which is seen on the wire. The model counts the
                            segments that are queued and not prepared, so a segment behind
                            a prepared or started one waits as well
==========================  ==============================================================

An event that the top does not place exactly is given as a window, and the
model applies it at both ends of the window in two copies of its state. An
ARM whose outcome differs between the copies is undetermined, which fails a
test unless the test judges that ARM itself. ``THR_TOKENS`` is judged
against every value that the model's free count held from the edge on which
the read started to the edge on which its data came, and counter 5 against
the model's count from 32 edges before the read to its end.

The scoreboard follows the model when a test turns it on. Every ARM that
passes the checks before the throttle's is posted to it. The order stays
open in the scoreboard until its status shows the outcome: ``REJ_THROTTLED``
removes it, and beats of its tag sent in the meantime then expect
``PROTOCOL``. The model compares each outcome with the status and counts
throttled ARMs into counter 5 of the instrumentation model. After a mismatch
the model's state takes the engine's outcome of that ARM, so that one fault
is reported once: a refused ARM takes no token, and an ARM that the engine
took from an empty bucket takes one all the same, which leaves the free count
below 0 until the token that the model still owes arrives. The outcome that
is judged is always the model's own, and the model fails the test if its
state took the engine's outcome on more ARMs of judged sessions than it
reported as mismatches or undetermined. The model is
stepped 1,000 edges behind the wire, so that every order that ended before
that edge has been judged and posted. ``make test-model-selftest`` checks the
model on cases worked by hand from the specification.

================================  =========================================  ==========================================
target                            stimulus                                   checks
================================  =========================================  ==========================================
test-top-thr-last-token           burst 2, a token every 4 ticks of 64       the ARM after the last take is refused,
                                  cycles. Two conservative orders take both  the one before the refill is refused and
                                  tokens on back-to-back edges and a third   the one on its edge is taken, all against
                                  ARM follows on the next edge. The first    the model, ``THR_TOKENS`` after each step,
                                  order is committed after a refill visit    the six counters, an unthrottled session
                                  that the full bucket loses, then ARMs go   beside it
                                  on the edge before the next refill and on
                                  its edge, as the model places it
test-top-thr-last-token-nospec    the same without speculation               as above
test-top-thr-last-token-noinstr   the same without instrumentation           as above, counters read 0
test-top-thr-returns              burst 1 and no refill. An order ends by    the ARM while the token is held is
                                  strategy abort, by a commit with its       refused, the one after the end is taken,
                                  fields missing and by an out-of-range      ``THR_TOKENS`` before and after each end,
                                  field. Four open orders are cut by one     4 after the four-order reset and 1 after
                                  host abort, then one order after a reopen  the single one
test-top-thr-spend-edge           burst 1, a refill every 64 cycles. An      the probe is taken exactly when the
                                  order with its commit is armed 8 to 26     token was spent (two edges after the
                                  edges before a refill visit, and a probe   decision) before the visit, in the
                                  ARM goes on the visit's edge               engine and in the model, and the sweep
                                                                             spends a token on a visit's edge and on
                                                                             the edge before one
test-top-thr-return-edge          burst 1 and no refill. The token is held   the probe is taken exactly when the
                                  by a speculative order that misses its     token came back on or before its accept
                                  commit deadline or a field deadline on     edge (one edge after a deadline miss on
                                  the wire, gets a commit without its        the wire or an end before the start,
                                  fields, an out-of-range field or a         two edges after any other end on the
                                  strategy abort on the wire, or an abort    wire), in the engine and in the model.
                                  on the edge before its start word or on    Each kind has a probe on the return
                                  that word's edge, or by a conservative     edge, and one on the edge before it
                                  order that gets an out-of-range field, an  unless that edge carries the order's own
                                  abort or a commit without its fields. A    beat. The order's code, start word and
                                  probe ARM is swept over the edges around   decision edge must be the ones that the
                                  the return                                 case places
test-top-thr-burst-held           burst 1, a refill every 64 cycles. One     no frame while the token is held, one
                                  conservative order holds the token for 12  after the commit, then three frames for
                                  refills while three tags flood ARMs. Then  the burst of 3, and no more good frames
                                  burst 3 with three orders held and one     by any edge than the level at the start
                                  tag flooding                               and the tokens the model made since (T1)
test-top-thr-host-race            ``THR_HOST``, burst 1, a refill every      one host frame per race, never an order
                                  1,024 cycles. A host segment is queued     and the segment both before the refill,
                                  and an ARM with its commit aimed 4 to 124  both winners seen over the sweep, the
                                  edges after the doorbell, then every       frame bound as above (T2)
                                  offset between the last that the ARM won
                                  and the first that the segment won
test-top-thr-host-share           ``THR_HOST``, burst 2, a refill every 64   host frames at least half the refill
                                  cycles. Twelve host segments queued and    visits less one while the queue waits,
                                  ARMs on every free tag until the queue is  at least one order, the frame bound (T3)
                                  empty or 40 refills have passed
test-top-thr-host-spend-edge      ``THR_HOST``, burst 1, a refill every 64   the probe is taken exactly when the start
                                  cycles. With the bucket full, a host       word left before the visit, in the engine
                                  segment is queued so that its start word   and in the model, ``THR_TOKENS`` read
                                  leaves from 24 edges before a refill       after the probe agrees with the model, and
                                  visit to 1 edge after it, twice for each   the sweep has start words on the edge
                                  edge, and a probe ARM goes on the visit's  before the visit, on its edge and on the
                                  edge                                       edge after it
test-top-thr-host-behind          ``THR_HOST``, burst 1, period 6, the tick  the probe is refused exactly when the
                                  at its reset value, ``THR_EN`` written 0   model sends R' to C, in the engine and in
                                  and 1 before each placement. Segments of   the model, the model decides every probe
                                  session 1, then H1 (400 bytes) and H2 (72  and takes one at least, and R falls at
                                  bytes) of session 0 are queued so that a   least twice with H1 queued and 16 or more
                                  refill R falls before H1's start word, on  edges before its start word, twice in the
                                  it, in its frame or just after it, with    4 edges up to it, four times in its frame
                                  eight segments ahead in the first          and twice in the 3 edges after it
                                  placement and one in the others. H3 (80
                                  bytes) is queued 600 edges after R, and a
                                  probe ARM with its commit goes on the
                                  next refill R'
test-top-thr-from-reset           ``THR_TICK_CYCLES`` at its reset value.    the refill edge case of
                                  The refill edge case with period 1, again  test-top-thr-last-token each time, so the
                                  after a period write of 3, then ``rst``    refills follow the tick from ``rst`` and
                                  with an order in flight and the case with  the countdown from the write, reset values
                                  period 2                                   after power-on and after ``rst`` (T4)
test-top-thr-from-reset-random    the same from a random start state         as above
test-top-thr-mid-traffic          a lowered burst (8 to 3 with two holds)    every ARM against the model, the clamp
                                  during ARMs every 40 edges, an enable      on the write's edge in ``THR_TOKENS``,
                                  with four unmarked orders open (two sent,  no return from unmarked orders, throttled
                                  two aborted), period writes of 1 and 5     ARMs after that enable, holds that return
                                  during a flood, and an enable cleared      while disabled (T5)
                                  with two marked holds open
test-top-thr-host-persist         ``THR_HOST``, burst 1, the token held by   no window probe at the peer while the
                                  an open order, a host segment queued. The  segment waits, the segment leaves only
                                  first refill comes after two persist       after the refill that follows the order's
                                  intervals of ``RTO_INIT``                  commit (T6)
test-top-thr-counters             two throttled sessions flooded with ARMs   counter 5 and ``THR_TOKENS`` read every
                                  for 3,000 edges, then a counter clear and  50 edges during the flood, all six
                                  a second flood                             counters of both sessions after each
                                                                             phase (T7)
test-top-thr-tick-lowered         burst 1, period 1, ``THR_TICK_CYCLES`` at  ARMs on the two edges before each visit
                                  its reset value. It is written to 64 when  refused and the one on the visit taken,
                                  the tick count is past 150, and ARMs go    in the engine and in the model, so the
                                  around the visits that the tick on the     tick fires on the edge after the write
                                  next edge and the one 64 edges later give  and the count restarts there
test-top-thr-burst-drop           burst 8 and no refill. Three orders hold   ``THR_TOKENS`` of 0, 0 and 1 after the
                                  tokens when the burst is lowered to 1,     three returns, a probe ARM refused after
                                  and they are aborted one by one. Then      the first two and taken after the
                                  four orders hold burst 4, the burst is     third, and 2 after the session reset,
                                  lowered to 2 and a session reset ends all  against the model, which drops 4
                                  four
test-top-thr-registers            reset values of sessions 0, 21, 42 and     values refused with ``SLVERR`` leave the
                                  63, out-of-range and byte-strobe writes,   register, extreme values are taken, every
                                  ``THR_TICK_CYCLES`` of 0, 21, 42, 63, 64   register reads back in ESTABLISHED,
                                  and 65,535, writes while the session       CLOSE-WAIT, LAST-ACK, CLOSED, LISTEN,
                                  passes through its states                  FIN-WAIT, TIME-WAIT and SYN-SENT,
                                                                             ``THR_TOKENS`` against the model
================================  =========================================  ==========================================

T1 to T7 are the rows of the throttle's design review. A host segment's
preparation is not seen at the top, so the model cannot place the token that
it takes, and ``test-top-thr-host-race`` and ``test-top-thr-host-share`` do
not judge the ARMs of their session one by one. They check bounds that hold
wherever the preparation falls: no good frame of the session is ever without
a token, counting every refill visit as one, and each test checks its own
rule of the race or the share. ``test-top-thr-host-persist`` places the
preparation between the refill and the start word, where the model is exact.
``test-top-thr-host-behind`` places the preparations itself. A segment is
queued within 16 edges after the last beat of its payload read, which the
testbench sees on the AXI read channel, because its sum and its read status
are known only then. It is prepared between the first edge on which the
model has a token for it, skipping the check edge of the probe, and its start
word. The refills before R and R' are then decided the same way in both
copies of the model, and a test error is raised for any undetermined probe.
The doorbell to H1's start word moves by up to 15 edges between placements,
so an aim that is missed is tried again, up to four times and 56 placements
in all. The test was run with seeds 1, 2 and 3 on the RTL of ``6a1390b``,
and each run made the same 33 placements in about 170,000 edges and failed on
the same 19, which the known issues list.

A test that holds a token with an open order also holds every later order of
that session, which starts only once the older ones have started, so those
tests commit or abort the held orders before they wait for the later ones.

Every ``test-top-thr-*`` target but ``test-top-thr-host-behind`` was run with
seeds 1, 2 and 3 when the figures below were taken. While the
throttle was brought up these tests found three disagreements with the
specification, and each was settled: a sent order spent its token one edge
early (the RTL now moves an order's token on the edge after its end), the
end edge of an order on the wire was not named (the specification now takes
the edge that queues the final status beat), and a range failure or
deadline miss on the wire ends on its decision edge, because the patch point
finds it (the specification now says so). Over 51 runs the model judged 483
ARMs that passed and 9,561 that were throttled, with none undetermined, and
3,468 ARMs of the two host tests were left to their own checks. The figures
of the host tests, the same with every seed:

==============================  =========================================================================
target                          result
==============================  =========================================================================
test-top-thr-host-race          23 races. The ARM won every race with its ARM up to 40 edges after the
                                doorbell's response and the host segment every race from 41 edges on,
                                and a segment that lost always started after the next refill
test-top-thr-host-share         26 refill visits while the queue of 12 host segments lasted, 12 host
                                frames and 15 orders, 27 frames against 2 + 26 tokens at most
test-top-thr-host-persist       no window probe in the 95,956 edges that the segment waited, its start
                                word 10 edges after the refill that followed the order's commit
==============================  =========================================================================

``test-top-thr-return-edge`` sweeps a probe ARM around the return of ten
kinds of end and passes with seeds 1, 2 and 3 on ``cbd61ec``. An abort on
the edge before the start word kept the word from leaving, and one on the
word's edge did not.

``test-model-selftest`` (963 checks, the throttle's cases among them) and
``test-bfm-selftest`` pass with seeds 1 to 3. There is no
lint target for the testbench. slang reads the top-level testbench without
error or warning with ``--allow-use-before-declare``, and without it stops on
six uses before declaration in the campaign and instrumentation tests. The
other top-level targets, the unit tests, the full campaign and coverage were
not run on these changes. We made three faults in a copy of the model (a
token seen on its refill edge, returns dropped, no burst clamp) on an earlier
scoreboard, and ``test-top-thr-last-token``, ``test-top-thr-returns`` and
``test-top-thr-mid-traffic`` each failed on its fault.

On ``54bd2c4`` ``test-model-selftest`` has 963 checks and passes with seeds
1, 2 and 3. The new cases are worked by hand for a deadline miss, a short
commit and a range failure on the wire, a short commit before the start and
a short commit on the edge of a deadline miss, and two of them fail with the
model's previous rule, which ended every order on the wire one edge after
its decision. On that commit we ran only the ``test-top-thr-*`` targets, the
three targets of the throttle under load and ``test-top-campaign-short``,
each with seeds 1, 2 and 3, and the model self-test. ``test-bfm-selftest``,
the other top-level targets, the unit tests, the full campaign, coverage,
formal and mutants were not run on it.


Throttle under load
~~~~~~~~~~~~~~~~~~~

These tests run the throttle with orders flowing at their full rate. Every
ARM is judged by the model as above, and each test also compares its totals
with the model at the end.

=====================================  ========================================  ==========================================
target                                 stimulus                                  checks
=====================================  ========================================  ==========================================
test-top-throttle-stream               4,000 ARMs (``+ARMS``) on four sessions   the outcome of every ARM, per session the
                                       with a tick of 64 cycles, bursts 1, 4,    ``SENT`` and ``REJ_THROTTLED`` counts
                                       12 and 2 and periods 1, 2, 1 and 3        against the model's spent tokens and
                                       (``THR_HOST`` on the last). Each session  refused ARMs, ``THR_TOKENS`` and counter 5
                                       arms every 1 to 64 x ``THR_PERIOD``       of random sessions every 200 to 900
                                       edges, twice its refill rate on average,  edges, both again after the throttles are
                                       two speculative and two conservative,     turned off at the end (then exactly), the
                                       VLAN and timestamps varied. 81 % of the   six counters. The run fails if a session
                                       ARMs carry their commit, 7 % an abort,    gets fewer than 1.8 ARMs per refill visit,
                                       9 % are aborted 1 to 16 edges later and   if a session never has an ARM refused, an
                                       3 % committed 60 to 250 edges later,      order sent and a token returned, and if no
                                       which a speculative order misses          ARM is refused on a refill visit or takes
                                                                                 the token of the visit on the edge before
test-top-latency-targets-throttled     ``latency-targets`` with ``+THROTTLE=1``  the checks of ``latency-targets``
                                       on both sessions: a tick of 64 cycles,    unchanged, and every ARM checked by the
                                       burst 1,023, period 1, so a token is      throttle and taking a token, none refused,
                                       always free                               ``THR_TOKENS`` and counter 5 against the
                                                                                 model
test-top-sustained-rate-throttled      ``sustained-rate`` with ``+THROTTLE=1``   as above, with the checks of
                                       as above                                  ``sustained-rate`` unchanged
=====================================  ========================================  ==========================================

The stream writes ``THR_TICK_CYCLES`` early in a tick of the reset value, and
it fails if the model notes a host preparation that it cannot place.

We ran the three targets with seeds 1, 2 and 3. Both rate targets pass with
the figures of the unthrottled runs: 3 edges from ARM to start word and 2
from commit to start word over 16 orders each
(``test-top-latency-targets-throttled``), and 10.50 edges per order over
200 orders (``test-top-sustained-rate-throttled``), with every ARM checked
and taking a token and none refused. ``test-top-throttle-stream`` found the
early spend and the end edges of orders on the wire described under the
directed tests, and passes with seeds 1, 2 and 3 on ``cbd61ec`` with no
mismatch and no ARM undetermined. Its 4,000 ARMs came at 1.92 to 2.05 times
the refill rate of each session, and 38 to 55 were refused on a refill
visit and 33 to 48 took the token of the visit on the edge before.

``test-top-campaign-short`` passes with seeds 1 to 3 on ``54bd2c4``. The model
judged 3,311, 3,162 and 3,353 ARMs of its throttled sessions without a
mismatch or an undetermined outcome, and left 510, 452 and 459 ARMs of the
``THR_HOST`` sessions to the frame bound.

DMA unit tests
--------------

The DMA has a testbench of its own behind the AXI isolation stage. Its host
memory makes write data visible only when it sends the response, so an index
that runs ahead of its responses shows stale memory. The expected rings come
from the stimulus and the interface document's formats: each receive entry
with its length, session, sequence, payload and flag bit 0 (set when a
payload burst inside that entry got an error response), and each event
record in the order of its source, with every record missing from the ring
counted in ``EVT_DROPS``. The receive source queues entries as the RX FIFO
does and holds an entry taken whole until the DMA reports its header
answered. ``rst`` empties it. ``rst_bus`` puts the held entries back ahead of
the rest and offers the cut entry again from its first beat, so every entry
not covered by ``RX_PROD`` is expected whole in the new ring.

==============================  =========================================  ==========================================
target                          stimulus                                   checks
==============================  =========================================  ==========================================
test-dma                        transmit descriptors, receive entries      segments, completions, entries, drops,
                                and records, a read error, ``rst`` in      the cut bursts finished by the isolation
                                read and write bursts, ring base writes    stage, one RX FIFO release per entry,
                                with each of bits 15:0 set and with every  ``SLVERR`` and an unchanged base for
                                strobe pattern                             every low bit below the entry size
test-dma-writes                 receive entries of 1 to 2,032 bytes        ring images against the reference, flag
                                interleaved with state and order records.  bit 0, ``STATUS`` bit 3 and the error
                                Write responses after 0 to 1,000 cycles,   interrupt, drops, eight bursts open, the
                                random ready on AW and W, 15 % error       link closed in ``rst_bus``, old bursts
                                responses, rings that wrap and an event    answered before the link is quiet, rings
                                ring across a 4 KiB page, ``rst_bus`` and  programmed again after each reset,
                                ``rst`` with eight bursts open, and a      ``RX_PROD`` with the cut entry written
                                state record every cycle with the event    again whole unless it was released, the
                                ring off, so that the writer and the       three entries behind it, the record
                                source drop on the same edge. A 600-byte   written or dropped as the consumer index
                                entry cut by ``rst_bus`` after 0 (first    at the writer allows, and the checker's
                                beat on offer), 1, 16, 20, 37 and 38       ``s_rx_last`` and release assertions
                                beats, with its last beat on offer, with
                                its header issued and not answered, and
                                after its release. A
                                state record at offsets of -3 to 3
                                cycles from an ``EVT_CONS`` write that
                                frees a full ring of four
test-dma-writes-random          the same with seed 2 from a random start   as test-dma-writes
                                state of the DMA
test-dma-order-rate             one order record per 10.5 cycles through   no record lost at a round trip of 625
                                a copy of the instrumentation's four       cycles or less, and a table of records
                                record places, write round trips of 100    lost and full bursts per round trip
                                to 1,000 cycles
test-dma-rx-rate                receive entries of 1,460 bytes back to     ring images against the reference, at
                                back, write round trips of 0 to 1,000      least 25 Gb/s of payload up to a round
                                cycles, from an unlimited source and from  trip of 100 cycles, and a table of the
                                one limited to the RX FIFO's rows and      rate per round trip for both sources
                                slots
==============================  =========================================  ==========================================

The bound checker of the writer asserts at most eight open bursts, no burst
across 4 KiB, no header while a payload burst of its entry is open, and that
neither producer index passes the answered entries and records.

Campaign
--------

``make campaign`` runs 100,000 order frames (``CAMPAIGN_FRAMES``) with seed
``DV_SEED`` on all 64 sessions. Each session draws VLAN, timestamps and mode
at random, gets four
random templates and a receive quota of 6,144, 16,384 or 65,536 bytes, and
opens with an ISS that crosses 2^32 within its first 150 KB. A template is
FIX with ASCII quantity and price, or up to four binary and ASCII fields at
random offsets with an optional balance slot. About 3 % of field values are
out of range.

About 7 % of orders are aborted at random: 1.5 % by the ARM, 1.5 % by a
field beat and 4 % by a CTRL beat, before or after the commit. Before a CTRL
abort the link is let go idle, so that the start and the decision fall near
their idle-link edges. The CTRL beat is aimed at a random edge from the ARM to
12 edges past the decision, or at the start edge or the decision edge that a
speculative start three edges after the ARM would give. One order in 16 is
followed by a host segment of 1 to 1,400 bytes on a random session, and one
in 400 by the reload of a random template while its frames may still be
unacknowledged.

The campaign counts the aborts that fall before the start, on the start edge,
in the header, in the payload and on the decision edge, and fails if any of
the five is missing. Random aborts seldom land on the start edge or the
decision edge, and how many do depends on the simulator's random numbers, so
once every 200 orders we place an abort in one phase on purpose, taking the
five phases in turn. The order goes to a speculative session that has no
open order and no queued host segment, and whose window is certainly open.
Its template must put the decision at least 12 edges after the start word,
and every field must meet its deadline when the fields are sent on the edges
right after the ARM. The ARM waits, up to 2,000 edges, until the link is idle
and no host segment is queued. The abort is then placed as follows:

* before the start, on the ARM itself,
* on the start edge, on the beat three edges after the ARM, when the start
  word of a speculative order on an idle link leaves,
* in the header, three edges after the first start word seen after the ARM,
* in the payload and on the decision edge, one edge before the decision and
  on it, with the commit already in. The abort is aimed only once the
  frame's ports, IPv4 length and SEQ show that the frame is the order's own.

A host segment, retransmission or ACK can still take the link first. When
the scoreboard finds the abort in another phase than the one aimed at, the
campaign places it again on a new order, up to 8 orders a turn. The placed
aborts are about 0.5 % of the orders, and the reach check counts them with
the random ones.

The peer delays every segment toward the engine by 20 to 60 edges and the
engine's segments by 4 to 34, and drops 1 %, duplicates 2 % and reorders 3 %
in each direction. The timer tick is 32 cycles, so round trips are several
ticks long.

Receive direction
~~~~~~~~~~~~~~~~~

The peer sends data on every session: a message of 1 to 6,000 bytes (mostly
short) on a random session every 40 to 400 edges. It cuts messages to the
MSS that the engine offered, less the timestamp option, and sends only below
the right edge that the engine has shown, one byte short of it so that a
pure ACK at its SND.NXT always lies inside the engine's window. It keeps
everything unacknowledged and sends it all again from SND.UNA after a timeout
(3,000 edges, doubling up to 12,000) or three duplicate ACKs, because the
engine keeps no segment that arrives out of order. The receive ring has eight
entries. The host drains it every 30 to 500 edges, takes only some of the
entries in one poll out of four, returns the credit of each session once 1,460
bytes have gathered or at random, and in about one poll out of 60 stalls for
6,000 to 16,000 edges, long enough to fill the ring and the RX FIFO.

* Every receive entry is checked against what the peer sent on its session:
  flags 0, the SEQ of its first byte equal to the next byte expected, and
  every byte equal, so each byte reaches host memory exactly once and in
  order. At the end every byte the peer sent must be there.
* The right edge of every ACK (its ACK plus its window) must never move left
  and never pass IRS + 1 plus the quota plus the credit returned so far.
* The RX FIFO is bounded from above in the testbench: a segment with payload
  holds its slot and rows until the host has seen its last byte, and one
  without payload holds its slot for 40 edges. A segment that arrives while
  the bound leaves fewer than 2 slots or 8 rows may have been dropped. The
  ``RX_FIFO_FULL`` counter at the end may not exceed the number of such
  segments, and at least one stall must raise it.

Send and congestion windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every 100 edges the peer may close its window on a session (to 0, 128 or
256 bytes with its scale of 7) for 2,000 to 6,000 edges, at most two sessions
at once. The model follows SND.UNA, SND.WND and cwnd as the engine may hold
them. A pure ACK whose SEQ is at or above every payload delivered before it,
that arrived while the FIFO bound left room, is taken for certain 40 edges
after its last byte. Any other frame may or may not be taken, so SND.WND is
kept as the smallest and largest window it may hold, and SND.UNA as the last
ACK certainly taken and the highest possibly taken. SND.NXT is the model's.
cwnd starts at the initial window of RFC 5681 for SMSS, the effective send
MSS, and is bounded below by one SMSS once a retransmission, a closed window or a frame that may have
been lost has been seen, and above by RFC 5681 growth on every ACK that may
have advanced SND.UNA and by ssthresh plus the duplicates after a loss. These
checks run:

* Every order frame that ends good must have met a usable window,
  min(SND.WND, cwnd) - (SND.NXT - SND.UNA), of at least its template length
  at its start with the largest window and ACK that the engine may have held.
* The campaign arms a session whose oldest order waits for its window once it
  is certain: the commit is in, no abort or range failure, every older order
  of any session has left the wire 250 edges before (orders of different
  sessions start oldest first), and the largest window the engine may have
  held since the ARM, or may still take from frames on their way, is below the
  template length. Such an ARM must end ``REJ_WAITING``. The count is
  reported and must not be 0.
* A speculative order is armed without its commit on a closed session. When
  its turn has passed with the window certainly short, the window opens, and
  the commit follows 400 edges later. The order must start after its commit
  and end ``SENT``. At least one must be checked.
* After the run, with every window open, SND.UNA must equal SND.NXT, SND.WND
  the peer's window and cwnd must lie within the model's bounds, for every
  session. Before these reads the peer stops dropping frames and sends one
  more ACK on every session, because the window update that ends a squeeze
  may have been the session's last frame and may have been dropped.
* The model also keeps the order reserve. Blocks of an open order, and of a
  sent one until 1,000 edges after an ACK certainly covered it, count as
  held, and the campaign holds an ARM while it could find fewer than 48
  blocks left, because the model cannot tell when the engine frees them.

Throttled sessions
~~~~~~~~~~~~~~~~~~

One session in four (those with an index of 1 modulo 4) has its
message-rate throttle on, with ``THR_TICK_CYCLES`` of 64, a burst of 1 to 3
(of 4 to 40 with a chance of four in ten) and a period of 8 to 80. Every second
of them (index 1 modulo 8) also has ``THR_HOST`` and a period of 40 to 120.
The registers are written before the open, so the open loads each bucket.
Placed aborts and fall backs avoid throttled sessions, because a refused ARM
would not build their case.

Every ARM of a throttled session without ``THR_HOST`` is judged by the model
as in the directed tests, and at the end its ``SENT`` count must equal the
tokens that the model spent and its ``REJ_THROTTLED`` count the ARMs that the
model refused, and ``THR_TOKENS`` is read against the model.

A host segment's preparation is not seen at the ports. A segment of a
``THR_HOST`` session is posted to the model as taken somewhere from the edge
after its doorbell's response to the edge before its start word, and the
model is kept behind the doorbell until that start word has been seen. In
the campaign such segments often wait for tokens, several at a time, while
the refills alternate between the free count and the host credit, so the
state of the session can lie outside both ends of those windows. The ARMs of
``THR_HOST`` sessions are therefore not judged one by one. Instead, the good
frames with new data of such a session, orders and first transmissions of
host segments alike, may at no start word outnumber its burst plus the
refill visits made by then, and ``THR_TOKENS`` may not exceed the burst.
Counter 5 of every session must equal its ``REJ_THROTTLED`` statuses, and no
session without a throttle may get one.

=====================================================  ==========  ==========  ==========
count (test-top-campaign-short on fb03bbb)             seed 1      seed 2      seed 3
=====================================================  ==========  ==========  ==========
ARMs issued                                            4,096       3,897       4,185
``REJ_THROTTLED``, all throttled sessions              353         172         360
ARMs judged by the model (sessions without THR_HOST)   3,311       3,162       3,353
of which refused                                       77          63          140
mismatches and undetermined ARMs                       0           0           0
ARMs of ``THR_HOST`` sessions not judged               510         452         459
host segments of ``THR_HOST`` sessions                 23          34          29
frames of ``THR_HOST`` sessions within the bound       229         319         236
=====================================================  ==========  ==========  ==========

We ran ``make campaign`` with seed 1 on ``ca06297``. It checked 100,004
order frames with no checksum, length, decimal or stream error and 13,096
``REJ_THROTTLED`` statuses. The model judged 112,657 ARMs of the sessions
without ``THR_HOST`` and found two that differ, one each on sessions 29 and
37, both with a burst of 1: the early spend of that RTL, so the run fails.
The other six throttled sessions without ``THR_HOST`` match in every ARM and
count. 6,615 frames of ``THR_HOST`` sessions were within their bound, and
16,481 ARMs of those sessions were not judged.

Transmit checks
~~~~~~~~~~~~~~~

* every frame against the model, as in every test,
* the peer's byte stream against the committed bytes of each session, every
  2,000 frames up to 32 KiB behind the peer's RCV.NXT and in full at the end,
* every RTT sample against the model's estimator, through SRTT and RTO read
  after the sample. The edges seen by the testbench are a few cycles off
  those inside the engine, so a sample may be R0 - 2 to R0 + 2 ticks, new
  data that ends while the last sample may still be on its way in may or may
  not be timed, and a timeout may have cancelled a timing where no ACK moved
  for the minimum RTO at some point after the timing started. Such a timing
  may run until the ACK reaches the engine, so new data that ends before then
  may or may not be timed. A peer frame that the engine may not have taken
  both samples and does not. The model keeps every such hypothesis and a
  read must match one. A session whose hypotheses pass 256 is no longer
  followed and its samples since the last read are not counted. It is seeded
  again from SRTT and RTO once the number of a certain ACK is at or above
  SND.NXT, 300 edges after that ACK reached the engine, and no new data has
  ended up to the second of the two reads, with S as read and every V that
  gives the RTO read,
* the summary-full counter at the end, which must be zero, because the
  models take a bare ACK that found room in the RX FIFO as taken,
* the engine's retransmit counters, read over AXI4-Lite, against the data
  segments that tshark flags as retransmitted in the pcap.

The campaign passes with zero checksum, length and decimal errors against
the model and zero stream mismatches. The first differing byte of a frame
decides which of the three counts it goes to. At the end the six counters of
every session must equal the model's.
``test-top-campaign-short`` is the same with 3,000 frames and runs in CI
(45 to 70 seconds in the simulator, tshark included, before the throttled
sessions, and 28 to 89 seconds with them with seeds 1 to 3 on ``007544c``
and ``fb03bbb``, on a machine shared with other runs, in about the same
processor time).

We ran ``make test-top-campaign-short`` on ``6dea4d3`` with seeds 1, 2 and 3
in the simulator, and all three pass. Under Verilator we ran the same target
with ``COVERAGE=1`` and seeds 1, 2 and 3 in the model of all top-level groups,
which ``make coverage`` builds, and all three pass (32 to 37 minutes each on
a shared machine). With the placed aborts turned off in a copy, seed 1 fails
the reach check in that model as it did before, with 236 random aborts and
none on the decision edge.

==================================================  ==========  ==========  ==========
count (test-top-campaign-short)                     seed 1      seed 2      seed 3
==================================================  ==========  ==========  ==========
order frames checked                                3,003       3,004       3,004
ARMs issued                                         3,633       3,764       3,550
``SENT``                                            2,992       2,997       2,996
``ABORTED``                                         246         245         258
``LATE_MISS``                                       10          21          14
``RANGE``                                           221         249         191
``REJ_WAITING``                                     164         252         91
``PROTOCOL``                                        203         264         203
other status codes                                  0           0           0
aborts placed, before the start (landed)            4 (4)       4 (4)       4 (4)
aborts placed, on the start edge (landed)           4 (4)       5 (4)       5 (4)
aborts placed, in the header (landed)               4 (4)       4 (4)       4 (4)
aborts placed, in the payload (landed)              3 (3)       4 (4)       3 (3)
aborts placed, on the decision edge (landed)        3 (3)       3 (3)       3 (3)
aborts in all, before the start                     179         184         202
aborts in all, on the start edge                    9           10          7
aborts in all, in the header                        17          20          13
aborts in all, in the payload                       32          25          29
aborts in all, on the decision edge                 8           6           6
bytes, engine to peer (compared)                    513,149     507,980     548,353
bytes, peer to host memory                          255,266     275,540     274,875
receive entries                                     584         614         609
ring wraps                                          73          76          76
host stalls (with ``RX_FIFO_FULL`` rising)          5 (3)       3 (3)       7 (6)
segments dropped for a full RX FIFO                 90          20          207
peer segments sent again (after timeouts)           133 (99)    89 (56)     244 (185)
engine retransmissions (counters, tshark)           73, 73      38, 38      57, 57
speculative orders seen to fall back                4           6           2
RTT samples predicted, confirmed                    1,741,      1,865,      1,134,
                                                    1,719       1,815       1,107
sessions seeded again from SRTT and RTO             143         213         181
==================================================  ==========  ==========  ==========

==================================================  ==========  ==========  ==========
count (test-top-campaign-short, Verilator)          seed 1      seed 2      seed 3
==================================================  ==========  ==========  ==========
order frames checked                                3,004       3,003       3,003
ARMs issued                                         3,587       3,736       3,670
checksum, length, decimal and stream errors         0           0           0
aborts placed, before the start (landed)            4 (4)       4 (4)       4 (4)
aborts placed, on the start edge (landed)           7 (4)       5 (4)       5 (4)
aborts placed, in the header (landed)               4 (4)       4 (4)       4 (4)
aborts placed, in the payload (landed)              3 (3)       4 (4)       3 (3)
aborts placed, on the decision edge (landed)        3 (3)       3 (3)       3 (3)
aborts in all, before the start                     177         164         169
aborts in all, on the start edge                    6           9           5
aborts in all, in the header                        13          19          17
aborts in all, in the payload                       24          23          20
aborts in all, on the decision edge                 6           4           8
bytes, peer to host memory                          355,370     250,545     299,882
engine retransmissions (counters, tshark)           182, 182    55, 55      84, 84
==================================================  ==========  ==========  ==========

We ran ``make campaign`` with seed 1 on ``6dea4d3`` (28 minutes), and it
passes. It checked 100,004 order frames with no checksum, length, decimal or
stream error, compared 17,481,537 committed bytes with the peer's stream and
found the peer's 10,264,305 bytes in host memory. The 2,325 retransmissions
that tshark flags equal the engine's counters. Of 122,606 ARMs, 671 carried
placed aborts in 613 turns, and every turn landed in its phase. The start
edge took 181 orders for its 123 turns, and each other phase took one order
a turn. In all, 6,119 aborts fell before the start, 235 on the start edge,
539 in the header, 841 in the payload and 251 on the decision edge. Seeds 2
and 3 were not run on this version.

Cover points
------------

The cover groups sit in ``tb_top``. The order and field groups are sampled
from the scoreboard's outcomes, and the status group from every status beat.
Verilator records each bin, the bins of crosses included, and ``make coverage``
merges them over the unit tests and the chosen top-level tests and lists them
one by one. The chosen tests reach every bin that the whole suite reaches
(Coverage, Chosen top-level tests). A bin that no test hits fails the coverage
target and is listed in the known issues.

=============  ========================================================================
group          points
=============  ========================================================================
order          outcome code, mode, start lane, VLAN, timestamps, balance slot, FIX,
               abort phase, mode x outcome, lane x VLAN x timestamps
field          kind, width, slip against the deadline (early, on the edge, one late),
               kind x slip, start lane x slip
status         every rejection code and ``PROTOCOL``
=============  ========================================================================

Two bins are reached by tests written for them. A speculative order that ends
``SESSION_RESET`` (mode x outcome) comes from ``test-top-spec-session-reset``,
and ``REJ_BLOCKS`` from ``test-top-order-reserve-full``, because no other
test resets a speculative session with an order open or runs the order
reserve dry.

Unit tests
----------

Each unit test is a make target ``test-<unit>`` in ``dv/unit/<unit>/test.mk``
and checks its unit against a reference written in its own testbench. These
rows cover the RFC 6528 ISS, the whole-MAC commit, the receive window, data
on a SYN, the trace buffer's reads beside the writer and the scheduler's
holdoff.

======================  ===========================================================================
target                  checks
======================  ===========================================================================
test-iss_hash           the vector of the SipHash paper ("SipHash: a fast short-input PRF",
                        appendix A: key 00..0f, message 00..0e, a129ca6149be45e5) on a 15-byte
                        instance, then about 900 random keys and 12-byte messages against a
                        SipHash-2-4 written in the testbench from section 2 of the paper, back
                        to back and with gaps, under result backpressure, with reset in
                        mid-hash and a request on the first edge after it. Every result must
                        come exactly 17 edges after its request
test-tcp_engine         F of every hashed ISS against the testbench SipHash of ``LOCAL_IP``, the
                        ports, the peer IP and ``ISS_KEY``, and M within the timer ticks divided
                        by four from the request to the check: active and passive opens, a new
                        key and local IP, ``ARG`` with bit 16, a tuple changed after ``LISTEN``
                        and a refused second ``LISTEN`` that must leave F alone, a return to
                        LISTEN that keeps F and moves M, 40 random opens beside receive traffic
                        of another session, and reset at eight points of a hash. A hashed open
                        must not be answered before 17 edges
test-timers             ``iss_clock`` equals the reference tick count divided by four on every
                        edge, with reset
test-axil_regs          ``LOCAL_MAC`` low words staged and committed with the high word under
                        random strobes, reads of the MAC in force, a high word alone, the
                        ``ISS_KEY`` registers written under strobes, read as 0 with ``OKAY`` and
                        seen on ``cfg_iss_key``, and a monitor that lets ``cfg_local_mac``
                        change only on the edge of a high-word write's response. ``rst`` and
                        ``rst_bus`` on every phase of a read and of a write (address or data
                        alone taken, both taken, in service at a region or due from the global
                        region, response waiting with its ready low), to the global, command,
                        DMA and session regions, with the response edge, answer and register
                        outcome that Interface (Register port across resets) gives. A read and
                        a write open together, ``rst`` while the port waits for a region after
                        ``rst_bus``, the access of the other kind taken on the first edge after
                        each reset, and 90 resets of either kind or both in mid-traffic. Two
                        ``rst_bus`` pulses inside one open's hold, with a credit return that
                        must reach the region on the second edge after the open's answer and
                        get its own answer, ``rst`` ending that wait with a read taken (refused
                        on the second edge after ``rst``), and a read response taken on the
                        first edge of ``rst_bus``. The checker requires every region answer to
                        be owed to that region. ``THR_TICK_CYCLES`` is written at 0, 63, 64 and
                        65,535, with bits above 15 set, and with strobes that merge a valid word
                        into a field below 64 and an invalid byte into a valid field. A refused
                        write must get ``SLVERR`` and change nothing, and a monitor lets
                        ``cfg_thr_tick_cycles`` change only on the edge on which the response of
                        its write rises
test-hdr_write          a low MAC word written alone leaves the first words of a frame unchanged,
                        and the high-word write brings both words (or the low word in force
                        with the high word alone) from the edge that the interface gives, for
                        ``LOCAL_MAC`` and an ARP entry, with the frame's start word placed on
                        that edge and on the edge before
test-session_table      the same staging for the ARP entries, a reply that keeps a staged word
                        (placed two edges and one edge before, on, one and four edges after the
                        low word's edge, and one edge before, on and after the high word's
                        edge), reset that discards it, every entry's MAC and valid bit against
                        an edge-by-edge reference of the ARP cache with replies beside random
                        writes, the tuple port against the shadow registers, and a monitor that
                        lets an entry's MAC change only with a high-word write of that entry or
                        a reply. ``HOST_SEGMENTS`` and ``HOST_BYTES`` against a model of the
                        counting rule: kept segments, a read error on a middle and on the last
                        beat, a segment cut before its last beat, refused and accepted active
                        and passive opens, other commands, the 32-bit wrap and ``rst``. The
                        ``THR_*`` registers against a model of the throttle's read-back, written
                        in all eleven TCP states, at both ends of their ranges and past them, and
                        with strobes that merge a valid word into a field of 0. Every valid write
                        must reach the throttle once, with its session, select and field, on the
                        edge before the one that samples the answer, and a refused one not at
                        all. Every accepted open must give one open pulse for its session on the
                        edge after its answer, with the session's host counts 0 after that edge
test-instr              records, counters and trace captures under four tags of orders. The
                        throttled ARMs (status 14) count in counter 5 and other refusals in none.
                        300 counter reads run while an order event is taken on every cycle that
                        ``ins_evt_hold`` leaves free. Each must be answered within 4 edges of
                        the edge that samples its request, and count every event taken six
                        edges before it and none taken after its answer. The hold must follow
                        a counter read request by one edge and never last two cycles, and at
                        least one hold must find an event presented, which the unit must take
                        on the next cycle only. Between opens, ``ord_open_req`` or
                        ``rtb_rsv_ok`` is high alone, which must open no context
test-rx_fifo            a bus reset of the empty FIFO and, three times each, in four phases of
                        an entry: four or more entries awaiting their header answers between
                        entries, beats of an entry taken with two or more awaiting, on the edge
                        of an answer, and an answer counted behind a discarded segment. Every
                        entry not answered must come again whole and in order, and none that
                        was answered, against the testbench's model of the DMA
test-tcp_engine         The session engine against a TCP state model in the testbench. The window
                        cases are an unscaled session (window kept at R.adv until a credit brings R
                        - R.adv to the MSS, one byte short and exactly on it, order frames moving
                        R.adv), a full buffer with the 536 default MSS and then quota / 2 as the
                        threshold, and a scale of 7 with a field that rounds down. The SYN cases
                        are a SYN-ACK with 300 bytes committed from IRS + 1 and covered by the
                        handshake ACK, a SYN-ACK cut to a quota of 120, one with a bad ACK, and
                        SYNs without ACK in LISTEN and at a simultaneous open, neither committed.
                        A SYN-ACK with FIN must end in CLOSE-WAIT with RCV.NXT = IRS + 2, or IRS +
                        102 with 100 bytes across the receive wrap, and a handshake ACK over the
                        FIN. Cut to the quota, or with a bad ACK, it must leave the FIN untaken.
                        Segments queued behind the RST that closes their session must each bring
                        one reply request with the segment's fields and the session's tuple,
                        except the one with RST, also beside 24 hashed opens of another session
                        that share the tuple port.
                        Four sessions with random quota, MSS and scale take summaries, transmit
                        events and credits back to back, and the builder's view port is compared on
                        every cycle with the pairs of RCV.NXT and window that the model held. The
                        engine is reset in mid-traffic. The bound checker asserts that R.adv never
                        moves left within a connection and that a field kept at R.adv shows no less
                        than R.adv less the rounding.
test-instr_trace        6,000 reads at random, most of them one to four entries behind the writer
                        while events arrive on 70% of the edges, then directed reads with the
                        events stopped: the held even entry, also on the edge that captures its
                        pair, both halves of a pair waiting for its RAM write and another entry
                        read on that edge, the deferred pair read back, a waiting pair with a
                        capture on the read edge, and an even and an odd entry overwritten on the
                        read edge. Every value comes from the testbench's reference of the
                        buffer, and each directed read must reach exactly the cases it aims at
test-order_path         the throttle of a conservative session with burst 3: four ARMs on
                        consecutive edges, the fourth ``REJ_THROTTLED`` with its status on its
                        check edge plus 2, and a throttled ARM that takes no order block.
                        ``ABORTED``, ``LATE_MISS``, ``RANGE``, four orders cut by one session reset
                        and an abort on the wire each return their tokens, ``SENT`` spends one, and
                        ARMs that end on their check edge (an abort or commit on the ARM, an
                        invalid template, an abort beat on the check edge) take none. The token
                        of a range failure is refused to an ARM accepted on the edge of the
                        failure and taken by an ARM on the failed order's tag accepted on the next
                        edge. The free count is read after each step and must equal the count that the token rules
                        give, also after a session open, after ``THR_EN`` is written with an order
                        open that holds no token and with one that holds one, after host takes,
                        returns and spends at order control's ports, and with refills every tick
                        while two orders hold the whole burst. ``thr_host_ok`` must fall on the
                        check edge of an ARM of the session. A throttled speculative session keeps
                        arm to start word at 3 edges. The event hold is raised at random for at
                        most one cycle in two through the whole test, and the final events must
                        still match the status beats one for one and in order
test-tx_sched           a host segment of a throttled session with its window open and nothing in
                        flight waits without a token while another session's segment goes. It must
                        not be prepared or raise ``MST_TXE_BLOCKED``, and it is sent once a token
                        comes. A prepared host frame cancelled by a closing window and a dropped
                        lookup must each return their token, a start must spend it, and ARM checks
                        of the session on every second edge must hold the preparation back. The
                        testbench's throttle model fails a take where ``thr_host_ok`` is low or a
                        second hold, and random traffic runs with throttles, tokens and ARM checks
                        on eight sessions
test-tx_sched-requeue   a retransmit request and an ACK request withdrawn while their 40-word
                        frame is sent and raised again before its transmit event. Each raise must
                        get exactly one frame, the second prepared before the first frame's event,
                        and no third frame may be prepared. The second raise is then swept over
                        17 edges around the first frame's event with the link held until that
                        event, so the event meets the second frame started, prepared, being issued
                        or not yet raised. The case runs in its own target, apart from
                        ``test-tx_sched``
test-order_throttle     chk_throttled, every host_ok bit and the read-back on every edge against a
                        model of the token rules in the testbench, written from the specification.
                        Random ARM checks and takes, order ends alone and four at once with and
                        without SENT, host frames taken, returned and spent, configuration writes
                        and opens are driven with every change able to meet the others on one edge,
                        at THR_TICK_CYCLES 64 with periods of 1 to 3 ticks, at 391, and with the
                        tick register changed in traffic. One phase lines ARMs and writes up with
                        the scan's visit of a session, and ends up with the edge before it, so
                        that their tokens come back on the visit. The stand-in of order control
                        frees a tag on the edge after its order's end. Directed cases: an ARM on
                        the edge after the last take is refused and one on the edge after a
                        refill accepted, two and four returns on one edge, a burst lowered below
                        four holds and on the edge of a take, unmarked orders across an enable, a
                        host segment that meets an ARM on the last token, a returned token
                        refused to the check on its return edge and taken on the next edge by an
                        ARM on the same tag, and a refill lost on the spend edge of an order that
                        held the whole burst. Reset in traffic and a check on the
                        first edge after it. The run fails if any kind of event, such as refills to
                        the credit or drops over the burst, is seen too rarely. The ``-random``
                        targets start from a random state
test-mac_rx             an error character at every byte of a minimum frame, in both start lanes,
                        must give a bad frame of the full length, and a frame without a terminate
                        must end bad at the next idle, other control character or start
test-tx_sched           a cancel decided while the builder was ready, whose ready the sequence hold
                        masks in the cancel cycle, must pass the cancel property. A host segment
                        short of a nonzero window must be reported again after every window update
                        of its session, and never without one
test-frame_builder      a cancel in the cycle in which an order start of the same session masks the
                        ready, for control, retransmit and host frames in both lanes. The builder
                        must become idle and unpin the segment on that cycle
test-order_path         an order short of a nonzero window is reported again after every window
                        update of its session, conservative and speculative with the commit on the
                        ARM, committed late, and not yet committed at the update
test-session_table      an MSS field of 0 reaches the builder and engine ports as 536, at the reset
                        value and after a write, while the register reads 0
test-tcp_engine         the initial cwnd for MSS 9,000 against 8,960 without timestamps (4,380),
                        1,460 with timestamps (4,344) and 0 with timestamps on a passive open
                        (2,096). Slow start grows by one SMSS, and fast retransmit and the timeout
                        use SMSS
test-instr              an ARM that a session reset ends at its check gets one order record with
                        its own arm time, on every tag, with and without a later ARM that opens its
                        context while the abort waits in the queue
======================  ===========================================================================

The DMA driver of ``test-rtx_buf`` behaves as the DMA does under either
reset. It drops the segment in progress on the first edge with ``rst`` or
``rst_bus`` high, also in the idle cycles between beats, and counts those
edges rather than sampling the resets on the falling edges on which the test
drives them. A monitor in the testbench fails the test if a payload beat is
offered while no header has been taken since the last reset edge.

Self-tests
----------

These run without the RTL and must always pass.

=======================  ===================================================================
target                   checks
=======================  ===================================================================
test-model-selftest      RFC 1071 example, CRC-32 check value, sequence comparison across the
                         wrap, RTT vectors worked by hand, 64 frames against scapy, 218 ASCII
                         conversions against Python, FIX BodyLength and CheckSum, balance slot
                         sum over 500 random templates, deadline and outcome rules, a FIX
                         field missed before the start, reset replies, the reply limiter and
                         the effective send MSS worked by hand, the SipHash paper's vector,
                         the ISS clock, the receive window rule and data on a SYN worked by
                         hand
test-bfm-selftest        two PCS models back to back (both lanes, /E/, bad FCS, missing /T/),
                         the peer against model-built frames (handshake across the wrap, ACKs,
                         retransmission compare, loss, window, duplication, RST), AXI memory
                         bursts, AXI-Lite against a small register file, strategy beats under
                         a ready pattern, the scoreboard on model-built order frames (good,
                         aborted, corrupted), pcap checked by tshark
test-cases-current       the committed scapy cases match what the generator writes
Verilator runs           ``make coverage`` runs the first two under Verilator as well, with
                         the same checks, so the model and the BFMs are known to behave
                         alike in both simulators
=======================  ===================================================================

The scapy cases are generated by ``dv/tests/cases/gen_cases.py``, and the
segments of the receive-side protocol tests (unmatched segments, passive
SYNs, one frame per parser verdict, a SYN with payload and an ARP reply that
moves the peer's MAC) by ``gen_protocol_cases.py`` beside it.
tshark and scapy must be installed, and a missing tshark fails the pcap check.

Measured targets
----------------

The figures below come from seed 1 in the default build.

==========================================  ==========================  ==============================
target                                      value                       measured
==========================================  ==========================  ==============================
arm to start word, speculative, idle link   3 edges or fewer            3 edges (latency-targets)
commit to start word, conservative          8 edges or fewer            2 edges (latency-targets)
sustained orders on one session             one per 10.5 words, no arm  10.50 edges per order over 200
                                            lost                        orders, no arm lost
                                                                        (sustained-rate)
the same three with the throttle on and a    unchanged                   3 edges, 2 edges
token always free                                                       (latency-targets-throttled),
                                                                        10.50 edges per order over 200
                                                                        orders, no arm lost
                                                                        (sustained-rate-throttled)
the same beside queued host segments        no arm lost. The rate       no arm lost. 46.77 edges per
                                            target is for an idle link  order and 15.22 Gb/s of host
                                                                        payload with STARVE_LIMIT 16,
                                                                        48.71 and 15.59 Gb/s with 0,
                                                                        seed 1 on 9fe9cc8
                                                                        (host-sustained)
checksum, length and decimal errors         0 in 100,000 frames         0 in 100,004 order frames with
                                                                        seed 1 and with seed 2
                                                                        (campaign)
order records at one per 10.5 cycles        every record kept up to a   no record lost up to 640 cycles,
                                            625-cycle write round trip  94 of 2,000 lost at 700
                                            (specification)             (dma-order-rate)
RTT estimator bit-exact to the model        every sample                3,084 of 3,084 samples in the
                                                                        slice (campaign-short), 102,858
                                                                        and 102,903 in the seed 1 and 2
                                                                        runs (campaign)
==========================================  ==========================  ==============================

The full campaign was run five times with the checks above. No run found a
checksum, length or decimal error in the frames it reached. The two runs that
stopped hit an order frame aborted on its first word while the copy of the
order before it was still being written, which gave that copy the next
order's sequence number (design review, "Found in verification"). The
scoreboard flagged exactly the sessions hit. With the retransmit buffer
fixed, both seeds run to the end.

==========  ==============  =====================================================================
seed        frames reached  outcome
==========  ==============  =====================================================================
1           100,004         passed every check but the RTT one, whose register reads could
                            straddle a new sample. That testbench fault was fixed afterwards.
                            1,480 retransmissions by the engine's counters and by tshark,
                            98,391 of 102,922 RTT samples confirmed, 6 unmatched
1           70,428          final testbench. Stopped by a frame of new data with another
                            session's sequence number (known issues). 72,396 of 72,396 RTT
                            samples confirmed. Aborts before the start 4,100, on the start
                            edge 111, in the header 289, in the payload 419, on the decision
                            edge 144
2           34,898          fixed RTT reads, before the counter check and the aimed aborts.
                            Stopped by the same fault. 35,819 of 35,819 RTT samples confirmed
1           100,004         final testbench, retransmit buffer fixed. Passed. 1,446
                            retransmissions by the engine's counters and by tshark, 102,858 of
                            102,858 RTT samples confirmed, 152 aborts on the start edge
2           100,004         the same. Passed. 1,501 retransmissions by both, 102,903 of
                            102,903 RTT samples confirmed, 127 aborts on the start edge
==========  ==============  =====================================================================

Status
------

With the RFC 6528 ISS, the whole-MAC commit and the receive window,
``make test`` runs 117 targets (unit tests, top-level tests, the model and BFM
self-tests, the check that the committed scapy cases are current and the
self-tests under Verilator). With seed 1, 115 pass with every unit checker
bound into the top-level testbench. The other two are the failing tests of
the known issues, ``test-top-header-after-write`` and ``test-top-host-c2h``,
whose testbench expectations still follow the specification before these
changes.

``make campaign`` passes with seed 1 (100,002 order frames) and seed 2
(100,004 order frames) on the final RTL: no checksum, length, decimal or
stream error, every RTT sample confirmed against the model (103,773 and
103,826), and tshark flags exactly as many retransmissions with data as the
engine's counters give (1,486 and 1,520). At that time the campaign armed a
session only while no order of it waited to start, because its model did not
yet follow the send and congestion windows that decide ``REJ_WAITING``.
Before that rule, both seeds stopped on an ARM that the engine rejected with
``REJ_WAITING`` (seed 1 after 73,424 order frames, seed 2 on edge 1,803,034).
The campaign now follows the windows and checks ``REJ_WAITING`` itself (see
Campaign above).

After the RFC 6528 ISS and the whole-MAC commit, ``make test`` has 117
targets. On that RTL we ran the unit tests in the table above (also under
Verilator), the four ``test-top_smoke`` targets and ``test-top-open-close``,
``test-top-open-close-scapy``, ``test-top-order-conservative``,
``test-top-syn-rcvd-listen``, ``test-top-rx-replies``,
``test-top-reset-core`` and ``test-top-header-after-write``. All passed but
``test-top-header-after-write``, which wrote only the low word of a MAC. The
test now stages the low word and commits it with the high word.

With the ISS, the whole-MAC commit, the receive window, data on a SYN and
the eight-burst DMA together, we ran every ``test-top-*`` target with seed 1
(70 targets, the model and BFM self-tests and the scapy case check
included), and all 70 pass. Before the receive window RTL was merged,
``test-top-rx-silly-window``, ``test-top-syn-data`` and
``test-top-host-c2h`` failed on the engine without it, each on the rule that
it checks. The unit tests, the full campaign and coverage were not run on
these changes by us.

=================================  ==========================================  ==================================
target                             figure                                      result
=================================  ==========================================  ==================================
``test-top-event-ring-slow-300``   order records kept at a write latency of    400 of 400, 0 dropped, at most 4
                                   300 edges, 400 orders at one per 10.5       write bursts open
                                   edges
``test-top-event-ring-slow-540``   the same at 540 edges                       400 of 400, 0 dropped, at most 7
                                                                               bursts open
``test-top-event-ring-slow-1000``  the same at 1,000 edges                     271 of 400, 129 dropped and
                                                                               counted, at most 8 bursts open
=================================  ==========================================  ==================================

``test-top-retx-ack-race`` and ``test-top-retx-ack-host`` were also run on the
retransmit buffer as it was before each frame kept its own pin, and pass
there as well, so the lost-pin hazard is shown only by the unit test.

After the staged MAC word rule and the DMA's drop of a cut entry's beats
were merged, we ran ``test-top-host-rx-bus-reset``,
``test-top-host-rx-bus-reset-ring-off``, ``test-top-header-after-write``,
``test-top-host-reset-bus``, ``test-top-host-c2h`` and ``test-top-open-close``
with seed 1, and ``test-top-host-rx-bus-reset``,
``test-top-event-ring-slow-300`` and ``test-top-host-axi-error`` with seed 2.
All pass. ``test-top-host-rx-bus-reset`` checked 88 entries, and each of its
eight cuts lost exactly one entry. Before the two merges,
``test-top-host-rx-bus-reset`` failed on every cut inside the payload, where
the next entry held the rest of the cut entry under its header, and
``test-top-header-after-write`` failed on frames that carried the host's high
MAC word over the reply's low word. The other targets were not run on these
changes by us.

We ran ``test-top-spec-session-reset`` and ``test-top-order-reserve-full``
with seed 1 in the simulator and again under Verilator with ``COVERAGE=1``,
and with seed 2 in the simulator. Both pass in every run. In the first, the host abort was written one edge after
the start word of the cut frame and answered 8 edges later, 30 edges before
its good decision was due. In the second, all 170 host segments were placed
before any ACK, and 3 ARMs were refused with ``REJ_BLOCKS``.
``test-top-status-fifo`` and ``test-top-host-blocks`` were run again on the
scoreboard that follows the order reserve.

``test-top-host-rx-bus-reset`` and ``test-top-host-rx-bus-reset-ring-off``
were rewritten to expect no lost receive entry, and
``test-top-host-segments-bus-reset``, ``test-top-ring-base-align``,
``test-top-syn-ack-fin`` and ``test-top-segment-behind-rst`` were added. We
ran all six with seed 1 on the RTL before these rules were built, and each
fails on the rule that it checks. The receive tests lost one to three
entries at every cut inside an entry (the ring-off variant only in its
rounds with bursts open), the host segment registers answered ``SLVERR``,
misaligned base writes were answered ``OKAY`` and kept their low bits, the
handshake ACK did not cover the FIN, and a segment whose summary waited
while a host abort closed its session got no reset. Back to back behind an
RST, a minimum frame always found its session already CLOSED at its
verdict, so only the host abort sweep reaches a waiting summary on that RTL.

``test-top-rx-entries-bus-reset``, ``test-top-host-descriptors-bus-reset``
and ``test-top-dma-register-bus-reset`` were added for ``RX_ENTRIES``,
``HOST_DESCRIPTORS``, the count of a segment whose session is reset while it
is read, and register accesses in rst_bus. We ran the three with seed 1 on
the RTL before these rules were built, and each fails on the rule that it
checks:

* ``RX_ENTRIES`` and ``HOST_DESCRIPTORS`` answer ``SLVERR``. With the count
  read as 0, the receive test lost the entry that was answered just before
  each reset one to four edges after a header's response (4 entries). The
  reset on the response's own edge and the cuts inside an entry lost none.
* The segment of session 1 that was read while the session was aborted and
  opened again was counted in the new open's ``HOST_SEGMENTS`` and
  ``HOST_BYTES`` (1 and 1,400, where 0 is expected). The peer's streams and
  the completion statuses matched the model.
* The first DMA register read that was waiting for the DMA when rst_bus rose
  was never answered, and the register port took no access after it.
  Accesses to the global and ARP regions in rst_bus and to the DMA region on
  the first edge after it were answered normally.

``test-top-regs-rst-core`` and ``test-top-regs-rst-bus`` were added, and
``test-top-dma-register-bus-reset`` was changed, for the register port rules
across ``rst`` and ``rst_bus`` in the interface document (Register port
across resets). The DMA register test expected ``SLVERR`` for a DMA access
taken in or just before ``rst_bus`` and service for the other regions in
``rst_bus``. It now expects the port to take nothing in ``rst_bus``, an
access taken before it to end without a response, and one offered in it to
be dropped by the master's reset and served when offered again. We ran the
three with seed 1 on the RTL before the rule was built, and each fails:

* With ``rst``, none of the 25 accesses that ``rst`` met got a response (a
  write whose other part came after ``rst`` included), and each of the 12
  responses that were valid when ``rst`` rose was dropped.
  ``test-top-regs-rst-core`` counted 61 errors.
* With ``rst_bus``, the port kept its readies high in the reset, answered
  accesses that the master had dropped, and made writes that had not
  started. ``test-top-regs-rst-bus`` counted 89 errors.
* In the DMA register test, a global read offered in ``rst_bus`` was taken
  and answered after the master had dropped it, and the port took no access
  after that response. The run stopped after 64 register timeouts.

On the RTL with the rule, all three pass (``test-top-regs-rst-core`` in
13.5 s, with 104 of its 144 responses checked for their edge,
``test-top-regs-rst-bus`` in 13.0 s, 64 of 106). The response edge of the
receive region is not given by the interface, so the others are checked for
their value only. ``make test`` on that RTL passed 230 of 233 targets. The
three seeds of ``test-hdr_write`` failed because their testbench never
asserted ``rst_bus``, which now resets the port's handshake. With
``rst_bus`` asserted at power-on they pass.

The message-rate throttle unit was added with its unit test, checker and
proof, and the block does not use it yet. On its RTL we ran the four
``test-order_throttle`` targets, ``test-order_path`` and
``test-top-order-conservative`` with the new checker bound, and all pass.
``test-order_throttle`` also passes under Verilator (``COVERAGE=1``), where
it reaches 89 of 89 lines and 65 of 65 branches of the unit and all 6 cover
points of its checker. We ran 22 one-line edits of copies of the unit
against ``test-order_throttle`` with seeds 1 and 2. Twenty failed both
times. The two that passed are equivalent to the unit: one picks between two
equal values, and the other changes ``zero_reg`` only on an edge on which a
registered take of the session makes the check refuse anyway. The other
targets were not run on this change by us.

The throttle now spends or returns an order's token on the edge after the
order ends, and its ``THR_BURST`` clamp forms the written session's count
from that session's registers. On that RTL (``a6a9dbd``) the four
``test-order_throttle`` targets and the six ``test-order_path`` targets
pass. ``test-order_throttle`` also passes under Verilator (``COVERAGE=1``),
where it reaches 98 of 98 lines and 73 of 73 branches of the unit and all 7
cover points of its checker. On the RTL before the change both tests fail,
``test-order_throttle`` on its model and checker from the first directed
return on, and ``test-order_path`` at the ARM accepted on the edge of a
range failure, which the old RTL let take the returned token. ``make test``
on 4 cores passed 252 targets and failed none, with
``test-top-thr-spend-edge`` and ``test-top-throttle-stream`` failing as
listed in the known issues, because the top-level model still spends the
token on the edge of the end. ``make coverage`` and ``make mutants`` were
not run on this change.
