Physical design
===============

We synthesize and lay out the engine for ASAP7 at one clock of 2.56 ns
(390.625 MHz). Synthesis maps to the slow-corner RVT libraries. Layout runs
the stock OpenROAD-flow-scripts on the synthesized netlist and must close
setup and hold at both the slow (WC) and the fast (BC) corner. The tools
behind each step are listed in the README of the ``tools`` folder.

``make synth`` synthesizes every unit, the whole block at full size and
the units of each build option. ``make pnr`` lays out and proves every unit
and the units of each build option one by one, because the whole block is
far past 40,000 cells, and then runs the gate-level checks of ``make gate``.
The lists are ``SYNTH_BLOCKS``, ``PNR_BLOCKS`` and ``EQUIV_BLOCKS`` in
``syn/syn.mk``.

Targets
-------

Every target has a per-block form (``synth-mst_mac_tx``), and the plain
form runs the blocks of its list.

============================  ==========================================================
target                        what it does
============================  ==========================================================
``make synth``                Synthesizes each block at full size, with cell and area
                              reports and the worst slack, then the blocks of each
                              build option. It fails if the clock is missed, or if
                              synthesis had to relax it.
``make equiv``                Proves each synthesized netlist equal to its RTL.
``make pnr``                  Synthesizes, places and routes each unit and the units
                              of each build option, checks the sign-off figures
                              below, proves the routed netlist equal to the
                              synthesized one and that to the RTL, and then runs
                              ``make gate``.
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
small unit takes 1 to 4 minutes on 8 cores. A layout target stops at a
missed clock in synthesis and at a failed sign-off check, so a unit that
misses is laid out and proved with ``make -i``, which goes on past both
into the proofs. On ``c825ce9``, from a clean checkout on 8 cores,
``make -j4 synth SYNTH_THREADS=2`` took 386 s and then
``make -j4 pnr PNR_THREADS=2 SYNTH_THREADS=2`` 2,172 s. On ``d3da4c2``
the four layouts of order control and the retransmit buffer took 484 s
with ``-j4`` and ``PNR_THREADS=2``, and ``make place-mst_toe`` 936 s with
``PNR_THREADS=3`` beside them, in at most 5.4 GB.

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
on, as described below. In the whole block each reset port drives only its
copy registers (``mst_reset_copies``), and each unit takes its reset from
its own copy. A unit's layout still times its reset as an input that
arrives at 768 ps, which is later than a copy beside it delivers it.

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

With every port at 768 ps on both sides, a path that is combinational on
both sides of a boundary could take up to 1,742 ps in each unit and pass
both layouts, some 900 ps more than a cycle. A combinational path through a unit (a feed-through) cannot meet the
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
uncertainty, so the uncertainty is counted once across a boundary. An
output delay of 20 ps would let the driver's outputs change at the edge,
and the hold uncertainty would be counted on neither side.

We found the feed-throughs from the synthesized units. Synthesis writes,
for each input, every output that it reaches through logic with the
latest path (``through.txt``), the latest path from each input to a
register (``inputs_to_registers.txt``) and from a register to each output
(``registers_to_outputs.txt``). These come from the path report, which
times the netlist before repair and is pessimistic on nets of high fan-out,
so the budgets are set from its delays through each unit and checked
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
                   other lanes, session reads               900           Every reader takes them from the builder.
patcher lanes      ``pt_data``                              1,500         The patcher patches the word and answers
                   ``pt_abort``                             1,860         the start tag and the payload position in
                   ``pt_done_valid``, ``pt_done_good``      1,930         the same cycle.
                   other outputs                            1,000
template read      ``bld_tpl_rd_en``                        2,040         The builder withdraws the template read on
                                                                          the patcher's abort. The store takes it only
                                                                          into its row register and drives the macros
                                                                          from ``bld_tpl_rd_req``, which leaves early.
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
                   ``ord_rsv_count``                        1,000         order control to the buffer, whose answer
                   ``rtb_rsv_ok``                           1,250         order control, the patcher and the
                                                                          instrumentation read.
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

A port clock with a source latency per unit, an early and a late value
that span the unit's tree from the earliest register at BC to the latest
at WC, cannot serve both corners, because a constraint file has no values
per corner. Each check must take the end that is safe at both corners. A
hold check at BC then captures the outputs at the WC latency, and a setup
check at WC launches the inputs at it against an early capture. A path
from an input to an output of the retransmit buffer would have to take at
least 333 ps at BC and at most 621 ps at WC. The cells are about twice as
slow at WC, so no padding meets both.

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

========================  =====================================  =======  =========  =======  =========
block                     reference register                     tree BC  reference  tree WC  reference
========================  =====================================  =======  =========  =======  =========
mst_mac_tx                ``tx_data_reg[0]``                     34       35         74       72
mst_mac_rx                ``out_data_reg[0]``                    39       42         83       83
mst_axil_regs             ``rdata_reg[0]``                       44       47         91       89
mst_dma                   ``u_h2c.len_reg[0]``                   76       78         154      149
mst_tx_sched              ``prep_session_reg[0]``                50       50         103      95
mst_frame_builder         ``out_tcp_sum_reg[0]``                 77       79         145      144
mst_tcp_engine            ``u_results.eng_rsp_seq[0]``           140      147        281      270
mst_session_table         ``stb_peer_ip[0]``                     118      129        251      231
mst_timers                ``tmr_now[0]``                         33       34         71       71
mst_order_ctrl            ``u_report.u_status.out_data_reg[0]``  102      108        203      193
mst_rx_fifo               ``out_data_reg[0]``                    135      139        271      260
mst_patcher               ``payload_sum_reg[0]``                 79       83         158      153
mst_seq_acct              ``snd_nxt_reg[0][0]``                  98       106        193      190
mst_rx_parser             ``u_verdict.v_ack_reg[0]``             100      106        199      197
mst_tmpl_store            ``bld_row_reg[0]``                     282      289        543      541
mst_instr                 ``rec_out_reg[0]``                     158      163        318      296
mst_rtx_buf               ``u_lookup.rtb_seg_seq[0]``            228      248        465      439
mst_order_ctrl (nospec)   ``u_report.u_status.out_data_reg[0]``  110      114        215      208
mst_patcher (nospec)      ``payload_sum_reg[0]``                 79       82         158      152
mst_order_ctrl (noinstr)  ``u_report.u_status.out_data_reg[0]``  103      108        205      197
mst_axil_regs (noinstr)   ``rdata_reg[0]``                       44       44         92       87
========================  =====================================  =======  =========  =======  =========

The arrivals are in picoseconds, from the extracted final layouts of the
layout results below. Every reference lies within 20.9 ps of the earliest
arrival at BC and within 25.8 ps of the latest at WC, both in the
retransmit buffer. ``signoff.txt``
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
that buffering removes. Synthesis times the resets, so that it does not
place a reset at the head of a long path.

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
placed by the flow's macro placer in every unit. The frame builder takes the
first header words of every session as vector inputs, which gives it 3,664
pins, more than the pin positions on the edge of a die at 24 %, so it is
laid out at 22 % utilization.

Hold repair aims at 10 ps of hold slack (``HOLD_SLACK_MARGIN``). The flow's
own repair stops at a buffer budget of 20 % of the cells, so a second hold
pass after clock tree synthesis (``syn/hold_repair.tcl``) may use up to
100 %.

Outputs take no hold margin of their own. The capture clock of an output
is the propagated clock at the reference register, estimated like the
launch clock, so an output path is repaired like a path between
registers.

``syn/place_timing.tcl`` runs after the timing repair that follows
placement, a stage that only ``place-<block>`` runs, and writes the figures
of that target. ``syn/signoff.tcl`` runs on the final, extracted layout and writes the
figures that the check reads. ``syn/figures.py`` prints them, with the cell
and macro counts of the flow's final report and the hold buffers, for every
block laid out. ``6_failing_paths.txt`` beside the sign-off figures groups
the failing setup paths at each corner by start and end. A layout passes
if:

* the worst setup and hold slack is 0 or more at WC and at BC,
* every signal net with two or more pins has wires,
* the router's DRC report lists no violation,
* the final constraints hold port delays, and either all of them name the
  reference register (a unit) or none does (the whole block),
* every figure that ``syn/signoff.tcl`` writes is present,
* the routed netlist is proved equal to the synthesized netlist, and that
  one to the RTL.

The reference is one of the unit's own registers, so its arrival lies
within the unit's tree at each corner by construction, and no check is
optimistic by a difference between the tree and the port clock.
``signoff.txt`` gives the tree's earliest and latest arrival and the
arrival at the reference register, for the table above.

Blocks past 40,000 cells
------------------------

Six units are past 40,000 cells: the session table, the TCP engine, the
retransmit buffer, order control, the sequence accounting and the receive
parser. We lay them out whole, as units, and the top is laid out unit by unit in the same
way. ``PNR_PARAMS_<block>`` can set top parameters for a reduced size, but
the session table must not be reduced this way. With ``SESSIONS`` below 64
the 6-bit session index reads past the end of its arrays, which gives x in
simulation and leaves the equivalence proof without an answer.

Synthesis results
-----------------

Every unit and build below was synthesized by the first step of its layout
target in ``make pnr`` on ``c825ce9``, and order control in its three
builds and the retransmit buffer again on ``d3da4c2``, after the throttle
change that gave the buffer its flag of a segment behind the head. Slack is synthesis's estimate of the layout (wires,
clock tree and port buffers), which is the figure that the synthesis check
reads. Area is in square microns and includes macros. The timers unit sits
inside the TCP engine and is also counted there.

========================  ======  =========  =========  ==========  ==============================
block                     cells   registers  area       slack (ps)  target
========================  ======  =========  =========  ==========  ==============================
mst_mac_tx                1,891   239        259.4      5           ``pnr-mst_mac_tx``
mst_mac_rx                2,211   379        311.2      24          ``pnr-mst_mac_rx``
mst_axil_regs             3,467   790        469.5      19          ``pnr-mst_axil_regs``
mst_dma                   14,189  3,613      2,033.3    0           ``pnr-mst_dma``
mst_tx_sched              7,975   885        954.5      3           ``pnr-mst_tx_sched``
mst_frame_builder         12,356  2,286      1,725.2    2           ``pnr-mst_frame_builder``
mst_tcp_engine            73,360  16,001     14,882.4   22          ``pnr-mst_tcp_engine``
mst_session_table         71,003  14,250     10,147.2   7           ``pnr-mst_session_table``
mst_timers                836     153        106.0      3           ``pnr-mst_timers``
mst_order_ctrl            55,140  5,813      6,844.0    5           ``pnr-mst_order_ctrl``
mst_rx_fifo               15,682  4,007      7,772.3    46          ``pnr-mst_rx_fifo``
mst_patcher               28,862  5,430      4,020.4    12          ``pnr-mst_patcher``
mst_seq_acct              42,391  6,144      5,927.4    13          ``pnr-mst_seq_acct``
mst_rx_parser             48,989  12,073     7,053.5    1           ``pnr-mst_rx_parser``
mst_tmpl_store            17,442  1,610      68,230.3   2           ``pnr-mst_tmpl_store``
mst_instr                 32,635  8,218      27,696.2   1           ``pnr-mst_instr``
mst_rtx_buf               61,586  12,256     123,531.2  12          ``pnr-mst_rtx_buf``
mst_order_ctrl (nospec)   50,374  5,777      6,297.7    38          ``pnr-nospec-mst_order_ctrl``
mst_patcher (nospec)      28,845  5,378      3,995.1    17          ``pnr-nospec-mst_patcher``
mst_order_ctrl (noinstr)  47,097  4,576      5,754.2    2           ``pnr-noinstr-mst_order_ctrl``
mst_axil_regs (noinstr)   3,463   790        469.1      8           ``pnr-noinstr-mst_axil_regs``
========================  ======  =========  =========  ==========  ==============================

The macros that the RAM wrappers choose are listed below.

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
``fakeregfile_64x64``, and register reads share that RAM's port.

Three chains of combinational paths run through three or four units, and
each boundary on them takes its own port budget. Each unit on a chain
therefore forms what it can from its registers, and its late inputs only
select among finished results at the end:

* The host window and the throttle. The scheduler's session
  (``sch_uw_session``) goes through the window check of the sequence
  accounting (``sqa_uw_bytes_sch``), then through the scheduler's take,
  spend and return (``sch_thr_take``, ``sch_thr_spend``,
  ``sch_thr_return``) to the token counts of order control's throttle. The
  accounting forms every session's idle flag and usable window from its
  registers, so the session is only a select. The throttle builds each
  session's next count, its zero and one flags and its room over the burst
  for every host move that can reach the session, and the three pulses
  pick one. The spend is registered in order control, because the token is
  spent on the edge on which the start word leaves.
* The order window. Order control sends the session of its start candidate
  (``ord_uw_session``) to the sequence accounting and takes the usable
  window back (``sqa_uw_bytes``) in the same cycle. Order control forms the
  next state of its slots, the status queue's lanes, pointer and count and
  the throttle's slot ends for every outcome of the window check, the done
  answer and the late miss (``mst_order_slots`` once per outcome), and the
  oldest slot for every set of eligible slots. The window answer and the
  done answer then select among them, and reach ``ord_fld_wr`` in its last
  gates. The patcher takes a field beat into its images one edge later from
  registers that already hold it, and every reader of the images sees the
  held beat where it hits, so ``ord_fld_wr`` reaches seven flops.
* The transmit start. Order control's start goes through the builder's
  payload position (``bld_payload_pos``) and the patcher's abort and done
  answer (``pt_abort``, ``pt_done_good``) to the MAC transmitter, the
  retransmit buffer, order control and the template store. The readers of
  the lanes that the patcher does not change take them from the builder.
  The patcher's abort compares the payload position with targets formed
  from its slot registers. The retransmit buffer's copy unit forms its
  start, row shift and byte count without ``pt_abort``, which only masks
  them. The store's payload macros follow the builder's request
  (``bld_tpl_rd_req``), which leaves a register, and ``bld_tpl_rd_en``,
  which the abort withdraws, loads only the store's row register.

Two handshakes that crossed order control in the same cycle no longer do.
The instrumentation takes the order event queue's head only while it does
not hold the queue (``ins_evt_hold``), and the patcher and the
instrumentation open a slot where order control's request
(``ord_open_req``) and the buffer's answer (``rtb_rsv_ok``) are both high.
A killed order takes its status code from order control, which holds it,
so the patcher's done code no longer reads the kill flags. The latest
paths by the estimate are in ``estimate.txt`` in each synthesis folder.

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
``pnr-signoff-<build>-<unit>`` for every build. The proofs read the RTL
with the build's parameters in the same run as the netlist.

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

With ``SPEC_EN`` = 0 order control leaves out ``mst_order_spec`` and the
patcher leaves out its on-wire deadline and late-commit checks. Elsewhere
``SPEC_EN`` only sets a bit of the ``BUILD`` register. Order control then
has 36 registers and 842 cells fewer. The saving is small, because the
conservative path needs the same slots, field images, checksum terms and
patch multiplexer.

With ``INSTR_EN`` = 0 the top leaves out ``mst_instr``, order control leaves
out the order event queue and its input stage (1,237 registers) and takes a
constant for the strategy ready rule, and the register front end answers
the counter and trace regions itself and reports the build in ``BUILD``.
The front end keeps its registers, because the two regions it answers
itself read no state. No other unit reads the parameter.

Layout results
--------------

Every unit and build in the table was laid out whole, at full size, by
``make pnr`` on ``c825ce9`` from a clean checkout, with ``-j4`` and
``PNR_THREADS=2`` on 8 cores. Order control in its three builds and the
retransmit buffer were laid out again by their own targets of ``make pnr``
on ``d3da4c2``, from a clean checkout with the same settings. The RTL of
every other unit is the same on both commits. Slacks are in picoseconds, from the extracted
final layout. Cells after layout count standard cells without fill and
taps, as ``syn/figures.py`` prints them. The equal column says whether both
proofs of the target passed, the routed netlist against the synthesized one
and that one against the RTL. The log lines behind these figures are kept
in ``tools/logs``.

========================  ===========  ======  ========  ========  =======  =======  ========  ===  =====
block                     synthesized  after   setup WC  setup BC  hold WC  hold BC  unrouted  DRC  equal
========================  ===========  ======  ========  ========  =======  =======  ========  ===  =====
mst_mac_tx                1,891        2,080   157.9     269.5     25.7     10.4     0         0    yes
mst_mac_rx                2,211        2,419   301.1     648.2     24.0     9.9      0         0    yes
mst_axil_regs             3,467        4,714   82.5      131.6     27.2     10.1     0         0    yes
mst_dma                   14,189       16,057  31.0      92.9      19.2     10.3     0         0    yes
mst_tx_sched              7,975        9,288   28.5      82.7      27.5     9.7      0         0    yes
mst_frame_builder         12,356       17,633  14.0      69.1      26.3     8.3      0         0    yes
mst_tcp_engine            73,360       85,102  21.1      77.5      24.4     9.1      0         0    yes
mst_session_table         71,003       80,393  98.0      140.4     31.9     10.1     0         0    yes
mst_timers                836          1,093   151.1     625.0     26.9     11.1     0         0    yes
mst_order_ctrl            55,140       60,175  52.8      155.7     31.6     14.4     0         0    yes
mst_rx_fifo               15,682       16,973  184.5     271.0     39.5     14.4     0         0    yes
mst_patcher               28,862       31,582  70.8      133.5     19.1     9.5      0         0    yes
mst_seq_acct              42,391       48,282  34.9      249.4     62.4     25.5     0         0    yes
mst_rx_parser             48,989       53,267  299.3     510.4     46.1     12.0     0         0    yes
mst_tmpl_store            17,442       25,116  184.4     363.9     54.8     22.7     0         0    yes
mst_instr                 32,635       36,942  259.2     590.5     24.2     11.0     0         0    yes
mst_rtx_buf               61,586       73,103  44.6      128.2     22.8     10.3     0         0    yes
mst_order_ctrl (nospec)   50,374       55,089  38.8      143.9     28.9     12.2     0         0    yes
mst_patcher (nospec)      28,845       31,063  81.6      140.3     25.2     9.2      0         0    yes
mst_order_ctrl (noinstr)  47,097       51,193  40.5      148.2     22.9     10.7     0         0    yes
mst_axil_regs (noinstr)   3,463        4,713   48.0      109.8     35.0     9.9      0         0    yes
========================  ===========  ======  ========  ========  =======  =======  ========  ===  =====

Every net is routed, the router reports no DRC violation, both proofs pass
and setup and hold are met at both corners on every layout. The least setup
slack at WC is 14.0 ps (the frame builder, from ``ord_start`` to
``bld_payload_pos``), then 21.1 ps (the TCP engine). The retransmit buffer keeps
44.6 ps at its head-length lookup, from ``sch_host_session`` to
``rtb_host_head_len``, and order control 38.8 to 52.8 ps in its three
builds. The least hold slack is 19.1 ps at WC (the patcher)
and 8.3 ps at BC (the frame builder), where repair aims at 10 ps. Synthesis
meets the clock by its estimate with 1 or 2 ps to spare in four units and
order control without instrumentation, and with 0 ps in the DMA, so those
margins are thin.

Hold buffers
~~~~~~~~~~~~

Hold repair names the buffers it inserts ``hold<N>``, and they keep that
name when they are resized, so ``syn/figures.py`` counts them in the final
netlist. Each share is of the cells of its own layout.

========================  ======  ============  ======
block                     cells   hold buffers  share
========================  ======  ============  ======
mst_mac_tx                2,080   0             0.0 %
mst_mac_rx                2,419   0             0.0 %
mst_axil_regs             4,714   90            1.9 %
mst_dma                   16,057  293           1.8 %
mst_tx_sched              9,288   37            0.4 %
mst_frame_builder         17,633  778           4.4 %
mst_tcp_engine            85,102  2,018         2.4 %
mst_session_table         80,393  301           0.4 %
mst_timers                1,093   0             0.0 %
mst_order_ctrl            60,175  269           0.4 %
mst_rx_fifo               16,973  73            0.4 %
mst_patcher               31,582  662           2.1 %
mst_seq_acct              48,282  4             0.0 %
mst_rx_parser             53,267  292           0.5 %
mst_tmpl_store            25,116  2,957         11.8 %
mst_instr                 36,942  618           1.7 %
mst_rtx_buf               73,103  413           0.6 %
mst_order_ctrl (nospec)   55,089  248           0.5 %
mst_patcher (nospec)      31,063  518           1.7 %
mst_order_ctrl (noinstr)  51,193  159           0.3 %
mst_axil_regs (noinstr)   4,713   92            2.0 %
========================  ======  ============  ======

With the reference register a port path needs padding only for the skew
between its register and the reference. Every unit but the template store
and the frame builder (4.4 %) keeps under 3 % of its cells as hold buffers.
The template store keeps 2,957 (11.8 %). Where its hold buffers sit was not
analysed.

Whole block
-----------

Synthesis
~~~~~~~~~

``make synth-mst_toe`` synthesizes the whole top at full size with the
libraries and constraints of the units and without any timing exception.
The whole block has no reference register, so its ports stay at the ideal
edge of ``clk_port``, and ``rst`` and ``rst_bus`` are timed like the data
inputs, up to their copy registers. ``make gate`` runs ``synth-mst_toe``
first and then the gate-level checks on its netlist. The figures below are
from ``make gate`` on ``d3da4c2``.

=======================================  =============  =================
figure                                   ``d3da4c2``    target
=======================================  =============  =================
cells                                    529,879        ``synth-mst_toe``
registers                                102,189        ``synth-mst_toe``
area, macros included                    287,831.8 um2  ``synth-mst_toe``
macros                                   98             ``synth-mst_toe``
slack by the layout estimate             23 ps          ``synth-mst_toe``
worst path of the path report            -371.7 ps      ``synth-mst_toe``
total negative slack of the path report  -142,983 ps    ``synth-mst_toe``
gate-level checks                        passed         ``gate``
=======================================  =============  =================

The latest path by the estimate runs inside the TCP engine, from
``u_tcp_engine.p_event_reg`` to ``u_tcp_engine.u_compare.f_credit_update``,
with 23 ps to spare. The worst path of the path report lies in the
instrumentation (``g_instr.u_instr.frame_head_reg`` to ``hold_last_reg``),
through unbuffered nets of high fan-out, and the instrumentation's own
layout meets every path with 259.2 ps to spare at WC. Synthesis keeps the
27 reset copies apart. No path runs from a reset port to an output, and
each reset port reaches only its copies. The gate-level checks found every
control output known after reset, and ``order_conservative`` sent 64 good
frames, 56 of them orders, with no checksum, length or decimal error and
no retransmission flagged.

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
fan-out. The estimate is not a layout either, and a layout can come out
below it.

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
The figures below are from ``make place-mst_toe`` on ``d3da4c2``, with
``PNR_THREADS=3``.

===========================  ===========  =================
figure                       ``d3da4c2``  target
===========================  ===========  =================
cells after synthesis        529,879      ``place-mst_toe``
synthesis estimate           23 ps        ``place-mst_toe``
setup slack, WC              154.9 ps     ``place-mst_toe``
setup slack, BC              417.0 ps     ``place-mst_toe``
hold slack, WC               27.8 ps      ``place-mst_toe``
hold slack, BC               10.4 ps      ``place-mst_toe``
setup slack with resets, WC  154.9 ps     ``place-mst_toe``
setup slack with resets, BC  417.0 ps     ``place-mst_toe``
hold slack with resets, BC   10.4 ps      ``place-mst_toe``
die area                     730,639 um2  ``place-mst_toe``
===========================  ===========  =================

Every path meets, the reset paths included, and the figures with the resets
timed equal those without, so every reset path keeps more slack than the
worst data path. The latest path ends at an AXI write data output
(``m_axi_wdata[123]``) with 154.9 ps at WC, and the latest to a register
inside the TCP engine's ISS hash with 196.6 ps. The least hold slack at BC,
10.4 ps with ideal clocks, lies at a write data pin of an RX FIFO macro.

Each reset port drives only its copy registers, one for every unit and one
for the receive enable of the top, and placement puts each copy beside the
logic that it resets. A reset therefore crosses the die in its own cycle,
from the port at 768 ps to a few registers, and then reaches each unit's
registers from a register in the next. Both resets act one edge after the
port (Interface, Ports).

Before the copies, each reset port drove every register of the block in one
cycle. The reset nets are left untimed by the timing repair after
placement, because the resets are timed only from clock tree synthesis on,
so placement buffered them for fan-out alone, into chains of 22 to 27
small buffers to the far registers at about 95 ps a stage. The register
port's readies also followed both ports without a register, a path from an
input to an output at the top. On ``13abd71`` the reset paths missed by
1,583.6 ps at WC and 447.4 ps at BC. On ``c825ce9`` they missed by
2,414.4 ps and 1,072.1 ps (total negative slack at WC -19.15 us, against
-12.26 us). Between those commits the reset reached the same registers
through about as many first gates at both, at no greater depth, and the
latest reset path in the synthesized netlist got 85 ps of slack where it
had -54 ps. Order control's logic built once for each outcome merged
``rst`` into about 8,800 more gates (its reset cone went from 12,228 to
21,044 cells), with no more loads and a shallower depth. The growth came
from the placement that the changed netlist received: the units moved by
up to about 250 um, ``rst`` moved from the right edge to the middle of the
bottom edge, and ``s_axil_arready`` to the top edge, so the untimed tree
and the port-to-port path crossed the whole die. The worst path to a
register (``u_rtx_buf.u_free.fifo_count_reg``) took 3,628 ps from the port,
3,296 ps of it in cells. Both placements were run twice and gave the same
figures. The copies remove the path from a port to an output and the reset
tree across the die, whatever the placement.

Split proofs
------------

Six units were split into modules with no change of behaviour, and each
split is proved equal to the unit before it, at ``149a9a6``. The template
store and order control were proved by comparing the old netlist with the
new RTL directly. For the other units the moved hierarchy leaves the
checker no names to pair registers or macros by, so
``make equiv-split-<unit> SPLIT_BASE=149a9a6`` proves each netlist against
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

The open tools prove this split instead, by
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
90 s of comparison, on ``taskset -c 2-7`` with ``SYNTH_THREADS=2``.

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

Gate-level checks
-----------------

``make gate`` passed on ``d3da4c2`` with the whole-block netlist of
``synth-mst_toe`` (see the whole block below). Every register and every macro word of a netlist starts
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
* A check that every feed-through of a unit is due later at its reader than
  its input arrives. ``make check-budgets`` checks the two ends of each net
  only.
