Physical design
===============

We synthesize and lay out the engine for ASAP7 at one clock of 2.56 ns
(390.625 MHz). Synthesis maps to the slow-corner RVT libraries. Layout runs
the stock OpenROAD-flow-scripts on the synthesized netlist and must close
setup and hold at both the slow (WC) and the fast (BC) corner. The tools
behind each step are listed in the README of the ``tools`` folder.

Until the top level is complete, every step runs unit by unit. Synthesis
and the equivalence proof take the whole top once ``SYNTH_BLOCKS`` in
``syn/syn.mk`` is set to ``mst_toe`` (``EQUIV_BLOCKS`` follows it). Layout
stays unit by unit, over the units listed in ``PNR_BLOCKS``.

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
``make pnr``            Synthesizes, places and routes each block, checks the
                        sign-off figures below, and proves the routed netlist
                        equal to the synthesized one and that to the RTL.
``make gate``           Runs the synthesized ``mst_mac_tx`` from unknown state
                        through reset in the simulator, with the kit's cell
                        models and timing off.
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
clock uncertainty        50 ps          setup and hold
input delay, maximum     768 ps         every input but the clock
input delay, minimum     20 ps          every input but the clock
output delay, maximum    768 ps         every output
output delay, minimum    20 ps          every output
output load              2 fF           every output
=======================  =============  ====================================

The reset inputs (``rst``, ``rst_bus``) get the same delays, but only from
clock tree synthesis on (``syn/reset_delays.tcl``). Before placement a
reset net is unbuffered and drives every register, so timing it there would
show a miss that buffering removes, and synthesis would spend area on it.

Layout settings
---------------

The configuration is ``syn/config.mk``, written with the flow's own
variables. The die is sized from the netlist at 40 % core utilization, and
placement aims at a density of 0.60. The six macros that the RAM wrappers
use are given as additional LEF and Liberty files at both corners, with a
2 um halo. They have no GDS, so they are allowed to be empty in the merge.

Hold is the hard part at unit level. Every input bit arrives 20 ps after
the ideal edge, while the propagated clock reaches the registers some 55 ps
later and the hold check adds 50 ps of uncertainty. Nearly every input bit
therefore needs about 100 ps of hold buffers. The flow's own repair stops at
a buffer budget of 20 % of the cells, so a second hold pass after clock tree
synthesis (``syn/hold_repair.tcl``) may use up to 60 %. Repair aims at
10 ps of hold slack, because the extracted layout lost up to 1 ps against
the estimate that repair works with.

``syn/signoff.tcl`` runs on the final, extracted layout and writes the
figures that the check reads. A layout passes if:

* the worst setup and hold slack is 0 or more at WC and at BC,
* every signal net with two or more pins has wires,
* the router's DRC report lists no violation,
* the routed netlist is proved equal to the synthesized netlist, and that
  one to the RTL.

Blocks past 40,000 cells
------------------------

The session table and the TCP engine are past 40,000 cells. We lay them
out whole, as units, and the top will be laid out unit by unit in the same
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
mst_mac_tx              1,930       239        258.7       7           ``synth-mst_mac_tx``
mst_mac_rx              2,196       378        311.4       21          ``synth-mst_mac_rx``
mst_axil_regs           2,566       608        356.7       1,166       ``synth-mst_axil_regs``
mst_dma                 8,302       1,882      1,136.3     35          ``synth-mst_dma``
mst_tx_sched            7,880       862        917.6       14          ``synth-mst_tx_sched``
mst_frame_builder       36,282      9,593      5,330.9     5           ``synth-mst_frame_builder``
mst_tcp_engine          56,573      11,643     12,412.3    31          ``synth-mst_tcp_engine``
mst_session_table       60,069      13,493     8,815.6     9           ``synth-mst_session_table``
mst_timers              681         120        86.9        84          ``synth-mst_timers``
======================  ==========  =========  ==========  ==========  ==========================

The TCP engine holds 18 ``fakeregfile_64x64`` macros (4,127.8 of its area).
No other unit maps a RAM to a macro. Every synthesized netlist above was
proved equal to its RTL by ``equiv-<block>``, except the TCP engine, whose
proof had not ended when these figures were taken.

Layout results
--------------

Slacks are in picoseconds, from the extracted final layout.

=================  ===========  ===========  =========  =========  =========  =========  ========  ===  =====  ======================
block              synthesized  after        setup WC   setup BC   hold WC    hold BC    unrouted  DRC  equal  target
                   cells        layout
=================  ===========  ===========  =========  =========  =========  =========  ========  ===  =====  ======================
mst_mac_tx         1,930        2,910        170.9      1,329.4    66.0       9.7        0         0    yes    ``pnr-mst_mac_tx``
mst_axil_regs      2,566        5,069        558.2      773.5      76.8       9.4        0         0    yes    ``pnr-mst_axil_regs``
mst_tx_sched       7,880        13,524       159.6      632.8      81.7       11.6       0         0    yes    ``pnr-mst_tx_sched``
=================  ===========  ===========  =========  =========  =========  =========  ========  ===  =====  ======================

Cells after layout count standard cells without fill and taps. Most of the
growth is hold buffers on the inputs. The direct proof of each routed
netlist against its RTL also passed for these three blocks.

Gate-level reset check
----------------------

``make gate`` passed. The testbench (``dv/gate/tb_mst_mac_tx_gate.sv``)
holds reset for 4 cycles with idle inputs and then checks, for 64 cycles,
that every output of the synthesized ``mst_mac_tx`` is known.

What was not run
----------------

* The whole top, which is still being integrated.
* One top-level test on the synthesized netlist.
* Layout of the MAC receive, DMA, frame builder and timers units.
