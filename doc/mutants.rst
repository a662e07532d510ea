Mutation testing
================

We measure the unit tests by planting faults in the RTL. Every row of
``dv/mutants/mutants.tsv`` is a deliberate test bug: one RTL line, its old and
new text, and the unit test that must catch it. A fault is only ever applied
to a copy of the tree under ``build/mutants/<id>/``, never to the product.

How rows are drawn
------------------

``dv/mutants/draw.sh`` lists every RTL line that one of the fixed operators in
``dv/mutants/operator_list.py`` can change and splits the lines into control
and data logic. It then draws the lines with ``shuf`` from a fixed random
source, half of them in control logic, and appends one row per line. Existing
rows are never changed, and a row leaves the table only if its fault does not
build or its line is gone. Ids continue after the highest id in the table.

The operators never touch the target or the operator of an assignment, also
where the assignment follows a one-line ``if`` or ``else``, because a
nonblocking assignment turned into a comparison does not build.

Rows for new lines
------------------

When a feature adds RTL, its lines get rows of their own, and the rows
already in the table stay as they are. ``--since REVISION`` limits the
candidates to the lines that ``git diff -U0 REVISION`` shows as added or
changed in each file, and ``--test TARGET`` names the unit test of every row
of the draw, where the RTL folder does not name it. The random source and the
rest of the draw are as above.

The throttle's lines were drawn from the last commit before the throttle
work, one draw per unit test, so that the rows follow the new lines of each
unit roughly and the throttle itself gets half of them:

.. code-block:: sh

   dv/mutants/draw.sh --since 5c6f08e --test test-order_path 1 0 \
       rtl/order/mst_order_ctrl.v rtl/order/mst_order_arm.v \
       rtl/order/mst_order_report.v rtl/order/mst_order_mpq.v
   dv/mutants/draw.sh --since 5c6f08e --test test-tx_sched 0 1 rtl/rtx/mst_tx_sched.v
   dv/mutants/draw.sh --since 5c6f08e --test test-instr 1 0 \
       rtl/instr/mst_instr.v rtl/instr/mst_instr_counters.v rtl/instr/mst_instr_count_ram.v
   dv/mutants/draw.sh --since 5c6f08e --test test-axil_regs 1 1 rtl/host/mst_axil_regs.v
   dv/mutants/draw.sh --since 5c6f08e --test test-session_table 0 1 \
       rtl/session/mst_session_table.v rtl/host/mst_host_count.v
   dv/mutants/draw.sh --since 5c6f08e --test test-order_throttle 3 3 \
       rtl/order/mst_order_throttle.v

These drew M32 to M43. Like every other row, each one is a deliberate test
bug, applied only to a copy of the tree. The faults of M38 and M40 changed
the ``<=`` of the ``THR_EN`` and ``THR_HOST`` writes (``if (wr_en)
en_reg[cfg_wr_session] <= cfg_wr_data[0];``) into ``<``, which does not
build, so both rows left the table and the operators were changed to leave
such assignments alone. A second throttle draw
(``draw.sh --since 5c6f08e --test test-order_throttle 2 0
rtl/order/mst_order_throttle.v``) drew M44 and M45 in their place. The
wiring in ``rtl/mst_toe.v`` has no unit test of its own and was not drawn.

Every one of the twelve rows is killed by its unit test, so none of them
needed a new check or a waiver. The throttle rows were drawn before the
``THR_BURST`` clamp was rebuilt from the written session's own registers.
Their lines moved with that change and the row numbers were updated to the
same statements, with old and new text as drawn. The rows were run again on
the final text, and each is still killed. The clamp's new lines came after
the draw and have no rows.

Running
-------

``make mutants`` runs ``dv/mutants/run.sh`` on every row, and
``dv/mutants/run.sh M01 M13`` runs chosen rows. A row is killed when its test
fails, including by an assertion or by the testbench's cycle watchdog. A build
error or a wall-clock time-out is not a kill. The target fails while a
survivor has no entry in the waiver column.

A mutant's test stops at its hundredth error. A fault that fails an assertion
on every cycle otherwise writes several gigabytes of log per copy (17 GB for
M39), and the verdict is the same, because one error already fails the test.

A survivor gets a new check, or it is shown to be equivalent. At most two rows
are waived, each with a one-sentence reason in the table.

Survivors and their checks
--------------------------

* M01 made ``ord_open_req`` follow every ARM in its decision cycle, rejected
  or not. The order path testbench now counts open pulses and requires one per
  accepted ARM, that is, per ARM beat less the ARMs rejected with codes 8 to 12.
* M02 kept template rows being read after an abort and past the payload. The
  builder checker now requires every row read to belong to the open order
  frame, to lie below its payload length and to be read once. The store gives
  the row port priority over host writes, so an unneeded read is not free.
* M04 refused a 256-byte template. The template store test now commits lengths
  256 (accepted) and 257 (``ERR_LEN``).
* M13 handed the DMA its AW handshake one cycle after the stage had shown the
  address on the link. The isolation stage checker now requires every new
  link AW to carry the address and length of a DMA handshake already
  completed.

Equivalent rows
---------------

* M23 widens a zero-extended operand whose sum is truncated to ``COUNT_W``
  bits, so no output can change. eqy proved ``mst_rtx_free`` equal to its
  mutant in every partition (``sby`` strategy, ``smtbmc`` with bitwuzla,
  depth 2, the RAM model read as a black box). ``dv/mutants/run.sh`` repeats
  the proof on the mutant's copy whenever the row survives its test, and
  reports the row as equivalent when it holds.
* M18 changes the reset value of ``keepalive_on_reg``. The register is loaded
  from ``cfg_keepalive_idle`` on the first edge after reset, and its only
  reader is the record update, whose result is written only when
  ``c_valid_reg`` is high. That cannot happen before the second edge. Waived.
* M24 changes the reset value of ``has_payload_reg``. Every reader qualifies
  it with ``layout_valid_reg``, which reset clears and which is set only on
  the edge that also loads ``has_payload_reg``. Waived.

The reset-value rows were checked by reading every use of the register, not
by a tool proof.

Results
-------

These results are from one run of ``make mutants`` on every row, with
``MUTANT_JOBS=3`` on eight cores. The run took 187 s.

===  ===================================  ===================  ===========================
id   file                                 test                 result
===  ===================================  ===================  ===========================
M01  ``rtl/order/mst_order_ctrl.v``       test-order_path      killed
M02  ``rtl/rtx/mst_frame_builder.v``      test-frame_builder   killed
M03  ``rtl/rtx/mst_rtx_lists.v``          test-rtx_buf         killed
M04  ``rtl/template/mst_tmpl_rules.v``    test-tmpl_store      killed
M06  ``rtl/rtx/mst_rtx_copy.v``           test-rtx_buf         killed
M07  ``rtl/rx/mst_rx_tcp_opts.v``         test-rx_parser       killed
M08  ``rtl/rtx/mst_tx_sched.v``           test-tx_sched        killed
M09  ``rtl/order/mst_order_slots.v``      test-order_path      killed
M10  ``rtl/common/mst_fifo.v``            test-common          killed
M11  ``rtl/host/mst_dma_c2h.v``           test-dma             killed
M12  ``rtl/rx/mst_rx_fifo.v``             test-rx_fifo         killed
M13  ``rtl/host/mst_axi_iso.v``           test-dma             killed
M14  ``rtl/tcp/mst_tcp_update.v``         test-tcp_engine      killed
M15  ``rtl/host/mst_axi_iso.v``           test-dma             killed
M16  ``rtl/tcp/mst_timers.v``             test-timers          killed
M17  ``rtl/rtx/mst_rtx_copy.v``           test-rtx_buf         killed
M18  ``rtl/tcp/mst_tcp_engine.v``         test-tcp_engine      survived, waived
M19  ``rtl/mac/mst_mac_rx.v``             test-mac_rx          killed
M20  ``rtl/checksum/mst_csum_add16.v``    test-checksum        killed
M21  ``rtl/rtx/mst_tx_sched.v``           test-tx_sched        killed
M22  ``rtl/rtx/mst_rtx_events.v``         test-rtx_buf         killed
M23  ``rtl/rtx/mst_rtx_free.v``           test-rtx_buf         survived, proved equivalent
M24  ``rtl/rtx/mst_frame_builder.v``      test-frame_builder   survived, waived
M25  ``rtl/rtx/mst_rtx_lists.v``          test-rtx_buf         killed
M26  ``rtl/common/mst_ram_1r1w.v``        test-common          killed
M27  ``rtl/host/mst_axil_regs.v``         test-axil_regs       killed
M28  ``rtl/mac/mst_mac_tx.v``             test-mac_tx          killed
M29  ``rtl/common/mst_fifo.v``            test-common          killed
M30  ``rtl/patcher/mst_dec_fmt.v``        test-dec_fmt         killed
M31  ``rtl/common/mst_ram_sp.v``          test-common          killed
M32  ``rtl/order/mst_order_arm.v``        test-order_path      killed
M33  ``rtl/rtx/mst_tx_sched.v``           test-tx_sched        killed
M34  ``rtl/instr/mst_instr_counters.v``   test-instr           killed
M35  ``rtl/host/mst_axil_regs.v``         test-axil_regs       killed
M36  ``rtl/host/mst_axil_regs.v``         test-axil_regs       killed
M37  ``rtl/session/mst_session_table.v``  test-session_table   killed
M39  ``rtl/order/mst_order_throttle.v``   test-order_throttle  killed
M41  ``rtl/order/mst_order_throttle.v``   test-order_throttle  killed
M42  ``rtl/order/mst_order_throttle.v``   test-order_throttle  killed
M43  ``rtl/order/mst_order_throttle.v``   test-order_throttle  killed
M44  ``rtl/order/mst_order_throttle.v``   test-order_throttle  killed
M45  ``rtl/order/mst_order_throttle.v``   test-order_throttle  killed
===  ===================================  ===================  ===========================

The two waived rows report as survivors, and the target passes because each
has a reason in the waiver column.

When an edit moves a drawn line, the runner finds it by its text. Where the
text then appears more than once in the file, the row's line number is
updated to the same statement, and its old and new text stay as drawn. Rows
M06, M15 and M17 were updated so after fixes in the retransmit copy and the
AXI isolation stage, and M03, M06 and M17 again after the retransmit
buffer's inputs were registered. The line of M05 went with the rework of the
retransmit DMA input, so M05 left the table, and ``draw.sh 1 0`` drew one
control row, M31, in its place.

The retransmit buffer and the frame builder were later split into modules of
their own files. The lines of M03 and M25 moved to ``mst_rtx_lists.v`` and
that of M22 to ``mst_rtx_events.v``, and the lines of M02 and M24 moved within
``mst_frame_builder.v``. Each row follows its line with its old and new text
unchanged, and no line of these units was lost. The five rows were run again
on the split RTL (``dv/mutants/run.sh M02 M03 M22 M24 M25``) with the results
in the table above.

The register port's handshake is now reset by ``rst_bus`` instead of
``rst``. The line of M27 moved with it and its text appears twice in the
file, so the row's line number was updated to the same statement, the reset
of ``aw_held_reg``. The row was run again alone (``dv/mutants/run.sh M27``)
and ``test-axil_regs`` kills it. The throttle tick register moved the line
by five more, so its number was updated again, and the row run alone on
that RTL is still killed by ``test-axil_regs``.
