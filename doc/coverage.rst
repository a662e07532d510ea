Coverage
========

Line and branch coverage of the RTL is measured with Verilator, because the
simulator used for the test targets does not record it. ``make coverage`` runs
every unit and top-level test target under Verilator, merges the results,
reports the test plan's cover points bin by bin, and fails when the lines or
the branches of ``rtl/`` fall below 90% after the exclusions listed in
``dv/coverage/exclusions``, or when a cover point is never hit. CI runs it.

How it runs
-----------

The test targets are taken from ``UNIT_TESTS`` and ``TOP_TESTS``, which the
``test.mk`` files under ``dv/unit`` and ``dv/tests/tests.mk`` fill in. A new
testbench or test is measured as soon as its own make file lists it, and
nothing in ``dv/coverage`` names a test.

With ``COVERAGE=1`` the two simulation macros that every test target calls are
redefined, so the same target builds its testbench with Verilator and runs it
with the same top module, file list, seed and plusargs. A single test can be
measured this way, for example ``make COVERAGE=1 test-rx_parser``.

* Each unit testbench is built once per set of defines under
  ``build/coverage/<unit>/<top>/`` and shared by the tests that use it.
* The top-level testbench is built once per set of defines, under
  ``build/coverage/tb/tb_top-<group>-<hash>/``. The group of a test is the
  dispatcher in ``dv/tests`` whose case names it. Before it builds anything,
  ``make coverage`` collects the groups of every test of each set of defines
  in ``bundles.txt``, and the model of that set holds those groups only
  (``TB_GROUPS`` and one ``TB_GROUP_<group>`` define each). The default
  build holds all 16 groups, and the builds without speculation or
  instrumentation hold the groups of their own few tests, so the top level
  takes three models. A test run on its own with ``COVERAGE=1`` builds a
  model of its own group, unless a full run has left ``bundles.txt``.
* The simulator used by ``make test`` keeps each compiled testbench in
  ``build/sim_cache`` and checks its sources before it reuses one, so the
  tests of one testbench and set of defines compile it once.
* ``make coverage`` verilates every distinct model first, then compiles all of
  them under one make, the largest first, and runs the tests under the same
  make, each after its own model, so compile jobs and test runs share the
  cores (``COV_JOBS``, the core count by default). Make comes back to the
  tests once it has started every model. Each test runs in its own folder.
* The build uses ``--timing --assert --coverage-line --coverage-user``.
  Toggle coverage is off. The C++ of the unit testbenches is compiled at
  ``-O1`` and that of the top-level models at ``-O0`` (``COV_OPT`` overrides
  both). The code that runs once at start (the ``__Slow`` files) is compiled
  at ``-O0``, and so is every file that defines a coroutine, without the
  precompiled header, which gcc refuses under other options.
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
``build/coverage/``.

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

In ``.ci/run`` on ``8acd0cb``, ``make coverage`` built 40 models and ran the
231 test targets in 3,047 s on 8 cores. 230 passed, and
``test-top-campaign-short`` failed a reach check, so it wrote no coverage.
Since then the slice places an abort in every phase of a frame on purpose
(test plan, Campaign). The merged figures of ``rtl/``, after the 37
exclusions, are 99.0% of lines (5,800 of 5,859) and 97.9% of branches (2,870
of 2,932), with 82 of 82 cover points hit. The runs below were made on older
RTL.

Before that, no single ``make coverage`` over the 110 test targets of the
time had completed. The machine was shared with other work throughout, so
each run used three jobs.

* The first run, over every test, was stopped after 45 minutes with 13 of its
  46 models built, to leave time for the rest. It gave the compile figures
  above.
* ``make coverage COV_TESTS='$(TOP_TESTS)'`` ran the 66 top-level targets in
  1,283 s, with 11 of its 14 models already built. 53 passed and 13 failed
  under Verilator (see the known issues). A failed test writes no coverage.
* ``make coverage COV_TESTS='$(UNIT_TESTS)'`` ran the 49 unit targets in
  1,156 s, with 2 of its 33 models already built. Two known failures, no
  other.
* The two merged files were then merged with ``verilator_coverage`` and read
  with ``dv/coverage/summary.py`` and ``points.py``, as ``make coverage``
  does.

=============  ====================  ====================  ====================
unit           lines, all tests      branches, all tests   lines and branches,
                                                           top-level tests
=============  ====================  ====================  ====================
checksum       94.6% (53/56)         100.0% (14/14)        94.5%, 100.0%
common         100.0% (153/153)      100.0% (95/95)        100.0%, 100.0%
host           99.2% (499/503)       96.2% (302/314)       96.0%, 91.1%
instr          99.0% (379/383)       98.5% (191/194)       96.6%, 95.4%
mac            100.0% (331/331)      99.1% (116/117)       100.0%, 97.4%
order          100.0% (302/302)      98.4% (123/125)       95.4%, 94.4%
patcher        98.1% (365/372)       99.5% (183/184)       97.6%, 97.8%
rtx            95.9% (1286/1341)     95.2% (611/642)       94.0%, 91.9%
rx             99.5% (639/642)       99.3% (300/302)       97.5%, 96.7%
session        100.0% (199/199)      100.0% (112/112)      100.0%, 97.3%
tcp            98.1% (686/699)       94.0% (331/352)       89.3%, 82.7%
template       95.9% (393/410)       94.6% (194/205)       81.5%, 78.0%
top            100.0% (5/5)          100.0% (5/5)          100.0%, 100.0%
all of rtl/    98.0% (5290/5396)     96.8% (2577/2661)     94.3%, 91.5%
=============  ====================  ====================  ====================

The unit tests alone gave 96.2% of lines and 94.4% of branches.

Complete run
------------

The first complete ``make coverage``, in a run of ``.ci/run`` on a clean
clone (commit ``154b4cb``), ran every unit and top-level test. It gave 97.8%
of lines (5,491 of 5,613) and 96.5% of branches (2,708 of 2,807) of
``rtl/``, with 37 points excluded, and hit 80 of the 80 cover points. One
test failed there, ``test-tcp_engine``, which passed in the simulator. Its
stopped run wrote no coverage, so the ``tcp`` folder shows 91.6% of lines and
87.1% of branches in that run. The step took 2,960 s on eight jobs. The
figures below are from the two halves run before, which included the
engine's unit test.

The engine's test had lost two receive summaries to the Verilator fault
described above, in two loops of its receive window tests. With those loops
changed, ``make coverage COV_TESTS=test-tcp_engine`` passes the test and
gives the ``tcp`` folder 98.0% of lines (783 of 799) and 93.2% of branches
(399 of 428) from this test alone. That run holds none of the test plan's
cover points, so the target ends with an error although no test failed. The
complete run has not been repeated since.

Cover points
------------

The top-level run recorded every bin of the three cover groups, and 67 of
the 74 were hit. The seven bins below were missed. The 13 tests that then
failed under Verilator hold every order of a session with timestamps, so no
such order was counted, which explains the five bins of the first two lines.

* ``order_cg.timestamps.auto_1``
* ``order_cg.lane_options`` with timestamps, all four lane and VLAN bins
* ``order_cg.mode_code.auto_1_x_session_reset`` (a session reset of a
  speculative order)
* ``status_cg.rejection.no_blocks``

The four cover properties of the unit checkers were all hit, so 71 of the 78
cover points were hit over all tests.

The last two bins had no known cause, so we added a test for each.
``test-top-spec-session-reset`` resets a session while a speculative order
is on the wire and while one waits, and ``test-top-order-reserve-full``
runs the order reserve dry. Each was run alone under Verilator
(``make COVERAGE=1 test-top-spec-session-reset`` and
``make COVERAGE=1 test-top-order-reserve-full``), and ``points.py`` on the
two coverage files, merged with ``verilator_coverage``, gave these hits.

=============================================  =====  =================================
bin                                            hits   test
=============================================  =====  =================================
``order_cg.mode_code.auto_1_x_session_reset``  3      ``test-top-spec-session-reset``
``status_cg.rejection.no_blocks``              3      ``test-top-order-reserve-full``
=============================================  =====  =================================

Since the peer was fixed, the 13 tests pass under Verilator. Each was run on
its own with ``make COVERAGE=1 test-top-<name>``, and together they hit the
five bins of the first two lines. Neither these nor the two tests above have been part of a run over all
tests, so the figures above do not include them.

What was not run
----------------

* The tables below come from the two halves, merged by hand, before the 13
  top-level tests ran under Verilator. The complete run above includes them.

Run time
--------

The complete run took 2,960 s on eight jobs. Earlier, its two halves took 1,283 s and
1,156 s with three jobs on the loaded machine, most models of the top-level
half already built. From these runs we expect about 30 minutes on an idle
8-core machine. The twelve top-level models take
about 80 minutes of processor time to verilate and compile, or 10 minutes on
eight cores. The top-level tests took 52 minutes of processor time, 7 minutes
on eight cores, but the longest one alone (``test-top-release-lookup``) ran
for nearly 10 minutes on the loaded machine. The unit half took 1,156 s on three jobs. CI runs the proofs beside coverage on two of the eight
cores, so the coverage step will take longer there, and CI as a whole will
exceed its 30-minute aim.
