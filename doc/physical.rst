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

============================  ==========================================================
target                        what it does
============================  ==========================================================
``make synth``                Synthesizes each block at full size, with cell and area
                              reports and the worst slack. It fails if the clock is
                              missed, or if synthesis had to relax it.
``make equiv``                Proves each synthesized netlist equal to its RTL.
``make equiv-nospec``         Synthesizes order control and the patcher with
                              ``SPEC_EN=0`` and proves each netlist equal to its RTL
                              read with the same parameter.
``make pnr``                  Synthesizes, places and routes each block, checks the
                              sign-off figures below, and proves the routed netlist
                              equal to the synthesized one and that to the RTL.
``make pnr-nospec``           Does the same for order control and the patcher with
                              ``SPEC_EN=0``, with the RTL read with that parameter.
``equiv-split-<unit>``        Proves a unit that was split into modules equal to the
                              same unit at the commit ``SPLIT_BASE``. Each netlist is
                              proved against its own RTL, then the old netlist
                              against the new one from two edges of ``rst``.
``equiv-split-dsec-<unit>``   Synthesizes the unit at ``SPLIT_BASE`` and at
                              ``SPLIT_HEAD`` (``HEAD`` by default), each with its own
                              flow, and proves the two netlists equal by induction
                              with yosys-abc's ``dsec``. It fails on any answer but
                              equivalent, and after ``DSEC_WALL_S`` (1,800 s).
``make gate``                 Runs the synthesized ``mst_mac_tx`` and the synthesized
                              whole block from unknown state through reset in the
                              simulator, with the kit's cell models, the macro
                              models and timing off, then runs one top-level test
                              (``GATE_TEST``, ``order_conservative`` by default) on
                              the whole-block netlist.
============================  ==========================================================

Output goes to ``build/syn/<block>`` and ``build/pnr/<block>``, and the
no-speculation layouts to ``build/pnr/nospec/<block>``. ``PNR_THREADS``
sets the threads of a layout run (all cores by default). A layout run of a
small unit takes 1 to 4 minutes on 8 cores.

Constraints
-----------

One constraint file, ``syn/mst_toe.sdc``, serves synthesis and layout. In
the block, a unit's inputs are driven and its outputs are read by registers
on the same clock tree as its own. The unit ports are therefore timed
against a virtual clock (``clk_port``) of the same period, whose source
latency is the latency of the unit's clock tree at its registers. The
values come from a table in the constraint file, keyed by the design name.
A design without an entry (the whole block) keeps its ports at the ideal
edge of ``clk_port``.

=========================  ==============================  ==============================
item                       value                           applies to
=========================  ==============================  ==============================
clock period               2560 ps                         ``clk`` and ``clk_port``
clock uncertainty, setup   50 ps                           both clocks
clock uncertainty, hold    20 ps                           both clocks
port clock latency, early  the unit's earliest register    inputs at hold, outputs at
                           latency at BC                   setup
port clock latency, late   the unit's latest register      inputs at setup, outputs at
                           latency at WC                   hold
input delay, maximum       768 ps after ``clk_port``       every input but the clock
input delay, minimum       20 ps after ``clk_port``        every input but the clock
output delay, maximum      768 ps before ``clk_port``      every output
output delay, minimum      20 ps                           every output
output load                2 fF                            every output
=========================  ==============================  ==============================

The port delays are the same as before, but they now count from an edge
that reaches the ports as late as the tree reaches the registers. Before,
the ports were timed against ``clk`` itself, whose edge is ideal at a port
while the propagated clock reached the registers 70 to 660 ps later at WC.
Every input with a short path then needed hold buffers for the whole
insertion delay, and the retransmit buffer held 85,541 hold buffers in
156,908 cells. Hold also carried the full 50 ps of setup uncertainty. A
hold check compares two arrivals of the same edge, so the period jitter
that most of the setup margin stands for does not enter it, and hold now
has 20 ps of its own.

A constraint file has no values per corner. The ``-early`` and ``-late``
values of a source latency choose between the launch and the capture of a
check, and the tree is about twice as fast at BC as at WC. Each check
therefore takes the value that is safe at both corners:

======  ===================================  ===================================
check   inputs (``clk_port`` launches)       outputs (``clk_port`` captures)
======  ===================================  ===================================
setup   late, exact at WC, late at BC        early, exact at BC, early at WC
hold    early, exact at BC, early at WC      late, exact at WC, late at BC
======  ===================================  ===================================

Where a value is not exact, the check is pessimistic by the difference
between the two latencies. This costs setup slack only at BC, where there
is plenty, but it costs hold buffers on inputs at WC and on outputs at BC.
Before the tree is built, ``clk`` has an ideal network latency equal to the
late value, so that synthesis and placement see the input budget that setup
at WC will have. That latency is dropped once the flow propagates the
clock. The latency of ``clk_port`` is a source latency, because a network
latency on a virtual clock would be dropped there too. The reports
``4_port_paths.rpt`` (after clock tree synthesis and hold repair) and
``6_port_paths.rpt`` (final, extracted) in the layout's report folder show
it on the input and output paths with the least hold slack at each corner.

The reset inputs (``rst``, ``rst_bus``) get the same delays, but only from
clock tree synthesis on (``syn/reset_delays.tcl``). Before placement a
reset net is unbuffered and drives every register, so timing it there would
show a miss that buffering removes, and synthesis would spend area on it.

Port clock latency
~~~~~~~~~~~~~~~~~~

The latency of a unit's tree is measured as ``syn/signoff.tcl`` measures it
on every layout: the earliest clock arrival at a register at BC
(``latency_early`` in ``signoff.txt``) and the latest at WC
(``latency_late``). Macro clock pins are left out, because the registers of
the neighbouring units are flip-flops.

Clock tree synthesis lets the tree wait for a port clock that has a latency,
so a unit's tree moves with its table entry. Earlier runs with the port
clock, which used the trees of the layouts that ``make pnr-<unit>`` made on
``149a9a6``, built trees up to 45 ps later at WC (the transmit scheduler)
and up to 125 ps earlier (the instrumentation). Each entry therefore spans
the tree on ``149a9a6`` and the tree of an earlier run with the port clock,
widened by 5 % on either side and rounded outwards. The TCP engine's entry
also spans the tree of its second run. The frame builder and the retransmit
buffer had no run with the port clock before their final one, so theirs span
the tree on ``149a9a6`` alone. The figures are in picoseconds, earliest at
BC to latest at WC, all from ``pnr-<unit>``. The earlier runs were made on
``38abfe1`` (the MAC units, the AXI4-Lite registers, the transmit scheduler,
the timers, order control and the receive parser), ``9572c69`` (the DMA, the
TCP engine, the session table and the RX FIFO), ``16e2e49`` (the patcher and
the sequence accounting) and ``62a79c8`` (the template store and the
instrumentation), and the TCP engine's second on ``c34c07f``.

=================  ===========  ======================  ==========  ============
block              ``149a9a6``  earlier runs            table       final layout
=================  ===========  ======================  ==========  ============
mst_mac_tx         34 to 72     43 to 92                32 to 97    36 to 74
mst_mac_rx         38 to 81     39 to 81                35 to 87    37 to 81
mst_axil_regs      46 to 93     47 to 95                42 to 100   46 to 95
mst_dma            69 to 140    75 to 152               65 to 160   78 to 166
mst_tx_sched       48 to 97     67 to 141               44 to 149   65 to 139
mst_frame_builder  72 to 143    -                       68 to 151   76 to 159
mst_tcp_engine     187 to 370   176 to 350, 128 to 260  121 to 389  130 to 254
mst_session_table  133 to 266   123 to 249              117 to 280  130 to 248
mst_timers         33 to 73     33 to 73                30 to 77    41 to 87
mst_order_ctrl     61 to 121    70 to 141               57 to 149   75 to 158
mst_rx_fifo        139 to 270   123 to 240              116 to 285  127 to 247
mst_patcher        81 to 161    94 to 186               76 to 196   98 to 201
mst_seq_acct       108 to 218   114 to 226              102 to 237  108 to 223
mst_rx_parser      101 to 205   118 to 232              95 to 245   103 to 212
mst_tmpl_store     344 to 661   238 to 494              225 to 695  254 to 486
mst_instr          182 to 369   118 to 244              112 to 388  167 to 324
mst_rtx_buf        304 to 611   -                       289 to 642  195 to 387
=================  ===========  ======================  ==========  ============

The check of a layout compares its own tree with the latency it was timed
against. Where the tree ends later at WC than the late value, input setup
and output hold at WC are optimistic by the difference, and where it starts
earlier at BC than the early value, input hold and output setup at BC are
optimistic. A layout passes only if the slack of those checks covers the
difference. The tree moved again in the final runs, mostly later at WC,
because the wider entries raised the latency that it waits for. The
retransmit buffer's tree on ``5d6972b`` came out earlier instead, 94 ps
before the early value at BC.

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

Hold repair aims at 10 ps of hold slack (``HOLD_SLACK_MARGIN``). The flow's
own repair stops at a buffer budget of 20 % of the cells, so a second hold
pass after clock tree synthesis (``syn/hold_repair.tcl``) may use up to
100 %. During that pass, and during the flow's repair after global routing,
``syn/output_margin.tcl`` asks the outputs for a further 15 % of the tree's
latency, and ``syn/output_margin_end.tcl`` sets the margin back before the
step writes its constraints. The capture clock of an output is ideal, and
the extracted layout found output paths faster at BC than the estimates
that repair works with, in the clock tree, in the wire to the port and in
hold buffers that setup repair sized up.

The first runs with the port clock, on ``782afd0``, had only the 10 ps
margin. The session table then missed hold at BC by 16.6 ps at
``stb_wscale[2]``, where the estimate after the clock tree had given
20.7 ps, and the RX FIFO missed it by 5.7 ps. A fixed 40 ps more on outputs
closed both (``9572c69``), but the timers then held 191 hold buffers
(``16e2e49``) where 2 had served. The TCP engine missed hold at BC by 13.4 ps at
``eng_rst_seq[0]`` with the margin after the clock tree alone (``c34c07f``),
because setup repair after global routing had sized up its hold buffers.

``syn/signoff.tcl`` runs on the final, extracted layout and writes the
figures that the check reads. ``syn/figures.py`` prints them, with the cell
and macro counts of the flow's final report and the hold buffers, for every
block laid out. Hold repair names the buffers it inserts ``hold<N>``, and
they keep that name when they are resized, so ``syn/figures.py`` counts
them in the final netlist. A layout passes if:

* the worst setup and hold slack is 0 or more at WC and at BC,
* every signal net with two or more pins has wires,
* the router's DRC report lists no violation,
* where the unit's own clock tree lies outside the port clock latency, the
  slack of the checks that this makes optimistic covers the difference,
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
buffers), which is the figure that the check reads. With the port clock,
synthesis takes the clock latencies of the constraints as given, so the
output paths lose the difference between the late and the early latency.
Area is in square microns and includes macros.

=================  ======  =========  =========  ==========  =========================
block              cells   registers  area       slack (ps)  target
=================  ======  =========  =========  ==========  =========================
mst_mac_tx         1,929   239        258.4      3           ``pnr-mst_mac_tx``
mst_mac_rx         2,196   378        311.4      21          ``pnr-mst_mac_rx``
mst_axil_regs      3,298   774        453.4      953         ``pnr-mst_axil_regs``
mst_dma            14,086  3,613      2,025.8    32          ``pnr-mst_dma``
mst_tx_sched       7,960   878        935.6      33          ``pnr-mst_tx_sched``
mst_frame_builder  12,308  2,286      1,704.3    10          ``pnr-mst_frame_builder``
mst_tcp_engine     74,080  15,994     14,958.4   57          ``pnr-mst_tcp_engine``
mst_session_table  71,034  14,231     10,139.6   3           ``pnr-mst_session_table``
mst_timers         842     153        105.8      16          ``pnr-mst_timers``
mst_order_ctrl     10,478  1,933      1,484.2    25          ``pnr-mst_order_ctrl``
mst_rx_fifo        15,746  4,007      7,775.3    10          ``pnr-mst_rx_fifo``
mst_patcher        29,698  5,384      4,083.7    17          ``pnr-mst_patcher``
mst_seq_acct       44,286  6,144      6,250.5    12          ``pnr-mst_seq_acct``
mst_rx_parser      49,340  12,073     7,058.4    21          ``pnr-mst_rx_parser``
mst_tmpl_store     18,008  1,602      68,277.0   0           ``pnr-mst_tmpl_store``
mst_instr          32,203  8,168      28,113.2   65          ``pnr-mst_instr``
mst_rtx_buf        60,038  12,128     123,333.6  15          ``pnr-mst_rtx_buf``
=================  ======  =========  =========  ==========  =========================

The timers unit sits inside the TCP engine and is also counted there. The
rows were measured by the first step of the layout target, which runs the
same synthesis, on the commit that the layout table gives. Every
synthesized netlist above was proved equal to its RTL, by the proof steps
of its layout target or, for the template store and the retransmit buffer,
whose layouts missed, by the same steps run after the target had stopped.
The macros that the RAM wrappers chose are listed below.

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
synthesizes the two units with ``SPEC_EN=0`` into ``build/syn/nospec``, and
``make pnr-nospec`` lays them out.

==============  =======  ======  =========  =======  ==========  =============================
block           build    cells   registers  area     slack (ps)  target
==============  =======  ======  =========  =======  ==========  =============================
mst_order_ctrl  default  10,478  1,933      1,484.2  25          ``pnr-mst_order_ctrl``
mst_order_ctrl  nospec   10,091  1,897      1,438.8  7           ``pnr-nospec-mst_order_ctrl``
mst_patcher     default  29,698  5,384      4,083.7  17          ``pnr-mst_patcher``
mst_patcher     nospec   28,758  5,332      3,981.8  4           ``pnr-nospec-mst_patcher``
==============  =======  ======  =========  =======  ==========  =============================

Order control leaves out 36 registers and 387 cells in the no-speculation
build. When only the mode bit was tied to 0, synthesis kept every register of
order control in that build, and the patcher had no such build at all. The
saving is small, because the conservative path needs the same slots, field
images, checksum terms and patch multiplexer.

``make equiv-nospec`` proves each no-speculation netlist equal to its RTL,
read with ``SPEC_EN=0`` in the same synthesis run. Both proofs passed on
``892ef15``. The layouts of the no-speculation build are in the layout
table below, and both of their proofs passed as well.

Layout results
--------------

Every unit in the table was laid out whole, at full size, by
``pnr-<block>`` (``pnr-nospec-<block>`` for the no-speculation build) with
the constraints above. Slacks are in picoseconds, from the extracted final
layout. The commit column gives the commit whose RTL, constraints and layout
settings each run used. Cells after layout count standard cells without
fill and taps, as ``syn/figures.py`` prints them. The tree column gives how
far the unit's own clock tree lies outside the port clock latency of its
run, later at WC or earlier at BC, which the check holds against the slack.
The RTL of every other row is that of ``46a7216``. The transmit scheduler
was laid out again on ``83e932c`` after its holdoff change, and the template
store and the frame builder on the registered row port (``9be0169`` and
``35d4ee1``, whose store differs only in a comment). The retransmit buffer was laid
out again on ``5d6972b`` after its free list and output changes. The RTO clamp of the
engine's RTT estimator changed on ``1543c49``, and the engine was laid out
again on ``a8815d1``, whose engine RTL, constraints and layout settings are
those of ``1543c49``.

=======================  ===========  =======  ========  ========  =======  =======  ========  ===  ==========  =======  ===========
block                    synthesized  after    setup WC  setup BC  hold WC  hold BC  unrouted  DRC  tree        equal    commit
=======================  ===========  =======  ========  ========  =======  =======  ========  ===  ==========  =======  ===========
mst_mac_tx               1,929        2,349    224.3     1,261.3   24.6     16.2     0         0    within      yes      ``8f05655``
mst_mac_rx               2,196        2,583    220.6     1,303.1   21.1     11.9     0         0    within      yes      ``8f05655``
mst_axil_regs            3,298        5,166    715.6     806.5     36.2     18.9     0         0    within      yes      ``8f05655``
mst_dma                  14,086       19,842   85.9      550.3     41.3     10.5     0         0    6.5 late    yes      ``8f05655``
mst_tx_sched             7,960        10,450   63.1      483.7     29.0     17.8     0         0    within      yes      ``83e932c``
mst_frame_builder        12,308       19,988   39.2      470.3     20.7     14.3     0         0    8.2 late    yes      ``35d4ee1``
mst_tcp_engine           74,080       110,321  1.6       380.8     35.2     7.2      0         0    within      yes      ``a8815d1``
mst_session_table        71,034       103,909  121.9     840.1     49.9     11.4     0         0    within      yes      ``c34c07f``
mst_timers               842          1,114    161.1     965.8     32.8     14.2     0         0    9.9 late    yes      ``8f05655``
mst_order_ctrl           10,478       13,550   38.0      475.9     35.5     14.6     0         0    9.3 late    yes      ``be9a860``
mst_rx_fifo              15,746       22,001   642.9     1,087.7   22.5     15.0     0         0    within      yes      ``be9a860``
mst_patcher              29,698       35,400   39.0      452.5     40.8     10.4     0         0    5.5 late    yes      ``8f05655``
mst_seq_acct             44,286       52,882   59.2      443.1     64.9     17.4     0         0    within      yes      ``be9a860``
mst_rx_parser            49,340       69,396   355.0     1,147.5   39.2     8.8      0         0    within      yes      ``8f05655``
mst_tmpl_store           18,008       41,912   105.1     594.5     76.8     -31.5    0         0    within      yes      ``9be0169``
mst_instr                32,203       45,860   47.8      757.2     49.3     10.0     0         0    within      yes      ``be9a860``
mst_rtx_buf              60,038       88,742   -25.7     305.6     24.3     -176.2   0         0    93.8 early  yes      ``5d6972b``
mst_order_ctrl (nospec)  10,091       12,952   109.9     510.0     38.7     14.6     0         0    1.2 late    yes      ``8f05655``
mst_patcher (nospec)     28,758       35,220   52.6      460.7     27.1     11.5     0         0    12.2 late   yes      ``8f05655``
=======================  ===========  =======  ========  ========  =======  =======  ========  ===  ==========  =======  ===========

Every layout in the table routed all nets with no DRC violation. The check
stops the target before the proofs where a layout misses. On the retransmit
buffer's layout both proofs were then run by
``make -i pnr-signoff-mst_rtx_buf``, which goes on past the check, and
passed, and the two proofs of the template store were run by hand with the
target's own commands and passed. 15 of the 17 units meet every check. The
retransmit buffer misses setup at WC and hold at BC (see below), and the
template store misses hold at BC. The TCP engine meets setup at WC by only
1.6 ps, and hold at BC by 7.2 ps at its ``eng_st_rto`` outputs.

The engine's latest path at WC is the session table's peer address, which
passes through the engine to the reset reply without a register
(``stb_tuple_peer_ip`` to ``eng_rsp_peer_ip``). The port clock launches it
at the early latency for hold and captures it at the late one, so hold at
BC needs 248 ps of delay on it. The 23 hold buffers that provide this take
some 650 ps at WC of the 706 ps that setup leaves. In the whole block the
same bits run from a register of the session table straight to the reset
reply. The other paths of the engine have more margin:

* between registers, the ISS hash round (``u_intake.u_iss_hash.step_reg``
  to ``v1_reg``) meets with 82.9 ps,
* the initial congestion window (``u_compare.syn_cwnd``), the latest path
  of the layout on ``8f05655`` at 3.6 ps, meets with 101.1 ps,
* the SRTT update (``u_rtt.u_rtt_est.s1_srtt_reg``) meets with 108.0 ps,
  and the RTO stage (``u_rtt.u_rtt_est.out_rto``) with 301.4 ps.

All four are at WC on the extracted final layout. The first is from the
final report of ``pnr-mst_tcp_engine``. The other three were read by hand
from the same layout, with its own constraints and parasitics, because the
target reports only the worst paths.

The template store has missed hold at BC on every run. With the row port
driven by the macros through the read multiplexer it missed by 35.3 ps
(``62a79c8``, with the entry measured on ``149a9a6`` alone) and by 26.6 ps
(``be9a860``), at ``tpl_rd_data``. Repair then reported that setup could not
spare what hold would take on some of those paths.

On ``9be0169`` the row port is driven by a register, and the layout misses
by 31.5 ps. A report of every failing endpoint of the final layout at BC,
made by hand, shows that the miss is not tied to the macros:

======================  =========  ===============  ===================
outputs                 endpoints  worst hold (ps)  driven by
======================  =========  ===============  ===================
``tpl_rd_data``         55         -31.5            row register
``tpl_meta_*``          22         -20.3            macros, one register
``template_reg_rdata``  6          -16.6            host read register
======================  =========  ===============  ===================

The registers are clocked some 260 ps after the edge at BC, and their
outputs must reach the port after the late value of 695 ps, so each needs
about 400 ps of hold buffers, 24 of them in a chain on the worst path. After
global routing, repair met hold on every output with 10 ps to spare above its
output margin of some 73 ps, and the extracted layout found the worst path
at least 114 ps faster. Setup at WC keeps 105.1 ps in the final layout.
The late value comes
from the tree on ``149a9a6`` (661 ps), while the store's own tree now ends at
486 ps at WC. An entry measured on the current tree, or an output margin
that follows the padding rather than the tree, would shorten the chains.
Both lie in the constraints and layout settings, which were not changed.

The DMA, the timers, the patcher and both no-speculation units were laid out
on ``8f05655`` under a check that required the tree to lie wholly within
the port clock latency. Their trees ended 1 to 12 ps later at WC than the
late value, which stopped the target before the proofs. The check was then
changed to the one described above, and ``make pnr-signoff-<block>`` ran it
and both proofs on ``be9a860`` on the same layouts, and all passed.

The runs of the table used 4 threads, two layouts at a time, on a shared
machine. After synthesis, a small unit took 1 to 2 minutes, the session
table 16, the TCP engine 6 and the retransmit buffer 34, proofs included.
The engine's run on ``a8815d1`` used 6 threads on six cores that other jobs
shared, and took 11 minutes after synthesis, proofs included.

Hold buffers
~~~~~~~~~~~~

The instances that hold repair inserted are counted by ``syn/figures.py`` in
the final netlist. The columns before are the layouts that ``make
pnr-<unit>`` made on ``149a9a6`` with the earlier constraints (ports at the
ideal edge of ``clk`` and 50 ps of hold uncertainty), and the columns after
are the layouts of the table above. Each share is of the cells of its own
layout.

=================  ============  ============  ======  ===========  ============  ======
block              cells before  hold buffers  share   cells after  hold buffers  share
=================  ============  ============  ======  ===========  ============  ======
mst_mac_tx         2,677         556           20.8 %  2,349        228           9.7 %
mst_mac_rx         3,289         886           26.9 %  2,583        197           7.6 %
mst_axil_regs      5,896         1,477         25.1 %  5,166        744           14.4 %
mst_dma            24,364        8,793         36.1 %  19,842       4,229         21.3 %
mst_tx_sched       13,363        4,313         32.3 %  10,450       1,415         13.5 %
mst_frame_builder  29,031        12,304        42.4 %  19,988       3,268         16.3 %
mst_tcp_engine     119,988       36,073        30.1 %  110,321      26,915        24.4 %
mst_session_table  95,205        14,461        15.2 %  103,909      23,796        22.9 %
mst_timers         1,309         192           14.7 %  1,114        7             0.6 %
mst_order_ctrl     14,746        3,128         21.2 %  13,550       1,886         13.9 %
mst_rx_fifo        31,129        14,079        45.2 %  22,001       5,027         22.8 %
mst_patcher        46,856        15,464        33.0 %  35,400       3,647         10.3 %
mst_seq_acct       58,873        8,220         14.0 %  52,882       879           1.7 %
mst_rx_parser      78,758        25,335        32.2 %  69,396       15,915        22.9 %
mst_tmpl_store     34,050        12,902        37.9 %  41,912       18,841        45.0 %
mst_instr          57,260        21,440        37.4 %  45,860       9,780         21.3 %
mst_rtx_buf        156,908       85,541        54.5 %  88,742       17,467        19.7 %
=================  ============  ============  ======  ===========  ============  ======

Inputs now need padding only for the difference between the late and the
early latency, and only at WC, where a buffer is slow, and paths between
registers need 30 ps less. Outputs, which needed none before, now need the
same difference at BC, where a buffer is fast, plus the output margin of hold
repair. Units with wide outputs and deep trees gain least, and two lose.
The session table has 2,472 output bits, and its hold buffers rose from
14,461 to 23,796, of which 18,411 sit on paths to an output. The template
store's rose from 12,902 to 18,841, of which 16,682 sit on paths to an
output (6,205 of them to ``tpl_rd_data``), and its layout misses hold. In
the retransmit buffer they fell from 85,541 to 17,467, but that layout
misses timing.

The frame builder takes the first header words of every session as vector
inputs, which gives it 3,664 pins. At 24 % utilization the die edge had
3,532 pin positions and pin placement stopped, so it is now laid out at 22 %.
A builder that took every word of a template row from the store's registered
port, without a row register of its own, synthesized to 11,720 cells, and its
die at 22 % had 3,596 positions, so the builder keeps that register.

Synthesis path reports
~~~~~~~~~~~~~~~~~~~~~~

The figures of this section were taken with the earlier constraints, whose
ports were at the ideal edge of ``clk``. The path report of synthesis
(``timing.txt``) is taken with ideal clocks and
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
-77.9 ps, is no longer among the four worst raw paths of the engine. It was
the latest path of the engine's layout, from the session table's MSS input
(``stb_eng_mss``) to the initial window (``u_compare.syn_cwnd``), and met
with 53.0 ps. Both sides of the table were measured by ``pnr-<block>``, on
``875f864`` for the session table, on ``9b961c4`` for the DMA and on
``ccea95d`` for the other units.

Retransmit buffer
~~~~~~~~~~~~~~~~~

The retransmit buffer closed on its fourth attempt (``f787115``), with the
earlier constraints, and misses with the port clock (``8f05655`` and the two
runs after it). Every run routed all nets with no DRC violation.

===========  ========  ========  =======  =======  ==================  =====================
RTL          setup WC  setup BC  hold WC  hold BC  cells after layout  worst setup path from
===========  ========  ========  =======  =======  ==================  =====================
first        -85.6     n/a       met      met      n/a                 ``dma_seg_len``
second       -70.4     n/a       n/a      n/a      n/a                 ``cfg_order_reserve``
``892ef15``  -79.0     522.6     11.1     -3.1     130,126             ``cfg_order_reserve``
``01c3dd9``  -48.2     520.3     15.4     4.5      118,546             ``ord_rsv_req``
``f787115``  31.0      529.6     66.3     2.8      156,908             met
``8f05655``  -97.3     309.0     1.3      -156.5   89,668              ``rst_bus``
``674bfc2``  -27.9     308.3     10.6     -160.3   94,371              ``sch_host_session``
``5d6972b``  -25.7     305.6     24.3     -176.2   88,742              ``sch_host_session``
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

With the earlier constraints the unit inputs cost most of the timing. Every
input arrived 20 ps after the ideal edge at minimum, while the clock tree
reached the registers some 550 ps late at WC. Repair therefore put some 25
hold buffers on an input that had a short path, and a long path from the
same input passed through them. When a register's synchronous reset was
merged with such an input, ``rst`` passed through them too. Of the 156,908
cells in the layout of ``f787115``, 85,541 are hold buffers, and the layout
holds about 27,000 more cells than that of ``892ef15``. Its hold slack at
BC is 2.8 ps, below the 10 ps that repair aims at, because repair reported
after clock tree synthesis that it could not keep that margin on every
path.

With the port clock (``8f05655``, the split RTL) the layout holds 89,668
cells, 19,540 of them hold buffers. It misses setup at WC by 97.3 ps from
``rst_bus`` through the booking arithmetic of the free list (a chain of full
adders) to ``u_free.booked_reg``, and hold at BC by 156.5 ps at
``rtb_rsv_ok``. Synthesis sees no input delay on a reset, so it had placed
``rst_bus`` at the head of those adders. The RTL was then changed twice,
with the behaviour at the ports unchanged:

* ``674bfc2`` sums every booking and free-list FIFO count that an edge can
  load from registers, so that ``rst_bus`` only picks one. The answers of
  ``rtb_rsv_ok`` are registered for a booking, a cut segment and neither, and
  ``rtb_host_pending`` is loaded from the list sequencer's next-state bits.
  Every path from ``rst_bus`` meets setup. The layout missed setup at WC by
  25.4 ps from ``pt_payload_len`` to ``u_copy.next_count_reg``, through hold
  buffers at both ends, besides the outputs below.
* ``5d6972b`` also takes the order copy's start test from registers. Every
  path into a register now meets setup and hold at both corners, the latest
  from ``rst_bus`` with 129.5 ps at WC. Both proofs pass on this layout
  (``make -i pnr-signoff-mst_rtx_buf``, which goes on past the failed check).

What still misses are paths from inputs to outputs, which no padding can
meet under the unit's table entry. Such a path is launched by the port clock
at its early latency and captured at its late one, so at BC it must take at
least 642 - 289 - 20 = 333 ps. At WC it starts 768 ps after the late latency
and must arrive 768 ps and the 50 ps of uncertainty before the early one of
the next edge, so it may take at most 621 ps.
The cells are about twice as slow at WC as at BC, so padding for hold at BC
breaks setup at WC, and repair takes it back. The register paths to the same
outputs are then left short as well, as from ``u_lists.pend_head_len_reg``
to ``rtb_host_head_len`` (-176.2 ps at BC on ``5d6972b``). The buffer has
such paths from:

* ``rst`` to every output that it gates (``rtb_rsv_ok``,
  ``rtb_host_pending``, ``dma_seg_ready``, ``dma_dat_ready``, ``rtb_seg_ack``
  and ``rtb_pay_valid``), which are low in every cycle in which ``rst`` is
  high,
* ``rst_bus`` to ``dma_seg_ready`` and ``dma_dat_ready``, for the same
  reason,
* ``ord_rsv_count`` to ``rtb_rsv_ok``, which answers the count in the same
  cycle,
* ``sch_host_session`` to ``rtb_host_head_len``, which gives the head length
  of the session selected in the same cycle.

The interface requires each of these, so registered outputs cannot remove
them. The worst hold path at BC of ``8f05655`` ran from ``rst`` to
``rtb_rsv_ok`` (``6_port_paths.rpt``), not through the logic, and a timing
report of the three final netlists, taken by hand with the flow's
constraints and parasitics, shows every output of the list short at BC. The
worst setup misses of ``674bfc2`` and ``5d6972b`` at WC are on the paths
from ``sch_host_session``, where repair left part of its hold padding.
Closing them needs a narrower port clock entry for the unit, or an interface
that gives the unit the reset, the session and the count a cycle ahead of
their use, so that these outputs can come from registers. Both lie outside
this unit's RTL, so the layout was not run a third time.

``make equiv-split-mst_rtx_buf SPLIT_BASE=4185f73``, run before the copy
change, proved the old and the new netlist each equal to its RTL. Its third
step, the old netlist against the new one from reset, gave no answer within
its budget, because the new registers have no partner in the old netlist.

Gate-level checks
-----------------

``make gate`` passed on ``1543c49``, the current RTL, with the whole-block
netlist that the port clock gives (see the whole block below). It had passed
on ``ccea95d``, ``0cf5e6a`` and ``8052f9b`` with the earlier constraints as
well. Every register and every macro word of a netlist starts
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
  no retransmission flagged.

What was not run
----------------

* Layout of the whole block.
* The equivalence proof of the whole-block netlist against its RTL.
* The synthesis path reports above with the port clock.
* A fourth layout of the template store or the retransmit buffer. Their
  remaining misses are on outputs, which the port clock latency entries of
  the constraints do not let any padding meet (see their sections).
* Table entries equal to each unit's final tree. Each entry spans earlier
  trees, and the check covers the difference where the final tree lies
  outside it.

Whole block
-----------

``make synth-mst_toe`` synthesizes the whole top at full size with the
libraries and constraints of the units and without any timing exception.
The whole block has no entry in the latency table, so its ports stay at the
ideal edge of ``clk_port``. On ``e91e12b``, the final RTL with the
scheduler's holdoff, the registered row port and the retransmit buffer's
output changes, it meets the clock by synthesis's estimate of the layout.
The column for ``1543c49`` gives the run described below it.

=======================================  =============  =============  =================
figure                                   ``e91e12b``    ``1543c49``    target
=======================================  =============  =============  =================
cells                                    481,266        481,355        ``synth-mst_toe``
registers                                97,657         97,310         ``synth-mst_toe``
area, macros included                    282,523.7 um2  282,483.0 um2  ``synth-mst_toe``
macros                                   100            100            ``synth-mst_toe``
slack by the layout estimate             28 ps          36 ps          ``synth-mst_toe``
worst path of the path report            -460.1 ps      -442.3 ps      ``synth-mst_toe``
total negative slack of the path report  -113,883 ps    -420,469 ps    ``synth-mst_toe``
gate-level checks                        passed         passed         ``gate``
=======================================  =============  =============  =================

On ``e91e12b`` the worst path of the path report is the ISS hash round again
(``u_iss_hash.step_reg`` to ``m_hash``), which the engine's own layout meets
with 82.9 ps, and the gate-level checks passed as on ``1543c49``.

``make gate`` runs ``synth-mst_toe`` first, and the figures above come from
that run, whose netlist the gate-level checks then took. Every control
output was known after reset, and ``order_conservative`` sent 64 good
frames, 56 of them orders, with no checksum, length or decimal error and no
retransmission flagged. The macros have not changed since the memory
rework:

======================  =====  ==========
macro                   count  area (um2)
======================  =====  ==========
``fakeram7_256x256``    66     181,624.3
``fakeram7_2048x39``    8      26,830.9
``fakeregfile_64x64``   26     5,962.4
======================  =====  ==========

Which report decides
~~~~~~~~~~~~~~~~~~~~

Synthesis times the same netlist twice. The layout estimate
(``estimate.txt``, and the result line that ``make synth`` checks) adds
what placement and repair will add: wire loads from a rough placement, the
clock tree, buffer trees on nets of high fan-out and buffers at the ports.
The path report (``timing.txt`` and ``results.txt``) times the netlist
before any repair, with ideal clocks and wire loads by fan-out alone. There
an unbuffered net of some 40 to 90 sinks costs 150 to 310 ps, and the worst
paths are those that cross two or more such nets.

We let the estimate decide, because it times the netlist as repair will
leave it, and because it is the figure that the target checks. The path
report is read for paths that are late by their depth rather than by their
fan-out. The estimate is not a layout either. Of the units in the tables
above whose estimate was within 100 ps of the clock, the worst setup slack
at WC after layout came out below the estimate in the TCP engine (by 55 ps)
and the instrumentation (by 17 ps), and above it in every other unit but the
retransmit buffer, whose miss is on a reset path that synthesis does not
time. The whole block has not been laid out.

Path report
~~~~~~~~~~~

The worst path of the report on ``1543c49`` lies in the retransmit buffer's
lists. It runs from the session of an acknowledgement, through the read of
that session's list state and a 32-bit sequence compare, to
``u_rtx_buf.u_lists.release_due_reg``. Synthesis merged the session register
with another of equal value, so the report names the RTT estimator's tag
register (``u_tcp_engine.u_rtt.u_rtt_est.out_srtt_tag``) as the start. Four
nets of 38 to 62 sinks take 650 ps of the path before repair. The retransmit
buffer's own layout (``8f05655``) had its latest setup path elsewhere, from
``rst_bus``, so this path was faster there once repaired. We left it as it
is, because the estimate meets on it.

The ISS hash round (``u_tcp_engine.u_intake.u_iss_hash.step_reg`` to
``m_hash``), which led the report on ``8052f9b`` at -517.7 ps, is no longer
among the four worst endpoints of the report, and the hash unit was not
changed. On ``4185f73`` the report's worst path ran in order control, from a
slot's session register to the status queue
(``u_order_ctrl.u_report.u_status.mem_reg``), at -371.6 ps.

Port clock and the RTT estimator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the port clock, the RTL of ``8052f9b`` (unchanged up to ``4185f73``)
missed the clock by 142 ps by the estimate, where the earlier constraints
had given 26 ps to spare. Run again on that RTL with the earlier constraint
file (``SYN_SDC``), the same target gave the figures of ``8052f9b`` exactly,
so the difference comes from the constraints alone. The netlist changed with
them, and the latest path moved to the RTO stage of the RTT estimator
(``u_rtt_est.out_rttvar`` to ``out_rto``).

That stage added SRTT/8 and the variance term, compared the sum with
``RTO_MAX``, and then compared the result with ``RTO_MIN``. Synthesis built
the add as a chain of full adders, which took about 1.4 ns, and the two
compares and selects behind it took 0.8 ns. Each bound is now tested by a
sum of three rows of its own (the sign of SRTT/8 + variance - bound), beside
the RTO sum, so the clamp adds only a select behind the adders. The
function is unchanged, and the old and new module were proved equal with
Yosys's ``equiv_induct``, run by hand.

``test-rtt_est`` and ``test-tcp_engine``, each with three seeds,
``test-top-rtt-estimator``, ``test-top-rto-resend``,
``test-top-open-close`` and ``test-top-iss-rfc6528`` passed on the change,
as did ``make lint-default`` and ``make elab-default``. The first synthesis
after it met the clock, so no second attempt was needed. The latest path by
the estimate is now the SRTT update of the estimator's first stage, through
the read of the session's SRTT into ``u_rtt_est.s1_srtt_reg``. The engine's
own layout on this RTL (``pnr-mst_tcp_engine``) met every check at its first
attempt, and both of its proofs passed.

Earlier runs
~~~~~~~~~~~~

Every row was measured by ``make synth-mst_toe``. The rows up to
``8052f9b`` used the earlier constraints, whose ports were timed against
``clk``. Slacks are in picoseconds, and figures the earlier notes did not
keep are marked n/a.

=============================================  ========  =========  =========  ========  ===========
RTL                                            cells     registers  area       estimate  path report
=============================================  ========  =========  =========  ========  ===========
memory rework, before the order event merge    425,129   86,624     274,594.9  31        n/a
after the order event merge                    443,225   91,124     277,462.1  -40       n/a
without the event input stage                  425,346   84,286     274,505.2  -1        n/a
with the event input stage                     423,956   84,498     274,299.2  52        n/a
``ccea95d``                                    453,369   90,611     278,354.8  26        n/a
``0cf5e6a``                                    453,945   90,773     278,424.5  10        n/a
``8052f9b`` (split RTL)                        480,886   97,311     282,411.4  26        -517.7
``4185f73`` (port clock)                       481,969   97,310     282,465.2  -142      -371.6
``1543c49`` (port clock, RTO clamp)            481,355   97,310     282,483.0  36        -442.3
=============================================  ========  =========  =========  ========  ===========

After the order event merge the latest path ran inside order control, from
the slot registers through the push lanes of the order event queue to its
memory, and registering the event lanes once before the queue closed it.
The RTL of ``ccea95d`` added the RFC 6528 ISS, silly-window avoidance, the
whole-MAC commit and the DMA's eight write bursts, and that of ``0cf5e6a``
the registered inputs of the retransmit buffer, the ARP staging rule and the
DMA's handling of a cut receive entry. The 6,500 more registers of
``8052f9b`` are mostly the three 32-bit host counts of each session. A path
report of the whole block before the unit splits gave -609.1 ps, from the
cursor of the receive parser's option parser to its timestamp value
(``u_rx_parser.u_opts.cursor_reg`` to ``tsval_reg``).

Split proofs
~~~~~~~~~~~~

Six units were split into modules with no change of behaviour. Five splits
were proved equal to the unit at ``149a9a6`` by
``make equiv-split-<unit> SPLIT_BASE=149a9a6`` before their tests were run,
and the TCP engine's split later by the open tools, as described below. The
target's first form compared the old netlist with the new RTL directly. That
form passed for the template store and order control. For the other units
the checker found no names to pair registers or macros by across the moved
hierarchy and gave no answer, so the target now proves each netlist against
its own RTL and then the old netlist against the new one from two edges of
``rst``.

=================  ============================================  ==========================
unit               result                                        form of the proof
=================  ============================================  ==========================
mst_tmpl_store     equivalent                                    old netlist to new RTL
mst_order_ctrl     equivalent                                    old netlist to new RTL
mst_rx_parser      equivalent in all three steps                 three steps
mst_frame_builder  equivalent in all three steps                 three steps
mst_rtx_buf        equivalent in all three steps                 three steps
mst_tcp_engine     no answer by the checker, equivalent by dsec  old netlist to new netlist
=================  ============================================  ==========================

The TCP engine's split (``f9f98e7``) also removed two redundant registers
and moved the view, status and scan RAMs into ``u_mirror``. The checker gave
no answer on any comparison across it (exit 2). Against the split RTL it
paired macros by instance name and found none, and with the macros renamed
by hand it used up its 1,800 s. Against the split netlist it found no
relation between the registers without a reset, and used up its search
share (1,139 s and 2,040 s) from two edges of ``rst``, also with unreset
registers left free after the reset.

We proved this split instead with an open tool, by
``make equiv-split-dsec-mst_tcp_engine SPLIT_BASE=f9f98e7^ SPLIT_HEAD=f9f98e7``
(the parent is ``149a9a6``, the base of the other splits). The target
synthesizes both commits with their own synthesis target, writes each
netlist as an AIGER file with yosys (``syn/split_dsec.tcl``) and compares
the two with yosys-abc's ``dsec``:

* The standard cells are read from the slow-corner Liberty files with their
  functions and flattened into the netlist. Each ``DFFHQNx*`` flip-flop
  becomes one rising-edge register on ``clk`` that holds its ``QN`` value,
  and the register's second state variable has no load and is removed.
* Every macro is cut out as a black box. Its outputs become free inputs and
  its inputs, clock pins included, become outputs, named by instance and
  pin. The RAM contents therefore need no model, and every macro pin is
  compared in every cycle.
* Macros are paired by instance name after the renames in
  ``DSEC_MACRO_MAP_mst_tcp_engine``, which map ``u_mirror.u_view_ram``,
  ``u_mirror.u_status_ram`` and ``u_mirror.u_scan_ram`` of the split netlist
  to ``u_view_ram``, ``u_status_ram`` and ``u_scan_ram``. The 12 macros of
  ``u_record_ram`` keep their names, and every one of the 20 macros on each
  side is paired. The target fails if the two files do not have the same
  ports.
* Both netlists start from one state, with every register cleared by
  ``setundef -init -zero``. A cleared ``QN`` state is a register value of
  one, so the proof starts from the state in which every register holds
  ones.

The figures below are those of
``make equiv-split-dsec-mst_tcp_engine SPLIT_BASE=f9f98e7^ SPLIT_HEAD=f9f98e7``.

==========================  ===================  ===================
figure                      base (``149a9a6``)   split (``f9f98e7``)
==========================  ===================  ===================
cells after synthesis       74,251               74,251
registers in the AIGER      15,824               15,824
AND nodes                   287,698              287,698
inputs, outputs             2,418, 4,475         2,418, 4,475
macros, paired by name      20                   20
==========================  ===================  ===================

``dsec`` proved every register of the retimed miter equal to another
register or to a constant by induction (41 iterations), which left no
register to check, and answered "Networks are equivalent" after 85 s. The
whole target took 478 s: about 1 minute of synthesis, 5 of AIGER files and
90 s of comparison, on ``taskset -c 2-7`` with ``SYNTH_THREADS=2``. Two
earlier runs of the same target, while other jobs loaded the machine more,
answered the same after 136 s and 219 s (906 s for the whole target).

To check that the comparison can fail, we ran it alone on two copies of the
split netlist, each with one inverter removed and its input wired to its
output, by ``make dsec-netlists-mst_tcp_engine DSEC_NETLIST_HEAD=<copy>``.
The copies were not kept. When ``dsec`` gives any answer but equivalent,
the target runs BMC (``bmc3``, up to 40 cycles) on a miter with one output
per port bit and prints the first cycle in which a port differs, with that
port.

==============================  ===========================  ==================================
inverter removed                ``dsec``                     first difference (BMC)
==============================  ===========================  ==================================
at ``eng_snd_bump_valid``       not equivalent after 1 s     ``eng_snd_bump_valid``, cycle 0
at D of ``p_event_reg[97]``     no answer, stopped at        ``wdata_in[43]`` of record RAM
                                1,800 s (``DSEC_WALL_S``)    column 6, cycle 5
==============================  ===========================  ==================================

The target failed on both copies. ``dsec`` finds a difference at a port at
once, but it gave no answer in 30 minutes on one that takes five cycles to
reach a port, and only BMC found that one. A second run on that copy with
``DSEC_WALL_S=600`` stopped at 600 s, after the register correspondence had
left 52,269 of the 60,005 registers of the retimed miter unproved, and its
BMC step printed the difference in the table, so the target failed in
1,158 s. A target that fails with no
answer therefore says nothing about whether the netlists differ, and the
BMC line, if any, says where.

The proof covers every input sequence from the all-ones state, resets
included. It does not cover other power-up values of the registers without
a reset, which the checker's own comparison would have covered. The known
issues list this.
