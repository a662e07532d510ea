Microarchitecture
=================

The engine is one synchronous block on ``clk`` (390.625 MHz) with one
synchronous active-high reset ``rst``, with ``rst_bus`` beside it for the
host bus side. The top registers each reset once, in a copy for each unit
(``mst_reset_copies``), and every unit and the glue logic of the top take
their copy, so that no reset port has to reach the whole die in one cycle.
The units therefore enter and leave reset together, one edge after the
ports. This note fixes the units, the buses
between them and the cycle at which each bus is valid. A designer of one unit
must be able to build and test it against the tables here without reading the
other units. Widths, codes and region bases are named in
``rtl/include/mst_defs.vh``.

Conventions
-----------

* An edge is a rising edge of ``clk``. "Registered" means the signal is a flop
  output. "Comb" means the signal may depend combinationally on the inputs of
  the same cycle. A comb output must never depend on a comb input of the
  other side of the same bus, so no bus closes a loop.
* A ``*_valid``/``*_ready`` pair transfers on the edge where both are high.
  A valid never waits for ready, and the payload is stable while valid is high
  and ready is low.
* A pulse (``*_stb``) is high for exactly one cycle.
* Per-session arrays are read through a synchronous port: the index is
  sampled on edge k and the data is valid in the cycle after k, unless the
  table says "comb read".
* Cross-unit names start with the producing unit's short name: ``mtx``
  (MAC transmit), ``mrx`` (MAC receive), ``bld`` (frame builder), ``sch``
  (scheduler), ``pt`` (patcher), ``ord`` (order control), ``tpl``
  (template store), ``sqa`` (sequence accounting), ``rtb`` (retransmit
  buffer), ``prs`` (parser), ``rxf`` (RX FIFO), ``eng`` (session engine),
  ``tmr`` (timers), ``stb`` (session table), ``reg`` (register file),
  ``dma``, ``ins`` (instrumentation).

Units
-----

=====================  ===================================  ==========================================
folder                 modules                              job
=====================  ===================================  ==========================================
rtl/common             mst_ram_sp, mst_ram_1r1w,            RAM wrappers and macro models, FIFOs,
                       mst_ram_queued, mst_ram_banked,      arbiters, request limiter, reset
                       mst_fakeram_*, mst_fifo,             registers
                       mst_rr_arb, mst_rate_limit,
                       mst_reset_copies
rtl/mac                mst_mac_tx, mst_mac_rx,              25GMII framing, CRC-32, error
                       mst_crc32_d64                        termination, start lane alignment
rtl/checksum           mst_csum_*                           modulo 2^16-1 and 2^64-1 arithmetic
rtl/template           mst_tmpl_store, mst_tmpl_*           templates, metadata, sums at commit
rtl/order              mst_order_ctrl, mst_order_*          strategy port, slots, start decision
rtl/patcher            mst_patcher, mst_dec_fmt             late fields, decimal conversion, TCP
                                                            checksum of order frames
rtl/rtx                mst_tx_sched, mst_frame_builder,     scheduling, headers, payload streaming,
                       mst_seq_acct, mst_rtx_buf            SND.NXT, retransmit store
rtl/rx                 mst_rx_parser, mst_rx_*,             receive parsing and payload FIFO,
                       mst_tuple_cam, mst_rx_fifo,          receive registers and counters,
                       mst_rx_regs, mst_rst_reply           reset replies
rtl/tcp                mst_tcp_engine and its stages,       connection state, timers, RTT estimator,
                       mst_timers, mst_rtt_est,             ISS hash
                       mst_iss_hash
rtl/session            mst_session_table                    session configuration and ARP cache
rtl/host               mst_axil_regs, mst_dma,              registers, DMA rings and send MSS
                       mst_axi_iso, mst_send_mss
rtl/instr              mst_instr                            counters, timestamps, trace buffer
=====================  ===================================  ==========================================

Unit structure
--------------

The receive parser, the template store and order control are each split into
modules along their pipeline stages or functions, so that no file grows past
about 600 lines of logic. The parent of each keeps the unit's ports and its
control state, and connects the modules by name. The bound checkers still
bind to the parent, where the internal nets that they read keep their names.

The receive parser is a chain of stages, each of which registers the word
stream that it hands on, followed by the frame record:

=====================  ====================================================================
module                 job
=====================  ====================================================================
mst_rx_eth             input register, Ethernet header and VLAN tag, frame-end copies,
                       realignment of network byte 0 to lane 0 (L3 stream)
mst_rx_ip              IPv4 header words, checksum lanes and the two sums
                       (``mst_csum_acc64``), realignment of TCP byte 0 (TCP stream)
mst_rx_payload         TCP header words and option area, payload realignment, packing
                       of the payload into 32-byte rows of the receive FIFO
mst_rx_parser          header checks and ARP fields of the frame record, tuple CAM,
                       option queue and walker (``mst_rx_tcp_opts``), verdict
                       (``mst_rx_verdict``)
=====================  ====================================================================

The template store keeps its host request state machine, the valid bits and
the payload SRAM port:

=====================  ====================================================================
module                 job
=====================  ====================================================================
mst_tmpl_desc          descriptor staging registers, offset decode and register read mux
mst_tmpl_rules         descriptor rules checked at commit
mst_tmpl_rows          commit datapath: BodyLength text, row merge, payload, late-field,
                       FIX and balance-slot sums over each row
mst_tmpl_meta          the two metadata copies and the ARM read port
mst_tmpl_store         register bus, commit sequence, valid bits, payload SRAM
=====================  ====================================================================

Order control keeps the slot registers, the beat decode and the slot next
state:

=====================  ====================================================================
module                 job
=====================  ====================================================================
mst_order_arm          ARM decision on the edge after the metadata read: checks, reject
                       code and order block request
mst_order_pick         start candidate among the open slots and its window check
mst_order_slots        slot ends, beat decode and slot next state for one outcome of
                       the late answers (eight instances)
mst_order_spec         speculative mode and early-field deadlines (``SPEC_EN`` only)
mst_order_report       lanes of the status and event queues for every outcome, the event
                       input stage (``INSTR_EN`` only), the status queue
                       (``mst_order_status_queue``) and the event queue (``mst_order_mpq``)
mst_order_throttle     message-rate throttle: token buckets, refill scan, the check's
                       answer and the holds of order slots and of the host frame
mst_order_ctrl         strategy port, slot registers, start and release
=====================  ====================================================================

Every reason to refuse an ARM before its slot opens is decided in
``mst_order_arm``, which gives order control one code and one grant.

Three answers reach order control late in the cycle: the usable window of
the start candidate, which can let the candidate start and so end it at once
with ``LATE_MISS`` when a field is due before its start edge, and the
patcher's done answer with its good flag. We build the slot next state, the
beat decode and the queue lanes for each of the eight outcomes of the three
(``mst_order_slots``, one instance each) from signals that are known early,
and the answers only select between the results at the registers. The
status queue decodes every lane set into its own pointer, count and the lane
that each entry takes, with no adder that synthesis could share behind the
select, and the late miss picks between entries already built for both of
its values. The throttle's slot ends are selected in the same way. The
candidate itself
is found for each of the 16 sets of eligible slots from registers alone, and
the eligible set, which the session reset and the patcher's range checks
reach late, selects one of them.

Modules of the builder and the retransmit buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The frame builder and the retransmit buffer are each built from several
modules, one per stage or function, so that no file holds more than about 600
lines of logic. The unit's own module keeps the unit's ports and connects the
others by name, and every bus in this note is seen at those ports.

======================  =================  ===================================================
module                  inside             job
======================  =================  ===================================================
mst_frame_prep          mst_frame_builder  scheduled frame preparation, segment lookup, ARP
                                           replies
mst_frame_start         mst_frame_builder  session, lane, positions and the first two words
                                           of a frame, all in its start cycle
mst_frame_header        mst_frame_builder  header fields, image and layout registers from the
                                           layout cycle on, IPv4 and TCP checksums, the
                                           event record of the running frame
mst_frame_events        mst_frame_builder  draining frame, transmit events, SND.NXT hold,
                                           blocked events
mst_hdr_image           mst_frame_start,   header of one TCP or ARP frame in wire lanes
                        mst_frame_header
mst_rtx_free            mst_rtx_buf        free list, order credits, DMA booking, chain walker
mst_rtx_copy            mst_rtx_buf        order payload copy from the patch-point tap
mst_rtx_dma_in          mst_rtx_buf        host segment payload from the DMA
mst_rtx_events          mst_rtx_buf        order and host transmit events that wait for the
                                           list sequencer
mst_rtx_lists           mst_rtx_buf        list sequencer with the per-session sent and pending
                                           lists, SND.UNA, releases and detached-list flushes
mst_rtx_lookup          mst_rtx_buf        segment lookup, prepared, sent and stream pins
mst_rtx_banks           mst_rtx_buf        payload data banks and the payload stream
======================  =================  ===================================================

The builder's own module keeps the running frame, the word selection and the
payload fetch. The buffer's own module keeps the RAMs of the walker's next
pointers and of the segment tables, so that their macros keep the instance
names they had before the split, and gates the buffer's outputs with ``rst``.

Transmit word stream
--------------------

Three buses carry frames as 64-bit words already placed in wire lanes: the
builder output (``bld_*``), the patch point and the MAC output pins. The
patch point is the builder output of the same cycle with two signals of the
patcher, the patched word ``pt_data`` in place of ``bld_data`` and the
abort ``pt_abort``. The patcher passes no lane on unchanged, so the MAC,
the retransmit buffer, the instrumentation and the builder itself read the
other lanes and the sideband (``bld_valid``, ``bld_keep``, ``bld_first``,
``bld_last``, ``bld_lane4``, ``bld_order``, ``bld_tag`` and
``bld_payload_pos``) straight from the builder. Frame byte 0 sits in lane 0
of the first data word after a lane-0 start, or in lane 4 of the first data
word after a lane-4 start (lanes 0 to 3 of that word then carry the last
preamble bytes, which the MAC fills in). The start word itself is made by
the MAC.

=================  =====  ============================================================
signal             width  meaning
=================  =====  ============================================================
``*_valid``        1      word present; high every cycle from first to last, no bubble
``*_data``         64     lane 0 in bits 7:0
``*_keep``         8      lanes that carry frame bytes
``*_first``        1      first data word of a frame
``*_last``         1      last data word of a frame (before padding and FCS)
``*_lane4``        1      start lane of this frame, valid with first
``*_abort``        1      end the frame now with an error (patch point only)
=================  =====  ============================================================

Sideband on ``bld_*``, valid with ``bld_first`` and held for the frame:

=======================  =====  ======================================================
signal                   width  meaning
=======================  =====  ======================================================
``bld_order``            1      order frame: the patcher applies the slot's late fields
``bld_tag``              2      order slot
``bld_payload_pos``      7      wire byte position of payload byte 0, counted from lane 0
                                of the first data word (lane shift included)
``bld_csum_pos``         7      wire byte position of the TCP checksum field
``bld_tcp_sum``          16     order frames: modulo 2^16-1 sum of pseudo-header, TCP
                                header with a zero checksum field and the template's
                                placeholder payload, not inverted. Valid with first
=======================  =====  ======================================================

The MAC has exactly two registers from the patch point to the pins. The
first data word of a frame is loaded into the first MAC register on the edge
that loads the start word into the output register, so the start word
"leaves" on that edge and data word i leaves one edge per word later. The MAC
never stalls a frame and pads a frame shorter than 60 bytes itself.

MAC transmit status, all registered:

===================  =====  ==============================================================
signal               width  meaning
===================  =====  ==============================================================
``mtx_link_ready``   1      a first word presented at the patch point in the next cycle is
                            taken. It rises one cycle before the MAC's earliest slot under
                            the deficit idle count and stays high, with ``mtx_next_lane4``
                            unchanged, through the cycle in which a first word is taken
``mtx_next_lane4``   1      the lane of the next start
``mtx_sof_stb``      1      the start word left on this edge (pulse aligned to the pins)
``mtx_eof_stb``      1      the terminate word left on this edge
``mtx_eof_good``     1      with ``mtx_eof_stb``: 1 for a normal FCS, 0 for an error end
===================  =====  ==============================================================

A first word in cycle X is taken only if ready was high in cycle X-1 and no
start was taken in X-1. The MAC plans the next slot in the cycle in which the
final word, or an /E/ word, is in its first register. That cycle is also the
last one in which an order can be aborted, and the slot is then two or three
cycles away, so ready is never withdrawn once raised. The slot is 3 or 4
cycles after the last data word was at the patch point. A missed slot resets
the deficit count.

An abort (``pt_abort`` with or without ``bld_valid``) inside a frame, or in the
cycle after its last data word, makes the MAC load a word of /E/ characters
into its first register in place of the word at the patch point, then a /T/
word. No word of the aborted frame after that is sent and its FCS is never
placed.

Orders
------

``mst_order_ctrl`` makes the start decision and owns the four slots. The
scheduler keeps the link free for it. The speculative part of the decision
(each slot's mode and the fields that a speculative start needs before its
start edge) sits in ``mst_order_spec``. Order control instantiates it, and
the patcher builds its on-wire deadline and late-commit checks, only when
``SPEC_EN`` is set.

=======================  ==========  =====  ==========================================================
signal                   dir         width  meaning
=======================  ==========  =====  ==========================================================
``sch_order_ok``         sch to ord  1      comb from registers. An order start registered on the
                                            next edge will be taken. While high the scheduler starts
                                            no other frame on the next edge
``ord_pending``          ord to sch  1      registered. Some order could start but for the link
``ord_start``            ord to bld  1      registered pulse, only on an edge after a cycle with
                                            ``sch_order_ok``, never in two cycles in a row. The
                                            builder presents the first word of the order frame at
                                            the patch point in this cycle, combinationally
``ord_start_tag``        ord to bld  2      slot
``ord_start_session``    ord to bld  6      session of the slot, valid with ``ord_start``
``ord_start_tmpl``       ord to bld  3
``ord_start_len``        ord to bld  9      template payload length
``ord_start_psum``       ord to bld  16     template placeholder payload sum
``ord_start_lane4``      ord to bld  1      equals ``mtx_next_lane4`` of the cycle before
=======================  ==========  =====  ==========================================================

The template payload is read by the builder through the store's row port:

=======================  ==========  =====  ==========================================================
signal                   dir         width  meaning
=======================  ==========  =====  ==========================================================
``bld_tpl_rd_req``       bld to tpl  1      comb from registers. The builder reads a row in this
                                            cycle unless the patcher aborts the frame in it
``bld_tpl_rd_en``        bld to tpl  1      ``bld_tpl_rd_req`` without ``pt_abort``: the read is
                                            kept
``bld_tpl_rd_addr``      bld to tpl  12     session, template, row of 32 bytes
``tpl_rd_data``          tpl to bld  256    registered row, byte 0 in bits 7:0
=======================  ==========  =====  ==========================================================

A kept read sampled on edge k gives ``tpl_rd_data`` in the cycle after
edge k+1, and the row stays there until the next kept read replaces it. The
store loads the row into a register on edge k+1, so that the port is driven
by a flop and not by the macros through the read multiplexer. The builder
therefore reads each row two words before its first word, takes that word
from the port and keeps the row in its own register for the other three.
Host reads and commit sums use the macro output, and the store gives this
port priority over host writes.

The store drives its macros and holds its commit sequence on
``bld_tpl_rd_req``, because ``bld_tpl_rd_en`` waits for the patcher's abort
and arrives too late for the macro pins. A request that the abort withdraws
therefore reads a row into the macro output and takes the port for that
cycle, but the row register keeps its row. A host access or commit that
wanted the port in that cycle waits one cycle more, as it does for any
builder read. The interface does not bound the answer time of the template
window, so this is not seen at the ports. ``test-tmpl_store`` withdraws
about one builder request in eight while it writes and commits templates.

Order decisions
---------------

An order is decided on the edge that places its last data word into the
first MAC register with its commit taken on or before that edge, or on the
edge of its abort. At the good decision the sequence accounting advances
SND.NXT by the payload length and pushes the descriptor. Until then every
abort is honoured and nothing has to be undone. The patcher reports to the
builder and to the retransmit buffer through the patch point and:

======================  =====  ==================================================================
signal                  width  meaning
======================  =====  ==================================================================
``pt_payload_sum``      16     valid with ``bld_last``: modulo 2^16-1 sum of the payload as sent
``pt_payload_len``      9      with ``bld_first``: payload length
``pt_session``          6      with ``bld_first``
======================  =====  ==================================================================

The buffer copies the payload of a frame with ``bld_order`` set (order
frames), from the position ``bld_payload_pos`` of the first word, and
takes the order slot from ``bld_tag``.

Order control and the session
-----------------------------

======================  ==========  =====  =============================================================
signal                  dir         width  meaning
======================  ==========  =====  =============================================================
``eng_sendable``        eng to ord  64     registered: session is ESTABLISHED or CLOSE-WAIT and no close
                                           has been requested
``eng_data_ok``         eng to ord  64     registered: the session can still send an order armed
                                           before its close (ESTABLISHED or CLOSE-WAIT, or a close
                                           is pending and its FIN has not been sent). Order starts
                                           use it, and ARM checks use ``eng_sendable``
``stb_spec_mode``       stb to ord  64     registered: session mode register selects speculative starts
``stb_vlan_on_vec``     stb to ord  64     registered: the session's VLAN tag enable, used for the
                                           checksum-word position at the start decision
``eng_reset_stb``       eng to ord  1      pulse: the session is reset (RST accepted, host abort); every
                                           open order of it aborts, a frame of it on the wire included
``eng_reset_session``   eng to ord  6
``eng_una_valid``       eng to ord  1      pulse: window update of the session (see Sequence accounting),
                                           which lets a head still short of the window be reported again
``eng_una_session``     eng to ord  6
``ord_busy``            ord to eng  64     registered: the session has an order armed and not yet final.
                                           The engine holds a FIN while this bit or the session's pending
                                           host segments are set
``ord_evt_valid``       ord to ins  1      registered: the event queue presents its head, which the
                                           instrumentation takes where ``ins_evt_hold`` is low
``ord_evt_kind``        ord to ins  3      0 arm accepted, 1 commit, 2 abort, 3 late-field miss,
                                           4 sent, 5 rejected
``ord_evt_tag``         ord to ins  2
``ord_evt_session``     ord to ins  6
``ord_evt_order_id``    ord to ins  16
``ord_evt_status``      ord to ins  4      final status code where the event is final
``ord_evt_arm_time``    ord to ins  24     low bits of the edge of the ARM, from ``cycle_count``
``ins_evt_hold``        ins to ord  1      registered: the presented event is not taken in this cycle
                                           and stays for the next, so that a counter read takes the
                                           counter RAM's read port
``ins_rec_ready``       dma to ins  1      comb: the DMA takes the order record shown in this cycle
======================  ==========  =====  =============================================================

The order reserve is a register of the retransmit buffer (``ORDER_RESERVE``,
default 1,024 blocks). The DMA allocates only while more blocks than the
reserve are free. At one 64-byte order frame per 10.5 words (26.9 ns) with
one block each, the default reserve holds the orders of a round trip of up to
27.5 us. An ARM that finds no credit is rejected with ``MST_ST_REJ_BLOCKS``.

A template's balance slot must start at least 16 payload bytes after the last
byte of any late field, which leaves two words for the slot sum in both start
lanes and with or without the VLAN tag and timestamps.

Order blocks
------------

The retransmit buffer grants order blocks by credit. ``ord_rsv_req`` with
``ord_rsv_count`` (1 or 2) is answered in the same cycle by ``rtb_rsv_ok``,
which the count selects from registers. Both high on an edge takes the
credit. A credit taken for an order that is aborted or rejected later is
returned with ``ord_rsv_release`` and ``ord_rsv_release_count``. A credit is
consumed when the copied payload becomes a descriptor and comes back when the
peer acknowledges the segment.

The arm decision opens the slot in the patcher and the instrumentation on
the same edge. Order control sends the open request before the buffer has
answered, and each reader takes ``rtb_rsv_ok`` from the buffer itself and
opens the slot only where both are high. The answer therefore reaches only
registers in the patcher and the instrumentation, and it no longer passes
through order control on its way to them.

=======================  ===================  =====  ==========================================
signal                   dir                  width  meaning
=======================  ===================  =====  ==========================================
``ord_rsv_req``          ord to rtb           1      comb: the arming slot passes every ARM check
                                                     but the blocks
``ord_rsv_count``        ord to rtb           2      blocks of the arming slot's template
``rtb_rsv_ok``           rtb to ord, pt, ins  1      comb: the buffer has the blocks that
                                                     ``ord_rsv_count`` asks for
``ord_open_req``         ord to pt, ins       1      comb: equal to ``ord_rsv_req``. The slot
                                                     opens where ``rtb_rsv_ok`` is high as well
``ord_open_tag``         ord to pt, ins       2      the arming slot
``ord_open_session``     ord to pt, ins       6
``ord_open_order_id``    ord to ins           16
=======================  ===================  =====  ==========================================

Message-rate throttle
---------------------

The throttle (``mst_order_throttle``) sits inside order control in every
build, because the ARM check needs its answer in the same cycle. Its
configuration comes from the session table and the global registers, and the
host side of it is used by the scheduler. Order control passes those ports
through unchanged, except the host spend, which it registers (see below).
The unit keeps every count, countdown, credit and hold, so all token
accounting is in one module.

Order control drives the check from the arming slot on the edge after the
ARM, beside the other checks of ``mst_order_arm``. ``chk_throttled`` comes
from the unit's registered flags, and ``REJ_THROTTLED`` is taken after
``REJ_WAITING`` and before ``REJ_BLOCKS``. A throttled ARM therefore asks the
retransmit buffer for no block. The check adds no edge, and arm to start word
stays at 3 edges on an idle link (``make test-top-latency-targets``).

=====================  ==========  =====  ============================================================
signal                 dir         width  meaning
=====================  ==========  =====  ============================================================
``chk_valid``          ord to thr  1      a slot is ARMING in this cycle
``chk_tag``            ord to thr  2      its tag
``chk_session``        ord to thr  6      its session
``chk_throttled``      thr to ord  1      comb from registers: the session's throttle is enabled and
                                          has no token for this check
``chk_take``           ord to thr  1      the ARM opens an order that does not end on this edge, so
                                          the slot takes a token (the unit marks it only with
                                          ``THR_EN`` set)
``slot_end``           ord to thr  4      final of a slot that was OPEN or ACTIVE on this edge, applied
                                          by the unit on the next edge
``slot_end_sent``      ord to thr  4      that final is ``SENT``, so the token is spent, not returned
``slot_session``       ord to thr  24     session of each slot, read up to the edge after its final
=====================  ==========  =====  ============================================================

An ARM that ends on its check edge, by a reject, an abort or commit that
rides on it, or an abort beat on that edge, takes no token. An ARMING slot
that ends never reports ``slot_end``, so a hold bit exists only for slots that
are OPEN or ACTIVE, and the bound checker asserts that these are exactly the
slots that took a token.

The unit registers ``slot_end`` and ``slot_end_sent`` and moves the tokens
on the next edge, which is the edge on which the specification spends or
returns them. The start decision and the other causes of a final then end
at a register in the unit instead of running on through the return count,
the free count's adder and the clamp of a ``THR_BURST`` write. Until that
edge the slot's hold bit stays set, so the hold still counts in the level
that the refill visit, a load and the clamp read. The return itself is
counted on that edge from ``slot_session``. Order control changes a slot's
session only when it accepts an ARM on the free tag, on the edge after the
final at the earliest, so the return still sees the old session. That ARM
is checked one edge later and finds the hold bit clear.

The scheduler's host pulses arrive late in the cycle. Each session therefore
builds its next count, its zero and one flags and its room over the burst
for every host move that can reach it: a return, a take from F or from C,
and a host hold that stays or ends. The pulses only pick one of these
finished results, through a few gates. The refill of the visited session
likewise picks between counts that are built before it.

The clamp of a ``THR_BURST`` write needs the written session only. It reads
that session's count before the host moves through a 64-way multiplexer and
builds the clamp for each of the six host cases, with and without an ARM
take. The host pulses pick the case and ``chk_take`` then picks the result.
Above the new burst the count is lowered to B less the credit and the holds,
so the moved count meets one compare and no adder on its way.

Host segments take tokens at the scheduler. A host candidate is checked
against ``thr_host_ok`` of its session together with the window. A candidate
without a token is passed over like one short of window, but it raises no
``MST_TXE_BLOCKED`` event, because the persist timer would probe a window
that is open. The preparation checks ``thr_host_ok`` again, because an ARM
check of the same session or an ARM that takes the last token can fall
between the two.

========================  ==========  =====  =========================================================
signal                    dir         width  meaning
========================  ==========  =====  =========================================================
``thr_host_ok``           thr to sch  64     comb from registers and the check: a host frame of the
                                             session may be prepared in this cycle
``sch_thr_take``          sch to thr  1      comb pulse: a host frame is prepared on this edge
``sch_thr_take_session``  sch to thr  6
``sch_thr_return``        sch to thr  1      comb pulse: the prepared host frame is cancelled or its
                                             lookup is dropped on this edge
``sch_thr_spend``         sch to thr  1      comb pulse: the prepared host frame starts on this edge
``sch_host_served``       sch to thr  64     registered: the session's head host segment is prepared
                                             or sent, and its pending flag has not yet fallen
``rtb_host_behind``       rtb to thr  64     registered: a host segment of the session is pending
                                             behind the head, or the buffer loads a new head
========================  ==========  =====  =========================================================

The scheduler prepares one frame at a time, so at most one host frame holds
a token, and every take is followed by exactly one return or spend. The
scheduler has no other path that prepares or starts a host frame. A frame
that took no token (the session is not throttled for host segments) still
gives the pulses, and the unit ignores them.

The scheduler starts a frame one edge before its start word leaves. The
specification spends the host token on the start word's edge and counts the
hold in the level until then, so order control registers ``sch_thr_spend``
and the unit sees the spend on that edge. A new host frame can be prepared
on the same edge, and the unit then ends the old hold and takes the new one
together, as it does for a return.

A host segment waits for the refill's phase rule while ``rtb_host_pending``
of its session is set and ``sch_host_served`` is clear, or while
``rtb_host_behind`` is set. The pending flag stays set while the head
segment is prepared and sent, until the buffer takes it off the pending
list after its transmit event. The served mask is the scheduler's own mask
of that head, so a head that is prepared or started neither toggles the
phase bit nor sends a refill to the credit. A segment behind it is never
prepared, so the buffer's flag of a segment behind the head counts without
the mask. That flag is also set in the cycles in which the buffer loads the
next head after the transmit event, when the pending flag is low.

Order events can be held back by the instrumentation. While ``ins_evt_hold``
is high the instrumentation does not take the event on ``ord_evt_valid``,
and the entry stays in the queue's output register for the next cycle. The
hold stops only the queue's read, so it reaches registers and no output of
order control. The ready rule of the strategy port counts only the queue
and its input stage, and at most eight events can enter between two
accepted beats, so the queue never overflows whatever the drain rate.

Segment lookup and pins
-----------------------

The builder prepares a retransmission or a host segment with a lookup.
``bld_seg_req`` (pulse) with ``bld_seg_session`` and ``bld_seg_kind`` (1 for
the first unacknowledged segment, 0 for the head pending host segment) is
answered within eight cycles by ``rtb_seg_ack`` with found, SEQ, length,
payload sum, flags and the segment's handle. The builder then reports what
becomes of the prepared frame:

======================  ==========  =====  =============================================================
signal                  dir         width  meaning
======================  ==========  =====  =============================================================
``bld_seg_start``       bld to rtb  1      comb pulse: the prepared frame starts in this cycle
``bld_seg_cancel``      bld to rtb  1      comb pulse: the scheduler withdrew the prepared frame
``bld_pay_start``       bld to rtb  1      pulse: stream the segment, first word four cycles later
``bld_pay_handle``      bld to rtb  11
``bld_pay_len``         bld to rtb  11
======================  ==========  =====  =============================================================

The scheduler decides a cancel in a cycle in which ``bld_prep_ready`` is high
and registers it as ``sch_prep_cancel``. The sequence hold can mask
``bld_prep_ready`` in that next cycle, when a frame of the prepared session
started on the edge between. The builder therefore leaves its prepared state
and raises ``bld_seg_cancel`` from its own state, not from the masked ready,
and the bound checkers require that state in the cancel cycle.

The buffer keeps two pins, one for the prepared frame and one for the frame
being sent. A lookup that finds a segment sets the first. ``bld_seg_start``
moves it to the second and ``bld_seg_cancel`` clears it. A transmit event of
kind ``MST_TXE_RETX`` or ``MST_TXE_HOST`` clears the second, unless a start
in the same cycle takes it over. A session with a pin releases nothing on an
ACK until the pin is gone, which covers the pinned head without comparing
block numbers in the release choice. The stream of a frame aborted before
its last word runs on after the frame's event, so the session of a running
stream releases nothing either. The background release of a reset session
waits at a pinned or streaming segment. Only one
frame is prepared and one sent at a time, so two pins cover every segment
that a frame holds.

A host segment's transmit event waits while the list sequencer finishes an
update, at most two cycles, so ``rtb_host_pending`` can still show the old
head for three cycles after the event. The scheduler keeps a served host
session masked until its pending flag falls or 16 cycles pass, which covers
this. The mask bit of a request belongs to the latest frame issued for it,
and only that frame's event may start the count:

* When a new frame of the same class and session (and control kind) is
  prepared before the count ends, the count stops.
* An event that finds a newer frame of its class and session already being
  issued, prepared or started loads no count. This happens when a request is
  withdrawn and raised again while its frame is sent.

The scheduler tells the started case from a count of the frames it has
started and not yet seen reported, and the key of the latest one. Events come
in start order and at most two such frames are outstanding, which the bound
checker asserts. Either way the new frame stays masked until its own event.

Retransmit buffer inputs
------------------------

The unit constraints have every input arrive 768 ps into the cycle, and an
input with a short path to a register gets a long chain of hold buffers,
which every other path from it passes through as well. Inputs that feed wide
logic are therefore registered first, and the behaviour at the ports stays as
it was:

* ``cfg_order_reserve`` is registered before the booking check, so a write
  of ``ORDER_RESERVE`` reaches the DMA booking one cycle later.
* The spare count is summed from the free, held, credit and booking
  counters, not kept in a register of its own, so an order request
  (``ord_rsv_req``) ends at the credit count and at the registers of
  ``rtb_rsv_ok``.
* ``rst_bus`` must act on the edge on which its copy is high, so it is not
  registered again in the unit. The free list sums each booking and FIFO count that the edge
  can load from registers beforehand, and the bus reset only picks one.
* An SND.UNA update (``eng_una_valid`` with its session and value) is applied
  one cycle after the port. An update on the edge of its session's reset is
  dropped, because the reset would clear what it sets. A release therefore
  starts one cycle later. The pin rules are unchanged, because a pin only
  holds a release back.
* Each DMA beat is registered after its length mask and summed from that
  register on the next edge, where the beat sum used to be added, so a host
  segment completes on the same edge as before.
* The order copy fills its rows in two 256-bit buffers that take turns. A
  full row waits for its write in the buffer where it was filled, with the
  same timing as before, and no row is copied from one register to another.

``rtb_rsv_ok``, ``rtb_host_pending`` and ``rtb_host_behind`` come from
registers loaded with the next-state values. The first two show the same
value in every cycle as before. Only
``rst``, and for ``rtb_rsv_ok`` the count, still reach them from an input.
``rtb_host_head_len`` remains a read of the pending head lengths by
``sch_host_session``, because that input selects it in the same cycle.

The registers that take input data (the SND.UNA session and value, the
session and SEQ of a host event, the masked DMA beat and the order reserve)
are loaded without reset, so that ``rst`` is not merged into the inputs'
hold buffer chains. The reserve register is loaded on every edge, reset
included, and the others are read only behind a valid bit that is reset. The
session and SEQ of a
host event are loaded by every host frame's event. The sequencer takes an
event within three cycles and host events are a frame apart, so an event that
waits is never overwritten, and the bound checker asserts it.

Transmit events
---------------

The builder reports every frame that it ends on the patch-point bus. A
non-order frame is reported on the edge after its last data word or its abort
was at the patch point. An order frame is reported on the edge after its
decision cycle, the cycle after its last data word, in which a late abort can
still end it.

=======================  =====  ================================================
signal                   width  meaning
=======================  =====  ================================================
``bld_txe_valid``        1      pulse
``bld_txe_session``      6
``bld_txe_kind``         3      ``MST_TXE_*``
``bld_txe_ctrl``         3      control kind for ``MST_TXE_CTRL``
``bld_txe_flags``        8      TCP flags sent
``bld_txe_seq``          32     SEQ of the segment
``bld_txe_len``          11     payload length (SYN and FIN count one each in
                                the engine, not here)
``bld_txe_ack``          32     ACK carried
``bld_txe_wnd``          16     window field carried (scaled)
``bld_txe_tsval``        32     TSval carried, 0 without timestamps
``bld_txe_good``         1      0 for an aborted frame
``bld_txe_psum``         16     payload sum as sent
=======================  =====  ================================================

``MST_TXE_BLOCKED`` is raised by the scheduler for a session whose head order
or host segment is refused by the peer window while nothing is in flight, so
that the engine starts the persist timer. Order control and the scheduler
report a waiting head once, and again after each window update of its session
that still leaves it short. They take the update (``eng_una_valid``) one edge
late, when the usable-window read ports already show it. The repeat is needed
because the engine stops the persist timer at every update that leaves the
window nonzero. For the same reason the engine raises ``eng_una_valid`` also
for an update that stops the timer at an unchanged window, such as a probe
answered with the window it already had. Every report after the first of a
wait follows a window update of its session, so the reports cannot crowd out
the engine's other events. A host segment that waits only for a throttle token
raises none.

Sequence accounting
-------------------

``mst_seq_acct`` owns SND.NXT and, from the engine's SND.UNA, SND.WND and
cwnd, keeps a usable-window register per session,
min(SND.WND, cwnd) - (SND.NXT - SND.UNA), saturated at zero. It exposes two
comb read ports (``*_uw_session`` in, ``sqa_uw_*`` out) and the SND.NXT of a
session by a comb read port (``bld_sqa_session`` in, ``sqa_snd_nxt`` out).
It takes the good transmit events of new data to advance SND.NXT and the
engine's updates:

=========================  =====  ============================================
signal                     width  meaning
=========================  =====  ============================================
``eng_una_valid``          1      pulse: SND.UNA, SND.WND or cwnd moved, or the
                                  persist timer stopped
``eng_una_session``        6
``eng_una``                32     new SND.UNA
``eng_wnd``                32     new min(SND.WND scaled, cwnd)
``eng_snd_init_valid``     1      pulse with ``eng_una_valid``: session opened,
                                  SND.NXT = ISS + 1 for ``eng_una_session``
``eng_snd_init``           32
``eng_snd_bump_valid``     1      pulse: the first FIN was sent, SND.NXT + 1
``eng_snd_bump_session``   6
=========================  =====  ============================================

The usable-window ports also give ``sqa_uw_idle`` (SND.NXT equals SND.UNA)
for their session. The idle flag and the clipped window of every session are
formed from its registers alone, and the session of a usable-window port only
selects among them, because order control and the scheduler present their
sessions late in the cycle. Every read port shows every event presented up to the
previous cycle. No frame may sample SND.NXT or the usable window in the cycle
in which its session's previous transmit event is presented. The builder
holds a frame of a session for two cycles after that session's event, which
keeps the rule. An engine update outside [SND.UNA, SND.NXT] is dropped whole.

Send MSS table
--------------

``mst_send_mss`` keeps the effective send MSS of every session in 64 reset
registers of 11 bits. It copies the session MSS and the timestamp flag of
every record that the engine writes back, registers them once, and writes
min(MSS, 1460) less 12 with timestamps into the session's entry on the next
edge, or 0 when the record's state is not ESTABLISHED or CLOSE-WAIT. The DMA reads the entry of its descriptor's session through a comb
multiplexer in the cycle after the descriptor is taken, so a record written
one or two cycles before that read is not yet seen.

=========================  =====  ============================================
signal                     width  meaning
=========================  =====  ============================================
``eng_mss_wr_valid``       1      pulse: the engine writes a session record
``eng_mss_wr_session``     6
``eng_mss_wr_mss``         16     session MSS of the record
``eng_mss_wr_ts``          1      timestamps negotiated
``eng_mss_wr_open``        1      the session is ESTABLISHED or CLOSE-WAIT
``dma_mss_session``        6      DMA lookup, the descriptor's session
``dma_mss_value``          16     comb: effective send MSS of that session
``sms_st_mss``             16     registered: the entry of ``stb_status_session``
                                  for the session status registers
=========================  =====  ============================================

Session engine
--------------

The engine is a read-modify-write pipeline over a 64-entry record RAM. An
event is issued (stage s1, record read), its record is forwarded from the
write port when the session was written back in the same cycle (stage p),
the compare stage registers every flag and sum that the decision needs
(stage c), and the update logic forms the next record, which is written back
at the end of stage c. ``mst_tcp_engine`` holds this pipeline and instances
its parts by name:

===================  ============================================================
module               function
===================  ============================================================
``mst_tcp_intake``   summary and transmit event queues, command registers, ISS
                     hash requests, arbiter and stage s1
``mst_tcp_compare``  compare stage: sequence tests, window, congestion and timer
                     candidates, all registered
``mst_tcp_update``   next record and actions of the event (comb)
``mst_tcp_mirror``   view, status and scan RAMs, timestamp flags, send MSS
                     writes and the advertised window field
``mst_tcp_rtt``      RTT samples, ``mst_rtt_est`` and the SRTT, RTTVAR and RTO
                     arrays
``mst_tcp_results``  request bits, session flags, event outputs, command answers
                     and reset reply requests
``mst_timers``       timer tick, timestamp clock, ISS clock and deadline scan
===================  ============================================================

Congestion control runs on the effective send MSS (SMSS), never on the
session MSS itself. The compare stage forms it for each event from the
record's session MSS and timestamp flag, as the send MSS table does, and
registers it for the window after a timeout. On a SYN it forms the SMSS of
the peer's MSS and of the offered MSS before the compare between the two
picks one, so the offered MSS from the session table passes only a limit
and one select before the initial window. The record keeps the session MSS,
which the view and the send MSS table take.

The engine requests control segments with per-session request bits,
``eng_ctrl_req`` (64 x 8, registered, index session x 8 + kind). The
scheduler picks one, the builder sends it, and the engine clears the bit on
the good transmit event that satisfies it. ``eng_retx_req`` (64, registered)
asks for the retransmission of the first unacknowledged segment.

The builder reads the engine's per-session view through a synchronous port
(``bld_eng_session`` in):

=====================  =====  =================================================
signal                 width  meaning
=====================  =====  =================================================
``eng_rcv_nxt``        32     ACK to send
``eng_rcv_wnd``        16     window field to send, already scaled (see below)
``eng_ts_recent``      32     TSecr to send
``eng_ts_on``          1      timestamps negotiated
``eng_snd_una``        32
``eng_state``          4      TCP state
``eng_iss``            32     for SYN and SYN-ACK
``eng_mss``            16     session MSS, the smaller of peer and offered
``eng_fin_sent``       1      the first FIN was sent and is counted in SND.NXT,
                              so a FIN sent now carries SND.NXT - 1
``eng_rst_reply``      1      the pending RST answers a received segment
``eng_rst_ack_form``   1      send ``<SEQ=0><ACK=eng_rst_seq><CTL=RST,ACK>``
``eng_rst_seq``        32     SEG.ACK of the answered segment, or SEG.SEQ +
                              SEG.LEN in the ACK form
=====================  =====  =================================================

Initial sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~

``mst_iss_hash`` computes the SipHash-2-4 of an open (``ISS_KEY`` and the
12 bytes of the 4-tuple) at half a SipRound a cycle, so one 64-bit add and
the XOR behind it fill a cycle. The first half adds v1 into v0 and v3 into
v2, the second v3 into v0 and v1 into v2. Each message word, the final
0xff and the closing XOR are folded into the edge that ends their round.
The 12-byte message is two blocks, so the result is valid 17 edges after the
request is taken (eight compression and eight finalization half rounds and
the output edge). The unit takes one request at a time, and its checker
asserts the handshake and the fixed latency.

===============  =====  ==========================================================
signal           width  meaning
===============  =====  ==========================================================
``s_valid``      1      request, held with its data until ``s_ready``
``s_ready``      1      idle and no result waiting, low in reset
``s_key``        128    key byte i in bits 8i+7:8i
``s_message``    96     message byte i in bits 8i+7:8i
``m_valid``      1      result, held until ``m_ready``
``m_hash``       64     the SipHash result as a little-endian integer
===============  =====  ==========================================================

An open that takes its ISS from the hash (an active open with bit 16 clear,
and every passive open) waits in the engine before it joins the arbiter. The
engine reads the session's peer IP and ports through the session table's
tuple port (``eng_tuple_session`` in, registered words out), sends them with
``LOCAL_IP`` and the key to the unit, and queues the command when F returns.
The command event carries F, so an active open takes ISS = F + M in the
compare stage. A passive open that is accepted writes its F into a 64 x 32
flop array in the update stage, and a SYN in LISTEN reads it in the compare
stage. Events are issued at least two cycles apart, so that read always sees
the write. A session that returns to LISTEN keeps its F and takes a new M.
M is ``iss_clock`` of the timers, which steps on every fourth timer tick
(when the low two bits of the tick count are 3), and it is sampled on the
edge that ends the compare stage. The write of such an open is answered at
least 17 edges later than that of any other command. A reset reply of the
engine (see Reset replies) also reads the tuple port, for one cycle. It
takes the port from the hash, which then reads again one cycle later.
Replies are at least two cycles apart, so the hash always goes on.

The session table gives the rest of the header of a session through the
same kind of port (``bld_stb_session`` in): local and peer IP, local and peer
port, the IPv4 header constant sum and the TCP pseudo-header and port
constant sum, and the session options (MSS, window scale, timestamps
offered). The table turns an MSS field of 0 into 536 on this port and on the
engine's configuration port, so the SYN, the SYN-ACK and the engine all see
the MSS that is offered, while the register reads back as written. The stored sums leave the local IP out, and the table adds it in
the read stage, so a ``LOCAL_IP`` write reaches the address and the sums of
the same frame. A session write is summed from the written word on its own
edge, and a sweep of one session a cycle fills the sums after reset.

The first two words of a frame leave before any synchronous read can return,
so the builder takes their sources as registered vectors and selects the
session's entry in the start cycle. Nothing is copied into the builder, so a
change is seen by the first frame that starts after the edge that makes it.

======================  ==========  =====  =============================================================
signal                  dir         width  meaning
======================  ==========  =====  =============================================================
``cfg_local_mac``       reg to bld  48     the ``LOCAL_MAC`` registers
``stb_vlan_on_vec``     stb to bld  64     VLAN tag enable of each session
``stb_vlan_tci_vec``    stb to bld  1024   tag control information, 16 bits a session
``stb_hop_match``       stb to bld  512    bit 8s+e: ARP entry e holds the next hop of session s (its
                                           peer IP when the next hop register is 0)
``stb_arp_valid``       stb to bld  8      valid bits of the ARP entries
``stb_arp_mac``         stb to bld  384    MAC of each ARP entry, 48 bits an entry
``eng_ts_on_vec``       eng to bld  64     timestamps negotiated, written with the session's record
======================  ==========  =====  =============================================================

The peer MAC is the MAC of the lowest entry whose match and valid bits are
both set, and zero when there is none. The table writes the match bits on the
edge of the write that changes them. A write of a session's peer IP or next
hop rewrites that session's eight bits, and a write of an entry's address
rewrites that entry's bit of all 64 sessions, with 64 comparators of 32 bits.
Both are one register request, so they never meet. Reset clears every
address and next hop, so every match bit starts set and every valid bit
clear.

A MAC is committed whole. The session table keeps a staged low word and a
staged bit for each ARP entry, and the register file one for
``LOCAL_MAC``. A low-word write only fills the staged word, merged under its
strobes with the staged word, or with the word in force when none is staged.
The high-word write writes both words on its own edge and clears the staged
bit. A reply sets the MAC and valid bit of its entry after any host write on
the same edge and leaves the staged bit alone, so a host MAC write that a
reply meets between its two words still commits whole. Reset clears every
staged bit. ``stb_arp_mac`` and ``cfg_local_mac`` therefore only ever show
whole MACs.

Receive window
~~~~~~~~~~~~~~

The record of each session holds R.adv, the right edge that the peer was
last shown. Only the engine writes it, from the transmit event of a frame
that left with a good FCS, because that event carries the ACK and window
fields exactly as they went on the wire. The edge of such a frame is its ACK
plus its window field shifted left by the receive scale (unshifted in the SYN
states), and R.adv takes it only when it lies to the right of the stored
value. So R.adv follows these frames:

* every good frame with ACK set except a RST: pure ACKs, window updates,
  probes, keepalives, FINs, order and host segments, retransmissions and the
  SYN-ACK;
* a good SYN in SYN-SENT, which has no ACK field. Its window is kept as an
  offset from an RCV.NXT of 0, and the SYN of the peer adds IRS + 1 to it;
* the SYN received in LISTEN, which sets R.adv to IRS + 1 before anything is
  shown.

An aborted frame, or one that never reaches the MAC, reports a bad transmit
event and moves nothing, because the peer never saw it. An ACK frame whose
event arrives in SYN-SENT belongs to the previous connection of the session
and is ignored as well. A frame built on a
window that a later event has changed still records only what it carried. A
scaled field rounds down (RFC 7323 section 2.4), so a frame that keeps R.adv
can show up to 2^scale - 1 bytes less than R.adv. R.adv is not pulled back to
that edge, since the peer may already hold the larger one, and the next field
is again taken from R.adv.

The field itself is computed once per record write, in the cycle after it,
from the written RCV.NXT, available space, R.adv, scale, state and the
threshold min(quota / 2, offered MSS) that the compare stage registered from
the session table:

* SYN-SENT and SYN-RCVD: min(available, 65535);
* R - R.adv at least the threshold, R = RCV.NXT + available: the available
  space, shifted and limited to 65535;
* otherwise R.adv - RCV.NXT (0 when negative), shifted and limited.

The field goes into two 64 x 16 flop RAMs. The builder reads one through
``bld_eng_session`` beside the view, and the compare stage reads the other
for the event behind it, which needs the current field to decide whether a
transmit event covers a pending ACK. A read that meets the computing cycle of
its own session takes the new field from that stage, so the field always
belongs to the same record write as the RCV.NXT of the view. The engine takes
a session's events at most every two cycles, so no read can fall between a
record write and its field.

A credit return asks for an ACK when it moves R - R.adv from below the
threshold to at least the threshold, in ESTABLISHED, FIN-WAIT-1 and
FIN-WAIT-2. The compare stage forms R - R.adv before the credit and both
candidates after it (credit added, or capped at the quota) as multi-input
sums in parallel, so the decision is registered like every other flag.

The payload of a SYN-ACK that an acceptable ACK takes from SYN-SENT to
ESTABLISHED is committed like in-order data. The compare stage gives the kept
length min(SEG.LEN, available) and IRS + 1 + kept, and the decision carries
IRS + 1 as its sequence number and no front trim. A SYN without ACK always
gets a decision without commit, so its rows of the receive FIFO are freed.

Receive path
------------

The MAC receive output is a word stream with lane 0 holding frame byte 0:
``mrx_valid``, ``mrx_data``, ``mrx_keep``, ``mrx_first``, ``mrx_last``,
``mrx_bad`` (with last: FCS, framing or length error). The FCS bytes are not
passed on. No backpressure.

A frame ends at its terminate. An error character (``0xFE`` with its control
bit set) inside the frame is a frame byte like any other, counted in the
length and passed on, but it marks the frame bad. Any other control character
ends the frame in its lane and marks it bad for the missing terminate, and a
start also opens the next frame. A link that goes idle therefore always ends
the frame, and a frame of 57 bytes or more still reaches the parser with
exactly one last word.

The tuple CAM holds the 4-tuple and the VLAN ID of every session with its
match bit set, and returns the matching index and whether the VLAN ID agrees.
The VLAN ID takes no part in the match itself. The session table rewrites a
session's entry after a write to its address, port, VLAN or match register.

The parser sends one summary per TCP segment that matched a session, at the
end of the frame: ``prs_sum_valid`` with session, SEQ, ACK, flags, window,
payload length, option fields (MSS, window scale, TSval, TSecr and their
presence bits), the payload's FIFO handle and the verdict. ARP replies update
the session table's ARP cache directly (``prs_arp_*``).

Reset replies
~~~~~~~~~~~~~

A segment that gets the verdict no session or closed session, and carries no
RST, leaves the verdict stage as a one-cycle request (``prs_rsp_*``: source
MAC, VLAN tag, source IP and port, destination port, SEQ, ACK, flags and
payload length). ``mst_rst_reply`` builds the reset from it in one stage
(SEQ, ACK and flags, the IPv4 and TCP constant sums over the peer address
and the ports), asks its limiter, and queues it. The limiter counts only
requests that find room in the two-entry queue.

An event that finds its session CLOSED is a segment whose summary waited
while the session closed. Unless it carries RST, ``mst_tcp_results`` reads
the session's peer IP and ports through the tuple port in the next cycle and
presents them in the one after with the segment's SEQ, ACK, flags and
length (``eng_rsp_*``, one-cycle valid). ``mst_rst_reply`` adds the
session's VLAN tag and peer MAC from the vectors that the builder also uses,
and holds the request for a cycle in a register of its own. It builds that
request in the next cycle that brings no parser request, which is the next
one, because parser requests are a frame apart. The checker asserts that no
engine request finds the one before it still waiting. The sums leave out
``LOCAL_IP``, which the builder adds in the layout cycle from the register
that also fills the header, so a reply that waits across a write of
``LOCAL_IP`` keeps exact checksums.

=================  ==========  =====  ===============================================
signal             dir         width  meaning
=================  ==========  =====  ===============================================
``rsp_pending``    rsp to sch  1      the queue head waits and has not been taken
``sch_rsp_take``   sch to rsp  1      comb pulse: the scheduler prepares the head
``bld_rsp_done``   bld to rsp  1      comb pulse: the builder has taken the header
                                      fields (layout cycle, or an abort on the start
                                      word), and the head leaves the queue
``rsp_*``          rsp to bld         head fields, stable until ``bld_rsp_done``
=================  ==========  =====  ===============================================

The scheduler prepares a reply after a pending ARP reply and before the
control segments of the sessions. The builder takes the local MAC as for
every frame and every other field from the queue head, with no timestamps
and window 0. A reply frame reports no
transmit event, because it belongs to no session.

The limiters of challenge ACKs and reset replies (``mst_rate_limit``) count
grants in a window of timer ticks. The interval less one is registered, which
keeps the window end test to one compare in the cycle of the tick.

Register bus
------------

``mst_axil_regs`` turns AXI4-Lite into one request at a time on an internal
bus and decodes the region:

==================  ==========  =====  ==============================================
signal              dir         width  meaning
==================  ==========  =====  ==============================================
``reg_req``         reg to all  1      pulse, one request outstanding at a time
``reg_we``          reg to all  1
``reg_addr``        reg to all  20     byte address
``reg_wdata``       reg to all  32
``reg_wstrb``       reg to all  4
``reg_sel_*``       reg to one  1      region select, valid with ``reg_req``
``*_reg_ack``       one to reg  1      pulse, one or more cycles after the request
``*_reg_rdata``     one to reg  32     valid with ack
``*_reg_err``       one to reg  1      with ack: SLVERR
==================  ==========  =====  ==============================================

A region answers every request that selects it exactly once.

The AXI4-Lite side holds at most one address, one write data and one read
address, and serves one access at a time. Its holding registers, state and
response registers are reset by ``rst_bus``, and ``rst`` leaves them:

* A part taken before an edge with ``rst`` high marks its access. A marked
  access, or one that starts on an ``rst`` edge, is answered with
  ``SLVERR`` on the edge after it starts and never reaches a region. An
  access in service is answered with ``SLVERR`` on the ``rst`` edge itself,
  because its region is reset on that edge.
* ``rst_bus`` clears the holding registers, the marks and the response. If a
  region has taken the request of the access in service and not answered,
  the port goes to a drain state and starts nothing until that answer, or
  an ``rst`` edge, arrives. The request pulse is a register, so a region
  may take it on the first edge of ``rst_bus``.
* The readies are the only outputs that follow the unit's copies of ``rst``
  and ``rst_bus`` without a register.

DMA write path
--------------

``mst_dma_c2h`` writes receive entries and event records on one AXI ID with
up to eight write bursts open. It chooses one burst at a time in its idle
state, shows the address, sends the beats and goes back to idle, so the next
address follows the last beat of the burst before it. Responses are taken
whenever they come and retire the bursts in issue order. A burst takes two
cycles beyond its beats (the choice and the address) when the link takes the
address at once, so a 256-byte payload burst takes 18 cycles, which is 44 Gb/s.

The choice in the idle state has three candidates:

* a header whose payload responses have all arrived, which goes first,
* the next payload burst of up to 16 beats, from offset 16 of the entry,
* an event burst of up to eight records.

Payload and event bursts take turns when both are ready. Each needs one of
the eight slots. A record that finds the event ring disabled or full is
dropped in the idle state, and that needs no slot.

=======================  =====  ===============================================================
register                 width  meaning
=======================  =====  ===============================================================
``rx_tail_reg``          16     entries whose payload has started, used for the full test
``rx_hdr_reg``           16     entries whose header has been issued
``rx_prod_reg``          16     ``RX_PROD``, entries whose header has been answered
``evt_tail_reg``         16     records issued, used for the full test
``evt_prod_reg``         16     ``EVT_PROD``, records answered
``open_kind_reg``        8x2    kind of each open burst (payload, last payload, header, records)
``open_records_reg``     8x4    records in each open event burst
``pend_*_reg``           8x50   length, session, sequence and error flag of the entries whose
                                header is not yet issued
``payload_error_reg``    1      error seen so far on the oldest entry with payload open
``evt_room_reg``         4      records that fit before a 4 KiB page end, the ring's wrap and a
                                full ring, at most 8
``evt_hold_reg``         7      cycles that records have waited since the last event burst
``evt_cons_seen_reg``    16     ``EVT_CONS`` as it was when ``evt_full_reg`` was computed
=======================  =====  ===============================================================

Producer indices
~~~~~~~~~~~~~~~~

The open burst queue is a FIFO of the kind of each burst, written on the
address handshake and read on the response handshake. A response of the last
payload burst of an entry writes the error flag of that entry, the OR of the
responses of all its payload bursts, and marks its header ready. A header
response advances ``RX_PROD`` and a record burst response advances
``EVT_PROD`` by its record count. An index therefore never covers a burst
whose response is still open.

A header is written only after its payload responses, because it carries the
error flag. The payload of the following entries goes on meanwhile, so up to
eight entries can wait for their headers. The entry fields wait in the
``pend_*`` registers, and a new entry starts only while one of them is free.
They are written at the low bits of ``rx_tail_reg`` and read at the low bits
of ``rx_hdr_reg``, which step exactly as the pending queue does. A header
response is reported to the RX FIFO on the edge on which it advances
``RX_PROD`` (``dma_rxf_release``), and the FIFO then frees that entry.

Record bursts
~~~~~~~~~~~~~

The burst size is the smaller of the records that wait in the three source
queues and ``evt_room_reg``. The count of waiting records can only grow
until the writer pops them, so every record of a burst is there when its
beat is due. ``evt_room_reg`` is registered, which is safe because the event
tail moves only on the choice of a burst and the next choice is at least
three edges later. The ring base is 32-byte aligned, so bits 11:5 of the
record address give the room to the page end.

A burst that is not full waits while other bursts are open, for up to 96
cycles. Without this, a long round trip settled into eight open bursts of
one record each, since every slot freed by a response found one record
waiting, and ``test-dma-order-rate`` lost 493 of 2,000 order records at a
round trip of 300 cycles. With the hold, the same test sees bursts of eight
records at one order per 10.5 cycles, and every record is kept up to a round
trip of 640 cycles. The order record queue holds eight records, so that a
full burst can form while all slots are busy.

The writer and the state source can each drop a record on the same edge.
``mst_dma`` registers both drop strobes and adds them to the drop counter one
edge later, so that both are counted.

Addresses
~~~~~~~~~

Ring addresses and the full flags are registered. The tail indices move
only on the choice of a burst, and the next choice comes three edges later at
the earliest, so the registered values are current when used. A consumer
index moves on a register write instead, and the event full flag is then one
edge old. The writer therefore compares ``EVT_CONS`` with the value that the
flag was computed from, and while they differ it drops no record. The record
waits one cycle, which keeps the 16-bit subtract off the drop decision. The
receive side needs no such guard, because a full receive ring only holds the
payload back. A base write that leaves a bit below the entry size set is
refused with ``SLVERR``, so the low bits of a base are 0 and the slot is added
to the next 16 bits. The carry out of that add selects
either the upper base bits or their increment, which is registered, so no
64-bit carry chain follows the ring size decode. A payload burst stays inside
its 2 KiB entry, so the step to the next burst adds 1 to address bits 10:8
only.

Resets
~~~~~~

``rst_bus`` resets the writer, the isolation stage and the link together, so
open bursts are abandoned with the host interconnect. The writer forgets the
entry it was writing and every entry whose header it had not seen answered.
The RX FIFO keeps all of these, because it frees an entry only on the
writer's report of its header response, and ``rst_bus`` returns its read
position to the oldest entry it keeps. The cut entry and those behind it are
therefore offered again from their first beat, and the writer frames them
by their length as usual. The writer reads no ``s_rx_last``. Its checker
asserts that the flag comes exactly on the final beat that the length gives,
that no beat is taken in either reset, and that a report comes exactly with
each header response.

``rst`` alone resets the writer with bursts open, and the isolation stage owes their beats and
responses. Its counts are four bits wide, enough for eight bursts and the
address it holds. The stage fills the owed beats with empty strobes, takes
the responses and keeps the new writer idle until the link is quiet.

Memories
--------

Every array of more than 4,096 bits sits in ASAP7 platform macros behind
the wrappers in ``rtl/common``. Smaller arrays stay in flops. We size the
memories around the larger one-port macros, so the engine needs 98 macros
where it used 310 register-file tiles and one-port tiles before.

=================  ===================================  ========  ========
unit               macros                               before    after
=================  ===================================  ========  ========
mst_rtx_buf        32 ``fakeram7_256x256`` (payload),   160       40
                   8 ``fakeram7_2048x39`` (block and
                   segment tables, free list)
mst_tmpl_store     16 ``fakeram7_256x256`` (payload),   44        24
                   8 ``fakeram7_256x256`` (metadata,
                   two copies)
mst_instr          8 ``fakeram7_256x256`` (trace),      70        12
                   4 ``fakeregfile_64x64`` (counters)
mst_rx_fifo        2 ``fakeram7_256x256``               16        2
mst_tcp_engine     20 ``fakeregfile_64x64``             20        20
=================  ===================================  ========  ========

The one-port macros (``fakeram7_*``) take one read or one write per edge and
have no write mask. A read returns its word in the cycle after the edge and
holds it until the next read. ``mst_ram_sp`` maps an array narrower than 40
bits and deeper than 256 entries to ``fakeram7_2048x39`` tiles, and anything
else to 256-entry tiles as before.

Queued one-port RAM
~~~~~~~~~~~~~~~~~~~

``mst_ram_queued`` gives the read and write ports of ``mst_ram_1r1w`` on one
one-port array, so a unit keeps its RAM timing unchanged.

* The read takes the macro on every edge that has one. Its data comes in the
  cycle after, as before.
* A write goes to the macro at once on an edge without a read while no
  earlier write waits. Otherwise it enters a write queue (``QUEUE`` entries
  of flops) and is written, oldest first, on a later edge without a read.
* The queue drains oldest first, so two queued writes of one address leave
  the newer word in the array. A read whose address is in the queue returns
  the newest queued word for it.
* A read and a write of one address on one edge return the old word, exactly
  as the register-file macro did.
* ``wr_ready`` is low while the queue is full. A write is never offered then.
  A unit either proves this by the access rates below, with an assertion in
  the wrapper, or holds its write.

No throughput is lost while the queue has room, because reads never wait.
A reset (``rst``) empties the queue and drops the writes in it. Every unit
that uses the wrapper rebuilds its state after a reset without reading a word
written before it.

Retransmit buffer
~~~~~~~~~~~~~~~~~

The payload stays in two banks of 4,096 rows of 256 bits (16
``fakeram7_256x256`` each), with the stream read first, the order copy second
and the DMA last, as before.

Each 2,048-entry table of 39 bits or less takes one ``fakeram7_2048x39``
behind ``mst_ram_queued`` with a queue of 2. The tables keep their own words
because a word without a write mask can only be written whole, and the field
groups below are written at different times.

================  =====  =========================  ==================================
table             width  writers                    reads
================  =====  =========================  ==================================
next, walk copy   11     copy and DMA block links   chain walker, at most every other
                                                    cycle
next, stream      11     copy and DMA block links   payload stream, once per block
                                                    (16 cycles)
free list         11     chain walker, at most      prefetch refill, never on two
                         every other cycle          edges in a row
sequence, list    32     host and order append      list sequencer
sequence, lookup  32     host and order append      segment lookup, one per request
info, list        39     order and DMA append       list sequencer
info, lookup      39     order and DMA append       segment lookup, one per request
segment link      11     list sequencer             list sequencer
================  =====  =========================  ==================================

Why two entries are enough:

* Block links come from block takes. The copy takes one block per 16 words
  and the DMA one per 8 beats, so at most two links fall in any 8 cycles,
  while the walker leaves every other cycle free.
* The list sequencer reads on at most two edges in a row (an idle-cycle
  operation and its LINK state) and then spends a cycle in an INFO or
  FLUSH state without a read. Table writes happen only on idle-cycle
  operations and in ``OP_FLUSH_JOIN``.
* The builder keeps one segment lookup outstanding and waits for
  ``rtb_seg_ack``, so lookup reads are at least four cycles apart.
* The walker pushes a block on every other cycle at most, and a prefetch
  refill is never followed by another on the next edge.

Collisions:

=======================================  ====================================  ==========================
case                                     outcome                               covered by
=======================================  ====================================  ==========================
append of block X and a lookup of X on   the lookup reads the old word, as     ``test-common``,
one edge                                 with the register file. It cannot     ``test-rtx_buf``
                                         pick X before the append has moved
                                         the list head
lookup of X while the append of X is     the lookup gets the queued word       ``test-common``,
queued                                                                         ``test-rtx_buf``
release of the head racing a lookup of   decided by the pin rule of the        ``test-rtx_buf``
it                                       buffer, which the memories do not
                                         change. A release writes no table
block X freed while its link write is    the walker gets the queued link.      ``test-common``
still queued, then handed out and        When X is linked again, both writes
linked again                             of X are queued in order and the
                                         newer one stays
reset with writes queued                 the writes are dropped. After a       ``test-top-reset-core``
                                         reset the list heads are empty and
                                         blocks come from the fresh counter,
                                         so no table word is read before it
                                         is written again
=======================================  ====================================  ==========================

Template store
~~~~~~~~~~~~~~

The payload keeps 4,096 rows of 256 bits (16 ``fakeram7_256x256``) with the
builder's row port first, as before. The metadata (512 entries of 419 bits)
moves from 28 register files to two copies of 2 by 2 ``fakeram7_256x256``,
so an ARM read never waits for a commit.

* ``read_copy_reg`` names the copy that ARM reads take, and both copies hold
  the same words at rest.
* In ``ST_META`` the commit writes the other copy and turns reads over to it
  on that edge. In ``ST_FINISH`` it writes the first copy. A commit therefore
  takes exactly two edges, whatever the ARM traffic.
* An ARM read and a commit write never meet on one copy. An ARM of the
  committed template on the ``ST_META`` edge reads the old word and finds
  the template invalid, as before. From the ``ST_FINISH`` edge on, every
  read finds the new word in the copy it takes.
* Templates are invalid after a reset, so copies that a reset leaves
  different are written again by the next commit before they are read.
* The valid bit of the last read leaves a flop (``meta_valid_reg``). It is
  loaded from the valid bits as they are after the edge, so it still shows
  an invalidation on the read edge and a later change to the template it
  holds. The copy select is kept in eight equal flops, one for each slice
  of the word, so that no flop drives all 419 output multiplexers.

No throughput is lost, and the commit takes no more cycles than before.
``test-tmpl_store`` commits two templates while ARM reads come on every edge,
and checks the commit time and every read that finds its template valid.

Instrumentation
~~~~~~~~~~~~~~~

The trace buffer (4,096 entries of 128 bits) keeps two entries per 256-bit
word in 2,048 words (8 ``fakeram7_256x256``, one wide and eight deep).

* An entry of even index waits in a 128-bit hold register. The entry after
  it completes the pair, which is moved to a 256-bit pair register and
  written on the next edge without a host read.
* A host read (the ``DATA0`` request) takes the port on its edge, as before.
  Reads are register requests with one outstanding, so a pair waits at most
  one edge, and the next pair is complete two edges later at the earliest.
* A read of the held entry or of a pair that waits is answered from the hold
  or pair register. An entry captured on the edge of the read is not seen,
  exactly as with the register file, so a read returns the entry as it is
  at the read.
* A restart or a reset empties the buffer and drops the held entry and a
  waiting pair. Capture that stops on an even index leaves the last entry in
  the hold register, where reads find it.
* An event on the edge of a ``CTRL`` write that stops or restarts recording
  is not stored, because the write index does not move on that edge.

Capture and readout therefore both run at full rate, and nothing is lost.
``test-instr_trace`` reads entries next to the writer during capture, among
them the held entry, waiting pairs and entries captured on the read edge,
against a reference model.

The order counters of 64 sessions sit in one RAM of 240-bit rows, five
counters of 48 bits, in four ``fakeregfile_64x64``. The retransmit counter
keeps its own RAM of flops. Register reads have no copy of the RAM and share
its read port with the updates.

* An update takes the read port for one cycle and writes its row on the
  edge after the read. A register read takes the port in the first cycle
  without an update read.
* An order counter read whose first cycle finds an update on the port raises
  ``ins_evt_hold`` (a register) in that cycle. The unit takes no order
  event while it is high, and order control keeps the event at the head of
  its queue, so the port is free for the read two cycles later at the
  latest.
* The hold is raised once per read, and reads are register requests with one
  outstanding, so it is never high on two cycles in a row.
* A retransmit counter read waits at most one cycle, because the builder
  reports one transmit event per frame.

``test-instr`` reads counters while order events come on every cycle that
the hold leaves free, and checks each answer against the bound and the
reference counts.

Order records are built in order contexts, two per tag, because order events
can reach the unit several cycles after the frame has left.

* The arm decision (``ord_open_req`` with ``rtb_rsv_ok``) opens a context,
  which takes the arm edge at once and the first-word and last-word edges
  as they happen.
* The order's final event closes the context when the order never started
  or its frame has ended. Otherwise the terminate word closes it.
* Each tag has an open, an arm and a final pointer over its two contexts.
  The final events of one tag come in arm order, so the final pointer finds
  the order's own context.
* An ARM that a session reset ends at its check opens no context and has no
  arm event, so its abort arrives while the tag's arm and final pointers are
  equal. The unit records it from the event, as it records a rejected ARM,
  and moves no pointer. A later ARM on the tag can have opened its context
  by then, and that context stays with its own order.
* Any other final event that finds no open context of its tag is counted and
  traced but makes no record.

``test-instr`` and ``test-top-reset-arm-record`` end ARMs at their check,
alone and with a later ARM on the same tag.

RX FIFO
~~~~~~~

The 512 rows of 256 bits sit in two one-port banks of 256 rows (one
``fakeram7_256x256`` each), with row bit 0 as the bank.

* The parser's row write always takes its bank, because the parser cannot
  wait.
* A row read is issued only on an edge where its bank is not written. The
  write flag is the parser's registered ``prs_rxf_wr_valid`` and the bank is
  bit 0 of the write pointer plus the registered row offset, so the decision
  is made from registers.
* Consecutive rows alternate banks, and the parser writes at most one row
  per four words, except the tail row of a segment, which can follow the row
  before it on the next edge (the other bank).

The C2H stream needs one row every two cycles. Reads are lost only on edges
where the parser writes the same bank, at most one in four, so the FIFO
still issues at least three reads in four cycles and the C2H rate is kept.
Rows are freed only after they have been read, so a write never meets a read
of the same row.

The FIFO keeps three positions around its ring of slots and rows. The parser
allocates at the write position, the reader issues rows or passes over a
discarded segment at the read position, and slots and rows go back at the
release position. A discarded segment is released as soon as the read
position has passed it and every older one is released. A delivered segment
is released when the DMA reports that its header write was answered. The
reports come in entry order and are counted in ``answered_reg``, so a report
that arrives while a discarded segment sits at the release position waits
one edge for it.

On ``rst_bus`` the read issue, the row and segment queues, the beat
alignment and the output register are emptied, and the reader stops. Once
``answered_reg`` is 0, which takes at most one edge per slot, the read
position and its row are set to the release position, and reading starts
again with the oldest entry kept. The wait keeps an entry that ``RX_PROD``
already covers from being read again.

Holding a delivered segment until its header is answered costs occupancy.
A segment now keeps its rows and slot for the time its beats take, the
payload write's round trip, the header write's round trip and one edge,
where before it gave them back when its last row read was issued. A
1,460-byte segment takes 46 rows and 92 beats, and the FIFO holds eleven of
them. At line rate one arrives every 192 cycles (1,538 bytes on the wire), so
with a write round trip of 200 cycles about three are held for the DMA, and
the rest of the FIFO still absorbs a burst. Where the round trip is so long
that the DMA writes more slowly than the line rate (250 cycles and more for
such segments), the FIFO fills as it did before, a little earlier. With
64-byte segments the 32 slots are the limit. ``test-dma-rx-rate`` measures
the payload rate also with a source that takes an entry only while the
FIFO's rows and slots have room, and finds the same rate as with an
unlimited source at every round trip it tries (the known issues list gives
the figures).

The row count, the slot count and the longest segment (``SEGMENT_MAX``,
2,047 bytes of trim and length) are parameters, and every width of the
ports and positions follows from them, so a smaller FIFO can be built for a
proof. ``ROWS`` and ``SLOTS`` are powers of two, and ``ROWS`` is at least four
times the rows of the longest segment. The bound checker asserts these
limits. ``test-rx_fifo`` runs with an
assertion that no bank is read and written on one edge, and ``test-common``
checks the banked RAM against an array model.
