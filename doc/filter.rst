Snoop filter
============

The snoop filter (``rtl/filter``) holds 16-way sets in eight single-port RAM
banks, with the bank taken from the low three bits of the set index. Passes
come in on one port per bank and leave through two pass lanes, one for each
result port. Each bank queues up to two passes. Every cycle an issue stage
picks up to two banks whose head pass may start, and each picked pass runs
down its lane through a read, a decide and a write stage. A lane never
stalls, so a pass that has started always delivers its result, and the two
result ports are never refused.

Ports
-----

.. csv-table::
   :header: "Port", "Direction", "Meaning"

   "``clk``, ``rst_n``", "in", "clock and synchronous reset"
   "``cfg``", "in", "``filter_way_mask`` and ``shared_way_mask`` only, taken into flops"
   "``filter``", "``ak_filter_if.filter``", "pass ports, results with the line and requester of each pass, busy-way queries, ``init_done``"
   "``setinv``", "``ak_setinv_if.filter``", "INV_SET request to the engine and its done"
   "``elog``", "``ak_elog_if.src``", "``ElogFilterEcc`` reports"
   "``evt_filter_corr``", "out", "one pulse per pass that corrected a way (event 8)"

``FILTER_SETS`` (4,096) sizes the filter and must be a power of two of 16 or
more. ``TRACKERS`` (256) is used by the bound checker for the entry range.
``HOSTS`` (2) sets the host mask of every INV_SET and must be 1 in the 1H
build.

Set word
--------

A way holds its data bits (presence per host in bits 1:0, the exclusive bit
in bit 2 and the tag above) with the SECDED check bits of ``ak_secded_enc``
above the data. Way w starts at bit w times the way width, and the 15-bit
pseudo-LRU field sits above the last way without protection. A way is free
when its presence bits are zero. A freed way keeps its stale tag. An
all-zero word is a valid empty set with the LRU pointing at way 0.

.. csv-table::
   :header: "Sets", "Rows per bank", "Tag", "Way (data + check)", "Set word", "Macros per bank"

   "4,096", "512", "22", "25 + 6", "511", "4 ``fakeram7_256x256``"
   "512", "64", "25", "28 + 7", "575", "3 ``fakeram7_64x256``"
   "64", "8", "28", "31 + 7", "623", "3 ``fakeram7_64x256``"

Pipeline
--------

.. csv-table::
   :header: "Cycle", "Stage", "Work"

   "0", "port", "pass handshake into the bank queue"
   "1", "issue", "hazard, lock and bank checks, pick of two banks, RAM read"
   "2", "read", "16 SECDED decoders, busy-way query"
   "3", "decide", "tag compare, decision table, free way, victim, LRU update"
   "4", "write", "16 encoders, RAM write when needed, result on the lane's port"

A pass that waits for nothing has its result four cycles after its
handshake. A bank accepts a pass a cycle, and the two lanes issue up to two
passes a cycle in all. The testbench measures 2.0 passes a cycle with all
eight ports loaded, random sets and half of the passes writing.

Issue
-----

- A head waits while its bank issued a pass to the same set in any of the
  last three cycles. Those passes are exactly the ones in the read, decide
  and write stages, because the lanes do not stall, so each bank keeps the
  rows of its last three issues and no lane state is compared.
- A head to a locked set needs no RAM cycle. It is issued as a locked pass
  and answered ``PassLocked`` or ``PassLockedWb``.
- Any other head waits while its bank is written in the same cycle, by a
  lane's write stage or by a set clear.
- One round-robin pointer orders the banks after the last bank taken. Lane 0
  takes the first eligible bank and lane 1 the second, both from prefix ORs.
- A lane records only the bank number at issue. Every bank copies its queue
  head into a register each cycle, and the read stage selects the copy of
  its bank, so the late pick neither steers nor enables a wide register.

Decisions
---------

The decide stage follows the coherence rules of the specification. The
requester mask has bit h for host h and is empty for the accelerator and for
internal work. A hit needs a non-zero presence and an equal tag.

.. csv-table::
   :header: "Operation", "Snooped", "Final presence, exclusive", "Result"

   "``RD_S`` from h", "exclusive holder other than h", "holders less the snooped, plus h, shared", "``GrantS``, ``holds_way``"
   "``RD_E`` from h", "every holder other than h", "h alone, exclusive", "``GrantE``, ``holds_way``"
   "``RD``, accelerator read", "exclusive holder other than the requester", "holders less the snooped", ""
   "``WR``, ``ATOMIC``, ``TrkIntEvict``, ``TrkIntFlipInv``", "every holder", "none, way freed", ""
   "``WR_EVICT``, ``EVICT`` from h", "none", "holders less h", "``requester_excl``"
   "``TrkIntProbe`` and unused codes", "none", "unchanged", ""

- A miss of a cached read takes the lowest-numbered free way among the ways
  its partition allows (``PART_WAYS_SHARED`` for the shared window, else the
  requester's ``PART_WAYS``). With none free it refuses the pass with
  ``PassVictim`` and the pseudo-LRU victim among the allowed ways that are
  not busy, or with ``PassFull`` when every allowed way is busy.
- The victim walk starts at the root and follows each node, except that it
  takes the other half when the half the node points at holds no candidate.
  A node bit of 0 points at the lower-numbered half. Nodes are numbered from
  the root, with the children of node n at 2n+1 and 2n+2.
- Every hit and every allocation touches the way, which sets each node on
  its path to point away from it. The probe, a miss and a refused pass do
  not touch.
- A pass writes its set back when the way state, the LRU field or a
  corrected way changed. Everything else skips the write, so a hit by a
  holder whose way is already the most recent costs no bank cycle.
- ``held`` reports a hit for every ``PassDone``. ``way`` is the hit or
  allocated way, else 0.

Busy ways
---------

Lane p asks port p for the busy ways of its set in its read stage, and only
for cached reads. The answer is registered into the decide stage. A pass to
a set asks two cycles after the previous result of that set at the
earliest, so the tracker must show a result in its busy state within two
cycles of the result (one register stage at most). The set invalidation
polls on port 1 in cycles where lane 1 has no query. After eight cycles
without a chance it keeps lane 1 from issuing for one cycle.

Errors and set invalidation
---------------------------

- A single-bit error in any way is corrected before the compare. The pass
  writes the whole set back with fresh check bits and counts one corrected
  event, whatever its decision. Event pulses from both lanes go through a
  small backlog, because the counter takes one a cycle.
- A double-bit error in any way answers ``PassSetErr`` and writes nothing.
  The first such pass of a cycle locks the set when one of the four lock
  entries is free and queues an ``ElogFilterEcc`` report (source
  ``SrcInternal``, tag 0, address set index times 64). A pass that finds the
  table full, or loses to lane 0 in the same cycle, is only refused, and its
  retry locks the set later. A report that finds the four-entry report queue
  full is dropped and pulses ``elog.lost``.
- A locked set waits in ``LockDrain`` until a poll returns no busy way, then
  sends ``setinv_req_t`` with the set, every host of the build and its lock
  entry as ``id``. The engine keeps one context per lock entry and returns
  the id with done, so all four locked sets can have their INV_SET out at
  once. One request is on the port at a time, and ready entries take the
  port lowest entry first. Timed-out hosts are ignored, because the whole
  set is rewritten.
- After done the entry claims the set's bank a cycle ahead and writes the
  all-zero word in the first cycle no lane writes that bank. The set is
  unlocked in the next cycle, so a later pass reads the empty set.

Reset
-----

After reset every bank writes one row a cycle with the empty word, which
takes 512 cycles at full size. ``init_done`` then rises and the pass ports
open. The lock table, the queues and the lanes are reset, and the data
registers behind them are qualified by reset valid bits.

Tracker side
------------

- A pass must stay on its port until taken, and its line must map to the
  port's bank. An entry has at most one pass open, and may present the next
  one in the cycle its result arrives.
- A victim recall keeps its way busy from its allocation, and its own pass
  is answered ``PassLocked`` while the set is locked. A set invalidation
  that starts after the recall is allocated waits for that way forever
  unless the tracker gives the way up. We propose that the tracker drops a
  recall whose pass finds its set locked, releases its busy way and retries
  the waiter, which the unit testbench does. The INV_SET removes the
  victim's line in any case.

Checks
------

``ak_snoop_filter_chk`` asserts that passes wait for init, that a waiting
pass is held stable and sits on its own bank's port, that every result
belongs to an open pass of a valid entry, that refused results carry no
snoop or grant, that no two lane stages hold one set, that a bank is never
read and written together, that lock entries hold distinct sets, that an
INV_SET names its own sending entry and that entry's set, that a done names
an entry waiting for it, and that error reports are held stable. It covers
more than one entry waiting for done at once. The common checkers cover the bank queues and RAM wrappers.

The unit testbench (``dv/unit/filter``) runs at 4,096, 512 and 64 sets
against a transaction model written from the specification. It plays the
tracker (busy ways, retries, victim recalls) and the engine, injects single
and double bit flips into the macro models through their hierarchical
names, counts RAM writes per set against the model, and reads back every
touched set at the end.

Timing
------

Synthesis of the unit alone at the slow corner, with the project's port
budgets, gives a worst slack of 98 ps at 4,096 sets and 289 ps at 512 sets
before placement. The longest paths are the RAM read through the decoders
into the decide stage, and the hazard check through the pick into the queue
pointers.
