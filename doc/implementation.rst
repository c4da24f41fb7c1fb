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

====================  ============  ============
Figure                ak_dcoh_1h    ak_dcoh_2h
====================  ============  ============
Cells                 409,890       512,364
Registers             72,861        86,861
Area (um2)            84,711        100,078
Macro area (um2)      27,781        29,082
RAM macros            38            52
Worst slack (ps)      -207.5        -54.1
Total negative (ps)   -66,041       -8,743
Estimated slack (ps)  +16           +26
Worst reset path (ps) +297.9        +403.7
====================  ============  ============

The RAM macros of the 1H build are 16 ``fakeram7_64x256`` (line buffer), 8
``fakeregfile_128x64`` (operand buffer), 13 ``fakeregfile_32x46`` (RwD input FIFO) and 1
``fakeregfile_64x64`` (BIRsp input FIFO). The 2H build has the same plus the second host's input
FIFOs. Only one of the nine BIRsp FIFO macros per host is kept, because nothing reads the snoop
response data yet.

Two rounds of RTL changes were made against the failing paths. The first registered the tag
release and fill queue head in ingress, the window sum, and the tracker commands at the memory
channel input. The second registered the tracker's quota and reserve flags, its lane counts and
its response retirement, read the free list ahead of the takes, and kept the atomic unit's slot
count off the egress ready. The worst slack of the first full-size run was -218.5 ps (1H) and
-154.5 ps (2H). Neither build meets the clock before placement after the two rounds, and the
figures above come from one run of the final RTL. Between runs whose RTL changes did not touch the worst
paths, the 1H worst slack moved by more than 100 ps, so the 1H figure carries that spread.

The worst remaining paths are:

- 1H: from the atomic unit's held operation (``u_amo_unit.hold_valid_q``) through its line read
  request and the line buffer bank arbitration into the head register of the ingress fill queue
  (521 bits), which holds most of the total negative slack.
- 2H: from the atomic unit's result slot head (``u_amo_unit.head_q``) through the choice of the
  next result write and the line buffer arbitration into the fill queue heads of both ingresses.
- Both: the tracker's cascade retirement, from the wake register through the 256-way reads of
  the claimed and finished flags into the chain links, which reached -103.5 ps in one 1H run.

The next step is to drive the atomic unit's line requests from flops, or to register the client
readies inside the line buffer, and to keep a registered successor-finished bit per retire port.
The clock is not relaxed for these paths.

Elaboration
-----------

Both builds elaborate with no latches, loops, undriven or multiply driven nets, and with no
warnings about reads past the end of an array.

Layout
------

``syn/config.mk`` sets up the layout at reduced size (64 trackers, 512 filter sets) with the same
constraints, the slow and fast corners and the RAM macros. It has not been run yet.
