# Masirah-TOE

A 64-session TCP order-entry engine for one 25 Gb/s Ethernet port, written in
Verilog-2005 for one 390.625 MHz clock in ASAP7. It sends triggered orders
speculatively (the frame starts before the strategy has decided) or
conservatively (after the commit), patches late fields at the last stage in
front of the MAC with checksums kept exact by end-around-carry arithmetic,
runs TCP in hardware and time-stamps every order at the wire.

```
 strategy port          AXI4-Lite                 AXI4 (host memory)
      |                     |                            |
 +----v-------+  +----------v---+  +-----------+  +------v------+
 | order ctrl |<-| templates    |  | registers |  | DMA + AXI   |
 +----+-------+  +------+-------+  +-----------+  | isolation   |
      |                 |                         +--+-------^--+
 +----v-----------------v----+   +--------------+    |       |
 | scheduler, frame builder  |<--| retransmit   |<---+       |
 +------------+--------------+   | buffer       |            |
              |                  +------^-------+            |
       +------v------+  tap            |                     |
       |   patcher   |-----------------+                     |
       +------+------+                                       |
       +------v------+    +-----------+    +------------+    |
       |   MAC tx    |    | session   |<---| RX parser, |----+
       +------+------+    | engine,   |    | RX FIFO    |
              |           | timers    |    +-----^------+
         25GMII tx        +-----------+     MAC rx, 25GMII rx
```

## Features

- Orders from a tagged strategy port (ARM, FIELD, CTRL with commit or abort),
  four orders open at once, one final status beat each.
- Speculative starts (build option `SPEC_EN`, left out of the logic when 0)
  and conservative starts.
- Late fields: binary (1, 2, 4, 8 bytes, either byte order) and fixed-width
  ASCII decimal, FIX BodyLength and CheckSum, an optional checksum balance slot.
- IPv4 and TCP checksums from a template sum plus RFC 1624 updates, on
  parallel-prefix end-around-carry adders.
- TCP per RFC 9293 for 64 sessions: open, close, RST, persist, keepalive,
  delayed ACK, MSS, window scale, timestamps with PAWS, RFC 6298 RTO, fast
  retransmit, receiver silly-window avoidance, data and FIN on a SYN-ACK, host
  segments beside orders, checked against each session's effective send MSS.
- RFC 6528 initial sequence numbers from a SipHash-2-4 of the 4-tuple under a
  key that software writes.
- Resets for segments without a connection, also for one whose session closed
  while it waited for the engine, and the RFC 5961 challenge-ACK limit, both
  rate-limited from registers, and a VLAN check on receive.
- Retransmit buffer of 256 KiB with an order reserve, so retransmitted orders
  are copies of the wire.
- A message-rate throttle per session: a token bucket (`THR_BURST`,
  `THR_PERIOD`, refilled from a global throttle tick) refuses an ARM over the
  exchange's cap with `REJ_THROTTLED` at its check, before any byte leaves,
  and adds no edge to arm-to-start. Open orders hold their token, so no more
  than `THR_BURST` messages leave in a burst, a sent order spends it and every
  other end returns it, and with `THR_HOST` host segments take tokens too,
  sharing the refills with ARMs. The registers can be written while the
  session is open, and each session counts its throttled ARMs.
- Counters, wire timestamps and a 4,096-entry trace buffer with mask, session,
  latency and two-event triggers (build option `INSTR_EN`).
- AXI4-Lite registers (`sw/mst_toe_regs.h`) with whole-MAC commits, receive
  counters, and AXI4 DMA rings with up to eight write bursts open.
- A host interconnect reset (`rst_bus`) loses no received byte: the RX FIFO
  keeps each entry until its header write is answered and writes the rest
  again to the reprogrammed ring. Per-session counts of finished descriptors,
  kept host segments and their bytes, and a count of written receive entries,
  survive it, so software knows what to resubmit and what to take.
- Memories on about 100 ASAP7 macros, mostly one-port.

## Using it

The RTL is in `rtl/` with the file list `rtl/mst_toe.f`, and the top module is
`mst_toe`. The ports and registers are specified in `doc/interface.rst`, the
behaviour in `doc/specification.rst`, and the unit structure in
`doc/microarchitecture.rst`. The tools that run each step are listed in
`tools/README.rst`.

```
make lint      # Verilator and slang on the three builds
make test      # unit and top-level tests
make elab      # elaboration check: no latch, loop, undriven or multiply driven net
make coverage  # line and branch coverage, unit tests and chosen top-level tests
make coverage-full  # the same over every test, and a check of the chosen tests (not in CI)
make formal    # SymbiYosys proofs
make mutants   # planted-fault runs
make campaign  # the 100,000-frame seeded campaign (not in CI)
make model     # Murphi protocol models (not in CI)
make synth     # synthesis at the ASAP7 slow corner
make pnr       # place and route (not in CI)
make gate      # synthesized netlist from unknown state and one top-level test
make check-budgets   # every net between two units splits the period
make place-mst_toe   # the whole block placed and timed (not in CI)
```

CI runs `bash .ci/run`, which installs tshark and scapy and runs
`make lint`, `make elab`, `make mutants`, `make test` and `make coverage`,
with `make formal` beside them on one core in four, and prints the time of
each stage. The simulator keeps each compiled testbench in `build/sim_cache`,
so the tests of one testbench compile it once. `make coverage` runs every
unit test, every throttle test and the top-level tests listed in
`dv/coverage/top_tests.txt`, with one Verilator model of the top-level
testbench per build configuration that holds only those tests
(`doc/coverage.rst`). `make coverage-full` chooses that list so that it
reaches every line, branch and cover point that the whole suite reaches.
The list was chosen on `d5cfffb` and holds none of the tests added since.
`make synth` synthesizes every unit, the units of each build option and the
whole block at full size. `make pnr` lays out and proves every unit and the
units of each build option one by one, from one configuration and
constraint file (`syn/config.mk`, `syn/mst_toe.sdc`), because the whole
block is far past 40,000 cells, and then runs `make gate`. The whole block
is also placed and timed by `make place-mst_toe`. `doc/physical.rst` has the
details.

Release 1.0 is commit `1f829a5`. The message-rate throttle, the first item
of the later work, is built on it with its unit test, bound checker, formal
proof, mutants and top-level tests against the reference model. Every
feature is built, every test passes in the simulator, and every test that
`make coverage` runs passes under Verilator. The TCP engine's split into
modules is proved by induction with yosys-abc from one start state
(`equiv-split-dsec-mst_tcp_engine`), because the equivalence checker gives
no answer on it.

The constraint file splits the period between the driver and the reader of
every net between two units (`make check-budgets`), and every build option
has its own synthesis, proof and layout targets. Every unit meets the clock
in synthesis and in layout under these budgets, at both corners, with every
net routed, no DRC violation and both proofs passing. The units on a chain
of combinational paths through several units let the late input of each
unit select among results formed from its registers. Both resets are
registered once as they enter the block, in a copy for each unit, so the
block acts on each one edge after its port, and the placed whole block
meets every path, its reset paths included. The known limits, the unmet targets and
the checks not run are listed in `doc/known_issues.rst`.

## Measured results

Every figure names the make target that measured it and the commit it ran on.

| figure | make target | measured | required |
|---|---|---|---|
| arm to start word, speculative, idle link | `test-top-latency-targets` | 3 edges on `7fa3a95` | 3 or fewer |
| commit to start word, conservative, idle link | `test-top-latency-targets` | 2 edges on `7fa3a95` | 8 or fewer |
| late field accepted before its word leaves | `test-top-field-deadline`, `test-top-lane4-deadline` | binary 2 edges, ASCII 6 edges: a field of every kind on its last edge is sent, one edge later ends `LATE_MISS`, on `7fa3a95` | binary 2 cycles, ASCII 6 |
| sustained 64-byte orders on one session | `test-top-sustained-rate` | 10.50 edges per order, no arm lost, on `7fa3a95` | one per minimum frame time (10.5) |
| arm to start and sustained rate with the throttle on, a token always free | `test-top-latency-targets-throttled`, `test-top-sustained-rate-throttled` | 3 edges arm to start word, 2 edges commit to start word, 10.50 edges per order over 200 orders, every ARM checked and none refused, seeds 1 to 3 on `9fe9cc8` and seed 1 on `7fa3a95` | unchanged from the throttle off (3 edges, 10.5) |
| throttled stream at twice the refill rate, against the model | `test-top-throttle-stream` | 4,000 ARMs on four sessions (bursts 1, 4, 12 and 2): `SENT` 586, 353, 706, 224 and `REJ_THROTTLED` 700, 263, 535, 183, each equal to the model, every ARM's status equal to the model's, with seed 1 on `7fa3a95`. On `9fe9cc8`, before the host wait and spend rules were mended, seeds 1 to 3 were equal to the model as well | bit-exact to the model |
| the same beside queued host segments | `test-top-host-sustained` | with seed 1 on `7fa3a95`, 46.52 edges per order with `STARVE_LIMIT` 16 (48.53 with 0) and 15.17 Gb/s of host payload, no arm lost. On `9fe9cc8` seeds 2 and 3 gave 44.89 to 48.05 edges per order | not specified |
| order records kept at one order per 10.5 cycles | `test-dma-order-rate` | every record up to an event ring write round trip of 640 cycles, 94 of 2,000 lost at 700, on `7fa3a95` | up to 625 cycles (specification) |
| back-to-back 64-byte frames at the MAC | `test-tx_rate` | 10.500 words per frame on `7fa3a95` | 10.5 |
| checksum, length, decimal and stream errors | `campaign` | measured with seed 1 on `6dea4d3`: 0 in 100,004 order frames, and 0 stream errors, in both directions: 17,481,537 committed bytes compared with the peer's stream, and 10,264,305 bytes from the peer reached host memory exactly once. Statuses: `SENT` 99,708, `ABORTED` 7,990, `LATE_MISS` 392, `RANGE` 7,308, `REJ_WAITING` 7,208, `PROTOCOL` 7,483, none of the others. The engine's retransmit counters, 2,325, equal the data segments that tshark flags as retransmitted. With seed 2 on `6c6f18b`: 0 in 100,004 order frames, 0 stream errors, 17,706,446 bytes compared and 10,010,534 bytes to host memory, 2,161 retransmissions. CI runs the 3,000-frame slice `test-top-campaign-short`, which places an abort in each phase of a frame on purpose and passes with seeds 1, 2 and 3 on `6dea4d3`, both in the simulator and under Verilator (`COVERAGE=1`, in the model of all top-level groups) | 0 in 100,000 |
| RTT estimator against the model | `test-top-rtt-estimator`, `test-rtt_est`, `campaign` | 4 of 4 samples bit-exact at the top level and 40,002 checks of the unit test on `7fa3a95`; in the campaign, 48,316 of 49,474 predicted samples (seed 1, `6dea4d3`) and 44,462 of 45,480 (seed 2, `6c6f18b`) confirmed by SRTT and RTO reads, no read unmatched, and 6,433 and 6,766 sessions seeded again from the registers after frames the engine may have lost (listed) | bit-exact |
| tests | `test` | 278 tests (154 unit, 124 top-level) in `.ci/run` on `886150d`: all pass in the simulator, with every unit checker bound at the top level. `test-top-campaign-short`, which places an abort in each phase of a frame, passes under Verilator with seeds 1, 2 and 3 on `6dea4d3` | all pass |
| mutants | `mutants` | 39 killed, 1 proved equivalent, 2 waived as equivalent, in `.ci/run` on `886150d` | none surviving |
| line and branch coverage | `coverage`, `coverage-full` | 99.2 % lines (6,168 of 6,218), 98.2 % branches (3,081 of 3,138), 90 of 90 cover points hit, by `make coverage` in `.ci/run` on `886150d` (every unit test, the 28 chosen top-level tests and every throttle test, all passing under Verilator). `make coverage-full` has not been run on the current RTL; on `1f829a5` it gave 99.1 % lines, 98.0 % branches and 82 of 82 cover points (known issues) | 90 %, every cover point hit |
| synthesis of every unit and build, and of the whole block, slow corner | `synth`, `synth-mst_toe` | on `c825ce9`: every unit and the 4 option builds meet the clock by the layout estimate (0 to 46 ps to spare). On `d3da4c2`, order control in its three builds (2 to 38 ps) and the retransmit buffer (12 ps) again, and the whole block with 529,879 cells (102,189 registers), 287,831.8 um2 and 98 macros, met with 23 ps to spare by the estimate, which decides; the path report gives -371.7 ps in the instrumentation, which the instrumentation's own layout meets with 259.2 ps | meet 2.56 ns |
| layout of every unit, WC and BC, each unit's ports timed from the clock at one of its own registers | `pnr` | on `c825ce9` from a clean checkout, the 17 units and 4 option builds (order control without speculation and without instrumentation, the patcher without speculation, the register front end without instrumentation) meet every check: every net routed, no DRC violation, no negative setup or hold slack at WC or BC, and both proofs equal. Order control in its three builds and the retransmit buffer, changed since, were laid out again on `d3da4c2` and meet every check too (setup 38.8 to 52.8 ps and 44.6 ps at WC). Least setup slack 14.0 ps at WC (frame builder), least hold slack 19.1 ps at WC (patcher) and 8.3 ps at BC (frame builder) | every unit |
| whole block after placement and timing repair, before the clock tree | `place-mst_toe` | on `d3da4c2`: 529,879 cells, every path meets with `rst` and `rst_bus` timed as without them, setup 154.9 ps at WC and 417.0 ps at BC, hold 27.8 ps at WC and 10.4 ps at BC with ideal clocks. On `13abd71` and `c825ce9`, before the resets were registered, the reset paths missed by 1,583.6 ps and 2,414.4 ps at WC | meet 2.56 ns |
| synthesized netlist from unknown state, one top-level test | `gate` | passed on `d3da4c2` on the whole-block netlist: every control output known after reset (payload outputs not checked), and `order_conservative` sent 64 good frames with no checksum, length or decimal error | pass |
| formal proofs (sequence accounting, FIFO, tag ownership, RX FIFO, AXI isolation with `rst_bus` and eight open write bursts, throttle) | `formal` | 23 jobs, all passed in `.ci/run` on `886150d` (2,225 s beside the other stages on 6 cores, of which `order_ctrl.bmc` took 974 s), the throttle's proof of its level bounds and token conservation at 2 sessions among them; the RX FIFO's delivery checks are proved by induction at 8 rows, 2 slots and 63-byte segments, and stay bounded at depth 13 at 128 rows; order control's properties bounded at depth 13 with an argument for the bound | proofs of ordering, ownership, nothing lost |
| CI time | `bash .ci/run` | on `886150d`, 2,891 s (48.2 minutes) on 6 cores (`taskset -c 2-7`) beside a 2-core run: lint 54 s, elab 5 s, mutants 150 s, test 637 s, coverage 2,045 s, formal 2,225 s beside. On `d790a36`, 6,106 s (101.8 minutes) on 2 cores (`taskset -c 0,1`), where the sequence accounting proof stopped at elaboration (mended on `886150d`, where it takes 131 s) and every other check passed | an aim of 30 minutes on 8 cores, and 120 minutes on 2 at most |
| Murphi protocol models | `model` | 2 of 2 pass (448,224 and 422,656 states) on `9fe9cc8` | pass |

The gaps are listed in `doc/known_issues.rst`.
