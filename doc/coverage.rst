Coverage
========

Line and branch coverage of the RTL is measured with Verilator, because the
simulator used for the test targets does not record it. ``make coverage`` runs
every unit test and a chosen set of top-level tests under Verilator, merges
the results, reports the test plan's cover points bin by bin, and fails when
the lines or the branches of ``rtl/`` fall below 90% after the exclusions
listed in ``dv/coverage/exclusions``, or when a cover point is never hit. CI
runs it. ``make coverage-full`` runs every test in the same way, outside CI,
and checks that the chosen set still reaches all that the whole suite reaches.

How it runs
-----------

The test targets are taken from ``UNIT_TESTS`` and ``TOP_TESTS``, which the
``test.mk`` files under ``dv/unit`` and ``dv/tests/tests.mk`` fill in. A
target whose testbench is ``tb_top`` is a top-level test, and every other
target counts as a unit test. ``make coverage`` runs the top-level tests named
in ``dv/coverage/top_tests.txt`` (see below), and ``make coverage-full`` runs
them all. A new unit test is measured as soon as its own make file lists it.

With ``COVERAGE=1`` the two simulation macros that every test target calls are
redefined, so the same target builds its testbench with Verilator and runs it
with the same top module, file list, seed and plusargs. A single test can be
measured this way, for example ``make COVERAGE=1 test-rx_parser``.

* Each unit testbench is built once per set of defines under
  ``build/coverage/<unit>/<top>/`` and shared by the tests that use it.
* The top-level testbench is built once per set of defines, under
  ``build/coverage/tb/tb_top-<hash>/``, and holds only the tests that the run
  takes for that set. Before it builds anything, the run writes the
  configuration, group and test name of every target to ``tests_info.txt``
  and the tests of each set of defines to ``bundles.txt``. The build then
  writes ``tb_selected.svh`` into the model's folder, with one dispatcher per
  group that calls only those tests, each copied from its case line in the
  group's own dispatcher ``run_<group>``, and defines ``TB_SELECTED`` and
  ``TB_GROUPS`` with no group. The tasks of every other test are never
  called, so Verilator does not compile them. A test run on its own with
  ``COVERAGE=1`` gets a model of that test alone.
* The simulator used by ``make test`` keeps each compiled testbench in
  ``build/sim_cache`` and checks its sources before it reuses one, so the
  tests of one testbench and set of defines compile it once.
* ``make coverage`` verilates every distinct model first, the largest
  first, then compiles them and runs the tests under one make, so that
  compile jobs and test runs share the cores (``COV_JOBS``, the core count by
  default). The top-level models are compiled first. The tests follow, the
  longest first by the seconds that ``dv/coverage/seconds.txt`` gives from
  the last full run, each behind its own model. A test that the file does
  not name is taken as long. Each test runs in its own folder.
* The build uses ``--timing --assert --coverage-line --coverage-user``.
  Toggle coverage is off. The C++ is compiled at ``-O1`` (``COV_OPT``
  overrides it), except the code that runs once at start (the ``__Slow``
  files), which is compiled at ``-O0``.
* A unit model of up to 10 MB of C++ (``COV_O1_BYTES``) keeps ``-O1`` for
  all but its ``__Slow`` files. Ten of the smallest are compiled as one file
  (Verilator's ``__ALL.cpp``), ``__Slow`` code included, at ``-O1`` and with
  no precompiled header. A top-level model, and a unit model of more than
  10 MB, compiles every file that defines a coroutine or exceeds 2 MB at
  ``-O0``. Such files hold the test sequences, and gcc takes several times
  longer on them at ``-O1``. A top-level model of ``open_close`` alone took
  310 s of processor time to compile at ``-O0`` and 410 s at ``-O1``, and
  its test then ran for 21.3 s and 2.6 s. In a small model the test
  sequence is cheap to compile and may be slow to run. The decimal
  formatter's model (1.5 MB) took 58.8 s to compile at ``-O1`` against
  54.8 s with its coroutines at ``-O0``, and its test then ran for 6.6 s
  against 108.9 s (by hand, with the options of ``make coverage``). The instrumentation's test ran for 3.7 s at ``-O1``,
  against 42 s to 47 s in the CI run on ``aabf419``.
* The files compiled at ``-O0`` read the precompiled header of the
  ``__Slow`` files, which is built at ``-O0`` too, because gcc takes a
  precompiled header only under the options that built it. Without it each
  file spent about two seconds reading Verilator's headers, and the
  retransmit buffer's model took 484 s of processor time to compile instead
  of 302 s (by hand, with the options of ``make coverage``).
* A unit model of more than 50 MB of C++ (``COV_O0_BYTES``) is compiled at
  ``-O0``, all but the run-time objects. Only the TCP engine's testbench is that large (100 MB).
  Its model took 914 s of processor time at ``-O0`` against 5,227 s or more
  at ``-O1``, and a test then ran in 6.6 s against 4 s.
* Verilator splits the C++ of a unit model into files of about 20,000
  statements and that of a top-level model into files of about 5,000
  (``--output-split``). Each file costs gcc about a second to read the
  precompiled header, and the retransmit buffer's model took 184 s in 52
  files against 302 s in 140 (by hand). A file that defines a coroutine is compiled
  at ``-O0`` with all that it holds, so the top-level models keep the
  smaller files, which leave less of their per-cycle code at ``-O0``. With
  the larger files their tests ran about 1.6 times as long in a trial of
  ``make coverage`` as in the CI run on ``aabf419``.
* Each model links Verilator's run-time objects, which took about 25 s of
  processor time a model to compile. The models whose make would compile
  the same objects by the same command share one copy. That is every model but the
  model self-test, which is built without ``--timing``. The first of them
  builds the objects, and each other one copies them into its folder with
  their time stamps before its make runs, which then takes them as built.
  A model verilated again after its objects were built compiles its own,
  as its makefile is then newer. If the shared build fails, each model
  compiles its own. ``runtime.txt`` in the output folder gives each model's
  owner.
* Each model's verilation and compile times and peak memory are written to
  ``verilate_time.txt`` in its folder and to ``models_time.txt``.
* Testbench, checker and model files (``.sv``, ``.svh``) are not instrumented
  for lines and branches.
* A test from a random start state randomizes every variable of the
  simulation, because Verilator cannot confine this to the design under test.
* A testbench that does not build, or a test that fails, fails the target,
  unless the known issues list the test as failing. A test that stops on an error writes no coverage file, so only the tests
  that pass add to the figures.
* Verilator keeps the first of two non-blocking writes to one variable in one
  time step when both come from a loop that waits on the clock, as when a
  driver drops a valid at the end of one request and the next request raises
  it again. A testbench loop that sends requests back to back must therefore
  write each valid at most once a cycle and drop it after the loop. The known
  issues keep a small case of this fault under "Simulator faults".
* Verilator makes one element of each operand of a nested concatenation
  inside a queue concatenation, so ``{q, {4'd0, x}}`` appends two bytes where
  the simulator appends one. Each item of a queue concatenation is therefore
  a byte of its own, cast where needed (``8'(x)``). The peer's SYN-ACK once
  built its window scale option this way, which moved its timestamp option
  by a byte and kept 13 top-level tests from opening a session with
  timestamps under Verilator.

The merged file, the per-unit files, the list of uncovered lines and branches
(``uncovered.txt``) and the annotated sources (``annotated/``) are kept under
``build/coverage/``, and under ``build/coverage-full/`` for
``make coverage-full``, with each test's own ``coverage.dat`` in
``<unit>/runs/<target>/``.

Chosen top-level tests
----------------------

The top-level tests take most of the run, and most of what they reach the
unit tests reach as well. ``make coverage`` therefore runs every unit test
and a set of top-level tests chosen by these rules:

* at least one test of every top-level group (the dispatcher
  ``run_<group>`` that names the test) and of every build configuration (set
  of defines), and
* together with the unit tests, every line, branch and cover point that the
  run of every test reaches. A test that alone reaches a point is always
  chosen.

Points are taken as ``summary.py`` and ``points.py`` take them: RTL points by
source location after the exclusions, and cover points by bin or label.
``dv/coverage/select.py`` chooses the set from the coverage file of each test
of a ``make coverage-full`` run:

#. For each group and each configuration that has no chosen test yet, the
   shortest test that wrote coverage is taken.
#. While a point of the run is reached by no unit test and no chosen test,
   the test that reaches most such points per Verilator second is taken.
#. A test taken in the second step is dropped again when the other chosen
   tests reach all its points.

It writes ``dv/coverage/top_tests.txt``, whose first lines give the run and
the command, with one line per chosen test: configuration, group, seconds,
the points that no other chosen test reaches, the points that no other test
at all reaches, and why it was taken. It also writes
``dv/coverage/seconds.txt``, the seconds of every test of that run, by which
``make coverage`` orders its tests. Both files are committed. After a change
to the tests or the RTL, the list is written again with::

   make coverage-full
   dv/coverage/select.py --write dv/coverage/top_tests.txt \
       --seconds dv/coverage/seconds.txt build/coverage-full

The list in use was written from ``make coverage-full`` on ``d5cfffb``. Of
the 3,461 points that its 231 tests reached, 98 were reached by top-level
tests only. It holds 28 of the 78 top-level tests, which ran for 940 of the
3,075 Verilator seconds of all top-level tests in that run (six jobs on the
shared machine). In the table, "points" counts the points that no other
chosen test and no unit test reaches, and "alone" the points that no other
test at all reaches. A test taken as the shortest of its group also stands
for its configuration. ``test-top-campaign-short`` is the only test of its
group, so it stays although it fails under Verilator (see the known issues)
and adds no coverage.

==========================================  ==================  ==============  =======  ======  =====  =====================
test                                        configuration       group           seconds  points  alone  why chosen
==========================================  ==================  ==============  =======  ======  =====  =====================
``test-top-campaign-short``                 default             campaign        450      0       0      shortest of its group
``test-top-order-reserve-full``             default             cover           120      1       1      its points
``test-top-retx-ack-host``                  default             protocol        32       2       0      its points
``test-top-host-reset-core``                default             host            25       1       0      its points
``test-top-host-rx-bus-reset-ring-off``     default             bus_reset       24       0       0      shortest of its group
``test-top-host-axi-error``                 default             host            22       1       1      its points
``test-top-order-event-flood``              default             protocol        22       3       1      its points
``test-top-spec-session-reset``             default             cover           20       1       1      shortest of its group
``test-top-field-deadline``                 default             orders          19       12      1      its points
``test-top-instr-counters``                 default             instr           18       1       1      its points
``test-top-event-ring-slow-300``            default             dma             17       0       0      shortest of its group
``test-top-host-events``                    default             host            16       0       0      shortest of its group
``test-top-iss-rfc6528``                    default             iss             16       0       0      shortest of its group
``test-top-reset-core-random``              default             reset           15       1       1      its points
``test-top-abort-commit-same-beat``         default             orders          14       1       1      its points
``test-top-rx-replies``                     default             rx              13       0       0      shortest of its group
``test-top-order-spec-abort``               default             orders          12       2       1      its points
``test-top-syn-data``                       default             receive         12       0       0      shortest of its group
``test-top-blocked-arms-stream``            default             tcp             11       1       1      its points
``test-top-host-mss``                       default             protocol        10       0       0      shortest of its group
``test-top-sustained-rate``                 default             reset           10       0       0      shortest of its group
``test-top-open-close-scapy``               default             session         8        0       0      shortest of its group
``test-top-ring-base-align``                default             release         7        0       0      shortest of its group
``test-top-dupack3``                        default             tcp             6        0       0      shortest of its group
``test-top-order-conservative-noinstr``     INSTR_EN=0          orders          6        4       0      its points
``test-top-abort-commit-same-beat-nospec``  SPEC_EN=0           orders          5        0       0      shortest of its group
``test-top-dma-register-bus-reset``         default             bus_reset2      5        1       1      shortest of its group
``test-top-instr-registers-noinstr``        INSTR_EN=0          instr           5        0       0      shortest of its group
==========================================  ==================  ==============  =======  ======  =====  =====================

``make coverage-full`` ends with ``select.py --check`` on the committed list.
The check fails when the list names a test that is no longer a top-level
target, misses a group or configuration, or misses a point that the new run
reaches, and it names each such point with the tests that reach it. Until
the list is written again, ``make coverage`` also runs every top-level test
whose group or configuration has no test in the list, and says so, so that a
new group is measured from its first run.

The top-level testbench under Verilator
---------------------------------------

Verilator 5.052 inlines every task and function of a module into the process
that calls it. It keeps a separate function only for DPI imports, class
methods, constructors, recursive functions and tasks marked with its
``no_inline_task`` comment. A task that is not inlined must not read or write
a variable outside itself, and every test task drives the testbench's own
signals, so we found no way to keep the tests out of line:

* ``no_inline -task`` in a configuration file is refused as unsupported.
* ``-fno-inline-funcs`` stops all inlining, and then every test task is
  refused with an ``IMPURE`` error. With that error waived the whole
  testbench verilated in 17 s into 22 MB of C++, but Verilator warns that it
  may then order such tasks wrongly against the logic, so we do not use it.
* A public task is still inlined at its internal calls.
* Automatic and static tasks are inlined alike.

A process that waits on time or events becomes one C++ coroutine, and
``--output-split-cfuncs`` cannot split a coroutine. When ``tb_top`` called
every test from one ``initial`` block, that block became a single function of
853,000 lines in a 61 MB file. Every branch of a ``fork`` becomes a coroutine
of its own, so each dispatcher runs its test as ``fork test_x(); join``,
which behaves as a plain call. Each test is then one function. The
dispatchers themselves wait in processes of their own, one per group, for
the start of the test. When they were called in turn from one ``initial``
block, a model of every group took more than 15 minutes of processor time
to verilate, against 22 s for one group and 64 s for four. With one process
per group, the model of all 16 groups verilated in 275 s of processor time
into 149 MB of C++ (by hand, with the options of ``make coverage``).

The table gives the verilation of one model. The first three rows were
verilated by hand with the options of ``make coverage``, and the rest come
from the ``verilate_time.txt`` files of ``make coverage``.

=================================  ==========  ========  =====  =============
build                              processor   peak      C++    largest
                                   time        memory           function
=================================  ==========  ========  =====  =============
all tests in one process           121 s       830 MB    97 MB  853,000 lines
one process per test, every group  138 s       750 MB    91 MB  51,700 lines
``-fno-inline-funcs``, refused     17 s        190 MB    22 MB  6,200 lines
group ``session``                  20 s        200 MB    22 MB  10,600 lines
group ``host``                     30 s        290 MB    34 MB  30,500 lines
group ``instr``                    31 s        290 MB    34 MB  51,500 lines
group ``protocol``                 34 s        310 MB    36 MB  26,200 lines
=================================  ==========  ========  =====  =============

gcc took 82 s of processor time for one 2.1 MB file of test coroutines at
``-O1`` and 18 s at ``-O0``. Compiled at ``-O0``, each of the eleven group
models whose compile ran whole in ``make coverage`` took 330 s to 480 s of
processor time and 390 MB to 760 MB of memory at its peak (5.5 to 10.5
minutes of wall time with three jobs on the loaded machine). The twelve models take
about 75 minutes of processor time to compile and 5 to verilate. The single
model of the whole testbench had not compiled after more than 20 minutes of
processor time and 7 GB of memory.
That was before the dispatchers had processes of their own. The model of
all 16 groups now compiles in 1,403 s of processor time and 1.4 GB of memory
at its peak, and the two models of the builds without speculation or
instrumentation in about 330 s and 440 s of wall time each, all measured by
``make coverage`` within ``taskset -c 0,1 bash .ci/run``.

Now that a model holds only the tests of its run, the model of the 25 chosen
tests of the default build holds 78.2 MB of C++ in 271 files, against
154.4 MB in 394 files for every test (see Run time).

What is counted
---------------

Points from every instance and parameter set of one source location are
merged into one point.

============  =================================================================
figure        counted points
============  =================================================================
lines         every source line that carries a statement point. A line is
              covered when each of its points was reached at least once.
branches      every arm of an ``if``, every ``case`` item including
              ``default``, the implicit ``else`` of an ``if`` without one, and
              both arms of a ``?:``
============  =================================================================

Exclusions
----------

Each line of ``dv/coverage/exclusions`` holds a file pattern, a line selector
and the reason. The selector is ``all``, a line or a range (``11-35``), or a
regular expression between slashes that is matched against the source text. A
point is excluded when any line of its statement matches.

Two reasons are accepted: the code cannot be reached by design (such as the
``default`` arm of a full ``case``, or a constant function that runs during
elaboration only), and the simulation models of the RAM macros. Code that no
test reaches yet is never excluded. An exclusion that no longer matches any
point is reported, and a line range must be checked again whenever its file
changes. A branch that no build can reach is removed from the RTL instead of
excluded.

=====================================  ==========================================================
code                                   reason
=====================================  ==========================================================
``rtl/common/macro_models/*.v``        simulation models of the PDK's RAM macros, which the
                                       layout replaces with the macros themselves
``mst_csum_csa.v``, lines 11 to 35     constant functions that size the carry-save tree, run
                                       during elaboration only
``mst_dec_fmt.v``, lines 40 to 60      constant function that builds the ``WEIGHTS`` table, run
                                       during elaboration only
=====================================  ==========================================================

Results
-------

``make coverage`` in ``.ci/run`` on ``1f829a5`` ran on an otherwise idle
machine with eight jobs, and again under ``taskset -c 0,1`` with two.
``make coverage-full`` on ``1f829a5`` and the runs on older commits but
``aabf419`` were run with five or six jobs on the shared machine, with
other work running beside them.

======================  ===========  =====  =========  ======================  ======================  ============
target                  commit       unit   top-level  lines                   branches                cover points
                                     tests  tests
======================  ===========  =====  =========  ======================  ======================  ============
``make coverage``       ``1f829a5``  153    28         99.1% (5,819 of 5,873)  98.0% (2,888 of 2,947)  82 of 82
``make coverage-full``  ``1f829a5``  153    80         99.1% (5,819 of 5,873)  98.0% (2,888 of 2,947)  82 of 82
``make coverage``       ``aabf419``  153    28         99.1% (5,819 of 5,873)  98.0% (2,888 of 2,947)  82 of 82
``make coverage-full``  ``d5cfffb``  153    78         99.0% (5,800 of 5,859)  97.9% (2,870 of 2,932)  82 of 82
``make coverage``       ``3a415e8``  153    28         99.0% (5,800 of 5,859)  97.9% (2,870 of 2,932)  82 of 82
======================  ===========  =====  =========  ======================  ======================  ============

On ``1f829a5`` every one of the 233 test targets of ``make coverage-full``
passed under Verilator, and ``select.py --check`` found that the 28 chosen
tests, with the unit tests, reach every one of the 3,480 points of that
run, 100 of which only top-level tests reach. The list written on
``d5cfffb`` therefore still holds. The register port tests added since then
(``test-top-regs-rst-core`` and ``test-top-regs-rst-bus``) reach no point
that the chosen tests and the unit tests miss. The run took 3,158 s with
five jobs beside other work, and the chosen tests ran for 1,490 s of it.

The run on ``aabf419`` holds the register port's change across ``rst``,
whose lines and branches the unit test of the register front end reaches,
and the campaign slice with an abort placed in each phase. Every one of its
181 test targets passed, ``test-top-campaign-short`` included, and 37 points
were excluded. In the two runs on the older commits every test passed but
``test-top-campaign-short``, which then failed its reach check.

* ``make coverage`` on ``1f829a5`` took 862 s from a clean folder on 8
  cores and 2,547 s on 2 (see Run time).
* ``make coverage`` on ``aabf419`` took 1,512 s from a clean folder, within
  a ``.ci/run`` of 1,925 s.
* ``make coverage-full`` on ``d5cfffb`` took 1,897 s and 10,614 s of
  processor time. Two earlier starts of the same run had been stopped, and
  the models that they had compiled were reused, so this is not the time of
  a run from a clean folder.
* ``make coverage`` on ``3a415e8`` ran in the same folder, so every unit
  model was reused and only the top-level models were verilated and compiled
  again. It took 741 s and 3,573 s of processor time.

Cover points
------------

Two bins were once reached by no test, ``order_cg.mode_code.auto_1_x_session_reset``
(a session reset of a speculative order) and ``status_cg.rejection.no_blocks``.
``test-top-spec-session-reset`` resets a session while a speculative order
is on the wire and while one waits, and ``test-top-order-reserve-full`` runs
the order reserve dry, to reach them. The cover points of every test are
part of the choice of top-level tests like the RTL points, so a bin that
only one test reaches keeps that test in ``make coverage``.

Run time
--------

The table gives the processor time (user and system) of the builds of the
coverage stage and the summed wall time of its tests, each measured by the
target named in its row.

=============================================  ==========  ================================
part                                           processor   measured by
                                               time
=============================================  ==========  ================================
verilation, top-level model of every test      470 s       ``make coverage-full``
verilation, top-level model of the chosen      88 s        ``make coverage``
tests
compile, top-level model of every test         2,028 s     ``make coverage-full``
(154.4 MB of C++, 394 files)
compile, top-level model of the 25 chosen      955 s       ``make coverage``
tests of the default build (78.2 MB, 271
files)
compile, model without instrumentation         439 s       ``make coverage``
(2 tests)
compile, unit model of the TCP engine          5,227 s     ``make coverage-full``, part of
(106 MB, 497 files)                            or more     it compiled by an earlier start
wall time of the 153 unit tests                1,361 s     ``make coverage-full``
wall time of the 28 chosen tests               940 s       ``make coverage-full``
=============================================  ==========  ================================

The model of all tests was compiled at ``-O0`` in 1,403 s of processor time
within ``taskset -c 0,1 bash .ci/run`` on ``8f3aaae``. The shorter compile of
the chosen tests pays for ``-O1``, under which the top-level tests run several
times faster.

In ``.ci/run`` on ``aabf419``, from a clean folder, the 40 models of
``make coverage`` took 6,517 s of user time to compile (``models_time.txt``),
the top-level model of the default build 992 s of it and the TCP engine's
unit model 787 s. Of the other unit models the retransmit buffer's took
433 s, the receive parser's 327 s and the register front end's 306 s, while
their tests ran for a few seconds. The tests ran for 2,450 s, 1,515 s of it
in the unit tests. The whole run took 12,660 s of processor time, too much
for CI on 2 cores.

The compile rules above (``-O1`` for small unit models, the slow
precompiled header for the ``-O0`` files, larger files for unit models and
shared run-time objects) cut this. In ``.ci/run`` on ``1f829a5`` on 8 cores
the 40 models took 3,411 s of user time and 364 s of system time to
compile. Of user and system time together, the default build's top-level
model took 830 s, the TCP engine's
unit model 428 s, the top-level models without speculation and without
instrumentation 379 s and 375 s, and no other model more than 135 s.
Verilation took 317 s. The tests ran for 1,319 s, 480 s of it in the 153 unit
tests, 839 s in the 28 top-level tests and 443 s of that in the campaign
slice. The stage took 862 s of wall time. Under ``taskset -c 0,1`` on the
same commit it took 2,547 s, in which the models took 3,084 s of user time
and 339 s of system time to compile and the tests ran for 1,170 s. The
whole of ``.ci/run`` then took 3,564 s (59.4 minutes) on 2 cores, within 90
minutes, and 1,271 s (21.2 minutes) on 8.
