Design review
=============

The plan was reviewed twice before design work by reviewers who had no part
in it and got only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. Every row below held
for the plan, and the plan was changed as the fix column says. The last
column names the test or run that covers the row. Where that test does not
exist yet, the row says so, and the gap is listed in the known issues.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An order is committed on an idle session and the peer drops it. The
       engine never learns that a frame was sent, so no retransmission timer
       starts. Persist and the ACK request bits have the same hole.
     - serious
     - The builder reports every frame it ends to the engine as a transmit
       event (session, kind, sequence range, ACK and window carried, TSval,
       good or aborted). The engine takes one event every 2 cycles.
     - ``test-top-rto-resend``, ``test-top-persist-probe``
   * - A conservative order is committed on a zero window. SND.NXT moves at
       commit, so the usable window never covers the order and the session
       deadlocks, and a later smaller order overtakes it.
     - serious
     - Every order reads SND.NXT at its start. SND.NXT moves only at the
       order's good decision, and an order starts only after its session's
       older orders have started and been decided.
     - ``test-top-zero-window``
   * - The C2H ring fills during a burst of small segments. The engine has
       already advanced RCV.NXT and ACKed, then the DMA drops the payload.
     - serious
     - Committed payload is never dropped and waits in the RX FIFO. A full
       FIFO makes the parser drop new segments before the engine sees them.
     - ``test-rx_fifo`` (unit), ``test-top-host-c2h``
   * - A delayed ACK is pending and a speculative frame carrying it is
       aborted, yet the pending bit is cleared.
     - serious
     - A pending ACK is cleared only by the good end of a frame whose ACK
       and window cover the current values. Only a good end updates
       Last.ACK.sent.
     - ``test-tcp_engine`` (unit), ``test-top-delack-abort``
   * - Host segments take every block and an order on another session has no
       retransmit copy.
     - serious
     - An order reserve that the DMA cannot take. An order takes its block
       credit at ARM, and an ARM without credit is rejected.
     - ``test-rtx_buf`` (unit), ``test-top-host-blocks``
   * - The free list is empty, a retransmission is streaming, a late ACK frees
       its blocks and the DMA refills them in mid-frame.
     - serious
     - The segment being sent is pinned until its last word or abort. The
       prepared frame and the frame being sent hold separate pins, so the
       lookup for the next frame never unpins the one on the wire, and a
       cancelled frame releases its pin.
     - ``test-rtx_buf`` (unit, a second retransmission prepared while the
       first streams), retransmit buffer checker
   * - An out-of-range ASCII value arrives with commit on the same beat. The
       range check comes after the commit has moved SND.NXT.
     - serious
     - The range check runs on the binary value in the stage after
       acceptance, so its abort meets the commit and wins.
     - ``test-order_path`` (unit), ``test-top-abort-commit-same-beat``
   * - One zero-window session collects every order slot and arms on other
       sessions stall.
     - serious
     - At most one order per session may wait for its window. A further ARM
       on that session is rejected.
     - ``test-order_path`` (unit), ``test-top-blocked-arms-stream``
   * - The FIX CheckSum trailer digits are TCP payload but had no term in
       the TCP checksum.
     - serious
     - The trailer gets its own RFC 1624 term in a registered stage, and FIX
       templates have a checksum deadline one cycle earlier.
     - ``test-order_path`` (unit), ``test-top-field-deadline``, ``make campaign``
   * - With a lane-4 start, half of each word passed the patch point a cycle
       earlier, so a field on its deadline missed.
     - serious
     - The builder places words in wire lanes before the patch point, and the
       MAC keeps exactly two registers after it.
     - ``test-order_path`` (unit, both lanes), ``test-mac_tx`` (unit),
       ``test-top-field-deadline`` (lane 0), ``test-top-lane4-deadline``
   * - With one open order at a time, a commit on its last legal edge delays
       the next ARM, giving 11 cycles per order instead of 10.5.
     - serious
     - Strategy-chosen tags allow four open orders. The next ARM never waits
       for the previous commit.
     - ``test-top-sustained-rate``, ``test-tx_rate`` (unit)
   * - The arm decision cycle held a 64:1 mux, two subtracts, a min and a
       compare after a RAM read.
     - serious
     - The metadata RAM takes its address from the accepted beat, and a
       per-session usable-window register leaves one compare.
     - ``make synth``
   * - A rejection and a deadline abort, or a session reset with four orders
       queued, owe several status beats in one cycle.
     - minor
     - A status FIFO of at least 5 entries. ``s_strat_ready`` falls while
       fewer than 5 are free.
     - ``test-order_path`` (unit), ``test-top-status-fifo``
   * - A host close sends FIN while host segments are still queued.
     - minor
     - FIN goes after the pending host segments and every armed order.
     - ``test-tx_sched`` (unit), ``test-top-fin-after-orders``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The balance slot needs two words after the last late field, but a
       template checked for a lane-0 start leaves only one word when the
       frame starts in lane 4 or gains the timestamp option.
     - serious
     - The slot must start at least 16 payload bytes after the last byte of
       any late field, which gives two words in every alignment. Template
       commit refuses anything closer.
     - ``test-order_path`` (unit, both lanes and the commit rule),
       ``test-top-field-deadline`` (lane 0), ``test-top-lane4-deadline``
   * - Data that arrives while the peer window is already closed starts no
       persist timer, so a lost window update hangs the session.
     - serious
     - The scheduler raises a blocked transmit event when an order or host
       segment waits on the peer window with nothing in flight. The engine
       starts the persist timer on it, for short windows as well as zero.
     - ``test-top-persist-probe``, ``test-tcp_engine`` (unit)
   * - Eight reserved blocks cover four open orders but not the orders of one
       round trip, so a sustained order stream is rejected after eight
       orders when host segments hold the rest of the buffer.
     - serious
     - The order reserve is a register, 1,024 blocks by default. It holds a
       round trip of 27.5 us at the full order rate. A longer round trip at
       that rate is outside the specification and rejects arms with a
       status of their own.
     - ``test-rtx_buf`` (unit), ``test-top-blocked-arms-stream``
   * - A FIN overtakes a committed order that has not started because its
       window is short, and the order is then stranded.
     - serious
     - A FIN waits until every order armed before the close has its final
       status and the pending host segments are sent.
     - ``test-tx_sched``, ``test-tcp_engine`` (unit), ``test-top-fin-after-orders``
   * - A frame aborted after its commit has already moved SND.NXT, so the
       RST that follows carries a sequence number the peer never saw.
     - serious
     - SND.NXT advances and the descriptor is pushed only at the good
       decision, the edge that places the last data word into the first MAC
       register with the commit taken. Every abort before it is honoured.
     - ``test-seq_acct`` (unit), ``test-top-order-spec-abort``, Murphi pipeline model
   * - A reset during a DMA burst leaves stale AXI beats that the next
       transfer takes as its own.
     - serious
     - The AXI master sits behind an isolation stage on its own reset
       (``rst_bus``). After ``rst`` alone it finishes open write bursts with
       strobes low and drains the beats of open reads before the DMA starts
       again.
     - ``test-dma`` (unit), ``test-top-reset-bus``, ``test-top-host-reset-core``,
       ``test-top-host-reset-bus``

Memory plan review
------------------

The plan of the memories on one-port macros (Microarchitecture, section
"Memories") got the same review.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The strategy sends an ARM on every edge while the host commits two
       templates. The first metadata write waits in a one-entry queue that
       never drains, and the second commit waits in ``ST_META`` for ever.
     - serious
     - The metadata is kept in two copies. A commit writes the copy that
       reads do not use, turns reads over to it and then writes the other,
       so it takes exactly two edges whatever the ARM traffic.
     - ``test-tmpl_store`` (commits under ARM reads on every edge)
   * - The trace buffer geometry was given as 2,048 words and as two wide by
       four deep, which is 1,024 words of 512 bits.
     - minor
     - The text gives one wide and eight deep.
     - ``test-instr_trace``
   * - A block whose link write is still queued is freed, handed out again
       and linked anew, so two writes of one address are queued. The
       release and lookup row also restated the pin rule.
     - serious
     - The queue drains oldest first and a read returns the newest queued
       word of its address. The release and lookup row defers to the pin
       rule of the buffer, which the memories do not change.
     - ``test-common`` (array model, one-edge read and write of one address,
       two queued writes of one address), ``test-rtx_buf``
   * - The RX FIFO issues a read only where the parser does not write its
       bank, which seemed to put the parser's cut-through word path in front
       of the read issue.
     - minor
     - None needed. The write flag is the parser's registered
       ``prs_rxf_wr_valid``, and the bank comes from the write pointer and
       the registered row offset.
     - ``test-rx_fifo``, ``pnr-mst_rx_fifo`` (setup slack 286.8 ps at WC)
   * - A write waiting in a queue when ``rst`` rises is dropped.
     - minor
     - Stated per unit. Retransmit tables are rebuilt from the fresh block
       counter and empty list heads, templates are invalid after a reset,
       and the trace buffer and RX FIFO restart empty.
     - ``test-top-reset-core``, ``test-tmpl_store`` (reset during a commit)

Receive protocol review
-----------------------

The reset replies, the VLAN check, the challenge ACK limit and their
registers were reviewed from the documents in the same way after they were
built.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The documents left the window end test of the reply limiters open.
       With a test of equality, a window older than a newly written, shorter
       interval runs until the tick count wraps, about 71 minutes, and an
       interval of 0 becomes 0xFFFFFFFF.
     - medium
     - The end test is "ticks since the window started, this tick included,
       at least the interval", with an interval of 0 counted as 1. The
       specification says both cases.
     - ``test-rate_limit`` (unit, random interval writes),
       ``test-top-rx-challenge``
   * - A reset reply waits behind orders while ``LOCAL_IP`` is written. Its
       header takes the new address but its queued sums hold the old one, so
       a frame with a good FCS leaves with a wrong checksum.
     - medium
     - The queued sums leave out ``LOCAL_IP``. The builder adds it in the
       layout cycle from the register that fills the header.
     - ``test-top-rx-replies``
   * - The documents did not say whether a reset reply can be aborted, or
       whether a full reply queue takes a request on the edge its oldest
       entry leaves.
     - low
     - The specification states that a reply frame is never aborted and that
       such a request is dropped and counted.
     - ``test-rst_reply`` (unit), ``test-top-rx-replies``

Found in verification
---------------------

This fault passed both reviews and was found by the seeded campaign. It is
kept here in the same form because it changed a rule of the design.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An order frame is aborted on its first word while the payload copy of
       the order before it is still being written. The retransmit buffer
       holds one order event, and the aborted frame's event cleared it, so
       the earlier copy was later stored with the next order's SEQ. Its
       retransmissions then carried another session's sequence number, the
       session stalled and its tag was never freed.
     - serious
     - An order event with no copy behind it is dropped without touching the
       waiting event. The checker of the retransmit buffer holds a waiting
       event stable until the list sequencer takes it.
     - ``test-rtx_buf-abort-behind``, ``test-rtx_buf`` (unit), ``make campaign``
       with seeds 1 and 2

Review of the retransmit pins and the header sources
----------------------------------------------------

The change that gave each prepared and each sent frame its own retransmit pin,
and that made the builder take the first header words from the registers
themselves, was reviewed from the documents by a reviewer who had no part in
it. The medium faults below were fixed or specified.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A session is reset while a segment lookup of it is in flight. The
       answer finds the head read before the flush, the segment is pinned,
       and the frame of the old connection is prepared.
     - medium
     - A reset on any edge from the request to the answer makes the answer
       not found, and the lookup's pin is dropped with it.
     - ``test-rtx_buf`` (unit)
   * - A host segment is prepared while its session streams orders with
       ``STARVE_LIMIT`` at 0. Its pin held back every release of the session,
       so the order reserve ran out and ARMs were rejected.
     - medium
     - Only a retransmission pin, whose segment is the session's head, holds
       back the session's releases. A host segment is not on the sent list.
     - ``test-rtx_buf`` (unit)
   * - An ARP reply matched against an entry's address on the edge on which
       the host rewrites that address gave the new address the old MAC.
     - medium
     - A reply skips an entry whose address is written on the same edge.
     - ``test-session_table`` (unit)
   * - A frame that starts between the writes of the two words of a MAC
       carries half of the old MAC and half of the new one.
     - medium
     - Specified rather than fixed: each word takes effect on its own edge,
       and software invalidates an entry in use before it changes its MAC.
       Listed in the known issues.
     - ``test-hdr_write`` (unit, each word alone)
   * - A session with no valid ARP entry for its next hop sends to MAC 0.
     - medium
     - Specified: frames are still sent, and software resolves the next hop
       before it opens the session.
     - ``test-session_table`` (unit)
   * - The interface did not say what a reset does to a frame that starts on
       its edge or is already on the wire.
     - low
     - Rows added to the collision table: such a frame is sent whole.
     - ``test-rtx_buf`` (unit, reset during a stream)

Review of the transmit-side changes
-----------------------------------

The changes to the send MSS, the persist timer, the order event queue and
the order records were reviewed from the documents alone, by reviewers who
had no part in them.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The event ring writes records slowly (a 200-cycle write round trip).
       Held records fill the instrumentation, which held order events, so
       order control's event queue passed 8 entries and ``s_strat_ready``
       stayed low for about 200 cycles. The commit of a speculative order
       already on the wire was refused and the frame ended ``LATE_MISS``.
     - high
     - Order events no longer wait on the record path. The instrumentation
       takes every event, and a record that finds its four places taken is
       dropped and counted. Only the strategy's own beats can fill the event
       queue, which drains one event per cycle.
     - ``test-order_path`` (event flood), ``test-instr``,
       ``test-dma-order-rate`` (event ring write round trips of 100 to 1,000
       cycles)
   * - The sustained order rate depended on the host's write latency once
       records held order events, and no budget was given.
     - high
     - Fixed by the row above, so the order rate no longer depends on the
       host. The specification states the rate at which records are kept
       (one write round trip per order) and the known issues list the loss
       above it.
     - ``test-top-sustained-rate``
   * - A 536-byte segment queued in SYN-SENT passes the check against the
       table's 536, and then leaves over the 524 that the handshake with
       timestamps brings. On a reopen the entry still held the previous
       connection's MSS.
     - medium
     - The effective send MSS is 0 in every state but ESTABLISHED and
       CLOSE-WAIT, so a descriptor of a session that is opening completes
       with ``TOO_LONG``.
     - ``test-send_mss`` (unit)
   * - A host segment completes on the edge on which ``rst_bus`` rises. Its
       completion record is dropped with the reset, so software cannot tell
       whether to submit it again.
     - medium
     - Not fixed. Listed in the known issues.
     - none
   * - A receive entry whose payload write got an AXI error is published, and
       nothing names the entry or the session.
     - medium
     - Not fixed. The specification states the outcome, and the known issues
       list it.
     - none

Review of the ISS, window, MAC and DMA write changes
----------------------------------------------------

The DMA's eight open write bursts with coalesced records and the receive
entry's error flag, the RFC 6528 ISS, receiver silly-window avoidance with
data on a SYN, and the whole-MAC commit were reviewed against the
specification by a reviewer who had no part in them. We worked through the
collisions that the changes add, resets in mid-operation and the clock
budget. The DMA, the TCP engine and the session table meet 2.56 ns in
synthesis with 73, 73 and 5 ps to spare (``synth-mst_dma``,
``synth-mst_tcp_engine``, ``synth-mst_session_table``), and ``elab-default``
passes. These collisions were worked through and found safe:

* A key or ``LOCAL_IP`` write cannot meet a hash, because the register file
  takes one access at a time and an open is answered only after F is known.
* A SYN in LISTEN reads F one edge after the passive open writes it, because
  events issue two cycles apart, which the engine's checker asserts.
* A credit return and a transmit event of one session meet in the engine's
  pipeline through its forwarding, and a frame whose window predates the
  credit leaves the ACK pending.
* A SYN-ACK whose data is trimmed to nothing still draws the handshake ACK,
  with RCV.NXT at IRS + 1.
* An ARP reply on the edge of a high-word write wins with its whole MAC.
* A write response that meets the rising edge of ``rst`` is taken by the
  isolation stage and never counted by the new DMA, and a record burst never
  crosses the ring's wrap, a page or a full ring.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``rst_bus`` rises while a receive entry's payload is partly written.
       The writer forgets the entry, but the RX FIFO still offers the rest of
       its beats with its length and sequence number, and the writer starts a
       new entry on them. In a run of the DMA writes testbench, a 600-byte
       entry was cut after 20 of its 38 beats and a 100-byte entry followed.
       The writer took the 18 beats left and the 7 of the next entry as one
       38-beat entry and then waited with its burst open. ``RX_PROD`` was
       still 0 after 3,000 cycles. With more traffic every later entry is
       framed out of step, with the payload of two segments under one header.
       The testbench hides this because its source drops a cut entry, which
       the RX FIFO does not do.
     - high
     - The RX FIFO keeps every entry until the writer reports its header
       write answered and returns its read position to the oldest entry it
       keeps on ``rst_bus``, so the cut entry is offered again from its first
       beat and nothing is lost. This replaced a first fix in which the writer
       dropped the beats left and the entry was lost. The testbench source
       rewinds as the RX FIFO does.
     - ``test-dma-writes`` (cuts after 0, 1, 16, 20, 37 and 38 of 38 beats,
       with the last beat on offer, with the header issued and after the
       release, then the cut entry and three more checked whole),
       ``test-dma-writes-random``, ``test-rx_fifo`` (bus reset in four phases
       of an entry)
   * - The C2H writer ignores ``s_rx_last`` and its comment says that the
       bound checker checks it, but the checker has no such assertion. The run
       above cut an entry and raised no assertion.
     - medium
     - Assert in the writer's checker that ``s_rx_last`` comes exactly on the
       last beat that the entry's length gives.
     - ``last_on_final_beat`` in the writer's checker, bound in
       ``test-dma-writes`` and every test that holds the DMA
   * - Software writes MAC bits 31:0 of an ARP entry, a reply for the entry's
       address arrives on that edge or later, and software then writes bits
       47:32. The reply discards the staged word, so the high-word write
       commits the software's high word over the reply's low word, a MAC that
       neither gave. ``test-session_table`` expects exactly this (0xABAB over
       0x0D0D0E0E after a staged 0x12123434 and a reply of 0x0C0C0D0D0E0E), as
       the specification's wording allows, so the rule "a MAC is committed
       whole" is broken.
     - medium
     - A reply keeps a staged low word, so the high-word write commits the
       software's whole MAC. The specification and the test's expected value
       change with it.
     - ``test-session_table`` (unit, a reply two edges and one edge before,
       on, one and four edges after the low word's edge, and one edge before,
       on and after the high word's edge)
   * - ``rst`` rises while an open is held for its hash. The register file
       drops the write it has accepted, so ``s_axil_bvalid`` never comes for
       it and the host's master waits forever. The specification does not say
       what happens to an access accepted before ``rst``. The hold adds about
       20 cycles of hashing to the time that every open's write waits for its
       answer.
     - medium
     - The specification states that ``rst`` is asserted only while the
       AXI4-Lite master is idle or is reset with the block, or the register
       file answers a held access with ``SLVERR`` on the first edge after
       ``rst``. Fixed later with the second choice, under Register port
       across resets below.
     - ``test-axil_regs``, ``test-top-regs-rst-core`` (``rst`` five edges
       into an active open's hold, and on every phase of other accesses)
   * - Software writes ``EVT_CONS`` and frees room in a full event ring, and
       a record arrives in the cycle after. The writer's full flag is
       registered, so the record is dropped and counted although the ring has
       room.
     - low
     - The writer keeps the consumer index that its full flag was computed
       from and drops no record while the index differs from it. The record
       waits one cycle and is written.
     - ``test-dma-writes`` (a state record at seven offsets around the
       ``EVT_CONS`` write)
   * - M enters the ISS at the compare stage, one edge before the edge that
       writes the session's state. The specification reads M "on the edge on
       which the ISS is chosen" and does not say which edge that is, so a
       model that takes M on the write edge is one step off when a fourth tick
       falls between the two.
     - low
     - Name the edge in the specification, the edge on which the event
       leaves the compare stage.
     - not fixed
   * - ``mst_tcp_engine`` drives ``cmd_event[EVB_WS_V]`` with two identical
       continuous assignments. Lint and ``elab-default`` accept it because
       both drive 0, but a second driver would hide a real conflict after an
       edit.
     - low
     - Delete the second assignment.
     - one assignment, in ``mst_tcp_intake`` since the engine was split
       (``lint-default``, ``elab-default``)

Review of the receive rewind, host counts and DMA register access
-----------------------------------------------------------------

The design of the receive entries kept across ``rst_bus``, the host segment
counts and the ring base alignment got the same review after it landed.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A header is answered on edge E and ``rst_bus`` rises on E+1.
       ``RX_PROD`` is reset to 0, and the FIFO has released the entry, so it
       is not written again. Software that read ``RX_PROD`` before E never
       learns of the entry and loses it.
     - high
     - ``RX_ENTRIES`` (receive registers, 0x020) counts every step of
       ``RX_PROD`` since ``rst`` and is left by ``rst_bus``. Software reads
       it after ``rst_bus`` and takes the entries up to it from the old ring.
     - ``test-rx_regs``, ``test-top-rx-entries-bus-reset``
   * - A session is reset and opened again while its host segment is read.
       The open clears the counts, and the last beat then counts the segment
       that the buffer drops in the new connection.
     - medium
     - The counts take the engine's reset strobe and leave out a segment
       whose session is reset from its header to its last beat, on the same
       edges as the buffer.
     - ``test-dma``, ``test-session_table``,
       ``test-top-host-descriptors-bus-reset``
   * - Descriptor A fails with ``BUS_ERROR``, B is kept and ``rst_bus``
       drops A's completion record. "Keep the first ``HOST_SEGMENTS``" keeps
       A and sends B again.
     - medium
     - ``HOST_DESCRIPTORS`` (session registers, 0x70) counts every finished
       descriptor. Software takes the first ``HOST_DESCRIPTORS`` as finished
       and submits the rest again.
     - ``test-dma``, ``test-session_table``,
       ``test-top-host-descriptors-bus-reset``
   * - The register file pulses its request to the DMA for one edge and
       waits for the answer. The DMA held its answer in reset under
       ``rst_bus``, so an access during ``rst_bus`` was lost and the register
       port hung until ``rst``.
     - high
     - The DMA answers on the edge after every access, reset only by
       ``rst``. A checker assertion requires the answer on the next edge.
       The port first refused the DMA region while ``rst_bus`` was high.
       Now it takes no access then, ends the open ones, and waits for the
       DMA's answer to a request that it had already issued (Register port
       across resets).
     - ``test-dma``, ``test-axil_regs``, ``test-top-regs-rst-bus``,
       ``test-top-dma-register-bus-reset``. Since ``rst_bus`` resets the
       register port's handshake, the last test expects an access taken
       before ``rst_bus`` to end without a response, and one offered in it to
       be dropped by the master's reset and served when offered again, where
       it expected ``SLVERR`` for the DMA region and service for the others
   * - A receive header write gets an error response. The entry is released
       and covered by ``RX_PROD``, but its header may not be in host memory.
     - low
     - No change in the design. The specification has software check each
       entry's sequence number against the stream, and ``STATUS`` bit 3 tells
       that a write failed. Listed in the known issues.
     - not tested, a rule for software
   * - A mutant that drops ``!rewind_want &&`` from ``read_waiting`` in the
       RX FIFO passes ``test-rx_fifo`` and ``test-rx_fifo-seed2`` and is
       caught only by the random start state.
     - low
     - A checker assertion that no read starts while a rewind waits, and a
       directed case of ``rst_bus`` held for one edge while answered entries
       are released and an entry waits at the read position.
     - ``test-rx_fifo``, ``test-rx_fifo-seed2``

Register port across resets
---------------------------

The row below was left open by the review of the ISS changes and listed in
the known issues. Its fix changes the register port's rules for both resets,
which were then reviewed in turn (next section).

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The host issues a register access and ``rst`` rises before the answer
       (an open command held for its ISS hash, a region that has not
       answered, or only the address of a write taken). ``rst`` reset the
       port's handshake, so the access was never answered and the host's
       register bus hung until the interconnect was reset. ``rst`` is a port
       of the block, and the host cannot always hold off its accesses.
     - high
     - ``rst_bus`` resets the handshake with the host's master, and ``rst``
       does not. Every access that ``rst`` meets before its response is
       valid gets ``SLVERR`` and reads 0, on the reset edge if it had
       started and on the edge after it starts otherwise, and reaches no
       region after that edge. A response already valid is kept. ``rst_bus``
       ends every open access, and the port waits for a region's answer to a
       request it had issued. The checker asserts the readies in reset, the
       payload held across ``rst``, ``SLVERR`` and 0 for a met access, one
       response per access, and an answer within two edges once a met access
       can start.
     - ``test-axil_regs``, ``test-axil_regs-seed2``,
       ``test-axil_regs-seed3`` (each phase of a read and of a write under
       both resets, a read and a write open together, ``rst`` while the
       port waits for a region after ``rst_bus``, an access on the first
       edge after each reset, and 90 resets in mid-traffic),
       ``test-top-regs-rst-core`` and ``test-top-regs-rst-bus`` (each phase
       of a read and of a write to a global, a receive and a DMA register
       under each reset at the top level, an open held for its hash under
       ``rst``, and a read-back after each case)

Review of the register port rules across resets
-----------------------------------------------

The written rules of the register port across ``rst`` and ``rst_bus`` were
reviewed from the documents alone, by a reviewer who had no part in them. We
checked each row against the RTL as it stands. The RTL already behaved as the
fixed rules say in every row, so every fix is a change of the text, with
tests and one checker assertion added. Edges are named as in the interface:
S is the start of an access, R an edge with ``rst`` high and X the first edge
of a ``rst_bus`` pulse.

These cases were worked through and held: both resets on one edge and in
either order, ``rst`` on every phase of a read and of a write, a global
response that would have become valid on R anyway, a read and a write held
together under ``rst``, ``rst`` pulses back to back, a DMA access met by
``rst`` one or two edges after its start, ``rst_bus`` over every phase, and
the readies gated by both resets without a register.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An active open is held for its hash, and ``rst_bus`` is high on S+2
       and again on S+5. A port that works out the wait for the open's
       answer again on S+5 starts a credit return taken on S+6 at once and
       takes the open's answer as its own. Also, the wait was for an answer
       not given "by" X, which could be read as before X.
     - medium
     - No change in the design. The port keeps the wait through every later
       pulse of ``rst_bus`` and ends it only on the region's answer or on an
       edge with ``rst`` high. The interface says so and counts an answer on
       X as given. A checker assertion requires every region answer to be
       owed to that region.
     - ``test-axil_regs`` (two ``rst_bus`` pulses inside one open's hold,
       three times), ``a_answer_requested`` and ``a_one_request`` in every
       test that binds the checker
   * - When the readies are high outside reset was not stated. "Every port
       accepts a transfer on the first edge after ``rst`` falls" fails for
       the register port when ``rst_bus`` falls later, or while the port
       holds a read address whose response is waiting.
     - medium
     - No change in the design. The interface gives the readies rule (one
       part of each kind held, until the host takes its response) and the
       Ports sentence and the specification now exclude the register port,
       which takes a part on the first edge after both resets are low on
       which it holds no part of that kind. The two resets may fall on
       different edges at power-on.
     - ``test-axil_regs`` (the access of the other kind on the first edge
       after each reset), ``test-top-regs-rst-core``,
       ``test-top-regs-rst-bus``
   * - A doorbell write's response waits with its ready low, and ``rst_bus``
       ends it after the DMA has sent the segment. The interface said the
       write "is undone", so software submits the descriptor again and the
       payload is sent twice.
     - medium
     - No change in the design. On X the DMA's registers return to their
       reset values, and what the DMA did before that edge stands, as the
       specification says for host segments and receive entries.
     - ``test-top-dma-register-bus-reset``,
       ``test-top-host-descriptors-bus-reset``
   * - ``rst_bus`` on X ends an open held for its hash, a read is taken on
       X+1, and ``rst`` on X+3 ends the wait. The response edge of the read
       could be read as X+4 or X+5.
     - low
     - No change in the design. The edge that ends the wait is one before
       which no access starts, so the read starts on X+4 and its ``SLVERR``
       is valid on X+5. The start rule names that edge.
     - ``test-axil_regs`` (``rst`` ends the wait with a read taken)
   * - A DMA read starts on S and ``rst_bus`` is high on S+1. A model whose
       DMA ignores the request in reset gets no answer, and the port waits
       until the next ``rst``.
     - low
     - No change in the design. The DMA section says that the DMA samples
       and answers a request on an edge with ``rst_bus`` high, with
       ``SLVERR`` and data 0, and that only ``rst`` resets its answer.
     - ``test-axil_regs`` (the DMA region under both resets),
       ``a_dma_answers_next_edge``, ``test-top-dma-register-bus-reset``
   * - A read response is valid on X-1 with its ready high, so the host
       takes it on X, while the rule said that ``rst_bus`` ends every
       access whose response is valid.
     - low
     - No change in the design. A response whose valid and ready are both
       high on X is delivered, and only the others end without one.
     - ``test-axil_regs`` (a read response taken on the first edge of
       ``rst_bus``)
   * - An ended write that started before X "was made", even one that its
       region refuses (a session configuration write in ESTABLISHED, a
       misaligned ring base, a held template, a read-only register). An
       ``ISS_KEY`` write ended by X has no response for the key to follow.
     - low
     - No change in the design. An ended access that started before X has
       the outcome that its region gave it, so a write refused with
       ``SLVERR`` changes only what the refusal sets. A DMA access that
       started on X-1 is sampled on X and changes nothing. An ended key
       write takes effect for the open commands taken after X.
     - ``test-axil_regs`` and ``test-top-regs-rst-bus`` (global and region
       writes ended after their start, read back). Refused writes ended by
       ``rst_bus`` are not tested
   * - A template payload write is met by ``rst`` after the template store
       wrote its memory and before it answered. The host gets ``SLVERR``,
       and what a later read of the word returns was not stated.
     - low
     - No change in the design, because the store writes the row before it
       answers and holding the write back would change the template store.
       The interface (Template window) says that a met payload write or
       commit may have reached the memory, and that a read returns the word
       before it or the word it wrote. The specification's "nothing reads a
       location before writing it" now covers the engines only.
     - not tested, listed in the known issues
   * - The specification said that the interface gives the edge of every
       register response, but the session, command, template, counter,
       trace, ARP and receive regions have no stated latency, so a slow
       answer cannot be told from a hang.
     - low
     - No change in the design. The interface's own figures bound only the
       global, unmapped and DMA accesses and the accesses that a reset
       meets, so the specification's claim is reduced to those cases.
     - listed in the known issues
   * - The master is reset two edges before ``rst_bus`` rises and issues a
       read that takes an older read's data, or ``rst_bus`` rises while the
       master is not reset and the master waits for a dropped response.
     - low
     - No change in the design. The interface states the integration rule:
       ``rst_bus`` is high on exactly the edges on which the host's master
       is in reset.
     - not tested, a rule for the integrator. Every testbench master
       follows it

Review of the message-rate throttle plan
----------------------------------------

One reviewer who had no part in the plan read the requirements, the throttle
plan and the block's specification, and worked cases through it. Every row
held for the plan, and the plan was changed before the unit was written.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Burst 1: an ARM takes the token and waits for its commit, a refill
       fills the bucket, a second order is sent, then the first commits.
       Two frames leave against a burst of 1, and with four tags held,
       burst + 4.
     - serious
     - Open orders hold their token by a bit of their slot, and a refill
       stops at ``THR_BURST`` less the holds.
     - ``test-top-thr-burst-held``, the throttle's bound checker,
       ``formal-unit-order_throttle.prove``
   * - Free count 1: the scheduler starts a host lookup, an ARM reserves the
       token, then the host frame starts and takes it as well (count -1).
     - serious
     - A host frame takes its token when it is prepared, from the
       registered count, waits a cycle behind an ARM of its session in the
       check stage, and returns the token when it is cancelled.
     - ``test-top-thr-host-race``, ``test-order_throttle``
   * - With ``THR_HOST``, a queue of host segments takes each refill within
       cycles, so every ARM is throttled for the whole queue. Or a flood of
       ARMs takes each refill and a heartbeat never goes.
     - serious
     - While a host segment waits, every second refill goes to a host credit
       that ARMs cannot see.
     - ``test-top-thr-host-share``
   * - The period countdowns sat in an unreset register file, so the first
       refills came at a random time after ``rst``, and a new
       ``THR_PERIOD`` waited for the old countdown.
     - serious
     - The countdowns are reset flops, loaded at the open, at the enable
       and by a ``THR_PERIOD`` write.
     - ``test-top-thr-from-reset``, ``test-top-thr-from-reset-random``
   * - ``THR_*`` writes were refused while the session is open. Once they
       were allowed, a lowered burst left the count high for up to a tick,
       and enabling with four unthrottled orders open let six frames out
       against a burst of 2.
     - serious
     - ``THR_*`` is writable while the session is open, a lowered burst
       clamps on its write edge, only slots with a hold bit return a token,
       and the enable load is ``THR_BURST`` less the holds.
     - ``test-top-thr-mid-traffic``, ``test-order_throttle``
   * - A host segment that waited for a token raised the blocked event, so
       the persist timer sent window probes on an open window.
     - minor
     - A token wait raises no blocked event.
     - ``test-top-thr-host-persist``, ``test-tx_sched``
   * - The counter row (4 x 48 bits) filled its three register files, so a
       fifth counter needed four per copy, two more macros.
     - minor
     - The register-read copy of the counter RAM is removed. Register reads
       share the one read port, and the instrumentation holds the order
       event queue for a cycle so that a read is never starved.
     - ``test-top-thr-counters``, ``test-instr``, and the macro count in
       the physical design note

Review of the registered resets
-------------------------------

Both resets used to reach every register straight from their ports, and the
register port's readies followed them without a register. The block now
registers each reset once as it enters, in a copy for each unit, and the
documents read a reset that is high on edge E as one whose port was sampled
high on the edge before E. One reviewer who had no part in the change read
the requirements and the changed specification and interface, and worked
cases through them. The table holds the faults found, each fixed in the
documents before the testbench followed them.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A one-edge ``rst_bus`` pulse is shared with the interconnect on the
       AXI link. The DMA raises an address on the edge of the port, the
       interconnect, out of reset on the next edge, takes it, and the DMA
       is reset on that edge and never sends its data.
     - serious
     - Every neighbour is reset on exactly the edges on which the block's
       reset that covers its port is high, or shares the port signal, and
       then every pulse lasts at least two edges (Interface, Ports).
     - The testbench's host memory, register master and strategy driver
       follow the first way; the second is not tested (known issues)
   * - The specification still said that both resets act on the edge and
       that the cycle counter counts from the fall of ``rst``, so a model
       written from it would stamp every event one edge early.
     - medium
     - The specification's Reset section states the convention and the
       edge that loads the counter's 1, the second edge on which the port
       is sampled low.
     - ``test-top-instr-timestamps``, ``test-top-thr-from-reset``,
       ``test-top-reset-arm-record``
   * - "Falls on the first edge after the port is sampled low" and the
       readies rule named two different first edges for an access after a
       reset.
     - medium
     - A reset is high or low on an edge by its port on the edge before,
       and it falls between its last high and its first low edge.
     - ``test-top-reset-core``, ``test-top-regs-rst-core``,
       ``test-top-regs-rst-bus``
   * - A status beat or an AXI response raised on the edge on which a
       shared one-edge pulse is sampled reaches a neighbour that has just
       been reset, and at power-on the outputs are unknown for a longer
       time than the old text said.
     - medium
     - The same neighbour rule, and the interface says that the outputs are
       unknown until an edge with a reset high has passed.
     - ``test-top-reset-core``, ``make gate`` (from unknown state)
   * - The microarchitecture note still said that ``rst_bus`` is not
       registered and that the readies follow the resets directly.
     - low
     - Both passages now speak of the unit's copy.
     - text only
