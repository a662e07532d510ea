Physical design
===============

We synthesize and lay out the engine for ASAP7 at one clock of 2.56 ns
(390.625 MHz). Synthesis maps to the slow-corner RVT libraries. Layout runs
the stock OpenROAD-flow-scripts on the synthesized netlist and must close
setup and hold at both the slow (WC) and the fast (BC) corner. The tools
behind each step are listed in the README of the ``tools`` folder.

Synthesis, the equivalence proof and layout run unit by unit over the
units listed in ``SYNTH_BLOCKS`` and ``PNR_BLOCKS`` of ``syn/syn.mk``, and
``make synth-mst_toe`` synthesizes the whole top. Setting ``SYNTH_BLOCKS``
to ``mst_toe`` makes the plain targets take the whole top (``EQUIV_BLOCKS``
follows it).

Targets
-------

Every target has a per-block form (``synth-mst_mac_tx``), and the plain
form runs the blocks of its list.

======================  ==========================================================
target                  what it does
======================  ==========================================================
``make synth``          Synthesizes each block at full size, with cell and area
                        reports and the worst slack. It fails if the clock is
                        missed, or if synthesis had to relax it.
``make equiv``          Proves each synthesized netlist equal to its RTL.
``make equiv-nospec``   Synthesizes order control and the patcher with
                        ``SPEC_EN=0`` and proves each netlist equal to its RTL
                        read with the same parameter.
``make pnr``            Synthesizes, places and routes each block, checks the
                        sign-off figures below, and proves the routed netlist
                        equal to the synthesized one and that to the RTL.
``equiv-split-<unit>``  Proves a unit that was split into modules equal to the
                        same unit at the commit ``SPLIT_BASE``. Each netlist is
                        proved against its own RTL, then the old netlist
                        against the new one from two edges of ``rst``.
``make gate``           Runs the synthesized ``mst_mac_tx`` and the synthesized
                        whole block from unknown state through reset in the
                        simulator, with the kit's cell models, the macro
                        models and timing off, then runs one top-level test
                        (``GATE_TEST``, ``order_conservative`` by default) on
                        the whole-block netlist.
======================  ==========================================================

Output goes to ``build/syn/<block>`` and ``build/pnr/<block>``. A layout
run of a small unit takes 1 to 4 minutes on 8 cores.

Constraints
-----------

One constraint file, ``syn/mst_toe.sdc``, serves synthesis and layout.

=======================  =============  ====================================
item                     value          applies to
=======================  =============  ====================================
clock period             2560 ps        ``clk``
clock uncertainty        50 ps, 20 ps   setup, hold
input delay, maximum     768 ps         every input but the clock
input delay, minimum     20 ps          every input but the clock
output delay, maximum    768 ps         every output
output delay, minimum    20 ps          every output
output load              2 fF           every output
=======================  =============  ====================================

The port delays of a unit are given against a virtual clock, ``clk_port``,
with the period of ``clk``. In the block a unit's inputs come from registers
on the same clock tree, so the virtual clock carries the source latency of
the unit's own tree, as measured on its layout and listed per unit in the
SDC: inputs launch at the late (WC) value for setup and the early (BC) value
for hold, and outputs are captured at the early value for setup and the late
value for hold, which is safe at both corners with one file. The whole block
has no entry and keeps its ports at the ideal edge. Hold has its own
uncertainty of 20 ps, because a hold check compares two arrivals of one edge
and the period jitter that the setup margin stands for does not enter it.
The port delays themselves are unchanged. Layout pads unit outputs with a
hold margin that follows the measured tree (``syn/output_margin.tcl``).

The reset inputs (``rst``, ``rst_bus``) get the same delays, but only from
clock tree synthesis on (``syn/reset_delays.tcl``). Before placement a
reset net is unbuffered and drives every register, so timing it there would
show a miss that buffering removes, and synthesis would spend area on it.

Layout settings
---------------

The configuration is ``syn/config.mk``, written with the flow's own
variables. The die is sized from the netlist at 40 % core utilization, and
placement aims at a density of 0.60. The seven macros that the RAM wrappers
can choose are given as additional LEF and Liberty files at both corners,
with a 2 um halo. They have no GDS, so they are allowed to be empty in the
merge.

Every macro has its pins on M4 along one edge. The template store, the
instrumentation and the retransmit buffer, which hold tens of macros, get
the platform's 10 um halo instead, keyed by block in ``syn/config.mk``, so
that each pin edge faces a channel and not the next macro. The macros are
placed by the flow's macro placer in every unit.

Hold is the hard part at unit level. Every input bit arrives 20 ps after
the ideal edge, while the propagated clock reaches the registers some 55 ps
later and the hold check adds 50 ps of uncertainty. Nearly every input bit
therefore needs about 100 ps of hold buffers. The flow's own repair stops at
a buffer budget of 20 % of the cells, so a second hold pass after clock tree
synthesis (``syn/hold_repair.tcl``) may use up to 60 %. Repair aims at
10 ps of hold slack, because the extracted layout lost up to 1 ps against
the estimate that repair works with.

``syn/signoff.tcl`` runs on the final, extracted layout and writes the
figures that the check reads. ``syn/figures.py`` prints them, with the cell
and macro counts of the flow's final report, for every block laid out. A layout passes if:

* the worst setup and hold slack is 0 or more at WC and at BC,
* every signal net with two or more pins has wires,
* the router's DRC report lists no violation,
* the routed netlist is proved equal to the synthesized netlist, and that
  one to the RTL.

Blocks past 40,000 cells
------------------------

Five units are past 40,000 cells: the session table, the TCP engine, the
retransmit buffer, the sequence accounting and the receive parser. We lay
them out whole, as units, and the top is laid out unit by unit in the same
way. ``PNR_PARAMS_<block>`` can set top parameters for a reduced size, but
the session table must not be reduced this way. With ``SESSIONS`` below 64
the 6-bit session index reads past the end of its arrays, which gives x in
simulation and leaves the equivalence proof without an answer.

Synthesis results
-----------------

Slack is synthesis's estimate of the layout (wires, clock tree and port
buffers), which is the figure that the check reads. Area is in square
microns and includes macros.

======================  ==========  =========  ==========  ==========  ==========================
block                   cells       registers  area        slack (ps)  target
======================  ==========  =========  ==========  ==========  ==========================
mst_mac_tx              1,930       239        258.7       7           ``pnr-mst_mac_tx``
mst_mac_rx              2,196       378        311.4       21          ``pnr-mst_mac_rx``
mst_axil_regs           3,285       770        451.1       812         ``pnr-mst_axil_regs``
mst_dma                 14,144      3,628      2,031.1     12          ``pnr-mst_dma``
mst_tx_sched            7,917       864        921.5       9           ``pnr-mst_tx_sched``
mst_frame_builder       12,283      2,286      1,705.1     1           ``pnr-mst_frame_builder``
mst_tcp_engine          74,251      15,827     14,959.3    73          ``pnr-mst_tcp_engine``
mst_session_table       71,299      14,231     10,139.8    19          ``pnr-mst_session_table``
mst_timers              851         153        105.9       70          ``pnr-mst_timers``
mst_order_ctrl          10,431      1,933      1,479.1     23          ``pnr-mst_order_ctrl``
mst_rx_fifo             15,391      3,984      7,728.8     10          ``pnr-mst_rx_fifo``
mst_patcher             29,406      5,384      4,054.1     30          ``pnr-mst_patcher``
mst_seq_acct            44,544      6,144      6,234.4     9           ``pnr-mst_seq_acct``
mst_rx_parser           49,235      12,073     7,058.8     19          ``pnr-mst_rx_parser``
mst_tmpl_store          16,024      1,345      68,096.3    45          ``pnr-mst_tmpl_store``
mst_instr               31,865      8,168      28,119.4    42          ``pnr-mst_instr``
mst_rtx_buf             59,664      12,053     123,305.9   36          ``pnr-mst_rtx_buf``
======================  ==========  =========  ==========  ==========  ==========================

The timers unit sits inside the TCP engine and is also counted there. The
rows with a ``pnr-`` target were measured by the first step of that layout
target, which runs the same synthesis, on the RTL that the layout table
gives. Every synthesized netlist above was proved equal to its RTL by the
proof steps of its layout target. The macros that the RAM wrappers chose are
listed below.

=================  =========================================  ==========
block              macros                                     macro area
=================  =========================================  ==========
mst_tcp_engine     20 ``fakeregfile_64x64``                   4,586.5
mst_rx_fifo        2 ``fakeram7_256x256``                     5,503.8
mst_tmpl_store     24 ``fakeram7_256x256``                    66,045.2
mst_instr          8 ``fakeram7_256x256``, 6                  23,391.0
                   ``fakeregfile_64x64``
mst_rtx_buf        32 ``fakeram7_256x256``, 8                 114,891.1
                   ``fakeram7_2048x39``
=================  =========================================  ==========

No-speculation build
~~~~~~~~~~~~~~~~~~~~

With ``SPEC_EN`` = 0 order control leaves out ``mst_order_spec`` and the
patcher leaves out its on-wire deadline and late-commit checks. Elsewhere
``SPEC_EN`` only sets a bit of the ``BUILD`` register. ``make synth-nospec``
synthesizes the two units with ``SPEC_EN=0`` into ``build/syn/nospec``.

==============  =======  ======  =========  ========  ==========  ================================
block           build    cells   registers  area      slack (ps)  target
==============  =======  ======  =========  ========  ==========  ================================
mst_order_ctrl  default  10,431  1,933      1,479.1   23          ``pnr-mst_order_ctrl``
mst_order_ctrl  nospec   10,043  1,897      1,438.3   8           ``synth-nospec-mst_order_ctrl``
mst_patcher     default  29,406  5,384      4,054.1   30          ``pnr-mst_patcher``
mst_patcher     nospec   29,132  5,332      3,993.4   12          ``synth-nospec-mst_patcher``
==============  =======  ======  =========  ========  ==========  ================================

Order control leaves out 36 registers and 388 cells in the no-speculation
build. When only the mode bit was tied to 0, synthesis kept every register of
order control in that build, and the patcher had no such build at all. The
saving is small, because the conservative path needs the same slots, field
images, checksum terms and patch multiplexer.

``make equiv-nospec`` proves each no-speculation netlist equal to its RTL,
read with ``SPEC_EN=0`` in the same synthesis run. Both proofs passed on
``892ef15``.

Layout results
--------------

Every unit in the table was laid out whole, at full size, by
``pnr-<block>``. Slacks are in picoseconds, from the extracted final
layout. The RTL column gives the commit that each run was made on. Cells
after layout count standard cells without fill and taps, as
``syn/figures.py`` prints them.

=================  ===========  ===========  ========  ========  ========  ========  ========  ===  =====  ==========
block              synthesized  after        setup WC  setup BC  hold WC   hold BC   unrouted  DRC  equal  RTL
                   cells        layout
=================  ===========  ===========  ========  ========  ========  ========  ========  ===  =====  ==========
mst_mac_tx         1,930        2,677        170.9     1,329.4   66.0      9.7       0         0    yes    7e51d10
mst_mac_rx         2,196        3,289        144.0     1,336.5   77.7      8.7       0         0    yes    7e51d10
mst_axil_regs      3,285        5,896        693.6     835.5     73.3      9.9       0         0    yes    ccea95d
mst_dma            14,144       24,364       71.5      592.2     38.6      9.0       0         0    yes    9b961c4
mst_tx_sched       7,917        13,363       161.2     648.7     77.7      10.5      0         0    yes    7e51d10
mst_frame_builder  12,283       29,031       73.6      539.4     71.1      8.9       0         0    yes    ccea95d
mst_tcp_engine     74,251       119,988      53.0      615.0     14.7      1.5       0         0    yes    ccea95d
mst_session_table  71,299       95,205       212.7     1,034.1   73.1      8.6       0         0    yes    875f864
mst_timers         851          1,309        98.7      972.9     79.1      9.6       0         0    yes    ccea95d
mst_order_ctrl     10,431       14,746       62.2      543.5     37.9      9.1       0         0    yes    7e51d10
mst_patcher        29,406       46,856       67.8      528.5     37.8      8.2       0         0    yes    7e51d10
mst_seq_acct       44,544       58,873       96.6      553.8     79.0      10.0      0         0    yes    7e51d10
mst_rx_parser      49,235       78,758       403.9     1,159.6   66.9      6.9       0         0    yes    ccea95d
mst_rx_fifo        15,391       31,129       360.3     1,084.1   56.8      8.1       0         0    yes    7e51d10
mst_tmpl_store     16,024       34,050       4.4       917.9     45.6      11.1      0         0    yes    7e51d10
mst_instr          31,865       57,260       104.1     993.7     57.7      7.7       0         0    yes    7e51d10
mst_rtx_buf        59,664       156,908      31.0      529.6     66.3      2.8       0         0    yes    f787115
=================  ===========  ===========  ========  ========  ========  ========  ========  ===  =====  ==========

Most of the growth in layout is hold buffers. They pad the unit inputs and
also short paths between registers, because the hold check carries the full
50 ps of clock uncertainty at BC. The template store meets setup at WC by
only 4.4 ps, on the path from the ``reg_req`` input, which arrives 768 ps
into the cycle, to the enables of the request registers. The TCP engine
meets hold at BC by only 1.5 ps, from the scan index of the timers
(``u_timers.tmr_scan_session``) to the address of the scan RAM macro. Its 20
macros were placed by the flow with the halo above. The DMA meets hold at
BC by 9.0 ps, 1 ps short of the margin that hold repair aims at.

The runs on ``7e51d10``, ``892ef15``, ``ccea95d``, ``f787115``,
``875f864`` and ``9b961c4`` used 4 threads, one layout at a time, on a
shared machine. On ``ccea95d`` the TCP engine took 15 minutes, proofs
included, the receive parser 4 and each of the other three units 1 to 2. On
``7e51d10`` each of ten units took 1 to 9 minutes. The retransmit buffer
took 13 minutes on ``f787115``, the session table 7 on ``875f864`` and the
DMA 2 on ``9b961c4``, proofs included.

The frame builder takes the first header words of every session as vector
inputs, which gives it 3,664 pins. At 24 % utilization the die edge had
3,532 pin positions and pin placement stopped, so it is now laid out at 22 %.

Synthesis path reports
~~~~~~~~~~~~~~~~~~~~~~

The path report of synthesis (``timing.txt``) is taken with ideal clocks and
wires estimated from fan-out, before any repair. For five of the units it
shows a negative worst path while the layout estimate, which the check reads,
is positive. The layout closes every one of them. In the DMA the raw worst
path is also the latest path in layout. It runs through the payload address
adder of the transmit ring reader, from the low bits of ``u_h2c.addr_reg`` to
its upper bits, and meets with 71.5 ps there, so the RTL was left as it was.
On ``ccea95d`` the same adder, from ``m_axi_arready``, gave -149.9 ps raw and
met with 143.6 ps in layout. The reader has not changed since, so the
difference is not in its logic.

=================  ============================  ========  ============================  ==========
block              raw worst path (synthesis)    raw (ps)  latest path at WC (layout)    slack (ps)
=================  ============================  ========  ============================  ==========
mst_tcp_engine     ``cfg_ts_prescale`` to        -95.1     ``stb_eng_mss`` to            53.0
                   ``u_timers.ts_clock``                   ``u_compare.syn_cwnd``
mst_session_table  ``eng_closed`` to             -191.6    ``bld_stb_session`` to        212.7
                   ``ip_sum_mem``                          ``stb_tcp_sum``
mst_rx_parser      ``u_opts.cursor_reg`` to      -218.7    ``u_opts.cursor_reg`` to      403.9
                   ``u_opts.ws_reg``                       ``u_opts.tsecr_reg``
mst_dma            ``u_h2c.addr_reg`` to         -99.0     ``u_h2c.addr_reg`` to         71.5
                   ``u_h2c.addr_reg``                      ``u_h2c.addr_reg``
mst_timers         ``cfg_ts_prescale`` to        -33.6     ``cfg_tick_cycles`` to        98.7
                   ``ts_clock``                            ``ts_clock``
=================  ============================  ========  ============================  ==========

The engine's congestion-window path, which an earlier path report gave at
-77.9 ps, is no longer among the four worst raw paths of the engine. It is
the latest path of the engine's layout, from the session table's MSS input
(``stb_eng_mss``) to the initial window (``u_compare.syn_cwnd``), and meets
with 53.0 ps. Both sides of the table were measured by ``pnr-<block>``, on
``875f864`` for the session table, on ``9b961c4`` for the DMA and on
``ccea95d`` for the other units.

Retransmit buffer
~~~~~~~~~~~~~~~~~

The retransmit buffer closed on its fourth attempt (``f787115``). Every run
routed all nets with no DRC violation.

===========  ========  ========  =======  =======  ==================  =====================
RTL          setup WC  setup BC  hold WC  hold BC  cells after layout  worst setup path from
===========  ========  ========  =======  =======  ==================  =====================
first        -85.6     n/a       met      met      n/a                 ``dma_seg_len``
second       -70.4     n/a       n/a      n/a      n/a                 ``cfg_order_reserve``
``892ef15``  -79.0     522.6     11.1     -3.1     130,126             ``cfg_order_reserve``
``01c3dd9``  -48.2     520.3     15.4     4.5      118,546             ``ord_rsv_req``
``f787115``  31.0      529.6     66.3     2.8      156,908             met
===========  ========  ========  =======  =======  ==================  =====================

Figures the earlier notes did not keep are marked n/a. Slacks are in
picoseconds from ``pnr-mst_rtx_buf``, and the cells after layout are counted
as in the table above.

* The first run failed on the path from the ``dma_seg_len`` input, through
  the block count of the DMA booking, to the free list's spare count.
* The second kept the headroom above the order reserve in a register. Its
  hold broke by 332 ps on the new path from ``cfg_order_reserve``, so it was
  taken back.
* The third (``892ef15``) booked from a block count that the DMA input
  registers a cycle after the header arrives. It missed setup on 35
  endpoints (from ``cfg_order_reserve`` to the spare count, from
  ``eng_una_valid`` to the release flags, and from ``dma_dat_data`` to the
  beat sum) and hold on four register pairs of the order copy
  (``u_copy.row_reg`` to ``u_copy.pend_data_reg``).
* The fourth registers each of those inputs before its logic, as the
  microarchitecture note describes, and fills order rows in two buffers that
  take turns, so the copy no longer moves a row between registers. The first
  run of it (``01c3dd9``) met hold and missed setup on 15 endpoints, total
  -254.1 ps. The paths ran from ``ord_rsv_req`` through the spare count
  register, from ``rst`` into the new acknowledgement registers, and from
  ``eng_reset_session`` into the host event registers.
* The second run (``f787115``) sums the spare count from the four counters
  instead of keeping it in a register, and loads the acknowledgement, host
  event and beat data registers on every edge without reset. It meets every
  check, and both equivalence proofs pass.

The unit inputs cost most of the timing. Every input arrives 20 ps after the
ideal edge at minimum, while the clock tree reaches the registers some
550 ps late at WC. Repair therefore puts some 25 hold buffers on an input
that has a short path, and a long path from the same input passes through
them. When a register's synchronous reset is merged with such an input,
``rst`` passes through them too. Of the 156,908 cells in the layout of
``f787115``, 85,541 are hold buffers, and the layout holds about 27,000
more cells than that of ``892ef15``. Its hold slack at BC is 2.8 ps, below
the 10 ps that repair aims at, because repair reported after clock tree
synthesis that it could not keep that margin on every path.

Gate-level checks
-----------------

``make gate`` passed on ``0cf5e6a``, whose RTL is the current one, with the
whole-block netlist of the synthesis row below. It had passed on ``ccea95d``
as well. Every register and every macro word of a netlist starts
unknown, because the kit's cell models and our macro models have no initial
values.

* ``gate-mst_mac_tx`` (``dv/gate/tb_mst_mac_tx_gate.sv``) holds reset for 4
  cycles with idle inputs and checks for 64 cycles that every output of the
  synthesized MAC transmit unit is known.
* ``gate-mst_toe`` (``dv/gate/tb_mst_toe_gate.sv``) holds ``rst`` and
  ``rst_bus`` for 16 cycles with idle inputs and checks for 256 cycles that
  every control output of the whole block is known (the MII control lanes
  and data, every valid and ready, ``irq``). It fails when reset is left
  low. It does not check the payload outputs. The strategy status fields
  and the AXI4-Lite read data and responses are only counted, and had an
  unknown bit in each of the 256 cycles, beside a low valid. The AXI4
  addresses, IDs, lengths, sizes, burst types, write data, strobes and
  ``m_axi_wlast`` are neither checked nor counted.
* ``gate-top`` runs ``order_conservative`` on the whole-block netlist with
  the top-level testbench and its pcap checks. It passed with 64 good
  frames sent, 56 order frames, no checksum, length or decimal error and
  no retransmission flagged, in about 70 seconds.

What was not run
----------------

* Layout of the whole block.
* The equivalence proof of the whole-block netlist against its RTL.
* Layout of the no-speculation build. Its two netlists are proved equal to
  their RTL but were not placed and routed.

Whole block
-----------

``make synth-mst_toe`` synthesizes the whole top at full size with the same
libraries and constraints and without any timing exception. On ``ccea95d``,
with the RFC 6528 ISS, silly-window avoidance, the whole-MAC commit and the
DMA's eight write bursts, it gave 453,369 cells, 90,611 of them registers,
and an area of 278,354.8 um2. It met the 2,560 ps clock with 26 ps to spare
by synthesis's estimate of the layout, and ``make gate`` passed on that
netlist. On ``0cf5e6a``, with the registered inputs of the retransmit buffer,
the ARP staging rule and the DMA's handling of a cut receive entry, it gave
453,945 cells, 90,773 of them registers, and an area of 278,424.5 um2, and
met the clock with 10 ps to spare by the same estimate. ``make gate`` passed
on that netlist too. The RTL has not changed since. The block holds 100
macros:

======================  =====  ==========
macro                   count  area (um2)
======================  =====  ==========
``fakeram7_256x256``    66     181,624.3
``fakeram7_2048x39``    8      26,830.9
``fakeregfile_64x64``   26     5,962.4
======================  =====  ==========

The raw path report of the whole block gives -609.1 ps, from the cursor of
the receive parser's option parser to its timestamp value
(``u_rx_parser.u_opts.cursor_reg`` to ``tsval_reg``). It is taken before any
repair, with wires estimated from fan-out. The same unit alone shows
-218.7 ps in that report and meets setup with 403.9 ps in layout (see the
synthesis path reports above). The whole block has not been laid out, so its
timing rests on the estimate.

Earlier runs of the same target follow. With the memory rework, before the order event and record changes were merged, it gave
425,129 cells, 86,624 of them registers, and an area of 274,594.9 um2, and
met the 2,560 ps clock with 31 ps to spare by synthesis's estimate of the
layout, with the same 100 macros. ``make gate`` passed on that netlist.

After that merge, which brought the order event and record changes, the
same target gave 443,225 cells, 91,124 of them registers, and an area of
277,462.1 um2, and missed the clock by 40 ps by the estimate. The two
gate-level simulations were run by hand on that netlist with the same
sources and passed: every control output was known after reset, and
``order_conservative`` sent 64 good frames with no checksum, length or
decimal error.

With those changes the latest path ran inside order control, from
the slot registers (``start_tag_reg``, ``session_reg``) through the push
lanes and write positions of the order event queue to its memory. We now
register the event lanes and data once before the queue and count the staged
events in the ready rule. The same target then meets the clock, and the
latest path moves to the TCP engine's RTT estimator:

==========================  ========  =========  =========  ==========
RTL                         cells     registers  area       slack (ps)
==========================  ========  =========  =========  ==========
without event input stage   425,346   84,286     274,505.2  -1
with event input stage      423,956   84,498     274,299.2  52
``ccea95d``                 453,369   90,611     278,354.8  26
``0cf5e6a`` (current RTL)   453,945   90,773     278,424.5  10
==========================  ========  =========  =========  ==========

Every row was measured by ``make synth-mst_toe``.

Split proofs
~~~~~~~~~~~~

Six units were split into modules with no change of behaviour, and each
split was proved equal to the unit at ``149a9a6`` by
``make equiv-split-<unit> SPLIT_BASE=149a9a6`` before its tests were run. The
target's first form compared the old netlist with the new RTL directly. That
form passed for the template store and order control. For the other units
the checker found no names to pair registers or macros by across the moved
hierarchy and gave no answer, so the target now proves each netlist against
its own RTL and then the old netlist against the new one from two edges of
``rst``.

=================  ===================================  =========================
unit               result                               form of the proof
=================  ===================================  =========================
mst_tmpl_store     equivalent                           old netlist to new RTL
mst_order_ctrl     equivalent                           old netlist to new RTL
mst_rx_parser      equivalent in all three steps        three steps
mst_frame_builder  equivalent in all three steps        three steps
mst_rtx_buf        equivalent in all three steps        three steps
mst_tcp_engine     no answer in either form             (known issues)
=================  ===================================  =========================

The TCP engine's split also removed two redundant registers and moved three
RAMs into a submodule, and no comparison across it ended with an answer.
The known issues give each attempt.

Layout with the virtual port clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pnr-<unit>`` (and ``pnr-nospec-<unit>`` for the no-speculation build) ran
on every unit with the constraints above. The "before" columns are the
layouts of ``149a9a6`` with the former constraints (ports at the ideal edge,
50 ps hold uncertainty). Hold buffers are the cells that hold repair
inserted, as ``syn/figures.py`` counts them, and their share is of the
cells after layout. Slacks are in picoseconds. The units changed by the bus
reset work, the splits and the scheduler fix ran on their current RTL or on
the split RTL before the later merges, except where the table gives n/a.
The layout runs were still going when this note was written.

=====================  =========  ========  =========  ========  =========  =========  ========  ========
run                    before               after
block                  cells      hold %    cells      hold %    setup WC   setup BC   hold WC   hold BC
=====================  =========  ========  =========  ========  =========  =========  ========  ========
mst_mac_tx             2,677      20.8      2,349      9.7       224.3      1261.3     24.6      16.2
mst_mac_rx             3,289      26.9      2,583      7.6       220.6      1303.1     21.1      11.9
mst_axil_regs          5,896      25.1      5,166      14.4      715.6      806.5      36.2      18.9
mst_dma                24,364     36.1      19,842     21.3      85.9       550.3      41.3      10.5
mst_tx_sched           13,363     32.3      n/a        n/a       n/a        n/a        n/a       n/a
mst_frame_builder      29,031     42.4      19,814     15.7      37.0       473.1      20.1      13.7
mst_tcp_engine         119,988    30.1      113,510    26.8      3.6        393.9      34.9      3.2
mst_session_table      95,205     15.2      103,909    22.9      121.9      840.1      49.9      11.4
mst_timers             1,309      14.7      1,114      0.6       161.1      965.8      32.8      14.2
mst_order_ctrl         14,746     21.2      13,550     13.9      38.0       475.9      35.5      14.6
mst_rx_fifo            31,129     45.2      n/a        n/a       n/a        n/a        n/a       n/a
mst_patcher            46,856     33.0      35,400     10.3      39.0       452.5      40.8      10.4
mst_seq_acct           58,873     14.0      52,882     1.7       59.2       443.1      64.9      17.4
mst_rx_parser          78,758     32.2      69,396     22.9      355.0      1147.5     39.2      8.8
mst_tmpl_store         34,050     37.9      41,812     45.7      203.8      706.8      74.0      -26.6
mst_instr              57,260     37.4      45,860     21.3      47.8       757.2      49.3      10.0
mst_rtx_buf            156,908    54.5      89,668     21.8      -97.3      309.0      1.3       -156.5
nospec/mst_order_ctrl  n/a        n/a       12,952     14.1      109.9      510.0      38.7      14.6
nospec/mst_patcher     n/a        n/a       35,220     11.9      52.6       460.7      27.1      11.5
=====================  =========  ========  =========  ========  =========  =========  ========  ========

Every unit routed every net with no DRC violation. The hold buffer share fell
in 13 of the 15 units laid out both ways, from 54.5 % to 21.8 % in the
retransmit buffer, and rose in the session table (15.2 % to 22.9 %) and the
template store (37.9 % to 45.7 %). Three units miss: the
retransmit buffer misses setup at WC (-97.3 ps) and hold at BC (-156.5 ps),
and the template store misses hold at BC (-26.6 ps), on their first runs
with the new constraints. The RX FIFO and the scheduler had no finished
layout on their current RTL. These are listed in the known issues.

Whole block on the current RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-mst_toe`` on ``8052f9b``, whose RTL is the current one, gave
480,886 cells, 97,311 of them registers, and an area of 282,411.4 um2, and
met the clock with 26 ps to spare by synthesis's estimate of the layout. The
6,500 more registers than before are mostly the three 32-bit host counts of
each session. Its raw path report, taken before any repair, gives -517.7 ps
on the ISS hash round of the TCP engine
(``u_tcp_engine.u_intake.u_iss_hash.step_reg`` to ``m_hash``): a select net
with a fan-out of 88 takes 312 ps unbuffered, and a chain of about 40 cells
follows. The engine's own layout repairs that net and meets setup at WC with
3.6 ps. ``make gate`` passed on the same netlist: every control output was
known after reset, and ``order_conservative`` sent 64 good frames with no
checksum, length or decimal error.
