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

Measured by ``make synth``. Each build writes ``summary.txt`` with the worst 10 endpoints, the
RAM macros and the wrapper check into ``build/synth/<build>/``.

====================  ============  ============
Figure                ak_dcoh_1h    ak_dcoh_2h
====================  ============  ============
Cells                 393,274       487,697
Registers             67,451        80,780
Area (um2)            82,027        96,454
Macro area (um2)      27,781        29,082
RAM macros            38            52
Worst slack (ps)      -218.5        -154.5
Total negative (ps)   -95,277       -68,688
Estimated slack (ps)  +6            +3
Worst reset path (ps) +202.1        -73.1
====================  ============  ============

The RAM macros of the 1H build are 16 ``fakeram7_64x256`` (line buffer), 8
``fakeregfile_128x64`` (operand buffer), 13 ``fakeregfile_32x46`` (RwD input FIFO) and 1
``fakeregfile_64x64`` (BIRsp input FIFO). The 2H build has the same plus the second host's input
FIFOs. Only one of the nine BIRsp FIFO macros per host is kept, because nothing reads the snoop
response data yet.

Neither build meets the clock before placement. The worst paths are:

- 1H: from the slot fill queue in host 0 ingress through the tracker scheduler into the ready
  queue links (``u_tracker.u_queues.link_q``), 35 logic levels.
- 2H: from the atomic unit stall register (``u_amo_unit.hold_valid_q``) through the tracker into
  the free list (``u_tracker.u_free_list.slot_q``), 35 logic levels.

These are to be fixed in the RTL. The clock is not relaxed for them.

Elaboration warnings
--------------------

Both builds report four reads that can pass the end of an array in ``ak_regs`` (SV-276 at
``report_entry``, ``contain_mask_q``, ``window_q`` and ``event_count_q``). There are no latches,
loops, undriven or multiply driven nets.

Layout
------

``syn/config.mk`` sets up the layout at reduced size (64 trackers, 512 filter sets) with the same
constraints, the slow and fast corners and the RAM macros. It has not been run yet.
