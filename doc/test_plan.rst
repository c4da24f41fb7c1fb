Test plan
=========

The top-level testbench drives the flat ports of ``ak_dcoh_1h`` and
``ak_dcoh_2h`` and checks every response against one transaction-level
reference model. It is written from the interface specification alone. Where
the two disagree, the specification decides which one is fixed.

Environment
-----------

Every test is a pyuvm test class derived from ``DcohBaseTest``
(``dv/env/uvm_env.py``). The class sets the watchdog length, the start options
of the bring-up, the bench class and its options, and writes ``scenario()``,
which runs once the block is up. The base test passes these settings and the
DUT handle to the environment through ``ConfigDB``.

====================  ============================================================
Setting               Meaning
====================  ============================================================
``watchdog_cycles``   cycles after which the bench ends the test as failed
``start_options``     options of the bring-up (``enable``, ``windows``,
                      ``check_reset``, or the directed bench's snoop timeout,
                      partition and flip settings). ``None`` leaves reset and
                      bring-up to the scenario
``bench_class``       ``DcohEnv`` or a subclass of it, such as ``AccelEnv`` with the
                      accelerator agent on lane 1
``bench_options``     options of the bench, such as ``coherent``
``configure()``       settings of the agents that must be in place before the clock
                      starts
====================  ============================================================

``DcohUvmEnv`` builds the parts below as pyuvm components around the bench,
and its run phase starts the clock and brings the block out of reset. Tests
that drive the ports without the agents (the directed hosts of the review,
snoop fault and protocol case tests, the register probe and the reset checks)
derive from ``BenchBaseTest``, whose ``BenchUvmEnv`` holds a bench that builds
its own parts. The checks of the testbench's own models and files derive from
``ModelOnlyTest`` and run with no bench.

- The reference model (``dv/model``) keeps memory as a sparse map of lines
  with a poison flag, the windows, the tags in flight per host, containment,
  the page bias and a host cache model. Ingress checks are applied at the
  handshake of each message, in the order of the specification. Allocated
  requests take effect in commit order, which the testbench reads from the
  tracker's commit monitor, so final memory is the serial application of the
  committed requests. Once a host has lost all 256 snoop tags to timeouts,
  every snoop the model would have it take times out at once without a
  BISnp, and the host agent drops the line from its cache.
- One host agent per port drives Req, RwD and BIRsp with credits and takes
  NDR, DRS and BISnp with random ready and random credit return. It counts
  the request and writeback credits of Req and RwD apart, sends ``EVICT`` and
  ``WR_EVICT`` only on writeback credits, and lets a writeback go ahead of
  queued requests that have no credit. It flags a block that returns more
  credits of a class than it owes, sends without a credit or holds inbound
  ready low while enabled. Its cache model keeps each line in
  I, S, E or M, obeys the host obligations of the specification, answers
  snoops after a configurable delay (none by default, 200 cycles in the
  latency test) or never, and flags any memory write to a line that a host
  may still write.
- One memory agent per AXI channel has 48 cycles of latency, optional
  jitter that reorders responses across IDs, separate read and write latency
  (so that B can overtake R on one ID), per-line poison from ``WUSER`` returned
  on ``RUSER``, injected poison, ``SLVERR`` and ``DECERR``, random ready on AW,
  W and AR, and long R and B stalls. A write becomes visible when its B
  starts, and a read samples memory when its AR is accepted, so a read issued
  before an earlier write's response returns stale data. It checks the burst
  fields, the channel bit, the ID hash and that W never leads AW.
- Register accesses go through the cocotbext-apb master, which compares
  ``PSLVERR`` with the value the access expects and fails the test on a
  mismatch or on more than one wait state. A mismatch is raised inside the
  master's own task, so the test ends at the first one. The register tests
  (``test_registers``) keep their own APB probe instead, because they check the
  protocol itself: X on ``PREADY``, ``PRDATA`` and ``PSLVERR`` (the master reads
  X as 0), zero read data with ``PSLVERR``, the wait states of every transfer,
  strobes, and a setup phase in the first cycle after reset (the master starts
  a transfer on the clock edge after it is queued).
- The scoreboard checks every response, every accepted tag against its
  response bound and every error log entry against the entries the model
  expects. A drain task pops the log in long runs. A watchdog ends every test
  after a fixed number of cycles.

Tests
-----

.. csv-table::
   :header: "Module", "Test", "Build", "What it shows"
   :widths: 16 28 6 50

   "``test_smoke``", "``test_registers_after_reset``", "1H, 2H", "reset values of every register, ``PSLVERR`` on unaligned and unmapped addresses, field widths, read-only registers"
   "", "``test_smoke``", "1H, 2H", "enable, one ``RD``, one ``WR``, one ``ATOMIC`` and a read back"
   "``test_atomics``", "``test_atomic_random_mix``", "1H", "20,000 atomics of every op and size over 64 lines, checked in commit order"
   "", "``test_atomic_edge_values``", "1H", "each op and size at the sign and carry edges"
   "", "``test_cas128_fail_with_queued_adds``", "1H", "a failing 128-bit ``CAS`` with same-line adds queued behind it"
   "", "``test_same_line_atomic_chain``", "1H", "chains of 32 same-line atomics of mixed ops and sizes"
   "``test_throughput``", "``test_read_write_mix_rate``", "1H", "0.9 messages per cycle with a conflict-free read and write mix"
   "", "``test_random_line_atomic_rate``", "1H", "random-line atomics at one per cycle (limit 0.98)"
   "", "``test_same_line_atomic_rate``", "1H", "same-line atomics at one per two cycles (limit 0.49)"
   "``test_two_host``", "``test_read_write_mix_rate_two_hosts``", "2H", "0.9 messages per cycle on both ports at once"
   "", "``test_shared_window_contention``", "2H", "both hosts on a few shared lines, same-cycle pairs ordered lane 0 first"
   "", "``test_two_host_faults_isolated``", "2H", "1% faults from host 1 with host 0 traffic checked"
   "``test_bad_input``", "``test_each_fault_alone``", "1H", "every ingress fault of the bad-input table alone, with a good read behind it"
   "", "``test_malformed_writeback``", "1H", "a ``WR_EVICT`` of up to 33 beats with ``last`` low on the first is answered ``ERR(BeatCount)``, every beat on a writeback credit"
   "", "``test_unexpected_snoop_response``", "1H", "BIRsp with no snoop outstanding is logged and its credit returned"
   "", "``test_containment``", "1H", "``CONTAIN_MASK`` contains a source, ``ERR(Contained)``, interrupt, release"
   "", "``test_faults_mixed_in_random_traffic``", "1H", "1% faults in random traffic, every fault in the log"
   "", "``test_error_log_overflow``", "1H", "32 entries held in order, lost count, overflow bit, sticky bits"
   "", "``test_reuse_waiting_in_ingress``", "1H", "a reuse held in the Req FIFO behind a lane at its quota is dropped and logged although its tag is answered meanwhile"
   "``test_tag_turnaround``", "``test_request_in_cycle_after_response``", "1H, 2H", "on each host, an ``RD`` on Req and a ``WR`` on RwD sent in the cycle after the NDR of a ``WR`` or the DRS of an ``RD`` with the same tag are new requests, answered once with the right data and not logged. The gap is measured at the ports"
   "", "``test_request_two_cycles_after_response``", "1H, 2H", "the same requests one cycle later"
   "``test_memory_errors``", "``test_read_poison``", "1H", "stored poison returned on DRS and logged"
   "``test_memory_errors``", "``test_cacheable_read_of_poisoned_line``", "1H", "``RD_S`` and ``RD_E`` of a line stored with poison get poisoned data with ``GrantI``"
   "", "``test_atomic_on_poisoned_line``", "1H", "an atomic on a poisoned line or read returns poison and writes nothing"
   "", "``test_write_poison_round_trip``", "1H", "poisoned ``WR`` stored poisoned, read back, cleared by a good write"
   "", "``test_slverr_decerr``", "1H", "``SLVERR`` and ``DECERR`` on reads, atomics and writes"
   "", "``test_memory_stalls``", "1H", "R and B held for 500 to 3,000 cycles under random traffic"
   "``test_backpressure``", "``test_outbound_backpressure``", "1H", "random ready on NDR, DRS and BISnp"
   "", "``test_outbound_credit_starvation``", "1H", "no credit return on each outbound channel in turn"
   "", "``test_inbound_gaps``", "1H", "bursts and gaps on Req and RwD"
   "", "``test_memory_backpressure``", "1H", "random ready on AW, W and AR with reordering across IDs"
   "``test_reset``", "``test_reset_in_mid_traffic``", "1H", "reset with traffic in flight, three times, then clean traffic"
   "", "``test_first_cycle_after_reset``", "1H", "valid, ready and APB driven in the first cycle after reset"
   "``test_reset_idle``", "``test_closed_until_enable``", "1H, 2H", "ports closed in reset and until enable, the ID read in the first cycle after reset"
   "", "``test_second_reset``", "1H, 2H", "a second reset closes the ports again"
   "", "``test_random_start_idle``", "1H, 2H", "from random register values: no outbound valid, readies and credits closed until enable and 16 credits a class after it, every reset value, idle state registers, then a first read, write and read back"
   "``test_ordering``", "``test_b_ahead_of_r_on_shared_ids``", "1H", "reads and writes on one AXI ID with B well ahead of R"
   "", "``test_same_line_against_retirement``", "1H", "same-line requests at every gap from 0 to 119 cycles after a read"
   "", "``test_read_after_write_with_b_outstanding``", "1H", "a read allocated after an atomic answered while its B is held"
   "``test_snoop``", "``test_coherent_random_mix``", "1H, 2H", "cacheable reads, evictions, writebacks, reads, writes and atomics on few lines"
   "", "``test_atomic_on_held_line_latency``", "1H, 2H", "host answers 200 cycles after each snoop, every atomic within 240 cycles"
   "", "``test_dirty_eviction_crossing_snoop``, ``test_late_snoop_response``, ``test_silent_snoop_poisons_waiter``", "1H, 2H", "the snoop corner cases of the requirements"
   "", "``test_atomic_read_poison_on_held_line``, ``test_cas128_fail_on_modified_line``, ``test_uncached_read_of_modified_line``", "1H, 2H", "dirty data reaching memory whatever the owner did"
   "``test_coherent_limits``", "``test_snoop_queue_backpressure``", "1H", "held lines snooped exactly once with BISnp ready held high while idle, then throttled by ready and credits"
   "", "``test_atomic_read_against_snoop``", "1H", "atomics on held lines with the memory read ahead of a slow snoop answer, then behind a fast one"
   "", "``test_writeback_reserve``", "1H", "48 writebacks at once with reads, the second round with slow memory writes"
   "``test_capacity``", "``test_filter_capacity``", "1H, 2H at 64 sets", "footprint of 4,096 lines, victims recalled, memory matches"
   "``test_protocol_cases``", "one test per case file", "2H", "the directed protocol cases of the models"
   "``test_review``", "one test per review case", "2H at 64 entries", "R2 to R5, S2, S4, S6, M1, M2"
   "``test_snoop_errors``", "one test per snoop fault, alone and after reset", "2H", "the snoop rows of the bad-input table"
   "``test_acceptance``", "``test_acceptance``, ``test_reset_mid_traffic``", "1H, 2H", "1% bad messages, ten silent snoops, an uncorrectable filter error, reset in traffic"
   "", "``test_fault_after_reset``", "1H", "each host fault alone in the first cycle after reset"
   "``test_isolation``", "``test_ping_pong``", "2H", "eight shared lines pass between the hosts by ``RD_E`` and silent writes, raced by atomics, writes and reads of the other host"
   "", "``test_silent_holder_isolated``", "2H at full size", "host 0 never answers the snoops of four lines it holds. Host 1's requests to them get poison after the timeout, while both hosts' private read and write mixes keep 0.9 messages per cycle"
   "", "``test_snoop_cap_per_host``", "2H", "host 0 is silent on more lines than its 28 ``INV`` places and holds exactly 28. Host 1's lines are snooped and their requests answered before any of host 0's snoops can time out. The silent lines are 40, or as many as the lanes hold beside host 1's eight requests and ``INT_RESERVE`` at its reset (36 at 64 trackers)"
   "", "``test_quota_max``, ``test_quota_min``, ``test_int_reserve``", "2H", "with memory responses held, a lane stops at its ``QUOTA_MAX``, ``QUOTA_MIN`` keeps entries from the other lane, the lanes leave ``INT_RESERVE`` free (lane 1 takes fewer entries with ``INT_RESERVE`` at the internal pool than at 1, by exactly the difference), and a recall still runs. Quotas are fractions of ``TRACKERS``"
   "", "``test_partitions``", "2H at 64 sets", "with disjoint way masks, host 0's overflowing footprint recalls only its own lines, and shared lines contend only in their own ways"
   "``test_registers``", "reset values, access kinds, errors, header", "1H, 2H", "the register map against the C header and the block. ``INT_RESERVE`` resets to 8, or to the internal pool where that is smaller, and reads back clamped to the pool. The header reader takes ``#if`` and ``#elif`` with ``/``, comparisons and the build's ``AK_TRACKERS``, and the header's ``AK_INT_RESERVE_POOL`` must be the pool"
   "``test_page_bias``", "flips both ways, flip racing an eviction, threshold and window, detector full, fill buffers busy, poisoned table read, clear under traffic, R1, S3, S5, R11 and the atomic rates with the table over 64 MB", "1H, 2H", "page bias against the model's table, flips and the three invariants"
   "``test_accel_port``", "reads, writes and every atomic, bursts and ID order, refusals, poison, containment, backpressure, host contention, reset, rates, flip back with atomics in the tracker", "1H", "the accelerator port against the model"
   "``test_gap_coherence``", "``test_poisoned_table_line_written_back``", "1H, 2H", "a table line whose byte says device is read with poison while a host takes lines of the page, is pushed out of the bias cache by 2,048 other table lines and read again. It must have been written back as host bias first, and the device atomic (the accelerator in 1H, host 1 in 2H) snoops the holder"
   "", "``test_stale_writeback_beside_waiting_entry``", "2H", "an atomic waits for its pass behind a set invalidation, host 1 (no longer covered by any snoop) sends a ``WR_EVICT`` of the line, then host 0 writes back. The stale one is discarded and logged, and host 0's data reaches the atomic and memory"
   "", "``test_evict_beside_waiting_entry``", "1H, 2H", "a lane 1 write waits behind an ``RD_S`` of another line of its page, whose bias fill memory holds back, while host 0 evicts the line. The ``EVICT`` is answered, and the write snoops host 0 exactly once, which answers ``RspI``"
   "``test_gap_isolation``", "``test_recalls_keep_quota_min``", "2H", "with memory held, host 0 reads new lines of 120 one-way sets that hold its dirty lines, so each read needs a recall. Host 1 still gets its ``QUOTA_MIN_1`` of 32 entries. Host 0's plain reads are sized from ``INT_RESERVE`` at its reset and the internal pool"
   "", "``test_silent_host_leaves_other_snoops``", "2H", "host 1 never answers, has a set invalidation and every ``INV`` the tracker may send it out and more requests for it waiting, some of them snooping both hosts. Snoops to host 0 alone issue and complete before any of host 1's can time out. Host 1's requests get their entries through ``QUOTA_MIN_1``, and host 0's requests are sized from the entries left to lane 0, so the case holds at 64 trackers"
   "", "``test_set_invalidation_with_cap_nearly_full``", "1H, 2H", "the silent host (host 1 in 2H, host 0 in 1H) holds every ``INV`` the tracker may send it (28 in 2H, 60 in 1H) and eight more requests for it wait. Uncorrectable errors in a set that it holds a line of, and then in three more such sets, each reach it as ``INV_SET`` before any of its ``INV`` can time out, and it never holds more than its ``INV`` limit and four ``INV_SET``. In 2H, host 1's writes and atomics to lines of host 0 snoop host 0 and are answered meanwhile. The log gives the count of outstanding ``INV`` at each ``INV_SET``"
   "", "``test_engine_queue_beyond_four``", "2H", "with ``SNOOP_TIMEOUT`` 60, ``QUARANTINE`` 1 and ``CONTAIN_MASK`` 0, host 1 answers no snoop and loses 254 tags to timeouts. With ``SNOOP_TIMEOUT`` raised to 3,000, two writes of host 0 take host 1's last two tags, and eight writes that snoop host 1 and eight atomics that snoop both hosts then wait in the engine, more than four in each of the two queues (checked on the queue counts). Host 1's writes and atomics to lines that host 0 holds exclusive snoop host 0 and are answered before the first held snoop can time out. The 16 waiting requests time out without a tag and every request is answered within the response bound"
   "``test_gap_lane_rate``", "``test_lane1_rate_during_bias_walks``", "1H, 2H", "host 0 flips three pages back and forth with 48 reads parked behind each flip. Host 1's read and write mix keeps 0.9 messages per cycle over 8,192 cycles (2H), and accelerator reads and writes keep 0.9 line requests per cycle over 2,048 cycles (1H)"
   "``test_gap_set_invalidation``", "``test_silent_set_invalidations_within_bound``", "2H", "uncorrectable errors in six filter sets while host 1 never answers. Every read that met an error set is answered within the response bound"
   "", "``test_eight_silent_set_invalidations_within_bound``", "2H", "the same with eight sets, four locked at once and four waiting for a lock entry, the most for which the specification keeps the response bound"
   "``test_gap_table``", "``test_write_back_held_while_line_flips``", "1H, 2H", "a table line whose byte says device is read with poison while host 0 takes lines of the page, and memory holds the write-back's response. The bias cache is emptied, a read of another page of the line waits for its fill and atomics flip a third page. No read of the line reaches memory before the write-back's response, the line ends with only the flipped byte, the device atomic snoops host 0 and an ``RD_S`` flips the page back"
   "", "``test_write_back_stays_with_moved_table``", "1H, 2H", "a flip's table write is held at memory while another table line is read with poison, and ``BIAS_BASE`` then moves the table. The write-back goes to the old table, the new table is not written, and its device page is flipped back by an ``RD_S``"
   "", "``test_write_back_bound_under_flips``", "1H, 2H", "64 flips to host bias run back to back while a table line of another page is read with poison. At most one other table write goes between the read's data and the write-back"
   "", "``test_write_back_passes_flip_recall``", "1H, 2H", "a flip waits for host 0 to answer its recall while another table line is read with poison. The write-back is issued before the flip's table write"
   "``test_gap_writeback``", "``test_owner_writeback_after_set_error_refusal``", "1H, 2H", "the owner's ``WR_EVICT`` merges into an entry whose pass was refused by an uncorrectable error in the set while every lock entry is taken, before its ``INV_SET`` is live. Its data stands and nothing is logged stale"
   "", "``test_merged_writeback_kept_through_set_invalidation``", "1H, 2H", "the owner's writeback is swept from three cycles ahead of to four cycles after an atomic whose set has an uncorrectable error. In every trial the atomic and memory see the owner's data"
   "", "``test_owner_first_under_set_invalidation``", "2H", "both hosts have a live ``INV_SET``, the owner writes back first and the other host second. The owner's data stands and the other host is logged stale"
   "", "``test_rogue_second_after_set_error_refusal``", "2H", "the owner and then the other host write back after a set error refusal with every lock entry taken. The other host's data waits in its own entry, the owner's data stands and one stale entry names the other host"
   "", "``test_two_stale_places_at_one_pass``", "2H", "both hosts write back a line that neither holds while an entry waits for its pass. Memory is unchanged and each host is logged stale once"
   "", "``test_second_place_around_pass``", "2H", "the owner's second-place writeback, beside another host's first place, is swept over the cycles around its target's pass. The owner's data stands and one stale entry names the other host in every trial"
   "", "``test_parked_writeback_written_first``", "2H", "another host's writeback lands beside an entry whose pass was refused by a set error, and the owner's writeback then waits in its own entry. Once the error is cleared the pass keeps the owner's, its entry writes it to memory before the atomic's result, the other host's data never reaches memory and one stale entry names the other host"
   "", "``test_second_place_at_quiet_pass``", "2H", "both hosts write back a line that no host holds, host 0 into the first place of an atomic whose pass was refused by a set error and host 1 at a sweep of cycles around the atomic's next pass, which snoops no one. The checker cover ``second_merge_at_quiet_pass`` must fire in at least one trial and ``quiet_target_held_to_landing`` in every such trial. Each writeback is stale and logged, no rogue data reaches memory and the atomic adds to the old data in every trial"
   "", "``test_rogue_second_at_owner_pass``", "2H", "the same sweep with host 0 the owner, whose writeback takes the first place, so the atomic's pass snoops host 0 alone. The same covers must fire, host 0's data stands in every trial and one stale entry names host 1 whenever it wrote back"
   "``test_regrant_writeback``", "``test_writeback_after_regrant_past_inv_timeout``, ``test_writeback_after_regrant_past_set_timeout``, ``test_old_copy_writeback_after_inv_timeout``", "1H, 2H", "host 0 never answers an ``INV`` (or the ``INV_SET`` of an uncorrectable set) from lane 1, and its tag stays quarantined. A line it is then granted with ``RD_E``, modifies and writes back keeps host 0's data with nothing logged stale, while a writeback of the copy the timed-out ``INV`` covered is discarded, answered ``CMP`` and logged stale"
   "``test_gap_registers``", "``test_quarantine_clamped_to_depth``", "1H, 2H", "``QUARANTINE`` reads back clamped to the quarantine table's depth (64 in 1H, 32 in 2H)"
   "", "``test_quarantine_late_response_after_clamp``", "1H, 2H", "with ``QUARANTINE`` written as 255, a late answer after the depth less one further timeouts is logged as late, not as an unknown tag"
   "", "``test_event_in_clear_cycle``", "1H, 2H", "memory reads and writes, the table read of an ``RD_S`` and the table write of a flip are issued at a sweep of cycles around an ``EVENT_CLEAR`` write, timed by their AR or AW. Table accesses must go from not counted to counted at the same offset as memory accesses, as an event of the clear's own cycle is counted after it"
   "``test_gap_snoop_tags``", "``test_writes_past_lost_snoop_tags``", "1H, 2H", "with ``SNOOP_TIMEOUT`` 60, ``QUARANTINE`` 1 and ``CONTAIN_MASK`` 0, host 0 takes 268 lines shared and answers no snoop, and lane 1 writes each line in full, 24 cycles apart so that the log drain keeps up. Host 0 takes 256 ``INV`` with distinct tags and no BISnp after them, every write is answered within the response bound, each line holds its write's data or poison, and 268 timeouts are logged and counted"
   "", "``test_late_answer_frees_lost_tag``", "1H, 2H", "the same, with the 256th ``INV`` sent alone so that its tag is the one left quarantined. The last 12 writes and an atomic time out without a BISnp, set ``IRQ_STATUS.SNOOP_TIMEOUT`` again and poison the atomic. Host 0 then answers the quarantined ``INV`` late, which is logged as late, and the next write to a line it holds sends a BISnp with that tag, which host 0 answers, and stores its data"
   "", "``test_other_host_snooped_while_tags_lost``", "2H", "after the same exhaustion, host 0 writes a line that host 1 holds modified while host 1's atomic meets a line that host 0 holds. Host 1 takes and answers its ``INV`` and the write stores its data, while the atomic times out without a BISnp and returns poison"
   "", "``test_model_tagless_timeouts``", "2H", "the reference model's rule for a host with no snoop tag left, on hand-made cases"
   "``test_gap_events``", "``test_atomic_event_skips_poisoned_lines``", "1H, 2H", "six lines written with ``WR`` and ``poison`` = 1, then ``EVENT_CLEAR`` and one ``ATOMIC`` ADD of 64 bits to each. Each gets a poisoned DRS with data 0, memory is not written and ``EVENT_COUNT_2`` reads 0. Same-line chains of four atomics on two of the lines read 0 as well. Then 22 atomics of every op and size on clean lines, two of them lines cleared by a good write, with four failing CAS among them, read exactly 22"
   "", "``test_accelerator_atomic_event_skips_poisoned_lines``", "1H", "the same with accelerator atomics of every kind on six lines written with ``WPOISON``, which read 0, and 14 on clean lines with two failing AtomicCompare, which read 14"
   "", "``test_atomic_event_in_mixed_traffic``", "1H, 2H", "480 random requests from every source (host 0 and the accelerator in 1H, both hosts on shared lines in 2H) on eight lines, with atomics, clean and poisoned writes, reads and poisoned operands. ``EVENT_COUNT_2`` must equal the atomics that the model executed on clean lines, and the run must contain both kinds"
   "``test_gap_reserve``", "``test_flip_with_no_internal_reserve``", "1H, 2H", "with ``INT_RESERVE`` written 0 and ``FLIP_THRESHOLD`` 2, host 0 holds line 63 of a page shared and two atomics flip the page to device bias. Lane 1 (the accelerator in 1H, host 1 in 2H) then reads the page ``TRACKERS`` + 16 times as fast as its port takes them, so that the waiters of the page lock ask for every entry. Host 0 takes the ``INV`` of its line, the table is written, reads allocated before the ``INV`` wait for the table write, and every request is answered within the response bound"
   "", "``test_int_reserve_zero_reads_back_one``", "1H, 2H", "``INT_RESERVE`` reads its reset (8, or the internal pool where that is smaller), and written 0, or with bits 8:0 clear, reads back 1. Writes of 1, 8, the pool, the pool + 1, 255 and 511, and of values with bits above 8 set, read back bits 8:0 clamped to the pool (``TRACKERS`` / 16, and 4 below 64 entries)"
   "", "``test_flip_with_minimum_over_capacity``", "1H, 2H", "with ``QUOTA_MIN_0`` written ``TRACKERS``, host 0 holds line 63 of a page shared, sends ``FLIP_THRESHOLD`` atomics to the page and then reads 47 of its other lines. The flip invalidates the line and writes the table, and every request is answered within the response bound"
   "", "``test_flip_with_minimum_over_capacity_other_lane``", "1H, 2H", "the same with lane 1 reading the 47 lines, as one accelerator burst in 1H and from host 1 through the shared window in 2H. Lane 0's minimum leaves lane 1 one entry at a time, so the bound adds 200 cycles per earlier read of the lane"
   "", "``test_recall_with_minimum_over_capacity``", "1H, 2H", "with ``QUOTA_MIN_0`` written ``TRACKERS``, host 0 fills a filter set with 16 lines shared and reads a 17th line of the set. A victim recall snoops host 0, and the read is answered with ``GrantS`` within the response bound"
   "", "``test_lane_runs_with_quota_max_zero``", "1H, 2H", "``QUOTA_MAX_1`` written 0 reads back 1, and 16 lane 1 reads of a page are all answered within the response bound with 200 cycles per earlier read, each allocated at least the memory latency after the one before"
   "", "``test_lanes_run_with_int_reserve_trackers``, ``test_lanes_run_with_int_reserve_511``, ``test_lanes_run_with_int_reserve_general_pool``", "1H, 2H", "with ``QUOTA_MAX_0`` and ``QUOTA_MAX_1`` at ``TRACKERS`` and both ``QUOTA_MIN`` at 0, ``INT_RESERVE`` is written ``TRACKERS``, 511, or ``TRACKERS`` less the writeback reserves of the build's hosts (224 in 1H and 192 in 2H at full size, 56 and 48 at 64 trackers), the least value that stored as written would leave the lanes no entry. It reads back the internal pool. Host 0 then reads eight lines of its window and lane 1 (host 1 in 2H, the accelerator with single-beat reads in 1H) eight others, all at once, and every read is answered within the response bound with the line's data"
   "``test_gap_quota_corners``", "``test_corner_all_zero``, ``test_corner_all_511``, ``test_corner_minimums_511``, ``test_corner_maximums_1``, ``test_corner_maximums_1_minimums_511``, ``test_corner_maximums_0_minimums_511_reserve_511``, ``test_corner_lane_0_alone_511``, ``test_corner_lane_1_alone_511``, ``test_corner_reserve_pool``, ``test_corner_reserve_pool_plus_1``, ``test_corner_reserve_below_writeback``, ``test_corner_reserve_at_writeback``, ``test_corner_reserve_trackers``, ``test_corner_reserve_511``, ``test_corner_minimum_sum_below_shared``, ``test_corner_minimum_sum_one_short``, ``test_corner_minimum_sum_at_shared``, ``test_corner_minimum_sum_over_shared``, ``test_corner_minimum_0_fills_shared``, ``test_corner_minimum_1_over_shared``", "1H, 2H", "``QUOTA_MAX_0/1``, ``QUOTA_MIN_0/1`` and ``INT_RESERVE`` are written with one corner each and read back as the Resources table gives them. The corners are 0, 1, 511, the internal pool and one above it, ``TRACKERS``, and ``TRACKERS`` less the writeback reserves and its neighbours, and minimums that sum with ``INT_RESERVE`` to two or one below, at or one above ``TRACKERS`` less the writeback reserves. Host 0 and lane 1 (host 1 with two shared lines in 2H, the accelerator with bursts over host 0's lines in 1H) then queue 16 reads, writes and atomics each, and every one is answered within the response bound with the model's data. A lane held below ``TRACKERS`` / 4 by its ``QUOTA_MAX`` or by the other lane's ``QUOTA_MIN`` gets 200 cycles per earlier unanswered request of its host"
   "", "``test_corner_flip_minimums_511``, ``test_corner_flip_maximums_1_reserve_at_writeback``, ``test_corner_flip_minimum_sum_over_shared``", "1H, 2H", "the same load beside a flip. With ``FLIP_THRESHOLD`` 2, host 0 holds line 63 of a page shared, two atomics flip the page and lane 1 reads 16 of its lines. Host 0 takes the ``INV``, the table is written and event 7 counts one flip"
   "", "``test_corner_recall_maximums_1_minimums_511``, ``test_corner_recall_reserve_511``, ``test_corner_recall_minimum_sum_at_shared``", "1H, 2H", "the same load beside a victim recall. Host 0 fills a filter set with 16 lines shared and reads a 17th line of it, the recall snoops host 0 and the read gets ``GrantS``"
   "", "``test_corner_sample_00`` to ``test_corner_sample_23``", "1H, 2H", "24 combinations of the corner values drawn with the module's own fixed seed, so every run holds the same list. In every third the minimums and ``INT_RESERVE`` sum to one below, at or one above ``TRACKERS`` less the writeback reserves, and about one in three runs beside a flip or a recall"

The tests that need bigger runs than CI allows take their sizes from module
constants. The directed protocol cases in ``dv/tests/cases`` were drawn from
the protocol models' counterexamples (see Protocol models) and are replayed
by ``test_protocol_cases``. The snoop filter, the back-invalidate engine, the
bias unit and the accelerator port also have testbenches of their own in
``dv/unit``.

Requirements and review cases
-----------------------------

.. csv-table::
   :header: "Requirement or case", "Covered by"
   :widths: 45 45

   "final memory is the serial application of committed operations", "every test (memory compare at the end), ``test_atomic_random_mix``"
   "every accepted tag gets exactly one response within the bound", "every test (scoreboard and bound check)"
   "every lane holds an entry and internal work finds one, whatever the quota and reserve registers hold", "``test_gap_quota_corners``, ``test_gap_reserve``"
   "the device never modifies a line a host may write", "host agent write check on every coherent test"
   "read and write mix at 0.9 per port, 1H and 2H", "``test_read_write_mix_rate``, ``test_read_write_mix_rate_two_hosts``"
   "random-line atomics one per cycle (R9)", "``test_random_line_atomic_rate``"
   "same-line atomics one per two cycles (R8)", "``test_same_line_atomic_rate``, ``test_same_line_atomic_chain``"
   "bad input, each fault and 1% mixed", "``test_bad_input``"
   "poison on an atomic's read, the atomic must not write", "``test_atomic_on_poisoned_line``"
   "event 2 counts only atomics that execute", "``test_gap_events``"
   "failing 128-bit CAS with queued same-line adds", "``test_cas128_fail_with_queued_adds``"
   "reset in mid-traffic and first cycle after reset", "``test_reset``"
   "R6, B ahead of R on a shared ID", "``test_b_ahead_of_r_on_shared_ids``"
   "R7, same-line request meets retirement", "``test_same_line_against_retirement``"
   "S1, read after a write whose B is outstanding", "``test_read_after_write_with_b_outstanding``"
   "S2, writeback merged into a head awaiting its pass", "``test_review.test_s2_writeback_merges_before_pass``"
   "S3, cacheable read missing the bias cache", "``test_page_bias.test_s3_flip_while_read_waits_for_fill``"
   "S4, stale writeback after a timeout", "``test_review.test_s4_stale_writeback_discarded``"
   "S5, page locked until its last waiter is linked", "``test_page_bias.test_s5_waiters_stay_ahead``"
   "writeback of a line of a flipping page while the host's own lock waiters hold every RwD request credit", "``test_page_bias.test_writeback_behind_own_waiters``"
   "S6, ``EVICT`` meeting a head without final data", "``test_review.test_s6_evict_meets_active_entry``"
   "R2 to R5", "``test_review`` (one test each)"
   "R1, atomic on a held line of a flipping page", "``test_page_bias.test_r1_atomic_on_held_line_of_flipping_page``"
   "R11, read and write mix with the bias cache in the path", "``test_page_bias.test_r11_read_write_mix_rate``"
   "R10, filter passes at 0.9 per port in 2H", "``test_read_write_mix_rate_two_hosts``"
   "``protocol_lock_waiter_linked`` (R1)", "``test_protocol_cases.test_lock_waiter_linked``"
   "``protocol_writeback_reserve`` (R2)", "``test_protocol_cases.test_writeback_reserve``"
   "``protocol_victim_with_waiting_request`` (R3)", "``test_protocol_cases.test_victim_with_waiting_request``"
   "``protocol_victim_link_race`` (M1)", "``test_protocol_cases.test_victim_link_race``"
   "``protocol_dirty_mark`` (R4)", "``test_protocol_cases.test_dirty_mark``"
   "``protocol_set_inv_overtakes_grant`` (R5)", "``test_protocol_cases.test_set_inv_overtakes_grant``"
   "``protocol_read_after_write_retired`` (S1)", "``test_protocol_cases.test_read_after_write_retired``"
   "``protocol_writeback_before_pass`` (S2)", "``test_protocol_cases.test_writeback_before_pass``"
   "``protocol_writeback_after_timeout`` (S4)", "``test_protocol_cases.test_writeback_after_timeout``"
   "``protocol_writeback_under_set_inv`` (M2)", "``test_protocol_cases.test_writeback_under_set_inv``"
   "``protocol_grant_after_set_timeout`` (G16)", "``test_protocol_cases.test_grant_after_set_timeout``"
   "``protocol_lock_waiter_overtaken`` (S5)", "``test_protocol_cases.test_lock_waiter_overtaken``"
   "``protocol_evict_reserve`` (S6)", "``test_protocol_cases.test_evict_reserve``"
   "atomic on a held line in 240 cycles", "``test_snoop.test_atomic_on_held_line_latency``"
   "capacity at four times the reduced filter", "``test_capacity.test_filter_capacity``"

Cover points
------------

The cover points are SystemVerilog covergroups in ``dv/cover``, bound into
the tops, the atomic unit and the error log of the coverage builds. They use
plain coverpoints and crosses only, because Verilator ignores ``binsof``.
``make coverage`` merges their bins over every job and fails when a bin of
the table below is never hit, or when the data holds a bin the table does not
name. The points at the ports watch host 0 and both memory channels.

.. csv-table::
   :header: "Cover point", "Bins"

   "``request.req_opcode``", "``RD``, ``RD_S``, ``RD_E``, ``EVICT`` and the unsupported codes on Req"
   "``request.rwd_opcode``", "``WR``, ``WR_EVICT``, ``ATOMIC`` and the unsupported codes on RwD"
   "``atomic.op``", "every atomic op"
   "``atomic.size``", "32 and 64 bits"
   "``atomic.cas128``", "128-bit CAS"
   "``atomic.quarter``", "each 16-byte quarter of the line"
   "``atomic.op_x_size``", "every op at 32 and 64 bits"
   "``cas_result.size``", "32, 64 and 128 bits, in the execute stage"
   "``cas_result.wrote``", "CAS written and not written"
   "``cas_result.size_x_wrote``", "success and failure at each size"
   "``response.error``", "every ingress error code on NDR"
   "``response.poison``", "DRS with and without poison"
   "``response.snoop_answer``", "``RspI`` and ``RspIDirty``"
   "``memory_fault.read``", "read ``SLVERR`` and ``DECERR``"
   "``memory_fault.read_poison``", "read data with poison"
   "``memory_fault.write``", "write ``SLVERR`` and ``DECERR``"
   "``error_log.class_id``", "every error class that is logged, 0 to 18"

The testbench also samples transaction-level points with cocotb-coverage in
``dv/env/coverage.py``: request opcodes, outcomes and error codes, atomic
ops, sizes and CAS results, commit chain depth, opcode and lane, response
poison, cache grants, snoop answers, writeback paths, error log classes,
memory faults and stress kinds. Every top-level module run exports them, and
``make coverage`` merges the exports of all its jobs and fails when a bin is
never hit, unless it is listed as unreachable with the reason. Such a bin
goes in a table headed "Sampled point", "Bin", "Why it is never hit", with
the bin named as the report prints it. No bin is listed, because every bin
can be reached. ``r_stall`` and ``b_stall`` of ``top.stress.kind`` are
sampled by ``test_memory_errors.test_memory_stalls`` as it holds R or B back,
and by the quota tests of ``test_isolation`` when they release memory with a
read or write response due and held back.
