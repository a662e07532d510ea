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
``make pnr``                  Synthesizes, places and routes each block, checks the
                              sign-off figures below, and proves the routed netlist
                              equal to the synthesized one and that to the RTL.
``make synth-<build>``,       The same three steps for the blocks whose logic
``make equiv-<build>``,       depends on a build option, with the RTL read with the
``make pnr-<build>``          build's parameters. The builds are ``nospec``
                              (``SPEC_EN=0``) and ``noinstr`` (``INSTR_EN=0``).
``make check-budgets``        Checks that every net between two units splits the
                              period between the output delay of its driver and the
                              input delay of its reader.
``place-<block>``             Synthesizes a block, places it with the layout
                              configuration, repairs its timing and reports setup
                              slack at WC and hold slack at BC with placement
                              parasitics, first without and then with the reset
                              inputs timed. It fails on a negative or missing figure.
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

Output goes to ``build/syn/<block>``, ``build/pnr/<block>`` and
``build/place/<block>``, and that of a build option one folder deeper
(``build/pnr/noinstr/mst_axil_regs``). ``PNR_THREADS``
sets the threads of a layout run (all cores by default). A layout run of a
small unit takes 1 to 4 minutes on 8 cores.

Constraints
-----------

One constraint file, ``syn/mst_toe.sdc``, serves synthesis and layout. In
the block, a unit's inputs are launched and its outputs are captured by
registers on the same clock tree as its own. The layout therefore times
the ports of each unit from the clock at one of the unit's own registers,
its reference register, given as the ``-reference_pin`` of every input and
output delay. The timing engine takes the clock's arrival at that pin at
the corner being checked, so a WC check times the ports against the WC
tree and a BC check against the BC tree. The whole block has no reference
register and keeps its ports at the ideal edge of a virtual clock
(``clk_port``).

=========================  ==============================  ===========================
item                       value                           applies to
=========================  ==============================  ===========================
clock period               2560 ps                         ``clk`` and ``clk_port``
clock uncertainty, setup   50 ps                           both clocks
clock uncertainty, hold    20 ps                           both clocks
port clock, unit           ``clk`` at the clock pin of     every port
                           the reference register
port clock, whole block    ``clk_port``, ideal             every port
input delay, maximum       768 ps after the port clock     every input but the clock and
                                                           those of the budget table
input delay, minimum       20 ps after the port clock      every input but the clock
output delay, maximum      1,792 ps before the port clock  every output but those of the
                                                           budget table
output delay, minimum      0 ps                            every output
output load                2 fF                            every output
=========================  ==============================  ===========================

The reset inputs (``rst``, ``rst_bus``) take the input delays of the data
inputs in synthesis. In the layout they get them from clock tree synthesis
on, as described below.

Hold carries 20 ps of uncertainty, not the 50 ps of setup. A hold check
compares two arrivals of the same edge, so the period jitter that most of
the setup margin stands for does not enter it.

Port budgets
~~~~~~~~~~~~

Every net between two units is timed twice, once as an output of the unit
that drives it and once as an input of the unit that reads it. The two
delays are a budget that splits the period: the output delay of the driver
and the input delay of the reader add up to 2,560 ps on every such net, so
two layouts that each meet their own ports also meet the path between them.
By default an input arrives 30 % into the cycle (768 ps) and an output must
arrive 30 % into the cycle as well, which is an output delay of 1,792 ps.
Most outputs come straight from a register, so the driver needs little of
the cycle and the reader gets the rest.

The previous constraints gave every port 768 ps on both sides. A path that
was combinational on both sides of a boundary could then take up to
1,742 ps in each unit and pass both layouts, some 900 ps more than a
cycle. A combinational path through a unit (a feed-through) cannot meet the
default budget at all, because its input arrives at 768 ps and its output
is needed by the same time. The ports on such paths take their maximum
delays from a table in the constraint file (``port_budget``), which lists
both ends of each net. Each chain of feed-throughs has the period split
along it, and the check ``make check-budgets`` reads the table and the
connections of ``rtl/mst_toe.v`` and fails on any net between two units
whose two delays do not add up to the period.

The minimum delays follow the same rule for hold. The reader assumes that
an input holds for 20 ps after the edge and adds its 20 ps of hold
uncertainty to its own check. The driver must therefore hold its outputs
for those 20 ps, which is an output delay of 0 ps against the same hold
uncertainty, so the uncertainty is counted exactly once across a boundary.
The previous output delay of 20 ps let the driver's outputs change at the
edge, and the hold uncertainty was counted on neither side.

We found the feed-throughs from the synthesized units. Synthesis writes,
for each input, every output that it reaches through logic with the
latest path (``through.txt``), the latest path from each input to a
register (``inputs_to_registers.txt``) and from a register to each output
(``registers_to_outputs.txt``). These come from the path report, which
times the netlist before repair and is pessimistic on nets of high fan-out,
so the budgets were set from its delays through each unit and then checked
against the layout estimate, which the synthesis target reads, one unit at
a time.

The table below gives the budgets by chain, as the time into the cycle at
which each net must arrive at its reader (its input delay). The driver's
output delay is the period less that time. A unit's share of a chain is the
difference between the arrival of its output and that of its input, less
the setup uncertainty.

=================  =======================================  ============  ==============================================
chain              nets                                     arrival (ps)  reason
=================  =======================================  ============  ==============================================
registered starts  ``ord_start*``, ``stb_wscale``,          400           Registered in the driver and read through
                   ``eng_reset_*``, ``sch_start*``                        logic by the builder, the patcher or order
                   and others that begin a chain                          control, so they must leave the driver early.
builder lanes      ``bld_data``, ``bld_pay_start``          1,200         The builder forms its lanes from the start
                   ``bld_payload_pos``, ``bld_csum_pos``    1,050         and the session's options in the same cycle.
                   other lanes, session reads               900
patcher lanes      ``pt_data``                              1,500         The patcher passes the lanes on and answers
                   ``pt_abort``                             1,860         the start tag and the payload position in
                   ``pt_done_valid``, ``pt_done_good``      1,930         the same cycle.
                   other lanes                              1,000
template read      ``bld_tpl_rd_en``                        2,040         The builder stops the template read on the
                                                                          patcher's abort.
order window       ``ord_uw_session``                       1,150         Order control reads the sequence tables and
                   ``sqa_uw_idle``, ``sqa_uw_bytes``        1,910         back in one cycle.
host window        ``sch_uw_session``                       650           The scheduler reads the sequence tables and
                   ``sqa_uw_*`` of the scheduler            1,450         passes the bytes on to the throttle of order
                   ``sch_thr_spend``, ``sch_thr_return``    1,750         control in one cycle.
scheduler grants   ``eng_ctrl_req``, ``eng_retx_req``       400           The grants answer the engine's requests in
                   ``sch_thr_take``                         1,670         the same cycle.
                   ``sch_order_ok``                         1,800
sequence reads     ``bld_sqa_session``                      800           The builder and the engine read SND.NXT of
                   ``sqa_snd_nxt`` to the builder           1,660         a session and back.
                   ``eng_sqa_session``                      400
                   ``sqa_snd_nxt`` to the engine            950
head length        ``sch_host_session``                     600           The buffer answers the scheduler's session.
                   ``rtb_host_head_len``                    1,070
field writes       ``eng_data_ok``                          300           A field write follows the window, the done
                   ``ord_fld_wr``                           2,310         answer and the strategy port.
                   ``ord_fld_value`` and the like           1,100
reservations       ``tpl_meta_*``                           700           A count goes from the template store through
                   ``ord_rsv_count``                        1,000         order control to the buffer and back.
                   ``rtb_rsv_ok``                           1,250
reset gates        outputs of the buffer gated by ``rst``   1,220, 1,230  The resets arrive at 768 ps like any input,
                   outputs of the DMA gated by ``rst_bus``  1,000         and these outputs are low while they are high.
                   ``prs_sum_ready`` of the engine          1,160
DMA handshakes     ``rxf_c2h_*``                            400           The DMA passes the FIFO's and the bus's
                   ``dma_dat_*``                            1,000         handshakes through.
                   ``dma_seg_valid``                        1,120
=================  =======================================  ============  ==============================================

The constraint file gives every port of these chains, and a few registered
outputs behind long logic (``thr_host_ok``, ``tpl_meta_valid``,
``eng_st_rto``). Where a chain ends in glue logic of the top (the reset
reply, the AXI isolation, the MSS and host counters), only the unit's side
is in the table. The whole block takes the same rule for its own ports: the
bus and strategy outputs that the resets gate (``s_strat_ready``, the
AXI4-Lite ready outputs, ``m_axi_rready``, ``m_axi_wvalid`` and
``m_axi_bready``) and ``m_axi_araddr`` have smaller output delays.

Why a reference register
~~~~~~~~~~~~~~~~~~~~~~~~

The previous constraints timed the unit ports against ``clk_port`` with a
source latency from a table (the latency table), an early and a late value
for each unit that spanned its tree from the earliest register at BC to the
latest at WC. A constraint file has no values per corner, so each check
took the end that was safe at both corners. A hold check at BC then captured the outputs at the WC latency,
and a setup check at WC launched the inputs at it against an early capture.
A path from an input to an output of the retransmit buffer had to take at
least 333 ps at BC and at most 621 ps at WC. The cells are about twice as
slow at WC, so no padding met both, and the buffer and the template store
missed on paths to their outputs.

With the reference pin, the launch of an input and the capture of an
output sit at the same arrival in any one check. An input to output path
then needs no delay at BC and may take 974 ps at WC (the period less both
port delays and the setup uncertainty). Paths between a port and a
register need padding only for the skew between that register and the
reference.

Each reference register is bit 0 of a register that drives an output of
the unit directly, and that every build of the unit keeps. The sequence
accounting has no such register, because its outputs are read from its
session tables through logic, so its reference is bit 0 of the first
session's SND.NXT. Clock tree synthesis balances every register of a unit
to one target, and such a register has no clock gate or special load, so
its arrival stands for the unit's registers as well as any single register
can. The registers and
their arrivals in the layouts of the results table are given below. The
tree columns give the earliest arrival at any register at BC and the
latest at WC, and the reference columns the arrival at the reference
register at the same corner.

=======================  =======================================  ========  =========  ========  =========
block                    reference register                       tree BC   reference  tree WC   reference
=======================  =======================================  ========  =========  ========  =========
mst_mac_tx               ``tx_data_reg[0]``                       36        37         75        73
mst_mac_rx               ``out_data_reg[0]``                      38        39         81        78
mst_axil_regs            ``rdata_reg[0]``                         44        45         91        90
mst_dma                  ``u_h2c.len_reg[0]``                     73        76         148       145
mst_tx_sched             ``prep_session_reg[0]``                  50        52         102       99
mst_frame_builder        ``out_tcp_sum_reg[0]``                   70        72         137       133
mst_tcp_engine           ``u_results.eng_rsp_seq[0]``             138       145        281       271
mst_session_table        ``stb_peer_ip[0]``                       124       134        247       242
mst_timers               ``tmr_now[0]``                           32        34         72        71
mst_order_ctrl           ``u_report.u_status.out_data_reg[0]``    85        90         172       165
mst_rx_fifo              ``out_data_reg[0]``                      131       132        251       242
mst_patcher              ``payload_sum_reg[0]``                   80        83         159       154
mst_seq_acct             ``snd_nxt_reg[0][0]``                    109       117        225       220
mst_rx_parser            ``u_verdict.v_ack_reg[0]``               108       113        210       206
mst_tmpl_store           ``bld_row_reg[0]``                       331       356        643       640
mst_instr                ``rec_out_reg[0]``                       196       200        378       370
mst_rtx_buf              ``u_lookup.rtb_seg_seq[0]``              302       320        610       565
mst_order_ctrl (nospec)  ``u_report.u_status.out_data_reg[0]``    88        90         177       169
mst_patcher (nospec)     ``payload_sum_reg[0]``                   81        85         161       156
=======================  =======================================  ========  =========  ========  =========

The arrivals are in picoseconds, from the extracted final layouts of
``pnr-<block>`` (``pnr-nospec-<block>``) on ``064ac1f``, and for the units
that the message-rate throttle changed (order control in both builds, the
scheduler, the session table, the instrumentation and the register front
end) on the throttle's RTL, as the layout results say. Every reference
lies within 25 ps of the earliest arrival at BC (the template store) and
within 45 ps of the latest at WC (the retransmit buffer). ``signoff.txt``
does not give the latest arrival at BC or the earliest at WC, so the table
does not show where the reference lies within the spread of one corner.

Synthesis keeps its clocks ideal and does not take ``-reference_pin``. It
warns and counts the delay from the source of ``clk`` instead, so the
inputs would gain its estimate of the tree depth and the outputs lose it.
The constraint file therefore gives synthesis the same delays on
``clk_port``, whose edge synthesis places at the registers. With ideal
clocks this is what the reference pin amounts to. The file tells the two
readers apart by the router's design database, and the router stops at the
first stage if the reference register is missing. No synthesis run of the
tables below logged a constraint warning.

Before the tree is built, the clocks are ideal in the router as well, and
the reference register is clocked at the edge like every other register.
The reset inputs (``rst``, ``rst_bus``) get the same delays as the data
inputs in synthesis, which estimates their buffer trees. The layout gives
them those delays only from clock tree synthesis on (``syn/reset_delays.tcl``),
which reads the clock and the reference pin back from the constraints in
force. Before placement a reset net is unbuffered and drives every
register, so the floorplan's timing repair would size cells against a miss
that buffering removes. The earlier constraints left the resets out of
synthesis as well, so synthesis placed ``rst_bus`` at the head of long
paths of the retransmit buffer that the layout then missed.

The reports ``4_port_paths.rpt`` (after clock tree synthesis and hold repair) and ``6_port_paths.rpt`` (final,
extracted) in the layout's report folder show the arrival at the
reference register on the input and output paths with the least hold
slack at each corner.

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
100 %.

Under the latency table, outputs got a further hold margin of 15 % of the
tree's latency during that pass and during the flow's repair after global
routing. Their capture clock was ideal, and the extracted layout had found
output paths faster at BC than repair estimated, in the clock tree, in the
wire to the port and in hold buffers that setup repair sized up. We dropped
that margin with the reference register. The capture clock of an output
is now the propagated clock at a register, estimated like the launch
clock, so an output path is repaired like a path between registers. The
layouts of ``064ac1f`` met hold at both corners on every output without
the margin.

``syn/place_timing.tcl`` runs after the timing repair that follows
placement, a stage that only ``place-<block>`` runs, and writes the figures
of that target. ``syn/signoff.tcl`` runs on the final, extracted layout and writes the
figures that the check reads. ``syn/figures.py`` prints them, with the cell
and macro counts of the flow's final report and the hold buffers, for every
block laid out. Hold repair names the buffers it inserts ``hold<N>``, and
they keep that name when they are resized, so ``syn/figures.py`` counts
them in the final netlist. A layout passes if:

* the worst setup and hold slack is 0 or more at WC and at BC,
* every signal net with two or more pins has wires,
* the router's DRC report lists no violation,
* the final constraints hold port delays, and either all of them name the
  reference register (a unit) or none does (the whole block),
* every figure that ``syn/signoff.tcl`` writes is present,
* the routed netlist is proved equal to the synthesized netlist, and that
  one to the RTL.

The check under the latency table also failed a layout whose own tree lay
outside its table entry, unless the slack of the checks that this made
optimistic covered the difference. We dropped that part. The reference is
one of the unit's own registers, so its arrival lies within the unit's tree
at each corner by construction, and no check can be optimistic by a
difference between the tree and the port clock. ``signoff.txt`` still
gives the tree's earliest and latest arrival and the arrival at the
reference register, for the table above.

Blocks past 40,000 cells
------------------------

Five units are past 40,000 cells: the session table, the TCP engine, the
retransmit buffer, the sequence accounting and the receive parser. We lay
them out whole, as units, and the top is laid out unit by unit in the same
way. ``PNR_PARAMS_<block>`` can set top parameters for a reduced size, but
the session table must not be reduced this way. With ``SESSIONS`` below 64
the 6-bit session index reads past the end of its arrays, which gives x in
simulation and leaves the equivalence proof without an answer.

Results under the port budgets
------------------------------

Every unit was synthesized again under the port budgets by ``make synth``
and ``make synth-nospec`` on ``b95835d``. The retransmit buffer then took ten
picoseconds on ``rtb_host_pending`` from its readers (``0d3b535``), and the
scheduler twenty on its grant and throttle outputs from order control
(``b1423e6``), and the engine's sum ready moved 110 ps towards the receive
parser (``e52c08a``). Their rows, and the session table's, are from the
synthesis step of their layout targets on those commits. Slack is the layout estimate that the
target checks, and area is in square microns with macros. The session table,
the TCP engine, order control, the scheduler and the MAC receiver are on the
RTL of the mends merged at ``0f64d3a``, and the instrumentation on that of its
order record mend (``1ec801e``).

========================  ======  =========  =========  ==========  ================================  ===========
block                     cells   registers  area       slack (ps)  target                            commit
========================  ======  =========  =========  ==========  ================================  ===========
mst_mac_tx                1,891   239        259.4      5           ``synth-mst_mac_tx``              ``b95835d``
mst_mac_rx                2,211   379        311.2      24          ``synth-mst_mac_rx``              ``b95835d``
mst_axil_regs             3,467   790        469.5      19          ``synth-mst_axil_regs``           ``b95835d``
mst_dma                   14,189  3,613      2,033.3    0           ``synth-mst_dma``                 ``b95835d``
mst_tx_sched              7,862   885        948.7      1           ``synth-mst_tx_sched``            ``b1423e6``
mst_frame_builder         12,409  2,286      1,719.8    6           ``synth-mst_frame_builder``       ``b95835d``
mst_tcp_engine            73,360  16,001     14,882.4   22          ``pnr-mst_tcp_engine``            ``e52c08a``
mst_session_table         71,003  14,250     10,147.2   7           ``pnr-mst_session_table``         ``e52c08a``
mst_timers                836     153        106.0      3           ``synth-mst_timers``              ``b95835d``
mst_order_ctrl            36,935  5,802      5,093.9    -203        ``synth-mst_order_ctrl``          ``b1423e6``
mst_rx_fifo               15,682  4,007      7,772.3    46          ``synth-mst_rx_fifo``             ``b95835d``
mst_patcher               29,505  5,384      4,147.0    -140        ``synth-mst_patcher``             ``b95835d``
mst_seq_acct              43,457  6,144      6,230.0    2           ``synth-mst_seq_acct``            ``b95835d``
mst_rx_parser             48,989  12,073     7,053.5    1           ``pnr-mst_rx_parser``             ``e52c08a``
mst_tmpl_store            16,836  1,602      68,219.0   5           ``synth-mst_tmpl_store``          ``b95835d``
mst_instr                 32,601  8,218      27,702.3   58          ``pnr-mst_instr``                 ``1ec801e``
mst_rtx_buf               60,195  12,128     123,385.5  2           ``pnr-mst_rtx_buf``               ``b1423e6``
mst_order_ctrl (nospec)   36,628  5,766      5,031.4    -245        ``synth-nospec-mst_order_ctrl``   ``b95835d``
mst_patcher (nospec)      30,053  5,332      4,122.2    -140        ``synth-nospec-mst_patcher``      ``b95835d``
mst_order_ctrl (noinstr)  30,958  4,565      4,157.8    -195        ``synth-noinstr-mst_order_ctrl``  ``b95835d``
mst_axil_regs (noinstr)   3,463   790        469.1      8           ``synth-noinstr-mst_axil_regs``   ``b95835d``
========================  ======  =========  =========  ==========  ================================  ===========

Order control and the patcher miss the clock under the budgets in every
build. Each miss lies on a chain of combinational paths through three or
four units, which meets when the whole block is timed flat (see the whole
block below) but not once every boundary takes its own port margins:

* The host window and the throttle. The scheduler's session
  (``sch_uw_session``) goes through the window check of the sequence
  accounting (``sqa_uw_bytes_sch``), then through the scheduler's spend and
  return (``sch_thr_spend``, ``sch_thr_return``) to the throttle registers of
  order control. Order control misses by 203 ps from ``sch_thr_return`` to
  ``u_throttle.zero_reg[24]`` (on ``b95835d``, 180 ps in the default build,
  245 ps in the no-speculation build and 195 ps in the no-instrumentation
  build).
* The field write. The engine's ``eng_reset_session`` goes through order
  control's window session (``ord_uw_session``, 106 ps short on that path
  alone), the sequence accounting and back (``sqa_uw_bytes``) to
  ``ord_fld_wr`` and the field images of the patcher, which misses by 140 ps
  from ``ord_fld_wr`` to ``image_reg[14][0]``.
* The transmit start. Order control's start goes through the builder's
  payload position (``bld_payload_pos``) and the patcher's abort and done
  answer (``pt_abort``, ``pt_done_good``) to the MAC transmitter, the
  retransmit buffer, order control and, through the builder's
  ``bld_tpl_rd_en``, the payload macros of the template store. The patcher
  misses by 129 ps from ``bld_payload_pos`` to ``pt_abort``, and the
  template store's layout missed setup at WC on the last link of the chain
  (below).

Order control also misses by 139 ps from its slot state to
``ord_open_valid``, a registered output behind 1.4 ns of logic, and by
119 ps from ``sqa_uw_bytes`` to ``ord_fld_wr`` on the field write chain.

Synthesis refuses a missed clock, so neither unit was laid out under the
budgets, and their rows in the layout table below are from the earlier
constraints. Their netlists were still proved equal to their RTL in every
build by the proof targets, run with ``make -i`` past the failed synthesis
check (``equiv-nospec`` and ``equiv-noinstr`` on ``b95835d``).

The layouts under the budgets are below, by ``pnr-<block>`` and
``pnr-noinstr-mst_axil_regs`` on ``b95835d`` unless a note says otherwise,
with PNR_THREADS=4 on a machine shared with other jobs. Slacks are in
picoseconds, from the extracted final layout, and the columns are those of
the layout results below.

=======================  ===========  ======  ========  ========  =======  =======  ========  ===  =====
block                    synthesized  after   setup WC  setup BC  hold WC  hold BC  unrouted  DRC  equal
=======================  ===========  ======  ========  ========  =======  =======  ========  ===  =====
mst_axil_regs            3,467        4,714   82.5      131.6     27.2     10.1     0         0    yes
mst_dma                  14,189       16,057  31.0      92.9      19.2     10.3     0         0    yes
mst_frame_builder        12,409       17,594  18.8      81.7      26.2     12.1     0         0    yes
mst_instr                32,601       36,585  304.2     574.4     6.2      13.6     0         0    yes
mst_mac_rx               2,211        2,419   301.1     648.2     24.0     9.9      0         0    yes
mst_mac_tx               1,891        2,086   173.9     269.3     23.9     9.5      0         0    yes
mst_rtx_buf              60,195       71,938  0.8       93.8      13.8     11.4     0         0    yes
mst_rx_fifo              15,682       16,973  184.5     271.0     39.5     14.4     0         0    yes
mst_rx_parser            48,989       53,267  299.3     510.4     46.1     12.0     0         0    yes
mst_seq_acct             43,457       51,057  -0.6      246.8     74.5     30.5     0         0    yes
mst_session_table        71,003       80,393  98.0      140.4     31.9     10.1     0         0    yes
mst_tcp_engine           73,360       85,102  21.1      77.5      24.4     9.1      0         0    yes
mst_timers               836          1,093   151.1     625.0     26.9     11.1     0         0    yes
mst_tmpl_store           16,836       26,087  -128.3    105.4     45.6     17.9     0         0    yes
mst_tx_sched             7,862        9,075   26.5      79.2      30.5     10.3     0         0    yes
mst_axil_regs (noinstr)  3,463        4,713   48.0      109.8     35.0     9.9      0         0    yes
=======================  ===========  ======  ========  ========  =======  =======  ========  ===  =====

The routing and DRC passed on every layout in the table, and both proofs
passed wherever the equal column says yes. The template store, the sequence
accounting and the first run of the TCP engine missed a check, each on a
chain of the budgets, and the others met every check at their first
attempt:

* The template store missed setup at WC by 128.3 ps, from ``bld_tpl_rd_en``
  (the end of the transmit start chain, due at 2,040 ps) to the enable of a
  payload macro. Its proofs were run by ``make -i pnr-signoff-mst_tmpl_store``
  and both passed. That miss lies in the chain and was not mended.
* The sequence accounting missed setup at WC by 0.6 ps, from
  ``ord_uw_session`` to ``sqa_uw_idle`` on the order window. Its second
  attempt (``2bef5f6``) gave it 10 ps of order control's share, and synthesis
  then missed by 25 ps on the host window (``sch_uw_session`` to
  ``sqa_uw_idle_sch``), so the split was put back (``5329c9a``) and the row
  is the first layout. Its proofs were run by
  ``make -i pnr-signoff-mst_seq_acct`` and both passed.
* The TCP engine's first layout (``b1423e6``) missed setup at WC by 85.5 ps,
  from ``rst`` to ``prs_sum_ready``, because the engine's reset tree takes
  some 300 ps before the gate of that output. ``e52c08a`` gives the output
  110 ps more and the receive parser 110 ps less. The engine's second
  layout and the parser's, both on ``e52c08a``, met every check.

The receive FIFO was laid out from the tree just before ``b95835d``, whose
budgets and RTL of that unit are the same. The instrumentation was laid out
again on ``1ec801e``, after its order record mend, with the final budgets. The
scheduler and the retransmit buffer were laid out on ``b1423e6``, and the
TCP engine, the session table and the receive parser on ``e52c08a``. The
smallest setup slack at WC of a passing layout is 0.8 ps (the retransmit
buffer), the smallest hold slack at BC 9.1 ps (the TCP engine), where
repair aims at 10 ps, and the smallest at WC 6.2 ps (the instrumentation).

Synthesis results
-----------------

The tables of this section, of the builds and of the layout results were
measured under the earlier constraints, with every port at 768 ps on both
sides. Units laid out again under the port budgets have their new rows above.

Slack is synthesis's estimate of the layout (wires, clock tree and port
buffers), which is the figure that the check reads. Synthesis now
estimates the clock tree itself and times the ports from the edge at the
registers, where under the latency table it took the latencies of the
constraints as given and the output paths lost the difference between the
late and the early value. Area is in square microns and includes macros.

=================  ======  =========  =========  ==========  =========================
block              cells   registers  area       slack (ps)  target
=================  ======  =========  =========  ==========  =========================
mst_mac_tx         1,929   239        258.4      3           ``pnr-mst_mac_tx``
mst_mac_rx         2,196   378        311.4      21          ``pnr-mst_mac_rx``
mst_axil_regs      3,412   790        468.4      608         ``pnr-mst_axil_regs``
mst_dma            14,134  3,613      2,027.2    38          ``pnr-mst_dma``
mst_tx_sched       8,190   879        954.5      11          ``pnr-mst_tx_sched``
mst_frame_builder  12,304  2,286      1,701.5    2           ``pnr-mst_frame_builder``
mst_tcp_engine     74,055  15,994     14,966.4   76          ``pnr-mst_tcp_engine``
mst_session_table  71,013  14,250     10,145.6   2           ``pnr-mst_session_table``
mst_timers         842     153        105.8      16          ``pnr-mst_timers``
mst_order_ctrl     35,641  5,798      4,931.2    8           ``pnr-mst_order_ctrl``
mst_rx_fifo        15,746  4,007      7,775.3    10          ``pnr-mst_rx_fifo``
mst_patcher        29,590  5,384      4,071.9    53          ``pnr-mst_patcher``
mst_seq_acct       45,118  6,144      6,295.0    5           ``pnr-mst_seq_acct``
mst_rx_parser      49,325  12,073     7,056.4    16          ``pnr-mst_rx_parser``
mst_tmpl_store     16,827  1,602      68,217.4   23          ``pnr-mst_tmpl_store``
mst_instr          32,567  8,218      27,699.5   58          ``pnr-mst_instr``
mst_rtx_buf        59,898  12,128     123,323.4  59          ``pnr-mst_rtx_buf``
=================  ======  =========  =========  ==========  =========================

The timers unit sits inside the TCP engine and is also counted there. The
rows were measured by the first step of the layout target, which runs the
same synthesis, on ``064ac1f``, and for the units that the throttle changed
on its RTL. Order control grew from 10,437 to 35,641 cells with the
throttle's per-session buckets and configuration. Every synthesized netlist above was proved
equal to its RTL by the proof steps of its layout target. The template
store synthesized to 16,827 cells, where it had 18,008 under the latency
table, whose entry took 470 ps from its output paths in synthesis.
The macros that the RAM wrappers chose are listed below.

=================  =========================================  ==========
block              macros                                     macro area
=================  =========================================  ==========
mst_tcp_engine     20 ``fakeregfile_64x64``                   4,586.5
mst_rx_fifo        2 ``fakeram7_256x256``                     5,503.8
mst_tmpl_store     24 ``fakeram7_256x256``                    66,045.2
mst_instr          8 ``fakeram7_256x256``, 4                  22,932.4
                   ``fakeregfile_64x64``
mst_rtx_buf        32 ``fakeram7_256x256``, 8                 114,891.1
                   ``fakeram7_2048x39``
=================  =========================================  ==========

The instrumentation's order counters take one RAM of 240-bit rows in four
``fakeregfile_64x64`` since the throttle added its counter, and register
reads share that RAM's port instead of a copy of it.

Order control now holds the throttle. Its rows in the tables above and
below are from ``a6a9dbd``. When the throttle first went in, the default build missed the clock by 90 ps
(42,535 cells). Every failing path ran from the start decision through an
order's end into a free count of the throttle, and the extra load on the
ends took ``ord_fld_wr`` to 71 ps short. Two changes closed it:

* The throttle registers the order ends and applies them on the next edge,
  which is where the specification spends or returns the token. With this
  alone the default build met the clock by 5 ps and the no-speculation build
  by 1 ps.
* The clamp of a ``THR_BURST`` write forms the written session's count from
  that session's registers instead of reading it through a 64-way
  multiplexer behind the per-session adders. An equivalence run with yosys,
  by hand and not a make target, proved the throttle equal to the one before
  at 64 sessions.

The default build's worst path now runs from ``eng_reset_session`` into the
status queue, ``ord_fld_wr`` has 17 ps to spare, and the throttle's worst
path, from the scan to the zero flag of a free count, 20 ps. In the
no-speculation build the worst path runs from ``sch_thr_take_session`` to
such a flag.

Builds
~~~~~~

Each shipped build but the default has its own synthesis, proof and layout
targets for the units whose logic depends on its parameter. The builds and
their parameters are the ``BUILDS`` and ``PARAMS_<build>`` of the Makefile,
which lint and elaboration use as well, and ``syn/syn.mk`` lists the units
of each build (``OPTION_BLOCKS_<build>``). A unit that takes the option
under other parameter names lists them in ``PARAMS_<build>_<unit>``, as the
top connects them. One template makes ``synth-<build>-<unit>``,
``equiv-<build>-<unit>``, ``pnr-<build>-<unit>`` and
``pnr-signoff-<build>-<unit>`` for every build.

=======  ==============  ===================  ======================
build    parameter       units                parameters of the unit
=======  ==============  ===================  ======================
nospec   ``SPEC_EN=0``   ``mst_order_ctrl``,  ``SPEC_EN=0``
                         ``mst_patcher``
noinstr  ``INSTR_EN=0``  ``mst_order_ctrl``   ``INSTR_EN=0``
noinstr  ``INSTR_EN=0``  ``mst_axil_regs``    ``INSTR_EN=0``,
                                              ``COUNTER_PRESENT=0``,
                                              ``TRACE_PRESENT=0``
=======  ==============  ===================  ======================

No-speculation build
~~~~~~~~~~~~~~~~~~~~

With ``SPEC_EN`` = 0 order control leaves out ``mst_order_spec`` and the
patcher leaves out its on-wire deadline and late-commit checks. Elsewhere
``SPEC_EN`` only sets a bit of the ``BUILD`` register. ``make synth-nospec``
synthesizes the two units with ``SPEC_EN=0`` into ``build/syn/nospec``, and
``make pnr-nospec`` lays them out. The table below was measured under the
earlier constraints.

==============  =======  ======  =========  =======  ==========  =============================
block           build    cells   registers  area     slack (ps)  target
==============  =======  ======  =========  =======  ==========  =============================
mst_order_ctrl  default  35,641  5,798      4,931.2  8           ``pnr-mst_order_ctrl``
mst_order_ctrl  nospec   35,869  5,762      4,919.9  29          ``pnr-nospec-mst_order_ctrl``
mst_patcher     default  29,590  5,384      4,071.9  53          ``pnr-mst_patcher``
mst_patcher     nospec   28,807  5,332      3,982.0  17          ``pnr-nospec-mst_patcher``
==============  =======  ======  =========  =======  ==========  =============================

Order control leaves out 36 registers and 255 cells in the no-speculation
build. When only the mode bit was tied to 0, synthesis kept every register of
order control in that build, and the patcher had no such build at all. The
saving is small, because the conservative path needs the same slots, field
images, checksum terms and patch multiplexer.

``make equiv-nospec`` proves each no-speculation netlist equal to its RTL,
read with ``SPEC_EN=0`` in the same synthesis run. Both proofs passed on
``892ef15``. The layouts of the no-speculation build are in the layout
table below, and both of their proofs passed as well.

No-instrumentation build
~~~~~~~~~~~~~~~~~~~~~~~~

With ``INSTR_EN`` = 0 the top leaves out ``mst_instr``, order control leaves
out the order event queue and its input stage and takes a constant for the
strategy ready rule, and the register front end answers the counter and
trace regions itself and reports the build in ``BUILD``. No other unit reads
the parameter. ``make synth-noinstr`` synthesizes the two units into
``build/syn/noinstr``, ``make equiv-noinstr`` proves them equal to their RTL
read with the same parameters, and ``make pnr-noinstr`` lays them out.

==============  =======  ======  =========  =======  ==========  ==========
block           build    cells   registers  area     slack (ps)  proof
==============  =======  ======  =========  =======  ==========  ==========
mst_order_ctrl  default  36,914  5,802      5,090.8  -180        equivalent
mst_order_ctrl  noinstr  30,958  4,565      4,157.8  -195        equivalent
mst_axil_regs   default  3,467   790        469.5    19          equivalent
mst_axil_regs   noinstr  3,463   790        469.1    8           equivalent
==============  =======  ======  =========  =======  ==========  ==========

The rows are from ``make synth`` and ``make -i equiv-noinstr`` on
``b95835d``, under the port budgets, and the default rows were proved by
``pnr-mst_axil_regs`` on ``b95835d`` and by ``make -i equiv-mst_order_ctrl``
on ``b1423e6``, whose default row of order control is in the synthesis
table above. Order control leaves out 1,237 registers in
this build, the event queue and its input stage. The front end keeps its
registers, because the two regions it answers itself read no state.
Order control misses the clock in this build as in the others (see the
results under the port budgets), so it was not laid out. The front end's
layout (``pnr-noinstr-mst_axil_regs`` on ``b95835d``) met every check, and
both of its proofs passed.

Layout results
--------------

Every unit in the table was laid out whole, at full size, by
``pnr-<block>`` (``pnr-nospec-<block>`` for the no-speculation build) with
the constraints above, on ``064ac1f``, except the register front end,
which was laid out on ``4482cc9`` after its register port change. All of
them were laid out again by ``make pnr`` and ``make pnr-nospec`` on
``1f829a5``, with the same RTL, constraints and settings, and every figure
came out the same, with both proofs passing again. The message-rate
throttle then changed order control, the scheduler, the session table, the
instrumentation and the register front end. Their rows are from layouts of
the throttle's RTL: order control in both builds on ``a6a9dbd``, and the
other four on ``21ab56e``, whose RTL of those units is the same as on
``a6a9dbd``. Every one routed with no DRC violation and no negative slack,
and both of its proofs passed. Slacks are in picoseconds, from the
extracted final layout. Cells after layout count standard cells without
fill and taps, as ``syn/figures.py`` prints them. The equal column says
whether both proofs of the target passed, the routed netlist against the
synthesized one and that one against the RTL.

=======================  ===========  =======  ========  ========  =======  =======  ========  ===  =====
block                    synthesized  after    setup WC  setup BC  hold WC  hold BC  unrouted  DRC  equal
=======================  ===========  =======  ========  ========  =======  =======  ========  ===  =====
mst_mac_tx               1,929        2,119    220.7     1,332.6   24.4     10.0     0         0    yes
mst_mac_rx               2,196        2,427    256.3     1,365.8   28.1     10.2     0         0    yes
mst_axil_regs            3,412        4,632    712.2     841.6     24.3     10.4     0         0    yes
mst_dma                  14,134       15,881   244.2     703.1     20.9     10.2     0         0    yes
mst_tx_sched             8,190        9,418    170.6     638.1     30.6     11.6     0         0    yes
mst_frame_builder        12,304       17,733   116.1     538.4     18.2     8.8      0         0    yes
mst_tcp_engine           74,055       85,746   304.9     812.4     28.1     9.3      0         0    yes
mst_session_table        71,013       81,149   194.1     907.6     20.6     12.8     0         0    yes
mst_timers               842          1,104    145.5     994.5     45.3     12.3     0         0    yes
mst_order_ctrl           35,641       38,805   97.4      548.0     23.0     11.4     0         0    yes
mst_rx_fifo              15,746       17,067   950.6     1,341.5   27.4     9.9      0         0    yes
mst_patcher              29,590       31,836   140.3     564.2     26.0     10.8     0         0    yes
mst_seq_acct             45,118       54,514   74.5      514.3     80.8     26.0     0         0    yes
mst_rx_parser            49,325       53,616   338.7     1,221.2   27.5     9.5      0         0    yes
mst_tmpl_store           16,827       24,544   514.0     1,169.3   44.6     21.3     0         0    yes
mst_instr                32,567       37,399   199.3     974.8     18.6     10.6     0         0    yes
mst_rtx_buf              59,898       72,877   233.5     624.6     36.8     13.2     0         0    yes
mst_order_ctrl (nospec)  35,869       38,894   127.8     572.7     25.0     12.9     0         0    yes
mst_patcher (nospec)     28,807       31,313   231.5     605.5     25.5     10.3     0         0    yes
=======================  ===========  =======  ========  ========  =======  =======  ========  ===  =====

Every unit and both no-speculation builds meet every check at the first
attempt under the reference register. Every net is routed, the router
reports no DRC violation, and both proofs pass on every layout. The AXI4-Lite
registers were laid out again on ``4482cc9``, after their register port
change, and met every check as well.

The retransmit buffer and the template store, which missed under the
latency table, now meet with room. The buffer's input to output path from
``sch_host_session`` to ``rtb_host_head_len`` meets setup at WC with
253.4 ps, and its least output hold slack at BC is 29.5 ps
(``rtb_seg_handle[5]``), both from ``6_port_paths.rpt``. The template store
had missed hold at BC on all three of its runs under the table (35.3, 26.6
and 31.5 ps at ``tpl_rd_data``), because each output needed about 400 ps of
hold buffers at BC to reach the port after the late value of 695 ps. Its
least hold slack is now 21.3 ps, on the path from ``reg_addr[8]`` to
``req_off_reg[8]``.

The TCP engine's latest path at WC had been the session table's peer
address, which passes through the engine to the reset reply without a
register (``stb_tuple_peer_ip`` to ``eng_rsp_peer_ip``). The table launched
it at the early latency for hold and captured it at the late one, so it
carried 23 hold buffers and met setup with 1.6 ps. Under the reference
register an input to output path needs no hold delay, and the engine's
latest path at WC runs from
``cfg_tick_cycles[1]`` to ``u_timers.tmr_now[31]`` with 304.9 ps.

The smallest slacks are hold at BC, which repair aims at 10 ps and which
the extracted layout left between 8.8 ps (the frame builder) and 26.0 ps
(the sequence accounting). The frame builder also has the least hold slack
at WC, 18.2 ps. Before the throttle the instrumentation had the least, 4.6
ps at WC and 7.7 ps at BC, and its layout on the throttle's RTL has 18.6
and 10.6 ps. The least setup slack at WC is 74.5 ps, in the
sequence accounting (``sch_uw_session[0]`` to ``sqa_uw_idle_sch``), which
reads its session tables from the inputs to the outputs through logic.

The runs used 3 threads each, two layouts at a time, on a machine that
other jobs loaded to some 60 runnable processes. With synthesis and
proofs, a small unit took 1 to 5 minutes, the instrumentation and the
receive parser 11, the template store 12, the TCP engine and the sequence
accounting 17, the session table 20 and the retransmit buffer 24.

Hold buffers
~~~~~~~~~~~~

The instances that hold repair inserted are counted by ``syn/figures.py`` in
the final netlist. The first two columns give the share of hold buffers in
earlier layouts of ``make pnr-<unit>``: with the ports at the ideal edge of
``clk`` and 50 ps of hold uncertainty (on ``149a9a6``), and under the
latency table (the commits of the previous results, ``8f05655`` to
``a8815d1``). The last three give the layouts of the table above. Each
share is of the cells of its own layout. The no-speculation builds were
not counted before.

=======================  ==========  =============  ========  ============  ======
block                    ideal edge  latency table  cells     hold buffers  share
=======================  ==========  =============  ========  ============  ======
mst_mac_tx               20.8 %      9.7 %          2,119     1             0.0 %
mst_mac_rx               26.9 %      7.6 %          2,427     28            1.2 %
mst_axil_regs            25.1 %      14.4 %         4,632     90            1.9 %
mst_dma                  36.1 %      21.3 %         15,881    245           1.5 %
mst_tx_sched             32.3 %      13.5 %         9,418     3             0.0 %
mst_frame_builder        42.4 %      16.3 %         17,733    962           5.4 %
mst_tcp_engine           30.1 %      24.4 %         85,746    2,178         2.5 %
mst_session_table        15.2 %      22.9 %         81,149    184           0.2 %
mst_timers               14.7 %      0.6 %          1,104     0             0.0 %
mst_order_ctrl           21.2 %      13.9 %         38,805    163           0.4 %
mst_rx_fifo              45.2 %      22.8 %         17,067    21            0.1 %
mst_patcher              33.0 %      10.3 %         31,836    528           1.7 %
mst_seq_acct             14.0 %      1.7 %          54,514    1             0.0 %
mst_rx_parser            32.2 %      22.9 %         53,616    188           0.4 %
mst_tmpl_store           37.9 %      45.0 %         24,544    2,979         12.1 %
mst_instr                37.4 %      21.3 %         37,399    1,113         3.0 %
mst_rtx_buf              54.5 %      19.7 %         72,877    1,516         2.1 %
mst_order_ctrl (nospec)  -           -              38,894    217           0.6 %
mst_patcher (nospec)     -           -              31,313    475           1.5 %
=======================  ==========  =============  ========  ============  ======

At the ideal edge every input with a short path needed hold buffers for the
whole insertion delay of the tree. Under the latency table inputs needed
them for the difference between the late and the early value at WC, and
outputs for the same difference at BC plus the output margin of hold
repair, so units with wide outputs and deep trees kept a fifth or more of
their cells as hold buffers, and the template store 45.0 %. With the
reference register a port path needs padding only for the skew between its
register and the reference, and every unit but the template store keeps
under 6 % of its cells as hold buffers. The retransmit buffer fell from
17,467 to 1,516, the TCP engine from 26,915 to 2,178 and the session table
from 23,796 to 422. The template store keeps the most, 2,979 (12.1 %).
Its reference lies 25 ps after the earliest register at BC, the widest gap
of any unit. Where its hold buffers sit was not analysed.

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
earlier constraints, missed under the latency table (``8f05655`` and the
two runs after it), and meets every check with the reference register
(``064ac1f``). Every run routed all nets with no DRC violation.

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
``064ac1f``  233.5     624.6     36.8     13.2     72,877              met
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

Under the latency table (``8f05655``, the split RTL) the layout held 89,668
cells, 19,540 of them hold buffers. It missed setup at WC by 97.3 ps from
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

The misses that remained under the latency table were on paths from
inputs to outputs. Such a path was launched at the early latency of the
unit's entry and captured at its late one, so at BC it had to take at least
642 - 289 - 20 = 333 ps, and at WC it could take at most 621 ps. The cells
are about twice as slow at WC as at BC, so padding for hold at BC broke
setup at WC, and repair took it back. The register paths to the same
outputs were then left short as well, as from ``u_lists.pend_head_len_reg``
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
them. Under the reference register they need no delay at BC and may take
974 ps at WC. The layout of ``064ac1f``, on the same RTL as ``5d6972b``,
meets every check: the path from ``sch_host_session`` to
``rtb_host_head_len`` keeps 253.4 ps of setup slack at WC, the least output
hold slack at BC is 29.5 ps, and the latest path at WC now runs between
registers, from ``u_events.host_session_reg[4]`` to
``u_lists.release_due_reg[4]``, with 233.5 ps. Both proofs pass.

``make equiv-split-mst_rtx_buf SPLIT_BASE=4185f73``, run before the copy
change, proved the old and the new netlist each equal to its RTL. Its third
step, the old netlist against the new one from reset, gave no answer within
its budget, because the new registers have no partner in the old netlist.

Gate-level checks
-----------------

``make gate`` passed on ``1543c49``, the current RTL, with the whole-block
netlist that the present constraints give (see the whole block below). It had passed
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

* Clock tree synthesis and routing of the whole block. ``place-mst_toe``
  stops after placement and its timing repair.
* The equivalence proof of the whole-block netlist against its RTL.
* The synthesis path reports above with the present constraints.

Whole block
-----------

Timing after placement
~~~~~~~~~~~~~~~~~~~~~~

``make place-mst_toe`` synthesizes the whole block at full size, runs the
flow's floorplan, placement and timing repair after placement with
``syn/config.mk``, and then times the placed block with placement
parasitics (``syn/place_timing.tcl``). The data paths are timed first, as
the flow times them before clock tree synthesis, and then again with the
reset inputs at their input delays. Clocks are still ideal, so the hold
figures do not include the skew of a tree. The target fails on any negative
figure of the four in ``place_timing.txt``. ``place_paths.rpt`` and
``place_reset_paths.rpt`` beside it give the worst endpoints and paths.

===========================  ===========  ===========  =================
figure                       ``b1423e6``  ``a3bff4a``  target
===========================  ===========  ===========  =================
cells after synthesis        511,837      512,181      ``place-mst_toe``
synthesis estimate           -91 ps       -132 ps      ``place-mst_toe``
setup slack, WC              167.9 ps     123.5 ps     ``place-mst_toe``
setup slack, BC              401.9 ps     403.1 ps     ``place-mst_toe``
hold slack, WC               48.0 ps      39.9 ps      ``place-mst_toe``
hold slack, BC               9.3 ps       5.0 ps       ``place-mst_toe``
setup slack with resets, WC  -1,505.4 ps  -2,341.6 ps  ``place-mst_toe``
setup slack with resets, BC  -352.6 ps    -1,243.9 ps  ``place-mst_toe``
hold slack with resets, BC   9.3 ps       5.0 ps       ``place-mst_toe``
die area                     725,953 um2  726,003 um2  ``place-mst_toe``
===========================  ===========  ===========  =================

The run on ``b1423e6`` takes the RTL with the mends of the session table,
the TCP engine, order control, the scheduler and the MAC receiver, and
differs from the final constraints in the budget of ``prs_sum_ready``, a
port inside the block, and in those of the block outputs that the resets
gate (``8918855``). Before repair 983 endpoints
missed setup at WC, by up to 422.3 ps at the enable of a payload macro of
the template store, at the end of the transmit start chain. Repair closed
every data path, and the worst after it runs from the AXI isolation's beat
count (``u_axi_iso.w_beats_reg[2]``) to the block output
``m_axi_wdata[122]``. Synthesis missed its estimate by 91 ps on ``rst_bus``
to ``s_axil_arready``, a block output that the reset gates. The earlier run
on ``a3bff4a`` took the RTL before the mends, with the port budgets of the
block then in the tree.

The reset nets are the one miss. ``rst`` and ``rst_bus`` enter the block at
768 ps and drive synchronous resets across a die of about 0.85 mm by 0.85 mm. After repair a reset reaches
the far registers through some thirty buffers and inverters, up to 3.2 ns
after it enters on ``b1423e6``. Each
unit meets its own reset paths, because a unit is small, so this appears
only in the whole block. It needs a reset that is registered near the
units it drives, or a multicycle rule for the reset that the requirements
would have to allow, and is listed as a known issue.

The three chains that order control and the patcher miss under the port
budgets meet in the placed block of ``b1423e6``. Timed flat, between
registers of different units, the worst setup slack at WC is 235.5 ps, from
the scheduler's ``prep_valid_reg`` to order control's throttle
(``u_throttle.zero_reg[50]``). The next are from the TCP engine to order
control (275.9 ps), from the session table to the engine (297.4 ps), from
the engine to the retransmit buffer (299.0 ps) and from the patcher to order
control (333.0 ps). From order control, the worst paths into the patcher
and into the retransmit buffer start at the start tag
(``start_tag_reg[1]``) and keep 361.7 ps and 373.5 ps. These were taken by
hand from the placed and repaired database with the router's timer, one
pair of units at a time and only at register inputs, so paths into macros
are not among them, and are not part of the target.

The reduced sizes were not tried. The whole block was placed at full size
in about half an hour with four threads, and the session table, which every
reduced size would shrink, must not be reduced.

``make synth-mst_toe`` synthesizes the whole top at full size with the
libraries and constraints of the units and without any timing exception.
The whole block has no reference register, so its ports stay at the ideal
edge of ``clk_port``, as they did under the latency table, which had no
entry for it. On ``353ff9a``, the final RTL with the register port kept
across ``rst``, and under the constraint file with the reference registers,
it meets the clock by synthesis's estimate of the layout. The column for
``e91e12b`` gives the previous run, before the register port change.
``make gate`` on ``1f829a5``, whose RTL and constraints equal those of
``353ff9a``, gave the same figures in every row. ``make gate`` on
``fa8a353`` took the RTL with the message-rate throttle.

=======================================  =============  =============  =============  =============  =============  =================
figure                                   ``8918855``    ``fa8a353``    ``1f829a5``    ``353ff9a``    ``e91e12b``    target
=======================================  =============  =============  =============  =============  =============  =================
cells                                    511,115        509,917        482,269        482,269        481,266        ``synth-mst_toe``
registers                                101,717        101,697        97,657         97,657         97,657         ``synth-mst_toe``
area, macros included                    285,990.0 um2  285,940.9 um2  282,612.8 um2  282,612.8 um2  282,523.7 um2  ``synth-mst_toe``
macros                                   98             98             100            100            100            ``synth-mst_toe``
slack by the layout estimate             20 ps          62 ps          57 ps          57 ps          28 ps          ``synth-mst_toe``
worst path of the path report            -331.9 ps      -444.4 ps      -389.2 ps      -389.2 ps      -460.1 ps      ``synth-mst_toe``
total negative slack of the path report  -514,408 ps    -239,249 ps    -329,303 ps    -329,303 ps    -113,883 ps    ``synth-mst_toe``
gate-level checks                        passed         passed         passed         passed         passed         ``gate``
=======================================  =============  =============  =============  =============  =============  =================

On ``8918855`` the constraints are the port budgets, with ``rst`` and
``rst_bus`` timed in synthesis. The estimate met by 20 ps after two changes
to the budgets of the block outputs that the resets gate. With the
AXI4-Lite readies at 1,410 ps it missed by 76 ps from ``rst`` to
``s_axil_arready``, and with those at 1,300 ps and ``m_axi_rready``,
``m_axi_wvalid`` and ``m_axi_bready`` at 1,310 ps by 12 ps from ``rst`` to
``m_axi_wvalid``. Both are paths from a reset input through its buffer tree
to a block output, and the final budgets give them 1,300 ps and 1,200 ps.
The worst path of the path report lies in the receive parser's option
parser again. The gate-level checks ran on that netlist by hand, with
``make BUILD=build_synth -o synth-mst_toe gate-mst_toe gate-top`` after
``synth-mst_toe`` in a build folder of its own, and both passed.

On ``fa8a353`` the worst path of the path report lies in the TCP engine's
retransmission deadline (``u_tcp_engine.p_rec_reg[29]`` to
``u_compare.rto_dl_next[31]``), through unbuffered nets of 35 to 61 sinks,
and the engine's own layout meets every path with 304.9 ps to spare at WC.
On ``353ff9a`` it lies in the receive
parser's option parser (``u_rx_parser.u_opts.cursor_reg`` to ``tsval_reg``),
through two unbuffered nets of 77 and 56 sinks, and the parser's own layout
meets every path with 338.7 ps to spare at WC. On ``e91e12b`` it was the ISS
hash round (``u_iss_hash.step_reg`` to ``m_hash``), which the engine's own
layout meets.

``make gate`` runs ``synth-mst_toe`` first, and the figures above come from
that run, whose netlist the gate-level checks then took. Every control
output was known after reset, and ``order_conservative`` sent 64 good
frames, 56 of them orders, with no checksum, length or decimal error and no
retransmission flagged, on ``fa8a353`` as before. With the throttle's
counter the instrumentation holds two ``fakeregfile_64x64`` fewer than the
26 of the memory rework, because register reads no longer have a copy of
the counter RAM:

======================  =====  ==========
macro                   count  area (um2)
======================  =====  ==========
``fakeram7_256x256``    66     181,624.3
``fakeram7_2048x39``    8      26,830.9
``fakeregfile_64x64``   24     5,503.8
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
fan-out. The estimate is not a layout either. Under the latency table,
the worst setup slack at WC after layout came out below the estimate in the
TCP engine (by 55 ps) and the instrumentation (by 17 ps), among the units
whose estimate was within 100 ps of the clock. In the layouts of
``064ac1f`` every such unit and build came out above its estimate, by 70 ps
(the sequence accounting) to 941 ps (the RX FIFO). The whole block has not
been laid out.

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
