Back-invalidate engine
======================

The engine (``ak_snoop_engine``, in ``rtl/snoop``) sends ``INV`` and ``INV_SET``
to each host's egress, matches the responses by host and tag, lands dirty
lines in the owning entry's slot, times out silent hosts and keeps the
quarantine. It is parameterized by ``HOSTS`` (1 or 2) and ``FILTER_SETS``.

Structure
---------

We keep 64 target slots, one per (request, target host). A request to both
hosts takes one slot of each. The slots are split between the hosts for good:
in the 2H build slots 0 to 31 belong to host 0 and 32 to 63 to host 1, which is
exactly the cap of 32 per target host, and in the 1H build host 0 owns all 64.
Each host has a free list of its slots and a free list of its 256 tags, both
loaded in reset, so nothing searches the slots for a free one.

.. csv-table::
   :header: "Module", "Contents"

   "``ak_snoop_engine``", "acceptance, slot table, slot release, set invalidation, done, events, writeback check of live slots"
   "``ak_snoop_resolve``", "response stage and its checks, dirty landing, arrivals, expiry read, timeout decision, resolution of one target a cycle, error log queue"
   "``ak_snoop_requests``", "request queues, one per set of target hosts, and the choice of the request that takes its slots"
   "``ak_snoop_host_tags``", "one per host: tag table, free tags, count of busy tags, quarantine table, its writeback check and the regrants that end it, recycling of retired tags"
   "``ak_snoop_issue``", "one per host: reverse translation stage, issue queue into egress, queue of slots waiting for ``sent``"
   "``ak_snoop_timer``", "in ``ak_snoop_resolve``: send time per slot, one slot checked a cycle"
   "``ak_snoop_free_list``", "free list loaded in reset, one take and one return a cycle"
   "``ak_snoop_engine_chk``", "bound checker of the engine"
   "``ak_snoop_resolve_chk``", "bound checker of the expiry registers"
   "``ak_snoop_host_tags_chk``", "bound checker of the busy count and the tagless flag"

The slot table is held in ``ak_snoop_engine`` and read by ``ak_snoop_resolve``
through flat ports. The resolve module returns the resolved slot and the
outcome so far, and the engine applies them to the slot states, the free lists
and the set invalidation.

A slot records its host (implied by its number), kind, line (the set for
``INV_SET``), tag, tracker entry, whether its host may answer dirty, the
request's ``land_dirty``, and its partner slot when the request has two. The
outcome of a two-host request so far (dirty, poison, timed out, partner
resolved) is written into the slot still open, so resolving a target reads
only its own slot.

A tag table entry is free, busy (with its slot), quarantined (with its
quarantine entry) or retired.

Normal operation
----------------

- A request enters a queue of its own set of targets (host 0, host 1 or
  both). Each queue holds as many requests as a host has slots (32 in the 2H
  build, 64 in the 1H build, parameter ``WAIT_DEPTH``). It takes its slots
  when every target host offers a slot and a tag, or a slot while the host
  is tagless (see Quarantine). One request a cycle takes its slots, chosen
  in turn among the queue heads that fit, so a host with no free slot or tag
  holds up only the requests that include it. Requests to the same set of targets take
  their slots in port order. A request whose queue is empty takes its slots
  in the cycle of its handshake when it fits.
- ``req_ready`` is low only while the queue of ``req.hosts`` is full. The
  tracker keeps at most 28 requests to a host in the engine in 2H (60 in 1H),
  so no queue can fill and the port is never refused, even while a host has
  run out of tags. The unit testbench builds the engine with
  ``WAIT_DEPTH`` = 4 to reach a full queue.
- In the cycle after acceptance the issue stage of each target host
  translates the line back to a host address and pushes the snoop into its
  issue queue, which drives ``bisnp.valid`` from the next cycle.
- At the bisnp handshake the slot number goes into a queue in egress order.
  Each ``sent`` pulse pops it, marks the slot on the link and records the send
  time.
- A BIRsp is taken by a round-robin choice between the hosts, one a cycle, and
  its tag entry is read in the same cycle. In the next cycle the response is
  judged and, unless it lands a dirty line, resolved. The timer stops when
  ingress reports the response taken on the host port (``arrived``), even if
  ingress then holds it behind writebacks.
- One target is resolved a cycle, by a matching response or by a timeout.
  When the last target of a request is resolved, both slots go back to their
  free lists and ``done`` is sent in the next cycle.

.. csv-table:: Latency with no backpressure
   :header: "From", "To", "Cycles"

   "request handshake, queue empty and room", "``bisnp.valid``", "2"
   "BIRsp handshake at the engine, ``RspI``", "``done_valid``", "2"
   "BIRsp handshake at the engine, ``RspIDirty`` with an immediate grant and a ready line buffer", "``done_valid``", "4"

Reverse translation
-------------------

The host address of an ``INV`` comes from the host's private window first and
then from the shared window (2H only), by the reverse of the specification's
translation. The 1H build uses window 0. A window hits when it is valid, the
line's offset from ``WIN_DBASE`` (modulo 2^20 granules) is below ``WIN_SIZE``,
and ``WIN_HBASE`` plus that offset stays inside the host address space. A line
in no window of the host still gets an ``INV``, through the private window
without the range check. The host then holds nothing at that address and
answers ``RspI``. The issue stage registers the accepted line and
translates it in the next cycle, with the engine's own copy of the windows.
That copy, like the engine's copy of ``QUARANTINE``, is registered from
``cfg``, so a translation sees the windows as they were in the cycle of
acceptance.

``INV_SET`` carries the set index in bits 6 and up and zeros elsewhere.

Responses
---------

A response is judged against the tag table as it stands when the response
reaches the engine.

.. csv-table::
   :header: "Tag", "Response", "Result", "Log"

   "busy, snoop on the link", "``RspI``, or ``RspIDirty`` from an exclusive holder of an ``INV``", "target resolved, tag freed", ""
   "busy, snoop on the link", "state 2 or 3", "dropped, snoop stays outstanding", "``ElogSnoopState``"
   "busy, snoop on the link", "``RspIDirty`` from a sharer, or to ``INV_SET``", "dropped, snoop stays outstanding", "``ElogSnoopState``"
   "quarantined", "any", "dropped, tag freed", "``ElogSnoopLate``"
   "free, retired, or busy with the snoop not yet reported sent", "any", "dropped", "``ElogSnoopTag``"

Every log entry carries the host as source, the snoop tag as tag and address
0. The log queue holds 4 reports. A report that finds it full is dropped and
pulses ``elog.lost``.

Dirty landing
-------------

A matching ``RspIDirty`` for a request with ``land_dirty`` = 1 raises
``land_valid`` with the entry while it sits in the response stage. After the
grant the line is written through ``lbuf_wr``, and the target is resolved in
the cycle after the write. While the landing waits, the response stage is
full and ``birsp.ready`` is low for both hosts, so every later response waits
in ingress. Its timer has stopped at its arrival, so the wait never makes it
time out. The poison bit of the response becomes ``done.poison``. With
``land_dirty`` = 0 nothing is written and the response counts as clean.

Timeouts
--------

The timer checks one slot a cycle, in turn, comparing the time since ``sent``
with ``SNOOP_TIMEOUT``. A slot is skipped while a response to it has arrived
and not yet been judged (a saturating count of 2 bits per slot), and a
malformed response restarts the count when it is judged. The check is taken
in the next cycle unless a matching response waits in the response stage or
an arrival for that tag comes in the same cycle. When another response sits
in the stage, the stage empties first, no response is taken, and the check
pointer waits one cycle. No response is taken in a cycle with a timeout to
judge.

The timer compares the slot whose send time it read in the cycle before, and
in that cycle the engine also reads the slot's tag, line, entry, partner and
outcome so far into registers. A timeout is then judged and resolved from
these registers, so no read of the slot table through the expired slot number
feeds the slot states, the tag table or the free lists. During the read cycle
a slot on the link can change only by an arrival, a matching response in the
stage or the resolution of its partner, and these updates are forwarded into
the registers. While the check waits for the stage nothing is resolved, so the
registers hold and only an arrival is applied.

A snoop therefore times out between ``SNOOP_TIMEOUT`` and ``SNOOP_TIMEOUT``
plus 128 cycles after it was sent (64 for one round, and at most one more
cycle for every timeout in the round). The specification states this bound.

On a timeout the target is resolved timed out, the tag is quarantined with its
line (or set), ``ElogSnoopTimeout`` is logged and ``snoop_timeout`` pulses. For
``INV_SET`` the host's bit is set in its context and reported in
``done_timed_out``.

Quarantine
----------

Each host has a quarantine table of 64 entries in the 1H build and 32 in the
2H build, written in timeout order at the host's timeout count modulo the
depth. The tag quarantined ``QUARANTINE`` timeouts ago is found at that many
entries behind the newest and is released (retired) by the timeout that
writes the new entry. With ``QUARANTINE`` = 0 the tag is retired at once. A late
response clears its entry and frees the tag.

Each quarantine entry also has a granted bit, cleared when the entry is
written. The engine registers the filter's results and picks out the passes
that grant ``GrantE`` to a host of the build. Two cycles after such a result,
every held entry of that host that covers the granted line has its granted
bit set: an ``INV`` entry of the same line, or an ``INV_SET`` entry of the
line's set. A granted entry stays quarantined for late responses but no
longer answers the writeback check. The entry keeps no list of lines, so one
grant in the set of an ``INV_SET`` entry ends its match for the whole set.
The host was dropped from every way of the set at the timeout, so an old copy
of another line of the set still fails the holder check in the tracker.

Retired tags are never used again while the host is not contained. While
``CONTAIN`` is set for the host, a sweep returns one retired tag a cycle to
the free list, after any tag freed by a response in that cycle.

Tagless snoops
--------------

A host that keeps timing out loses a tag to every timeout. We call a host
tagless while it has no free tag and no busy one, so that all 256 of its
tags are quarantined or retired. Each host keeps a count of its busy tags,
raised by a take with a tag and lowered by a matching response or a
timeout, and the host is tagless while its free list is empty and that
count is zero. Nothing searches the tag table for it.

A tagless host still offers its slots. A target that takes a slot of a
tagless host takes no tag and goes into the state ``SlotTagless`` instead of
the issue queue, so it never reaches egress and reports no ``sent`` and no
``snoop_sent``. The timer counts it as running and over its timeout at its
first check, whatever the send time held for the slot. Its timeout is
resolved as any other, so the tracker sees an ordinary timeout and
``snoop_timeout`` pulses, with these differences:

- ``ElogSnoopTimeout`` carries tag 0.
- No quarantine entry is written and the host's timeout count does not
  advance, so no quarantined tag is released by it.
- An arrival on the host port does not stop it, because the slot holds a
  stale tag number.

The timer reaches the slot within one round of 64 checks plus one cycle for
every timeout held in that round, so the target is resolved within 128
cycles of taking its slot. While it waits it is live in the writeback check
like any other slot.

A tag freed by a late response, or returned by the sweep while the host is
contained, ends the tagless state in the next cycle, and the following
snoops to the host take tags again. A host that has a busy tag but no free
one is not tagless, so its snoops wait for a tag as before.

Set invalidation
----------------

We keep four set invalidation contexts, one per lock entry of the filter.
The request names its context in ``id``, and ``setinv.req_ready`` is low
only while that context is live or a target host offers no slot, or no tag
while it is not tagless. A
set invalidation takes one slot and one tag per target host and goes ahead
of the request queues in the same cycle. A context holds, per host, its slot
and whether the host is still pending or timed out.

When a target of ``INV_SET`` is resolved, the slot is compared with the
pending slots of the four contexts in parallel with the slot table read, and
the hit context clears that host. The context whose last host is resolved
releases its slots and returns ``done_valid`` with its ``id`` in the next
cycle. One target is resolved a cycle, so at most one context finishes a
cycle. Each context's timeout runs on its own slots, so a silent host delays
all live set invalidations by one timeout, not one per set.

The tracker's mirror of the cap leaves four slots per host to the set
invalidations (28 of 32 in 2H, 60 of 64 in 1H), so a slot is always there
when a set invalidation comes and no request waits for a slot that one
holds.

Writeback check
---------------

``wb_check_live`` is the OR over the 64 slots of a live ``INV`` to the host
for the line or a live ``INV_SET`` to the host for the line's set. A slot is
live from the cycle its request takes it until its target is resolved. A
request waiting in its queue holds no slot and is not live, like a snoop that
still waits in the tracker. ``wb_check_quarantined`` is the OR over the host's
quarantine table with the same match, over the entries that are held and not
granted. Both are combinational from registered state and gated by
``wb_check_valid``.

A grant reaches the table two cycles after its filter result. A writeback of
the new copy cannot reach its check that early, because it follows the
response to the granted request through egress, the host and ingress.

Events
------

``snoop_sent`` pulses once for every ``sent`` report, so a tagless snoop
never counts. Both hosts can report in
one cycle, so a second report waits in a small backlog and is counted in a
later cycle. ``snoop_timeout`` pulses in the cycle after a timeout is taken, tagless
ones included.

Ports
-----

.. csv-table::
   :header: "Port", "Direction", "Use"

   "``cfg``", "in", "windows, ``snoop_timeout``, ``quarantine_bound``, ``contained``"
   "``snoop``", "``ak_snoop_if.engine``", "requests, done, landing, writeback check"
   "``setinv``", "``ak_setinv_if.engine``", "set invalidation from the filter"
   "``filter``", "``ak_filter_if.engine``", "filter results with the line and requester of each pass, for exclusive grants"
   "``birsp0``, ``birsp1``", "``ak_birsp_if.engine``", "responses and arrivals from each host's ingress, ``birsp1`` unused in 1H (ready low)"
   "``bisnp0``, ``bisnp1``", "``ak_bisnp_if.engine``", "snoops to each host's egress, ``bisnp1`` idle in 1H"
   "``lbuf_wr``", "``ak_lbuf_wr_if.client``", "dirty lines into the entry's slot"
   "``elog``", "``ak_elog_if.src``", "error reports"
   "``snoop_sent``, ``snoop_timeout``", "out", "event pulses 5 and 6"

Checker
-------

``ak_snoop_engine_chk`` is bound in ``ak_snoop_bind.sv``. It holds every
handshake (request, set invalidation, bisnp, birsp, landing, line write,
error log) to valid/ready rules, counts the targets held per host from the
slot acceptances against 64 in all and the per-host cap, requires one done per
accepted request and per set invalidation id, covers more than one set
invalidation live at once, allows a line write only after a
grant for that entry and a dirty done only after a write, and checks that
egress never reports a snoop it was not given and that no queue overflows.
It also checks that an answer arriving while its slot's timeout is compared
stops that timeout, and covers the case where the compare found the slot
over its timeout. For each host it keeps the newest timeout and the lines
granted exclusive since then. A writeback check of a line covered by that
timeout must answer quarantined until a late answer frees its tag or a grant
covers it (``timed_out_line_quarantined``), and a check of a line granted
since must not (``regranted_line_passes``). A cover point records a grant of
a line that the newest timeout covers.
For tagless slots it checks that egress is never given one and never reports
one sent, that a target is taken without a tag only while its host is
tagless, that a tagless slot is resolved only by a timeout that quarantines
nothing, and that it is resolved within 128 cycles of its take
(``tagless_within_bound``).
``ak_snoop_resolve_chk``, bound in the same file, requires the registers read
for the expired slot to agree with the slot table whenever a timeout is judged.
``ak_snoop_host_tags_chk``, bound in the same file, recounts the busy and
free entries of the tag table every cycle and requires the busy count, the
free list and the tagless flag to agree with them, and a take without a tag
to find no tag free or busy.
``ak_snoop_requests_chk``, bound in the same file, checks that at most one
request takes its slots a cycle and only with room at every target, that no
cycle passes without a take while a request fits, that a set with an empty
queue passes on only the request at the port, and that the port is refused
only while the queue of its set is full.
The tracker's own checker (``snoop_slot_left_for_setinv``) counts the snoops
it holds in the engine per host from its handshakes and requires at most 28
per host in 2H and 60 in 1H, which keeps the four ``INV_SET`` slots free.

Implementation
--------------

Synthesized alone at full size at the slow corner, with the chip's
constraints and request queues of 4, the engine takes about 110,600 cells and 23,500 registers
(15,300 um2) in the 2H build and 82,700 cells and 18,000 registers
(11,400 um2) in the 1H build, all in flops. The queues now hold a host's
whole cap, which adds 84 requests of 47 bits in the 2H build and 60 in the
1H build, about 3,900 and 2,800 flops. This is counted from the widths, and
the engine has not been synthesized again since, nor with the four set
invalidation contexts and their slot compares, nor with the tagless path
(a busy count of 9 bits per host and one expiry register). With ideal clocks the worst path
between registers has 176 ps to spare in 2H (request queue count to the
reverse translation stage) and 247 ps in 1H (an arrival to the slot's arrival
count). The paths from the response stage into the slot free lists and tag
free lists keep 336 ps (2H) and 415 ps (1H). Before the expired slot was read a
cycle early, the paths from the timer's expired slot number into the free
lists and slot states were the worst in 1H, at 204 ps.

We synthesize the engine alone at the layout size (512 filter sets) with the
block's constraints. Before placement the worst slack is +129.6 ps in the 1H
build and +104.7 ps in the 2H build. To keep the port paths short, we use these
rules:

- The set invalidation handshake arrives late, so the request queues choose
  their request without it, and it only holds the take. The free lists form
  the counts for a take and for none ahead and select at the end.
- The window adders start from the issue stage register and from the
  registered windows, not from the accepted line.
- ``QUARANTINE`` is registered before it feeds the tag table writes.

Verification
------------

The unit testbench is in ``dv/unit/snoop``: ``tb_snoop.sv`` wraps the engine
with flat ports, ``snoop_model.py`` is the reference model and
``test_snoop_engine.py`` plays tracker, filter, egress, both hosts and their
ingress, line buffer, error log and the filter's results. The jobs
``snoop-1h`` and ``snoop-2h`` run the same fifteen tests in each build.

.. csv-table::
   :header: "Test", "Covers"

   "``test_clean_answers``", "requests to one and both hosts, clean answers in any order"
   "``test_dirty_landing``", "dirty answers, delayed grants, line buffer backpressure, ``land_dirty`` = 0, poison"
   "``test_timeouts_and_late_responses``", "silent hosts, late answers, the timeout window, an answer held in the stage by a long landing, answers held in ingress for three timeouts"
   "``test_answer_in_timeout_check``", "answers whose arrival reaches the engine in the cycle their slot's timeout is compared or judged, with and without the answer itself held in ingress"
   "``test_quarantine_release``", "release after ``QUARANTINE`` further timeouts, late answer to a released tag, no reuse of a released tag"
   "``test_tag_retirement``", "all 256 tags lost to timeouts with ``QUARANTINE`` = 2, then ``INV`` alone and paired and ``INV_SET`` to that host time out unsent within 128 cycles with tag 0 and leave the quarantine as it was, snoops to the other host go on, a late answer frees a quarantined tag that the next snoops use, the freed tag times out again, containment brings the retired tags back"
   "``test_bad_responses``", "unknown tags, reserved states, dirty data from sharers and for ``INV_SET``, error log backpressure"
   "``test_set_invalidation``", "``INV_SET`` answered, refused data, timed out, quarantined for every line of the set, late answer, set invalidations among requests"
   "``test_set_invalidations_side_by_side``", "four ``INV_SET`` live at once to a silent host, all done within one timeout of the first acceptance"
   "``test_writeback_check``", "live and quarantined answers against the model every cycle, with exclusive and shared grants of quarantined lines among them"
   "``test_grant_after_timeout``", "an exclusive grant ends the match of a timed-out ``INV`` for its line and of a timed-out ``INV_SET`` for its set, a shared grant, a grant to the other requester or of another line does not, a late answer after the grant is still late, a new timeout matches again"
   "``test_capacity``", "64 outstanding, 32 per host in 2H, two-host request to full hosts"
   "``test_no_block_between_hosts``", "requests to a full host wait in order while the other host fills, a full queue refuses the port"
   "``test_address_translation``", "random windows, overlap of private and shared windows, wrap of the device base, host base near the top"
   "``test_random_mix``", "everything at once"

The model cannot see when a waiting request takes its slots. It checks the cap
and the order within a set of targets when each snoop is issued, treats a
waiting request as live in the writeback check only once it surely has its
slots, and allows a refusal only while at least 4 requests of that set are not
yet issued. The model judges a response's timing from its arrival, and relies
on the error log being always ready in the tests with timeouts, so that a
timeout is reported in the cycle after it is taken.

A tagless timeout names no target. The model accepts one, logged with tag 0,
while the host has been seen tagless within the last 144 cycles, and gives
it to the next done that finds a target of that host still waiting for a
tag. It tells a tagless timeout from a timeout of tag 0 by whether the snoop
with tag 0 has been on the link for ``SNOOP_TIMEOUT``. Around tagless
timeouts it checks neither the order in which the waiting requests to that
host take their slots nor the writeback check of their lines.

Limits
------

- The register block clamps ``QUARANTINE`` to the quarantine depth (32 per
  host in 2H, 64 in 1H). At that depth the timeout that overwrites the oldest
  entry is the one that releases it.
- A requester that keeps more requests of one set of targets in the engine
  than ``WAIT_DEPTH`` beyond those holding slots finds the port refused, and
  its requests to the other host then wait behind. The tracker keeps fewer
  requests per host than a queue holds, so it never meets this.
- Responses are judged one a cycle for both hosts together, and a dirty
  landing holds both hosts' responses until its line is written.
- A response that reaches the engine before egress has reported its snoop
  sent finds no snoop. A host cannot do this, because it sees the snoop only
  after it has left egress.
