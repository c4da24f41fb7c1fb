Mutation tests
==============

We check that the tests can see a real fault by planting one. A mutant is a
one-line change to the RTL, such as ``&&`` turned into ``||``. It is applied
to a copy of ``rtl/`` and ``dv/`` in the build folder and run against the one
test that should catch it. These are deliberate test bugs. The product never
carries one, and no define or parameter switches one on.

The full set is 30 mutants over the units, half of them in control logic.
All of them are kept in ``dv/mutants/mutants.tsv``, which is committed before
any of its rows is run.

Drawing lines
-------------

``dv/mutants/draw.sh UNIT CONTROL DATA`` appends ``CONTROL`` control rows and
``DATA`` data rows for one unit and never changes an existing row. It reads
``rtl/<unit>/*.sv`` without the checkers, bind files, packages and testbench
monitors (``*_chk.sv``, ``*_bind.sv``, ``*_pkg.sv``, ``*_mon.sv``).

- Every code line that at least one operator fits is a candidate. Comments,
  ``for`` headers, module headers and generate checks are left out, because a
  changed loop bound or size check only stops elaboration.
- ``shuf`` puts the candidates in a random order. Its random bytes come from
  SHA-512 of the committed seed (``dv/mutants/seed``), the unit and the first
  new row id, so a draw can be repeated with coreutils alone and a later draw
  for the same unit gets an order of its own.
- Lines already in the table are skipped, and the walk stops once both counts
  are met.
- For each line, ``shuf`` orders the operator list again with a stream keyed
  by the file and line. The first operator in that order that fits the line
  is applied at its first place in the line.

==============  ======================================================
Operator        Change
==============  ======================================================
``eq``          ``==`` and ``!=`` swapped
``logical``     ``&&`` and ``||`` swapped
``less``        ``<`` and ``<=`` swapped (never a non-blocking assignment)
``greater``     ``>`` and ``>=`` swapped
``increment``   ``+ 1``, ``+ 1'b1`` or ``+ N'(1)`` turned into ``- ...``
``invert``      a ``~`` or ``!`` removed
``constant``    ``1'b1`` and ``1'b0`` swapped
``bitwise``     ``&`` and ``|`` swapped, reductions included
``if``          an ``if`` condition replaced by its negation
==============  ======================================================

A line is control when it holds an ``if`` or ``case`` condition, or when the
signal it drives (or the port it connects) is a valid, ready, state, enable,
count, credit or pointer signal, or a register that counts itself up or down.
``dv/mutants/mutate.py`` holds the name lists. Every other line is data.

The test of a new row is the first entry of ``dv/mutants/targets.tsv`` whose
unit, file and pattern fit the line. The pattern is a regular expression
matched against the line in lower case, and ``*`` matches everything.

The table
---------

==========  ==============================================================
Column      Meaning
==========  ==============================================================
id          ``m01`` upwards, never reused
unit        folder under ``rtl/``
file        source file, relative to the repository
line        line number
class       ``control`` or ``data``
operator    operator from the list above
old         the exact line before the change
new         the exact line after the change
test        ``<module>.<test>``, optionally with a job name such as
            ``[1h]`` or ``[filter-64]``, as ``dv/tests/tests.toml`` lists it
            for the top level and the unit benches alike
status      empty after a draw, then the last result written by ``--update``
==========  ==============================================================

A row leaves the table only when its mutant does not build or its line is
gone. A replacement is drawn with ``draw.sh``, which adds a new row.

Running
-------

``make mutants`` runs ``dv/mutants/run.py`` with the simulator settings of
``make test``. ``MUTANT_UNITS`` selects units and ``--ids`` on the script
selects rows. Every test named by a selected row first runs once on an
unchanged copy, and a row whose test fails there is ``baseline-fail``. Then,
for each row:

1. ``rtl/`` and ``dv/`` are copied to ``<build>/mutants/<id>/tree`` and the
   new text is put on the line. If the line no longer holds the old text, the
   row is ``gone``.
2. slang elaborates the test's file lists. An error is ``no-build``, because
   the simulator compiles and runs in one step.
3. The copied ``dv/run_tests.py`` runs the test, with no known issues.

.. csv-table::
   :header: "Result", "Meaning"
   :widths: 16 60

   "``killed``", "the test failed, a bound checker fired or the testbench cycle watchdog ended it"
   "``survived``", "the test passed"
   "``timeout``", "the run hit its wall-clock limit"
   "``no-build``", "the mutant did not elaborate"
   "``gone``", "the line no longer holds the old text"
   "``error``", "the run left no results"
   "``baseline-fail``", "the test fails without the mutant"
   "``not-proved``", "a row marked equivalent or bounded survived and its proof failed"

The script prints one line per row with its run time and closes with
``N passed, N failed``. A row passes when it is killed, or when it survives
and its status marks it as waived, equivalent or bounded and the proof holds.
Every other result fails and makes the exit status non-zero. ``--update``
writes the results into the status column.

``--check`` only compares every line with its old text. With ``--relocate`` it
also renumbers a row whose old text moved and occurs exactly once in its file.
A run never follows a moved line by itself.

Survivors
---------

A survivor gets a new or stronger test, or one of two proofs:

- ``equivalent:`` with the reason. Every run proves the row again with eqy,
  comparing the unit with and without the change. The net that the line drives
  is left unmatched and every other net is matched by name.
- ``bounded:`` with the ``.sby`` file and the reason, for a change that can
  only show beyond a value the design never reaches. Every run proves the
  bound again with that file, which also runs in ``make formal``.

A failed proof is ``not-proved``. At most two rows may be ``waived:`` with a
reason. The script refuses a table with more, or an excused row without a
reason.

Shares
------

A unit's rows join CI in the same change in which that unit's own tests first
pass.

==============================  ====  =======  ====  =========================
Unit                            Rows  Control  Data  Drawn
==============================  ====  =======  ====  =========================
atomic unit (``amo``)           3     2        1     m03, m29, m30
memory channels (``mem``)       3     1        2     m04 to m06
buffers (``buffer``)            2     1        1     m07, m08
registers (``regs``)            1     1        0     m09
request tracker (``tracker``)   3     2        1     m17, m18, m36
host ingress (``ingress``)      3     1        2     m12, m31, m37
host egress (``egress``)        3     1        2     m13 to m15
snoop filter (``filter``)       3     2        1     m19 to m21
back-invalidate (``snoop``)     3     2        1     m22, m24, m33
bias unit (``bias``)            2     1        1     m25, m26
accelerator port (``accel``)    2     1        1     m27, m28
host routing (``core``)         2     1        1     m34, m35
==============================  ====  =======  ====  =========================

The ingress and egress rows were drawn first and the tracker rows last, once
the tracker's files had settled, with:

.. code-block:: sh

   dv/mutants/draw.sh ingress 1 2
   dv/mutants/draw.sh egress 1 2
   dv/mutants/draw.sh tracker 2 1

The rows of the snoop filter, the engine, the bias unit and the accelerator
port were drawn once each unit's own testbench passed, with
``draw.sh filter 2 1``, ``draw.sh snoop 2 1``, ``draw.sh bias 1 1`` and
``draw.sh accel 1 1``. The last two rows were drawn in the core, where the
lanes of the two hosts meet, with ``draw.sh core 1 1``. Both fell on the
routing of atomic old values to host 0 or lane 1, and the target list sends
them to ``test_isolation.test_ping_pong[2h]``, whose two hosts race atomics on
shared lines.

The tests of m16 and m17 were set by hand before any run, to the ingress fault
test and to the tracker bench's retirement test, which aim at the lines they
change.

Results
-------

Rows m01 to m03 were run once before the table was committed, while the flow
was being brought up. The results below come from ``make mutants`` runs with
seed 1 on the committed table, recorded in its status column.

* Sixteen rows were killed. Five of them (m04, m06, m11, m13 and m18) were
  killed by the testbench's progress watchdog, which ends a test when tags are
  owed and no response has come for 50,000 cycles. Before that watchdog
  existed, m04 and m06 ran into the wall-clock time-out, which is no kill.
* m09 survived its first run because no test wrote other registers with the
  sticky bits set. The new test ``test_bad_input.test_error_log_sticky``
  kills it, and the row now names that test.
* The coherence work removed the lines of m11 (ingress) and m16 (tracker).
  Both rows left the table, and m31 and m32 were drawn in their place with
  ``draw.sh ingress 0 1`` and ``draw.sh tracker 1 0``. m32 counts writebacks
  in the tracker's allocation, which no test of the old target list sends, so
  its test was set before any run to ``test_snoop.test_coherent_random_mix``
  and the target list gained a row for the tracker's coherence lines. m09,
  m10, m12, m17 and m18 moved with their text and were relocated with
  ``run.py --check --relocate``.
* The run after the coherence work left three rows unkilled. m18 (a read
  completion matched against the wrong entry) survived
  ``test_atomics.test_atomic_random_mix``, which makes no snoop. m14 and m32
  ran ``test_snoop.test_coherent_random_mix[1h]`` into the wall-clock limit,
  which is no kill. The module ``test_coherent_limits`` was written for them,
  its tests were set on the three rows by hand, and each test stops at a
  watchdog of 12,000 cycles. All three rows are now killed, and the egress
  and tracker rows run in CI again.

  - m14 pops the egress snoop queue on ready alone.
    ``test_snoop_queue_backpressure`` holds BISnp ready high while no snoop
    is queued, then throttles BISnp by ready and by a buffer of two credits,
    and checks that every held line is snooped exactly once. The mutant sent
    INVs with addresses outside the host's windows, and the credit checker
    fired.
  - m18 marks an entry's read done when another entry's read completes.
    ``test_atomic_read_against_snoop`` first lets an atomic's memory read
    return long before a slow snoop answer, with no other read in flight.
    The mutant never answered that atomic. The second part, a fast answer
    against slow reads on one channel while reads complete on the other,
    returned old values that differ from the model when it was run alone on
    the mutant.
  - m32 counts a retired writeback up instead of down.
    ``test_writeback_reserve`` sends 48 writebacks at once with reads between
    them, twice, and slows memory writes in the second round so that the
    host's 32 reserve entries fill. The mutant stopped allocating writebacks
    partway through the first round, and 24 of its 72 requests were never
    answered.
* m19 (a reset value of the filter's lost-report flag) survived its first
  run. The filter bench now checks the error report outputs as reset ends,
  which kills it. m25 to m28 survived theirs. New checks and tests in the
  bias and accelerator benches kill them: a check of the resolver's stop flag
  as reset ends and every cycle (m25), ``hot_page_other_line_waited`` (m26),
  ``error_log_backpressure`` (m27) and a job with 24-entry reorder tables,
  ``accel-24`` (m28). The rows name those tests.
* m05 narrows the count of AW bursts that are ahead of their W beats to 7
  bits, which differ from the design only from 128. It survives its test and
  was waived. It is now ``bounded``: ``formal/mem/ak_mem_ahead.sby`` proves,
  with every input of the write side free and without a depth limit, that the
  count never passes ten.
* m15 breaks the pointer wrap of the snoop queue in egress. It was waived
  while no snoop could reach that queue. With the back-invalidate engine in
  place its test is ``test_snoop.test_coherent_random_mix[1h]``, which kills
  it, and the waiver is gone.
* m01 and m02 moved by one line when the atomic unit changed, and were
  relocated with ``run.py --check --relocate`` before their run.
* The later rework of the atomic unit's launch and line write removed the
  lines of m01 and m02, so both rows left the table and m29 and m30 were
  drawn in their place with ``draw.sh amo 2 0``. m03 moved with its text and
  was relocated.
* The request queues of the engine removed the line of m23 (the old request
  ready), so the row left the table and m33 was drawn in its place with
  ``draw.sh snoop 1 0``. m24 moved with its text and was relocated.
* The runner and the mutator were cut down to the calls of the standard
  tools. A mutator run over every candidate line and operator of the RTL gave
  the same lines, operators, new text and classes as before. The unit bench
  tests are now named by their job in ``tests.toml``.
* m34 and m35 were run with ``make mutants JOBS=2 MUTANT_UNITS="core mem"``,
  together with the memory channel rows, on a machine shared with other
  jobs. m05 ran again alone with ``run.py --ids m05`` once its proof had
  one output, because under that load the engine's time per output made the
  two-output proof run past half an hour. Times are wall-clock per row,
  after the baseline runs:

  ======  ==========  ===========================================  ========
  Row     Result      Killed by                                    Time
  ======  ==========  ===========================================  ========
  m04     killed      progress watchdog                            90 s
  m05     bounded     survives, bound proved by ``ak_mem_ahead``   444 s
  m06     killed      progress watchdog                            98 s
  m34     killed      progress watchdog                            294 s
  m35     killed      DRS for a tag not in flight (host monitor)   69 s
  ======  ==========  ===========================================  ========

* After the new checker assertions, the filter and egress rows ran again with
  ``make mutants JOBS=2 MUTANT_UNITS="filter egress"`` (9.5 minutes in all,
  on the same loaded machine):

  ======  ==========  ===========================================  ========
  Row     Result      Killed by                                    Time
  ======  ==========  ===========================================  ========
  m13     killed      progress watchdog                            348 s
  m14     killed      BISnp with a reserved opcode (host monitor)  43 s
  m15     killed      BISnp tag reused while owed (host monitor)   211 s
  m19     killed      error report lost as reset ends              7 s
  m20     killed      pass result differs from the bench model     7 s
  m21     killed      unknown bits on a result the bench reads     7 s
  ======  ==========  ===========================================  ========

* The tracker rows ran again after the tracker checker gained its
  assertions, with ``make mutants JOBS=2 MUTANT_UNITS=tracker`` (4.5 minutes
  in all):

  ======  ==========  ===========================================  ========
  Row     Result      Killed by                                    Time
  ======  ==========  ===========================================  ========
  m17     killed      bench model mismatch (``tracker-256``)       177 s
  m18     killed      atomic behind a slow snoop answer            50 s
  m32     killed      writebacks left unanswered                   40 s
  ======  ==========  ===========================================  ========

* Registering the tracker's allocation flags removed the line of m32, so the
  row left the table, and m36 was drawn in its place with
  ``draw.sh tracker 1 0``. m36 pushes an atomic's completion into the
  scheduler's queue when the entry is head or the atomic is done, where both
  must hold. It was run alone with ``run.py --ids m36`` before the whole
  table ran again, and ``test_atomics.test_atomic_random_mix`` killed it
  through the progress watchdog in 91 s. m09 moved with its text and was
  relocated with ``run.py --check --relocate``.
* Splitting the credit return of Req and RwD into a request class and a
  writeback class removed the line of m10, so the row left the table and m37
  was drawn in its place with ``draw.sh ingress 1 0``. m37 makes the window
  decode hit with no window, and ``test_bad_input.test_each_fault_alone``
  kills it (a commit of a tag that the host port never accepted). m12 kept
  its text but was realigned, and was moved to its new line by hand. m19,
  m24, m33, m34 and m35 moved with their text and were relocated with
  ``run.py --check --relocate``. These seven rows ran with
  ``run.py --ids`` (seed 1) and were all killed: m12 and m37 by the ingress
  fault test, m19 by the filter bench's reset check, m24 and m33 by the
  engine bench's checks and the engine checker, m34 by the progress watchdog
  and m35 by the host monitor.
* The merge-place judging of the engine and the filter's lock table moved
  m19, m24 and m33 with their text. They were relocated with
  ``run.py --check --relocate`` and run again with ``run.py --ids``, and
  all three are killed.
* The exclusive grants from the filter's results to the engine's quarantine
  table moved m20, m21, m24, m33, m34 and m35 with their text. They were
  relocated with ``run.py --check --relocate`` and run again with
  ``run.py --ids`` (seed 1), and all six are killed.
* The parked writebacks' hold on retirement moved m36 with its text. It was
  relocated with ``run.py --check --relocate`` and run again with
  ``run.py --ids`` (seed 1), and it is killed by the progress watchdog of
  ``test_atomics.test_atomic_random_mix``.
* The reset of control registers moved m04, m09, m17 to m21, m26, m29 to m31,
  m33 and m37, and the tagless snoops and the engine's reset moved m22, m24
  and m33, all with their text. They were relocated with
  ``run.py --check --relocate``, except m30, whose text (the start of a reset
  branch) now appears on many lines of its file and was set to its block by
  hand. These 15 rows ran again with ``run.py --ids`` (seed 1) and all are
  killed. m21 and m33 are killed by an error of the bench itself, on an
  unknown value at an output (m21) and on a done for a set invalidation
  context that the model does not hold (m33).
* The clamps of ``INT_RESERVE`` and ``QUOTA_MAX`` moved m09 by two lines with
  its text. It was
  relocated with ``run.py --check --relocate`` and run again with
  ``run.py --ids`` (seed 1), and it is killed by
  ``test_bad_input.test_error_log_sticky``.
* The clamp of ``INT_RESERVE`` to the internal pool moved m09 by eight lines
  with its text. It was relocated with ``run.py --check --relocate`` and run
  again with ``run.py --ids`` (seed 1), and it is killed by
  ``test_bad_input.test_error_log_sticky``.
