Known issues
============

These are the gaps of the block as it stands. Each line gives the reason.
A release has none of the missing features and no known data corruption or
hang.

Failing tests
-------------

Tests listed here stay in the suite. The test runner expects them to fail,
and reports it if one starts to pass.

No test is listed at present.

Failing under Verilator only
----------------------------

``make coverage`` expects a test listed here to fail under Verilator, and
``make test`` does not. No test is listed at present.

Simulator faults
----------------

* Verilator 5.052 applies the non-blocking writes of a process in the order
  of their statements in the source, not in the order in which they ran. When
  a loop that waits on the clock writes a variable at the end of one pass and
  again at the start of the next, in one time step, Verilator therefore keeps
  the first write, where the language keeps the last. In the module below the
  simulator counts three edges with ``valid`` high and Verilator one, with
  or without its optimizations and X options.

  .. code-block:: systemverilog

     module t;
       logic clk = 0, valid = 0;
       int taken = 0;
       always #1 clk = ~clk;
       always @(posedge clk) if (valid) taken++;
       initial begin
         @(posedge clk);
         for (int i = 0; i < 3; i++) begin
           valid <= 1'b1;
           @(posedge clk);
           valid <= 1'b0;
         end
         repeat (3) @(posedge clk);
         $display("taken %0d", taken);
         $finish;
       end
     endmodule

  The receive window tests of ``test-tcp_engine`` sent back-to-back
  summaries through ``drive_seg`` in such a loop, so under Verilator the
  engine never saw the second and later summaries of each loop and the test
  stopped with decisions outstanding. Those loops now offer each summary and
  drop the valid once after the loop, and every driver of the test checks
  that its valid is high at the edge that takes the request, so such a loss
  fails at the driver.

* Verilator 5.052 keeps one element of a queue slice ``q[n:$]`` when ``n``
  equals the size of ``q``, where the language gives an empty queue. In the
  module below the simulator prints 0 and Verilator 1.

  .. code-block:: systemverilog

     module t;
       bit [7:0] q[$] = '{8'h11, 8'h22};
       initial begin
         q = q[2:$];
         $display("%0d", q.size());
       end
     endmodule

  Under Verilator the campaign's peer therefore kept the last byte of its
  payload once every byte was acknowledged and sent it again as new data,
  and the receive check kept the last byte that it had compared, so
  ``make COVERAGE=1 test-top-campaign-short`` stopped with seed 1 on
  "session 1: receive entry byte 0 at SEQ 100000ca differs from what the
  peer sent". The engine wrote the bytes that the peer had sent. Both places
  now pop the bytes instead, and the slice passes under Verilator with seed 1.

Missing features
----------------

No feature is missing at present.

Known limits and weaknesses
---------------------------

* A single-session order stream gives the slot after each order to a waiting
  host segment, because the next order of the session is held until its
  predecessor has been decided. ``test-top-host-sustained`` measures 46.52
  edges per order beside host segments with ``STARVE_LIMIT`` 16 and 48.53
  with 0 (seed 1 on ``7fa3a95``). Such an order does not count as waiting
  for the starvation guard. If it did, 19 order frames could leave in a row
  at ``STARVE_LIMIT`` 16, because the guard holds orders back only once the
  host frame is prepared, and a lookup takes several cycles.
* The campaign's RTT check cannot see the engine's own sample edges. It takes
  each sample as a window of five tick values and keeps every timing
  hypothesis that the observed edges allow, so a sample is checked exactly
  only in the estimator arithmetic. Where a timeout may have cancelled a
  timing, new data that ends before the late ACK reaches the engine is taken
  as both timed and not timed, so a missed or extra sample there goes
  unnoticed if another hypothesis matches. While the RX FIFO may be full, the
  testbench cannot tell which ACKs the engine took, and a session whose
  hypotheses pass 256 is no longer followed. It is seeded again from the SRTT
  and RTO registers once the number of a certain ACK has reached SND.NXT, so
  the samples between are not checked and the seed itself comes from the
  engine.
  ``make campaign`` left 1,158 of 49,474 predicted samples unconfirmed with
  seed 1 on ``6dea4d3`` and 1,018 of 45,480 with seed 2 on ``6c6f18b``, with
  6,433 and 6,766 seeds taken. ``test-top-campaign-short`` on ``6dea4d3``
  left 22, 50 and 27 unconfirmed with seeds 1, 2 and 3, with 143, 213 and 181
  seeds taken.
* The campaign knows the RX FIFO's occupancy only as an upper bound, so its
  window model is certain about an ACK only when the bound left room. It arms
  a session with an order that has not started only when that order is
  certainly waiting for its window, never when it certainly is not, and it
  holds ARMs rather than let the order reserve run dry, so ``REJ_BLOCKS`` is
  not reached in the campaign.
* The specification frees the RX FIFO's slots and rows in segment order,
  but the campaign's FIFO bound frees a segment without payload 40 edges
  after its last byte, and one with payload once the host has seen its last
  byte, whatever older segments still hold. While older payload waits for
  the receive ring the bound can therefore be too low, and the window and
  RTT models may take a bare ACK as certain that the engine dropped for a
  full FIFO. The ``RX_FIFO_FULL`` check at the end compares counts only
  (5,273 drops against 67,296 segments that may have been dropped in
  ``make campaign`` with seed 1), so it cannot show this. A bound freed in
  order would also stay behind every out-of-order segment until its bytes
  reach the host, where the engine frees it at once, and was not tried. No
  run has failed on it.
* The specification leaves cwnd growth in slow start open (it names RFC 5681
  and gives only congestion avoidance). The campaign therefore bounds cwnd
  below by the initial window, or one SMSS once an ACK may have been lost, and
  above by RFC 5681 growth, which is a weak check. For the same reason
  ``test-top-cwnd-rto-smss`` checks cwnd after the first ACK that follows a
  timeout only within one and two SMSS (the engine gave 1,524 bytes for an
  SMSS of 1,460).
* The interface calls SND.WND "unscaled bytes". The campaign reads it as the
  window in bytes after the scale, and the engine agrees.
* Order records are dropped and counted at one order per minimum frame time
  when the event ring's write round trip is longer than the DMA can cover
  with eight bursts of eight records. ``test-dma-order-rate`` keeps every
  record up to a round trip of 640 cycles and loses 94 of 2,000 at 700 and
  664 at 1,000. Events, counts and trace entries are all kept. The sweep
  drives the DMA from a testbench copy of the instrumentation's four record
  places, not from the instrumentation itself. At the top level
  ``test-top-event-ring-slow-540`` kept all 400 records of an order stream
  at a write latency of 540 edges, and ``test-top-event-ring-slow-1000``
  lost 129 of 400 at 1,000 edges, each counted.
* With eight bursts of at most 256 bytes open, received payload reaches host
  memory at 39.7 Gb/s up to a write round trip of 100 cycles, 25.6 Gb/s at
  200, 20.5 Gb/s at 250, 17.2 Gb/s at 300, 10.3 Gb/s at 500 and 5.2 Gb/s at
  1,000 (``test-dma-rx-rate``, entries of 1,460 bytes). The same test with a
  source that takes an entry only while the RX FIFO's 512 rows and 32 slots
  have room, each entry held until its header write is answered, gives the
  same figures. A longer round trip than about 200 cycles under a line-rate
  receive stream fills the RX FIFO, which then drops segments that find it
  full, and the peer sends them again.
* A record burst that is not full waits up to 96 cycles while other write
  bursts are open, so a lone record can reach ``EVT_PROD`` that much later
  than with an idle link.
* ``HOST_SEGMENTS``, ``HOST_BYTES`` and ``HOST_DESCRIPTORS`` are counted
  from the handshakes between the DMA and the retransmit buffer and the
  engine's reset strobe, because the buffer has no port that marks a segment
  queued for sending. The buffer also drops a segment whose session the
  engine resets after its last beat but before the buffer appends it, a few
  edges later, and the counts keep such a segment. The session is CLOSED
  then, and the next open, which comes after the reset, clears the counts.
* A receive header write that gets an error response leaves no mark in host
  memory, and the entry is covered by ``RX_PROD`` all the same. Software
  finds it only by checking each entry's sequence number against the stream.
* A receive entry whose payload write got an AXI error response is still
  published, with flag bit 0 set in its header. The peer does not resend the
  payload, so software must reset the session.
* The window tests keep every length and credit of a scaled session a
  multiple of 2^scale, so no test shows a window that the scale rounds down
  against R.adv at the top level. The engine's unit test covers rounding.
* The top-level ISS test bounds M by the edges of the command or of the SYN
  and its SYN-ACK with one timer tick of slack on each side, because the tick
  phase is not visible at the ports.
* The arm timestamp in the record of a rejected ARM is rebuilt from 24 bits,
  so it is wrong if the event waits 2^24 cycles or more in order control's
  queue, which only a host link stalled for 43 ms can cause.
* A read of the retransmit counters waits for a cycle in which their RAM
  takes no update. Transmit events come at most one a frame, so the read is
  answered within the 5 cycles that the instrumentation's checker allows,
  and the unit test drives events at that spacing. Faster events would delay
  the read further.
* The effective send MSS reaches the DMA two edges after the session engine
  writes the record that carries the peer's MSS, so a descriptor taken within
  those edges is checked against the previous value.
* A host frame in flight holds every start, so an order that arrives just
  after a host segment waits about three cycles more than on an idle link.
* The write of an open that takes its ISS from the hash is answered at least
  17 edges later than before, while the hash runs.
* ``test-tcp_engine`` checks F of every hashed ISS exactly, but M only within
  the edges from the open or SYN to the check, because the edge on which M is
  sampled is not visible at the ports.
* The specification does not say what a partial write of a staged low MAC
  word merges with. The RTL merges with the staged word, or with the word in
  force when none is staged.
* The RX FIFO gives each segment whole 32-byte rows and one of 32 slots, so
  many small segments can fill it before 16 KiB are used.
* Frames of 56 bytes or less are counted as runts and get no verdict. The
  specification does not say whether the 56 bytes include the FCS. The model
  takes them without it, and no test sends a frame of 57 to 63 bytes on the
  wire.
* A received frame ends at the first control character that is not an error
  character. A run of data and error characters with no other control
  character is one frame, whose length saturates and which ends bad when a
  control character comes. An error character in the preamble is not
  checked, only the SFD.
* A window update that opens the window between the report of a waiting head
  and the engine taking that report can start the persist timer on an open
  window. The head then leaves at once, and its transmission stops the timer.
* The specification does not say whether a conservative order that waits for
  its commit counts as waiting for its window, so no persist test has one.
  ``test-top-short-window-uncommitted`` uses a speculative order.
* The reference model's SYN options always carry the window scale option. The
  specification leaves it out when the session offers scale 15, and from a
  SYN-ACK when the peer offered none. No test uses those settings.
* When order contexts of the instrumentation have been overwritten (counter
  0x1014 above 0), the context pointers of a tag can fall out of step with
  its orders, and later records of that tag can then be wrong. The top-level
  tests that read this counter require it to stay 0, so none checks the
  records after an overwrite.
* The challenge ACK limit is shared by all sessions, as RFC 5961 section 7
  describes it. A peer that draws challenge ACKs can therefore tell from the
  ones it does not get that other sessions drew some in the same window.
* The reset reply queue holds two replies. Segments without a connection
  that arrive faster than the link sends their resets lose their replies,
  which are counted in ``RST_DROPPED``.
* The proof of the TCP engine's split (``f9f98e7``), by
  ``make equiv-split-dsec-mst_tcp_engine``, starts both netlists from one
  state, with every register holding ones. It does not cover other
  power-up values of the registers without a reset. The equivalence
  checker, which would cover them, gave no answer on this split, as the
  physical design note lists.
* The write queues of the retransmit tables are sized from their access
  rates, and an assertion in the queued RAM's checker, bound in the unit and
  top-level tests, checks that no queue fills.
* ``test-top-lane4-deadline`` reaches a lane-4 start in every case but one.
  The late FIX case without VLAN ends at its start decision and sends nothing,
  so its lane is not visible and the case counts on the model's start edge.
* The interface gives no bound on the edges between an order event and its
  trace timestamp, and no stamping edge for a retransmission entry. The trace
  tests accept 16 edges after the beat or decision, and anything from the start
  of the retransmitted frame to 16 edges after its terminate word. The status
  field of first-word, last-word and retransmission entries is not specified
  and not checked.
* ``test-rtx_buf`` runs with seeds 1 to 3 in CI. Seeds 1 to 300 were run by
  hand in the simulator and all pass. Seed 82 (and seed 4 on older RTL) used
  to stop in the last ``drain`` after the reset in mid-traffic, with the DMA
  input idle and the testbench's DMA driver offering a payload beat. The
  driver was at fault. It did not look at the resets in its idle cycles
  between beats, and it sampled ``rst`` on the falling edge on which the test
  releases it, so it went on sending the beats of the segment that the reset
  had cut, with no header. The DMA cannot do this, because either reset
  returns it to idle. The driver now counts reset edges and drops the segment
  in progress on the first one, and a testbench monitor fails any beat
  offered with no segment open. The RTL was not changed.
* ``test-top-retx-ack-race`` and ``test-top-retx-ack-host`` also pass on the
  retransmit buffer as it was before each frame kept its own pin, so they do
  not show the lost-pin hazard at the top level. The retransmit buffer's unit
  test and its ownership assertion cover it.
* The reply limiter tests place every request in the middle of a window,
  because the edge on which a timer tick falls is not visible at the ports. A
  request on the tick of a window restart is not tested at the top level.
* The summary-full verdict cannot be provoked at the top level, so
  ``test-top-parser-verdicts`` only checks that its counter reads 0.
* Session registers can be written only in CLOSED, so no frame of the session
  can meet such a write. ``test-top-header-after-write`` covers the ARP cache,
  ``LOCAL_MAC`` and ``LOCAL_IP`` only. The edge of a MAC commit is checked by
  ``test-axil_regs`` and ``test-session_table`` until that test writes whole
  MACs.
* The specification does not say whether a ``PROTOCOL`` status is a trace
  entry. The RTL writes reject entries for them and the model leaves them out,
  so ``test-top-order-event-flood`` sends ARM beats only.
* The DMA still answers an access that it samples or answers while
  ``rst_bus`` is high with ``SLVERR`` and read data 0. The register port now
  ends every access on ``rst_bus`` and drops that answer, so only the answer
  itself, which ends the port's wait, has an effect at the ports.
* The interface gives the edge of a register response for the global and
  DMA regions, for no region and for an access that a reset meets. It gives
  no latency bound for the other regions, so a slow answer there cannot be
  told from a hang except by a test's watchdog. For those regions the
  register port model checks the response and its data but not its edge,
  unless ``rst`` met the access.
* The top-level register port tests make one access at a time. A read and a
  write open together across ``rst`` or ``rst_bus``, and the port's wait for
  a region's answer to an access that ``rst_bus`` ended (with two pulses of
  ``rst_bus`` in one wait, and ``rst`` ending a wait with a read taken), are
  tested only by ``test-axil_regs`` against region models. The model does
  not check the edges of the responses after such a wait.
* No test reads back a template payload word after a payload write or
  commit that ``rst`` met. The interface (Template window) allows the word
  before the access or the word that it wrote, from the order in which the
  template store writes and answers.
* No test ends with ``rst_bus`` a write that its region refuses (a session
  configuration write outside CLOSED, a held template), so the rule that
  such a write changes only what its refusal sets is not tested.
* The rule that ``rst_bus`` is high on exactly the edges on which the host's
  master is in reset is one for the integrator. The testbench masters follow
  it, and no test breaks it.

* Synthesis does not take ``-reference_pin``, so the constraint file gives
  it the unit port delays on a virtual clock and gives the reference pin to
  the router alone, telling the two apart by the router's design database.
  A constraint line that synthesis cannot run is only a warning there, and
  ``make synth`` does not fail on it. No synthesis run of ``make synth``
  or ``make pnr`` on ``c825ce9`` logged one.
* ``syn/signoff.tcl`` records the earliest register clock arrival at BC and
  the latest at WC, not the spread of each corner, so the physical design
  note cannot show where each reference register lies within one corner.

* The top does not show where a host segment is prepared, so the throttle
  model cannot place the token that it takes. ``test-top-thr-host-race`` and
  ``test-top-thr-host-share`` therefore do not judge the ARMs of their
  session one by one against the model. They check their own rules (one
  winner per race, the host queue's share of the refills) and that no good
  frame ever lacks a token, counting every refill visit as one token.
* The host credit's phase bit cannot be followed at the ports, because a
  host preparation is not seen there. ``test-top-thr-host-share`` checks
  only that the host queue gets at least half the refills while it waits.
* ``test-top-thr-host-behind`` sees the edge on which a host segment is
  queued only at the end of its payload read on the AXI link, and bounds its
  preparation by the model's tokens and its start word.
* Some units' ports changed so that the chains across units meet their
  budgets, with the same transfers on the same edges at the block's ports.
  ``ord_evt_valid`` stays high under ``ins_evt_hold``, a slot opens where
  ``ord_open_req`` and ``rtb_rsv_ok`` are both high, the readers take the
  lanes that the patcher does not change from the builder, the template
  store's macros follow ``bld_tpl_rd_req``, and ``ord_start_session`` is
  valid only with ``ord_start``. When the patcher's abort withdraws a
  template read, the store's SRAM port stays busy for that cycle, so a
  template window access or commit that wanted the port waits one cycle
  more. The interface does not bound that region's answer time.
* Several layouts keep little margin: the frame builder 14.0 ps of setup
  slack at WC and 8.3 ps of hold slack at BC on ``c825ce9``. Synthesis meets
  by 0 ps in the DMA on ``c825ce9`` and by 2 ps in order control without
  instrumentation on ``d3da4c2``, by its estimate. A small change in one of
  them may tip its layout.
* ``test-top-thr-burst-drop`` ends four orders with one session reset while
  their holds exceed a lowered ``THR_BURST``, and two tokens are kept. Four
  returns on one edge and four on four edges both keep two, so the test does
  not show that several returns of one edge combine as the specification
  says.
* The testbench takes an order's frame as on the wire when its start word is
  seen there, and the ports do not show the start decision. The nearest that
  ``test-top-thr-return-edge`` can aim an abort is the edge before the start
  word of an identical order. With every seed the word then did not leave
  and the token came back on the edge after the abort, as for an order that
  never started. With the abort on the start word's own edge the word left
  and the token came back two edges after the abort.
* The strategy port takes one beat an edge, so no probe ARM can be accepted
  on the edge of a strategy abort or a short commit. For such an end before
  the start, whose token comes back on the next edge, ``test-top-thr-return-edge``
  checks the probe on the return edge only, not on the edge before it.
* The end of an order cut by a session reset, and of one that misses a
  deadline before its start word could leave, is not placed exactly at the
  ports, so ``test-top-thr-return-edge`` has no case for it. The model takes
  such an end as a window up to the status beat. The spend of a sent order
  is checked by ``test-top-thr-spend-edge``.
* After a mismatch the throttle model takes the engine's outcome of the ARM
  into its state, so that one fault is reported once. An ARM that the engine
  took from an empty bucket takes its token in the model too, which leaves
  the model's free count below 0 until the token that the model still owes
  arrives. Every such ARM is reported as a mismatch (or undetermined), and
  the model fails the test if its state took the engine's outcome more often
  than that.
* In the campaign, a host segment of a ``THR_HOST`` session takes its token
  on an edge that the ports do not show, and such segments often wait for
  tokens several at a time while the refills alternate between the free
  count and the host credit. The ARMs of those sessions are therefore not
  judged one by one (459 to 510 ARMs in ``test-top-campaign-short`` with
  seeds 1 to 3). Their frames are only bounded by the burst and the refill
  visits, and their free count by the burst. Every ARM of the other
  throttled sessions is judged, except that one whose outcome the model
  leaves undetermined is counted and does not fail the campaign (none was in
  those runs).
* ``test-top-campaign-short`` passes with seeds 1 to 3 on the RTL before the
  throttle's end edge was moved and after it, and with the model before and
  after the end edges of deadline misses changed. Its throttled sessions
  therefore never put an ARM on the edge that tells these apart.
  ``test-top-thr-spend-edge``, ``test-top-thr-return-edge`` and
  ``test-top-throttle-stream`` do.

Unmet targets
-------------

* The glue logic of the top (the reset reply, the AXI isolation, the send
  MSS and host counters) has no unit budget, so only the whole-block run
  times it.

Unrun checks
------------

* The testbench resets the strategy driver, the register master and the
  host memory on the edges on which the block's reset that covers their
  port is high. The other way that the interface allows a neighbour, the
  port signal itself with pulses of at least two edges, is not tested.
* The send MSS session register is checked by a unit test only
  (``test-session_table``). The send MSS check itself is also run at the top
  level by ``test-top-host-mss``.
* A request withdrawn and raised again before its frame's transmit event is
  tested in the scheduler's unit test only (``test-tx_sched-requeue``).
  Whether the session engine does this within one frame was not checked at
  the top level.
* The counter read bound of the interface (a low-word read answered 4 to 6
  edges after it starts) is checked by ``test-instr`` only. The top-level
  throttle tests judge counter 5 against the model from 32 edges before a
  read to its response, and ``THR_TOKENS`` over the edges of the whole
  access, not on the edge on which the access starts.
* The order path test drives the throttle's registers and host pulses at
  order control's ports and takes its expected free counts from the token
  rules of the specification. Its refill case checks only that the count
  stays within the burst and refills after a spend, not the edge on which a
  refilled token becomes usable.
* The order control proofs replace the throttle by free outputs, so they
  prove order control's side of the token accounting (take at the check,
  token owners, ends) but none of the throttle's own rules.
* Order control's side of the event hold is tested in ``test-order_path``,
  whose testbench raises it at random for at most one cycle in two and
  checks that every event arrives once and in order. We did not check that
  a top-level test raises the hold while order events wait.
* The changes that closed the unit layouts were proved equal to the RTL
  before them only where they kept every register: the sequence
  accounting, the retransmit copy, the patcher's abort and patch selects,
  order control's slot outcomes, status lanes, pick and status pointers
  (each against a reference synthesized before the change), and the
  throttle's bucket results alone (by eqy, with registers paired by name;
  the whole of order control with it gave no answer in 1,800 s). The
  patcher's staged field beats, the decimal formatter's carry-save rows,
  the template metadata's registered valid and copy selects, the start
  session register and the changed unit ports rest on the tests alone. A
  search from reset for the first difference of the patcher found one that
  the block cannot reach: the old patcher still wrote a field beat that
  arrived while ``rst`` was high, which order control never sends.
* The registered resets, the retransmit buffer's flag of a segment behind
  the head and the throttle's use of it change behaviour, so they have no
  proof against the RTL before them. They rest on the tests, the throttle's
  proofs (``formal-unit-order_throttle.prove``, with the flag free) and order
  control's, and on the layouts and placement of ``d3da4c2``.
* The full campaign (``make campaign``) was not run on the RTL of
  ``c825ce9`` or ``d3da4c2``. CI runs its 3,000-frame slice.
* The 100,000-frame campaign (``make campaign``) is not in CI. CI runs the
  3,000-frame slice ``test-top-campaign-short``.
* ``make coverage-full`` and its ``select.py --check`` were not run to the
  end with the throttle. The run on ``cbd61ec`` was stopped after 57
  top-level tests, every throttle test among them passing under Verilator,
  to leave the machine to the CI runs. ``dv/coverage/top_tests.txt`` was
  therefore not written again. ``make coverage`` runs every throttle test
  anyway, because the list holds no test of their group.
* The full campaign with throttled sessions ran with seed 1 only, before the
  throttle's end edges were settled, and was not run again.
* Under Verilator the top-level tests take about twice the time they took
  before the throttle (``test-top-order-reserve-full`` used 260 s of
  processor time in ``make coverage`` of a CI run on ``8af3dfa`` on a loaded
  machine, against 120 s in the list of ``dv/coverage/seconds.txt``), while
  their time in the simulator hardly changed (``test-top-campaign-short`` 42
  s against 38 s). The cause was not found. The throttle's bound checker,
  which every top-level model holds with its per-session assertions, and the
  testbench's throttle process are the candidates. On a machine loaded with
  two CI runs the campaign slice passed the 30 minutes that
  ``dv/coverage/sim.sh`` allowed one test, so the limit is now an hour.
* ``.ci/run`` misses its aim of 30 minutes on 8 cores. On ``886150d`` it
  passed in 2,891 s (48.2 minutes) on 6 cores, beside a run on the other 2,
  and the coverage stage took 2,045 s of it. It was not run alone on 8
  cores. On ``d790a36`` it took 6,106 s (101.8 minutes) on 2 cores
  (``taskset -c 0,1``), inside the limit of 120 minutes, where the sequence
  accounting proof stopped at elaboration (131 s on ``886150d``) and every
  other check passed. ``order_ctrl.bmc`` takes 974 s to 1,242 s of the
  formal stage.
* The cover points that ``make coverage`` collects are the three cover groups
  of the test plan. The "cover points" column of the directed test table is
  checked by each test's own checks and is not collected point by point.
* The top-level tests of the receive protocol (``test-top-rx-replies`` and
  ``test-top-rx-challenge``) are directed. They check the reset replies, the
  VLAN drop, the challenge ACK limit and the return to LISTEN on a few
  segments each, with no random traffic. Only ``rst`` with resets queued is
  tried, not ``rst`` in the middle of a reset frame.
* Formal proofs: order control's owed-count, final-beat latency and tracked-id
  properties are bounded at depth 13, with an argument for the bound in the
  formal note.
* The RX FIFO's delivery checks are proved by k-induction only at a reduced
  size of 8 rows, 2 slots and committed ranges of up to 63 bytes
  (``formal-unit-rx_fifo.prove``), which covers every beat, the hand-over
  between segments, the ring wrap, the release position and the rewind on
  ``rst_bus``. At 128 rows and ranges of up to 1,460 bytes they stay bounded
  at depth 13 (``formal-unit-rx_fifo.bmc``), which reaches the first three
  beats of a segment. The reduced size never fills the descriptor queue, and
  its sequence and session values carry 2 low bits only. Both cases are
  checked at full size in simulation only, by the unit test and its checker.
* ``make pnr`` and the equivalence check of routed netlists were run on units
  only, as the physical design note says. The full block was placed and its
  timing repaired (``place-mst_toe``), but not routed, and its netlist has
  not been proved equal to its RTL.
