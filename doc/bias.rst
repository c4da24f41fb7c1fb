Bias unit
=========

The bias unit answers, for every request the tracker allocates, whether its
page is host-biased, device-biased, not yet known or locked for a flip. It
keeps a cache of the bias table, reads missing table lines through its own
memory port, counts atomics per page to find hot pages, and runs one bias flip
at a time. The unit lives in ``rtl/bias`` and talks to the tracker through
``ak_bias_if`` and ``ak_bias_flip_if`` and to the memory interface through
``ak_bias_mem_if``.

The waiter lists themselves are tracker entries, so they stay in the tracker.
The unit only knows how many waiters each list holds, which is enough to
decide when a fill buffer or a lock can be freed.

Structure
---------

.. csv-table::
   :header: "Module", "Job"
   :widths: 18 60

   "``ak_bias_unit``", "top: answer-stage inputs, answer register, cache port sharing, lane ready, table write port, error reports"
   "``ak_bias_cache``", "two lookup copies of 256 sets by 4 ways, one table line (tag and 64 bias bits) a way; valid bits and tree pseudo-LRU in flops"
   "``ak_bias_decide``", "answer-stage decisions of both lanes and of the waiter resolver, fill and lock takes"
   "``ak_bias_fill``", "8 fill buffers: table reads, stale data, cache writes, waiter counts"
   "``ak_bias_rewrite``", "queue of write-backs of bad table reads"
   "``ak_bias_lock``", "4-entry lock table, waiter counts, queue of device-to-host flips in lock order"
   "``ak_bias_hot``", "16-entry hot-page detector"
   "``ak_bias_seq``", "flip sequencer"
   "``ak_bias_clear``", "``BIAS_CLEAR`` line writes"
   "``ak_bias_unit_chk``", "bound checker (``ak_bias_bind``)"
   "``ak_bias_waiter_chk``", "bound checker of the waiter rule on ``ak_bias_if`` (``ak_bias_bind``)"

Each cache copy is four ``ak_ram_1r1w`` of 256 words of 78 bits, one per way,
so a lookup reads all four ways of a set at once and a fill or a flip writes
one way without a read-modify-write. Lookups use the read port of their own
copy every cycle. Fills and flips write both copies through the write ports.
Each way RAM maps onto eight ``fakeregfile_64x64``, 64 in all. Valid bits
(1,024) and pseudo-LRU state (768 bits) are flops, so reset, the end of a
clear and a change of ``BIAS_BASE`` or ``BIAS_SIZE`` empty the cache in one
cycle and the cache needs no clear sweep after reset.

The cache key is the table line of the page, page bits 27:6. The set is
page bits 13:6 and the tag page bits 27:14.

Cache writes are registered with their set decoded one-hot, and land in the
cycle after they are presented. The victim (first empty way, then the tree
pseudo-LRU victim) is picked there from flops, and the 256-set valid and LRU
updates use the decoded set, so no set index fans out to 256 sets. Hits touch
the LRU state one cycle late, also decoded. A fill's own update wins over a
hit to its set in the same cycle. These only age a replacement choice.

Lookup pipeline
---------------

A lookup is presented in the allocation cycle, in parallel with the tracker's
intake register, and is decided in the next cycle, the answer stage. The
answer is registered there and reaches the tracker in its link stage, one
cycle later.

.. csv-table::
   :header: "Cycle", "Bias unit", "Tracker"
   :widths: 14 44 36

   "allocation", "the lane's copy reads the set", "entry allocated, request held in the intake register"
   "answer stage", "tag compare, fill buffer and lock compares and the decision below. Fill buffers and locks are taken or joined and waiter counts raised. The answer is registered", "line CAM compare against the chain tails"
   "link stage", "answer held in its register", "link on ``BiasHost`` or ``BiasDevice``, append to a list on ``BiasMiss`` or ``BiasLocked``"

In the answer stage the answer is combinational from registers and RAM
outputs. The set's valid bits are read there from the registered set, which
keeps the 256-way select off the lookup inputs. A way that the write of the
read cycle made valid is masked, because the RAM returned the old word of
that way.

The decision for a page, in order:

- page past the table: ``BiasHost``;
- page waited on in a fill buffer (its bit is set in the buffer's page mask):
  ``BiasMiss`` with that buffer, whatever the request;
- page locked: ``BiasLocked`` with that lock;
- bias known from the cache or from a fill buffer holding data: an ``RD_S``
  or ``RD_E`` on a device page takes a free lock and becomes its first waiter
  (``BiasLocked``), otherwise ``BiasHost`` or ``BiasDevice``;
- bias unknown: an ``RD_S`` or ``RD_E`` waits on the line's fill buffer, or
  opens one (``BiasMiss``); other requests get ``BiasHost`` and open a
  prefetch fill when three buffers are spare.

The fill-wait check comes before the lock check on purpose. Once a request to
a page waits on a fill buffer, every later request to that page queues behind
it there, even if the page is locked meanwhile, and moves to the lock in
order when its turn comes. A request never overtakes an older one of its
page that way.

Lane 1 sees lane 0's takes of the same cycle (new fill buffer, new page bit,
new lock), because lane 0's request was allocated first.

An ``RD_S`` or ``RD_E`` that needs a device-to-host flip while all four locks
are taken does not stall its lane. It parks on a fill buffer (the line's
buffer if one exists, otherwise a new one that reads the line again and does
not write the cache), and every later request to its page queues behind it.
When the buffer releases it, the resolver takes a lock for it, or answers
``BiasMiss`` again while no lock is free.

Answer register
~~~~~~~~~~~~~~~

The tracker's link decision, its device flag and its pass bypass start from
the registered answer, which keeps the cache RAM outputs, the tag compare and
the fill and lock compares out of the tracker's cycle. The register holds, per
lane, the answer and its fill buffer or lock number. The tracker holds the
request itself in its intake register and its CAM compare result in the CAM
stage registers, as before.

Every side effect of a decision is made in the answer stage: fill buffers and
locks are taken, page mask bits set and waiter counts raised there. A
decision in the next cycle therefore sees the state that includes the staged
request, and no event in the cycle between the decision and the link can make
a registered answer wrong, and no answer is forwarded or retried. The table
lists the events of that cycle:

.. csv-table::
   :header: "Event in the link stage of a request", "Why its registered answer stands"
   :widths: 34 60

   "table data lands for its fill buffer", "the request is counted in the buffer, which cannot free before the tracker has released it. The tracker appends it in the link stage and walks it from the next cycle"
   "a lock is taken on its page (hot page, other lane, resolver)", "a ``BiasHost`` or ``BiasDevice`` request links in this cycle. The drain of the page is raised at least two cycles after the take, and the snapshot includes entries that link in its own cycle"
   "a lock or fill buffer is freed", "a waiter joins in its answer stage, and a lock or buffer frees only with a count of 0 and no join in that cycle or the cycle before"
   "a lock's last waiter leaves and the list is empty in the tracker", "the unit counts the waiter that the tracker appends in this cycle, so the lock stays. The tracker walks a list only while it holds an entry, and a verdict only removes a waiter that was presented in the cycle before"
   "flip check read, update write or unlock", "the cache read stays in the allocation cycle and the decision in the answer stage, so the check, the update and the lock's extra cycle after the unlock are timed as before"
   "``BIAS_CLEAR`` ends or ``BIAS_BASE`` or ``BIAS_SIZE`` changes", "the answer was decided before the end and is ordered before it. Waiters counted in a buffer that turns stale are resolved with the buffer's other waiters"
   "a request of the page on the other lane", "in the same cycle, lane 1's decision sees lane 0's takes. One cycle later, the later decision sees the earlier one's takes and joins, and the later CAM compare finds the earlier request in the link-stage bypass when it links"
   "a waiter of the page is released from a list", "the waiter takes lane 1's place in the intake register in its verdict cycle. Its buffer or lock catches arrivals for at least one more cycle, so a request that is not caught compares after the waiter and finds it in the link-stage bypass or as a tail"

A waiter moved to a lock list in its verdict cycle is appended before the
lane arrivals of that cycle, whose answers were decided one cycle earlier.
This is allocation order, because a lane request of a page waited on in a
fill buffer joins that buffer, never the page's lock, and the page's mask bit
stays set until the buffer is freed.

The CAM compare moves to the answer stage with the rest of the tracker's
intake, so writebacks and internal entries take the same step and the line
chains keep allocation order. A writeback's merge is decided in the link
stage, with the registered answer of a lane 0 request of the same cycle, in
the same way as the pair link (a lane 0 request that waits heads nothing).
The writeback route credit is still counted from the allocation cycle, and
the commit monitor shows a commit in the link stage.

The unit's checker asserts the two timing rules that this relies on: a drain
is never raised in the cycle after the lock of its page was taken, and a fill
buffer or lock is never free in the cycle after a waiter left it.

Lane ready
~~~~~~~~~~

``lookup_ready`` and ``cacheable_ready`` are registered. ``lookup_ready[0]``
is low for the single cycle in which the flip sequencer borrows lane 0's
cache copy (twice for a host-to-device flip, once for the other direction).
``cacheable_ready[l]`` is high when at least l + 1 fill buffers are certain to
be free in the answer stage two cycles on, counting the ``RD_S`` and ``RD_E`` in
the answer stage and in the allocation stage and one prefetch. Only the fill
buffers need this reserve, because a read that finds no lock parks.

Fill buffers
------------

A buffer is allocated for one table line and goes through ``FillRead``
(read to issue), ``FillWait`` (read outstanding) and ``FillData`` (bias bits
held). Reads are issued one a cycle from a registered offer, picked round
robin. The offer holds the read's address, and the buffer keeps the table
base it was read at. The address of each buffer is summed in parallel with
the arbitration and the one-hot grant selects one of them, which keeps the
adder out of series with the read hold and the round robin. ``rd_id`` is the
buffer number and comes back with the data. Poison or an error on the read
turns every bit of the line to host, queues an ``ElogBiasRead`` report with
the DPA that was read and pushes a write-back of that DPA (see Write-backs).
The buffer then goes on as with good data.

A flip updates the bits of a buffer in ``FillData`` that holds its line, and
marks a buffer in ``FillWait`` stale. A stale buffer drops its data when it
arrives and reads the line again. The flip's table write has returned before
the update, so the second read sees the new byte. A read issued in the update
cycle is issued after the write response and needs no mark.

In ``FillData`` the buffer offers its line to the cache from a registered
offer, which a flip patches like the buffer's own bits, and its list may be
walked by the tracker. It is freed when its cache write has landed, its
waiter count is 0 and no lookup joined in that cycle, and at the earliest one
cycle after the write landed, so that a lookup that read the set before the
write still finds it. The end of a clear drops the offer and every pending
cache write, because that data predates the clear.

A park buffer (see below) reads its line again but never writes the cache,
because the line is cached already.

Write-backs
-----------

``ak_bias_rewrite`` holds up to 8 write-backs of bad reads, in the order the
reads returned. An entry holds the table base and line of the read and a
strobe of one bit a page, all set when it is pushed. The oldest entry is
written with byte 0 under its strobe, and leaves the queue when its write
response returns. One write-back is outstanding at a time, because write
responses carry no id. Since the entry keeps its own base, a change of
``BIAS_BASE`` does not move it.

A fill buffer whose line matches a pending entry of the current base does not
offer its read, so no read of the line reaches memory before the write-back's
response. That takes 64 compares of the table line beside 8 of the base.
A read is issued only while the reads outstanding or on offer and the pending
write-backs number fewer than 8 together, so a bad read always finds a free
entry.

The write-back takes the table write port while no clear runs and the flip
sequencer is outside its write and update steps, from ``SeqWrite`` to
``SeqUpdateWrite``. A flip that reaches ``SeqWrite`` while a write-back is
offered or outstanding waits for its response. A write-back therefore waits
for at most one flip write, and one more for each write-back ahead of it, so
at most 15 table writes in all, each as long as the memory takes to accept
and answer it, plus the four update cycles of each flip. It does not wait for
a flip's drain, probes or recalls.

A flip's update clears the page's strobe bit in every entry of its line and
of the current base. A flip that wrote before the write-back has always
updated by the time the write-back starts, so the write leaves its byte
alone. A flip whose write comes after the write-back writes its byte over
the zero. The line ends with the flip's byte either way, and the write-back's
poison flag is clear.

The unit's checker keeps its own queue of owed write-backs, each with the
address that its read used. It asserts that the write-back goes to that
address with byte 0, oldest first, that no table read of an owed address is
issued before the write-back's response, that no other table write is issued
while a write-back waits for its response, and that no write-back waits for
more than 15 other table writes. A cover point shows a fill buffer held back
by an owed write-back of its line.

Locks, waiter counts and release
--------------------------------

A lock entry is ``LockHeld`` while its flip waits or runs and ``LockRelease``
after the unlock. It stays, catching new arrivals, until its waiter count is
0 and no lookup joined in that cycle, and at least one cycle after the
unlock.

Fill buffers and locks add the joins of a cycle to their waiter counts one
cycle later, which keeps the count adders off the decisions. A buffer or lock
with joins still to be counted is not freed. A waiter cannot be released
before the cycle after its join, because the tracker lists it in the link
stage and presents it one cycle later at the earliest, so no count goes
below 0.

The tracker walks a list while ``fill_release`` or ``lock_release`` of that
list is high. It presents the head waiter on ``resolve_*`` and gets the
verdict one cycle later:

.. csv-table::
   :header: "List", "Verdict", "Tracker action"
   :widths: 10 30 40

   "fill f", "``BiasHost``, ``BiasDevice``", "link the waiter (search the CAM, link in order)"
   "fill f", "``BiasLocked``, ``verdict_lock`` k", "move the waiter to the tail of lock k's list"
   "fill f", "``BiasMiss``", "leave it at the head, try again later (no lock free)"
   "lock k", "``BiasHost``, ``BiasDevice``", "link the waiter"
   "lock k", "``BiasLocked``, k", "leave it at the head: the page is locked again for a device-to-host flip, stop walking"

The tracker may present the next waiter of the same list in the cycle after
the head, before the head's verdict. If the head stays, the unit answers the
next one with a stay too, so nothing overtakes it. Verdicts come from
registered state only: the fill buffer's bits, the lock's final bias and the
lock table.

Hot-page detector
-----------------

The detector has 16 entries of (page, count, first cycle, old). It is fed one
cycle after the answer stage by every atomic lookup of a page inside the
table that is not answered ``BiasDevice``, lane 0 first. That is an atomic
answered ``BiasHost``, and one that waits on a lock (``BiasLocked``) or on a
fill buffer (``BiasMiss``). It runs in two stages:

- The compare stage compares both pages with the 16 entries and registers
  the results. An entry that the count stage writes in the same cycle is
  compared with that stage's page instead, so a page written in the cycle
  before still matches.
- The count stage, one cycle later, counts and writes. A matched live entry
  counts up, a matched old entry restarts at 1, and a new page takes the
  lowest entry that is free or old. Ages and the free pick come from the
  entries as they are in this stage.

The age of each entry is compared with ``FLIP_WINDOW`` one cycle ahead and
kept in ``old``, which keeps the subtraction out of the counting path and
lets an entry left alone longer than the 16-bit counter wraps still read as
old. The new counts are compared with
``FLIP_THRESHOLD`` in the next cycle, and a count that reaches it raises a
one-cycle request another cycle later. The sequencer accepts it only when it
is idle, no device-to-host flip is queued, no clear runs, a lock is free, no
other lock is taken in that cycle, the page is not locked or waited on in a
fill buffer, and no ``RD_S`` or ``RD_E`` of the page is in the answer stage. An
accepted page leaves the detector. A dropped page keeps counting and asks
again at its next atomic. The threshold, the window and the table base and
size are used from flops one cycle after they change.

Flip sequencer
--------------

One flip runs at a time. Queued device-to-host flips go first, in the order
their locks were taken (resolver, then lane 0, then lane 1 within a cycle).

.. csv-table::
   :header: "Step", "Host to device", "Device to host"
   :widths: 20 40 40

   "lock", "taken when the request is accepted", "taken by the ``RD_S`` or ``RD_E``"
   "check", "borrow lane 0's copy for a cycle. A cached device page is unlocked at once, with no write and no event", "none"
   "drain", "``drain_valid`` with the page, wait for ``drain_done``", "same"
   "probe", "``probe_valid`` for the 64 lines in order. Every line answered held gets one ``inv_valid``. At most 32 recalls are offered or outstanding", "none"
   "write", "one byte 1, strobe of the page's byte, wait for the write response", "one byte 0"
   "update", "borrow lane 0's copy, rewrite the way that holds the line with the page's bit changed, update and mark fill buffers", "same"
   "unlock", "lock to ``LockRelease`` with bias 1, event 7", "bias 0, event 7"

During the update the fill buffers may not write the cache, from the cycle
before the read to the write, so the other 63 bits of the line cannot change
under the flip. The update's write lands in the unlock cycle, and the lock
still catches new arrivals in the cycle after, so a lookup that read the set
in the write cycle meets the lock.

A read waiter on a lock released with device bias locks the page again
(``LockHeld``, queued as a device-to-host flip), and the rest of the list
stays behind it.

Table clear
-----------

``clear_start`` (a ``BIAS_CLEAR`` write of 1) waits for a running flip and a
write-back in flight to end, then writes every line of the table,
``min(BIAS_SIZE, 256)`` MB from ``BIAS_BASE``, with a full strobe and byte 0,
one a cycle as the memory takes them. ``clear_busy`` is high from the start
until the last write response. The end empties the cache and marks every
outstanding fill stale. No flip or write-back starts while the clear runs,
and queued write-backs go out after it. Write responses carry no address, so
a failed clear write is logged at the table base.

Memory channels
---------------

``ak_bias_mem_split`` sends each table read and write to the channel that
DPA bit 8 of its line selects, as for any line. Each ``ak_mem_channel`` takes
them through two-entry stages of their own and lets them take turns with the
tracker's commands when both wait. While the table has nothing to send, the
tracker keeps one read and one write a cycle.

Table lines use the same ``AxID`` hash as the rest of memory, so a table
transaction can share an ID with tracker transactions. The memory returns
responses of one ID in issue order, and the channel sorts each R beat and B
response as it arrives, ahead of the R queue and the write lists:

- The channel counts every read and every write outstanding per ID, table
  or tracker (64 counters each way). A response leaves the count one cycle
  after it arrives, which keeps the response ID off the counters.
- At issue, a table read or write records its ID and the number of older
  transactions of that ID still outstanding. That is the count, less a
  response of the ID counted down in that cycle and one arriving in it.
- Every response of the ID counts the older number down. The response that
  finds a table transaction of its ID at 0 belongs to it, and any other goes
  to the tracker's ID lists as before.

Table reads keep their record in the slot of their fill buffer (8). Table
writes take any free one of 32 slots per channel, which bounds the table
writes outstanding on a channel. Tracker responses see no extra cycle.

A table write needs no line buffer read. Its W beat is built in the channel
from ``wr_byte`` repeated over the line and ``wr_strobe``, with the poison
flag clear, and takes the same one-cycle step into the W queue as a line
buffer read, so W stays in AW order.

The split merges table data from the two channels through a queue each, as
deep as there are fill buffers, so they never fill. Only bit 0 of each table
byte is kept, which is all the unit reads. Channel 0 goes first. Write
responses only need counting, so the split adds those of both channels and
their errors into two counters and hands them on one a cycle.

The channel checker keeps a queue of owners per ID, pushed at issue, and
compares every sort with it. It also checks the table handshakes, one read
per fill buffer, that no table response comes without a request, and the
shape of table W beats. The split's checker checks the routing and that its
queues never overflow.

A 1 MB clear (16,384 lines) takes about 16,400 cycles at a memory latency of
48 cycles, close to the one write a cycle of the table port.

Interfaces
----------

``ak_bias_if`` (modports ``tracker`` and ``bias``):

.. csv-table::
   :header: "Signal", "From", "Meaning"
   :widths: 24 8 50

   "``lookup_valid[l]``", "tracker", "lane l allocated a request other than ``WR_EVICT`` and ``EVICT`` in this cycle"
   "``lookup_page[l]``", "tracker", "page of the request, DPA bits 39:12"
   "``lookup_cacheable[l]``", "tracker", "the request is ``RD_S`` or ``RD_E``"
   "``lookup_atomic[l]``", "tracker", "the request is an atomic, host or accelerator"
   "``lookup_ready[l]``", "bias", "any lookup may be presented on lane l"
   "``cacheable_ready[l]``", "bias", "an ``RD_S`` or ``RD_E`` may be presented on lane l"
   "``result[l]``", "bias", "answer two cycles after the lookup: ``BiasHost``, ``BiasDevice``, ``BiasMiss``, ``BiasLocked``"
   "``result_fill[l]``", "bias", "fill buffer list of a ``BiasMiss``"
   "``result_lock[l]``", "bias", "lock list of a ``BiasLocked``"
   "``fill_release[f]``", "bias", "list of fill buffer f may be walked"
   "``lock_release[k]``", "bias", "list of lock k may be walked"
   "``resolve_valid``", "tracker", "a waiter is presented"
   "``resolve_on_lock``", "tracker", "its list is lock ``resolve_lock``, else fill buffer ``resolve_fill``"
   "``resolve_page``, ``resolve_cacheable``", "tracker", "the waiter's page and whether it is ``RD_S`` or ``RD_E``"
   "``verdict``, ``verdict_lock``", "bias", "answer in the next cycle, see the release table"
   "``drain_valid``, ``drain_page``", "bias", "drain request of a flipping page, held until ready"
   "``drain_ready``", "tracker", "snapshot taken in this cycle"
   "``drain_done``", "tracker", "one-cycle pulse, every snapshot entry has retired"

The tracker links a waiter only when its verdict comes, so it keeps same-line
order only if no later lookup of a waiting page gets past the page's waiters.
The unit therefore keeps this rule. While a page has waiters in a list (the
fill buffer of its table line while that line is read, or its lock while the
page is locked), every later lookup of that page is answered with that list
until its last waiter has left. The fill buffer comes first. A page that is
locked while its fill buffer still holds it keeps its new lookups on the
buffer, even after the buffer's own last waiter has left, and their verdicts
move them to the tail of the lock in order.

``ak_bias_waiter_chk`` checks the rule on the interface in every simulation
of the unit. It counts the waiters of each list from the answers and the
verdicts, and keeps the table line and pages of each fill list and the page
of each lock list. Its state is per list, not per page. It cannot see which
pages a buffer holds once its list is empty, so for a lock list it also takes
``BiasMiss`` and checks instead that the verdict of such a waiter moves it to
the lock.

.. csv-table::
   :header: "Assertion", "Statement"
   :widths: 30 60

   "``waited_page_keeps_fill``", "a lookup of a page with waiters in a fill list is answered ``BiasMiss`` with that list"
   "``waited_page_keeps_lock``", "a lookup of a page with waiters in a lock list, and in no fill list, is answered ``BiasLocked`` with that lock, or ``BiasMiss``"
   "``waited_fill_moves_to_lock``", "a fill list's waiter of a page with waiters in a lock list stays or moves to that lock"
   "``fill_list_one_line``, ``lock_list_one_page``, ``moved_waiter_lock_page``", "a fill list holds waiters of one table line, a lock list of one page"
   "``leave_counted_waiter``", "a verdict takes a waiter only from a list that holds one"

Lane 1's answer is checked against the lists with lane 0's join of the same
cycle. A lookup decided while its page lies past the table is left out,
because such a page is answered ``BiasHost``. It can only have waiters if
``BIAS_SIZE`` was written while requests waited, which software must not do.
The covers ``waited_fill_page_asked_again`` and
``waited_lock_page_asked_again`` show a second lookup of a waiting page being
answered, and ``waited_lock_page_on_fill`` the lookup of a locked page that
its fill buffer still catches.

``ak_bias_flip_if`` (modports ``bias`` and ``tracker``):

.. csv-table::
   :header: "Signal", "From", "Meaning"
   :widths: 24 8 50

   "``probe_valid``, ``probe_line``, ``probe_ready``", "bias", "allocate a ``TrkIntProbe`` entry for the line"
   "``probe_done_valid``, ``probe_done_line``, ``probe_done_held``", "tracker", "result of the probe's filter pass, one a cycle"
   "``inv_valid``, ``inv_line``, ``inv_ready``", "bias", "allocate a ``TrkIntFlipInv`` entry for the line"
   "``inv_done_valid``, ``inv_done_line``", "tracker", "the recall entry retired, after its memory write of dirty data, one a cycle"

``ak_bias_mem_if`` (modports ``bias`` and ``memory``):

.. csv-table::
   :header: "Signal", "From", "Meaning"
   :widths: 24 8 50

   "``rd_valid``, ``rd_line``, ``rd_id``, ``rd_ready``", "bias", "read of one table line (DPA bits 39:6), id 0 to 7"
   "``rsp_valid``, ``rsp_id``, ``rsp_data``", "memory", "the line, never refused, any order"
   "``rsp_poison``, ``rsp_error``", "memory", "``RUSER`` set, ``SLVERR`` or ``DECERR``"
   "``wr_valid``, ``wr_line``, ``wr_strobe``, ``wr_byte``, ``wr_ready``", "bias", "write ``wr_byte`` into every strobed byte lane, poison flag clear"
   "``wr_done_valid``, ``wr_done_error``", "memory", "write response, never refused"

The top-level ports of ``ak_bias_unit`` besides these are ``cfg`` (the flip
and table fields), ``clear_start``, ``clear_busy``, ``elog`` (``ElogBiasRead``
and ``ElogMemWriteErr``, source 3), ``init_done`` (high from the first cycle
after reset), ``evt_flip`` (event 7), and ``evt_table_read`` and
``evt_table_write``, which pulse for every table read and write the memory
port accepts. The register block counts them in events 3 and 4, beside the
tracker's own reads and writes. A second pulse of an event in one cycle is
added to the same counter, so none is lost.

What the tracker must do
------------------------

- Present a lookup for every allocated request except ``WR_EVICT`` and
  ``EVICT``, in the allocation cycle, and hold a lane's allocation while
  ``lookup_ready`` (any request) or ``cacheable_ready`` (``RD_S``, ``RD_E``) of
  that lane is low.
- Link the request in its link stage, two cycles after the lookup, only on
  ``BiasHost`` or ``BiasDevice``.
  On ``BiasDevice`` the request makes no filter pass. On ``BiasMiss`` append
  the entry to fill list ``result_fill``, on ``BiasLocked`` to lock list
  ``result_lock``, lane 0 before lane 1. An unlinked entry is in no line chain
  and no CAM tail.
- Keep 8 fill lists and 4 lock lists of entries in allocation order (a
  next-entry array as for the resource queues). Walk a list only while its
  release bit is high, one resolve a cycle, and act on each verdict as the
  release table says. A moved waiter goes to the tail of the lock list in the
  cycle its verdict arrives. A waiter linked from a list enters the line CAM
  like a request allocated in its verdict cycle, and links two cycles after
  the verdict. Linking must keep the lists' order.
- Answer the drain: in the ``drain_ready`` cycle, take a snapshot of every
  valid linked entry whose line lies in ``drain_page`` (page compare beside
  the line CAM, including entries linking in that cycle), and pulse
  ``drain_done`` once every snapshot entry has retired. Unlinked waiters and
  later arrivals are not in the snapshot. The unit sends the drain at least
  two cycles after it took the lock, so a request answered without the lock,
  at the latest in the take cycle, has linked by then.
- Never hold more waiters than it has entries. The unit counts at most 256
  waiters a list, and its checker asserts it.
- Allocate ``TrkIntProbe`` and ``TrkIntFlipInv`` entries from the internal
  reserve through lane 1's slot, as for ``TrkIntEvict``. A probe makes its
  filter pass, reports ``held`` on ``probe_done`` and retires. A recall chains
  on its line, snoops every holder, writes dirty data to memory and reports
  ``inv_done`` when it retires. Writebacks to the page keep going during the
  flip, since they are never locked.
- Requests answered ``BiasHost`` while their table line missed may make a
  filter pass as on a host-biased page, which is always safe.

Sizes
-----

.. csv-table::
   :header: "Resource", "Size"

   "bias cache", "2 copies of 256 sets x 4 ways x 78 bits, 64 ``fakeregfile_64x64``"
   "fill buffers", "8"
   "write-backs of bad reads", "8, with the table reads outstanding"
   "lock entries", "4"
   "hot-page entries", "16"
   "recalls per flip", "32"
   "error report queues", "2 x 4"
   "table reads outstanding", "8 in all"
   "table writes outstanding", "32 per channel"

Verification
------------

The unit testbench (``dv/unit/bias``) stands in for the tracker and the
memory. It keeps waiter lists, resolves them with random timing and
pipelining, drains linked entries, answers probes from a random set of held
lines, answers recalls late, and returns table reads in any order with random
latency. ``bias_model.py`` holds the rules of the specification: the table and
its poison, the hot-page count, and the answers a lookup or a release may get.
The bench checks every answer, that requests to a page link in allocation
order and never during their page's flip, the flip steps and their order, the
table bytes written, the clear writes, the write-backs and how many table
writes each waited for, the error log and the event counts.

.. csv-table::
   :header: "Test", "Covers"
   :widths: 22 60

   "``lookup_hit_miss``", "cacheable misses wait, a same-cycle request behind, other misses go on and prefetch, hits, pages past the table"
   "``fill_buffers_all_busy``", "memory refusing reads, 8 fills open, ``cacheable_ready`` low, other lookups go on"
   "``poisoned_table_read``", "poison and ``SLVERR`` reads host-biased, ``ElogBiasRead`` entries"
   "``rewrite_after_table_move``", "a write-back waiting across a ``BIAS_BASE`` move writes the old table, and the new table is read without waiting"
   "``read_held_behind_rewrite``", "a read of a line whose write-back waits is held until the write's response, then finds host bias"
   "``rewrite_during_flip_drain``", "a write-back goes out while a flip drains, ahead of the flip's table write"
   "``rewrite_after_flip_of_its_line``", "a bad read landing with a flip's write response is written back after the flip's update, without the flip's byte"
   "``flip_after_rewrite_of_its_line``", "a flip of a page of a line whose write-back waits writes its byte after the full-line write-back"
   "``table_clear``", "every line of a 1 MB table written once, busy, cache emptied, empty clear"
   "``hot_page_threshold``", "15 atomics do not flip, the 16th does, 16 over 4,500 cycles do not"
   "``hot_page_window_edge``", "a second atomic 99 cycles later counts, 100 cycles later restarts"
   "``hot_page_capacity``", "a 17th page is not counted until the others age out"
   "``hot_page_waited_on_fill``", "a request for a page waited on in a fill buffer is dropped and asked again"
   "``hot_page_found_device_under_arrivals``", "a hot page that the cache shows device-biased unlocks with no flip, while requests of the page arrive on both lanes in every cycle around the take and the unlock"
   "``flip_host_to_device``", "drain, 64 probes, 37 held lines with 32 recalls outstanding, table write, waiters linked in order, a read waiter relocks and flips back"
   "``flip_device_to_host``", "``RD_S`` becomes the first waiter, a same-cycle ``RD_S`` and atomic on one line, no probes"
   "``lock_table_full``", "4 locks, a fifth read parks on a fill buffer with a request behind it, other lookups go on"
   "``fill_overlaps_flip``", "a table read outstanding across a flip is read again and its waiter sees the new bias"
   "``fill_lands_during_flip_update``", "table data that arrives with the flip's write response reaches the cache during the update, and the page still reads as flipped"
   "``random_exact``", "2,500 random requests over 24 lines that never leave the cache, exact answers"
   "``random_evicting``", "2,500 random requests over lines that crowd their sets"

The bench keeps at most 256 requests allocated, as the tracker does, and
starts the unit from a random state. Like the tracker, it takes each answer
from the register one cycle after the decision, and the model applies the
table data that landed in the decision cycle only after that answer. The module runs in about 35 s on the
simulator and also passes on Verilator. Thirteen one-line faults put into the
unit by hand were each caught by at least one test. Random runs of 12,000
requests on eight further seeds passed as well.

Synthesis
---------

The unit with its wrapper (``tb_bias``, full size) was synthesized at the
slow corner for 400 MHz with the block's constraints, which give every port
30% of the period, with the script and settings of ``make synth``. The table
compares the unit before and after the write-back queue. Both runs mapped the
cache onto ``fakeregfile_128x64``, which the RAM wrappers no longer choose;
the unit's figures on the current mapping are those of its layout in the
implementation notes (Layout).

=====================  ========  ========
Bias unit              Before    After
=====================  ========  ========
Cells                  39,792    44,545
Registers              6,815     7,352
Area (um2)             14,157    14,744
Macro area (um2)       8,806     8,806
Worst slack (ps)       -33.7     +43.5
Total negative (ps)    -151      0
Failing endpoints      6         0
Estimated slack (ps)   +38       +35
=====================  ========  ========

Before, the only failing group ran from the ``wr_done_valid`` port into the
read report queue. After, no endpoint fails, and the worst path in the layout
estimate runs from a fill buffer's line through the answer-stage compare into
its page mask.

One memory channel with its table port, synthesized alone in the same way,
has a worst slack of +189 ps, in the ID lists as before the table port
was added, and the table sorting has more than +570 ps. The channel grew
from 6,400 to 8,700 um2 and from 11,500 to 15,100 flops, most of it the
per-ID counts and the table order slots. The split takes 670 um2 and 1,100
flops.

Known limits
------------

- The answer register adds one cycle to every request, so the atomic on a
  held line takes 239 cycles in 2H and 235 in 1H against the limit of 240
  (``make test TESTS=test_snoop``), one cycle more than before.
- The netlist of the 1H build with the registered answer (``make synth-1h``)
  was timed again by hand, outside the make targets, for paths from the bias
  unit. The resolver verdict into the waiter-list links missed by 126 ps and
  the answer-stage decision into the lock waiter counts by 112 ps. The late
  join counts and late list links that target both have not been synthesized
  yet.

- The clear of a ``BIAS_SIZE`` of 256 or more (256 MB, 4 M lines) is not
  simulated. The clamp is checked only by reading the RTL.
- A parked read retries on every resolve until a lock frees, which costs
  resolve slots while all 4 locks are held.
- The hot-page detector counts an atomic only at allocation. An atomic that
  waits on a lock or a fill buffer is counted then, even when its page turns
  out device-biased, and is not counted again when it is released.
- The masking of a way made valid in the read cycle matters only when that
  way still holds a line from before a clear or a table move. No test makes
  that case happen.
- The testbench model can tell which hot-page request started a flip only to
  within the requests of the last few cycles, so in random runs it checks
  that every flip was asked for, and the directed tests check the exact
  threshold, window and capacity.
- A change of ``BIAS_BASE`` or ``BIAS_SIZE`` empties the cache but does not
  mark fill buffers stale. A table read outstanding across the change still
  writes its data into the cache, and a buffer holding data still answers
  lookups of its table line until it is freed. Both come from the old table.
- A write-back leaves the bytes of flipped pages out of its strobe and clears
  the line's poison only because the memory stores ``WUSER`` with every
  write, partial ones included. A memory that kept a line's poison across a
  partial write would return the line poisoned again, and the flipped page
  would then read as host-biased.
- A write-back waits for at most 15 table writes, but their length in cycles
  depends on how fast the memory accepts and answers them, so no bound in
  cycles is given.
