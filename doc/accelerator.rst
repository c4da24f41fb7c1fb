Accelerator port
================

The accelerator port is the AXI5 slave ``acc_`` of the 1H build and drives
lane 1 of the tracker, in the place that host 1's ingress and egress take in
the 2H build. It turns every 64-byte beat into one line request,
answers the AXI channels in per-ID order from its own reorder state, and
refuses malformed transfers itself. The RTL is in ``rtl/accel``, with
``accel.f`` and ``accel_chk.f`` as its file lists, and the unit testbench is
in ``dv/unit/accel``.

Structure
---------

.. csv-table::
   :header: "Module", "Job"
   :widths: 24 60

   "``ak_accel_port``", "top: opening on ``INIT_DONE`` and ``ENABLE``, held lines and bursts, owed write beats, error log merge"
   "``ak_accel_input``", "address checks and atomic decode as the address is taken, AW, W and AR input queues"
   "``ak_accel_read_split``", "read burst and read slot allocation, one line read a cycle, read-side allocation for atomics"
   "``ak_accel_write_addr``", "write burst allocation, read-side request of atomics that return data"
   "``ak_accel_write_data``", "pairs W beats with their burst, strobe and poison checks, line writes and atomics with their operand slot"
   "``ak_accel_lane``", "round-robin between reads and writes on the lane, slot fill and fill report"
   "``ak_accel_intake``", "takes tracker responses, old values and local answers, one a cycle, and lands them"
   "``ak_accel_order``", "per-ID order of bursts: outstanding beat counts, lists and the send queue (one instance per direction)"
   "``ak_accel_read_return``", "read slots, read data buffer, R streamer"
   "``ak_accel_write_return``", "burst answers and the B queue"
   "``ak_accel_pkg``", "AXI fields, records, checks and the operand placement functions"

A read flows AR queue, split, lane, tracker, intake, read return. A write
flows AW queue, write address stage, write data stage, lane, tracker,
intake, write return. An atomic takes the write path and, when it returns
data, also a read burst and a read slot, which it gets from the split
through a small allocation port.

Ports
-----

Besides ``clk``, ``rst_n``, ``cfg`` and ``init_done``, the port has the AXI
signals of the specification's accelerator slave list without the ``acc_``
prefix, and these lane-side interfaces.

.. csv-table::
   :header: "Port", "Type", "Core signal in the 1H build"
   :widths: 14 22 30

   "``alloc``", "``ak_alloc_if.lane``", "``alloc_lane1``"
   "``lbuf_wr``", "``ak_lbuf_wr_if.client``", "``lbuf_wr_lane1``"
   "``opbuf_wr``", "``ak_opbuf_wr_if.client``", "``opbuf_wr_lane1``"
   "``trk_rsp``", "``ak_rsp_if.dst``", "``trk_rsp1``"
   "``lbuf_rd``", "``ak_lbuf_rd_if.client``", "``lbuf_rd_egress1``"
   "``amo_rsp``", "``ak_amo_rsp_if.dst``", "``amo_old_lane1``"
   "``elog``", "``ak_elog_if.src``", "``elog_accel``"
   "``req_event``", "output", "``events[EvtLane1Req]``"

The core places the port in ``ak_dcoh_lanes``, which holds both lanes. In the
1H build the port's ``req_event`` drives event 1, host 1's error log and
snoop interfaces are tied off, and the atomic unit's old values reach the
port through ``amo_old_lane1`` because every source other than host 0 is
routed there. In the 2H build the ``acc_`` outputs are tied low and the
inputs are left unread.

The port reads ``cfg.enable``, ``cfg.contained[SrcAccel]``,
``cfg.bias_table_base`` and ``cfg.bias_table_size``. It never writes back,
so ``ready_writeback`` and the route signals of ``ak_alloc_if`` stay unread.
It has no tag release and no error answer towards an egress, because its
errors never leave the port. The parameters ``READ_BURSTS``, ``READ_BEATS``
and ``WRITE_BURSTS`` (256 each, at most 512) size the reorder state.

Tags and reorder state
----------------------

The 10-bit tag of every line request is the reorder index, so a response
finds its place without a search. Bit 9 is the direction. A read carries
the number of its read slot, and a write or an atomic the number of its
write burst, so all line requests of one write burst share a tag. The
tracker only hands tags back, so shared tags are harmless to it.

Both directions use ``ak_accel_order``, which keeps for each burst its ID,
the count of beats still owed, a head flag and a link to the next burst of
the same ID, and for each ID its tail. A burst becomes sendable when it is
the head of its ID and its count is zero. We queue it at that moment instead
of searching for it:

- A completion that takes a head's count to zero queues it.
- When a burst is sent, its successor becomes head one cycle later, so the
  link read and the count check sit in different cycles. That handoff queues
  the successor if its count is already zero, or reaches zero in the handoff
  cycle.

The two rules can fire in one cycle for different bursts, so there are two
send queues, each as deep as the table, and a round-robin between them. An
entry sits in at most one queue, and only one burst per ID is ever queued,
so the order between the queues does not matter. An append to an ID whose
only burst is leaving in the same cycle starts a new list. Free entries come
from a fresh counter after reset and then from a recycle FIFO, so there is
no initialization sweep.

Reads
-----

The split allocates the read burst with its first slot, then one slot a
beat, links the slots of the burst, and queues one line read a cycle. A
refused read takes a burst entry only. Its refusal goes through the intake
like any completion, so it reaches the send queue the same way.

The intake reads DRS data from the tracker slot in the cycle it takes the
response, because the tracker retires the entry one cycle after the
handshake. A slot read that the line buffer refuses keeps its grant until
it is taken. Data lands in the read buffer (``ak_ram_1r1w``, 256 x 512 bits,
mapped onto register file macros) one cycle later.

A read burst is sent once all its beats have landed, so its beats leave back
to back and R never waits in the middle of a burst. The streamer follows the
slot links one beat a cycle and frees each slot as it reads it. This costs
the first beat of a burst the time the rest of the burst takes to land,
which we accept for the simpler R path.

Writes and atomics
------------------

The address stage allocates the write burst with the number of line
requests it owes, or one for an atomic or a refused burst, and hands the
burst to the data stage through a four-entry queue. W is taken only while an
accepted burst owes beats, and beats are counted from ``AWLEN``. The data
stage:

- sends a full-strobe beat as a line write, with the poison flag when any
  ``WPOISON`` bit is set;
- drops a beat with a partial strobe and answers it locally with ``SLVERR``;
- sends an atomic with its operand slot built from the byte lanes at
  ``AWADDR``, or answers it locally when a strobe is missing or an operand
  is poisoned;
- drains the beats of a refused burst and answers it after the last one,
  because B must follow the last write beat.

A reserved ``AWATOP`` value names no kind that returns data, so it is
refused with B only.

An atomic that returns data has a read burst and slot of its own. The write
burst records them with the byte offset, and the intake writes the old value
into that slot, placed in the lanes at ``AWADDR``. A refused atomic of a
kind that returns data gets a refused read burst with the R beat count that
AXI expects. ``SLVERR`` from a poisoned line is flagged by the old value's
poison bit.

Errors and opening
------------------

The checks and the atomic decode run as an address is taken, with the
containment bit and bias table of that cycle, and the verdict travels with
the address through its queue. This keeps the compare of the bias table off
the allocation paths, and the end of the table sits in a register, so a
change of ``BIAS_BASE`` or ``BIAS_SIZE`` reaches the checks one cycle late.

Three sources report errors (the split, the address stage and the data
stage), each holding one report until the log takes it, so none is lost and
``elog.lost`` stays low. A transfer is logged once with the class of its
first fault. ``AWREADY`` and ``ARREADY`` follow ``INIT_DONE`` and ``ENABLE``
one cycle late. Every control flop is reset, and the data buffers and
records are not.

Limits at the channels
----------------------

The split and the address stage take their table entries a few cycles after
the handshake, and the R and B queues hold answers whose entries are already
free. The tables alone would therefore let a few transfers past the limits of
the specification, so two counters hold the limits at the channels:

- The read line count rises by ``ARLEN`` + 1 at the handshake of an accepted
  read and by one when an atomic takes a read slot. It falls as each beat
  that held a slot leaves on R. ``ARREADY`` stays low unless the new burst
  fits under ``READ_BEATS``.
- The write burst count rises at every AW handshake and falls at every B
  handshake. ``AWREADY`` stays low at ``WRITE_BURSTS``.

``ARREADY`` depends on ``ARLEN`` in the same cycle, through a 10-bit add and
compare. A burst of more than 64 beats is refused anyway and is never held
back, but a refused read of up to 64 beats waits for room as if it took
lines. Read lines limit the read bursts too, because every accepted read has
at least one line.

Rate and size
-------------

The lane takes one line request a cycle, shared round-robin between the
read split and the write data stage. With a tracker that always accepts and
answers after 40 cycles, 64-beat reads and writes together measured 1.000
line requests a cycle in the unit test (1,536 reads and 1,536 writes).
In the 1H build, 16-beat reads and writes to pages with no conflict, with
120 ns memory, ran at 1.000 line requests a cycle (0.500 R beats and 0.500
W beats) over a window of 2,048 cycles in ``test_read_write_rate``.

The reorder state is mostly flops: per ID a tail and a valid bit in each
direction, per burst an ID, a count, a head flag and a link, the send and
recycle queues, per slot a link and its answer, plus the burst records of
the intake. Only the read data buffer is large enough to map onto macros
(32 register files of 64 x 64). Synthesized alone at the slow corner with
the block's constraints, as ``make pnr`` does for its layout:

.. csv-table::
   :header: "Figure", "Value"

   "cells", "235,101"
   "registers", "58,636"
   "area", "41,014 um2, of which 7,338 um2 macros"
   "worst setup slack at 2.5 ns, before placement", "+134.8 ps (ideal clock)"
   "worst setup slack after routing, slow corner", "+28.2 ps"
   "worst hold slack after routing", "+32.1 ps (slow corner), +18.2 ps (fast corner)"

The first synthesis had the bias table compare on the allocation path
(-216 ps), which is why the checks now run as the address is taken.

Verification
------------

``dv/unit/accel`` runs the port alone. ``accel_model.py`` is the
transaction-level reference model, written from the specification: memory
with poison flags, the refusal order, the write and strobe rules and the
atomic mapping, on top of the shared atomic model. ``tracker_model.py``
stands in for the tracker, line buffer, operand buffer and atomic unit. It
allocates entries, takes fills, executes each line's requests in allocation
order against its own memory, and answers in any order after a random
latency. The scoreboard watches the port's own AXI signals and checks every
B and R against per-ID queues filled from the reference model, and at the
end compares the error log as a multiset and both memories line by line.
AXI reads and writes come from the cocotbext-axi master. Atomics and
malformed transfers come from a small driver on a second face of the
wrapper, and R and B for IDs 0xC0 to 0xFF go back to it.

.. csv-table::
   :header: "Test", "What it covers"
   :widths: 24 60

   "``reads_writes_interleaved``", "bursts of 1 to 64 beats on six IDs, 24 in flight, stalls on every channel"
   "``full_length_bursts``", "64-beat writes and reads of whole pages on one ID"
   "``same_id_handoff``", "single-beat bursts of one ID whose answers land every other cycle, so each completes in its handoff cycle"
   "``atomics_every_kind``", "every AWATOP operation, both sizes, Swap, Compare of three sizes in both halves, hits and misses, boundary operands, WRAP, a same-line run"
   "``refused_transfers``", "every refusal of the table, the bias table edge and its 256 MB clamp, partial strobe, poisoned writes and reads, atomics on a poisoned line, containment without line requests"
   "``backpressure_everywhere``", "random traffic with every channel stalled at random and a tracker quota of 24"
   "``reset_in_traffic``", "reset with traffic in flight, quiet ports in reset, closed until ``INIT_DONE`` and ``ENABLE``, an access offered in the first cycle after reset, clean traffic after"
   "``enable_gates_addresses``", "no burst taken while ``ENABLE`` is clear"
   "``error_log_backpressure``", "refusals from all three report sources while the error log is held off"
   "``full_rate``", "lane rate with an always-ready tracker, limit 0.95 line requests a cycle"

The first nine passed in the simulator on seeds 1 to 21 and under
Verilator, which starts from a random state, on seed 1. A run takes 30 to
70 seconds of wall time. One-line faults planted in the order module, the
intake, the data stage, the operand placement, the R streamer, the split and
the opening logic were each caught, the handoff race only by
``same_id_handoff``.

At the top level, ``dv/tests/test_accel_port.py`` drives the 1H build
through ``dv/env/accel_agent.py`` and checks it against the block's
reference model, with host 0 traffic on the same lines. It covers every
atomic, bursts of 1 to 64 beats in per-ID order, refusals and their log,
poison, containment, backpressure on every channel including the limits
above, contention with host 0 holding lines, reset and the rate. The
benches for the host ports hold the ``acc_`` inputs idle.

Open points
-----------

- Every line request of a write burst carries the same tag. A top-level
  check that expects unique tags per source must key accelerator writes by
  burst.
- R starts only when a whole burst has landed, which adds latency to long
  bursts.
- An atomic that returns data needs a free read slot, so with R held off by
  the master, atomics and the writes behind them wait.
- A ``WLAST`` that disagrees with ``AWLEN`` is not detected.
- Atomics that return data count against the read lines, so a mix of
  atomics and reads closes ``ARREADY`` before 256 read lines are held.
- The reorder state costs about 58,000 flops at the default sizes. The two
  send queues and the recycle queue of each order table, 256 entries each,
  are the first candidates for RAM if area matters.
