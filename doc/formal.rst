Formal proofs of the units
==========================

We prove five units with SymbiYosys, each at the smallest size that still
shows the property: the common FIFO, order control, the receive payload FIFO,
the AXI isolation stage and the message-rate throttle. The sequence accounting proof that the
specification asks for runs beside them.

Each unit has a harness in ``dv/formal/<unit>`` that drives every input of the
unit freely, constrains the neighbours with a few assumptions, and checks the
properties with immediate assertions. Every property proved here is also
written as a concurrent assertion in the unit's bound checker, so it runs in
the unit's simulation test as well.

The proofs use three engines:

* ``abc pdr`` for unbounded proofs of the smaller models,
* ``smtbmc`` k-induction where we wrote the helper invariants that make the
  properties inductive,
* ``abc bmc3`` or ``smtbmc`` for bounded proofs, which state their depth.

A proof that ends undecided or past its time limit fails the run, so it is
never counted as a pass.

Running
-------

``make formal`` runs every job below and the sequence accounting proof
(``seq_acct.prove``), and CI runs it. ``make formal-units`` runs every unit
job. A single job runs as ``make formal-unit-<unit>.<task>`` (for example
``make formal-unit-fifo.ram4``), with its log in
``build/formal/<unit>_<task>.log``. The jobs are independent and
single-threaded, so ``make -j`` runs them side by side, and the six longest
are started first.

Common FIFO
-----------

``mst_fifo`` is proved in both of its forms. The flop form is proved at
depths 3 and 4, so that the pointer wrap at a depth that is not a power of two
is covered. The RAM form is only built above 4,096 bits, so it is proved at
width 1,025 and depth 4 with the RAM wrapper replaced by a registered-read
model that keeps the two low data bits. The FIFO never looks at its data, so
two bits are enough to tell the entries apart.

The harness follows one entry, chosen freely, from push to pop. It records
the number of entries ahead of it and checks that it leaves exactly when that
number reaches zero, with its own data. Because the entry is chosen freely,
this covers loss, duplication and reordering of every entry.

===========================================  ==========================================
property                                     checker assertion
===========================================  ==========================================
tracked entry leaves in order with its data  ``a_tracked_order``
tracked entry is still counted               ``a_tracked_inside``
``count + free == DEPTH``, count in range    ``a_count_free``, ``a_count_range``
count steps by push minus pop                ``a_count_step``
ready exactly when not full, low in reset    ``a_ready_full``, ``a_no_accept_in_reset``
valid and data held until taken              ``a_valid_held``, ``a_data_held``
valid follows a non-empty count              ``a_valid_follows``
===========================================  ==========================================

Valid follows a non-empty count in the same cycle in the flop form and within
three cycles in the RAM form. Three is exact, because two fails.

Order control
-------------

``mst_order_ctrl`` has no size parameters, so it is proved at full size with
four tags. The environment is kept small:

* sessions 0 and 1 only, for the strategy and for session resets,
* no strategy opcode 3,
* a patcher done only for a tag whose frame has started and not yet been
  reported done, with a bad code between 1 and 4,
* every other input free in every cycle, including template metadata,
  window, reserve and range results, the throttle's configuration and host
  pulses, and the event hold ``ins_evt_hold``.

The throttle unit is cut out of this harness. ``mst_order_throttle_free.v``
in the harness folder replaces it with a module of the same ports whose
outputs are free in every cycle (``anyseq``), and no output is constrained.
Order control only routes the read-back and host outputs, and its own
properties must hold for every answer of the ARM check, so the cut loses
nothing that these jobs prove. With the real unit at 64 sessions in the
harness, the ``prove`` job stopped before its engine started, because the
AIGER model could not be written ('x' bits in the design), so the throttle's
own token rules are not proved here.

The port view of ownership counts, per tag, the final status beats still owed:
one for each order opened (``ord_meta_rd_en``), less each final beat seen on
``m_strat_status``. ``REJ_TAG`` and ``PROTOCOL`` beats are not final. The
properties are:

* an ARM opens a new order exactly when its tag is free, and a tag only
  becomes busy on the edge after such an ARM,
* the owed count is never below the tag's busy bit, so no final beat comes
  while its order is still open,
* the final beat of a freed tag arrives within 10 cycles,
* the status queue never drops an entry, and ``s_strat_ready`` is high exactly
  when the queue holds three entries or fewer and the event queue with its
  input stage eight events or fewer,
* the event queue to the instrumentation never drops an entry,
* the status queue count plus the number of busy tags never exceeds 8,
* an ARM takes a token only when it opens an order that outlives its check
  edge, never when the check answers throttled, and a throttled ARM asks for
  no block and opens nothing,
* the slots holding a token are exactly the OPEN and ACTIVE slots, and only
  they report an end to the throttle, a ``SENT`` end being one of them,
* an order event presented while ``ins_evt_hold`` is high is presented
  again, unchanged, in the next cycle.

A tracked order, chosen freely at its ARM, adds the order id: its final beat
is the first final beat on its tag after the older ones, it carries the id the
ARM took, and no second final beat with that id follows.

``order_ctrl.spec_protocol`` proves the interface rule that a ``PROTOCOL``
beat on a tag unused since reset carries order id 0, by k-induction at depth
6. The helper invariants that make it inductive are proved with it: a tag
with no ARM since reset holds id 0 and is free, every entry of the status
queue whose tag is unused has id 0, and so has the output register. The job
leaves out the other order control properties, which ``order_ctrl.prove``
and ``order_ctrl.bmc`` check, because the event queue's no-drop property does
not close by k-induction without more helpers. With them, under ``abc pdr``,
the job passed in 173 s at a load of 7 to 18 and had not finished after 20
minutes at a load of 50.

==============================================  =============================================================================
property                                        checker assertion
==============================================  =============================================================================
ARM opens exactly a free tag                    ``a_arm_opens_free_tag``
busy only after an ARM                          ``a_busy_from_arm``
owed count covers the busy bit                  ``a_owed_range``
no final beat while the order is open           ``a_final_after_free``
final beat within 10 cycles                     ``a_final_in_time``
tracked order: no early beat, its id, one beat  ``a_tracked_no_early_final``, ``a_tracked_final_id``, ``a_tracked_one_final``
no status drop, ready rule                      ``a_no_status_overflow``, ``a_ready_rule``
no event drop                                   ``a_no_event_overflow``
token take at the check, throttled ARM          ``a_take_at_check``, ``a_take_not_throttled``,
                                                ``a_take_unless_ended``,
                                                ``a_throttled_reserves_nothing``,
                                                ``a_throttled_opens_nothing``
token owners are the open slots                 ``a_holders_are_open_slots``, ``a_end_of_holder``,
                                                ``a_sent_is_end``
no event while held                             ``a_no_event_while_held``
``PROTOCOL`` id 0 on a tag unused since reset   ``a_protocol_unused_id``
==============================================  =============================================================================

Receive payload FIFO
--------------------

``mst_rx_fifo`` is checked at two sizes from one harness. The delivery
properties are proved by k-induction at a reduced size (``rx_fifo.prove``).
The row accounting is proved, and every property is checked to depth 13, at
a larger size that keeps the longest segment of the block
(``rx_fifo.rows``, ``rx_fifo.bmc``).

============================  =========  ==================  ====================
parameter                     block      ``rows``, ``bmc``,  ``prove``,
                                         ``cover``           ``small_cover``
============================  =========  ==================  ====================
``ROWS``                      512        128                 8
``SLOTS``                     32         2                   2
``SEGMENT_MAX`` (bytes)       2,047      2,047               63
trim plus length of a commit  1,460      1,460               63
rows of a committed range     1 to 46    1 to 46             1 or 2
C2H beats of a segment        1 to 92    1 to 92             1 to 4
sequence values               all        4 low bits          2 low bits
session values                all        2 low bits          2 low bits
============================  =========  ==================  ====================

The RAM wrapper is replaced by a registered-read model that keeps one byte at
a freely chosen row, in lane 5 or lane 21, and reads every other byte as
zero. One lane in each half of the row is enough, because the trim is free
and moves the byte to every position of a beat. With the low lane bits fixed,
the other data bits of the RAM model fold to zero, which halves the bounded
job's model.

The harness keeps a record of every allocation in allocation order: its rows,
whether the parser kept it, and the engine's decision (commit, trim, length,
sequence). The parser and engine follow the rules that the checker already
asserts: writes only into free rows, allocations only with a free slot and
enough rows, a publish and a decision only for a live slot that is not yet
decided, and a committed range inside the allocated rows and no longer than
the limit in the table. The DMA answers a header only for the oldest
delivered entry that has left the FIFO whole since the last bus reset and is
not yet answered, and never while ``rst_bus`` is high. ``rst_bus`` is free in
every cycle, and the C2H side takes no beat while it is high.

Beside the records, the harness follows the read position and asserts that
the release position never passes it, that a delivered entry is released
only after its answer, that the unit's count of answers equals the answered
entries it keeps, that a rewind happens only with that count at 0 and
leaves the read position on the release position, and that after a rewind
the beats start again with the oldest entry kept.

The length limit is needed. The unit adds trim and length in 11 bits to find
the last row, so a committed range that ends past byte 2,047 wraps that sum.
The proof found this with a range of 25 plus 2,031 bytes, which read two rows
and moved on to the next segment. The receive MAC limits a frame to
``MST_MAX_FRAME`` (1,518 bytes), which leaves at most 1,460 bytes of TCP
payload, so the limit holds in the block. This proof does not check the MAC.

The properties are:

* ``rxf_free_rows`` equals the row count less the rows of the allocations not
  yet retired, so every allocation frees its rows exactly once,
* an allocation is retired only after its decision, and in allocation order,
* every C2H beat belongs to the oldest delivering allocation that has not
  finished, with its session, sequence, length, keep mask and last flag,
* the kept byte appears at its offset in that beat with its value.

In simulation the checker keeps the same records against the real RAM, with
the kept byte at row ``ROWS - 3``, lane 21.

================================================  ======================================
property                                          checker assertion
================================================  ======================================
free rows against the records                     ``a_rows_accounted``
retire in order, after the decision               ``a_retire_decided``, ``a_slots_live``
beat belongs to the oldest delivering allocation  ``a_beat_expected``
session, sequence, length, keep and last          ``a_beat_fields``
kept byte at its offset                           ``a_tracked_byte``
================================================  ======================================

Induction at the reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rx_fifo.prove`` passes the base case and the induction step at depth 3, so
every property holds in every reachable state of the reduced FIFO under the
environment above, however long the run. This covers every wrap of the rows
and slots, every hand-over from one segment to the next, the release
position and the rewind on ``rst_bus`` in any cycle. The harness then
remembers 2 allocations (``ENTRIES``), which is enough because no more than
2 are ever live and every record it reads belongs to a live one.

The properties are not inductive alone, so the harness adds helper
invariants over the unit's state (``HELPERS``), and the proof checks them
too:

* both internal queues keep their count, pointers, valid, full and free
  flags consistent, and the row queue plus the RAM read in flight hold at
  most four rows,
* the slot registers of every live entry equal its record, and the RAM
  model's byte equals the record of the entry that holds its row,
* the descriptor queue holds, in order, exactly the delivering entries from
  the one at the output to the one being read, each with its own length,
  trim, session and sequence, and none of them sent or answered,
* the read issue's row, last row and half flags match the entry at the read
  position,
* the output register, ``seg_started_reg``, ``rem_reg`` and the hold register
  match the beats already sent of the head entry, and ``lo_taken_reg`` the
  half that comes next,
* walking from that half through the row queue and the RAM read in flight,
  each row is the next row of the queued entries, with its half flags and
  data, and the walk ends on the row the read issue will read next,
* while a rewind waits, the queues, the read issue and the output are empty,
  and every live entry that has been sent has been answered.

The control part of these invariants is also in the checker and runs in
simulation at full size: ``a_issue_in_segment``, ``a_issue_described``,
``a_row_queue_room``, ``a_empty_until_rewind``, ``a_last_beat_alone``,
``a_hold_described``, ``a_lo_taken_queued``, ``a_mid_segment``,
``a_desc_head_expected`` and ``a_remaining_bytes``. The row walk and the RAM
model's byte depend on the harness's RAM model and stay in the proof.

``rx_fifo.small_cover`` shows that the environment reaches the cases the
proof is meant for (smtbmc, depth 40):

=====================================================================  =====
case                                                                   step
=====================================================================  =====
last beat of a four-beat segment, with the kept byte in it             13
a rewind that takes back two read entries, the later one sent whole    13
first beat of a segment of three beats or more after one of the same   14
a segment sent again after ``rst_bus`` in its middle, from trim 25     18
last beat of the third segment, whose rows wrap past row 7             21
=====================================================================  =====

The reduced size leaves out the following:

* With 2 slots the descriptor queue holds at most 2 entries, so the read
  issue never waits for room in it. That wait needs more than 4 slots.
* A committed range spans at most 2 rows and 4 beats. Longer segments pass
  the same row and beat logic more times, with wider row offsets
  (``first_row_offset`` up to 45 under the 1,460-byte limit).
* Positions are 4 bits wide and ``rem_reg`` 6 bits, against 10 and 11 bits
  at full size, so the wrap of the wider counters is not proved.
* Sequence and session values carry their 2 low bits only, and the RAM model
  keeps one byte. The unit only moves these fields, but a fault confined to
  their upper bits would be missed.
* ``SEGMENT_MAX`` of 63 never reaches the 11-bit wrap of trim plus length,
  which the assumption above excludes at full size as well.

AXI isolation stage
-------------------

``mst_axi_iso`` is proved with 4-bit addresses, 8-bit data and 1-bit ids, and
with full 8-bit burst lengths. The DMA model keeps one read burst and up to
``WRITES`` write bursts open (1, or 8 as the DMA does), sends the W beats of a
burst after its AW and before the next AW with ``WLAST`` on the last one, and
forgets all of it in ``rst``. The slave model answers only what is due, holds
a response until it is taken, and lets no ready or due response stay low for
more than one cycle. ``rst`` and ``rst_bus`` may be asserted in any cycle,
with bursts open on either side. ``rst_bus`` resets the stage, the link and
the slave model together, and the DMA model as well, because the DMA is reset
with the link in the block.

The properties are:

* every W beat on the link belongs to an AW already shown, a burst has exactly
  ``awlen + 1`` beats and ``WLAST`` is on the last,
* at most one write burst on the link still owes W beats,
* filler beats after a DMA reset carry no strobes,
* when ``quiet`` rises, nothing of the earlier DMA life is open on the link
  (no AW shown, no W owed, no B or R due),
* nothing is accepted from or sent to the DMA in reset or while not quiet,
* in ``rst_bus`` the DMA side is closed, and on the edge after it the stage
  is quiet with no AW or AR shown and no beat or response owed.

==========================================  =============================================================================
property                                    checker assertion
==========================================  =============================================================================
W beat only after its AW                    ``w_after_aw``
``awlen + 1`` beats, ``WLAST`` on the last  ``w_burst_length``
one write burst open                        ``one_write_burst``
filler beats without strobes                ``filler_no_strobe``
nothing open when quiet rises               ``quiet_link_clean``
DMA side closed in reset and until quiet    ``no_request_in_reset``, ``no_response_in_reset``, ``no_write_data_in_reset``
DMA side closed in ``rst_bus``              ``closed_in_bus_reset``
clean link after ``rst_bus``                ``clean_after_bus_reset``
==========================================  =============================================================================

With at most one cycle of slave delay, the stage stays not quiet for at most
``2 * (L + 1) + 3`` cycles, where ``L`` is the longest ``awlen`` or ``arlen``
of the cut bursts. We proved this bound at ``L`` = 3 (11 cycles) and
``L`` = 7 (19 cycles), and both bounds are exact. At the full length of 255 the
same rule gives 515 cycles, which we have not proved. The checker keeps its
looser ``drains`` bound of 4,096 cycles, because the simulation memory model
can stall longer.

Sequence accounting
-------------------

``mst_seq_acct`` is proved with 2 sessions and an 8-bit sequence space, the
size the specification names. The harness reads the unit's own bound checker
(``mst_seq_acct_chk``), so the proved properties and the simulation
assertions are the same text. The environment keeps every window below 124
bytes, sends new data only inside the usable window, opens a session with
SND.UNA at most one behind the ISS, and sends at most one SYN and one FIN per
open. The checker keeps a reference SND.NXT and SND.UNA per session and
asserts that the unit's registers and read ports equal them, that aborted
frames never move SND.NXT, and that the usable window is exact.

Message-rate throttle
---------------------

``mst_order_throttle`` is proved with 2 sessions, its four order slots and
one host frame. Every input is free in every cycle, including
``THR_TICK_CYCLES`` from 2 to 65,535, every ``THR_BURST`` from 1 to 1,023 and
every ``THR_PERIOD`` above 0. The one exception is ``host_served``, which is
tied low, because the unit uses it only to mask ``host_pending``, which is
free, as is ``host_behind``. The neighbours keep these rules:

* an ARM is checked only on a free slot, whose session input is the ARM's
  session from the check on, and it takes a token only when
  ``chk_throttled`` is low,
* an order ends only while its slot is open, and the slot stays busy, with
  its session, through the edge after its end, so the next ARM on the tag is
  checked two edges after the end at the earliest,
* the scheduler holds one prepared host frame, ends it with a return or a
  spend, and prepares one only where ``host_ok`` is high.

The harness keeps its own copy of ``THR_EN``, ``THR_HOST``, ``THR_BURST`` and
the holds, and a ghost count of tokens per session. A refill that the unit
adds raises the count by one, and every spend of a held token lowers it by
one. The harness registers each order end itself, and the spend or return
and the end of the hold come on the next edge, as the specification gives
them. An open or an enable load sets it to ``THR_BURST`` or to the holds,
whichever is larger. After every edge the count is brought down to the
larger of ``THR_BURST`` and the holds, first with the old ``THR_BURST`` and
then, on a ``THR_BURST`` write, with the new one. This covers the clamp of a
lowering write and the returns that meet a session over its burst, which
are dropped so that F and C stay 0 until enough holds end.

The unit registers an accepted take for one edge before it reaches the free
count, so the harness counts that token as a hold and not as free, as the
ARM check sees it. The properties are:

* F is never below 0,
* F + C + holds is at most ``THR_BURST``, or the holds exceed
  ``THR_BURST`` and F and C are both 0,
* F + C + holds equals the ghost count on every edge, so no token is created
  or lost,
* a refill is added only while the ghost count is below ``THR_BURST``.

``order_throttle.prove`` passes by k-induction at depth 1 with bitwuzla.
With yices the induction step of the throttle, whose bucket logic builds
every host move ahead of the late pulses, gave no answer in 15 minutes,
where bitwuzla answers in under two. The helper
invariants that make it inductive are proved with it: the unit's hold bits,
registered ends, host hold and configuration equal the harness's copies, a
registered take belongs to an open slot of its session that has no hold bit
yet and no end waiting, a held slot is busy, and the flags ``zero_reg``, ``one_reg`` and ``over_reg`` agree with
the count and the holds.

=============================================  ==================================
property                                       checker assertion
=============================================  ==================================
F never below 0                                ``a_free_not_negative``
level within ``THR_BURST``, F and C 0 over it  ``a_level_in_burst``
level equals the ghost count                   ``a_tokens_conserved``
hold bits follow takes and ends                ``a_holds_tracked``
refill only below ``THR_BURST``                ``a_no_refill_at_burst``
count flags and the over-burst flag            ``a_count_flags``, ``a_over_flag``
=============================================  ==================================

``order_throttle.cover`` limits ``THR_BURST`` writes to 3, ``THR_PERIOD`` to
3 and ``THR_TICK_CYCLES`` to 4, so that refills come within a few edges
(smtbmc, depth 24):

=========================================================  ====
case                                                       step
=========================================================  ====
a take on the edge of a lowering ``THR_BURST`` write         3
a refill lost at the burst                                 4
two returns to one session on one edge                     5
a return while the session is over its burst               5
a refill lost on the spend edge of the visited session     5
a take on a tag two edges after its order ended            5
a refill that brings the level to the burst                6
a refill to the host credit                                7
a refill to the host credit with only ``host_behind`` set  7
a host frame prepared from the credit                      8
=========================================================  ====

The proof leaves out the following, which the unit test checks against its
reference model at 64 sessions:

* when the scan visits a session, the countdown and the choice of F or C for
  a refill (the harness takes the refill from the unit),
* that ``chk_throttled`` and ``host_ok`` are low only when they must be. The
  proof does show that a take or host preparation they allow never drives F
  below 0,
* the read-back registers.

Results
-------

The table gives the results of ``make formal`` with three jobs at a time
on ``c825ce9``, 1,327 s in all. The run shared the 8 cores with layouts and
tests (a load of 10 to 30), so the run times are above those of an idle
machine. ``order_ctrl.bmc`` took 1,205 s of its 1,800 s limit, most of it
in its last step, because order control now forms its slot logic once for
every outcome of the late answers.

========================  ================================  ======================  ===============  ===========  ===========
job                       properties                        size                    engine, depth    result       run time
========================  ================================  ======================  ===============  ===========  ===========
fifo.flop3                all FIFO properties               flops, depth 3          ``abc pdr``      proved       under 1 s
fifo.flop4                all FIFO properties               flops, depth 4          ``abc pdr``      proved       under 1 s
fifo.ram4                 all FIFO properties               RAM form, depth 4       ``abc pdr``      proved       5 s
fifo.flop4_cover          pop when full, push and pop one   flops, depth 4          smtbmc, 16       all reached  under 1 s
                          below full, deepest entry out
fifo.ram4_cover           the same                          RAM form, depth 4       smtbmc, 16       all reached  under 1 s
order_ctrl.prove          ARM opens only a free tag, busy   4 tags, 2 sessions      ``abc pdr``      proved       52 s
                          only after an ARM, no status
                          drop, ready rule, queue plus
                          busy tags at most 8, token
                          take and owners, event hold
order_ctrl.bmc            all order control properties,     4 tags, 2 sessions      ``abc bmc3``,    bounded      1,205 s
                          with owed counts, 10-cycle                                13
                          latency and the tracked id
order_ctrl.cover          tracked order done, queue at 5,   4 tags, 2 sessions      smtbmc, 16       all reached  62 s
                          four busy tags and a start, a
                          ``REJ_THROTTLED`` beat
order_ctrl.spec_protocol  ``PROTOCOL`` id of a tag unused   4 tags, 2 sessions      smtbmc           proved       23 s
                          since reset is 0                                          k-induction, 6
rx_fifo.rows              rows freed once, retire order,    128 rows, 2 slots       smtbmc           proved       5 s
                          retire after decision, release                            k-induction, 6
                          behind read and after answer
rx_fifo.bmc               all receive FIFO properties,      128 rows, 2 slots,      ``abc bmc3``,    bounded      67 s
                          with beats, the kept byte and     lanes 5 and 21          13
                          rewinds
rx_fifo.cover             kept byte in a third beat, odd    128 rows, 2 slots,      smtbmc, 24       all reached  13 s
                          trim on the fourth allocation     lanes 5 and 21
rx_fifo.prove             all receive FIFO properties and   8 rows, 2 slots,        smtbmc           proved       159 s
                          the pipeline helpers              63-byte segments        k-induction, 3
rx_fifo.small_cover       four-beat segment, hand-over,     8 rows, 2 slots,        smtbmc, 40       all reached  15 s
                          replay after ``rst_bus``, ring    63-byte segments
                          wrap, rewind of two entries
axi_iso.prove             all stage properties except the   full burst length       smtbmc           proved       1 s
                          quiet bound, ``rst_bus`` in any                           k-induction, 4
                          cycle
axi_iso.len3              the same, and quiet within 11     bursts up to 4 beats    ``abc pdr``      proved       5 s
axi_iso.len7              the same, and quiet within 19     bursts up to 8 beats    ``abc pdr``      proved       7 s
axi_iso.open8             the same, and quiet within 40,    eight write bursts of   ``abc pdr``      proved       68 s
                          with eight write bursts open      up to 2 beats
axi_iso.cover             quiet after open bursts, filler   bursts up to 4 beats    smtbmc, 20       all reached  1 s
                          WLAST, drained read, ``rst_bus``
                          during a write
axi_iso.cover8            ``rst`` with eight write bursts   eight write bursts of   smtbmc, 48       all reached  5 s
                          open, and all of them drained     up to 2 beats
seq_acct.prove            sequence accounting checker       2 sessions, 8-bit       smtbmc           proved       120 s
                                                            sequence space          k-induction, 2
order_throttle.prove      bounds, token conservation,       2 sessions, 4 slots,    smtbmc           proved       122 s
                          refill below the burst            bursts up to 1,023      bitwuzla,
                                                                                    k-induction, 1
order_throttle.cover      take at a lowering write, lost    2 sessions, bursts      smtbmc, 24       all reached  20 s
                          refill, returns over the burst,   up to 3
                          refill and take of the credit,
                          refill lost on a spend, early
                          re-arm of a tag
========================  ================================  ======================  ===============  ===========  ===========

The k-induction proofs carry helper
invariants that tie the unit's pointers and counts to the harness records,
and those are checked as well. A bounded result holds for every input
sequence of that many cycles from reset.

We checked that the proofs can fail by running them on edited copies of the
RTL. A read pointer that does not wrap at depth 3 and a RAM-form buffer that
takes a fourth read each gave a counterexample, and a filler ``WLAST`` one
beat late left ``axi_iso.prove`` unproved, as did a copy in which
``rst_bus`` leaves the beat count of the stage unchanged. The stage with
its former 3-bit response count fails ``axi_iso.open8``.
``order_ctrl.spec_protocol`` gave a counterexample on a copy whose order ids
reset to 1 and on one whose ``PROTOCOL`` beat carries the ARM count, the
second at step 4, which is why its depth is 6 and not the 3 that the
induction needs. ``order_ctrl.prove`` failed on a copy whose ARM takes a
token even when its order ends on the check edge, and on one whose event
queue reads past its head while ``ins_evt_hold`` is high. We also inverted
several of the new concurrent assertions in their unit tests, and each one
fired.

Five edited copies of the throttle on ``a6a9dbd`` each left
``order_throttle.prove`` unproved, and a bounded run of the same harness
(depth 24, the cover task's limits) found each fault from reset:

==============================================================  ===========================  ====
edit                                                            first failing assertion      step
==============================================================  ===========================  ====
a refill added with the level at ``THR_BURST``                  refill only below the burst  3
a take on the edge of a lowering write clamps F to 0, not to    F never below 0              4
the take's token
a return counted for an order that ends ``SENT``                ghost count                  5
returns over the burst reach F in full                          bounds and ghost count       5
returns taken on the edge of the end, not the edge after it     bounds and ghost count       4
==============================================================  ===========================  ====

Bounded proofs
--------------

Two jobs are bounded. We tried k-induction on ``order_ctrl.bmc`` with the
helper invariants above, and at depth 20 it had not closed after 20 minutes,
so it stays bounded. ``rx_fifo.bmc`` runs at the larger size beside the
induction proof at the reduced size (``rx_fifo.prove``), because it keeps the
wider positions and longer segments that the reduced size leaves out.

``order_ctrl.bmc`` runs 13 cycles. Its properties reduce to facts that are
proved without a bound, plus the status queue:

* The final beat of a freed tag is pushed on the edge that frees the tag, and
  only older entries and finals of other tags freed on the same edge are
  ahead of it. ``order_ctrl.prove`` shows, for every reachable state, that the
  queued entries plus the busy tags number at most 8, and the freed tag was
  one of them, so at most 7 entries are ahead.
* The queue pops one entry on every edge and keeps the push order, so the
  beat leaves at most 7 edges after its push, plus the output register.
  The 10-cycle limit therefore holds with margin.
* The tracked order's id is written into its slot only at its ARM, and
  ``a_arm_opens_free_tag`` (unbounded) refuses an ARM on a busy tag, so the id
  cannot change while the order is open, however long it stays open.

13 cycles hold reset, an ARM, a refusal that frees the tag on the next edge
and the full 10-cycle window after it, so each property can fail inside the
bound. The queue's pop and order rules are checked by this bounded job and by
the unit tests, not by an unbounded proof.

``rx_fifo.bmc`` runs 13 cycles, steps 0 to 12 with reset in step 0. A C2H
beat is first seen in step 10, because an allocation, its publish and its
decision take three edges, and the segment then passes the slot registers,
the read issue, the RAM, the row queue, the hold register and the output
register. We found the first step of each case with cover properties on the
same harness (``rx_fifo.cover``, smtbmc, depth 24):

=====================================================  =====
case                                                   step
=====================================================  =====
first beat of the first segment                        10
second beat of a segment                               11
first beat of a segment behind a discarded one         11
last beat that is the third, with the kept byte in it  12
first beat of a segment behind one of two or more      13
=====================================================  =====

So at the larger size the bound checks the first three beats of the first
segment that delivers, with every trim, length, keep mask, session and
sequence, and the kept byte at every position of those beats. A fourth beat,
the hand-over from a segment of several beats to the next one and the ring
wrap are covered by ``rx_fifo.prove`` at the reduced size only.

Before the induction, ``abc pdr`` on the reduced harness without the
pipeline helpers proved 40 of its 51 assertions within 10 minutes at a load
of about 50, and had not proved the beat checks after 17 minutes, when we
stopped it. Its first run found a fault in the harness, not in the RTL. A
bus reset on the edge of an allocation kept the new entry's sent flag from
its slot's former entry. The receive FIFO rows of the table are from runs
with the fixed harness.

We checked that ``rx_fifo.prove`` can fail on edited copies of the RTL
(smtbmc, bounded to 30 cycles at the reduced size):

==========================================================  ====================================  ====
edit                                                        first failing assertion               step
==========================================================  ====================================  ====
``needs_next`` with ``>=`` 16, so a full beat at shift 0    end of the row walk (helper)          11
also takes the next half
the rewind sets the read position to ``release_ptr_reg``,   read position against the records     6
not to ``release_ptr_next``
``inflight_hi_reg`` set from ``issue_last_odd_reg``         row walk (helper)                     7
inverted
==========================================================  ====================================  ====

Findings
--------

The two rules of the interface document that the RTL broke when these proofs
were first run now hold. The document says a tag is free from the edge that
queues its final status, and ``order_ctrl.spec_protocol`` proves that a
``PROTOCOL`` beat on a tag unused since reset carries order id 0. The latter
is also ``a_protocol_unused_id`` in the checker. ``test-order_path`` sends a
FIELD beat, a commit and an abort to three tags unused since reset and checks
their ``PROTOCOL`` status and order id 0, so the assertion is exercised in
simulation as well. On the copy whose order ids reset to 1, both the test's
check and the assertion fired.

What is not proved
------------------

* The owed-count properties of order control and the tracked order's id are
  bounded at 13 cycles, with the argument above.
* The C2H beat properties of the receive FIFO are proved without a bound
  only at 8 rows, 2 slots and 63-byte segments. At 128 rows and segments of
  up to 1,460 bytes they are bounded at 13 cycles, which reach the first
  three beats of a segment. The row accounting is unbounded at 128 rows.
* The quiet bound of the isolation stage is proved only for bursts of up to 8
  beats.
* The throttle is proved at 2 sessions. The refill timing, the choice of F
  or C for a refill, and that ``chk_throttled`` and ``host_ok`` allow every
  take they should are checked only by ``test-order_throttle`` at 64
  sessions.
* Order ids wrap after 65,536 ARMs. An order kept open across that many ARMs
  on other tags shares its id with a new one, so the tracked-order check is
  only meaningful within a bounded run.
