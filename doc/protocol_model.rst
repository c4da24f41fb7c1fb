Protocol models
===============

We check the snoop, flip and eviction protocol with two Murphi models run by
rumur. Both use the smallest size at which requests collide: two hosts, two
lines of one 4 KB page, and a snoop filter with a single way, so the two lines
share one set and a read of one line evicts the other.
``formal/protocol/run.sh`` builds and runs both, and exits non-zero on any
violation or when rumur or the C compiler is missing. Build products go to
``MODEL_BUILD_DIR`` (by default ``build/model`` beside the repository).

The message model
-----------------

``ak_msg.m`` sees the block from the host ports. Each host has a cache (I, S, E
or M with a one-bit value), one outstanding request and a queue of writebacks
and snoop responses. The device side keeps one chain per line, the page bias
and lock with its waiters, the filter way, snoop tags with quarantine, the flip
sequencer and the set invalidation. Each device step (allocation, filter pass,
snoop issue, response match, execution with its memory write and response) is
one atomic rule.

Messages modelled:

* Req: ``RD_S``, ``RD_E``, ``EVICT``
* RwD: ``WR``, ``WR_EVICT`` and ``ATOMIC`` (one abstract update that adds one
  to the value, or a failing compare that changes nothing)
* NDR: ``CMP`` for writes and writebacks
* DRS: data, granted state (I, S or E) and poison
* BISnp: ``INV`` and ``INV_SET``
* BIRsp: clean, or dirty with the line

Requests are issued from I only (no upgrade from S), and the uncached ``RD``
is left out to keep the run under five minutes. Egress to a host is one FIFO,
which gives snoop-after-response ordering. Writebacks and snoop responses
share one FIFO from each host, so a response is processed only after every
writeback the host sent before it. A message that the receiving state does
not expect stops the model with an error.

A host takes a snoop that has already timed out in one of two ways. It
either answers late like any snoop, or it stays silent: it drops what the
snoop covers and sends nothing, so the tag stays quarantined to the end of
the run. Only a silent host's writeback of a line granted to it again can
meet its quarantined tag. A late answer leaves the host's FIFO ahead of any
later writeback and frees the tag first.

A quarantined tag carries a match bit, set at the timeout. While it is set,
the tag covers its line (``INV``) or every line of the set (``INV_SET``) in
the ``WR_EVICT`` check. A filter pass that grants the tag's host a covered
line exclusive clears it. The tag stays quarantined, so a late answer is
still discarded.

The pipeline model
------------------

``ak_pipe.m`` keeps the hosts and messages of the message model and splits the
device into its tables and stages:

* tracker pools: two general entries, one internal entry (evictions and flip
  invalidations) and a one-entry writeback reserve per host
* line chains in which an entry that has responded stays in the line CAM until
  its own AXI write response has arrived
* the filter pass in two steps (read and decide, then write) with one pass in
  flight per set, and the recall of a victim through an internal entry that
  makes its own pass
* AXI memory with one write in flight per line, where a read may be served
  before an earlier write lands
* forwarding of the full line to a linked successor, and the wait for the
  predecessor's write response otherwise
* the page lock with its waiters, linked one per step after unlock
* the snoop engine with timeout, quarantine and the match bit of the message
  model, cleared at the pass write of an exclusive grant, and the set
  invalidation (both exercised only when the fault budget is raised, see
  Bounds)

Every stage is its own rule, so the model covers every relative timing of the
units, which includes every cycle-accurate schedule. The two lanes' same-cycle
CAM search is not modelled separately, because the link stage takes the tail
that is current when it links.

Properties
----------

Both models carry ghost state: a golden value and a poison bit per line, which
every committed operation updates in commit order, and per host and line a flag
for a copy whose snoop timed out (an orphan). A copy stays an orphan until
the host has taken every timed-out snoop of its line, so a grant queued ahead
of such a snoop also gives an orphan. An ``INV_SET`` timeout orphans every
line of the set at its host. It poisons nothing, so a modified line that the
host holds or has queued for writeback is lost, and the golden value of that
line falls back to the last value written to memory. They check:

* no host keeps stale data: every valid copy that is not an orphan equals the
  golden value (while the line is poisoned, it must be under a live snoop or
  an upgrade)
* single writer: a host in E or M is the only holder
* inclusion: every held line is in the filter way or under a live snoop
* ownership: the device never writes a line that a host holds in E or M, and
  writes or atomics find no holder at all
* data: every device read sees the golden value and poison state, and memory
  equals the golden value once nothing is pending on the line
* order: same-line host requests take effect in allocation order
* progress: every activity in the models is bounded, so a state that is not
  drained (every request answered, no snoop live) and has no step that
  changes it is a deadlock, which rumur's stuttering check reports. A drained
  state may keep the quarantined tag of a silent host, because the
  quarantine bound that releases it is not modelled.

A timeout is only allowed while the snoop is still waiting at the host. A
response that the host has sent and the block has not processed is never timed
out, so a blocked response path shows up as a deadlock. We first used rumur's
``liveness`` property for progress, but its proof ran at a few hundred states a
second, far too slow for millions of states.

Bounds
------

Both models start with one host holding line 0 exclusive and allow two host
requests in total. The message model allows one host-to-device flip or one
fault, not both in one run. The fault is an ``INV`` timeout, or a double-bit
filter error whose ``INV_SET`` may also time out at one of the hosts. The
pipeline model allows one flip and no fault, because timeouts and set
invalidations are covered by the message model. A host stores once per
ownership, so a lost writeback always changes the value, and a host write
always writes a value different from the current one. Hosts evict and answer
snoops without bound. A chain holds up to three entries, a queue four
messages, and there are three snoop tags.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - run time (2 threads)
   * - ``ak_msg.m``
     - 3,596,864
     - 116 s
   * - ``ak_pipe.m``
     - 2,588,044
     - 93 s

We measured these with ``make model`` on a shared machine under load from
other jobs. The whole target, both builds included, took 5 minutes. The
``INV_SET`` timeouts and silent hosts took the message model from 2,079,000
states to 3,596,864. The pipeline model never reaches them, so its count is
unchanged.

Left out
--------

* a flip and a fault in one run, and an ``INV`` timeout together with a
  double-bit error (the negative check of the quarantine rule raises the fault
  budget to two)
* the uncached ``RD`` and upgrades from S in the message model, and faults in
  the pipeline model
* timeouts of the ``INV_SET`` at both hosts in one run, and the release of a
  quarantined tag by the quarantine bound
* a host that takes an ``INV`` after the grant that followed it, because
  egress to a host is one FIFO
* the bias cache and its fills, the hot-page counter and the accelerator port
* poisoned host write data and error responses from ingress
* the atomic unit's successor slot and the operand buffer
* partitions, quotas and per-host snoop caps of the 2H build

Decisions
---------

We had to fix these points to write the models. Each is a rule the
specification states, or a narrower one where noted.

* A host sends at most one request or writeback per line at a time. It sends
  nothing for a line while its own ``WR_EVICT`` or ``EVICT`` of that line waits
  for ``CMP``, and it evicts no line with a request outstanding. Without this, a
  host's ``RD_S`` can overtake its own writeback or an upgrade its own
  ``EVICT``, and the host ends with stale data. The specification also lets
  ``RD``, ``WR`` and ``ATOMIC`` of one host to one line be in flight together,
  and the models leave that out, since each host has one outstanding request.
* A poisoned DRS grants I. A host that asked ``RD_E`` from S drops its copy.
  (An earlier version of the message model with upgrades found the S copy
  kept after a poisoned upgrade.)
* On a snoop timeout the line is poisoned even if the silent host held it
  clean, because the block cannot know.
* A ``WR_EVICT`` is checked against the filter before any merge. Its data is
  discarded (with ``CMP`` and a log entry) when a quarantined snoop of the
  host still covers the line, or when the host is neither the exclusive holder
  nor under a live ``INV`` or ``INV_SET`` for the line.
* A quarantined ``INV`` stops covering its line, and a quarantined ``INV_SET``
  every line of the set, at the first filter pass that grants the host a
  covered line exclusive.
* A dirty writeback merges into the line's active chain entry when that entry
  waits for its filter pass (also when refused by a locked set) or has a snoop
  to the host to send or outstanding.
* An ``EVICT`` finding an active chain entry completes at once with ``CMP`` and
  takes no tracker entry. Its presence bit is left for the next pass.
* An entry stays in the line CAM after its response until its own write
  response has arrived and every entry ahead of it in the chain has left.
* The page stays locked to new arrivals until the last waiter is linked.
* A full set does not hand its victim's holders to an eviction entry. The
  requester is refused, and a recall entry is linked on the victim's line
  like any request. It makes its own pass, which snoops every holder and frees
  the way, so the filter keeps the victim until a pass in chain order removes
  it. The plan first moved the holders at the requester's pass, which needed a
  line CAM search of the victim and a link in the same step. With neither, a
  request to the victim's line allocated between the pass and the link finds
  no holder and writes while the host holds the line.
* Internal entries write merged dirty data whatever the dirty-mark rule says.

Negative checks
---------------

``run.sh --negative`` clears each fix switch (a ``const`` at the top of a
model) on a copy in the build directory and requires a violation. The
quarantine switch is run with a fault budget of two and the reserve switch
with a single general tracker entry, because their failures need that. The
results below come from our runs of such copies, each stopping at the first
counterexample found. With two threads that need not be the same one in
every run, so a row may give two results.

.. list-table::
   :header-rows: 1

   * - switch (model)
     - rule it enables
     - result with the switch cleared
   * - ``LOCK_WAITERS_UNLINKED`` (msg)
     - requests that meet a locked page are not linked into a chain
     - deadlock of a lock waiter, the flip and its invalidation, or a filter
       entry on a device-biased page
   * - ``DIRTY_MARK`` (msg)
     - merged dirty data is written before its owner retires
     - memory stale after ``RD_S`` recalls a modified line
   * - ``SET_INV_WAITS_GRANTS`` (msg)
     - ``INV_SET`` waits until no entry holds a way of the set
     - a held line with no filter entry
   * - ``MERGE_BEFORE_PASS`` (msg)
     - a dirty writeback merges into an entry awaiting its pass
     - a read of stale memory
   * - ``WRITEBACK_FILTER_CHECK`` (msg)
     - a ``WR_EVICT`` from a host that no longer owns the line is discarded
     - memory differs from the serial value
   * - ``WRITEBACK_QUARANTINE_CHECK`` (msg)
     - a ``WR_EVICT`` from a host with a quarantined snoop is discarded
     - memory differs from the serial value
   * - ``GRANT_ENDS_QUARANTINE`` (msg)
     - an exclusive grant ends the writeback match of the host's quarantined
       tags for the line, or for the set of an ``INV_SET``
     - memory differs from the serial value (a silent host whose ``INV`` or
       ``INV_SET`` timed out is granted the line exclusive, and its writeback
       of the modified line is discarded)
   * - ``WRITEBACK_RESERVED`` (pipe)
     - writebacks take an entry from the host's reserve
     - deadlock of a snoop response behind a writeback
   * - ``RECALL_OWN_PASS`` (pipe)
     - a victim keeps its way until its recall entry's own pass
     - a write to a line a host may write, or memory that differs from the
       serial value (the switch cleared takes the way at the requester's pass
       and links the eviction entry after it)
   * - ``CAM_UNTIL_WRITE_DONE`` (pipe)
     - an entry stays in the CAM until its write response
     - a read of stale memory
   * - ``LOCK_UNTIL_LINKED`` (pipe)
     - the page stays locked until the last waiter is linked
     - same-line requests out of allocation order
   * - ``EVICT_CMP_AT_ONCE`` (pipe)
     - an ``EVICT`` meeting an active chain entry completes at once
     - deadlock of a snoop response behind an ``EVICT``

Directed tests from counterexamples
-----------------------------------

Each counterexample is kept as a stimulus file
``dv/tests/cases/protocol_<name>.yaml`` for the top-level tests to replay. A
file is a YAML mapping with these keys:

``name``
  the case name, equal to the file name without ``protocol_`` and ``.yaml``
``build``
  ``2h`` (both hosts are host ports)
``config``
  optional register settings (``snoop_timeout`` in cycles)
``initial``
  host cache states set up before the steps, as a list of
  ``{host, line, state, value}``. The testbench reaches them with ordinary
  requests and stores.
``steps``
  the stimulus in order, each a mapping with one action key:

  * ``send``: a host message with ``host``, ``line`` and, for ``WR``,
    ``value``. Messages are ``RD``, ``RD_S``, ``RD_E``, ``WR``, ``ATOMIC``
    (add one), ``CAS_FAIL`` (a compare that fails), ``WR_EVICT`` (carrying the
    host's line) and ``EVICT``. An optional ``during_pass_of: {host, line}``
    asks for the message to be allocated while that request is between its
    filter read and write.
  * ``store: true``: a host-local store to a line held E, with ``host`` and
    ``line``. The new value is the old one plus one.
  * ``hold_snoops`` and ``release_snoops``: the named host stops and resumes
    taking snoops. A held snoop is answered at release from the cache state
    at that time.
  * ``wait``: wait for an event at the ports: ``response`` (with ``host``,
    ``kind`` and ``line``), ``snoop`` (with ``host``, ``kind`` and ``line``),
    ``timeout`` (a snoop timeout in the error log), ``flip_done`` (the bias
    table write of the page) or ``idle`` (nothing in flight).
  * ``inject: double_bit_error`` with ``line``: an uncorrectable error in a way
    of that line's filter set, seen by the next pass to the set.
  * ``flip: to_device``: a host-to-device flip of page 0, started through the
    hot-page threshold.
  * ``fill_tracker``: ``{host, line, send}``. The host sends that request to
    the line until the tracker has no general entry left.
  * ``memory_delay``: a line number. The memory model holds every write to
    that line until a later read of the line has returned.

``expect``
  a list of outcomes that must hold after the last step: ``memory``
  (``line``, ``value``, ``poison``), ``host`` (``host``, ``line``, ``state``,
  ``value``), ``response`` (``host``, ``kind``, ``line``, ``value``,
  ``grant``, ``poison``), ``no_timeout``, ``log`` (an error-log class that
  must be present) and ``order`` (same-line commits in the tracker's commit
  monitor, as ``{host, line}`` in order).

Lines are line 0 and line 1 of page 0, which share one filter set. Hosts are
0 and 1, and a host answers every snoop it takes at once from its cache
state. Every line starts at value zero in memory.
