Formal checks
=============

We check the request tracker, the host egress, the snoop filter's pass
decision and the memory write side with SymbiYosys. Each harness sits on the
ports of one unit, drives every input from free solver variables and
constrains them only by the rules of the unit's interfaces. Every harness but
the write side's looks only at ports, so it survives changes to the unit's
internals.

The proof tools take only immediate assertions or a clocked assertion of one
expression, so each harness computes a flag per property and asserts it. The
same properties are concurrent assertions in the unit's bound checker
(``ak_tracker_chk``, ``ak_host_egress_chk``, ``ak_snoop_filter_chk``,
``ak_mem_write_side_chk``), which runs in every simulation, except the
tracker properties that need its reference model (see below).

Request tracker
---------------

The harness ``formal/tracker/ak_tracker_formal.sv`` instantiates
``ak_tracker`` with ``TRACKERS = 4`` and feeds all its ports into a reference
model, ``ak_tracker_shadow``. The model keeps its own record of every entry
(request fields, fill, memory commands and completions, atomic issue and done,
snoop, landing, response) and of the same-line allocation order.

The harness relies on these tracker ports and interfaces: ``alloc0`` and
``alloc1`` (``ak_alloc_if``), ``filter`` (``ak_filter_if``), ``snoop``
(``ak_snoop_if``), ``bias`` (``ak_bias_if``), ``bias_flip``
(``ak_bias_flip_if``), ``rd_cmd0``, ``rd_cmd1``, ``wr_cmd0``, ``wr_cmd1``,
``cpl0``, ``cpl1``, ``amo``, ``rsp0``, ``rsp1``, ``elog``, ``cfg`` and
``idle``.

What the harness leaves free and what it constrains:

=======================  ==================================================
Item                     Value in the proofs
=======================  ==================================================
Entries                  ``TRACKERS = 4``
Lanes                    lane 0 from host 0, lane 1 from host 1
Line addresses           two (0 and 4), one on each memory channel and both
                         on one page
Tags                     four per host
Operations               RD, WR and ATOMIC, each with or without poison
Configuration            ``quota_max = 4`` on both lanes, no internal reserve
Snoop filter             free ``pass_ready`` per bank. A result comes for a
                         pass taken in an earlier cycle, in any order, at
                         most two a cycle and never two for one entry. Its
                         status is done, full, locked or set error, its
                         holders, exclusive holder, held way, set and way are
                         free. A refused pass names no holder. The grant is
                         ``GrantI``, as for every uncached operation.
Back-invalidate engine   free ``req_ready``. A landing is offered only for a
                         snoop that may land and has an exclusive target,
                         once, and held until taken. Done comes for an
                         outstanding snoop, after its landing, with ``dirty``
                         set exactly when a line landed and free ``poison``
                         and ``timed_out``.
Bias unit                free lookup and cacheable ready, results, fill and
                         lock releases and verdicts. The answer to a lookup
                         is the result two cycles after it (decided in the
                         next cycle, then held in the unit's answer
                         register), and a verdict comes in the cycle after
                         its resolve. While some request of the page waits
                         in a list, the answer of a new lookup joins that
                         list, as the bias unit keeps a page's waiters in one
                         fill buffer or lock. Lane 1 joins the list of a
                         lane 0 lookup of the same cycle that waits. A
                         verdict links the head or leaves it in its own
                         list. A drain request is held until taken.
Memory and atomic unit   free ready. A completion comes once for a command
                         taken in an earlier cycle. Atomic done comes in
                         issue order, two or more cycles after issue.
Responses and error log  free ready
=======================  ==================================================

The harness never sends a WR_EVICT or EVICT, a victim recall (``PassVictim``)
or a flip probe or recall. Those allocate internal entries that no port
shows, so a port-level model cannot tell them from a lost entry. The unit
testbench and the top-level tests cover them.

Registers without a reset start at zero (``setundef -zero -init``), so the
proofs do not show that the tracker never reads such a register before it is
written. The Verilator build of the testbench starts every register from a
random value.

Properties of the tracker
~~~~~~~~~~~~~~~~~~~~~~~~~

============================  ====================================================
Assertion                     Statement
============================  ====================================================
``single_response``           A response handshake is for a live request that
                              expects one and has had none, after its snoop is
                              done. Tag, source, lane, kind, error code, state
                              and poison match the request. A RD responds once
                              its read data or a landed line is in, with the
                              poison of the line it returns.
``single_atomic_issue``       An atomic issue is for a filled, unpoisoned ATOMIC
                              that was never issued and whose snoop is done,
                              with its own fields and the poison of its line.
``single_read``               A read is for a RD or unpoisoned ATOMIC that made
                              no read, no atomic issue and took no landed line.
``single_write``              A write is for a filled WR, an ATOMIC whose done
                              reported ``wrote``, or an entry that holds a
                              landed or timed-out line, once, with no snoop of
                              the entry outstanding.
``single_snoop``              A snoop is for a live entry with none outstanding,
                              on its own line, with its exclusive targets among
                              its targets, and lands a dirty line unless it is
                              for a WR.
``single_pass``               A filter pass is for an entry with no pass
                              outstanding.
``same_line_issue_order``     An entry issues only once every older live entry
                              of its line has issued or answered.
``read_after_write``          A read never passes an older pending write of its
                              line, a landed or timed-out line included.
``same_line_write_order``     A write never passes the write of an older writer.
``same_line_atomic_order``    An atomic issue never passes an older ATOMIC.
``no_write_while_held``       No memory write of a line goes out while a snoop
                              of that line with an exclusive target is
                              outstanding.
``entry_free``                An allocation takes a free entry below
                              ``TRACKERS``, never the same one on both lanes.
``idle_only_when_empty``      ``idle`` is never asserted while a request is live.
``drain_to_idle``             After ``DRAIN_BOUND`` consecutive fair cycles,
                              ``idle`` is asserted.
============================  ====================================================

A request is live from its allocation until its last event: its response, its
atomic done and its memory write, whichever it owes. An entry with a landed or
timed-out line owes a write. A cycle is fair when no lane is valid, every
ready is high, every owed fill, completion and atomic done arrives, every
owed filter result arrives with status done (two a cycle at most), an owed
snoop done arrives, and the bias unit answers host bias and releases every
list.

Together, a single response, a live entry that is never dropped while the
tracker is busy and the drain to idle give exactly one response per request.

In simulation, ``ak_tracker_chk`` asserts ``single_snoop_per_entry``,
``snoop_done_once`` and ``no_write_while_held`` on the ports. The other
tracker properties need the reference model, which ``formal/tracker/props.f``
binds into every ``ak_tracker``. That file list is not in the test jobs, so
those properties do not run in the top-level tests.

Host egress
-----------

The harness ``formal/egress/ak_egress_formal.sv`` instantiates
``ak_host_egress``. Its tracker, error, atomic and snoop inputs are free and
hold each message stable until it is taken. Line data comes exactly one cycle
after an accepted read. Ready and credit returns on NDR, DRS and BISnp are
free, with no more credits returned than the counters hold. A free tag, held
constant, is watched.

=====================  =========================================================
Assertion              Statement
=====================  =========================================================
``ndr_sent_once``      An NDR leaves only while an NDR message taken in an
                       earlier cycle is still held (tracker Cmp or Err, or an
                       error response).
``drs_sent_once``      The same for DRS (tracker DRS or atomic old value).
``ndr_tag_sent_once``  An NDR with the watched tag leaves only while a message
                       with that tag is held.
``drs_tag_sent_once``  The same for DRS.
``ndr_progress``       A held NDR message leaves within four cycles while the
                       link is ready and has a credit.
``drs_progress``       The same for DRS.
=====================  =========================================================

The first four show that nothing is duplicated or made up between the
tracker and the link, the last two that nothing taken is lost.
``ak_host_egress_chk`` asserts the per-channel and progress properties in
simulation. The watched-tag properties need a free constant and are in the
proof only.

Snoop filter
------------

The filter state of one set is ways of a tag, a presence vector and an
exclusive flag, and every pass of a set reads it and writes back the decision
of ``ak_filter_decide`` before the next pass of the set reads it (the set
hazard check of the pass pipeline). The harness
``formal/filter/ak_filter_excl_formal.sv`` takes the decision module at
``FILTER_SETS = 64``, the smallest size the tests use, with a free set and a
free pass. It assumes that the set is sound (no line in two ways, and an
exclusive way with exactly one holder) and asserts:

=============================  ================================================
Assertion                      Statement
=============================  ================================================
``one_exclusive_holder``       After the pass, every exclusive way of the set
                               has exactly one holder.
``allocate_only_new_line``     An allocation never finds its line already in
                               the set. Tags are written only by allocations,
                               so no line comes to sit in two ways.
``exclusive_snoop_single``     The pass names at most one exclusive target.
``exclusive_snoop_targeted``   The exclusive target is among the snooped hosts.
``exclusive_grant_alone``      A GrantE snoops every other holder of the line.
=============================  ================================================

This is the induction step of "at most one exclusive holder per line" for
every pass. The base case is the cleared filter after reset. Set invalidation
clears a whole set and is not part of this proof, and neither is the set
hazard check that keeps two passes of a set from overlapping. The proof was
shown to fail on a copy of the decision module in which a shared read leaves
the way exclusive. ``ak_snoop_filter_chk`` asserts the two result
properties in simulation.

Memory write side
-----------------

``formal/mem/ak_mem_ahead_formal.sv`` instantiates ``ak_mem_write_side`` with
every input free, line buffer data one cycle after the read, and counts AW
handshakes less W handshakes at the ports. Every burst is one beat, so this
is the count that the design keeps in ``aw_ahead_q``. ``aw_ahead_bounded``
proves that it never passes ten and that no W leaves before its AW.
``ak_mem_write_side_chk`` asserts the same bound in simulation.

The proof is unbounded, by k-induction with ``smtbmc`` and Yices. The port
count alone is not inductive, so unlike the other harnesses this one reads
the design's queue counts and counters by hierarchical reference and asserts
four invariants beside the bound:

========================  ====================================================
Assertion                 Invariant
========================  ====================================================
``ahead_matches_design``  The port count equals ``aw_ahead_q``.
``queues_within_depth``   The AW, write command and W queue counts and
                          ``w_reserved_q`` are within their queue depths.
``commands_balance``      AW queue count + ``aw_ahead_q`` = write command
                          queue count + ``w_reserved_q``. Both queues are
                          pushed in the same cycle.
``reserved_balance``      W queue count + pending slot read + pending table
                          data = ``w_reserved_q``, and at most one is pending.
========================  ====================================================

Together they hold the count to at most eight (four commands queued and four
W slots reserved). Induction closes at depth 1. The base case runs 12 steps
because the count first reaches eight in step 10. The task takes 5 to 6 s.

We checked on copies outside the tree that the proof can fail:

* ``AHEAD_LIMIT = 7`` fails in step 10 and ``AHEAD_LIMIT = 3`` in step 6,
  while 8 passes, so the bound is tight.
* An ``aw_ahead_q`` of 3 bits fails in step 10 on ``ahead_matches_design``
  and ``commands_balance``.
* Mutant m05 narrows the counter to 7 bits and passes. The count never
  passes eight, so the narrow counter equals the wide one in every reachable
  state. m05 is an equivalent mutant, and this proof stands in place of its
  waiver.

Results
-------

The tracker tasks below were run with ``sby`` after the move of the bias
answer to its register, all six at once on 8 cores with little other load
(load average 6 to 8, mostly these runs). Their times are in the Time
column. For the egress, filter and write side tasks that column holds the
times of an earlier run on a machine with a load of 30 to 35. Then every
task that ``make formal`` runs was run through it, with ``JOBS=4`` and
``TASK_LIMIT=1200``, while another tree's tests and ``paths`` task shared
the machine (load average 8 to 10). Those times are in the last column, and
the Result column is that of this run for every task but ``paths``. The
bounded tracker and egress tasks use ``abc bmc3`` after ``scorr`` and ``dc2``
have reduced the model, the filter task ``smtbmc`` with Bitwuzla, and the
write side and the covers ``smtbmc`` with Yices.

=====================  ==============================  ==========  ==========  ========  ============
Task                   Assertions                      Kind        Result      Time      make formal
=====================  ==============================  ==========  ==========  ========  ============
tracker ``response``   single response, atomic issue,  depth 11    pass        186 s     108 s
                       read, write, snoop, pass
tracker ``order``      the four order properties,      depth 11    pass        172 s     95 s
                       ``no_write_while_held``
tracker ``entries``    ``entry_free``,                 depth 11    pass        164 s     89 s
                       ``idle_only_when_empty``
tracker ``drain``      ``drain_to_idle``               depth 44    pass        394 s     604 s
tracker ``cover``      the six covers of the earlier   cover 36    pass        191 s     131 s
                       harness
tracker ``paths``      ``reach_bias_link``,            cover 16    no result   stopped   not run
                       ``reach_dirty_write``                       after 15    at 913 s
                                                                   minutes
egress                 the six egress properties       depth 12    pass        197 s     9 s
filter ``exclusive``   the five filter properties      one pass    pass        31 s      2 s
mem ``ahead``          ``aw_ahead_bounded`` and its    unbounded   pass        6 s       6 s
                       four invariants
=====================  ==============================  ==========  ==========  ========  ============

The write side row is from its k-induction harness, which replaced an
``abc pdr`` proof of the port count alone. That proof took from 33 s to more
than 1,800 s on the same commit and failed CI on its time limit. Its last
column is from a ``make formal JOBS=3`` run at a load average of about 12,
in which every task passed and the tracker's ``drain`` took 1,056 s.

The merged design, with the registered tracker flags and the per-host
merge places as well, was then run through ``make formal JOBS=8`` on an idle
machine. Every task passed: filter 3 s, egress 12 s, tracker ``entries``
135 s, ``order`` 148 s, ``response`` 155 s, ``cover`` 170 s, write side
155 s (still ``abc pdr``) and tracker ``drain`` 640 s. The limit of a task is now 1,800 s.

Every bounded run starts from reset, and depth counts cycles including the
reset cycle. A bounded pass means that no trace of that length violates the
assertions, and nothing beyond that depth. The filter task is complete for
one pass, because the decision has no state. The write side's bound holds
for every reachable state.

Before the bias rule on waiting pages was added, the order task failed in
cycle 8. Lane 0 allocated a WR and lane 1 a RD of the same line in one cycle.
The bias unit answered the WR with ``BiasLocked`` and the RD with
``BiasDevice``, so the RD was linked at once, became the head of its line and
read memory while the older WR still waited in the lock list. The tracker
links a waiter only when its verdict comes, so it keeps same-line order only
while the bias unit puts every later lookup of a page that has waiters into
the same list. The bias notes state that rule for ``ak_bias_if``, and
``ak_bias_waiter_chk`` asserts it on the bias unit in every top-level test and
in the bias unit testbench. The harness's bias stand-in assumes the same rule,
narrowed to its one page and to verdicts that never move a waiter to another
list.

When the bias answer moved into the unit's answer register, the order task
failed in step 9 with ``same_line_issue_order`` and ``read_after_write``. The
harness still applied the rule above to the result one cycle after a lookup,
while the tracker takes it two cycles after. In the trace, lane 0 allocated
an ATOMIC (entry 0) and lane 1 an ATOMIC (entry 1) of line 4 in step 2, and
lane 0 an ATOMIC of line 0 (entry 2) in step 3. In step 4 the link stage held
entries 0 and 1 with the answers of step 2: ``BiasMiss`` on fill buffer 4 for
entry 0, which waited, and ``BiasDevice`` for entry 1, which was linked at once
as the head of line 4. The harness checked these results against the lookup
of step 3 (lane 0 only), so lane 1's answer was left free. The bias unit
never gives it: lane 1's decision sees lane 0's take of the buffer in the same
cycle and joins it. Buffer 4 was released in step 5 and its verdict,
``BiasHost``, came in step 6, so entry 0 took lane 1's slot and was linked in
step 8, behind entry 1. In step 9 entry 1 sent its read while the older
ATOMIC of its line had not issued. The harness now applies the rule to the
result two cycles after the lookup, and the order task passes. As a negative
check, a copy of the RTL in which the tracker takes the answer one cycle after
the lookup (``stage_lookup_q`` loaded from ``lookup_valid``) fails the order
task in step 9 with the same two assertions.

The harness does not assume that a fill buffer or lock also catches the
lookups decided in the cycle after its last waiter left (see Answer register
in the bias notes). Leaving those answers free only adds behaviour, and the
order task passes without it at depth 11.

Unbounded proofs of the order and response properties were not run on this
harness. On the earlier, simpler harness ``abc pdr`` did not converge in runs
of 5 to 12 minutes, and k-induction would need helper invariants over the
linked ready queues and the free list. The egress properties were tried with
``abc pdr``, which proved two of the six and had not converged after six
minutes, so the egress task is bounded.

The drain bound ``DRAIN_BOUND = 40`` with ``DRAIN_START = 2`` was set for the
earlier harness, whose filter never asked for a snoop. The drain task passes
with it on this harness, with snoops, landings and dirty writes, at depth 44.

In the ``cover`` task every cover was reached: ``reach_same_cycle_pair`` in
step 2, ``reach_full`` in step 4, ``reach_retire_at_link`` in step 9,
``reach_retire_at_compare`` in step 10, ``reach_forwarded_atomic`` in step 15
and ``reach_drained`` in step 27.

The ``paths`` cover is not run by ``make formal`` and so not in CI: it had
no result after 15 minutes, the time that ``TASK_LIMIT`` gives a task in CI,
and a task without a result fails the run. Its tasks line in
``formal/tracker/ak_tracker.sby`` has no ``default`` tag, and
``formal/run.sh`` runs only the tasks tagged ``default`` of a file that tags
any. Run it by hand with ``sby -f ak_tracker.sby paths`` in
``formal/tracker``. Its last result, on this harness: ``reach_bias_link`` was
reached in step 6, so a bias waiter is linked by its verdict within the depth
of the proofs. The search for ``reach_dirty_write`` (a RD writes a landed
dirty line back) was stopped after 15 minutes in step 14 of 15, unreached. An
earlier run was stopped after 60 minutes in step 12. So it is not shown that
the bounded tasks, at depth 11, reach a landing followed by its write.

Each tracker assertion of the earlier harness was shown to fail on a copy of
the RTL with one line changed. Those negative checks were not repeated on
this harness, apart from the answer timing above. For
``no_write_while_held`` a copy of the RTL was run in which a WR with snoop
targets is queued for its memory write at its pass result instead of waiting
for the snoop done. The order task failed on it in step 8, with
``no_write_while_held_channel0``. No negative check was run for
``single_snoop`` or ``single_pass``.

What the proofs leave out:

* Any property beyond its depth, and any size other than four entries, two
  lines and four tags per host.
* WR_EVICT, EVICT, victim recalls and flip probes and recalls (see above).
* Set invalidation and the set hazard check of the filter.
* Registers without a reset read before they are written.
* The tracker properties that need the reference model do not run in the
  top-level tests (see above).
* The ``reach_dirty_write`` cover (see above).

With one task a core, a CI run takes as long as its longest task, here the
drain task or the write side task. ``TASK_LIMIT`` stops any task at 15 minutes, and such a task
counts as failed.

Running
-------

``make formal`` calls ``formal/run.sh``, which runs every task of every
``.sby`` file under ``formal/`` (only the tasks tagged ``default`` of a file
that tags any), up to ``JOBS`` at a time, in the build folder
``$BUILD_DIR`` (default ``build/formal``). Each task has a time limit of
``TASK_LIMIT`` seconds (default 1,800). The script prints one line per task
with its result and run time, and exits 1 if any task fails, errors, times
out or ends without a result. A failing bounded task leaves its trace in
``<task>/engine_0/trace.vcd`` under the build folder.
