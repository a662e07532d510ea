Formal proofs of the units
==========================

We prove four units with SymbiYosys, each at the smallest size that still
shows the property: the common FIFO, order control, the receive payload FIFO
and the AXI isolation stage. The sequence accounting proof is described with
the transmit path and is not repeated here.

Each unit has a harness in ``dv/formal/<unit>`` that drives every input of the
unit freely, constrains the neighbours with a few assumptions, and checks the
properties with immediate assertions. Every property proved here is also
written as a concurrent assertion in the unit's bound checker, so it runs in
the unit's simulation test as well.

The proofs use three engines:

* ``abc pdr`` for unbounded proofs of the smaller models,
* ``smtbmc`` k-induction where we wrote the helper invariants that make the
  properties inductive,
* ``abc bmc3`` for bounded proofs, which state their depth.

A proof that ends undecided or past its time limit fails the run, so it is
never counted as a pass.

Running
-------

``make formal-units`` runs every job below. A single job runs as
``make formal-unit-<unit>.<task>`` (for example
``make formal-unit-fifo.ram4``), with its log in
``build/formal/<unit>_<task>.log``. The jobs are independent, so ``make -j``
runs them side by side.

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

===========================================  ==============================
property                                     checker assertion
===========================================  ==============================
tracked entry leaves in order with its data  ``a_tracked_order``
tracked entry is still counted               ``a_tracked_inside``
``count + free == DEPTH``, count in range    ``a_count_free``, ``a_count_range``
count steps by push minus pop                ``a_count_step``
ready exactly when not full, low in reset    ``a_ready_full``, ``a_no_accept_in_reset``
valid and data held until taken              ``a_valid_held``, ``a_data_held``
valid follows a non-empty count              ``a_valid_follows``
===========================================  ==============================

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
  window, reserve and range results.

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
  when the queue holds three entries or fewer,
* the status queue count plus the number of busy tags never exceeds 8.

A tracked order, chosen freely at its ARM, adds the order id: its final beat
is the first final beat on its tag after the older ones, it carries the id the
ARM took, and no second final beat with that id follows.

Receive payload FIFO
--------------------

``mst_rx_fifo`` is proved at 128 rows and 2 slots. 128 is the least row count
that elaborates, because the write offset and allocation ports are seven bits
wide. The RAM wrapper is replaced by a registered-read model that keeps one
byte at a freely chosen row and lane and reads every other byte as zero.

The harness keeps a record of every allocation in allocation order: its rows,
whether the parser kept it, and the engine's decision (commit, trim, length,
sequence). The parser and engine follow the rules that the checker already
asserts: writes only into free rows, allocations only with a free slot and
enough rows, a publish and a decision only for a live slot that is not yet
decided, and a committed range inside the allocated rows.

The properties are:

* ``rxf_free_rows`` equals 128 less the rows of the allocations not yet
  retired, so every allocation frees its rows exactly once,
* an allocation is retired only after its decision, and in allocation order,
* every C2H beat belongs to the oldest delivering allocation that has not
  finished, with its session, sequence, length, keep mask and last flag,
* the kept byte appears at its offset in that beat with its value.

AXI isolation stage
-------------------

``mst_axi_iso`` is proved with 4-bit addresses, 8-bit data and 1-bit ids, and
with full 8-bit burst lengths. The DMA model keeps one write and one read burst
open, sends W beats only after its AW with ``WLAST`` on the last one, and
forgets all of it in ``rst``. The slave model answers only what is due, holds
a response until it is taken, and lets no ready or due response stay low for
more than one cycle. ``rst_bus`` is only used at the start.

The properties are:

* every W beat on the link belongs to an AW already shown, a burst has exactly
  ``awlen + 1`` beats and ``WLAST`` is on the last,
* at most one write burst is open on the link,
* filler beats after a DMA reset carry no strobes,
* when ``quiet`` rises, nothing of the earlier DMA life is open on the link
  (no AW shown, no W owed, no B or R due),
* nothing is accepted from or sent to the DMA in reset or while not quiet.

With at most one cycle of slave delay, the stage stays not quiet for at most
``2 * (L + 1) + 3`` cycles, where ``L`` is the longest ``awlen`` or ``arlen``
of the cut bursts. We proved this bound at ``L`` = 3 (11 cycles) and
``L`` = 7 (19 cycles), and both bounds are exact. At the full length of 255 the
same rule gives 515 cycles, which we have not proved. The checker keeps its
looser ``drains`` bound of 4,096 cycles, because the simulation memory model
can stall longer.

Results
-------

RESULTS_TABLE

Findings
--------

Two rules of the interface document do not hold in the RTL. Both are checked
by ``make formal-units-spec``, which fails until the RTL or the document is
changed. Neither is in the simulation checker, so the unit tests still pass.

FINDINGS

What is not proved
------------------

NOT_PROVED
