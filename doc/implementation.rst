Implementation
==============

Both builds are synthesized at full size (256 trackers, 4,096 filter sets) in ASAP7 for one
400 MHz clock. We time them at the slow corner (SS, 0.63 V, 100 C) with RVT cells before
placement. The commands and the tool that runs each step are listed in ``tools/README.rst``.

Synthesis setup
---------------

- The design lists are ``rtl/ak_dcoh_1h.f`` and ``rtl/ak_dcoh_2h.f``. The macro simulation models
  in ``rtl/macros`` and every file of ``rtl/sim.f`` are kept out, and the run fails if one of
  them is listed.
- The RAM wrappers map every array over 4,096 bits onto the platform's ``fakeram`` and
  ``fakeregfile`` macros, whose Liberty files are read after the standard cells. Every run checks
  each wrapper instance: it must hold macros, or a flop array of at most 4,096 bits. No memory
  over 4,096 bits may be built from flops anywhere else either.
- Cells that the platform bars (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``) are not used.
- Registers keep the polarity of the RTL, so equivalence checks can pair them.
- A latch, a combinational loop, an undriven, open or multiply driven net, a constraint that is
  not applied, an error, an unparsed log line or a missing report fails the run.

Constraints
-----------

``syn/ak_dcoh.sdc`` holds one clock of 2,500 ps on ``clk``. Every other port is timed against it
with a budget of 30% of the period for the neighbour, so 70% is left between a port and the first
or last register inside the block.

===================  ========  ======================================================
Constraint           Value     Reason
===================  ========  ======================================================
Input delay (max)    750 ps    30% of the period for the sending block
Output delay (max)   750 ps    30% of the period for the receiving block
Input delay (min)    30 ps     fastest ASAP7 register clock-to-output, fast corner
Output delay (min)   0 ps      receiver hold time against our own clock edge
Setup uncertainty    50 ps     jitter and wiring that the estimate misses
Hold uncertainty     20 ps     clock skew towards the neighbours
Max fan-out          24        buffer trees on wide control nets from synthesis on
===================  ========  ======================================================

The reset ``rst_n`` is a synchronous data input and has the same budgets. There are no timing
exceptions.

Before placement the reset net is still unbuffered, so the synthesis report shows the worst reset
path on its own line and keeps it out of the worst paths. The slacks below are taken with an ideal
clock and wires estimated from fan-out, before any repair. The synthesis also gives its own
estimate of the laid-out slack, which is shown beside them.

Results
-------

Measured by ``make synth`` on the RTL as it stands. Each build writes ``summary.txt`` with the
worst 10 endpoints, the RAM macros and the wrapper check into ``build/synth/<build>/``.

The runs hold the whole design as the builds list it today: host ingress and egress, the tracker
with its coherence and bias logic, the snoop filter (4,096 sets of 16 ways in 8 banks of SRAM
macros), the back-invalidate engine, the bias unit, the memory channels, the line and operand
buffers, the atomic unit, the register block and, in 1H, the accelerator port.

=====================  ============  ============
Figure                 ak_dcoh_1h    ak_dcoh_2h
=====================  ============  ============
Cells                  1,255,384     1,162,910
Registers              203,543       174,571
Area (um2)             304,082       290,244
Macro area (um2)       131,956       131,760
RAM macros             139           158
Worst slack (ps)       -344.4        -364.4
Total negative (ps)    -934,369      -404,060
Estimated slack (ps)   -185          -154
Worst reset path (ps)  +22.9         +375.4
=====================  ============  ============

The worst path of 1H runs from the bias cache's registered set through the cache answer, the
tracker's link decision and its pass bypass into the tracker's pass registers (75 logic levels).
In 2H the worst runs from the tracker's released entries into the allocation limit flags, which
now also keep the entries of ``QUOTA_MIN`` (50 levels), and the bias cache path follows at
-317.2 ps. The bias unit's notes give the cache answer in the link stage as a known limit of the
design. The run before this one, with the hot-page detector still in one stage, gave -276.1 ps
(1H) and -493.0 ps (2H), both in that detector. The later move of the engine's response and timeout logic into a module of its own (no change of
logic) has not been synthesized. The summary lists only the worst 10 endpoints, so
the table under Remaining paths comes from the runs before the bias unit and the accelerator port
were wired in.

Before the bias unit and the accelerator port, the RAM macros of the 1H build were 32
``fakeram7_256x256`` (snoop filter, 4 per bank), 16 ``fakeram7_64x256`` (line buffer), 8
``fakeregfile_128x64`` (operand buffer), 26 ``fakeregfile_32x46`` (RwD input FIFO and writeback
FIFO, 13 each) and 9 ``fakeregfile_64x64`` (BIRsp input FIFO), and the 2H build had the same plus
the second host's input FIFOs. The bias cache adds 32 ``fakeregfile_128x64`` in both builds, and
the accelerator port 16 more in 1H.

Request path
------------

The request path was timed before the snoop filter and the engine were wired in. Two rounds of RTL
changes were made against its failing paths. The first registered the tag release and fill queue
head in ingress, the window sum, and the tracker commands at the memory channel input. The second
registered the tracker's quota and reserve flags, its lane counts and its response retirement,
read the free list ahead of the takes, and kept the atomic unit's slot count off the egress ready.

A third round took the atomic unit out of the line buffer arbitration (see Microarchitecture,
Pipelining). Its line read and line write requests now come from registers, a result slot leaves
its queue on registered flags, the operand address has a register of its own, and the ALU adds and
compares in 16-bit chunks. The worst atomic path is then the ALU add, because synthesis folds the
two sums of each chunk back into one carry chain. The last run of the request path alone gave
-95.3 ps (1H) and -125.6 ps (2H), in the APB read decode of the register block. The next step in
the atomic unit is to register the chunk sums and make the carry select in the merge stage.

Timing work on the full design
------------------------------

The first full run, on the RTL before the changes below, gave -194.8 ps (1H) and -248.7 ps (2H),
both in the APB read decode of the register block. Behind it were the tracker's allocation counts
(-115.5 ps in 1H), the tracker's pass registers (-77.7 ps) and, in 2H only, the back-invalidate
engine's queue write (-177.5 ps) and its timeout check (-93.9 ps). The cascade retirement, the
ingress tag release and the read ID lists met the clock in that run, by 328 ps, 702 ps and 357 ps
in 1H. Each still had a 256-way (or 1,024-way) read feeding a write of the same cycle, so we cut
them anyway.

- Tracker cascade retirement. Each wake port reads the claimed and finished flags and the chain
  link of its own woken entry in parallel. The cascade then only chooses among those reads, so the
  flag read no longer selects the index of the link read. The cascade still retires one entry a
  cycle.
- Memory ID lists. A pop that leaves entries in its list records the popped entry and does not
  follow its link in the same cycle. The next cycle reads that link from the register and either
  writes it into the list head or, on a second pop of the same list, uses it as the head at once.
  Lookups see the true head in both cases, so one pop a cycle per list is kept.
- Ingress tags. Every message that leaves the checks sets the bit of its tag. A message whose tag
  is in flight finds the bit set already, so the 1,024-way lookup no longer feeds the bitmap
  write. The release gating still uses the lookup, as before.
- Snoop issue. The window translation now sits in front of the stage register, so the two window
  adders and the issue queue write are in separate cycles. The latency of a snoop is unchanged.
- Snoop timer. The send time of the checked slot is read into a register a cycle ahead of the
  compare, with a send in that cycle forwarded. A timeout is reported one cycle later than before,
  well within the 128 cycles of lateness that the specification allows.

No rate changed. With seed 1 the 1H mix runs at 0.998 messages per cycle, the 2H mix at 0.981 and
0.982 per port, same-line atomics at 0.500 and random-line atomics at 0.971 accepted per cycle (a
known miss, see the README).

In the last run every path into these registers meets the clock:

======================================================  ============  ============
Endpoints                                               1H (ps)       2H (ps)
======================================================  ============  ============
Tracker wake registers (cascade)                        +244.8        +824.6
Memory read ID lists                                    +212.5        +173.7
Ingress tag bitmap and releases                         +715.7        +835.3
Snoop timer                                             +401.9        +286.8
Snoop issue stage, from the filter's lock state         +44.0         +87.1
======================================================  ============  ============

The snoop issue stage is the nearest. Its path now runs from the filter's lock state through the
set invalidation's accept into the window adders.

Remaining paths
---------------

The worst endpoints of the last run, grouped by unit:

=========================================================  ============  ============
Endpoints                                                  1H (ps)       2H (ps)
=========================================================  ============  ============
Register block, APB read data                              -295.7        -448.5
Tracker coherence flags, from the writeback route queue    -357.8        met
Back-invalidate engine, slot state, tags and free list     +63.9         +110.0
Tracker pass and snoop registers                           -75.1         -15.3
Ingress lane slot, from the tracker's writeback route      -49.3         met
Tracker allocation counts                                  -42.7         -26.9
Tracker queue counts                                       met           -32.0
Tracker writeback room and credit                          -23.7         met
=========================================================  ============  ============

The tracker paths (coherence flags, allocation counts, pass registers, writeback route) have not
been reworked yet.

The engine row comes from a later full-size synthesis of both builds with the same settings,
after the engine began to read the slot under compare in the timer into registers (see the
back-invalidate engine's Timeouts section). Its paths used to start at the timer's registered
slot number and run through 64-way slot reads and the timeout resolution into the slot state, the
host tag table and the slot free list. None of them is now among the 3,000 worst endpoints of
either build. The engine's worst slot endpoints are the slot free list count from the response
stage in 1H and a slot's arrival count from the registered arrival in 2H.

The slack of a path moves a lot between runs whose RTL changes do not touch it. Between the last
two runs the only change was the snoop timer, yet the tracker's coherence flags went from -45.9 ps
to -357.8 ps in 1H and the APB read from -75.6 ps to -448.5 ps in 2H. Every figure here carries
that spread. The clock is not relaxed for any of these paths.

Elaboration
-----------

Both builds elaborate with no latches, loops, undriven or multiply driven nets, and with no
warnings about reads past the end of an array.

Layout
------

``syn/config.mk`` sets up the layout at reduced size (64 trackers, 512 filter sets) with the same
constraints, the slow and fast corners and the RAM macros. It has not been run yet.
