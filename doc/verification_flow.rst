Verification flow
=================

Every cocotb test module runs through one runner, ``dv/run_tests.py``, which
``make test`` calls. The runner reads the test list, compiles and runs each
module on the simulator, reads the cocotb results and prints one line per
test. The simulator command line is kept in ``tools/``, so the runner itself
names no simulator.

Test list
---------

The list is ``dv/tests/tests.toml``. Each ``[[job]]`` entry runs one test
module against one design:

.. code-block:: toml

   [[job]]
   module = "test_reset_idle"
   build = "2h"
   timeout = 120

==============  ==============================================================
Field           Meaning
==============  ==============================================================
``module``      cocotb test module, found in ``dv/tests`` or beside ``files``
``build``       ``1h`` or ``2h``, the design list ``rtl/ak_dcoh_<build>.f``
                followed by ``rtl/sim.f``
``files``       file list of a unit bench, used instead of ``build``
                (for example ``dv/unit/tracker/files.f``)
``toplevel``    HDL top. Defaults to ``ak_dcoh_1h`` or ``ak_dcoh_2h`` for a
                build and is required with ``files``
``name``        label in test ids. Defaults to the build, or to the folder of
                ``files``
``parameters``  top-level parameter overrides, such as ``{ TRACKERS = 64 }``
``defines``     macro definitions, such as ``{ AK_SMALL_FILTER = 1 }``
``timeout``     wall-clock seconds for the whole module run (default 300)
==============  ==============================================================

A module and name pair must be unique. The same module can run on both builds
or with other parameters by adding an entry with another ``name``. File lists
take paths relative to the repository root, nested lists with ``-f``, and
``+incdir+``, ``-I``, ``+define+`` and ``-D``. Paths inside a list read with
``-F`` are relative to that list instead. ``dv/`` and ``dv/tests/`` are on ``PYTHONPATH``, so
the packages in ``dv/env`` and ``dv/model`` can be imported by any bench.

To add a test, we write ``test_<name>.py`` with ``@cocotb.test()`` functions
and add a ``[[job]]`` entry. A new module in an existing entry needs no change
to the list, because every test function in it runs.

Running
-------

===================================  ==============================================
Command                              Effect
===================================  ==============================================
``make test``                        every job, two at a time, seed 1
``make test SEED=7``                 the same with another seed
``make test JOBS=4``                 four module runs at a time
``make test TESTS=test_x``           every job of module ``test_x``
``make test TESTS='test_x[2h]'``     the 2H job of ``test_x`` only
``make test TESTS=test_x.test_y``    one test function, on every build of the module
``make test BACKEND=verilator``      the same tests built with Verilator
===================================  ==============================================

``TESTS`` takes several names separated by spaces or commas. Each module run
has a folder ``build/test/<backend>/<name>/<module>/`` holding the flattened
file list, ``sim.log`` and ``results.xml``.

The seed is given to cocotb (``COCOTB_RANDOM_SEED``) and to the simulator. A
failing module is run again with the same ``SEED`` and the module named in
``TESTS``.

Top-level jobs start every register of the design from a value drawn from the
seed instead of X, so the tests see the state that real flops have before
their first reset edge. A unit job can ask for the same with ``random_start``,
naming the module whose instances start that way.

The Verilator backend builds each design once, in
``build/test/verilator/builds/``, and shares the build between every job with
the same files, top, parameters and defines. The build has its own time-out of
30 minutes, so the job time-out covers the simulation alone. Every register and
memory starts from random values drawn from the seed, and the runner option
``--coverage`` adds line coverage to the build. A full-size build of either top
takes several minutes of C++ compilation.

Results
-------

A test is reported with the id ``module.test[name]``, as ``PASS``, ``FAIL``
with the first line of its failure, or ``XFAIL`` when it is a known issue. The
last line is ``N passed, N failed``, where failed counts only failures that are
not known issues. Known issues that failed are listed on the line above it.
The same counts go to ``build/test/summary.json``.

Nothing passes by default. These all fail:

- a module run that exceeds its time-out, which is then stopped with all its
  processes (an interrupted runner stops them too);
- a missing or unreadable results file, or one that holds no test;
- a compile error;
- a skipped test;
- a simulator exit status other than 0, which is how a failed concurrent
  assertion or ``$error`` in a bound checker shows. Every test of that module
  run is failed, because the simulator does not say which test was running.

Known issues
------------

The runner reads the section headed "Known issues" in ``README.md``. Each
bullet line there starts with a test id in backquotes, then a colon and the
reason:

.. code-block:: markdown

   - `test_flip.test_flip_races_eviction`: eviction merge not built yet

A failing test that is listed is reported as ``XFAIL`` and does not fail
``make test``. An unlisted failure does. The id may carry ``[name]`` to match
one job only. Without it, it matches the test on every build. A bare module
name matches every test of that module, and also a module run that failed as
a whole (time-out, no results). A listed test that passes is printed with a
note, so that the line can be removed.

Continuous integration
----------------------

``.ci/run`` installs the system packages it needs, creates a virtual
environment in ``build/venv`` from ``dv/requirements.txt``, and runs
``make lint``, ``make elab`` and ``make test``. Each make target counts as one
check, and each cocotb test as one more. The script ends with one line
``N passed, N failed`` and exits non-zero on any failure that is not a known
issue.
