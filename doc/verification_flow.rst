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

The last whole run took 50 minutes on eight cores with nothing beside it
(``make test`` 33 minutes and ``make coverage`` 32 minutes side by side,
``make mutants`` 12 and ``make formal`` 4), and ended with
``507 passed, 0 failed``. An earlier whole run on the same kind of machine
had taken 33 minutes. A run of fewer tests with a synthesis run beside
it had taken 57 minutes on the same machine. Before the tests were made cheaper it took 181 minutes on two,
against the 120 that CI is given.
``.ci/run`` reads the core count, and below six cores it leaves out
``make coverage`` and ``make mutants``. A two-core CI therefore runs
``make lint``, ``make elab``, ``make unit-sv``, every test of ``make test``
at full size and ``make formal``. On the last commit with RTL and test
changes before the layout mends this took 59 minutes on two cores (``make test`` 49,
``make formal`` 10 and ``make lint`` 4) and ended with ``505 passed, 0 failed``. The
last commit with RTL changes was not run on two cores. The reduced-size run and the mutants are left out there, so
a two-core run does not check them. Each target left out is printed above
the final line, as in
``make mutants not run: 2 cores, the whole run needs 6 or more``, and is
counted neither as passed nor as failed. No whole run on fewer than six
cores was timed on the final commit, so six is the smallest count known to
fit.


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
fresh clones, side by side on the 8-core machine. The six-core run had cores
2 to 7 (``taskset -c 2-7``, 6 + 5 jobs) and ran the final commit. The
two-core run had cores 0 and 1 (``taskset -c 0,1``) and ran the commit before
the last test of cacheable reads of a poisoned line, so it lacks that one
test. No run on all eight cores alone was made. Times are wall-clock seconds,
with the CPU seconds of builds and jobs after the slash, as ``.ci/run`` and
the runner print them.

=====================================  ================  =================
Step                                   6 cores (2 to 7)  2 cores (0 and 1)
=====================================  ================  =================
``make lint``, in the background       155               146
``make elab``, in the background       11                11
``make unit-sv``, in the background    2                 1
``make coverage``, in the background   1,222             not run
``make test``                          944               1,489
``make mutants``                       401               not run
``make formal``                        434               530
Whole run                              1,790             2,032
=====================================  ================  =================

The six-core run ended with ``336 passed, 0 failed`` and the two-core run
with ``333 passed, 0 failed``, after listing ``make coverage`` and
``make mutants`` as not run. On two cores the subset took 34 minutes, where
the whole run had taken 181 minutes before the tests were made cheaper and
the proofs faster. The jobs of ``make test`` used about 2,900 s of CPU on
two cores, against 7,132 s in that earlier run, mostly because the testbench
now drives its clocks and signals through the simulator interface. The whole
run on two cores, with the coverage run and the mutants, was not timed on
this commit, so six cores stays the smallest count known to fit.

The proofs took 2 to 7 s for the egress, the filter and the write side, 91
to 113 s for the tracker's ``entries``, ``order``, ``response`` and
``cover`` tasks and 432 s for its ``drain`` task on six cores (``make
formal``).

The coverage run builds both tops at 64 trackers and 512 filter sets, and
again with 64 filter sets for the 64-set jobs, and each unit bench once per
parameter set. On six cores the four top builds took 598 to 662 s (335 to
366 s CPU, 630 to 665 MiB), the tracker bench's 242 s and the other benches'
55 to 131 s. Peak memory is the resident size of the largest process of a
build (Verilator or one of its two compiler processes).

The jobs follow, slowest first on two cores. "Main" is ``make test`` and
"cov" is ``make coverage``. Peak memory is the largest resident size of a
job's processes in the six-core run. Every full-size module run stayed under
830 MiB, so the 2 GiB a job that ``.ci/run`` and the Makefile allow leaves
room for a coverage build's two compiler processes.

==================================  =============  =============  ============  ============  ========
Job                                 Main, 6 cores  Main, 2 cores  Cov, 6 cores  Cov, 2 cores  Peak MiB
==================================  =============  =============  ============  ============  ========
``test_two_host[2h]``               375 / 210      291 / 236      169 / 91      not run       786
``test_throughput[1h]``             274 / 150      159 / 157      left out      not run       821
``test_bad_input[1h]``              160 / 79       139 / 91       49 / 31       not run       822
``test_capacity[2h-sets64]``        220 / 116      124 / 124      130 / 71      not run       784
``test_accel_port[1h]``             192 / 116      119 / 119      40 / 32       not run       821
``test_atomics[1h]``                193 / 118      104 / 103      109 / 71      not run       819
``test_backpressure[1h]``           234 / 122      103 / 101      70 / 44       not run       824
``test_protocol_cases[2h]``         132 / 82       94 / 93        94 / 57       not run       789
``test_isolation[2h]``              160 / 101      90 / 90        37 / 21       not run       785
``test_tracker[tracker-256]``       215 / 110      90 / 90        left out      not run       480
``test_capacity[1h-sets64]``        148 / 76       82 / 81        114 / 61      not run       795
``test_ordering[1h]``               122 / 78       80 / 80        35 / 34       not run       822
``test_acceptance[1h]``             136 / 82       72 / 72        26 / 20       not run       823
``test_gap_coherence[2h]``          136 / 79       65 / 65        69 / 38       not run       798
``test_gap_lane_rate[2h]``          105 / 63       62 / 61        left out      not run       794
``test_page_bias[2h-rate-mix]``     133 / 72       54 / 54        left out      not run       784
``test_registers[1h]``              85 / 52        53 / 53        40 / 35       not run       820
``test_page_bias[1h-rate-mix]``     112 / 62       51 / 51        left out      not run       822
``test_registers[2h]``              93 / 56        50 / 50        52 / 42       not run       784
``test_page_bias[1h-rate-random]``  117 / 66       48 / 47        left out      not run       815
``test_snoop[2h]``                  86 / 51        48 / 48        39 / 23       not run       786
``test_page_bias[2h-clear]``        106 / 57       47 / 47        88 / 48       not run       780
``test_page_bias[2h-cache]``        119 / 64       46 / 46        61 / 33       not run       786
``test_page_bias[1h-clear]``        99 / 57        46 / 46        30 / 20       not run       822
``test_acceptance[2h]``             93 / 58        45 / 44        25 / 19       not run       793
``test_page_bias[1h-rate-same]``    101 / 55       45 / 45        left out      not run       817
``test_gap_coherence[1h]``          115 / 62       44 / 43        55 / 29       not run       824
``test_snoop[1h]``                  81 / 49        44 / 44        34 / 20       not run       815
``test_page_bias[2h-review]``       94 / 51        43 / 43        59 / 32       not run       787
``test_page_bias[1h-cache]``        111 / 62       40 / 40        26 / 24       not run       815
``test_snoop_errors[2h]``           72 / 40        36 / 36        31 / 16       not run       783
``test_amo[amo]``                   51 / 25        34 / 32        26 / 13       not run       92
``test_tracker[tracker-64]``        72 / 35        34 / 33        48 / 25       not run       268
``test_gap_registers[1h]``          68 / 38        32 / 32        36 / 20       not run       806
``test_gap_isolation[2h]``          54 / 32        32 / 32        37 / 22       not run       786
``test_page_bias[1h-review]``       72 / 41        31 / 30        41 / 23       not run       809
``test_page_bias[2h-flip]``         71 / 38        29 / 29        34 / 19       not run       789
``test_memory_errors[1h]``          71 / 43        29 / 29        19 / 16       not run       817
``test_reset[1h]``                  57 / 34        29 / 28        9 / 8         not run       819
``test_gap_registers[2h]``          70 / 37        27 / 27        37 / 20       not run       786
``test_snoop_engine[snoop-2h]``     53 / 27        26 / 26        36 / 25       not run       146
``test_page_bias[1h-flip]``         49 / 28        26 / 26        15 / 15       not run       815
``test_snoop_engine[snoop-1h]``     42 / 22        21 / 21        27 / 16       not run       143
``test_gap_lane_rate[1h]``          48 / 28        21 / 21        left out      not run       814
``test_review[2h]``                 49 / 24        21 / 20        63 / 32       not run       521
``test_filter[filter-4096]``        39 / 21        20 / 20        left out      not run       184
``test_isolation[2h-trackers64]``   39 / 21        18 / 18        left out      not run       523
``test_isolation[2h-sets64]``       41 / 24        18 / 18        21 / 13       not run       790
``test_gap_set_invalidation[2h]``   35 / 19        17 / 17        15 / 7        not run       789
``test_coherent_limits[1h]``        35 / 20        14 / 14        14 / 7        not run       810
``test_bias[bias]``                 23 / 12        11 / 11        19 / 10       not run       145
``test_accel[accel-24]``            21 / 10        11 / 11        12 / 7        not run       138
``test_accel[accel]``               22 / 11        10 / 10        16 / 8        not run       157
``test_filter[filter-512]``         19 / 11        9 / 9          14 / 8        not run       150
``test_reset_idle[2h]``             18 / 10        8 / 8          8 / 5         not run       793
``test_filter[filter-64]``          19 / 9         8 / 8          10 / 5        not run       155
``test_reset_idle[1h]``             17 / 10        8 / 8          7 / 4         not run       823
``test_smoke[1h]``                  19 / 10        8 / 8          5 / 3         not run       822
``test_smoke[2h]``                  12 / 9         7 / 8          6 / 3         not run       781
==================================  =============  =============  ============  ============  ========
