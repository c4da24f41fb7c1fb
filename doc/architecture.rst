Microarchitecture
=================

The block has two request lanes feeding one request tracker. Lane 0 is host
port 0. Lane 1 is host port 1 in the 2H build and the accelerator port in the
1H build. Each lane can allocate one tracker entry a cycle, so both host ports
of the 2H build can run at full rate together. After allocation every step is
a hand-off from the tracker to a queue in front of a shared resource, so a
busy resource never stalls a lane.

The externally visible behaviour is defined in the interface specification.
This note describes how the RTL implements it.

Units
-----

.. csv-table::
   :header: "Unit", "RTL", "Job"
   :widths: 18 22 50

   "Host ingress", "``rtl/ingress``", "credited input FIFOs, decode, validation, tag-in-use bitmap, window translation, error answers, slot fill after allocation"
   "Request tracker", "``rtl/tracker``", "256 entries, free list, two-stage line CAM, same-line chains, filter passes, snoop and writeback steps, resource queues, retirement"
   "Snoop filter", "``rtl/filter``", "sets of 16 ways in 8 banks with SECDED tags, pass decisions, pseudo-LRU victims, set lock and set invalidation"
   "Back-invalidate engine", "``rtl/snoop``", "64 snoop slots, snoop tags per host, timeouts and quarantine, response matching, dirty landings"
   "Line data buffer", "``rtl/buffer``", "one 64-byte slot per entry in 8 single-port banks, per-bank arbitration over 11 clients"
   "Operand buffer", "``rtl/buffer``", "one 32-byte operand slot per entry in one-read one-write register files"
   "Atomic unit", "``rtl/amo``", "extract, ALU and merge stages, forwarding slots for same-line successors"
   "Memory channel", "``rtl/mem``", "one AXI4 master per channel, per-ID read and write lists"
   "Response egress", "``rtl/egress``", "NDR, DRS and BISnp arbitration, credits, snoop-after-response hold, tag release"
   "Bias unit", "``rtl/bias``", "bias cache, fill buffers, page locks, hot-page detector, flip sequencer, table clear, table memory port"
   "Accelerator port", "``rtl/accel``", "AXI5 slave of the 1H build on lane 1, burst split, per-ID order, atomics, refusals"
   "Registers", "``rtl/regs``", "APB slave, configuration, error log, containment, interrupt, counters"
   "Common library", "``rtl/common``", "FIFO, credit counters, round-robin arbiter, SECDED, RAM wrappers"

The bias unit (``rtl/bias``) sits beside the tracker in both builds and
talks to it through ``ak_bias_if`` and ``ak_bias_flip_if``, and to the memory
channels through ``ak_bias_mem_if``. The accelerator port (``rtl/accel``)
drives lane 1 of the 1H build through the same lane interfaces that host
ingress and egress use. Both have testbenches of their own as well. The quota
minimums are kept in the tracker's allocation stage.

Request flow
------------

1. Ingress takes a message from its credited FIFO, checks it and translates
   the host address into a DPA. A message that fails a check is answered from
   ingress through egress and never takes a tracker entry.
2. The lane presents the request to the tracker, which offers the next free
   entry number from a registered free list. After the handshake ingress
   writes the write data into the entry's line slot, or the atomic operand
   into its operand slot, and then signals the fill.
3. One cycle after allocation the line CAM compares the new line against
   every chain tail, and it selects and links in the next cycle, from the
   registered bias answer. A request that finds no living tail becomes the
   head of its line.
4. A head makes its filter pass (see Coherence). Reads and atomics then issue
   their memory read through the queue of the line's channel, in parallel
   with any snoop, and writes issue their memory write once filled and
   snooped.
5. Read data lands in the entry's slot. A read then queues its DRS. An atomic
   queues for the atomic unit, which reads the line and the operand, executes,
   writes the result line back into the slot and sends the old value straight
   to egress.
6. A write, or an atomic that changed its line, writes memory. The entry
   retires once it is chain head, its response has been handed to egress and
   its own write response has returned. Its successor then becomes head.

Each host port of ingress has four input FIFOs of 16 entries: requests and
writebacks on Req, and requests and writebacks on RwD. Each FIFO has its own
credit counter (``ak_credit_rx``), which returns a credit when a message or
beat leaves that FIFO. We keep writebacks on credits of their own because
requests can wait in their FIFO for tracker entries, for instance as lock
waiters of a flipping page, and a shared pool would then hold back the
writeback that the flip's recall waits for. Ready on Req and RwD is taken
from the FIFO of the class offered, so the path from the opcode input to
ready is combinational. The push into each FIFO is formed from valid and the
class alone, and the FIFO gates it with its own ready, so this select does
not reach the FIFO's write enables.

Ordering
--------

Requests to one line take effect in allocation order because each one waits
in its line's chain until its predecessor has retired. An entry stays in the
chain until its own write response has returned, so a later read of the line
never reaches memory ahead of an unanswered write. AXI gives no order between
a read and an earlier write of the same ID, which is why this wait is needed.

Same-line atomics are the exception to waiting for retirement. When an atomic
issues and its chain successor is an atomic that is already linked and
filled, the tracker issues the successor on the second issue slot after it.
The successor takes the line from the atomic unit's forwarding slots or the
merge bypass instead of memory, so a chain of atomics on one line runs at one
every two cycles. Each atomic still writes its own result to memory, and
writes of one line share one AXI ID, so they complete in order.

The memory channel keeps a read list and a write list per AXI ID. An R beat
belongs to the head of its ID's read list and a B to the head of its write
list, so a memory that returns B ahead of R on a shared ID is handled.

Pipelining
----------

The long paths are cut as follows:

- ingress registers its host's windows before the window adders, so a window
  write reaches decode one cycle later;
- the line CAM compares in one stage and selects in the next, with a bypass
  for an entry compared in the cycle before;
- the bias answer is registered in the bias unit, so the link decision and
  the pass bypass start from flops;
- free entry numbers come from a FIFO, and every queue is a linked list over
  a next-entry array (one for the resource queues, one for the pass and snoop
  queues), so nothing searches the 256 entries;
- the atomic ALU has its own stage, between byte extraction and merge, which
  ends at the adder and the comparators, and the op select is made in the
  merge stage;
- the atomic unit's issue ready comes from flops, and each issued operation
  reserves a slot in its result queue, so a refused output never stalls the
  pipeline combinationally;
- the atomic unit's line read and line write requests come straight from
  registers, so the line buffer arbitration sees no logic of the atomic unit
  in front of it;
- a result slot leaves the atomic unit's queue on registered flags, so
  neither the line buffer ready nor the egress ready reaches the slot
  pointers in the same cycle;
- egress reads the DRS line from the buffer when it accepts the descriptor.

Each line buffer bank grants the atomic unit's read first, then its write,
then the two egress reads, then every other client in round-robin order. A
client refused eight times in a row makes its bank fall back to plain
round-robin until it is served, so no client waits more than 18 cycles. The
atomic unit must win its bank because a lost read cycle is never made up at
one atomic a cycle, and a refused egress read costs its host a response slot.

The limit is set high to keep the fall-back rare. Under random-line atomics
the memory clients are refused in about a quarter of the cycles in which they
request, so with a limit of four they often became overdue, and each
fall-back took a bank from the atomic unit. Mostly it took the line write,
which at one atomic a cycle has only about one cycle in ten to spare, and the
issue rate dropped below the target.

The atomic unit has five stages. An operation is counted against the eight
result slots from the cycle after its issue until it leaves the queue, which
takes five cycles at full rate.

=======  =====================================================================
Stage    Work
=======  =====================================================================
Launch   line and operand reads from the launch register; a skid register
         takes the next issue while the line read is refused
Read     line from the buffer or from the forwarding slots, byte extraction
Execute  adder and comparators in 16-bit chunks, compare of ``CAS``, byte
         enables
Merge    op select and byte merge; the old value and the line write can
         leave from here
Slot     the result waits for its line write and its old value to be taken
=======  =====================================================================

The line write of each cycle is chosen in the cycle before, from the slots,
the merge stage and the execute stage, once for the case that the launch
register keeps its operation and once for the case that it reloads, and a
flag registered from the launch selects between the two. A write in the bank
of the unit's own read would lose the bank and then have to be held, so it is
offered only when no other write is waiting. The operand address has a
register of its own, because the operand macros load it far more heavily than
the line buffer does.

RAMs
----

Arrays above 4,096 bits sit behind ``ak_ram_sp`` and ``ak_ram_1r1w``, which
tile them onto ASAP7 ``fakeram`` and ``fakeregfile`` macros. Smaller arrays are
flops. The platform's ``fakeregfile_128x64`` is not used, because its supply
straps on M4 end 24 nm from its M4 pins and the router cannot reach those
pins without spacing violations. An array deeper than one macro is split into
banks. In the one-read one-write wrapper each bank takes its read and write
addresses through gates of its own, which hold them at zero while the address
selects another bank, so a caller's address loads one gate per bank rather
than every macro pin of the array.

.. csv-table::
   :header: "Array", "Full size", "Macros"

   "line data buffer", "8 banks of 32 x 512 bits", "2 ``fakeram7_64x256`` per bank"
   "operand buffer", "256 x 256 bits", "16 ``fakeregfile_64x64``"
   "error log", "32 entries", "flops"

Checkers
--------

Each unit has a bound checker module beside it in its RTL folder, bound by a
bind file that only the simulation file list ``rtl/sim.f`` reads. The
checkers hold the handshake, FIFO and invariant assertions. The tracker also
has a bound commit monitor that the testbench reads to learn the allocation
order.

Coherence
---------

Every request on a host-biased page makes exactly one filter pass when it
becomes the active entry of its line, which is when it links as a new head or
when its predecessor retires and wakes it. A forwarded atomic successor is the
one exception. Its predecessor's pass left the line with no holder, and it
takes the line from the atomic unit, so it makes no pass.

An active entry on a device-biased page makes no pass either. It waits in a
queue of its own, beside the pass queues, and takes a result slot that the
filter leaves empty in that cycle, with the result of a line that no host
holds (``PassDone``, no snoop, ``GrantI``, no way). Its steps then run as
after any pass.

Passes
~~~~~~

An active entry is pushed onto the pass queue of its filter bank (line bits
2:0). The eight pass queues and the snoop queues are linked lists over a
next-entry array of their own, apart from the resource queues, because an
entry can wait for its snoop and its memory read at the same time. A busy bank
therefore never stalls a lane or another bank. Each cycle at most two pass
queues are popped, in rotating order, into per-bank pass registers that the
filter takes from. Two matches the filter's result rate and keeps the request
read at two 256-way selects. A head event whose bank queue is empty and whose
pass register is free loads that register directly, which saves two cycles on
a quiet bank.

The filter drives its results from flops, and the tracker reads entry state
with them directly. It acts on the status as follows.

.. csv-table::
   :header: "Status", "Tracker action"
   :widths: 16 60

   "``PassDone``", "record the grant, the busy way if ``holds_way``, and the snoop targets; push the memory read of a read or atomic, and the snoop if there are targets"
   "``PassLockedWb``", "as ``PassDone`` with no holders; a writeback then writes memory unless quarantined"
   "``PassVictim``", "put the victim into the recall list and leave the requester waiting (see Recalls)"
   "``PassFull``, ``PassLocked``, ``PassSetErr``", "push the request to the tail of its pass queue again"

The filter asks for the busy ways of two sets a cycle and takes the answer in
the same cycle. Each entry keeps its set, way and a valid bit from its pass, or
for a recall from its allocation, until it retires. The answer compares the
set of every entry with the query, ORs the decoded ways, and adds the ways of
victims still waiting in the recall list. It is formed from registered state
only, and the filter registers it.

Steps after the pass
~~~~~~~~~~~~~~~~~~~~

Snoops wait in three queues, one for each set of target hosts (host 0, host
1, both), which feed one register towards the engine. The register carries
the entry, the target hosts, the exclusive holder among them, the line, and
``land_dirty``, which is clear for a full-line write because its own data wins
over a dirty response. The engine refuses a snoop while a target host holds
its share of the snoop slots (32 each in the 2H build). The tracker counts its
outstanding snoops per host against the same share and loads the register only
with a snoop that fits, taking the queues in turn. A host that stops answering
therefore holds up only snoops that include it. A snoop decided while its
queue is empty loads the register straight from the pass result. Both
bypasses keep an atomic on a held line within its latency bound. The load is
worked out for both values of the engine's ``req_ready``, which arrives late,
and the ready selects one of the two.

After its pass each entry waits for the conditions of its next step and takes
that step when the last of them is met.

.. csv-table::
   :header: "Operation", "Waits for", "Next step"
   :widths: 22 36 40

   "``RD``, ``RD_S``, ``RD_E``", "read done, snoop done, merged data landed", "DRS, after a memory write when the slot is dirty"
   "``WR``", "data filled, snoop done", "memory write, then ``CMP``"
   "``WR_EVICT`` in the chain", "data filled, merged data landed", "memory write, or ``CMP`` at once when stale"
   "``ATOMIC``", "read done, operand filled, snoop done", "atomic unit"
   "``ATOMIC``, poisoned operand", "operand filled, snoop done", "``ERR(Poison)``, after a memory write when the slot is dirty"
   "``EVICT`` in the chain", "the pass", "``CMP``"
   "recall", "snoop done", "memory write when the slot is dirty, then retirement"

Each condition is a flag per entry, and each event port (pass result, engine
done, merged writeback done, read done, slot fill) checks the flags of the
other conditions. When two conditions of one entry are met in the same cycle,
the earlier port in that list pushes and the later one looks only at
registered flags, so exactly one push follows. A DRS carries ``GrantS`` or
``GrantE`` from the pass for ``RD_S`` and ``RD_E``, and ``GrantI`` for ``RD``
and for any poisoned line.

Dirty landing
~~~~~~~~~~~~~

The engine writes a dirty response into the owner's slot through its own line
buffer port. Before it writes, it raises ``land_valid``. The tracker answers
``land_ready`` unless the entry has a memory read between leaving the read
queue and its completion, or is leaving the read queue in this cycle, and it
marks the slot dirty in the granting cycle. A read that is still queued when
the line lands is skipped when it leaves the queue. It sends nothing to memory
and completes on its channel's read-done port in the next cycle that has no
memory completion. Memory data thus never lands over a dirty line, whichever
arrives first.

A dirty slot is written to memory before its owner retires. A read writes it
and then answers, a recall writes it and retires, and an atomic that changed
nothing (a failing ``CAS`` or a poisoned line) writes its unchanged slot after
the atomic unit reports done. We let a failing atomic write its own slot even
when a forwarded successor follows, instead of handing the mark over, because
the successor's slot never holds the line when it fails too. Both writes leave
through the same push port into the same write queue, so memory sees them in
chain order.

A timed-out snoop (``done.timed_out``) poisons the owner. Its slot then counts
as dirty and poisoned, so a read answers a poisoned DRS with ``GrantI``, an
atomic executes nothing and returns poison, and the line is written with the
poison flag. A full-line write keeps its own data and poison.

Writebacks
~~~~~~~~~~

``WR_EVICT`` and ``EVICT`` are allocated with ``ready_writeback`` from their
host's writeback reserve. The CAM compare stage registers, besides the tail
match, every valid entry on the new line, so the link stage knows all of them.
A ``WR_EVICT`` from host h merges when one of them waits for its pass, has a
snoop to h still to send or outstanding, or becomes active in this very cycle
through a wake-up or a same-cycle head on lane 0. A pass of the target decided
in the same cycle takes a first-place merge only if h was its exclusive
holder, and a second-place merge only if it snoops h. Such a pass holds the
target's memory read as for any earlier merge. The link stage works out this
test for each filter result and for the device-biased entry apart, and the
filter's result valid bits only select among them at the end, because they
arrive late and also decide which slot the device-biased entry takes. Each
target has a second merge place for the host that does not hold the first, so
a writeback from a host without the line cannot shut out the owner's. The
target waits for the fills of both merged writers. A merged
writeback joins no chain. The CAM neither links it nor lets a later request
link behind it. It is answered ``CMP`` after its fill and retires at once. An
``EVICT`` that finds any entry on its line is answered ``CMP`` the same way and
leaves h's presence bit for a later pass to clear. Neither takes a place in
the commit order, so the commit monitor does not show them.

Each ``WR_EVICT`` then waits in a four-deep route queue of its lane for its
check, one a cycle on the engine's ``wb_check`` port, and, when it merges into
an entry that keeps memory data, for a landing grant under the same rule as
the engine's. The route names the target's slot when the data lands and the
writeback's own slot otherwise. The target waits for the writeback's fill
before it uses its slot, and a target that has passed holds its memory read
until then. The check answers whether h has a live ``INV`` of the line, a
live ``INV`` or ``INV_SET`` at all, a quarantined tag for the line or its
set that no later exclusive grant to h has covered, and whether h has answered the ``INV_SET`` of the line's locked set. For
the last answer the engine keeps the set, hosts and open answers of each set
invalidation context after it is done, and the filter marks the contexts
whose set is still locked (lock entry waiting or clearing).

Each merge place is judged once, at its route, at the target's pass or at a
refusal of that pass by a locked set (``PassLocked`` or ``PassSetErr``). The
target keeps the results in per-entry flags (first place routed, stale or
kept, second place landed, waiting or kept, each place's host not yet
answered at its check, and a locked-set refusal seen).
A route does not leave its queue in a cycle in which its target has a pass
result, and lane 1 waits while lane 0 routes to the same target, so no two
judgements of one target meet in a cycle. The route judges:

- a writer whose host has a live ``INV`` of the line: kept;
- a writer whose host has a live ``INV_SET`` and no live ``INV`` of the line,
  or a writer checked before the target first met a locked set whose host
  had not answered that set's ``INV_SET``: kept unless the other place is
  kept;
- a first place after the target's pass: kept unless that pass failed it;
- a second place after the pass: kept if the pass snooped h. Without a live
  snoop it waits at the head of its route queue until the target has passed
  or its pass has been refused. After a refusal it lands and waits for the
  next pass or locked-set refusal;
- any writer with a quarantined tag of h: stale.

A first place that landed before the pass waits for it, and is kept if the
pass shows h was the exclusive holder. The target's first locked-set refusal
judges the waiting places under the set rule, and keeps the one whose data
is in the slot when both wait. A place routed after that refusal waits for the next ``PassLocked``
refusal instead, because a ``PassSetErr`` that has not locked the set may
still be followed by a clean pass. A place whose host had answered the
``INV_SET`` at its check is left to the pass in every case. A stale place is
answered ``CMP``, writes nothing and is logged as ``ElogStaleWriteback``,
the route's from the writer's entry and the pass's from up to two log ports
per result port. A stale place whose data is in the slot clears the dirty
mark. A writeback that joined the chain is stale when its own pass reports
``requester_excl`` clear.

The target keeps which place's data is in its slot. A place that is not
judged at its route while the other place's data is in the slot parks: the
route names the writer's own slot, the writer is answered ``CMP`` at its fill
as usual, and it stays allocated, because its retirement on the response
handshake is held back while it is parked. The target waits as for a merge
from the park to its resume, so its pass holds the memory read. The verdict
names the parked writer. A stale one goes to the retire queue, and the
target resumes at once. A kept one goes to its write queue, writes its slot
to memory and retires after the write completion, and the target drops its
slot (the same clear as a stale place), compares its parked writer with the
retire ports and resumes once that writer has retired. One picker
over every entry takes a release or a resume each cycle, releases first, and
sends it to the steps on a port of its own, where a resumed target pushes its
held read or its next step. A host parks at most ``TRACKERS``/16 writebacks,
counted at the route and at the release. Past that limit a place that would
park is dropped as stale and the target's line is poisoned from then on.
A place judged kept at its route may still land over a waiting place. That
place is then marked lost, and if it is kept later the line is poisoned.

Recalls
~~~~~~~

A ``PassVictim`` puts the victim line, the set and way, and the refused
requester into a four-deep recall list, whose ways already count as busy. A
victim that finds the list full is refused like a full set. The recall takes
lane 1's allocation slot and CAM port for one cycle in which lane 1 offers no
request, and is not shown by the commit monitor. After 31 cycles of waiting it
gets the next slot with both of lane 1's readies low. It chains on the victim's
line like any request, so every request on that line allocated before it
passes first and still finds the line held. It holds the victim way busy from
its allocation, snoops every holder in its own pass, writes dirty data, and
retires through the retire queue. Its retirement pushes the waiting requester
back onto its bank's pass queue.

Reserves
~~~~~~~~

.. csv-table::
   :header: "Pool", "Taken by", "Size"
   :widths: 20 30 40

   "lane quota", "requests of one lane", "up to ``QUOTA_MAX``, from entries left free beyond ``INT_RESERVE`` and the unused writeback reserves"
   "writeback reserve", "``WR_EVICT`` and ``EVICT`` of one host", "``TRACKERS`` / 8 per host, 32 at full size"
   "internal", "victim recalls, flip probes and flip recalls", "up to ``TRACKERS`` / 16 held at once, from ``INT_RESERVE`` (at least 1, ahead of the lanes' ``QUOTA_MIN``) and any entry left outside the writeback reserves and the lanes' ``QUOTA_MIN``"

At full size the writeback reserve is as deep as the host's writeback queue in
ingress, so every writeback ahead of a snoop response finds an entry. At
``TRACKERS = 64`` the reserve shrinks to 8 while the ingress queue stays 32
deep, so there a long burst of writebacks waits for reserve entries to retire.
Within ``INT_RESERVE`` an internal entry takes an entry that the lanes leave
free for it, so it may share a cycle with any lane 0 request. Beyond the
reserve it may share a cycle with a lane 0 request only when two entries
outside the writeback reserves and the lanes' minimums are free. The lane and
reserve counts take a retirement in two register stages (the retire ports,
then the pools of the retired entries), and the free count used beside them
leaves out the retirements of the first stage, so every limit sees a
retirement three cycles late.

Bias
~~~~

Every lane request except ``WR_EVICT`` and ``EVICT`` is looked up in the bias
unit in its allocation cycle. The unit decides in the next cycle, beside the
line CAM compare, and its registered answer arrives in the link stage, two
cycles after allocation. Every request, looked up or not, goes through the
intake register between allocation and the CAM compare. A lane is held while
its ``lookup_ready`` is low, and an ``RD_S`` or ``RD_E`` also while its
``cacheable_ready`` is low. Internal entries are never looked up.

.. csv-table::
   :header: "Answer", "Link stage"
   :widths: 16 60

   "``BiasHost``", "links as before"
   "``BiasDevice``", "links, and marks the entry device-biased, so it makes no pass"
   "``BiasMiss``", "does not link, and joins the tail of fill list ``result_fill``"
   "``BiasLocked``", "does not link, and joins the tail of lock list ``result_lock``"

An entry that does not link is treated like a merged writeback by the CAM: it
becomes no tail and later compares skip it. Unlike a merged writeback it keeps
its place in the commit order, because it was allocated in that order. Every
later request to its page waits behind it, but a writeback or an internal
entry of its line links at once and takes effect first. Neither is a request
of the commit order, and the waiter's own pass later sees the line as they
left it.

The eight fill lists and four lock lists are linked lists over one next-entry
array, with a head, tail and count per list. The links of a cycle's appends
are written into the array one cycle later, and a waiter that leaves in that
cycle takes its successor from the pending write, which keeps the array's
write decode off the verdict. Up to three entries join in a
cycle, in age order: a waiter moved from a fill list to a lock list, then lane
0, then lane 1. The walk picks one list a cycle, round robin among the lists
whose release bit is high and which are not empty, and presents its head on
``resolve_*``. The list last presented is skipped, so its head has moved by
the time it is presented again. One list therefore releases at most one
waiter every two cycles, and two or more lists together one a cycle. A waiter
that stays at its head is never presented twice in a row, which keeps it
clear of the unit's stop rule.

.. csv-table::
   :header: "List", "Verdict", "Action in the verdict cycle"
   :widths: 10 24 50

   "fill", "``BiasHost``, ``BiasDevice``", "leaves the list and compares in the CAM on lane 1's port"
   "fill", "``BiasLocked``", "leaves the list and joins the tail of lock ``verdict_lock``"
   "fill", "``BiasMiss``", "stays at the head"
   "lock", "``BiasHost``, ``BiasDevice``", "leaves the list and compares in the CAM on lane 1's port"
   "lock", "``BiasLocked``", "stays at the head"

Lane 1's slot is kept free in every verdict cycle, so a released waiter
takes lane 1's place in the intake register, compares one cycle after its
verdict and links in the next, like a request allocated in the verdict
cycle. The unit keeps a fill buffer or lock catching arrivals for at least
one cycle after its last waiter left, so a request of the same page that
links without waiting compares at the earliest one cycle after the waiter
and finds it in the link-stage bypass. Internal entries wait for a
slot that no verdict holds, so while one waits the walk presents at most every
other cycle. Without that, reads parked on two fill lists would retry in
every slot and starve the probes and recalls of the flip that frees a lock.
The walk also presents nothing in a cycle that follows a lane 1 allocation,
unless it has been held that way for 31 cycles, so a stream of lane 1
requests loses at most one slot in 32 to verdicts.

Drains and flip entries
~~~~~~~~~~~~~~~~~~~~~~~

A drain is accepted whenever no snapshot is open. In the handshake cycle every
valid linked entry whose line lies in ``drain_page`` is marked, together with
the entries linking in that cycle, and each mark is cleared when its entry
retires. ``drain_done`` pulses in the first cycle with no mark left. Waiters in
the bias lists are never linked, so they are never marked.

``TrkIntProbe`` and ``TrkIntFlipInv`` entries take lane 1's slot from the
internal reserve like a victim recall, which goes first, then flip recalls,
then probes. They chain on their line and make an ordinary pass. A probe's
result queues ``held`` for ``probe_done``, one queue per result port, and the
probe retires. At most eight probes are allocated and not yet answered, so
these queues never overflow. A flip recall snoops every holder, writes dirty
data and retires through the retire queue, and ``inv_done`` follows one cycle
later. A probe is never the target of a writeback merge, because its pass
snoops no host and could not confirm the writer as the exclusive holder.
