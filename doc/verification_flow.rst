Verification flow
=================

Every cocotb test module runs through one runner, ``dv/run_tests.py``, which
``make test`` and ``make coverage`` call. The runner reads the test list,
has a simulator hook build each distinct design once and run each module on
it, reads the cocotb results and prints one line per test. The hooks and the
simulators' own options are kept in ``tools/``, so the runner names no
simulator.

Test list
---------

The list is ``dv/tests/tests.toml``. Each ``[[job]]`` entry runs one test
module against one design:

.. code-block:: toml

   [[job]]
   module = "test_reset_idle"
   build = "2h"
   timeout = 120

=====================  ============================================================
Field                  Meaning
=====================  ============================================================
``module``             cocotb test module, found in ``dv/tests`` or beside ``files``
``build``              ``1h`` or ``2h``, the design list ``rtl/ak_dcoh_<build>.f``
                       followed by ``rtl/sim.f``
``files``              file list of a unit bench, used instead of ``build``
                       (for example ``dv/unit/tracker/files.f``)
``toplevel``           HDL top. Defaults to ``ak_dcoh_1h`` or ``ak_dcoh_2h`` for a
                       build and is required with ``files``
``name``               label in test ids. Defaults to the build, or to the folder
                       of ``files``
``parameters``         top-level parameter overrides, such as ``{ TRACKERS = 64 }``
``defines``            macro definitions, such as ``{ AK_SMALL_FILTER = 1 }``
``environment``        variables for the test alone, such as
                       ``{ BIAS_GROUP = "flip" }``. They do not change the build
``timeout``            wall-clock seconds for the module run (default 300)
``random_start``       module whose instances start from random values (unit jobs)
``coverage``           ``false`` to leave the job out of ``make coverage`` (see
                       Coverage)
``full_size_tests``    tests of the module that ``make coverage`` leaves out,
                       because they need the full size
=====================  ============================================================

A module and name pair must be unique. The same module can run on both builds
or with other parameters by adding an entry with another ``name``. Jobs with
the same files, top, parameters and defines share one build, so a choice that
only the test needs goes in ``environment``. File lists take paths relative
to the repository root, nested lists with ``-f``, and ``+incdir+``, ``-I``,
``+define+`` and ``-D``. Paths inside a list read with ``-F`` are relative to
that list instead. ``dv/`` and ``dv/tests/`` are on ``PYTHONPATH``, so the
packages in ``dv/env`` and ``dv/model`` can be imported by any bench.

To add a test, we write ``test_<name>.py`` with one ``@pyuvm.test()`` class
per test, derived from ``DcohBaseTest`` as the test plan describes, and add a
``[[job]]`` entry. The class name is the test name. A new test in a module that
already has an entry needs no change to the list, because every test class in
the module runs.

Running
-------

===================================  ==============================================
Command                              Effect
===================================  ==============================================
``make test``                        every job, one per core, seed 1
``make test SEED=7``                 the same with another seed
``make test JOBS=4``                 four module runs at a time
``make test TESTS=test_x``           every job of module ``test_x``
``make test TESTS='test_x[2h]'``     the 2H job of ``test_x`` only
``make test TESTS=test_x.test_y``    one test function, on every build of the module
``make test BACKEND=verilator``      the same tests on Verilator
``make coverage``                    every job on Verilator with coverage (below)
===================================  ==============================================

``TESTS`` takes several names separated by spaces or commas, for
``make coverage`` as well. Each module run has a folder
``build/test/<name>/<module>/`` (``build/test-verilator/`` and
``build/coverage/`` for the others) holding the flattened file list,
``sim.log`` and ``results.xml``. Builds are kept in ``builds/`` beside them,
one folder per design with its ``build.log``.

The seed is given to cocotb (``COCOTB_RANDOM_SEED``) and to the simulator. A
failing module is run again with the same ``SEED`` and the module named in
``TESTS``.

Top-level jobs start every register of the design from a value drawn from the
seed instead of X, so the tests see the state that real flops have before
their first reset edge. A unit job can ask for the same with
``random_start``. On Verilator every register and memory starts that way.

The top-level benches write reset low and the clock low at once when they are
built, before the simulator's first evaluation, and the clock's first rising
edge comes half a period later. Verilator gives each port copy of a signal its
own start value, so a clock that started high, or a reset driven after the
first evaluation, would give some instances a rising edge that reset never
reached.

The runner starts the jobs longest first, by the times of the last run in the
same folder (``summary.json``) or else by their time-outs, so that the pool
drains evenly. A build has its own time-out of 30 minutes
(``--build-timeout``), and the job time-out covers the simulation alone.
``BUILD_THREADS`` (default 2) sets the compile processes of one build.

Results
-------

A test is reported with the id ``module.test[name]``, as ``PASS``, ``FAIL``
with the first line of its failure, or ``XFAIL`` when it is a known issue.
Each module run also prints a ``TIME`` line with its wall-clock and CPU
seconds, and each build a ``BUILD`` line. The last line is
``N passed, N failed``, where failed counts only failures that are not known
issues. Known issues that failed are listed on the line above it. The counts
and the times go to ``summary.json`` in the run's folder.

Nothing passes by default. These all fail:

- a module run that exceeds its time-out, which is then stopped with all its
  processes (an interrupted runner stops them too);
- a build that fails or exceeds its time-out, for every job of that design;
- a missing or unreadable results file, or one that holds no test;
- a skipped test;
- a simulator exit status other than 0, which is how a failed concurrent
  assertion or ``$error`` in a bound checker shows. Every test of that module
  run is failed, because the simulator does not say which test was running;
- a run that selects no test.

Known issues
------------

The runner reads the section headed "Known issues" in ``README.md``. Each
bullet line there starts with a test id in backquotes, then a colon and the
reason:

.. code-block:: markdown

   - `test_flip.test_flip_races_eviction`: eviction merge not built yet

A failing test that is listed is reported as ``XFAIL`` and does not fail the
run. An unlisted failure does. The id may carry ``[name]`` to match one job
only. Without it, it matches the test on every build. A bare module name
matches every test of that module, and also a module run that failed as a
whole (time-out, no results). A listed test that passes is printed with a
note, so that the line can be removed.

Coverage
--------

``make coverage`` runs every job on Verilator with line, branch and cover
point counting, merges the counts of all jobs and checks them. The tops are
built with 64 trackers and 512 filter sets (``COVERAGE_SIZES``), because the
reduced sizes have the same lines and branches and build in a fraction of the
time. A job that sets a size itself keeps it, and unit benches keep their
own parameters.

Every top-level module runs in the coverage run as well as in ``make test``,
so that each is seen at both sizes. A job can stay out of it, or name tests
in ``full_size_tests`` that stay out, only where the figure it checks needs
the full size or where it would repeat another job, and the test list gives
that reason beside the entry. The
runner prints a ``LEFT`` line for each. These are left out:

- Rates against the requirement figures, which need 256 trackers in flight
  to cover the memory latency: every test of ``test_throughput``, the rate
  groups of ``test_page_bias``, ``test_gap_lane_rate``, the rate tests of
  ``test_two_host`` and ``test_accel_port``, and the silent holder test of
  ``test_isolation``, whose private read and write mixes must keep 0.9
  messages per cycle on each port. At 64 trackers the read and write mix ran
  at 0.684 messages per cycle and random-line atomics at 0.372 per cycle,
  against 0.9 and 0.98. The silent holder test is registered at 256 trackers
  and 4,096 sets alone.
- ``test_isolation[2h-trackers64]``, which sets only its tracker count and so
  would repeat ``test_isolation[2h]`` at 64 trackers and 512 sets. In
  ``make test`` it runs the tests of ``test_isolation[2h]`` but the silent
  holder at 64 trackers and 4,096 sets.
- The full-size unit jobs ``test_tracker[tracker-256]`` and
  ``test_filter[filter-4096]``, whose lines and branches are those of their
  reduced jobs.

The 64-set jobs of ``test_capacity`` and ``test_isolation`` keep their 64
sets and run at 64 trackers, on two more top builds. Their footprints are
sized to the 64-set filter, and the tests hold at most 64 requests in
flight. A test that fails at the reduced size is not left out.

Lines and branches are counted over the design files of ``rtl/``. The
checkers (``*_chk.sv``), the bind files (``*_bind.sv``) and the RAM macro
models in ``rtl/macros`` are left out, and so is everything under ``dv/``.
Each figure must reach 90% (``COVERAGE_MIN``) over all design files. A line
can be excluded only by a row of ``dv/coverage_exclusions.tsv`` that gives the
file, the line and the reason, separated by tabs. There is no exclusion yet.

The cover points are the covergroups of the test plan (Cover points in the
test plan), bound into the coverage builds from ``dv/cover``, and the points
that the testbench samples with cocotb-coverage. Each top-level module run
exports its sampled bins to ``coverage.xml`` beside its results when cocotb
shuts down, after the last test and also after a failing one. The report
merges the exports of every top-level job of the run with cocotb-coverage's
own merge into ``sampled.xml`` and prints the bins hit of each point. It
fails on any of these:

- line or branch coverage below the minimum;
- a design file of either top that has no coverage data;
- an exclusion row without a file, line or reason, or naming a missing file;
- a line of the coverage data that cannot be read;
- a cover point bin of the test plan that was never hit, a cover point of the
  test plan that is not in the data, or a bin in the data that the test plan
  does not name;
- a sampled bin that was never hit and that the test plan does not list as
  unreachable with its reason, a listed bin that was hit, or a listed bin
  that is not in the data;
- a missing or unreadable export of a top-level job that ran;
- a missing coverage file, test plan or exclusion list.

It prints the lines and branches per unit (the folder under ``rtl/``), the
bins hit per cover point, and the bins hit per sampled point with the
figure over all of them. Each run first drops the counts of earlier runs, so
a run with ``TESTS`` gives the figures of those jobs alone. Builds are kept.

The figures below are the merged counts of the 48 jobs of one
``make coverage`` run with ``JOBS=4``, made alone on six cores of a shared
machine and not inside ``.ci/run``. All 90 bins of the test plan's
covergroups were hit, and no line is excluded. Of the 138 sampled bins, 136
were hit (98.6%). The two never hit, ``r_stall`` and ``b_stall`` of
``top.stress.kind``, are sampled by no test, so that run failed on them. It
also failed on ten tests that fail at the reduced size (Known issues in the
README).

================  ============  ======  ============  ======
Unit (``rtl/``)   Lines                 Branches
================  ============  ======  ============  ======
accel             485 of 493    98.4%   477 of 477    100.0%
amo               283 of 283    100.0%  341 of 341    100.0%
bias              987 of 988    99.9%   1157 of 1161  99.7%
buffer            47 of 47      100.0%  58 of 59      98.3%
common            87 of 176     49.4%   100 of 104    96.2%
core              16 of 16      100.0%  17 of 17      100.0%
egress            84 of 84      100.0%  112 of 112    100.0%
filter            379 of 393    96.4%   421 of 428    98.4%
ingress           310 of 310    100.0%  347 of 350    99.1%
mem               227 of 227    100.0%  281 of 281    100.0%
pkg               2 of 2        100.0%  0 of 0
regs              199 of 199    100.0%  229 of 230    99.6%
snoop             405 of 407    99.5%   473 of 478    99.0%
tracker           2023 of 2032  99.6%   2317 of 2340  99.0%
all design files  5534 of 5657  97.8%   6330 of 6378  99.2%
================  ============  ======  ============  ======

The lines of ``rtl/common`` that are never reached are the functions of
``ak_ram_pkg.sv`` and ``ak_secded_pkg.sv`` that only compute parameters,
which Verilator counts as lines but runs at elaboration.

``make coverage`` also fails when a test fails, as ``make test`` does.

Continuous integration
----------------------

``.ci/run`` installs the system packages it needs, creates a virtual
environment in ``build/venv`` from ``dv/requirements.txt``, and runs
``make lint``, ``make elab``, ``make unit-sv``, ``make test``,
``make coverage``, ``make mutants`` and ``make formal``. Each make target
counts as one check, and each cocotb test of ``make test`` as one more. The
script ends with one line ``N passed, N failed`` and exits non-zero on any
failure that is not a known issue. The lint, synthesis lint, the
SystemVerilog benches and the coverage run start in the background, and the
tests, the mutants and then the proofs run in the foreground. The proofs
come last because beside both simulation pools the tracker tasks ran past
their 900 s limit. The tests and the coverage run have up to one module run
a core each, as far as memory allows (2 GiB a job), so a job may get half a
core while both pools run. The Makefile's default ``JOBS`` follows the same
rule (one job a core, ``JOB_MIB`` of available memory each) for
``make test``, ``make mutants`` and ``make formal`` run by hand. ``.ci/run``
prints the time of every step and of the whole run, and the runner prints
the peak memory of every build and job. CI therefore passes
``TIMEOUT_SCALE=2``, which doubles the wall-clock time-out of every job of
both pools.

The whole run fits the 120 minutes that CI is given on six cores (59
minutes) but not on two (181 minutes). ``.ci/run`` reads the core count,
and below six cores it leaves out ``make coverage`` and ``make mutants``.
A two-core CI therefore runs ``make lint``, ``make elab``, ``make unit-sv``,
every test of ``make test`` at full size and ``make formal``, which took 62
minutes on two cores (Where the time goes). The reduced-size run and the
mutants are left out there, so a two-core run does not check them. Each target left out is printed above
the final line, as in
``make mutants not run: 2 cores, the whole run needs 6 or more``, and is
counted neither as passed nor as failed. No count between two and six cores
was timed, so six is the smallest count known to fit.


Where the time goes
-------------------

Most of the test CPU is the simulator evaluating the design. A profile of
``test_atomics``, the rate tests of ``test_two_host`` and ``test_accel_port``
and ``test_tracker[tracker-256]`` put 82 to 86% of it in the simulator and 12
to 17% in the testbench's Python. Elaboration costs 5 to 6 CPU-seconds a job
at full size, and reset with the wait for ``INIT_DONE`` about 565 cycles a
test, 2 to 11% of a slow job's cycles. The rest of the cycles carry traffic
or lie in the fixed windows of the rate tests, and we found no wait or drain
that checks nothing. With no traffic the full-size design costs 1.15 to
1.3 ms a cycle and the reduced size 0.58 ms, the same in a bench without
cocotb. The cost grows mostly with the tracker size, through the
combinational loops over every entry (the line CAM's compare and encode, and
the per-entry loops of the coherence, writeback and bias blocks), which
re-evaluate whenever one entry changes. The RAM macro models cost under
0.2%. Reading and driving signals through cocotb's value objects was about
40% of the Python time, so the testbench now uses the simulator objects
directly and toggles its clocks in the simulator interface. Side by side,
one job each on the 8-core machine, that took 2 to 5% off each slow job
(``test_two_host[2h]`` from 339 to 324 CPU-seconds, ``test_throughput[1h]``
from 211 to 200, ``test_accel_port[1h]`` from 217 to 207) with the same
results and rates.

Every step was timed in two runs of ``.ci/run`` with an empty ``HOME`` from
fresh clones, side by side on the 8-core machine. The two-core run had cores
0 and 1 (``taskset -c 0,1``, 2 + 2 jobs) and ran the commit before the write
side's k-induction proof and the last tracker changes. The other run had the
remaining six cores (``taskset -c 2-7``, 6 + 5 jobs) and ran the final RTL.
No run on all eight cores alone was made. Times are wall-clock seconds, with
the CPU seconds of builds and jobs after the slash, as ``.ci/run`` and the
runner print them.

=========================================  ================  ================
Step                                       6 cores (2 to 7)  2 cores (0 and 1)
=========================================  ================  ================
Set-up (packages, virtual environment)     23                33
``make lint``, in the background           239               378
``make elab``, in the background           22                26
``make unit-sv``, in the background        3                 5
``make coverage``, in the background       1,660             4,291
``make test``                              1,802             5,846
``make mutants``                           791               3,676 (failed)
``make formal``                            921               1,314
Whole run                                  3,537             10,869
=========================================  ================  ================

The six-core run ended with ``322 passed, 0 failed``. The two-core run ended
with ``321 passed, 1 failed``, the failure being mutant m05 below. On two
cores the whole run took 181 minutes, and ``make test`` with the coverage
run beside it already took 98 minutes, so keeping every test and check
there needs the tests themselves to use less CPU. On six cores it took 59
minutes, against the 30 aimed at on 8.

The proofs ran as follows (seconds, ``make formal``):

=======================  ========  ========
Task                     6 cores   2 cores
=======================  ========  ========
filter ``exclusive``     5         3
mem ``ahead``            6         126
egress                   15        20
tracker ``entries``      174       165
tracker ``order``        185       204
tracker ``response``     201       214
tracker ``cover``        198       202
tracker ``drain``        915       979
=======================  ========  ========

The write side's 126 s on two cores is the old ``abc pdr`` harness.

In the two-core run the bound proof of mutant m05 still used the ``abc pdr``
harness and was stopped after 53 minutes, so that run's mutant step
failed and its time holds those 53 minutes. With the k-induction harness the
same proof takes 6 s. The run's ``make formal`` also ran the old harness.

The two-core subset was timed in one more run of ``.ci/run`` from a fresh
clone with an empty ``HOME``, on cores 0 and 1 (``taskset -c 0,1``) of the
shared machine at a load average of 11 to 21. It ended with
``320 passed, 0 failed`` and one expected failure, and listed
``make coverage`` and ``make mutants`` as not run.

==========================  ========
Step                        2 cores
==========================  ========
Set-up                      24
``make lint``               157
``make elab``               17
``make unit-sv``            3
``make test``               2,797
``make formal``             903
Whole run                   3,724
==========================  ========

The jobs of ``make test`` used 4,189 s of CPU there, against 7,132 s in the
earlier two-core run, and the tracker's ``drain`` proof took 704 s. The
coverage run, left out there, used 4,127 s of CPU in builds and jobs in the
run below, so on two cores it would add about 35 minutes.

In the first two runs the coverage builds shared one build per design, at 64
trackers and 512 filter sets. The coverage run now also builds both tops
with 64 filter sets for the 64-set jobs. In the ``make coverage`` run of the
figures under Coverage (``JOBS=4``, ``taskset -c 2-7`` beside other work at a
load average of about 20) the four top builds took 463 to 593 s (387 to
429 s CPU), and the whole target took 1,581 s. Peak memory is the resident
size of the largest process of the build (Verilator or one of its two
compiler processes).

==============  ===========  ===========  ========
Coverage build  6 cores      2 cores      Peak MiB
==============  ===========  ===========  ========
``ak_dcoh_1h``  1,077 / 627  1,194 / 652  668
``ak_dcoh_2h``  1,137 / 670  995 / 710    680
``tb_accel``    176 / 104    216 / 107    371
``tb_accel``    190 / 105    223 / 111    370
``tb_amo``      101 / 53     121 / 53     370
``tb_bias``     150 / 87     181 / 89     370
``tb_filter``   204 / 122    269 / 134    371
``tb_filter``   253 / 152    280 / 139    370
``tb_snoop``    176 / 104    299 / 136    370
``tb_snoop``    201 / 116    314 / 144    371
``tb_tracker``  452 / 254    497 / 233    598
==============  ===========  ===========  ========

The jobs follow, slowest first on two cores. "Main" is ``make test`` and
"cov" is ``make coverage``. Peak memory is the largest resident size of a
job's processes in the six-core run. Every full-size module run stayed
under 810 MiB, so the 2 GiB a job that ``.ci/run`` and the Makefile allow
leaves room for a coverage build's two compiler processes.

==================================  =============  =============  ============  ============  ========
Job                                 Main, 6 cores  Main, 2 cores  Cov, 6 cores  Cov, 2 cores  Peak MiB
==================================  =============  =============  ============  ============  ========
``test_two_host[2h]``               731 / 423      1,047 / 445    left out      left out      771
``test_throughput[1h]``             431 / 269      648 / 311      left out      left out      791
``test_tracker[tracker-256]``       395 / 226      643 / 292      left out      left out      462
``test_protocol_cases[2h]``         419 / 247      577 / 280      252 / 132     294 / 147     784
``test_accel_port[1h]``             448 / 255      445 / 273      left out      left out      800
``test_atomics[1h]``                401 / 240      549 / 261      317 / 171     370 / 183     783
``test_backpressure[1h]``           363 / 225      498 / 252      206 / 115     209 / 104     793
``test_capacity[2h-sets64]``        365 / 215      476 / 236      left out      left out      775
``test_isolation[2h]``              382 / 229      460 / 230      left out      left out      770
``test_ordering[1h]``               396 / 218      192 / 190      141 / 75      143 / 71      793
``test_acceptance[1h]``             310 / 181      359 / 186      80 / 44       81 / 41       799
``test_registers[2h]``              351 / 186      179 / 178      170 / 96      196 / 97      772
``test_bad_input[1h]``              258 / 142      411 / 150      144 / 80      148 / 76      785
``test_registers[1h]``              331 / 186      150 / 149      147 / 80      144 / 72      799
``test_capacity[1h-sets64]``        234 / 139      290 / 144      left out      left out      796
``test_page_bias[2h-clear]``        171 / 115      138 / 137      left out      left out      778
``test_page_bias[2h-cache]``        169 / 112      137 / 136      102 / 57      158 / 76      777
``test_snoop[1h]``                  191 / 118      276 / 136      83 / 45       95 / 46       797
``test_page_bias[2h-rate-mix]``     141 / 131      132 / 132      left out      left out      784
``test_page_bias[1h-cache]``        242 / 133      129 / 128      83 / 45       114 / 57      796
``test_snoop[2h]``                  186 / 116      251 / 125      96 / 52       110 / 55      770
``test_gap_lane_rate[2h]``          178 / 106      241 / 120      left out      left out      781
``test_page_bias[2h-review]``       119 / 100      119 / 119      left out      left out      779
``test_page_bias[1h-clear]``        213 / 116      119 / 118      76 / 42       104 / 51      781
``test_page_bias[1h-rate-random]``  202 / 110      118 / 117      left out      left out      795
``test_page_bias[1h-rate-mix]``     213 / 114      113 / 113      left out      left out      792
``test_acceptance[2h]``             173 / 105      112 / 112      left out      left out      784
``test_tracker[tracker-64]``        170 / 91       222 / 110      99 / 55       124 / 62      261
``test_gap_coherence[2h]``          99 / 99        114 / 109      left out      left out      781
``test_snoop_errors[2h]``           166 / 98       221 / 109      65 / 35       86 / 43       766
``test_gap_coherence[1h]``          88 / 87        111 / 108      left out      left out      803
``test_page_bias[1h-rate-same]``    164 / 89       106 / 105      left out      left out      796
``test_gap_registers[1h]``          69 / 69        102 / 95       61 / 36       103 / 50      786
``test_gap_isolation[2h]``          70 / 69        98 / 94        left out      left out      777
``test_gap_registers[2h]``          64 / 63        100 / 93       57 / 34       103 / 50      780
``test_page_bias[2h-flip]``         138 / 73       87 / 85        left out      left out      774
``test_memory_errors[1h]``          140 / 85       85 / 84        74 / 39       63 / 31       787
``test_page_bias[1h-flip]``         154 / 84       85 / 84        left out      left out      786
``test_snoop_engine[snoop-2h]``     128 / 73       164 / 82       79 / 45       85 / 48       147
``test_page_bias[1h-review]``       171 / 95       82 / 82        left out      left out      797
``test_review[2h]``                 141 / 74       164 / 77       130 / 70      128 / 63      512
``test_reset[1h]``                  139 / 78       74 / 74        42 / 21       34 / 17       800
``test_accel_port[1h-coverage]``    coverage only  coverage only  129 / 71      144 / 72      106
``test_amo[amo]``                   116 / 60       136 / 68       52 / 29       73 / 37       94
``test_snoop_engine[snoop-1h]``     95 / 57        124 / 63       40 / 25       71 / 35       139
``test_gap_lane_rate[1h]``          56 / 56        65 / 62        left out      left out      786
``test_filter[filter-4096]``        75 / 46        117 / 58       left out      left out      188
``test_gap_set_invalidation[2h]``   41 / 42        53 / 52        27 / 15       44 / 21       776
``test_coherent_limits[1h]``        51 / 43        49 / 49        28 / 15       41 / 19       789
``test_isolation[2h-sets64]``       74 / 43        90 / 45        left out      left out      780
``test_filter[filter-512]``         42 / 25        70 / 35        41 / 22       43 / 21       150
``test_bias[bias]``                 49 / 31        66 / 33        40 / 21       43 / 22       146
``test_accel[accel]``               44 / 25        62 / 31        21 / 12       28 / 14       153
``test_isolation[2h-trackers64]``   68 / 36        31 / 31        left out      left out      507
``test_accel[accel-24]``            43 / 24        55 / 27        32 / 17       34 / 17       140
``test_smoke[2h]``                  16 / 20        15 / 24        8 / 5         6 / 5         778
``test_reset_idle[2h]``             19 / 19        26 / 24        12 / 6        19 / 9        778
``test_smoke[1h]``                  19 / 24        25 / 24        7 / 4         10 / 5        801
``test_reset_idle[1h]``             22 / 22        24 / 24        11 / 6        20 / 9        787
``test_filter[filter-64]``          40 / 24        43 / 21        31 / 16       32 / 17       148
==================================  =============  =============  ============  ============  ========
