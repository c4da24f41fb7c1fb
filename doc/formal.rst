Formal checks of the request tracker
====================================

The request tracker is checked with SymbiYosys at a small size. The harness
``formal/tracker/ak_tracker_formal.sv`` instantiates ``ak_tracker`` with
``TRACKERS = 4``, drives every input from free solver variables and feeds all
ports into a reference model, ``ak_tracker_shadow``. The reference model keeps
its own record of every entry (request fields, fill, memory commands and
completions, atomic issue and done, response) and of the same-line allocation
order. It looks only at the tracker ports, never inside the design, so it can
follow any change to the tracker internals.

The same reference model is bound into every ``ak_tracker`` for simulation by
``ak_tracker_props``, which states each property as a concurrent assertion and
each environment rule as an assumption (``formal/tracker/props.f``). The proof
tools take only immediate assertions or a clocked assertion of one expression,
so the harness asserts the flags the model computes.

Size and environment
--------------------

=======================  ==================================================
Item                     Value in the proofs
=======================  ==================================================
Entries                  ``TRACKERS = 4`` (the smallest size the free list
                         takes)
Lanes                    lane 0 from host 0, lane 1 from host 1
Line addresses           two (0 and 4), one on each memory channel
Tags                     four per host (2 bits)
Operations               RD, WR and ATOMIC, each with or without poison
Atomic fields            ADD, 64-bit, offset 0 (the tracker only copies them)
Configuration            ``quota_max = 4`` on both lanes, ``internal_reserve = 0``
Reset                    asserted in the first cycle, then held off
Snoop filter             takes every pass at once and answers each one a
                         cycle later with no holder, at most two a cycle
Back-invalidate engine   always ready, never sends a snoop or a landing
Bias unit                every page host-biased, no waiter list, no drain,
                         probe or flip recall
=======================  ==================================================

The environment follows the interface contracts. Each rule is an assumption
in the harness and an ``assume property`` in ``ak_tracker_props``.

* A lane holds ``valid`` and the request stable until ``ready``. Lane 0 sends
  host 0 requests and lane 1 never does. ``has_data`` is set exactly for WR and
  ``has_operand`` exactly for ATOMIC.
* A request never reuses the tag of a live request of the same host.
* A fill comes on the lane that allocated the entry, at least one cycle after
  allocation, once, and only for WR and ATOMIC.
* A read or write completion comes only for a command accepted on the same
  channel in an earlier cycle, once. A read error always comes with poison.
* Atomic done comes in issue order, at least two cycles after the issue, and
  for a poisoned line with ``wrote = 0`` and ``poison = 1``.
* Memory commands, atomic issue, responses and the error log see arbitrary
  backpressure.

Registers without a reset start at zero in the proofs (``setundef -zero
-init``). This removes constant upper bits of entry numbers, tags and lines,
which halves the model, but it also means the proofs do not show that the
tracker never reads such a register before writing it. The Verilator build of
the testbench, which starts every register from a random value, exercises that
case.

Properties
----------

============================  ====================================================
Assertion                     Statement
============================  ====================================================
``single_response``           A response handshake on ``rsp0``/``rsp1`` is for a
                              live request that expects one (RD, WR, poisoned
                              ATOMIC) and has had none. Tag, source, lane, kind,
                              error code, state and DRS poison match the request.
                              A RD responds only after its read data, a WR only
                              after its write response.
``single_atomic_issue``       An atomic issue is for a filled, unpoisoned ATOMIC
                              that was never issued, with its own tag, source,
                              line, offset, operation and size. A forwarded issue
                              has made no memory read, a normal one has its read
                              data and carries its memory poison.
``single_read``               A read command is for a RD or unpoisoned ATOMIC that
                              has made no read and no atomic issue, on the channel
                              of its line.
``single_write``              A write command is for a filled WR (with its poison)
                              or an ATOMIC whose done reported ``wrote``, and
                              comes once.
``same_line_issue_order``     When an entry issues a read, write or atomic, every
                              older live entry of the line has already issued (or
                              answered) or issues in the same cycle.
``read_after_write``          A read never issues while an older entry of the line
                              still has a write pending or unacknowledged. An
                              ATOMIC counts as a writer until its done reports
                              ``wrote = 0`` or its write response returns.
``same_line_write_order``     A write never issues before the write of an older
                              writer of the line.
``same_line_atomic_order``    An atomic issue never passes an older unpoisoned
                              ATOMIC of the line.
``entry_free``                An allocation takes an entry number below
                              ``TRACKERS`` that belongs to no live request, and
                              the two lanes never take the same entry in one
                              cycle.
``idle_only_when_empty``      ``idle`` is never asserted while a request is live.
``drain_to_idle``             After ``DRAIN_BOUND`` consecutive fair cycles,
                              ``idle`` is asserted.
============================  ====================================================

A request is live from its allocation until its last event: the response
handshake for RD, WR and poisoned ATOMIC, atomic done with ``wrote = 0``, or
the write response after a done with ``wrote = 1``. A cycle is fair when no
lane is valid, every ready input is high, and every completion and fill that
is owed arrives (one per channel and lane per cycle). Together, a single
response, a live request that is never dropped while the tracker is busy and
the drain to idle give exactly one response per request.

Covers show that the proofs are not vacuous. Each must be reached:

=============================  ==================================================
Cover                          Situation
=============================  ==================================================
``reach_full``                 all four entries live
``reach_same_cycle_pair``      both lanes allocate the same line in one cycle
``reach_forwarded_atomic``     an atomic issue with ``forward = 1``
``reach_retire_at_compare``    a request hits the tail of its line in the cycle
                               the tail retires (raised in the link stage cycle)
``reach_retire_at_link``       the tail retires in the cycle after the hit, while
                               the request is in the link stage
``reach_drained``              work was done and the tracker drained to idle
=============================  ==================================================

The two retire covers are the case where the line CAM must recheck the tail
against retirement. Both traces were read: the link stage finds the tail gone
(``cam_alive = 0``) and makes the new request the head of its line.

Results
-------

All tasks below ran in one ``make formal`` call on a shared machine, on the tracker with its coherence and bias logic. The
bounded tasks use ``abc bmc3`` after ``scorr`` and ``dc2`` have reduced the
model, the cover task uses ``smtbmc`` with Yices.

=========  ======================================  =======  =========  ======  ========
Task       Assertions                              Kind     Depth      Result  Run time
=========  ======================================  =======  =========  ======  ========
response   ``single_response`` (both lanes),       bounded  11         pass    60 s
           ``single_atomic_issue``,
           ``single_read`` and ``single_write``
           (both channels)
order      ``same_line_issue_order``,              bounded  11         pass    50 s
           ``read_after_write``,
           ``same_line_write_order``,
           ``same_line_atomic_order``
entries    ``entry_free`` (both lanes),            bounded  11         pass    57 s
           ``idle_only_when_empty``
drain      ``drain_to_idle`` with                  bounded  44         pass    195 s
           ``DRAIN_START = 2``,
           ``DRAIN_BOUND = 40``
cover      all six covers                          cover    36         pass    370 s
=========  ======================================  =======  =========  ======  ========

No assertion failed on the tracker RTL, so no counterexample was found.

Every bounded run starts from reset. Depth counts cycles including the reset
cycle, and requests can be allocated from cycle 2 on. A bounded pass means
that no trace of that length violates the assertions, and nothing beyond that
depth. The cover steps show what fits: a same-line pair in cycle 2, all four
entries live in cycle 4, the two retire cases in cycles 6 and 7, and the first
forwarded atomic issue only in cycle 12.

The drain task leaves the environment free for the first ``DRAIN_START = 2``
cycles after reset and fair from then on, so it covers the requests allocated
in cycle 2 (up to two, one per lane) with any operation, line and poison, and
any completion values. Three other settings were run and are not part of the
task:

* ``DRAIN_START = 10`` with ``DRAIN_BOUND = 24`` failed. The trace shows no
  deadlock, only a chain of three requests on one line whose last atomic was
  still writing.
* ``DRAIN_START = 3`` (up to four requests) with ``DRAIN_BOUND = 40`` failed
  the same way. Four requests on one line (WR, RD, ATOMIC, WR) retired in
  cycles 12, 20, 36 and 44.
* ``DRAIN_START = 3`` with ``DRAIN_BOUND = 50``, and ``DRAIN_START = 4`` or
  ``6`` with ``DRAIN_BOUND = 60``, were stopped after 8 to 15 minutes without
  a result.

Unbounded proofs were tried with ``abc pdr``, on all safety assertions
together and on the order and entry groups alone (also with at most two
requests in flight). None of them converged in runs of 5 to 12 minutes, so
they are not part of the run. k-induction was not tried,
because the linked ready queues and the free list would need many helper
invariants.

Negative checks
---------------

Each assertion was shown to fail on a copy of the RTL with one line changed,
with the other assertions of the harness removed. The copies live in the build
folder only.

============================  ====  ==============================================
Assertion                     Step  Change
============================  ====  ==============================================
``single_response``           7     response register stays valid after its
                                    handshake
``single_atomic_issue``       10    atomic issue carries the inverted tag
``single_read``               7     read command register stays valid after its
                                    handshake
``single_write``              7     write command register stays valid after its
                                    handshake
``same_line_issue_order``     8     line CAM makes every new request a head
``read_after_write``          8     the same CAM change
``same_line_write_order``     8     the same CAM change
``same_line_atomic_order``    12    the same CAM change (run to depth 14)
``entry_free``                3     free list reset load repeats the two offered
                                    entries
``idle_only_when_empty``      3     ``idle`` asserted with one entry still valid
``drain_to_idle``             43    the retire queue port never retires
============================  ====  ==============================================

The atomic order mutation fails only in cycle 12, beyond the depth of the
order task, so the task as run would not catch it. The other mutations fail
within the depth of their task.

What is not proved
------------------

* Any property beyond the stated depth, and any size other than four
  entries, two lines and four tags per host. At depth 11 no forwarded atomic
  issue is reached.
* Drain with more than the two requests of cycle 2. A request that hits a tail
  retiring in the same cycle arises only later, so a lost wake-up in that case
  would escape the drain task.
* Timing of the forwarded atomic successor (two cycles after its
  predecessor), the error log, event pulses and ``init_done``. The bound
  checker ``ak_tracker_chk`` and the unit testbench cover these.
* Registers without a reset read before they are written (see above).
* Snoops, dirty landings, writebacks, victim recalls, the bias waiter lists,
  drains and flip entries. The stand-ins above never start them, so the
  proofs cover the tracker's request path with its filter pass only. The
  unit testbench and the top-level tests cover the rest.

Running
-------

``make formal`` calls ``formal/run.sh``, which runs every task of every
``.sby`` file under ``formal/`` with the build folder ``$BUILD_DIR`` (default
``build/formal``). It prints one line per task with its result and run time,
and exits 1 if any task fails, errors or ends without a result. A failing
bounded task leaves its trace in ``<task>/engine_0/trace.vcd`` under the build
folder.

In simulation, ``formal/tracker/props.f`` adds the reference model and its
bind. Its drain assertion uses ``DRAIN_BOUND = 12 * TRACKERS + 16`` by
default. That value is not proved at full size, and a testbench with random
memory latency rarely produces the long fair stretch the assertion counts.
