Akaroa-DCOH interface specification
===================================

Akaroa-DCOH sits between the host link and two memory channels of a memory
expander. It tracks every host request to device memory, executes far atomics
next to memory and, once the snoop filter is in, keeps host caches coherent
with back-invalidate snoops. This document states what is seen at the ports
and registers. The testbench and the reference model are written from it, and
where it and the RTL disagree this document decides which one changes.

Everything runs on one clock (``clk``, 400 MHz) with one synchronous
active-low reset (``rst_n``). All ports are synchronous to ``clk``.

Builds and parameters
---------------------

Two tops are built from one source tree. Both instantiate the same core.

.. csv-table::
   :header: "Top", "Host ports", "Lane 1", "Accelerator port"

   "``ak_dcoh_1h``", "1 (``h0_``)", "accelerator", "yes (``acc_``)"
   "``ak_dcoh_2h``", "2 (``h0_``, ``h1_``)", "host 1", "no"

A lane is one allocation port of the request tracker. Lane 0 is always host 0.

.. csv-table::
   :header: "Parameter", "Full size", "Place and route", "Meaning"

   "``TRACKERS``", "256", "64", "request tracker entries"
   "``FILTER_SETS``", "4096", "512", "snoop filter sets of 16 ways"

The simulation build runs at full size unless a test says otherwise. The
filter capacity test uses ``FILTER_SETS = 64`` (1,024 lines) with a footprint
of 4,096 lines. Tests that fill the tracker also run at ``TRACKERS = 64``.

Ports
-----

Host port
~~~~~~~~~

Each host port ``hN_`` (N = 0, or 0 and 1 in the 2H build) has six channels.
Direction is seen from the block.

.. csv-table::
   :header: "Channel", "Signal", "Dir", "Width", "Meaning"
   :widths: 8 22 5 6 40

   "Req", "``hN_req_valid``", "in", "1", "message valid"
   "", "``hN_req_ready``", "out", "1", "block ready"
   "", "``hN_req_opcode``", "in", "4", "opcode"
   "", "``hN_req_tag``", "in", "10", "host tag"
   "", "``hN_req_addr``", "in", "52", "host physical byte address"
   "", "``hN_req_credit``", "out", "1", "request credit return pulse"
   "", "``hN_req_wb_credit``", "out", "1", "writeback credit return pulse (``EVICT``)"
   "RwD", "``hN_rwd_valid``", "in", "1", "beat valid"
   "", "``hN_rwd_ready``", "out", "1", "block ready"
   "", "``hN_rwd_opcode``", "in", "4", "opcode"
   "", "``hN_rwd_tag``", "in", "10", "host tag"
   "", "``hN_rwd_addr``", "in", "52", "host physical byte address"
   "", "``hN_rwd_amo_op``", "in", "4", "atomic operation"
   "", "``hN_rwd_amo_size``", "in", "2", "atomic size"
   "", "``hN_rwd_data``", "in", "512", "line data or atomic operands"
   "", "``hN_rwd_poison``", "in", "1", "data poisoned"
   "", "``hN_rwd_last``", "in", "1", "last beat of the message"
   "", "``hN_rwd_credit``", "out", "1", "request credit return pulse"
   "", "``hN_rwd_wb_credit``", "out", "1", "writeback credit return pulse (``WR_EVICT``)"
   "BIRsp", "``hN_birsp_valid``", "in", "1", "snoop response valid"
   "", "``hN_birsp_ready``", "out", "1", "block ready"
   "", "``hN_birsp_tag``", "in", "8", "snoop tag"
   "", "``hN_birsp_state``", "in", "2", "response state"
   "", "``hN_birsp_data``", "in", "512", "dirty line"
   "", "``hN_birsp_poison``", "in", "1", "dirty line poisoned"
   "", "``hN_birsp_credit``", "out", "1", "credit return pulse"
   "NDR", "``hN_ndr_valid``", "out", "1", "response valid"
   "", "``hN_ndr_ready``", "in", "1", "host ready"
   "", "``hN_ndr_opcode``", "out", "2", "``CMP`` or ``ERR``"
   "", "``hN_ndr_tag``", "out", "10", "host tag"
   "", "``hN_ndr_err_code``", "out", "4", "error code"
   "", "``hN_ndr_credit``", "in", "1", "credit return pulse"
   "DRS", "``hN_drs_valid``", "out", "1", "data response valid"
   "", "``hN_drs_ready``", "in", "1", "host ready"
   "", "``hN_drs_tag``", "out", "10", "host tag"
   "", "``hN_drs_data``", "out", "512", "line data or old value"
   "", "``hN_drs_poison``", "out", "1", "data poisoned"
   "", "``hN_drs_state``", "out", "2", "granted state"
   "", "``hN_drs_credit``", "in", "1", "credit return pulse"
   "BISnp", "``hN_bisnp_valid``", "out", "1", "snoop valid"
   "", "``hN_bisnp_ready``", "in", "1", "host ready"
   "", "``hN_bisnp_opcode``", "out", "2", "``INV`` or ``INV_SET``"
   "", "``hN_bisnp_tag``", "out", "8", "snoop tag"
   "", "``hN_bisnp_addr``", "out", "52", "host address of the line or set"
   "", "``hN_bisnp_credit``", "in", "1", "credit return pulse"

Memory channel
~~~~~~~~~~~~~~

Both builds have two AXI4 master channels ``m0_`` and ``m1_``.

.. csv-table::
   :header: "Signal", "Dir", "Width", "Signal", "Dir", "Width"

   "``mC_awid``", "out", "6", "``mC_arid``", "out", "6"
   "``mC_awaddr``", "out", "40", "``mC_araddr``", "out", "40"
   "``mC_awlen``", "out", "8", "``mC_arlen``", "out", "8"
   "``mC_awsize``", "out", "3", "``mC_arsize``", "out", "3"
   "``mC_awburst``", "out", "2", "``mC_arburst``", "out", "2"
   "``mC_awvalid``", "out", "1", "``mC_arvalid``", "out", "1"
   "``mC_awready``", "in", "1", "``mC_arready``", "in", "1"
   "``mC_wdata``", "out", "512", "``mC_rid``", "in", "6"
   "``mC_wstrb``", "out", "64", "``mC_rdata``", "in", "512"
   "``mC_wlast``", "out", "1", "``mC_rresp``", "in", "2"
   "``mC_wuser``", "out", "1", "``mC_rlast``", "in", "1"
   "``mC_wvalid``", "out", "1", "``mC_ruser``", "in", "1"
   "``mC_wready``", "in", "1", "``mC_rvalid``", "in", "1"
   "``mC_bid``", "in", "6", "``mC_rready``", "out", "1"
   "``mC_bresp``", "in", "2", "", "", ""
   "``mC_bvalid``", "in", "1", "", "", ""
   "``mC_bready``", "out", "1", "", "", ""

Accelerator slave
~~~~~~~~~~~~~~~~~

The 1H build has an AXI5 slave ``acc_`` with the usual write address, write
data, write response, read address and read data channels. IDs are 8 bits,
addresses 40 bits (device physical address), data 512 bits with a 64-bit
strobe. ``acc_awatop`` (6 bits) carries the atomic type. ``acc_wpoison`` and
``acc_rpoison`` are 8 bits, one per 64 bits of data. The 2H build has no
``acc_`` ports.

APB and interrupt
~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Signal", "Dir", "Width", "Meaning"

   "``apb_psel``", "in", "1", "select"
   "``apb_penable``", "in", "1", "access phase"
   "``apb_pwrite``", "in", "1", "write"
   "``apb_paddr``", "in", "12", "byte address"
   "``apb_pwdata``", "in", "32", "write data"
   "``apb_pstrb``", "in", "4", "write strobe (ignored, every write is a full word)"
   "``apb_pready``", "out", "1", "transfer done"
   "``apb_prdata``", "out", "32", "read data"
   "``apb_pslverr``", "out", "1", "error"
   "``irq``", "out", "1", "interrupt, level, active high"

Host channels
-------------

Handshake and credits
~~~~~~~~~~~~~~~~~~~~~

Every channel is valid/ready, and a transfer happens in a cycle where both
are high. Payload and valid must stay stable while valid is high and ready is
low. On top of the handshake every channel is credited.

- The sender may start a transfer only while it holds a credit, and each
  transfer uses one. Credits come back as one-cycle pulses on the channel's
  ``credit`` signal, at most one per cycle.
- Req and RwD each have two credit classes. Writebacks (``EVICT`` on Req,
  ``WR_EVICT`` on RwD) use the writeback class, returned on
  ``hN_req_wb_credit`` and ``hN_rwd_wb_credit``. Every other message uses the
  request class, returned on ``hN_req_credit`` and ``hN_rwd_credit``. Each
  class has its own input FIFO, and requests cannot use writeback credits, so
  a writeback never waits for a credit behind requests. BIRsp has one class.
- Inbound channels (Req, RwD, BIRsp): the block owes the host 16 credits per
  class and channel after reset. It returns them one per cycle and class once
  ``STATUS.INIT_DONE`` and ``CTRL.ENABLE`` are both set. Afterwards it returns
  one credit of a class for every message (every beat on RwD) that leaves the
  input FIFO of that class.
- Inbound ready is high whenever the block is out of reset, initialized and
  enabled, because each input FIFO holds exactly the owed credits of its
  class. On Req and RwD, ready follows the class of the message offered. A
  host that respects credits therefore never sees ready low in that state. A
  host that sends a message without a credit of its class breaks the
  protocol. The block then holds ready low while that class's FIFO is full and
  loses no message, but no response bound applies.
- Clearing ``CTRL.ENABLE`` stops credit returns only. Credits already held by
  the host stay valid and their messages are accepted. Credits that fall due
  while disabled are returned once ``ENABLE`` is set again.
- Outbound channels (NDR, DRS, BISnp): the block starts with no credit and
  sends only while it holds one. The host returns credits on
  ``hN_<ch>_credit``, and a returned credit can be used from the cycle after
  its pulse. The block counts up to 255 credits per channel, and the host
  must not return more than that. The host may also hold ready low.

Messages from host to block
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Req carries requests without data. RwD carries requests with data, always as
exactly one beat per message with ``last`` = 1. The low 6 bits of the address
are ignored except by atomics, which take the byte offset from them.

.. csv-table:: Opcodes
   :header: "Opcode", "Value", "Channel", "Meaning", "Response"

   "``RD``", "0x0", "Req", "uncached line read", "DRS, state ``GrantI``"
   "``RD_S``", "0x1", "Req", "read, cache shared", "DRS, ``GrantS``"
   "``RD_E``", "0x2", "Req", "read, cache exclusive", "DRS, ``GrantE``"
   "``EVICT``", "0x3", "Req", "clean eviction", "NDR ``CMP``"
   "``WR``", "0x8", "RwD", "full-line write", "NDR ``CMP``"
   "``WR_EVICT``", "0x9", "RwD", "dirty writeback", "NDR ``CMP``"
   "``ATOMIC``", "0xA", "RwD", "far atomic", "DRS with the old value, ``GrantI``"

Every other value is reserved. A Req opcode on RwD and an RwD opcode on Req
are reserved too. ``RD_S`` and ``RD_E`` are described under Snoops, and
``EVICT`` and ``WR_EVICT`` under Writebacks.

The BIRsp channel carries snoop responses (see Snoops).

.. csv-table:: BIRsp states
   :header: "State", "Value", "Meaning"

   "``RspI``", "0", "clean, line no longer held, data ignored"
   "``RspIDirty``", "1", "dirty, ``data`` and ``poison`` hold the full line, line no longer held"
   "reserved", "2, 3", "logged and dropped"

Messages from block to host
~~~~~~~~~~~~~~~~~~~~~~~~~~~

NDR carries completions without data (``CMP`` = 0, ``ERR`` = 1, values 2 and
3 unused). ``err_code`` is 0 with ``CMP``. DRS carries data with a granted
state (``GrantI`` = 0, ``GrantS`` = 1, ``GrantE`` = 2, 3 unused). BISnp carries
snoops (``INV`` = 0, ``INV_SET`` = 1, 2 and 3 unused).

.. csv-table:: Error codes on NDR
   :header: "Code", "Value", "Cause"

   "``Unsupported``", "1", "reserved opcode"
   "``BeatCount``", "2", "RwD message with a beat that has ``last`` = 0"
   "``AtomicForm``", "3", "reserved atomic operation or size, or misaligned offset"
   "``Window``", "4", "address in no window of the host"
   "``Poison``", "5", "poisoned write data or atomic operand"
   "``Contained``", "6", "the source is contained"

Values 0 and 7 to 15 are never sent with ``ERR``.

Requests and their responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``RD`` returns the current line on DRS with ``GrantI``. ``poison`` is set
  when the memory read returned poison or an error. The data of a poisoned
  DRS is not defined.
- ``WR`` writes the full line. ``CMP`` is sent after the memory write response
  has returned. If the write data is poisoned, the line is written with its
  poison flag and the response is ``ERR(Poison)``. A later full-line write
  clears the flag.
- ``ATOMIC`` returns DRS with the old value (see Atomics).
- A memory write that returns ``SLVERR`` or ``DECERR`` is logged, and the
  response stays ``CMP`` (or ``ERR(Poison)``). The content of that line is
  then not defined.
- Every accepted message gets exactly one response, except a message whose
  tag is in flight (see Tags).

Tags
~~~~

Each host has one space of 1,024 tags shared by Req and RwD. A tag is in
flight from the handshake of its message through the cycle of the handshake of
its response on NDR or DRS. A message whose tag is in flight is a reuse. It is
dropped with no response and logged, whatever else is wrong with it, and the
request already holding the tag is not affected. The check is made in ingress
at the handshake. When the response of the tag leaves fewer than 32 cycles
after the handshake of the reusing message, the block may treat that message
either as a reuse or as a new request.

When the first message and the reuse arrive on different channels of one
host, and the reuse arrives before the first message was allocated or
answered, which of the two is dropped is free. The testbench reuses only tags
of requests already allocated.

A malformed RwD message (see Bad input) is checked for reuse with the tag of
its first beat. If that tag is free, the tag is in flight until its
``ERR(BeatCount)`` leaves.

Atomics
~~~~~~~

.. csv-table:: Atomic operations (``amo_op``)
   :header: "Op", "Value", "New value"

   "``ADD``", "0", "old + operand, modulo 2\ :sup:`w`"
   "``SWAP``", "1", "operand"
   "``AND``", "2", "old AND operand"
   "``OR``", "3", "old OR operand"
   "``XOR``", "4", "old XOR operand"
   "``SMIN``", "5", "signed minimum"
   "``SMAX``", "6", "signed maximum"
   "``UMIN``", "7", "unsigned minimum"
   "``UMAX``", "8", "unsigned maximum"
   "``CAS``", "9", "swap value if old equals compare value, else no write"

Values 10 to 15 are reserved.

.. csv-table:: Atomic sizes (``amo_size``)
   :header: "Value", "Width w", "Allowed ops", "Offset must be a multiple of"

   "0", "32 bits", "all", "4"
   "1", "64 bits", "all", "8"
   "2", "128 bits", "``CAS`` only", "16"
   "3", "reserved", "none", ""

The byte offset is ``addr[5:0]``. A reserved op, a reserved size, a 128-bit
op other than ``CAS`` or a misaligned offset gives ``ERR(AtomicForm)``.

Operands sit at fixed places in the RwD data, little-endian, whatever the
offset:

- bytes 0 to w/8 - 1 hold the operand, which for ``CAS`` is the swap value;
- for ``CAS``, bytes 16 to 16 + w/8 - 1 hold the compare value;
- all other bytes are ignored, and only ``data[255:0]`` is kept.

The operation reads ``old = line[8*offset +: w]``, computes the new value and
writes it back in place. ``SMIN`` and ``SMAX`` compare as two's complement of
width w. The response is a DRS with ``GrantI``, ``data[w-1:0]`` = old value
and every other data bit 0.

- A poisoned operand (``poison`` = 1 on the RwD beat) executes nothing, reads
  and writes no memory and gets ``ERR(Poison)``.
- If the line read from memory is poisoned (or the read returned an error),
  nothing is executed or written and the DRS has ``poison`` = 1 and data 0.
  Every same-line atomic that takes the line from this one behaves the same.
  An atomic allocated after the DRS of the same-line atomic ahead of it has
  left reads memory itself.
- A failing ``CAS`` writes nothing to memory.

Windows and translation
-----------------------

A window maps a range of host addresses onto device physical addresses
(DPA, 40 bits, 64-byte lines). It is set by ``WIN_HBASE``, ``WIN_SIZE``,
``WIN_DBASE`` and ``WIN_CTRL.VALID``, all in 1 MB granules. Host address A hits
window w when

- ``VALID`` is set, ``A[51:20] >= HBASE`` and ``A[51:20] - HBASE < SIZE``.

The translated address is

- ``DPA[39:20] = (A[51:20] - HBASE + DBASE) mod 2^20`` and
  ``DPA[19:0] = A[19:0]``.

.. csv-table::
   :header: "Build", "Host 0 searches", "Host 1 searches"

   "1H", "window 0", ""
   "2H", "window 0, then window 2 (shared)", "window 1, then window 2 (shared)"

When a host's private window and the shared window both hit, the private
window wins. A miss in every window of the host gives ``ERR(Window)``. The
window registers exist in both builds, and the 1H build ignores windows 1
and 2. The accelerator addresses DPA directly.

Software must not map a window over the bias table, and must keep window
bases aligned to 1 MB so that host and device address bits agree on the
filter set index. A window register written while requests to that window are
in flight changes the translation of later decodes only, and which of the
requests near the write see the new value is free.

Ingress checks
--------------

Ingress validates each message in this order, and the first failing check
decides the outcome. No failing message reaches the tracker, so none can touch
memory.

1. Tag reuse: dropped, no response.
2. Beat count: ``ERR(BeatCount)``.
3. Containment of the source: ``ERR(Contained)``.
4. Reserved opcode: ``ERR(Unsupported)``.
5. Atomic form: ``ERR(AtomicForm)``.
6. Window: ``ERR(Window)``.

Writebacks go through the same checks as every other message. Poisoned data
is checked after these and does not stop allocation. A poisoned ``WR`` or
``WR_EVICT`` writes a poisoned line, and a poisoned ``ATOMIC`` is answered
``ERR(Poison)`` by the tracker. All three are logged when the message is
accepted.

Ordering
--------

The tracker allocates accepted requests one per lane per cycle. The order of
allocation is the commit order, and the testbench reads it from the commit
monitor.

- Requests to one line take effect in allocation order. Final memory equals
  the serial application of all committed requests in that order, and every
  response carries the value of that serial execution.
- A read allocated after a write of the same line returns the written data,
  even when the write already sent its ``CMP`` and its memory write response
  is still outstanding. An entry that has enqueued its response stays in the
  line CAM until its own memory write response has returned and every entry
  ahead of it in the chain has left. A successor that did not get the full
  line from its predecessor reads memory only after that predecessor's write
  response.
- Messages on one channel of one host are allocated in their channel order.
  Between the Req and RwD channels of one host the order is free, because
  each has its own FIFO. A host that needs a read to follow its write of the
  same line must wait for the write's response.
- Between lanes, allocation order decides. Two requests to one line
  allocated in the same cycle are ordered lane 0 first.
- Requests to different lines have no order.
- Responses carry no order, not even for one line. The host matches them by
  tag.
- Every accepted tag gets exactly one response within the bound given under
  Targets.
- Same-line atomics behind an atomic execute back to back through the atomic
  unit's forwarding path, each seeing its predecessor's result. A failing
  ``CAS`` forwards the unchanged line.
- Two lanes meeting on a tracker entry: the free entries are shared, each lane
  allocates while its count of valid entries is below its ``QUOTA_MAX`` and
  more entries are free than the unused writeback reserves and the unused part
  of ``INT_RESERVE`` (``INT_RESERVE`` less the internal entries held). A lane
  at its quota stalls only itself.
- A lane whose count is at or above its own ``QUOTA_MIN`` also leaves free as
  many entries as the other lane lacks to reach its ``QUOTA_MIN``, unless it
  holds no entry. A lane below its own minimum, or holding no entry, may take
  those entries. Entries a lane already holds count against its minimum, and
  the minimums are guaranteed only while their sum, ``INT_RESERVE`` and the
  writeback reserves fit in ``TRACKERS``, less the one entry that the other
  lane may hold while it holds no other.
- ``QUOTA_MAX`` is at least 1. With the rule above, every lane can always
  hold an entry, whatever the quota and reserve registers hold.
- Victim recalls, flip invalidations and flip probes are internal entries.
  They come from a pool of at most ``TRACKERS`` / 16 entries held at once (16
  at full size, 4 below 64 entries). While fewer than ``INT_RESERVE`` internal
  entries are held, an internal entry is allocated whenever more entries are
  free than the unused writeback reserves. It then takes one of the entries
  that the lanes leave free for ``INT_RESERVE``, even where a lane lacks it to
  reach its ``QUOTA_MIN``. Beyond ``INT_RESERVE``, an internal entry is
  allocated only while more entries are free than the unused writeback
  reserves and the entries that both lanes lack to reach their ``QUOTA_MIN``.
- ``INT_RESERVE`` is at least 1, so internal work always finds an entry,
  whatever the quota and reserve registers hold, and every flip and victim
  recall that requests wait on completes. It is at most the internal pool,
  so it never keeps an entry that no internal work can take, and the lanes
  always have entries beside it and the writeback reserves. Where the minimums, ``INT_RESERVE``
  and the writeback reserves fit in ``TRACKERS``, no internal entry takes an
  entry kept for a lane's minimum.
- The limits above are checked against counts that see a retirement three
  cycles late. A lane at its ``QUOTA_MAX`` allocates again at the earliest in
  the third cycle after one of its entries retires, and a retired entry counts
  as free for every limit from that cycle on. The checks only err on the safe
  side, so no limit is ever passed.
- Internal entries and released bias waiters share lane 1's allocation slot
  with lane 1. An internal entry takes the slot in a cycle in which lane 1
  offers no request, and a waiter's verdict takes it after a cycle in which
  lane 1 allocated nothing. Either one that has waited 31 cycles for the slot
  takes the next one, with both of lane 1's readies low in that cycle. Lane 1
  is therefore held off by internal entries for at most one cycle in 32, and
  by verdicts for at most one cycle in 32 plus one cycle after each cycle in
  which it allocated nothing. An internal entry that has room waits at most 34
  cycles for the slot, and the waiter walk is held for at most 31 cycles in a
  row.
- Two errors logged in the same cycle enter the error log in a free order.

Commit monitor
~~~~~~~~~~~~~~

The tracker carries a bound monitor ``u_core.u_tracker.u_commit_mon`` with one
set of signals per lane, indexed ``[1:0]`` with lane 0 in bit 0. In each cycle
where ``commit_valid[l]`` is high, one request was allocated on lane l, from
``commit_source[l]`` (2 bits, the log source code) with host tag
``commit_tag[l]`` (10 bits) and line ``commit_line[l]`` (DPA bits 39 to 6).
Within a cycle lane 0 is before lane 1. Only requests that passed ingress
appear.

Memory interface
----------------

Each channel is an AXI4 master with 512-bit data that carries single-beat
bursts of one line.

- DPA bit 8 selects the channel, so lines interleave over the two channels at
  256 bytes.
- ``AxADDR`` is the DPA of the line with the low 6 bits 0. ``AxLEN`` = 0,
  ``AxSIZE`` = 6, ``AxBURST`` = INCR, ``WSTRB`` all ones (except for a flip's
  bias table write and a write-back that leaves out flipped bytes, see Bias)
  and ``WLAST`` = 1.
- ``AxID`` is a hash of the line address ``L = DPA[39:6]``:
  ``L[8:3] ^ L[14:9] ^ L[20:15]``. Every transaction to one line uses one ID, so
  writes to a line complete in issue order.
- The block accepts responses in any order the AXI rules allow. R and B are
  not ordered against each other, even on one ID.
- ``WUSER`` = 1 marks a poisoned line. The memory stores the flag of every
  write with the line, whatever its ``WSTRB``, and returns it on ``RUSER`` when
  the line is read.
- ``RUSER`` = 1, or ``RRESP`` of ``SLVERR`` or ``DECERR``, makes the read
  poisoned. ``BRESP`` of ``SLVERR`` or ``DECERR`` is logged.
- W is never sent before its AW. Every channel accepts full backpressure, and
  ``RREADY`` may be held low.
- Up to ``TRACKERS`` transactions can be outstanding per channel.

Snoops
------

The rules below are checked at the top level by the tests and at a small size
by the protocol models (see Protocol models).

Filter and grants
~~~~~~~~~~~~~~~~~

The filter is inclusive of every line a host may cache. ``RD_S`` grants
``GrantS`` and ``RD_E`` grants ``GrantE``, and a host holding ``GrantE`` may
modify the line silently. A host writes back a modified line with
``WR_EVICT`` and drops a clean line with ``EVICT`` (see Writebacks).

.. csv-table::
   :header: "Request", "Snooped before the request takes effect"

   "``RD_S`` from h", "an exclusive holder other than h"
   "``RD_E`` from h", "every holder other than h"
   "``RD`` from h", "an exclusive holder other than h"
   "``WR``, ``ATOMIC``, accelerator write", "every holder, h included"
   "accelerator read", "an exclusive holder"

The device never modifies a line while a host may write it. The host model
flags any memory write to a line that precedes the response to a snoop of
that line.

A poisoned DRS always grants ``GrantI``. A host that sent ``RD_E`` while
holding the line in S drops its S copy when that DRS arrives.

Filter passes and victims
~~~~~~~~~~~~~~~~~~~~~~~~~

Every request on a host-biased page makes exactly one filter pass when it
becomes the active entry of its line, before it reads memory. The pass
decides the final state of the line in the filter for that request and the
snoops it needs. Passes to one line therefore happen in chain order.

- An ``RD_S`` or ``RD_E`` that misses takes a free way among the ways that the
  requester's partition allows (``PART_WAYS_0`` or ``PART_WAYS_1`` for lines of a
  private window, ``PART_WAYS_SHARED`` for lines of the shared window).
- When no allowed way is free, the pass picks a pseudo-LRU victim among the
  allowed ways that the busy-way mask leaves free. The mask covers every entry
  that has made its pass and still holds a way, and every recall already
  started for a way. The requester's pass is refused and an internal recall
  entry for the victim's line is allocated. The recall chains on the victim's
  line like any request, makes its own pass (which snoops every holder and
  frees the way) and writes back dirty data. The refused request tries its
  pass again once the recall has retired.
- A request that finds every allowed way busy is refused and tries again
  later, and so is a request to a set under invalidation.
- A recall never removes a holder without a snoop, because it changes the
  filter only in its own pass, in chain order behind every request to the
  victim's line allocated before it. A request waiting before its pass on the
  victim's line therefore still finds the line held.

Snoop protocol
~~~~~~~~~~~~~~

- ``INV`` carries the host address of the line in the host's own window. It
  always invalidates. The host answers ``RspI`` or ``RspIDirty`` (see Host
  obligations).
- Snoop tags are 8 bits, and up to 64 snoops are outstanding. In the 2H build
  each target host can hold at most 32 of them. A response is matched by its
  host and its tag.
- Four of each host's places are kept for ``INV_SET``, one for each set
  invalidation that can be live (see Set invalidation). A host therefore
  holds at most 28 outstanding ``INV`` in the 2H build (60 in the 1H build),
  and a set invalidation never delays an ``INV`` to a host that is below that
  limit.
- A host that holds all its snoops delays only the snoops that include it.
  Snoops to the other host are sent meanwhile. This also holds while the
  silent host has every one of its ``INV`` places taken and further snoops to
  it wait, and while it has run out of snoop tags (see Timeouts and
  quarantine).
- Snoop after response: a BISnp to host h leaves only after every NDR and DRS
  to h that was enqueued in egress before it has been sent. A host that takes
  a snoop has therefore already received every response ordered before it.
- Dirty data merged into an entry's data slot, from a snoop response or a
  writeback, marks the slot dirty and wins over memory data in whichever
  order the two arrive. A dirty slot is written to memory before its owner
  leaves the tracker, whatever the owner did (a failing ``CAS``, a poisoned
  operand, an ``RD``, an ``RD_S`` or ``RD_E`` grant), unless a same-line
  successor takes over the line and the mark. Internal entries always write
  it.

Writebacks
~~~~~~~~~~

- ``WR_EVICT`` and ``EVICT`` use writeback credits and a writeback queue of
  their own in ingress, and are exempt from page locks. When they need a
  tracker entry they take it from the host's writeback reserve, never from
  the quota or the general pool, so they never wait behind requests. Requests
  that wait in ingress for tracker entries hold only request credits, and a
  host can always send a writeback on a writeback credit (Handshake and
  credits).
- Ingress passes a BIRsp from host h on to the snoop engine only after every
  ``EVICT`` and ``WR_EVICT`` that h's port accepted before it, or in the same
  cycle, has left ingress. An ``EVICT`` leaves when it is allocated. A
  ``WR_EVICT`` leaves once its data has been written to the data slot that
  the tracker routes it to, which is its own or that of the entry it merges
  into. A writeback that fails an ingress check leaves when the check fails.
  The response's own timer has stopped at its handshake, so the wait never
  makes it time out.
- Every ``WR_EVICT`` from h is checked before it can merge. Its data is
  discarded, it is answered ``CMP`` and it is logged (``ElogStaleWriteback``)
  when h has a quarantined snoop tag that still covers the line (see Timeouts
  and quarantine), or when h is neither the exclusive holder in the filter nor
  the target of a live ``INV`` for the line or a live ``INV_SET`` for its set.
  This catches a host whose snoop timed out.
- A ``WR_EVICT`` that passes the check looks at its line's active entry, which
  is the oldest chain entry that has not yet enqueued its response. When that
  entry waits for its filter pass (also after a refusal by a locked set), or
  has a snoop to h still to send or outstanding, the writeback is merged into
  its data slot as dirty data and answered ``CMP`` at once. Otherwise it takes
  an entry and chains like a write.
- The active entry has one merge place for each host, so a writeback from a
  host that does not own the line never keeps the owner's writeback from
  merging. Every merged writeback is judged exactly once, as kept or stale,
  also when its data lands in the same cycle as its target's filter pass.
- Outside a set invalidation the first writeback to merge is kept when h had
  a live ``INV`` of the line at its check, when it merged after the entry's
  filter pass, or when that pass finds h the exclusive holder. A writeback
  that merges after one from the other host is kept when h had a live ``INV``
  of the line at its check, or else when the entry's filter pass sends an
  ``INV`` to h. Without a live snoop its data is written only after that
  pass, so h's snoop responses wait in ingress until then, or until the pass
  is refused. After a refusal the data is written at once and the later pass
  judges it. A kept writeback of the second place replaces the data of the
  first.
- The data slot holds the data of one place at a time. A writeback that is
  not judged at its check, and finds the data of the other place in the slot,
  waits in its own tracker entry instead (it is parked) until it is judged.
  It is answered ``CMP`` at once like any merged writeback. A parked
  writeback found stale is discarded and logged. One found kept is written to
  memory by its own entry, and the target drops the data in its slot and
  reads the line from memory once that write is complete, so the kept data
  replaces the other place's. A kept writeback whose data was replaced before
  it was judged poisons the line.
- A host keeps at most ``TRACKERS``/16 writebacks parked (16 at full size),
  so half of its writeback reserve stays free for the writebacks that answer
  a set invalidation. A writeback that would park beyond that is discarded
  and logged as stale, and the target's line is poisoned, because either
  data may be the owner's.
- An uncorrectable error in a filter set loses the filter's record of the
  set, so the block cannot tell which host owns a line of it. A host answers
  ``INV_SET`` only after it has sent ``WR_EVICT`` for every modified line of
  the set (Host obligations), and no grant is made in a set while it waits
  for or is under invalidation. A merged writeback from h is therefore judged
  under set invalidation unless h had already answered, or timed out on, the
  ``INV_SET`` of the locked set at its check. Such a writeback is judged by
  the target's filter pass as above. Every other merged writeback that has no
  live ``INV`` of the line is judged under set invalidation at one of these
  points:

  - its check, when h has a live ``INV_SET`` for the line's set;
  - the target's first refusal by a locked set or by an uncorrectable error
    in the set, when it was checked before that refusal;
  - the target's next refusal by a locked set, when it was checked after the
    first refusal. A refusal by an error that has not locked the set does not
    judge it, and if the error is gone at the next pass, that pass judges it
    as above.

  Under set invalidation a writeback is kept unless the writeback in the
  other host's place of the same entry is already kept, in which case it is
  stale, so the first kept writeback stands. When one refusal judges both
  places, the writeback whose data is in the slot came first and is kept,
  and the parked one is stale.
- A merged writeback that is not kept is stale. It keeps its ``CMP``, and its
  data is discarded and logged (``ElogStaleWriteback``). Two stale places
  found at one pass give two log entries.
- The target does not go on (no memory read or write of its slot, no
  response) before the data of every writeback merged into it, kept or
  stale, has been written, and before a kept parked writeback has been
  written to memory. A writeback merges in the same cycle as its
  target's filter pass only when that pass sends an ``INV`` to h (for the
  first place, when it finds h the exclusive holder), so the target then
  also waits for h's answer.
- An ``EVICT`` that finds any entry on its line, active or still waiting in
  the line's chain, is answered ``CMP`` at once and takes no tracker entry.
  The host's presence bit stays in the filter until a later pass of the line
  removes it. Until then a request that snoops the holders of the line sends
  the host one ``INV``, which the host answers ``RspI`` because it holds
  nothing. That snoop is the whole cost, and no data is at risk.

Timeouts and quarantine
~~~~~~~~~~~~~~~~~~~~~~~

- A snoop times out ``SNOOP_TIMEOUT`` cycles after egress accepted it, and
  only while it is unanswered. Its timer stops at the BIRsp handshake, so a
  response held behind the host's writebacks never times out. The engine
  checks its snoops in turn, one a cycle, so a snoop may time out up to 128
  cycles after that, and a response in that interval may be taken either as
  the answer or as late.
- When an ``INV`` times out, the owning entry gets poison and the line is
  written to memory with the poison flag. This happens even if the silent host
  held the line clean, because the block cannot know. A full-line write that
  owns the snoop (a host ``WR`` or a line of an accelerator write) instead
  writes its own data and poison flag and is answered as usual. The host is
  dropped from the filter, the tag is quarantined, the timeout is logged and
  ``IRQ_STATUS.SNOOP_TIMEOUT`` is set.
- A late response to a quarantined tag frees the tag, and is discarded and
  logged.
- A quarantined tag of h covers the line of its ``INV``, or every line of
  the set of its ``INV_SET``, in the ``WR_EVICT`` check until a filter pass
  grants h a covered line exclusive (``GrantE``). From that pass on the tag
  no longer covers that line, and for ``INV_SET`` it no longer covers any
  line of the set. The tag itself stays quarantined, so a late response is
  still discarded as late. A new timeout of h covers the line again.
- A ``WR_EVICT`` of the copy that the timed-out snoop covered is therefore
  discarded when it is checked before that pass. A host that keeps the host
  obligations sends its new request for the line only after the ``CMP`` of
  its old writeback, and the check comes before that ``CMP``, so the old copy
  is always caught. A writeback checked after the pass cannot be told from
  one of the new copy and is taken as the holder's.
- After a grant in a set whose ``INV_SET`` to h is quarantined, an old copy of
  another line of the set is caught only by the holder check, because h was
  dropped from every way of the set at the timeout. A further uncorrectable
  error in that set before the tag is released has such a writeback judged
  under set invalidation, where it can be kept.
- A quarantined tag that is never answered is released after ``QUARANTINE``
  further timeouts of the same host. While its host is not contained, a
  released tag is never used again for a snoop to that host. A late response
  then finds no snoop with its tag and is dropped as an unknown tag, and never
  completes a newer snoop. The tag is free for snoops to the other host at
  once.
- A host that stops answering loses a tag to every timeout. When h has no
  free tag and no snoop outstanding, so that every one of its 256 tags is
  quarantined or retired, a snoop to h is not sent. It takes its slot
  without a tag and times out within 128 cycles of taking it, with the
  outcome of a timeout of that snoop (the line poisoned for ``INV``, h
  dropped from the filter, ``ElogSnoopTimeout`` logged with tag 0,
  ``IRQ_STATUS.SNOOP_TIMEOUT`` set and event 6 counted, but not event 5),
  except that nothing is quarantined and no quarantined tag is released by
  it. A snoop to h is sent again as soon as a late response frees a tag or
  containment returns the retired ones. A request that must snoop a silent host is therefore answered
  within the response bound whether or not software contains the host.
- A response with an unknown tag, a reserved state, dirty data from a host
  that the filter records as a sharer only, or data for ``INV_SET`` is logged
  and dropped. The snoop stays outstanding until a well-formed response or its
  timeout.

Set invalidation
~~~~~~~~~~~~~~~~

A double-bit error in a filter set locks the set against passes. The set
invalidation then waits until no tracker entry is between its filter
decision for the set and its response, which is to say no entry holds a way
of the set. Every grant decided for the set thus reaches its host ahead of
the ``INV_SET``, which is then sent to every host. Its address carries the
set index in bits 6 and up (the filter's set bits) and zeros elsewhere. When
every host has answered or timed out, the set is rewritten empty and
unlocked. A ``WR_EVICT`` to a set under invalidation skips its filter pass
and only writes memory.

Up to four sets are locked at once, and each locked set has its own
``INV_SET`` to every host, so the set invalidations of different sets run
side by side and a silent host's timeout is waited out once for all of them.
A host therefore has up to four ``INV_SET`` outstanding. A double-bit error
in a further set while four are locked refuses the pass without locking the
set or logging it, and a retry locks the set once one of the four has been
unlocked. A request that meets an uncorrectable set is answered within the
response bound while at most eight such sets wait at once (four locked and
four more waiting for a lock entry), because it then waits for at most one
set invalidation ahead of its own.

A timed-out ``INV_SET`` poisons nothing, because the block cannot tell which
lines of the set the host held. The host is dropped from every way of the
set, and the tag is quarantined and the timeout logged as for ``INV``. The
tag covers every line of the set in the ``WR_EVICT`` check until the host is
granted a line of the set exclusive (see Timeouts and quarantine).

Host obligations
~~~~~~~~~~~~~~~~

The block relies on the host side of the link to keep these rules, and the
testbench's host agent keeps them.

- A host has at most one ``RD_S``, ``RD_E``, ``EVICT`` or ``WR_EVICT`` per
  line in flight, and while one of them is in flight it has no other request
  to that line in flight. ``RD``, ``WR`` and ``ATOMIC`` to one line may be in
  flight together. Without this, an upgrade ``RD_E`` can cross the host's own
  ``EVICT`` and leave the host exclusive with no presence in the filter.
- A host answers ``INV`` from its cache state at once, with ``RspIDirty`` and
  the line if it holds the line modified and with ``RspI`` otherwise (also
  when it holds nothing). It never waits on its own requests.
- A host sends a writeback once it holds a writeback credit, even while its
  own requests wait for request credits. Those requests may be waiting for a
  flip that recalls the line being written back.
- A host answers ``INV_SET`` after it has sent ``WR_EVICT`` for every modified
  line of the set. Clean lines of the set are dropped silently. The answer is
  ``RspI`` and carries no data.

Bias
----

Device memory is split into 4 KB pages, each host-biased (0) or
device-biased (1).

- The bias table holds one byte per page in device memory, starting at DPA
  ``BIAS_BASE`` and ``BIAS_SIZE`` MB long. Page p (``DPA[39:12]``) uses the byte
  at ``BIAS_BASE * 2^20 + p``, whose bit 0 is the bias and whose other bits are
  0. Pages past the table are host-biased. A ``BIAS_SIZE`` of 256 or more
  covers every page, and only its first 256 MB are table.
- ``BIAS_CLEAR`` writes zeros over the table. Software must start it, and wait
  for it to read 0, before setting ``CTRL.ENABLE``. The clear writes every
  line of the table in full, with the poison flag clear, and reads 0 once
  every write response has returned. A clear started during a flip, or while
  a write-back of a bad read is outstanding, begins when that ends, and no
  flip starts while it runs. Write-backs still waiting are issued after the
  clear.
- The bias cache holds 1,024 table lines (256 sets of 4 ways), 64 pages each.
  It is emptied by reset, at the end of a clear and when ``BIAS_BASE`` or
  ``BIAS_SIZE`` changes.
- A read of the table that returns poison, ``SLVERR`` or ``DECERR`` makes
  every page of that table line host-biased, and the line is written back to
  the table as host bias. The write-back is one write of zeros with the poison
  flag clear, to the DPA that the read used. No later read of that DPA is
  issued before the write-back's response has returned, so a read after the
  line has left the bias cache finds host bias.
- Software writes ``BIAS_BASE`` or ``BIAS_SIZE`` only while ``STATUS.IDLE``
  reads 1, because a table read still outstanding at the write fills the
  bias cache from the table it read. Such a write does not move a pending
  write-back. It still writes the table that its line was read from, and only
  reads of that same DPA wait for it.
- Write-backs are issued one at a time, in the order their reads returned. A
  write-back is never issued between a flip's table write and the end of that
  flip, and otherwise goes ahead of the next flip's table write. It therefore
  waits for at most 15 other table writes: the write-backs ahead of it (7 at
  most) and one flip's table write before each of them and before itself. It
  never waits for a flip's drain, probes or recalls, but it does wait for a
  clear that is running.
- A page of the line whose flip ends (is counted by event 7) after the bad
  read returned keeps the byte of that flip. If the flip's table write comes first, the write-back's
  ``WSTRB`` leaves that byte out, and if the write-back comes first, the flip
  writes its byte after it. The table line then holds, with the poison flag
  clear, the byte of the last flip of every such page and 0 in every other
  byte. A flip that ended before the read was issued is part of what the read
  returned, and is lost with the rest of the line. A flip that ends while the
  read is outstanding makes the line be read again, and the first read gives
  no write-back.
- A bad table read is logged once per read as ``ElogBiasRead``, with source 3
  and the DPA of the table line. A table write that fails is logged as
  ``ElogMemWriteErr``, with the DPA of the written line for a flip or a write
  back and of the table base for a clear.
- A flip writes only its page's byte, 1 for device bias and 0 for host bias,
  and is counted by event 7 once its write response has returned.
- Table reads and writes go out on the memory channels like any other line.
  A table line uses the channel that its DPA bit 8 selects and the ``AxID``
  hash of its line address. A flip's write has ``WSTRB`` set for its page's
  byte only. The table adds at most 8 reads in all and 32 writes per channel
  to the transactions outstanding on the channels, and it counts in events 3
  and 4 like any memory read and write.
- Device-biased pages make no filter pass. A host ``RD_S`` or ``RD_E`` to a
  device-biased page flips the page to host bias first. A page that collects
  ``FLIP_THRESHOLD`` atomics within ``FLIP_WINDOW`` cycles flips to device bias,
  after back-invalidating every line of the page that the filter shows held.
- An ``RD_S`` or ``RD_E`` that misses the bias cache, and every later request to
  the same page other than ``WR_EVICT`` and ``EVICT``, waits unlinked on the
  fill buffer in allocation order. When the bias is known, they are linked in
  that order or moved to the page lock.
- A page is locked from the start of a host-to-device flip, or from the moment
  a device-to-host flip becomes necessary, which is when an ``RD_S`` or
  ``RD_E`` finds the page device-biased. The lock is taken before that request
  is linked, and the request becomes the first waiter. When all 4 lock
  entries are taken, the request instead waits on a fill buffer like a miss,
  with every later request to its page behind it, and takes the lock when its
  turn comes and an entry is free.
- A request that meets a locked page (host writebacks excepted, see
  Writebacks) gets a tracker entry but is not linked into a line chain. It
  waits in allocation order in the lock table, and the waiters are linked in
  that order after unlock.
- The page stays locked to new arrivals until its last waiter has left the
  lock table, and that waiter takes effect ahead of every request that
  arrives after it.
  A waiter that needs a new flip when its turn comes locks the page again and
  keeps every later waiter behind it.
- While a page has waiters in a fill buffer or in its lock, every later
  request to that page other than a writeback waits in the same list until
  its last waiter has left. A page still waited on in a fill buffer keeps its new requests there
  even once it is locked, and they move to the lock in order.
- Atomics already linked on other lines of a flipping page finish under the
  old bias.

The hot-page detector counts atomics on pages inside the table that the bias
unit did not find device-biased at allocation, which includes pages whose
table line misses the bias cache. Atomics that wait on a locked page or on a
fill buffer are counted at allocation. For example, three atomics that wait
on a page's flip to device and one more allocated after the page is flipped
back to host, all within ``FLIP_WINDOW`` cycles of the first, count four.
The detector holds counts for up to 16 pages.

- An atomic to a page with no count, or allocated ``FLIP_WINDOW`` or more
  cycles after the first atomic of the page's count, starts a new count of 1.
  Otherwise it adds 1. Two atomics allocated in one cycle count lane 0 first.
- An atomic to a new page while 16 pages hold counts younger than
  ``FLIP_WINDOW`` is not counted.
- When a count reaches ``FLIP_THRESHOLD`` the page asks for a host-to-device
  flip. A ``FLIP_THRESHOLD`` of 0 asks for none. The request is dropped when
  another flip is running or waiting, when every lock entry is taken or
  another is being taken, when the page is locked or waited on in a fill
  buffer, or when an ``RD_S`` or ``RD_E`` of the page is being allocated as
  the flip would start.
  A dropped page keeps its count and asks again at its next atomic. A page
  whose flip starts loses the count of the atomics allocated before the
  start. An atomic allocated in the last few cycles before the start may
  instead begin the page's next count.
- A hot page whose table line is in the bias cache and shows it
  device-biased already is unlocked without a flip, and no byte is written.
  Otherwise the flip runs and writes 1 again.

Accelerator port
----------------

The port drives lane 1 of the tracker in the 1H build.

- Reads and writes are INCR bursts of 64-byte beats (``AxSIZE`` = 6) that do
  not cross 4 KB. Each beat is one line request on lane 1. A write beat with a
  strobe that is not all ones is not written and the burst is answered
  ``SLVERR``.
- ``AWATOP`` maps onto the atomic unit for little-endian single-beat
  transfers of 4 or 8 bytes (AtomicStore and AtomicLoad) or 8, 16 or 32 bytes
  in total (AtomicCompare). ADD, EOR, SET, SMAX, SMIN, UMAX and UMIN map onto
  ``ADD``, ``XOR``, ``OR``, ``SMAX``, ``SMIN``, ``UMAX`` and ``UMIN``, CLR is an
  ``AND`` with the inverted operand, AtomicSwap is ``SWAP`` and AtomicCompare
  is ``CAS``. AtomicStore returns only B. AtomicLoad, AtomicSwap and
  AtomicCompare return the old value on R in the addressed byte lanes.
- Responses return in AXI order per ID.
- An unsupported size, burst type, alignment, endianness or atomic gives
  ``SLVERR``. An address inside the bias table gives ``DECERR``. Either way
  nothing is written.
- A read of a poisoned line, or of one whose memory read returned an error,
  returns ``RRESP`` OKAY with every ``RPOISON`` bit set. Any
  ``WPOISON`` bit set writes the line with the poison flag and answers
  ``SLVERR``, and an atomic with poisoned operands executes nothing.

Transfers and line requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``AWREADY`` and ``ARREADY`` follow ``INIT_DONE`` and ``CTRL.ENABLE`` one
cycle late. They can be high only in a cycle that follows one in which both
were set. Write data is taken only for bursts whose address has been
accepted, so write data and responses of accepted bursts still flow while
``ENABLE`` is clear. The port counts write beats from ``AWLEN`` and ignores
``WLAST``.

Each line request carries source ``SrcAccel`` and a 10-bit tag that holds
the port's reorder index. Bit 9 is 0 for a read, whose low bits name the
read slot of that line, and 1 for a write or an atomic, whose low bits name
the write burst. Every line request of one write burst therefore carries the
same tag. The tracker returns the tag with the response and does not
interpret it. Event 1 counts the line requests of the port.

The port holds up to 256 read bursts, 256 read lines and 256 write bursts,
each from its address handshake until its last R beat or its B. A read line
is held until its own R beat, and a refused read holds no line. Any mix of
IDs may be outstanding within these limits, and the address channels wait
when one is reached. Responses of one ID leave in the order of the address
handshakes, and responses of different IDs in any order. The beats of one
read burst leave back to back, never interleaved with another burst.

Atomics
~~~~~~~

An atomic is one beat (``AWLEN`` = 0) with ``AWBURST`` INCR. AtomicCompare
may also use WRAP.

.. csv-table::
   :header: "Transfer", "``AWSIZE``", "``amo_size``", "``AWADDR`` a multiple of"

   "AtomicStore, AtomicLoad, AtomicSwap", "2 or 3", "32 or 64 bits", "4 or 8"
   "AtomicCompare", "3, 4 or 5", "32, 64 or 128 bits", "4, 8 or 16 (half the size)"

The operand is read from the byte lanes at ``AWADDR``. For AtomicCompare the
compare value lies in the byte lanes at ``AWADDR`` and the swap value in the
other half of the ``AWSIZE``-aligned outbound data. The port places them in
the operand slot as the Atomics section places the operands of ``ATOMIC``,
with the offset ``AWADDR[5:0]``. Every ``WSTRB`` bit of the outbound data
must be set, and any ``WPOISON`` bit of the beat makes the operands
poisoned. The old value returns on R in the byte lanes at ``AWADDR``, with
every other byte 0.

- An atomic with poisoned operands, or with a strobe missing from its
  outbound data, executes nothing and is answered ``SLVERR``, on R as well
  when it returns data.
- An atomic whose line is poisoned, or whose memory read returned an error,
  executes nothing. B is ``SLVERR``, and R, when the atomic returns data, is
  ``SLVERR`` with every ``RPOISON`` bit set and data 0.
- A refused atomic of a kind that returns data still answers on R, with one
  beat per write beat, half as many for AtomicCompare and at least one.
- A reserved ``AWATOP`` value is refused and answered on B only.
- As AXI requires, the ID of an atomic is not in use by another outstanding
  transfer. If it is, the order of its R against reads of that ID is free.

Refusals
~~~~~~~~

The port checks each transfer in this order, and the first failing check
decides the answer. A refused burst writes nothing and sends no line
request. It still takes all its write beats, and a refused read returns
``ARLEN`` + 1 beats. Every beat that is not OKAY carries data 0.

.. csv-table::
   :header: "Fault", "Answer", "Class"
   :widths: 40 30 16

   "``CONTAIN`` bit 2 set", "``SLVERR``", "``ElogContained``"
   "``AxSIZE`` not 6, burst not INCR, ``AxADDR[5:0]`` not 0, a 4 KB crossing (so also ``AxLEN`` above 63), or an atomic of a form not in the table above", "``SLVERR``", "``ElogAccSlverr``"
   "``AxADDR`` inside the bias table, from ``BIAS_BASE`` for ``BIAS_SIZE`` MB but at most 256 MB", "``DECERR``", "``ElogAccDecerr``"
   "write beat with a partial strobe", "the beat is not written, the burst ``SLVERR``", "``ElogAccSlverr``"
   "write beat with a ``WPOISON`` bit set", "line written poisoned, the burst ``SLVERR``", "``ElogWritePoison``"
   "atomic with poisoned operands", "nothing executed, ``SLVERR``", "``ElogWritePoison``"

A transfer is logged once, with the class of its first fault, the AXI ID as
its tag and ``AxADDR`` as its address. Only the beats with a fault are
dropped, and the other beats of the burst are written.

Registers
---------

All registers are 32 bits at byte addresses on APB. Unused bits read 0. A
transfer completes with at most one wait state. An address that is not word
aligned or not in the map gives ``PSLVERR``, reads 0 and writes nothing. A
write to a read-only register is ignored without error, and a read of a
write-only register returns 0.

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Address", "Name", "Bits", "Access", "Reset", "Meaning"
   :widths: 8 14 8 6 10 40

   "0x000", "``ID``", "31:0", "RO", "0x414B4443", "block identifier"
   "0x004", "``VERSION``", "7:0", "RO", "1", "minor version"
   "", "", "15:8", "RO", "0", "major version"
   "", "", "16", "RO", "build", "1 in the 2H build"
   "", "", "17", "RO", "build", "1 when the accelerator port is present"
   "0x008", "``CTRL``", "0", "RW", "0", "``ENABLE``"
   "0x00C", "``STATUS``", "0", "RO", "0", "``INIT_DONE``"
   "", "", "1", "RO", "0", "``ENABLED`` (``ENABLE`` and ``INIT_DONE``)"
   "", "", "2", "RO", "1", "``IDLE``, no tracker entry valid"
   "0x010", "``IRQ_STATUS``", "0", "W1C", "0", "``ERROR_LOGGED``"
   "", "", "1", "W1C", "0", "``ELOG_OVERFLOW``"
   "", "", "2", "W1C", "0", "``SNOOP_TIMEOUT``"
   "", "", "3", "W1C", "0", "``CONTAINED``"
   "0x014", "``IRQ_ENABLE``", "3:0", "RW", "0", "enable per ``IRQ_STATUS`` bit"

Windows
~~~~~~~

Window w is 0 (host 0 private), 1 (host 1 private) or 2 (shared).

.. csv-table::
   :header: "Address", "Name", "Bits", "Access", "Reset", "Meaning"
   :widths: 12 14 8 6 6 40

   "0x020 + 0x10 w", "``WIN_HBASE_w``", "31:0", "RW", "0", "host address bits 51:20"
   "0x024 + 0x10 w", "``WIN_SIZE_w``", "19:0", "RW", "0", "size in MB, 0 is empty"
   "0x028 + 0x10 w", "``WIN_DBASE_w``", "19:0", "RW", "0", "DPA bits 39:20"
   "0x02C + 0x10 w", "``WIN_CTRL_w``", "0", "RW", "0", "``VALID``"

Resources
~~~~~~~~~

.. csv-table::
   :header: "Address", "Name", "Bits", "Access", "Reset", "Meaning"
   :widths: 8 18 8 6 10 40

   "0x060", "``QUOTA_MAX_0``", "8:0", "RW", "``TRACKERS``", "most entries lane 0 may hold, at least 1"
   "0x064", "``QUOTA_MAX_1``", "8:0", "RW", "``TRACKERS``", "most entries lane 1 may hold, at least 1"
   "0x068", "``QUOTA_MIN_0``", "8:0", "RW", "0", "entries kept for lane 0"
   "0x06C", "``QUOTA_MIN_1``", "8:0", "RW", "0", "entries kept for lane 1"
   "0x070", "``INT_RESERVE``", "8:0", "RW", "8", "entries kept for internal work, 1 to the internal pool"
   "0x080", "``SNOOP_TIMEOUT``", "23:0", "RW", "8192", "snoop timeout in cycles"
   "0x084", "``QUARANTINE``", "7:0", "RW", "16", "timeouts before a silent tag is freed, at most 32 (2H) or 64 (1H)"
   "0x088", "``FLIP_THRESHOLD``", "7:0", "RW", "16", "atomics to a page that flip it"
   "0x08C", "``FLIP_WINDOW``", "15:0", "RW", "4096", "cycles over which they are counted"
   "0x090", "``BIAS_BASE``", "19:0", "RW", "0", "DPA bits 39:20 of the bias table"
   "0x094", "``BIAS_SIZE``", "19:0", "RW", "0", "bias table size in MB"
   "0x098", "``BIAS_CLEAR``", "0", "W1S", "0", "start the table clear, reads 1 while running"
   "0x0A0", "``PART_WAYS_0``", "15:0", "RW", "0xFFFF", "filter ways for host 0 private lines"
   "0x0A4", "``PART_WAYS_1``", "15:0", "RW", "0xFFFF", "filter ways for host 1 private lines"
   "0x0A8", "``PART_WAYS_SHARED``", "15:0", "RW", "0xFFFF", "filter ways for shared window lines"
   "0x0C0", "``CONTAIN``", "2:0", "RW", "0", "contained sources (host 0, host 1, accelerator)"
   "0x0C4", "``CONTAIN_MASK``", "18:0", "RW", "0", "classes that contain their source"

The legal range of ``QUARANTINE`` is the depth of the engine's quarantine
table, 32 tags per host in the 2H build and 64 in the 1H build. A write
whose bits 7:0 hold a larger value is clamped to that depth, and the register
reads back the clamped value.

A write of 0 to ``INT_RESERVE``, ``QUOTA_MAX_0`` or ``QUOTA_MAX_1`` is stored
as 1, and the register reads back 1.

The legal range of ``INT_RESERVE`` is 1 to the internal pool, the most
internal entries held at once: ``TRACKERS`` / 16, and 4 below 64 entries.
A write whose bits 8:0 hold a larger value is clamped to the pool, and the
register reads back the clamped value. Where the pool is smaller than 8
(below 128 entries), the reset value is the pool.

Error log and counters
~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Address", "Name", "Bits", "Access", "Reset", "Meaning"
   :widths: 10 16 8 6 6 40

   "0x100", "``ELOG_STATUS``", "5:0", "RO", "0", "entries held, 0 to 32"
   "", "", "15:8", "RO", "0", "entries lost, saturates at 255"
   "0x104", "``ELOG_HEAD0``", "4:0", "RO", "0", "class of the oldest entry"
   "", "", "9:8", "RO", "0", "source"
   "", "", "25:16", "RO", "0", "tag"
   "0x108", "``ELOG_ADDR_LO``", "31:0", "RO", "0", "address bits 31:0"
   "0x10C", "``ELOG_ADDR_HI``", "19:0", "RO", "0", "address bits 51:32"
   "0x110", "``ELOG_CYCLE``", "31:0", "RO", "0", "cycle count when logged"
   "0x114", "``ELOG_POP``", "31:0", "WO", "", "any write drops the oldest entry"
   "0x118", "``ELOG_STICKY``", "18:0", "W1C", "0", "one bit per class, set when logged"
   "0x200 + 4 e", "``EVENT_COUNT_e``", "31:0", "RO", "0", "count of event e, wraps"
   "0x280", "``EVENT_CLEAR``", "0", "W1S", "0", "clears every event counter"

The head registers read 0 while the log is empty. ``ELOG_POP`` on an empty log
does nothing. The cycle count is a free-running 32-bit counter that is 0 in
the first cycle after reset ends.

.. csv-table:: Events
   :header: "e", "Event"

   "0", "message taken from host 0 on Req or RwD, once per message, writebacks and messages that fail an ingress check included"
   "1", "message taken from host 1 as for event 0, or line request of the accelerator port"
   "2", "atomic executed"
   "3", "memory read issued, bias table reads included"
   "4", "memory write issued, bias table writes included"
   "5", "snoop sent"
   "6", "snoop timeout"
   "7", "bias flip"
   "8", "correctable filter error"

Counters 9 to 31 read 0.

An ``EVENT_CLEAR`` write clears the counters in the cycle after the one in
which it completes (``apb_pready`` high). The clear comes first, and an event
counted in that cycle is counted after it, so a counter that counts one event
in that cycle reads 1 afterwards and no event is lost. Events counted before
that cycle are cleared.

Events 3 and 4 count a memory transaction when it is issued to a memory
channel, which can be some cycles before or after ``ARVALID`` or
``AWVALID`` rises for it. Which side of an ``EVENT_CLEAR`` a transaction
issued near the clear falls on is therefore free, but no transaction is lost
or counted twice.

Error log, containment and interrupt
------------------------------------

The error log is a 32-entry FIFO of (class, source, tag, address, cycle). An
error that finds the log full is lost, increments the lost count and sets
``IRQ_STATUS.ELOG_OVERFLOW``. Its sticky bit is set all the same. A logged
error sets ``IRQ_STATUS.ERROR_LOGGED``.

The address is the host address as sent, low 6 bits included, for errors
found at a host port. It is 0 for snoop responses (which carry no address)
and for ``ElogSnoopTimeout``, and the DPA for memory and internal errors. A
stale ``WR_EVICT`` is found in the tracker and logs the DPA of its line. The
tag is the host tag, or the snoop tag for snoop errors. The source is 0 for
host 0, 1 for host 1, 2 for the accelerator and 3 for internal work.
``ElogMemPoison``, ``ElogMemReadErr`` and ``ElogMemWriteErr`` carry the
source and tag of the request whose transaction failed (for the accelerator,
the tag of its line request), and source 3 with tag 0 for internal work.
A snoop response is checked for its tag before its state, so a response with
a reserved state and an unknown tag is logged as ``ElogSnoopTag``.

.. csv-table:: Error classes
   :header: "Class", "Id", "Logged when"

   "``ElogOpcode``", "0", "reserved opcode"
   "``ElogBeatCount``", "1", "RwD message with a wrong beat count"
   "``ElogAtomicForm``", "2", "malformed atomic"
   "``ElogWindow``", "3", "address outside the host's windows"
   "``ElogTagReuse``", "4", "tag reused while in flight"
   "``ElogWritePoison``", "5", "poisoned write data or operand accepted"
   "``ElogContained``", "6", "request from a contained source"
   "``ElogMemPoison``", "7", "memory read returned ``RUSER`` = 1"
   "``ElogMemReadErr``", "8", "memory read returned ``SLVERR`` or ``DECERR``"
   "``ElogMemWriteErr``", "9", "memory write returned ``SLVERR`` or ``DECERR``"
   "``ElogSnoopTag``", "10", "snoop response with an unknown tag"
   "``ElogSnoopState``", "11", "snoop response with a reserved state or unexpected data"
   "``ElogSnoopTimeout``", "12", "snoop timed out"
   "``ElogSnoopLate``", "13", "response to a quarantined snoop tag"
   "``ElogFilterEcc``", "14", "uncorrectable filter tag error"
   "``ElogStaleWriteback``", "15", "``WR_EVICT`` from a host that does not own the line"
   "``ElogAccSlverr``", "16", "accelerator transfer refused with ``SLVERR``"
   "``ElogAccDecerr``", "17", "accelerator transfer refused with ``DECERR``"
   "``ElogBiasRead``", "18", "bias table read returned poison or an error"

A memory error is logged once per memory transaction, so a forwarded chain of
atomics behind a poisoned read logs one entry.

Each source has a ``CONTAIN`` bit. Software can set and clear it, and the
hardware sets it when it logs an error of a class whose ``CONTAIN_MASK`` bit is
set for that source, which also sets ``IRQ_STATUS.CONTAINED``. Every new message
from a contained source is answered ``ERR(Contained)`` and logged, and every
new transfer of a contained accelerator is answered ``SLVERR`` (see Accelerator
port). Requests already in the tracker drain normally.

``irq`` is high while any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are both set.

Bad input
---------

No fault may touch another line, hang a tracker entry or lose the response of
another tag.

.. csv-table::
   :header: "Fault", "Outcome", "Class"
   :widths: 30 50 16

   "reserved opcode", "``ERR(Unsupported)``", "``ElogOpcode``"
   "reserved atomic op or size, 128-bit non-``CAS``, misaligned offset", "``ERR(AtomicForm)``", "``ElogAtomicForm``"
   "address outside every window of the host", "``ERR(Window)``", "``ElogWindow``"
   "tag in flight", "dropped, no response", "``ElogTagReuse``"
   "RwD beat with ``last`` = 0", "this beat and every beat up to and including the next with ``last`` = 1 are dropped whatever they carry, ``ERR(BeatCount)`` for the first beat's tag, one credit per beat in the first beat's credit class", "``ElogBeatCount``"
   "poisoned ``WR`` data", "line written poisoned, ``ERR(Poison)``", "``ElogWritePoison``"
   "poisoned ``WR_EVICT`` data", "line written or merged poisoned, ``ERR(Poison)``, but a stale one is discarded and answered ``CMP``", "``ElogWritePoison``"
   "poisoned atomic operand", "nothing executed or written, ``ERR(Poison)``", "``ElogWritePoison``"
   "request from a contained source", "``ERR(Contained)``", "``ElogContained``"
   "memory read poison", "poisoned DRS, an atomic writes nothing", "``ElogMemPoison``"
   "memory read ``SLVERR`` or ``DECERR``", "poisoned DRS, an atomic writes nothing", "``ElogMemReadErr``"
   "memory write ``SLVERR`` or ``DECERR``", "response unchanged, line content not defined", "``ElogMemWriteErr``"
   "BIRsp while no snoop is outstanding, or with an unknown tag", "dropped", "``ElogSnoopTag``"
   "BIRsp with a reserved state or unexpected data", "dropped", "``ElogSnoopState``"
   "``INV`` never answered", "line poisoned and owner gets poison unless the owner is a full-line write, tag quarantined", "``ElogSnoopTimeout``"
   "``INV_SET`` never answered", "host dropped from the set, nothing poisoned, tag quarantined", "``ElogSnoopTimeout``"
   "late snoop response", "discarded, tag freed", "``ElogSnoopLate``"
   "uncorrectable filter tag error", "set invalidation", "``ElogFilterEcc``"
   "stale ``WR_EVICT``", "data discarded, ``CMP``", "``ElogStaleWriteback``"

The address logged with a beat-count fault is the address of the first beat.

Reset and initialization
------------------------

``rst_n`` resets the whole block, and the host link, the memory controllers
and the accelerator are reset with it. There is one clock domain, so there is
no partial reset. While ``rst_n`` is low:

- every inbound ready (host channels, ``acc_`` address and data channels) and
  every credit output is low;
- every outbound valid (NDR, DRS, BISnp, AXI AW, W and AR, accelerator B and R)
  is low;
- ``apb_pready`` and ``apb_pslverr`` are low and ``irq`` is low.

Every control flop is reset, and data RAMs are not initialized. Memory keeps
its contents across a reset. Responses to tags in flight at the reset are
never sent, and lines with a write in flight at the reset hold undefined data.
A write is in flight until its memory write response has returned, which for
an atomic can be after its DRS was sent.

After reset the tracker loads its free list and the filter and bias cache
clear themselves. ``STATUS.INIT_DONE`` rises within 1,024 cycles of the end of
reset. Until ``INIT_DONE`` and ``CTRL.ENABLE`` are both set, no host channel
or accelerator channel accepts a transfer and no credit is returned.

In the first cycle after ``rst_n`` rises:

- APB may start a transfer, which completes normally;
- host inbound valid is ignored, because ready is low and the host holds no
  credit;
- the block drives no outbound valid on any port;
- the memory slaves may raise any ready.

Targets
-------

Each target is measured in the simulator against the memory model with 48
cycles of latency (120 ns) and no backpressure, the host returning credits
without delay and holding ready high, and over 8,192 cycles of steady state.

.. csv-table::
   :header: "Target", "Traffic", "Test limit"

   "read and write mix, 1H", "50% ``RD``, 50% ``WR`` to random lines with no conflict", "0.9 messages per cycle on the port"
   "read and write mix, 2H", "the same on both ports at once", "0.9 messages per cycle on each port"
   "random-line atomics", "``ATOMIC`` to random lines", "0.98 atomics per cycle"
   "same-line atomics", "``ATOMIC`` to one line", "0.49 atomics per cycle"
   "accelerator reads and writes, 1H", "16-beat INCR reads and writes to pages with no conflict", "0.98 line requests per cycle"
   "atomic on a held line", "host answers snoops after 200 cycles", "240 cycles from acceptance to response"
   "bad input (1% of messages, ten silent snoops)", "random traffic", "no mismatch, every bad message logged, all entries drain"
   "lane 1 under flips", "host 0 flips three pages back and forth with 48 reads parked behind each flip, beside the read and write mix of host 1 (2H) or accelerator reads and writes (1H)", "0.9 messages per cycle on host 1's port, 0.9 line requests per cycle on the accelerator port"

The limits of 0.98 and 0.49 are the targets of one and one half per cycle,
less 2% for the edges of the window.

Under flips a 2H host must keep 0.9 messages per cycle and the accelerator
one line request per cycle. Lane 1 shares its allocation slot with internal
entries and waiter verdicts (see Ordering), and that sets the floor. From a
lane 1 that offers a request in every cycle, internal entries take at most
one cycle in 32 and every released waiter takes one cycle. Because a verdict
may follow the cycle that the previous verdict took, a walk can release a
waiter every other cycle. Lane 1 then keeps half of its slots while a list is
walked and 31 in 32 at other times. The accelerator therefore cannot keep one
line a cycle while host 0 flips pages, and the 1H test checks 0.9.

Response bound
~~~~~~~~~~~~~~

Under the conditions above, every accepted tag is answered within
2,000 + 128 n cycles of its handshake, where n is the number of requests to
the same line allocated before it and still in flight at its allocation. When
snoops apply, twice ``SNOOP_TIMEOUT`` and 256 cycles are added. When the testbench stalls a
channel, the bound stretches by the cycles in which the stalled channel held
a response or a memory transaction back.

A lane whose ``QUOTA_MAX`` is below ``TRACKERS`` / 4 also makes a request
wait behind earlier requests of its host to other lines. For a request of
such a lane, each request of the same host that was accepted before it and
is still unanswered at its handshake adds 200 cycles to the bound. The same
holds for a lane that the other lane's ``QUOTA_MIN`` leaves fewer than
``TRACKERS`` / 4 entries, down to the single entry of a lane that holds no
other.

While a ``BIAS_CLEAR`` runs, requests that need the bias of a page wait for
it (about 16,800 cycles for a 1 MB table). The bound of such a request counts
from the end of the clear.
