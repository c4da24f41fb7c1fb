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

Reset
-----

Every register whose value can reach a valid, a state register, a select, an enable, a counter,
or the address or enable of a RAM write is reset. This holds for entry numbers, tags, slots, links,
op codes, poison and error flags, and line addresses that are compared, and also for the select of
a mux whose arms are equal today, because the netlist does not know that they are equal. Nothing
relies on an initial value.

Only data words go without reset, and each is written and read only while a valid that is reset
stands for it. The contents of RAMs are not reset either, whether they sit in macros or in the flop
arrays of the RAM wrappers, and that includes the RAM body of a large FIFO. A FIFO's output ring and
head register are reset, because clients take fields of the head into control registers while the
FIFO is empty. We keep the wide words out of the reset to save the area and the load on the reset
net.

=======  ======================================================================  ==========================
Unit     Registers without reset                                                 Qualified by
=======  ======================================================================  ==========================
common   ``ak_ram_sp`` and ``ak_ram_1r1w`` arrays and ``rdata``                  the client's read valid
mem      write side ``table_strobe_q``, ``table_value_q``                        ``table_data_pending_q``
mem      channel ``bias.rsp_data``                                               ``bias.rsp_valid``
amo      ``exec_line_q``, ``exec_old_q``, ``exec_alu_a_q``, ``exec_alu_b_q``,    ``exec_valid_q``
         ``exec_swap_q``, ``exec_compare_q``
amo      ``merge_line_q``, ``merge_old_q``, ``merge_sum_q``, ``merge_alu_a_q``,  ``merge_valid_q``
         ``merge_alu_b_q``, ``merge_swap_q``, ``merge_byte_enable_q``
amo      ``forward_data_q``                                                      ``forward_valid_q``
amo      ``slot_old_q``, ``slot_line_q``                                         ``slot_valid_q``
bias     cache ``write_bits_q``                                                  ``write_valid_q``
bias     fill ``bits_q``, ``base_q``                                             ``state_q`` of the buffer
bias     fill ``offer_line_q``                                                   ``offer_valid_q``
bias     fill ``write_bits_q``                                                   ``write_valid_q``
bias     rewrite ``base_q``, ``strobe_q``                                        ``valid_q`` of the entry
bias     sequencer ``update_bits_q``                                             ``state_q`` (update steps)
filter   lane ``decide_tags_q``, ``decide_presence_q``, ``decide_exclusive_q``,  ``decide_valid_q``
         ``decide_lru_q``
filter   lane ``write_tags_q``, ``write_presence_q``, ``write_exclusive_q``,     ``write_ram_q``
         ``write_lru_q``
snoop    resolve ``r1_data_q``                                                   ``r1_valid_q``
ingress  decode ``d1_data_q``                                                    ``d1_valid_q``
ingress  decode ``d2_data_q``                                                    ``d2_valid_q``
ingress  lane ``data_q``                                                         ``held_q`` of the place
egress   DRS ``land_value_q``                                                    ``land_valid_q``
accel    intake ``land_value_q``                                                 ``land_q``
=======  ======================================================================  ==========================

Results
-------

Measured by ``make synth`` (one build at a time, ``SYNTH_THREADS=4``). Each build writes
``summary.txt`` into ``build/synth/<build>/`` with the figures, the RAM macros, the wrapper check
and every failing endpoint group. A group holds the endpoints whose names differ only in their
indices, and the summary gives its count, its worst slack and the cells on its worst path.
Registers whose bits reset to 0 and to 1 form two groups of the same name.

The runs hold the whole design as the builds list it today: host ingress and egress, the tracker
with its coherence and bias logic, the snoop filter (4,096 sets of 16 ways in 8 banks of SRAM
macros), the back-invalidate engine, the bias unit, the memory channels, the line and operand
buffers, the atomic unit, the register block and, in 1H, the accelerator port.

Current RTL
~~~~~~~~~~~

``make synth`` of the RTL as it stands (``SYNTH_THREADS=4``). Both runs had the clock in reach.

=====================  ============  ============
Figure                 2H            1H
=====================  ============  ============
Cells                  1,314,585     1,332,164
Registers              191,531       210,353
Area (um2)             316,440       322,944
Macro area (um2)       139,098       142,230
RAM macros             198           195
Worst slack (ps)       -113.0        -160.1
Total negative (ps)    -56,635       -47,933
Failing groups         9             14
Estimated slack (ps)   +15           +3
Worst reset path (ps)  -291.1        -235.5
Run time (CPU, s)      1,154.0       1,103.2
Peak memory (MiB)      4,361         4,441
=====================  ============  ============

Each bank of a register-file array takes its addresses through gates of its own (see the
architecture note, RAMs), so no lookup address drives the macro pins of a whole array, and no
group ends at a macro pin. The accelerator's intake reads its write records at the entry of each
source ahead of the grant.

The 2H build:

=================================================  =========  ==========  ======
Endpoint group                                     Endpoints  Worst (ps)  Cells
=================================================  =========  ==========  ======
``u_snoop.g_host.u_tags.u_free.count_q``                   2      -113.0     35
``u_snoop.g_host.u_tags.u_free.number_q``                553       -91.0     30
``u_snoop.g_host.u_tags.u_free.number_q``                463       -88.7     30
``u_tracker.u_output.u_queues.head_q``                    13       -74.0     43
``u_snoop.g_host.u_slots.number_q``                        8       -61.7     38
``u_snoop.g_host.u_tags.u_free.count_q``                   2       -60.1     35
``u_bias.u_fill.mask_q``                                  17       -30.1     40
``u_snoop.g_host.u_slots.number_q``                       16       -22.5     36
``u_tracker.u_entries.tail``                               1       -21.1     44
=================================================  =========  ==========  ======

The snoop engine's tag free lists, slot numbers and the tracker's resource queue heads fail from
the response stage's registered entry (``r1_entry_q``), the bias fill mask from the bias cache's
staged set and the tracker's entry tails from the wake stage.

The 1H build:

====================================================  =========  ==========  ======
Endpoint group                                        Endpoints  Worst (ps)  Cells
====================================================  =========  ==========  ======
``u_bias.u_fill.mask_q``                                    510      -160.1     49
``u_bias.u_lock.state_q``                                     8      -117.9     50
``u_bias.u_lock.page_q``                                    112       -99.0     49
``u_bias.u_fill.state_q``                                    12       -97.5     51
``u_filter.u_lock.poll_clear_q``                              1       -88.0     41
``u_bias.u_fill.joins_q``                                     4       -80.2     48
``u_bias.u_fill.line_q``                                    154       -76.2     46
``u_bias.u_fill.written_q``                                   1       -45.5     50
``u_lanes.g_accel.u_accel.read_lines_q``                      2       -24.9     34
``u_bias.u_fill.stale_q``                                     3       -23.5     50
``u_bias.resolve_page_q``                                     4       -19.0     43
``u_tracker.u_output.u_queues.head_q``                        1       -13.4     46
``u_bias.u_lock.joins_q``                                     2       -12.0     49
``u_tracker.u_intake.u_bias.u_lists.pending_req_q``           1       -11.3     45
====================================================  =========  ==========  ======

In 1H the bias unit's fill and lock registers fail from the bias cache's staged set, the filter's
lock from its own state, the accelerator's read line count from the ``ARADDR`` port, the bias
resolve page and the tracker's bias lists from the sequencer's state, and the resource queue heads
from the snoop engine's response stage. The 1H run warned, as the 1H run before this RTL did, that
a read of ``held_still`` in the snoop engine's response stage can pass the end of its one-entry
array. The 2H run gave no warning.

The subsections below are records of earlier runs, each on the RTL of its time.

Merged RTL
~~~~~~~~~~

These figures come from ``make synth`` of the merged RTL of this release. It holds every change
under Tracker rework, the second merge place and the writer fill stage among them, the registered
bias answer, and the engine's request queues as deep as a host's whole snoop cap. Other jobs ran
on the machine at the same time, so the wall times are only a guide. Peak memory is the largest
resident size of the synthesis process.

=====================  ============  ============
Figure                 2H merged     1H merged
=====================  ============  ============
Cells                  1,209,264     1,285,155
Registers              183,335       208,173
Area (um2)             295,825       307,687
Macro area (um2)       131,760       131,956
RAM macros             158           139
Worst slack (ps)       -245.8        -236.4
Total negative (ps)    -130,173      -21,524
Failing endpoints      1,982         400
Failing groups         9             14
Estimated slack (ps)   +33           +83
Clock in reach         yes           yes
Worst reset path (ps)  +732.1        -111.4
Run time (wall)        9 min 9 s     5 min 34 s
Run time (CPU, s)      1,150.6       671.9
Peak memory (MiB)      4,368         4,431
=====================  ============  ============

The worst 2H slack stayed near that of round 2 (-242.8 ps) and the worst 1H slack improved by 30
ps, but far fewer paths fail. The total negative slack fell from -226,096 ps to -130,173 ps in 2H
and from -344,184 ps to -21,524 ps in 1H. Both layout estimates met the clock, which no earlier 2H
round had done. By the estimate the latest path of each build ends in the tracker's pass registers,
from the merge stage's target in 2H and from the entries' requests in 1H.

The 2H build on the merged RTL:

=================================================  =========  ==========  ======
Endpoint group                                     Endpoints  Worst (ps)  Cells
=================================================  =========  ==========  ======
``u_snoop.g_host.u_tags.u_free.count_q``                   5      -245.8     36
``u_snoop.g_host.u_tags.u_free.count_q``                   2      -218.0     35
``u_snoop.g_host.u_tags.u_free.number_q``                792      -216.8     33
``u_snoop.g_host.u_tags.u_free.number_q``                845      -212.3     33
``u_tracker.u_pass.pass_q``                              327       -69.3     67
``u_lanes.g_host1.u_egress1.u_snoop.drs_ahead_q``          1       -50.4     35
``u_snoop.g_host.u_tags.index_q``                          6       -20.0     32
``u_tracker.u_coh_queues.head_q``                          2       -15.9     37
``u_tracker.u_coherence.read_held``                        2        -6.5     37
=================================================  =========  ==========  ======

The worst 2H paths end in the snoop engine's tag free lists, in the free count and the free tag
numbers of each host (1,644 endpoints). They start at the response stage's registered entry
(``r1_entry_q``) and run through the tag release. The same start feeds the tag index and host 1's
DRS-ahead count in egress. Of the worst path, about 0.9 ns goes to six stages that each drive 15 to
24 loads, and 0.5 ns to a ripple chain of seven full adders in the free count. The tag lists did
not fail in round 2, and neither their RTL nor that of the response stage has changed since. The
tracker's pass registers now fail from the merge stage's registered target (67 cells), and the
coherence queue heads and the read hold flag by less than 16 ps. The snoop issue stage, the bias
resolve registers, the resource queues, the writeback route queue and the ingress lane slots no
longer fail.

The 1H build on the merged RTL:

====================================================  =========  ==========  ======
Endpoint group                                        Endpoints  Worst (ps)  Cells
====================================================  =========  ==========  ======
``u_lanes.u_ingress0.u_tags.in_use_q``                       15      -236.4     24
``u_lanes.g_accel.u_accel.u_write_order.has_next_q``         90      -159.8     42
``u_lanes.g_accel.u_accel.read_lines_q``                      3      -128.5     38
``u_lanes.g_accel.u_accel.u_read_order.has_next_q``          16      -127.9     39
``u_bias.u_fill.stale_q``                                     1       -73.9     43
``u_bias.u_lock.state_q``                                     5       -61.6     44
``u_bias.u_fill.written_q``                                   1       -57.6     45
``u_tracker.u_coh_queues.head_q``                             8       -53.7     35
``u_tracker.u_entries.req``                                 206       -44.6     26
``u_bias.u_fill.mask_q``                                     34       -29.4     44
``u_bias.u_fill.state_q``                                     5       -26.7     45
``u_lanes.g_accel.u_accel.u_intake.land_burst_q``             1       -11.2     41
``u_bias.u_lock.page_q``                                     14        -7.2     41
``u_tracker.u_intake.cam_req``                                1        -3.7     26
====================================================  =========  ==========  ======

The worst 1H path runs from host 0's registered NDR release tag (``ndr_release_tag_q``) into the
ingress tag in-use bits (24 cells). About 1.8 ns of its 2.66 ns go to nine stages that each drive
19 to 27 loads, six of them the smallest inverters. The tag bitmap met the clock by 715.7 ps in
the earlier full runs with the same tag RTL, so the miss lies in how the fan-out was buffered.
The accelerator port follows with its write and read order queues, from their queue counts, and
the read split from the AR address port. The bias fill and lock registers fail from the fill state
by at most 73.9 ps, the coherence queue heads from the pass rotation by 53.7 ps, and the tracker's
entry and CAM requests from host 0's ingress lane by at most 44.6 ps. The tracker's pass and snoop
registers, the bias lists and the resource queues no longer fail. The reset net, which is buffered
only in placement, misses by 111.4 ps in 1H, into the bias sequencer's probe answers
(``probe_answers_q``).

Both runs warned that after power-up the netlist could hold an unknown value in the tracker's
``merge_rejected_q`` where the RTL had a known one. The choice that sets it has two equal arms, and
its select came from registers without reset, among them the atomic unit's ``done_q``. Those
registers are reset now (see Reset), and the figures here are from before that change.

Tracker groups after the merge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The merged RTL left six tracker groups failing in the two builds. We cut their paths as follows.
No rule at the ports changes. With seed 1 the 1H mix runs at 0.999 messages per cycle, the 2H mix
at 0.984 and 0.985 per port, random-line atomics at 0.997 accepted and 0.986 completed per cycle,
same-line atomics at 0.500, and the atomic on a held line within 235 cycles (1H) and 239 cycles
(2H).

- Pass issue. The two bank picks are one-hot and start from a registered mask of the banks at or
  after the turn, so a pop reaches the coherence queue heads without an encode and a decode. Every
  tracker queue keeps registered flags for a count above zero and above one, which the pop only
  selects.
- Queue bypass. A bank's pass register is loaded from the head events before the link stage's
  answer, and the answer only sets the valid bit. The head ports are compared in parallel. A lane
  head that is answered at its link stage can keep a later head of the same cycle off the bank,
  which then waits one queue cycle.
- Read hold. Each entry decides from its own flags whether the read of its pass waits for a merged
  writeback, so no select over every entry feeds the flag.
- Request fields. A free entry on offer takes its lane's request in every cycle, and an internal
  entry is written one cycle after it takes lane 1's offer. The ingress handshake no longer steers
  a field write. No entry's fields are read in its allocation cycle, nor an internal entry's in the
  cycle after, and ``ak_tracker_fields_chk`` asserts this for every read by entry number and for
  the line CAM compare.
- Chain links. A follower is written into the next-entry array one cycle after its link stage, and
  the array read shows the staged follower meanwhile.
- Bias lists. The waiter lists take a cycle's appends in parallel, from registered empty and
  single flags, rather than one append after the other.
- Merge decisions. The pass result of a merge candidate is found by a reduction beside the
  candidate's own, not by a compare after the target's encode. The staged merges are also kept as
  two decoded digits of their targets, so no register of the stage drives more than 16 entries.

The targeted groups, before and after (``make synth``, slack in ps, cells on the worst path):

==========================================  =====  ===============  ===============
Endpoint group                              Build  Merged RTL       After
==========================================  =====  ===============  ===============
``u_tracker.u_pass.pass_q``                 2H     -69.3 (67)       met
``u_tracker.u_coh_queues.head_q``           2H     -15.9 (37)       met
``u_tracker.u_coherence.read_held``         2H     -6.5 (37)        met
``u_tracker.u_coh_queues.head_q``           1H     -53.7 (35)       met
``u_tracker.u_entries.req``                 1H     -44.6 (26)       met
``u_tracker.u_intake.cam_req``              1H     -3.7 (26)        met
==========================================  =====  ===============  ===============

Other tracker groups still fail, and the list changes from run to run. In the last 1H run only
the resource queue heads (``u_tracker.u_output.u_queues.head_q``, 16 endpoints) fail, by 95.2 ps
over 43 cells from the snoop engine's response stage. Groups whose RTL did not
change moved by more than 100 ps between our runs (the bias unit's hot-page registers from met to
-274.6 ps), mostly through the buffering of nets that reach every entry. In the last 2H run the
tracker's failing groups are these:

=====================================================  =========  ==========  =====  ========================================
Endpoint group                                         Endpoints  Worst (ps)  Cells  From
=====================================================  =========  ==========  =====  ========================================
``u_tracker.u_coherence.line_poison_q``                       67      -218.6     26  ``u_snoop.done_q``
``u_tracker.u_output.u_elog.stale_entry_q``                   16      -218.5     37  ``u_tracker.u_coh_queues.filled_q``
``u_tracker.u_entries.head``                                  75      -102.7     36  ``u_filter.g_lane.u_lane.write_stage_q``
``u_tracker.u_entries.tail``                                  68       -91.6     44  ``u_tracker.u_sched.wake_entry_q``
``u_tracker.u_coherence.pass_wait``                           57       -89.8     34  ``u_filter.g_lane.u_lane.write_stage_q``
``u_tracker.u_intake.u_bias.member_q``                        41       -79.2     34  ``u_filter.g_lane.u_lane.write_stage_q``
``u_tracker.u_entries.claimed``                               16       -53.7     33  ``u_tracker.u_sched.coh_push_entry``
``u_tracker.u_entries.next_valid``                            89       -48.0     36  ``u_filter.g_lane.u_lane.write_stage_q``
``u_tracker.u_intake.u_bias.device_q``                         5       -31.5     32  ``u_filter.g_lane.u_lane.write_stage_q``
``u_tracker.u_intake.u_bias.linked_q``                         3       -19.1     33  ``u_filter.g_lane.u_lane.write_stage_q``
``u_tracker.u_sched.forward_entry_q``                          1        -7.6     32  ``u_tracker.u_sched.coh_push_entry``
``u_tracker.u_pass.pass_valid_q``                              1        -6.5     43  ``u_tracker.u_sched.wake_entry_q``
``u_tracker.u_coherence.u_merge_stage.second_high_q``          1        -0.8     40  ``u_tracker.u_sched.wake_entry_q``
=====================================================  =========  ==========  =====  ========================================

The late answer of the link stage (a writeback merged or an eviction answered) still reaches the
head, tail and pass flags of every entry in the same cycle, and the snoop engine's completion
selects the owner's request before it writes the line poison flags. These are the next paths to
cut.

Separate rounds
~~~~~~~~~~~~~~~

The first round was run early on the tracker's allocation rework and the registered merge
decisions. Its failing list was then worked through, and the second round holds every change
under Tracker rework below. Round 0 is the RTL before this work, synthesized the same way. The
first 1H round ran on RTL that already had the registered merges, routes and verdicts but still
formed the allocation flags from the next counts and had no queue link stage.

=====================  ============  ============  ============  ============  ============
Figure                 2H round 0    2H round 1    2H round 2    1H round 1    1H round 2
=====================  ============  ============  ============  ============  ============
Cells                  1,160,101     1,173,638     1,167,712     1,261,125     1,255,472
Registers              174,571       174,644       175,123       203,436       203,832
Area (um2)             290,115       290,969       290,262       304,240       303,813
Macro area (um2)       131,760       131,760       131,760       131,956       131,956
RAM macros             158           158           158           139           139
Worst slack (ps)       -426.6        -510.1        -242.8        -167.6        -266.3
Total negative (ps)    -967,557      -1,072,760    -226,096      -5,595        -344,184
Failing endpoints      6,934         9,037         3,788         285           2,932
Failing groups         31            46            33            10            30
Estimated slack (ps)   -326          -366          -186          +61           -109
Clock in reach         yes           yes           yes           yes           yes
Worst reset path (ps)  +610.4        +472.2        +718.0        -104.8        -154.8
=====================  ============  ============  ============  ============  ============

In round 0 the worst 2H path ran from the tracker's registered retirements through the 256-way
pool read into the allocation limit flags (49 cells), and the writeback merge flags followed with
2,650 endpoints. Round 1 took both off the list. Its worst paths start at the bias cache's
registered set and run through the cache answer and the link decision into the pass registers
(80 cells), the bias unit's fill and lock state, the waiter lists and the chain links. That path is
being moved out of the link cycle in the bias unit's own work and was left alone here. The same
round showed the coherence flags from the device queue through the route queue (line poison,
dirty, stale and merge flags), the queue links, and the allocation flags from the ingress handshake,
which round 2 took apart.

The 2H build after its second round. The cells column counts the cells on the group's worst
path, launching register included:

===============================================================  =========  ==========  ======
Endpoint group                                                   Endpoints  Worst (ps)  Cells
===============================================================  =========  ==========  ======
``u_snoop.g_host.u_issue.stage_host_line_q``                            64      -242.8      42
``u_tracker.u_pass.pass_q``                                            391      -235.7      74
``u_bias.resolve_cacheable_q``                                           1      -235.6      33
``u_bias.resolve_page_q``                                               26      -185.9      32
``u_tracker.u_output.u_queues.head_q``                                  16      -162.1      39
``u_tracker.u_intake.u_bias.u_lists.pending_req_q``                     11      -154.7      31
``u_tracker.u_pass.pass_valid_q``                                        7      -143.4      69
``u_tracker.u_writeback.room_q``                                         2      -138.1      35
``u_tracker.u_writeback.credit_q``                                       4      -128.5      35
``u_tracker.u_coh_queues.head_q``                                       26      -124.4      45
``u_bias.u_fill.count_q``                                               13      -123.5      66
``u_lanes.u_egress0.u_snoop.drs_ahead_q``                                4      -111.7      36
``u_tracker.u_entries.next``                                           806      -108.2      66
``u_bias.u_fill.count_q``                                               25      -106.7      67
``u_tracker.u_intake.u_bias.u_lists.next_q``                         2,047       -95.4      70
``u_tracker.u_sched.coh_push_valid``                                     1       -91.9      69
``u_tracker.u_intake.u_cam.match_q``                                    73       -90.7      34
``u_tracker.u_entries.head``                                            34       -87.3      64
``u_tracker.u_entries.tail``                                            17       -73.9      60
``u_tracker.u_output.u_queues.count_q``                                  3       -66.6      46
``u_lanes.u_ingress0.u_lane.routed_q``                                   4       -66.0      34
``u_lanes.g_host1.u_ingress1.u_fill.u_queue.g_head_reg.head_q``         70       -64.7      35
``u_tracker.u_intake.u_cam.member_q``                                   20       -55.8      33
``u_tracker.u_writeback.g_route_queue.u_fifo.ring_count_q``              4       -39.7      34
``u_lanes.u_ingress0.u_lane.slot_q``                                    32       -35.7      33
``u_bias.u_fill.written_q``                                              1       -35.5      58
``u_tracker.u_intake.u_bias.u_lists.head_q``                            46       -28.2      69
``u_lanes.g_host1.u_ingress1.u_lane.routed_q``                           3       -22.1      34
``u_lanes.g_host1.u_ingress1.u_lane.slot_q``                            32       -16.9      33
``u_tracker.u_entries.next_valid``                                       1       -11.9      64
``u_lanes.u_egress0.u_drs.held_q``                                       1       -10.9      33
``u_lanes.g_host1.u_egress1.u_snoop.drs_ahead_q``                        1        -6.5      36
``u_bias.u_fill.mask_q``                                                 2        -4.3      60
===============================================================  =========  ==========  ======

None of the tracker's allocation, merge, route or verdict flags fails any more. The worst 2H path
is now the snoop issue stage, from the filter's lock state into the stage register (42 cells).
The bias cache path into the pass registers follows at -235.7 ps. The bias unit's resolve registers
fail from the waiter lists' pending list. Of the tracker's own paths, the resource queue heads
and counts still fail from the snoop engine's response stage through the output handshakes
(-162.1 ps), and the coherence queue heads from the queue counts through the pass pick
(-124.4 ps). The writeback route queue still reads the target's flags and this cycle's merge
verdicts before its pop, so the route queue's room and credit and the ingress lane slot fail from
the route queue's count (-138.1 ps and -35.7 ps).

The 1H build after its second round:

===========================================================  =========  ==========  ======
Endpoint group                                               Endpoints  Worst (ps)  Cells
===========================================================  =========  ==========  ======
``u_tracker.u_pass.snoop_q``                                        35      -266.3      39
``u_tracker.u_pass.pass_q``                                        384      -261.8      73
``u_tracker.u_pass.pass_valid_q``                                    8      -185.7      72
``u_lanes.g_accel.u_accel.read_lines_q``                             4      -185.1      39
``u_tracker.u_intake.u_bias.u_lists.next_q``                     2,048      -159.3      65
``u_tracker.u_output.u_queues.head_q``                              14      -133.3      47
``u_tracker.u_intake.u_bias.u_lists.head_q``                        96      -127.4      63
``u_bias.u_lock.page_q``                                            67      -108.9      58
``u_tracker.u_sched.coh_push_valid``                                 1       -98.2      69
``u_tracker.u_intake.u_bias.u_lists.count_q``                       48       -93.2      64
``u_bias.u_fill.count_q``                                           14       -91.5      66
``u_lanes.g_accel.u_accel.u_intake.land_burst_q``                    8       -84.5      44
``u_bias.resolve_cacheable_q``                                       1       -82.8      38
``u_lanes.g_accel.u_accel.u_write_order.has_next_q``                11       -80.5      35
``u_bias.u_lock.state_q``                                            2       -76.2      59
``u_tracker.u_entries.head``                                         5       -75.5      54
``u_bias.u_fill.count_q``                                            3       -66.3      66
``u_tracker.u_output.u_queues.count_q``                              2       -66.0      49
``u_tracker.u_coh_queues.head_q``                                    8       -59.0      43
``u_lanes.g_accel.u_accel.u_lane.u_fill.g_head_reg.head_q``         72       -55.6      44
``u_bias.u_lock.count_q``                                            4       -49.8      63
``u_tracker.u_entries.next``                                        64       -32.0      57
``u_bias.u_fill.mask_q``                                            22       -16.4      60
``u_bias.u_fill.state_q``                                            1       -15.6      58
``u_bias.u_fill.written_q``                                          1       -15.6      57
``u_lanes.u_egress0.u_snoop.drs_ahead_q``                            4       -15.2      39
``u_lanes.g_accel.u_accel.u_intake.land_slot_q``                     2       -11.3      47
``u_tracker.u_entries.tail``                                         1       -10.1      57
``u_bias.u_fill.stale_q``                                            1        -8.5      55
``u_tracker.u_entries.next_valid``                                   1        -4.9      55
===========================================================  =========  ==========  ======

The worst 1H path now runs from the coherence queue counts through the pass pick into the
tracker's snoop registers (39 cells), beside the bias cache path into the pass registers. The
queue heads and counts fail as in 2H. The accelerator port's read split fails from the AR address
port. After its first round, on the earlier RTL, the 1H build had these groups:

===================================================  =========  ==========  ======
Endpoint group                                       Endpoints  Worst (ps)  Cells
===================================================  =========  ==========  ======
``u_lanes.g_accel.u_accel.read_lines_q``                     4      -167.6      38
``u_lanes.g_accel.u_accel.u_read_order.has_next_q``         22       -73.4      38
``u_tracker.u_pass.pass_q``                                102       -71.2      42
``u_tracker.u_output.u_queues.count_q``                      4       -60.7      48
``u_tracker.u_intake.u_bias.u_lists.next_q``               129       -53.8      63
``u_lanes.g_accel.u_accel.u_intake.land_burst_q``            6       -25.5      43
``u_tracker.u_pass.pass_q``                                  5       -25.4      40
``u_lanes.g_accel.u_accel.u_read_order.next_q``              8       -20.6      35
``u_lanes.u_egress0.u_snoop.drs_ahead_q``                    4       -10.6      36
``u_tracker.u_intake.u_bias.u_lists.head_q``                 1        -7.9      62
===================================================  =========  ==========  ======

The bias cache path into the pass registers missed by at most 71.2 ps in that round and by
261.8 ps in the second, with no change to its RTL and the clock in reach in both (see Repeatable
figures).
In the second 1H round the unbuffered reset net missed by 154.8 ps into the coherence queue heads.

Snoop engine and filter on their own
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the engine was given one set invalidation context per lock entry of the filter, we
synthesized the two units on their own with the script of ``make synth`` (``tools/synth.py``),
with the same constraints, libraries, macros and effort and four threads. The design list held
the package, the common and interface lists and the lists of the filter and the engine. The engine
ran as top ``ak_snoop_engine`` with ``HOSTS`` at 2 and 1 and ``FILTER_SETS=4096``, as the 2H and
1H tops set them. The filter ran as top ``ak_snoop_filter`` with ``FILTER_SETS=4096`` and
``TRACKERS=256``, and gave the same figures for one host and for two. The before columns hold
the RTL with one set invalidation at a time, and the after columns the RTL with four. Every run
had the clock in reach.

=====================  =========  ========  =========  ========
Engine                 2H before  2H after  1H before  1H after
=====================  =========  ========  =========  ========
Cells                  125,811    126,256   92,660     92,910
Registers              27,448     27,507    20,758     20,783
Area (um2)             17,577     17,628    12,908     12,923
Worst slack (ps)       -180.3     -111.8    -19.5      +14.6
Total negative (ps)    -7,128     -3,379    -38        0
Failing endpoints      64         64        3          0
Failing groups         1          1         1          0
Estimated slack (ps)   +43        +44       +46        +31
=====================  =========  ========  =========  ========

=====================  ========  ========
Filter                 Before    After
=====================  ========  ========
Cells                  34,101    34,065
Registers              3,586     3,586
Area (um2)             92,501    92,500
Macro area (um2)       88,060    88,060
Worst slack (ps)       -34.3     +119.9
Total negative (ps)    -93       0
Failing endpoints      3         0
Failing groups         1         0
Estimated slack (ps)   +16       +106
=====================  ========  ========

The engine's one failing group is the issue stage register (``g_host.u_issue.stage_host_line_q``)
in both RTL versions. It is reached from the set invalidation and snoop request ports after their
750 ps input delay, and in the second full 2H round it failed from the filter's lock state. The
filter's failing group before the change (``u_issue.after_last_q``, from the issue queues) lies
outside the lock table. No slack got worse and no failing group was added, so the RTL was left as
it is.

A copy of the synthesis script with two more path reports gave the same netlists and the paths
from and to the engine's context registers. In 2H the worst path into them now meets the clock
by 601.4 ps (888.8 ps before) and the worst path from them by 611.9 ps (484.9 ps before). In 1H
they meet by 487.1 ps (813.0 ps before) and 722.8 ps (642.5 ps before). The compare of the
resolved slot against every context thus costs about 300 ps of margin into the contexts. In the
filter the done by id reaches the lock states with 1,348.6 ps to spare.

Host ingress on its own
~~~~~~~~~~~~~~~~~~~~~~~

The host ingress now looks up and sets the bitmap of tags in flight at the Req and RwD handshakes,
and its ready follows the credit class of the message offered. We synthesized it on its own with
the script of ``make synth`` (``tools/synth.py``), with the same constraints, libraries, macros and
effort and four threads. The design list held the package, the common and interface lists and the
ingress list. The unit ran as top ``ak_host_ingress`` with ``TWO_HOSTS=1``, as the 2H top sets it
for host 0. It has no ``TRACKERS`` or ``FILTER_SETS`` parameter, so those two settings were left
out. The port delays of the constraints apply to the unit's ports. The before column holds the RTL
ahead of both changes, the after column the RTL with both, and the fixed column the RTL with the
bitmap update rewritten as described below. The release column is the current RTL, whose lookup
also takes a release arriving from egress as free. Every run had the clock in reach.

=====================  ========  ========  ========  ========
Ingress                Before    After     Fixed     Release
=====================  ========  ========  ========  ========
Cells                  78,679    83,602    76,566    76,893
Registers              20,545    20,599    20,599    20,601
Area (um2)             15,724    16,141    15,616    15,624
Macro area (um2)       4,207     4,207     4,207     4,207
Worst slack (ps)       -247.8    -225.4    -222.2    -194.2
Total negative (ps)    -1,741    -23,289   -1,190    -1,267
Failing endpoints      12        257       11        12
Failing groups         1         2         1         1
Estimated slack (ps)   +11       +7        +16       -10
=====================  ========  ========  ========  ========

The two changes added one failing group, the tag bitmap (``u_tags.in_use_q``), with 246 endpoints
at -143.6 ps and 23 cells from the Req tag port. The set mask was built by writing the RwD tag's
bit into the mask that already held the Req tag's bit. Synthesis read that bit back through a
1,024-way select on the RwD tag, in series with the Req tag's decode. Every bit of the set and
clear masks is now the OR of two decodes of its own. The lookup, the verdict carried through the
FIFOs and the reuse rule are unchanged. Synthesis had also warned that the lookup function read the
bitmap and the release registers other than through its arguments, which a simulator does not
follow in the same way. The lookup is now written as plain assignments, and the warnings are gone.

A copy of the synthesis script with path reports from the tag and opcode ports gave the same
worst slacks as the three runs above. With the fix, the worst path from the Req tag port runs through the lookup into the Req
FIFO and meets the clock by 325.1 ps, and the worst path into the bitmap meets it by 779.9 ps. The
opcode paths into ready stayed in budget, so the FIFO full flags were not registered. The worst
path from the RwD opcode port meets the clock by 151.9 ps (398.5 ps before the changes), and the
worst from the Req opcode port by 575.7 ps (842.6 ps before).

A tag release reaches ingress one cycle after its response leaves egress. The lookup compares the
Req and RwD tags with the arriving release, so a request handshaked in that cycle is taken as new.
The bitmap decode is fed from the release registers. A release whose tag is taken again in
its arrival cycle is masked there by a register of its own (``ndr_retaken_q``, ``drs_retaken_q``).
With the path reports, the worst path from the release ports runs through the lookup into the Req
FIFO and meets the clock by 968.2 ps. The worst path into the bitmap starts at the Req tag port and
meets it by 728.2 ps, and the worst into the retaken registers by 1,132.2 ps. The opcode paths
meet it by 540.1 ps (Req) and 148.1 ps (RwD). With the retaken term folded into the input of the
release register instead, the worst slack was -206.5 ps, but synthesis buffered the Req handshake
through slower stages and the path from the Req opcode port into the Req FIFO missed by 83.9 ps.

The remaining failing group is the window offset register (``u_decode.u_window.offset_q``) from
the configuration port, in all four runs. None of the changes touches it, and its slack moved by
up to 53.6 ps between the runs as described under Repeatable figures. The fixed RTL passed
``make lint`` and the directed tests for bad input, smoke, reset, backpressure, acceptance, snoop
errors and page bias review, with seed 1, at full size and with ``TRACKERS=64 FILTER_SETS=512``.
The release RTL passed ``make lint``, ``make elab`` and the tests for bad input and tag turnaround
at both sizes, and for ordering, atomics, smoke, acceptance and the coherent random mix at full
size, with seed 1.

Tracker on its own
~~~~~~~~~~~~~~~~~~

The tracker now parks a merged writeback in its writer's entry while the other merge place's data
is in the target's slot. We synthesized the tracker on its own before and after that change, with
the script of ``make synth`` (``tools/synth.py``) and its constraints, libraries, macros and effort,
and four threads. The design list held the package, the common and interface lists and the tracker
list, and the unit ran as top ``ak_tracker`` with ``TRACKERS=256`` and ``HOSTS=2``. The port delays
of the constraints apply to the unit's ports. Two failing endpoints of the tracker are interface
outputs, which are top-level ports of the unit, and the group report could not look them up. Both
runs used a copy of the script that takes such an endpoint as a port, as the script now does
itself. The before column holds the RTL ahead of the change, the after column the RTL that landed.

=====================  ========  ========
Tracker                Before    After
=====================  ========  ========
Cells                  694,763   744,459
Registers              59,452    64,648
Area (um2)             89,745    95,381
Worst slack (ps)       -425.1    -263.8
Total negative (ps)    -597,691  -467,792
Failing endpoints      3,004     3,520
Failing groups         27        39
Estimated slack (ps)   -156      -125
=====================  ========  ========

Every failing path in both runs starts at an input port of the unit, 2,627 of the 3,004 before at
the filter's result valid. Inside the full design that signal comes from a register of the filter,
so these figures compare the two RTL versions and do not predict the full runs. The change adds
21 flags per entry (the parked places, which place's data is in the slot, the waits for a parked
writer and the writer's own state), hence the 5,196 registers. The run-to-run spread described
under Repeatable figures applies here too: three runs of nearly the same RTL gave -391.4 ps,
-375.9 ps and -263.8 ps worst slack.

The first version of the change gave -635.7 ps worst slack. The verdict of a parked place at a
pass then held the target's memory read in the same cycle, so every entry's read hold hung on the
select of the target's merge flags. A target now waits from the moment a place parks until it
resumes, which needs only the entry's own flags. The picker of releases and resumes was a chain
over the 256 entries with the entry in flight masked, and missed by 170.4 ps from its own output.
It now isolates the lowest candidate through a prefix OR, encodes it with an OR tree and rests in
the cycle after each pick instead of masking. No path between the tracker's own registers fails
in the last run.

Whole design after the parked writebacks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` of the RTL with the parked writebacks and the quarantine rule after a re-grant
(``SYNTH_THREADS=4``, other jobs on the machine):

=====================  ============  ============
Figure                 2H            1H
=====================  ============  ============
Cells                  1,308,224     1,307,873
Registers              191,441       210,049
Worst slack (ps)       -190.0        -254.8
Total negative (ps)    -82,244       -256,278
Failing groups         31            26
Estimated slack (ps)   +1            +16
Run time (CPU, s)      1,161.6       1,271.0
=====================  ============  ============

In 2H the worst group is the tracker's resource queue heads from the engine's resolve stage
(-190.0 ps, 16 endpoints), then the bias unit's fill, lock and hot-page registers from the bias
cache's staged set (-184.5 ps at worst), the engine's slot numbers, host 1's ingress fill queue,
and the tracker's link-stage flags from the wake-up registers (-92.5 ps at worst). The parked
writebacks' own registers are in no failing group. An earlier run of this RTL, before parks were
counted a cycle late and before a parked route waited for the slot like a landing, failed in the
park counters (-114.3 ps) and in the route queues and ingress slot registers (-210.6 ps at worst),
so those two changes were made. In 1H the worst groups are the accelerator's read order
(-254.8 ps), the bias unit and, in the tracker, the dirty flags (-30.4 ps) and three groups under
11 ps.

Reset of control registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

The registers listed under Reset were given their reset in every unit. We synthesized the tracker
on its own as under Tracker on its own, before and after that change, and ran ``make synth`` of
the whole design after it (``SYNTH_THREADS=4``, tests running beside it).

=====================  ========  ========
Tracker                Before    After
=====================  ========  ========
Cells                  744,459   726,258
Registers              64,648    64,134
Area (um2)             95,381    93,865
Worst slack (ps)       -263.8    -387.3
Total negative (ps)    -467,792  -504,274
Failing endpoints      3,520     3,206
Failing groups         39        39
Reset slack (ps)       +289.8    -234.3
Estimated slack (ps)   -125      -135
=====================  ========  ========

The tracker on its own misses the worst slack of the run before by 123.5 ps. Every failing path
still starts at an input port of the unit, and the worst now runs from the filter's result valid
to the step queue choice (``u_steps.push_queue``) through two inverters that drive 45 and 28 loads
and take 400 ps between them. Its logic did not change, and no register on it gained a reset. The
reset net of the unit is not buffered before placement, and it now also reaches every entry's
request fields. A second run with those fields left without reset, as data qualified by the entry
state, gave -347.7 ps worst slack and -171.5 ps reset slack, with the pass register choice
(``u_pass.pass_q``) worst. That variant was not kept, because the fields hold the op code and
source that select the entry's steps. The spread of the runs under Tracker on its own was as large
as this miss.

=====================  ============  ============
Figure                 2H            1H
=====================  ============  ============
Cells                  1,308,334     1,318,156
Registers              191,323       210,244
Area (um2)             307,916       311,660
Worst slack (ps)       -208.5        -163.2
Total negative (ps)    -10,223       -51,702
Failing groups         11            19
Estimated slack (ps)   +11           +5
Reset slack (ps)       -21.4         -117.4
Run time (CPU, s)      1,313.6       1,339.5
=====================  ============  ============

In the whole design the reset costs no area against the run with the parked writebacks (2H 0.1%
less, 1H 0.4% more), and the total negative slack fell in both builds. In 2H the worst groups are
the bias unit's fill offer line from the table base (-208.5 ps) and the engine's staged host line
from the filter's lock state (-162.6 ps). The tracker's groups are its writeback room and credit
flags from the route queue counts (-62.1 ps at worst) and two under 16 ps. In 1H the bias unit's
fill and lock registers from the bias cache's staged set fail by up to 163.2 ps, the filter's lock
poll by 152.8 ps, the tracker's entry heads and tails from the wake-up registers by up to 99.7 ps
and the accelerator's landing slot from the engine's resolve stage by 57.0 ps. The synthesis log
counts 479 (2H) and 8,181 (1H) register bits that are constant, against 230 and 8,437 before.

Lane 1 slot wait
~~~~~~~~~~~~~~~~

A cycle that lane 1's slot keeps for a waiter verdict now counts toward an internal entry's wait
for the slot (``ak_tracker_alloc``), because a walk that releases a waiter every other cycle could
otherwise restart that wait without end. We synthesized the tracker on its own as under Tracker
on its own, before and after that change. The before run repeated the figures of the run after
the reset exactly.

=====================  ========  ========
Tracker                Before    After
=====================  ========  ========
Cells                  726,258   726,834
Area (um2)             93,865    93,944
Worst slack (ps)       -387.3    -515.9
Total negative (ps)    -504,274  -851,055
Failing endpoints      3,206     3,014
Failing groups         39        39
Reset slack (ps)       -234.3    -65.2
=====================  ========  ========

The change adds one gate of logic, and none of the failing paths passes through it. The worst
paths now run from the filter's result valid into the entries' link and bias flags
(``u_entries.next_valid``, ``u_intake.u_bias.device_q``). The same logic written another way gave
the same netlist and figures, so the move is synthesis spending its effort elsewhere once the
function changed, not the wording of the RTL.

``make synth`` of the whole design after the change (``SYNTH_THREADS=4``, tests running beside
it):

=====================  ============  ============
Figure                 2H            1H
=====================  ============  ============
Cells                  1,311,429     1,312,795
Registers              191,323       210,244
Area (um2)             308,203       311,401
Worst slack (ps)       -145.4        -154.7
Total negative (ps)    -24,062       -2,096
Failing groups         28            8
Estimated slack (ps)   +43           +19
Run time (CPU, s)      1,194.6       1,166.8
=====================  ============  ============

In 2H the worst group is the tracker's resource queue heads from the engine's resolve stage
(-145.4 ps, 16 endpoints), then the bias unit's fill and lock registers from the bias cache's
staged set (-104.2 ps at worst), host 1's ingress routing from the tracker's route queue count
(-47.4 ps), and the tracker's read hold, link and head flags from the filter's write stage
(-47.4 ps at worst). In 1H the accelerator's read line count from its address port fails by
154.7 ps, and the tracker's CAM and internal request registers and the bias unit's staged page
from the accelerator's fill queue count by up to 60.6 ps.

Internal reserve, lane floor and atomic event
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three changes touched the tracker's allocation and event logic. Internal entries within
``INT_RESERVE`` pass the lanes' minimums (one more compare and an OR into ``internal_room_q``), a
lane that holds no entry ignores the other lane's minimum (a select between two registered
compares of ``none_left_q``), both in ``ak_tracker_alloc``, and event 2 is taken from the atomic
unit's completion instead of its issue. The tracker on its own after the first and third, then
after all three:

=====================  ========  ========
Tracker                Reserve   All
=====================  ========  ========
Cells                  726,694   726,173
Area (um2)             93,850    93,845
Worst slack (ps)       -371.0    -354.2
Total negative (ps)    -526,364  -433,211
Failing groups         41        71
Estimated slack (ps)   -137      -116
Reset slack (ps)       -291.9    -201.5
=====================  ========  ========

None of the changed logic lies on a failing path. The worst paths run from the filter's pass
ready and result valid into ``u_pass`` and the bias list members, all from input ports of the
unit. The better worst slack against the -515.9 ps before is the redraw described under
Repeatable figures, not a gain of the changes.

``make synth`` of the whole design after the first and third change (``SYNTH_THREADS=4``), and
again after all three, with the simulations of a CI run beside the second:

=====================  ============  ============  ============  ============
Figure                 2H            1H            2H, all       1H, all
=====================  ============  ============  ============  ============
Cells                  1,311,044     1,316,540     1,311,270     1,311,610
Registers              191,324       210,245       191,324       210,245
Area (um2)             308,073       311,561       308,007       311,400
Worst slack (ps)       -176.0        -87.6         -205.7        -182.1
Total negative (ps)    -75,328       -15,804       -11,193       -33,588
Failing groups         22            11            14            17
Estimated slack (ps)   +1            +6            +11           +5
Run time (CPU, s)      1,102.3       1,062.9       1,012.1       861.8
=====================  ============  ============  ============  ============

Every run had the clock in reach. In the last 2H run the snoop engine's issue stage fails from its
request queue count (-205.7 ps, 64 endpoints), then the bias unit's cacheable flag, lock and fill
registers (-91.1 ps at worst), and the tracker's groups by at most 24.5 ps. In the last 1H run
the accelerator's write order head fails from its queue count (-182.1 ps), then the bias unit's
fill offer from the table base (-168.0 ps) and its fill and lock registers from the bias cache's
staged set, and the tracker's groups by at most 59.5 ps. None of these groups holds changed
logic, and the worst group moved between the two runs of each build, as under Repeatable
figures.

Internal reserve bound
~~~~~~~~~~~~~~~~~~~~~~

``INT_RESERVE`` is now clamped to the internal pool on a write, one compare and a select in the
register block. The stored value never passes 16, so its four upper bits hold 0 and synthesis
removes them. No other RTL changed. ``make synth`` of the whole design after the change
(``SYNTH_THREADS=4``, simulations running beside it):

=====================  ============  ============
Figure                 2H            1H
=====================  ============  ============
Cells                  1,309,561     1,315,745
Registers              191,320       209,950
Area (um2)             308,049       311,188
Worst slack (ps)       -166.6        -225.6
Total negative (ps)    -79,450       -77,276
Failing groups         30            26
Estimated slack (ps)   +15           +11
Reset slack (ps)       -226.7        -193.5
Run time (CPU, s)      467.3         358.4
=====================  ============  ============

Both runs had the clock in reach. In 2H the bias unit's fill mask fails from the bias cache's
staged set (-166.6 ps, 512 endpoints), then the snoop engine's slot count from the resolve stage
(-145.3 ps) and the bias unit's fill and lock registers. The tracker's groups fail by up to
109.5 ps, its CAM request and internal request registers from the bias unit's resolve valid. In
1H the same fill mask fails by 225.6 ps, then the accelerator's landing burst from the snoop
engine's resolve stage (-172.5 ps) and the bias unit's lock registers, and the tracker's groups
by up to 51.7 ps. None of these groups holds changed logic. The worst groups and the total
negative slack moved against the runs before, as under Repeatable figures, and the register
block is not among the failing groups.

Repeatable figures
------------------

Synthesis builds every path for the clock as long as the clock looks in reach. Once its estimate
of the laid-out design misses the clock by more than 15% of the period, it stops aiming at the
clock and aims at the period it can reach instead. Every other path is then built only as fast as
that period needs, so it may miss by as much as the worst path does. A change on the worst path
thus moves the slack of paths that the change does not touch, by hundreds of picoseconds. We
reproduced this on a small block with a multiplier beside an untouched 32-bit adder: the adder
met the clock by 45 ps while the clock was in reach, and missed it by 117 ps and 245 ps as the
multiplier was widened beyond reach. We take this to be the cause of the moves of up to 370 ps
between earlier full runs. Their logs were not kept, so whether the clock was out of reach in them
could not be checked. Any change of the RTL also redraws the order in which cells are chosen,
which moves every path by a few percent of the period.

A second cause acts while the clock is in reach. Synthesis builds for its own estimate of the laid-out
design, with wires, clock tree and port buffers, while the slacks here are timed with an ideal
clock and wires by fan-out alone. The two timings differ path by path, and by a different amount
in each run. The first 1H round met the clock by the estimate (+61 ps), so synthesis traded the
spare time for area, and its worst slack here was -167.6 ps. The second round missed by the
estimate (-109 ps), and the bias cache path into the pass registers, untouched, went from a miss
of at most 71.2 ps to one of 261.8 ps. The estimated slack is therefore given beside
every worst slack, and only a change that moves both is taken as real.

The same RTL with the same settings gives the same netlist and figures at any thread count, as the
synthesis tool states. A second ``make synth`` of 2H on the RTL of round 2, with four threads as
before, gave the same summary figure for figure. Other thread counts were not tried. Each ``summary.txt`` now says
whether the clock was in reach. Figures of paths other than the worst compare between two runs
only where both runs had the clock in reach. Every run above had it in reach. The 2H estimates
missed by 13.1%, 14.6% and 7.5% of the period, so in the first two rounds a little more on the
worst path would have relaxed every figure. The 1H estimates met the clock and missed it by 4.4%.

Tracker rework
--------------

The rounds above took these paths apart. No rate fell (see Rates below).

- Allocation flags. A retirement reaches the lane, writeback and internal counts in two register
  stages: the retire ports are registered, then the pools of the retired entries are read and
  counted. Every limit flag is a register. Its compares are made on the counts of the registers
  for each number of allocations that a cycle can bring, and the allocations of the cycle only
  pick one result. The limits therefore see a retirement three cycles late, one cycle later than
  before, and the interface specification gives that rule.
- Merge decisions. A writeback's merge into a waiting entry comes from a select over every entry
  in the link stage, and used to write the target's flags in the same cycle. The decision is now
  registered and written one cycle later. Until then it is forwarded to the readers of the merge
  flags, so no merge, verdict or step waits longer than before.
- Writeback routes and merge verdicts. A route leaves its queue after reads of the target's flags
  over every entry, and a merge verdict reads the merge flags of its target. Both are registered
  before the per-entry writes of the dirty, poison, stale and merge flags, and forwarded to the
  outputs meanwhile. The route to ingress is unchanged.
- Writer fills. The fill of a merged writer finds its target through a select over every entry,
  and the target counts its merged writers, one for each merge place. The fill is registered
  before that count is written, so the answer that a target's merges are done comes one cycle
  later than before. The synthesis rounds above ran on RTL without the second merge place and
  this stage.
- Queue links. The link writes of the tracker's resource and coherence queues are registered and
  written into the link array one cycle later. A head that advances meanwhile takes its link from
  the stage, so pops and pushes keep their rate.

Rates
-----

Measured with seed 1 on the reworked RTL (``make test``): the 1H mix at 0.998 messages per cycle,
the 2H mix at 0.983 and 0.985 per port, random-line atomics at 0.998 accepted and 0.987 completed
per cycle, accelerator reads and writes at 1.000 line requests per cycle, and the atomic on a held
line within 234 cycles (1H) and 238 cycles (2H) against the limit of 240.

Earlier timing work
-------------------

Request path
~~~~~~~~~~~~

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

First full runs
~~~~~~~~~~~~~~~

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

Elaboration
-----------

Both builds elaborate with no latches, loops, undriven or multiply driven nets. Synthesis warns of
a read that can pass the end of an array in the register block (both builds) and in the snoop
engine's response stage (1H).

Layout
------

``make pnr`` lays out the block at the layout size (64 trackers, 512 filter sets, an 8K-entry
filter) unit by unit. At that size the whole block synthesizes to 942,002 cells in 1H and 857,805
in 2H, far past the 40,000 cells up to which a block is laid out whole. ``syn/units.mk`` lists 20
layouts: every unit of both builds with the parameters its build gives it. The units that both
builds instantiate with the same parameters (host egress, bias unit, bias memory split, line and
operand buffers, atomic unit and both memory channels) are laid out once. The glue between the
units in ``ak_dcoh_core`` and ``ak_dcoh_lanes`` holds no register and a handful of gates (the AND
of the three ``init_done``, the split of atomic old values by source and the tie-offs of lane 1),
and it is not laid out. The units are not assembled into one layout.

Each unit is synthesized alone at the slow corner with ``syn/ak_dcoh.sdc``, then placed and routed
by the OpenROAD flow scripts with ``syn/config.mk``, and ``syn/pnr_check.tcl`` reads the final
database with its extracted parasitics. A unit fails on an unrouted net, on a violation left by
the detailed router, or on negative setup or hold slack at the slow (WC) or fast (BC) corner.
The unit's ports carry the block's port budgets, so a path between two units has 70% of the
period on each side instead of the whole period it has in the block, and a path from a port of a
unit straight to another of its ports has 40%.

- Core utilization is 40% and placement density 0.55, with a 2 um halo round each macro. The bias
  memory split has 2,003 pins on 5,032 cells and is laid out at 25%, so its pins fit on the edge.
- The minimum input delay (30 ps) is counted from the ideal clock edge at the port, while the
  registers behind the port see the clock tree's insertion delay (about 260 ps at the slow corner
  in host ingress). Every input port therefore needs about that much padding for hold. The
  default hold repair stopped at its buffer cap with hold failing by up to 241 ps in host ingress
  and 47 ps in the operand buffer, so ``syn/hold_repair.tcl`` repeats the hold repair after the
  clock tree without the cap.
- The platform's ``fakeregfile_128x64`` left 2,692 violations in the bias unit and 1,450 in the
  accelerator, all at its pins (its M4 supply straps end 24 nm from its M4 pins). The RAM wrappers
  no longer choose it, and both units route clean with ``fakeregfile_64x64``.
- Host ingress, the snoop engine and the bias unit were mended in the RTL on their paths from
  ports before their layouts (configuration registered in the unit, late valids and readies
  selected at the end of their cones). The tracker was mended the same way on its merge decision,
  its snoop pick and its quota settings.

Figures of the layout of each unit by ``make pnr`` on the current RTL, slack in ps. Cells are
those of the unit's synthesis. Every unit routed with no unrouted net and no router violation.

=================  =========  ========  ========  ========  ========  ======
Unit               Cells      Setup WC  Hold WC   Setup BC  Hold BC   Result
=================  =========  ========  ========  ========  ========  ======
``accel_1h``         235,101      28.2      32.1     561.9      18.2  pass
``amo``               35,457     359.9      64.8    1120.7      19.6  pass
``bias``              45,087     124.1      68.0     602.7      20.6  pass
``bias_split``         5,032     832.5      33.0     893.5      21.1  pass
``egress``            10,096     654.3      47.7     807.3      20.9  pass
``filter_1h``         31,187     540.6      69.2    1184.6      18.5  pass
``filter_2h``         31,187     566.4      66.7    1204.5      19.7  pass
``ingress_1h``        76,655     229.7      28.2     606.9      19.1  pass
``ingress0_2h``       76,383     218.9      37.0     605.7      14.0  pass
``ingress1_2h``       76,546     124.4      24.3     554.0      20.0  pass
``line_buffer``      156,260      71.9      62.4     525.4      21.0  pass
``mem0``              48,059     335.7      59.9    1073.2      18.7  pass
``mem1``              48,059     335.7      59.9    1073.2      18.7  pass
``operand_buffer``        310     731.2      91.1     843.7      36.5  pass
``regs_1h``           16,440     367.0      67.2     712.3      19.5  pass
``regs_2h``           16,445     305.8      75.0     741.9      23.3  pass
``snoop_1h``          97,433     146.5      67.6     579.8      19.8  pass
``snoop_2h``         128,438     216.8      67.8     593.1      19.6  pass
``tracker_1h``       179,603       6.0      65.9     501.1      18.9  pass
``tracker_2h``       210,122     -38.6      63.7     468.1      18.9  fail
=================  =========  ========  ========  ========  ========  ======

The 2H tracker misses setup at the slow corner by 38.6 ps (-119.9 ps total), from the input port
``filter.result`` into the bias lists' members (``u_intake.u_bias.member_q``). Before placement
the tracker, synthesized alone, has -113.9 ps (1H) and -111.2 ps (2H) worst slack, worst on
``u_pass.pass_q`` from the filter's ``pass_ready``.

A run of ``make pnr`` over the 20 units took 49 minutes on eight cores, two units at a time on
four cores each, and left 21 GB of files. A unit's intermediate databases are deleted once it is
checked.
