Design review
=============

The plan was reviewed before any RTL was written, by readers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show. A second reading of the plan and the requirements
added the cases S1 to S6. Every case below held for the plan as written and was
fixed in the architecture. The protocol models then found M1, and showed that
the S4 fix as first written was not enough (M2). Both held for the
specification before the fixes named here were added to it. The last column names the test, model or run that
covers the case. Every test named there runs in CI (``make test``).

Later findings are in the same table. B1 to B4 come from a review of the
registered bias answer (one added cycle between the bias cache and the
tracker's link stage), made before its RTL was written by a reader who had only
the specification and a one-page note of the stage. G1 to G23 are gaps found in
the built design by tests and probes.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A host-to-device flip locks page P while a host holds line L of P. An
       atomic to L links into the chain of L and then waits on the lock, and
       the flip's invalidation entry for L links behind it. Each waits for the
       other. The device-to-host direction fails the same way with an
       accelerator atomic chained behind an ``RD_S`` that waits for the flip.
     - High
     - Requests that meet a locked page are never linked into a line chain.
       They wait in allocation order on a 4-entry lock table and are linked at
       unlock. A page is locked from the moment a device-to-host flip becomes
       necessary.
     - Message model (see Protocol models),
       ``test_protocol_cases.test_lock_waiter_linked`` and
       ``test_page_bias.test_r1_atomic_on_held_line_of_flipping_page``.
   * - R2
     - The tracker is full of atomics waiting on snoops to host 0. Host 0
       evicts a dirty line and then answers its snoops. The writeback finds no
       free entry and the snoop responses queue behind it until they time out
       and poison good lines.
     - High
     - Writebacks and clean evictions have their own ingress queue and a
       per-host tracker reserve outside the quota. A snoop response waits only
       for the writebacks sent before it.
     - Pipeline model (see Protocol models),
       ``test_review.test_r2_writeback_with_full_tracker`` and
       ``test_protocol_cases.test_writeback_reserve``.
   * - R3
     - An atomic to line V waits before its filter pass. Another request
       allocates into the full set of V and evicts V, whose way is not busy.
       The atomic's pass then finds no holder and writes while the host holds
       V modified.
     - High
     - A full set refuses the requester and recalls its victim through an
       internal entry that chains on the victim's line and makes its own
       pass, so no holder leaves the filter before a pass in chain order.
       (The plan's fix, a line CAM search of the victim, was replaced by this
       simpler rule, which the pipeline model checks.)
     - Pipeline model (see Protocol models),
       ``test_review.test_r3_victim_with_waiting_atomic`` and
       ``test_protocol_cases.test_victim_with_waiting_request``.
   * - R4
     - An accelerator CAS snoops a line that a host holds modified. The dirty
       line merges, the CAS fails and writes nothing, so memory stays stale
       while no host holds the line. Poisoned-operand atomics, uncached reads
       and merged writebacks lose data the same way.
     - High
     - Merged dirty data marks the data slot dirty, and a dirty slot is
       written to memory before its owner retires.
     - Message model (see Protocol models),
       ``test_review.test_r4_dirty_data_reaches_memory`` (host requests in
       place of the accelerator) and ``test_protocol_cases.test_dirty_mark``.
   * - R5
     - ``RD_E`` to line A has passed the filter and its data is in flight. A
       double-bit error elsewhere in the set starts a set invalidation, and
       ``INV_SET`` overtakes the grant. The set is emptied, then the grant
       arrives, and a later atomic writes A while host 0 holds it.
     - High
     - After locking the set, the set invalidation waits until no tracker
       entry holds a way of the set before it sends ``INV_SET``.
     - Message model (see Protocol models),
       ``test_review.test_r5_set_invalidation_after_grant`` and
       ``test_protocol_cases.test_set_inv_overtakes_grant``.
   * - R6
     - A read and a write on one channel share an AXI ID. The memory returns
       B before R, which AXI allows, and a single list per ID routes each
       response to the wrong entry.
     - High
     - Separate read and write lists per ID.
     - ``test_ordering.test_b_ahead_of_r_on_shared_ids``
   * - R7
     - The only entry on line X hits in the CAM compare stage and retires in
       the same cycle. The new request links behind it in the next cycle and
       is never woken, or is woken by an unrelated reuse of the entry number.
     - High
     - The link stage checks its hit against entries that retired in
       between, and a retired entry number stays off the free list while a
       search in flight can still match it.
     - ``test_ordering.test_same_line_against_retirement``, the tracker unit
       test ``retire_recheck`` and the bounded ``single_response`` proof to
       depth 11 (see Formal checks of the request tracker).
   * - R8
     - Same-line atomics woken only after the predecessor's response issue
       four or five cycles apart, against the target of two.
     - High
     - A same-line atomic successor that is already linked issues two cycles
       after its predecessor and takes the line from the forwarding register
       and the merge bypass of the atomic unit.
     - ``test_throughput.test_same_line_atomic_rate``
   * - R9
     - Random-line atomics write one operand and read another every cycle
       from a single-port operand RAM, which caps them at 0.5 a cycle. DRS
       reads of the old value also compete for the line buffer banks.
     - High
     - The operand buffer is built from one-read one-write register files,
       and the old value goes from the atomic unit straight to egress.
     - ``test_throughput.test_random_line_atomic_rate``
   * - R10
     - With the filter pass in the fixed lane pipeline and every pass writing
       back, bank conflicts held each lane near 0.77 requests a cycle in the
       2H build.
     - High
     - One pass queue per filter bank, off the lane pipeline. A pass that
       changes nothing skips its write.
     - ``test_two_host.test_read_write_mix_rate_two_hosts`` (2H, both ports
       loaded, every request making its filter pass).
   * - R11
     - With one page per bias cache entry, a random mix over 64 MB misses 94%
       of the time, and four fill buffers hold the lane near 0.08 requests a
       cycle.
     - High
     - Each entry holds a table line of 64 pages, there are 8 fill buffers,
       and only ``RD_S`` and ``RD_E`` wait on a miss.
     - ``test_page_bias.test_r11_read_write_mix_rate`` (both builds, table
       over 64 MB).
   * - S1
     - A write of line L retires while its B is still outstanding. A read of
       L that allocates next finds no CAM hit, issues AR at once, and a
       reordering memory controller returns the old line.
     - High
     - An entry stays in the line CAM until its own write response has
       arrived and it has become chain head and retired. A later request to
       the line links behind it and reads memory only after that.
     - ``test_ordering.test_read_after_write_with_b_outstanding``,
       ``test_protocol_cases.test_read_after_write_retired`` and the pipeline
       model (see Protocol models).
   * - S2
     - Host 0 holds L dirty. An atomic to L waits for its filter pass after a
       double-bit error started ``INV_SET``. Host 0 sends ``WR_EVICT`` and
       then its response. The writeback is not merged and queues behind the
       atomic, which reads stale memory, and the writeback then overwrites
       the atomic's result.
     - High
     - A dirty writeback merges into its line's active entry when that entry
       still awaits its filter pass, including one refused by a locked set,
       and its data wins over memory data.
     - Message model (see Protocol models),
       ``test_review.test_s2_writeback_merges_before_pass`` and
       ``test_protocol_cases.test_writeback_before_pass``.
   * - S3
     - An ``RD_S`` that misses the bias cache is linked and waits for its
       fill. A host-to-device flip of the same page then waits for the
       ``RD_S`` to retire while the ``RD_S`` waits for the flip.
     - High
     - A cacheable read that misses, and later non-writeback requests to its
       page, wait unlinked in allocation order on the fill buffer. Once the
       bias is known they are linked or moved to the page lock.
     - ``test_page_bias.test_s3_flip_while_read_waits_for_fill``. The protocol
       models leave out the bias cache and its fills.
   * - S4
     - After a snoop timeout drops host 0 from the filter, host 1 writes L
       and completes. Host 0 later evicts its stale copy with ``WR_EVICT`` and
       its data overwrites the newer line.
     - High
     - Every ``WR_EVICT`` is checked against the filter. Its data is
       discarded and logged unless the host is the exclusive holder or a live
       snoop or ``INV_SET`` to it covers the line.
     - Message model (see Protocol models),
       ``test_review.test_s4_stale_writeback_discarded`` and
       ``test_protocol_cases.test_writeback_after_timeout``.
   * - S5
     - At unlock, 40 lock waiters are linked over many cycles. A new write of
       the same line from the same host allocates meanwhile, becomes chain
       head and takes effect before the older waiter.
     - High
     - The page stays locked to new requests until its last waiter has been
       linked.
     - Pipeline model (see Protocol models),
       ``test_protocol_cases.test_lock_waiter_overtaken`` and
       ``test_page_bias.test_s5_waiters_stay_ahead``.
   * - S6
     - Clean evictions that crossed snoops fill the writeback reserve behind
       their atomics. The next ``EVICT`` waits in ingress, every snoop
       response waits behind it, and the snoops time out and poison good
       lines.
     - High
     - An ``EVICT`` that finds an active entry on its line completes at once
       with ``CMP`` and takes no tracker entry.
     - Pipeline model (see Protocol models),
       ``test_review.test_s6_evict_meets_active_entry`` and
       ``test_protocol_cases.test_evict_reserve``.
   * - M1
     - Host 0 holds line A modified. Host 0's ``RD_S`` to line B of the same
       set picks A as victim, and the CAM search finds nothing. Before the
       pass writes the set and links the eviction entry, an ``RD_S`` to A from
       host 1 allocates as a new chain head, and the eviction entry links
       behind it. That read passes with no holder and returns stale memory
       while host 0's dirty line waits for its recall.
     - High
     - The eviction entry is allocated and linked into the victim line's chain
       in the same step as the victim's CAM search, ahead of any allocation to
       that line in the same cycle.
     - Pipeline model (see Protocol models),
       ``test_review.test_m1_victim_link_race`` and
       ``test_protocol_cases.test_victim_link_race``.
   * - M2
     - Host 0 holds A modified and sends ``WR_EVICT``. An ``RD_E`` to A from
       host 1 snoops host 0, and a double-bit error on another pass to the
       set starts a set invalidation. The snoop times out and host 1's request
       completes. The S4 check accepts the orphan writeback because
       ``INV_SET`` to host 0 is live, and it overwrites the line.
     - High
     - A ``WR_EVICT`` is also discarded while its host has a quarantined snoop
       tag for the line.
     - Message model (see Protocol models),
       ``test_review.test_m2_writeback_with_quarantined_tag`` and
       ``test_protocol_cases.test_writeback_under_set_inv``.

   * - B1
     - In 2H, host 0 sends ``RD_E`` and host 1 sends ``WR_EVICT`` of a line
       that host 1 holds modified, in the same cycle or one apart. With the
       bias answer registered, the writeback's merge choice would be made
       before the read's answer is known. If it guesses that the read waits,
       the writeback chains, the read takes memory data ahead of it and host
       0 gets the old line with ``GrantE``.
     - High
     - Writebacks pass the same intake register as requests, and the merge is
       decided in the link stage from the read's registered answer.
     - ``test_page_bias.test_writeback_beside_read_for_ownership`` (2H),
       writeback sent from three cycles before to three after the read, both
       hosts.
   * - B2
     - The line CAM compare moves one cycle after allocation, so a same-line
       atomic allocated in the cycle a poisoned atomic's DRS leaves reads
       memory again and logs a second entry.
     - Low
     - None needed. The specification binds only atomics allocated after
       that DRS, and the reference model accepts either log count for one
       allocated in that cycle.
     - ``test_page_bias.test_atomic_beside_poisoned_drs`` (both builds),
       second atomic landed from 15 cycles before to 15 after the DRS.
   * - B3
     - The bias unit counts a waiter one cycle before the tracker lists it. A
       hot page found already device-biased unlocks with a waiter counted but
       not yet listed, and a lock freed on an empty list loses that waiter.
     - Low
     - A fill buffer or lock frees only on the unit's own count, and the
       tracker walks only lists that are not empty.
     - ``test_bias.hot_page_found_device_under_arrivals`` and the bias
       checker's assertions.
   * - B4
     - The note of the stage did not state what the stage holds, nor the
       drain and release timing its safety argument relies on.
     - Low
     - Stated in the bias unit notes (Answer register), and asserted as
       ``drain_after_answered_links``, ``lock_catches_after_release`` and
       ``fill_catches_after_release`` in the bias checker.
     - Every bias bench and top-level run (bound checker).
   * - G1
     - A table line read with poison leaves its pages host-biased while
       memory still says device. After an eviction and a clean re-read, a
       page is device-biased while a host holds one of its lines, and a
       device atomic writes that line without a snoop.
     - High
     - The line is written back as host bias (one full-line write of zeros)
       before any later read of it, and the error is logged.
     - ``test_gap_coherence.test_poisoned_table_line_written_back`` (both
       builds) and ``test_page_bias.test_poisoned_table_read``.
   * - G2
     - A ``WR_EVICT`` from a host that does not hold the line exclusive takes
       the one merge place of an entry waiting for its pass. The exclusive
       holder's writeback then chains and its data misses the entry.
     - High
     - One merge place per host. A writeback is kept only when its host held
       the line exclusive or a live snoop or ``INV_SET`` covered it, and a
       stale one is discarded and logged.
     - ``test_gap_coherence.test_stale_writeback_beside_waiting_entry`` (2H).
   * - G3
     - An ``EVICT`` answered while only a waiting entry is on its line leaves
       the host's presence bit in the filter.
     - Low
     - Kept, and the rule and its cost (one later ``INV``, answered
       ``RspI``) are in the specification.
     - ``test_gap_coherence.test_evict_beside_waiting_entry`` (both builds).
   * - G4
     - Victim recalls take tracker entries that ``QUOTA_MIN`` keeps for a
       lane, so host 1 got 24 of its 32 while host 0 forced recalls.
     - Medium
     - Recalls, flip invalidations and flip probes come from a pool of
       TRACKERS/16 entries outside every lane's minimum. Up to
       ``INT_RESERVE`` of them use the entries that the lanes leave free for
       the reserve, which lie outside the minimums whenever these fit (G21).
     - ``test_gap_isolation.test_recalls_keep_quota_min`` (2H), which fails
       when the internal entries' room leaves out the lanes' minimums, and
       the tracker checker's ``internal_in_reserve_or_beside_minimums``.
   * - G5
     - Every bias waiter resolve, probe and recall took lane 1's allocation
       slot, so host 0's flips held host 1 or the accelerator near 0.71 a
       cycle.
     - Medium
     - Internal entries take the slot only in a cycle without a lane 1
       request, and a waiter verdict only after an idle lane 1 cycle, each
       at the latest after 31 cycles of waiting. Cycles kept for a verdict
       count toward an internal entry's wait, which a walk could otherwise
       restart without end.
     - ``test_gap_lane_rate.test_lane1_rate_during_bias_walks`` (both
       builds), which gives 0.71 when internal entries and verdicts take the
       slot whenever they want it, and the lane 1 slot checker's
       ``internal_forced_after_wait``, ``internal_forced_closes_lane``,
       ``internal_wait_bounded``, ``internal_share``, ``verdict_share`` and
       ``walk_hold_bounded`` in every top-level and tracker bench run.
   * - G6
     - More than four waiting snoop requests for one set of targets refuse
       the engine's request port, so a silent host 1 holds up host 0's
       snoops.
     - High
     - Each engine request queue holds a host's whole snoop cap.
     - ``test_gap_isolation.test_engine_queue_beyond_four`` (2H), in which
       host 1 has no free tag and eight requests of each of its sets of
       targets wait in the engine while host 0's snoops issue. With queues of
       four it fails. ``test_gap_isolation.test_silent_host_leaves_other_snoops``
       (2H) covers the same case while the requests wait in the tracker.
   * - G7
     - The tracker's mirror of the per-host snoop cap leaves out the
       engine's ``INV_SET`` slots, so a snoop can wait behind a set
       invalidation.
     - Medium
     - The tracker keeps four slots of each host's share for ``INV_SET``,
       one for each set invalidation that can be live, so a host holds at
       most 28 ``INV`` in 2H and 60 in 1H.
     - ``test_gap_isolation.test_set_invalidation_with_cap_nearly_full``
       (both builds), which fails when the tracker keeps all of a host's
       slots for ``INV``, and the tracker checker assertion
       ``snoop_slot_left_for_setinv`` in every top-level and tracker bench
       run.
   * - G8
     - A ``QUARANTINE`` value above the quarantine table's depth releases the
       oldest quarantined tag early, and its late response is logged as an
       unknown tag.
     - Medium
     - The register is clamped to the depth (32 per host in 2H, 64 in 1H) and
       reads back clamped.
     - ``test_gap_registers.test_quarantine_clamped_to_depth`` and
       ``test_quarantine_late_response_after_clamp`` (both builds).
   * - G9
     - A table event counted in the same cycle as an ``EVENT_CLEAR`` write is
       lost.
     - Low
     - The clear applies first and the event of that cycle is counted after
       it.
     - ``test_gap_registers.test_event_in_clear_cycle`` (both builds).
   * - G10
     - Set invalidations run one at a time, each waiting for a silent host's
       timeout, so with six sets hit by uncorrectable errors the later reads
       are answered after 5,210 and 6,232 cycles, past the response bound of
       4,256.
     - Medium
     - The engine keeps one set invalidation context per lock entry of the
       filter, named by an ``id`` in the request and returned with done, so
       the ``INV_SET`` of all four locked sets are out at once. The tracker
       keeps four slots per host for them (28 ``INV`` per host in 2H, 60 in
       1H), which replaces the single slot of G7. The reads now take 1,109
       to 2,138 cycles.
     - ``test_gap_set_invalidation.test_silent_set_invalidations_within_bound``
       (2H, full and 64-tracker size), and the unit tests
       ``test_set_invalidations_side_by_side`` of the engine and the filter.
   * - G11
     - A reuse waits in its Req or RwD FIFO while its path is held (the lane
       at its quota or the tracker full), and the request holding its tag is
       answered meanwhile. The tag check, made as the message left the FIFO,
       found the tag free, so the reuse was allocated and answered and no
       reuse was logged. The acceptance tests at 64 entries saw it with the
       first response 59 cycles after the reuse's handshake.
     - Medium
     - The tag bitmap is looked up and set at the inbound handshake, and the
       verdict travels with the message through its FIFO.
     - ``test_bad_input.test_reuse_waiting_in_ingress`` (1H).
   * - G12
     - Requests and writebacks of a host shared the 16 credits of its RwD
       channel. Atomics waiting on the lock of a flipping page filled the
       lane's quota, and those behind them in the RwD input FIFO held every
       credit, so the host could not send its ``WR_EVICT`` of a line of that
       page. The host must not answer the flip's ``INV`` of the line ahead of
       the ``WR_EVICT``, so the snoop timed out and the line was written with
       poison while its writeback was lost. The 2H page bias tests at 64
       entries saw it in random traffic.
     - High
     - Req and RwD return writeback credits (``EVICT``, ``WR_EVICT``) apart
       from request credits, 16 of each class, each class with its own input
       FIFO, so a writeback never waits for a credit behind requests.
     - ``test_page_bias.test_writeback_behind_own_waiters`` (1H and 2H, full
       and 64-tracker size).
   * - G13
     - The write-back of a bad table read took its DPA from the current
       ``BIAS_BASE``, so a table move while it waited wrote the new table.
       It waited for the flip sequencer to be idle, so steady flipping held
       it and its fill buffer without bound.
     - High
     - Write-backs wait in a queue of their own with the DPA their read used,
       one at a time, ahead of the next flip's table write but never between
       a flip's write and its end, so each waits for at most 15 other table
       writes. Reads of a DPA with a write-back pending wait for its
       response. A flip of a page of the line after the read keeps its byte.
     - ``test_gap_table`` (four tests, both builds), the bias bench's
       ``rewrite_after_table_move``, ``read_held_behind_rewrite``,
       ``rewrite_during_flip_drain``, ``rewrite_after_flip_of_its_line`` and
       ``flip_after_rewrite_of_its_line``, and the bias checker's
       ``read_after_rewrite``, whose cover of a held read is hit.
   * - G14
     - A request sent in the cycle after the response of its tag was dropped
       as a reuse and logged, and never answered, because the tag's release
       passed a register in egress and another in ingress before the lookup
       took it as free. A ``WR`` sent that way was lost.
     - High
     - The lookup also counts the release arriving from egress as free, and
       a tag taken in that cycle is kept from the registered release by a
       register of its own.
     - ``test_tag_turnaround`` (both builds, each host, both channels after
       both response types, with the two-cycle case as control) and the
       ingress tag checker in every top-level run.
   * - G15
     - A ``WR_EVICT`` merged into an entry that waits for its pass, from the
       line's only owner, was judged stale once an uncorrectable error in
       the set had it invalidated and emptied, so one well-behaved host
       lost its data to one filter error. Under two live ``INV_SET`` a
       writeback from a host that did not own the line replaced the owner's
       merged data. Found by reading, a second place landing in the cycle of
       its target's pass was judged by no pass, two stale places at one pass
       logged one entry, and a target could go on before a second place's
       data had landed. With one data slot, the owner's writeback and
       another host's, both merged after a set error had refused the
       target's pass while every lock entry was taken, were judged at one
       later refusal, and the data that landed last stood.
     - High
     - Every merged writeback is judged exactly once, at its check, at the
       target's pass or at the target's locked-set refusal. A writeback
       whose host has not yet answered its set's ``INV_SET`` when the set's
       record is lost is judged under set invalidation, where the first kept
       writeback stands. Each stale place is logged. The target holds its
       memory read and its steps until every merged writer's data has
       landed. A place that is not judged at its route while the other
       place's data is in the slot waits in its writer's own entry until it
       is judged, and a kept one is written to memory by that entry before
       the target reads the line. The rules are in the Writebacks section of
       the specification.
     - ``test_gap_writeback`` (both builds), among them
       ``test_second_place_at_quiet_pass`` and
       ``test_rogue_second_at_owner_pass`` (2H), which show the checker's
       covers ``second_merge_at_quiet_pass`` and
       ``quiet_target_held_to_landing`` fired, ``test_gap_coherence``, and the
       tracker checker's ``merge_judged_once``, ``merge_judged_before_retire``,
       ``merge_landed_before_step``, ``merge_beside_pass_snooped``,
       ``park_no_step_while_waiting`` and ``park_no_retire_while_parked`` in
       every top-level run.
   * - G16
     - A host whose ``INV`` or ``INV_SET`` had timed out and whose tag
       stayed quarantined was granted the line exclusive again, and its
       later ``WR_EVICT`` of the modified line was discarded as stale, so
       its data was lost without an error.
     - High
     - A filter pass that grants host h a line exclusive ends the writeback
       match of h's quarantine entries for that line, and for the whole set
       of an ``INV_SET`` entry. The tag stays quarantined, so a late answer
       is still discarded. The rule and what it leaves uncaught are in the
       Writebacks and Timeouts and quarantine sections of the
       specification.
     - ``test_regrant_writeback`` (three tests, both builds),
       ``test_snoop.test_silent_snoop_poisons_waiter``,
       ``test_snoop_engine.test_grant_after_timeout``, the engine checker's
       ``timed_out_line_quarantined`` and ``regranted_line_passes``, the
       message model (Protocol models), which loses the writeback with its
       ``GRANT_ENDS_QUARANTINE`` switch cleared, and
       ``test_protocol_cases.test_grant_after_set_timeout``.
   * - G17
     - A host that stopped answering snoops lost a tag to every timeout.
       After 256 timeouts every tag was quarantined or retired, and without
       containment every later request that had to snoop that host waited
       with no bound.
     - High
     - While a host has no free tag and no snoop outstanding, a snoop to it
       takes its slot without a tag, is never sent and times out within 128
       cycles, with the outcome of a timeout logged with tag 0. Nothing is
       quarantined or released by it. A late response or containment gives
       the host tags again. The rule is in the Timeouts and quarantine
       section of the specification.
     - ``test_gap_snoop_tags`` (both builds), which failed before the fix,
       ``test_snoop_engine.test_tag_retirement``, and the engine checker's
       ``tagless_within_bound``, ``tagless_times_out``,
       ``tagless_slot_not_issued`` and ``tagless_slot_not_sent`` with the
       tag table recount of ``ak_snoop_host_tags_chk``.
   * - G18
     - The tracker links a lock or fill waiter only at its verdict, so it
       keeps same-line order only if the bias unit answers every later
       lookup of a page that has waiters with the list that holds them. No
       document stated that, and nothing checked it.
     - Low
     - The rule is stated in the Bias section of the specification and in
       the interface notes of the bias unit, with the case of a locked page
       that its fill buffer still holds.
     - ``ak_bias_waiter_chk`` in ``test_bias`` and every top-level run, with
       its covers of a second lookup of a waiting page hit in ``test_bias``
       and ``test_page_bias``.
   * - G19
     - A lane entry's fields are written in the cycle after its allocation
       and an internal entry's a cycle later again. Nothing stated that no
       read by entry number comes earlier.
     - Low
     - ``ak_tracker_fields_chk`` asserts it for every read of the tracker by
       entry number and for the line CAM's compare.
     - The checker in ``test_tracker`` and every top-level run, with its
       covers of lane 1's offer taken twice in a row hit in
       ``test_page_bias``.
   * - G20
     - About 120 register blocks had no reset, among them registers whose
       value reached a select, and the synthesis log warned that the
       netlist could hold an unknown value in the tracker's
       ``merge_rejected_q`` after power-up, where a select of two equal arms
       came from registers without reset (the atomic unit's ``done_q`` among
       them).
     - Medium
     - Every register whose value can reach a valid, a state register, a
       select, an enable, a counter or a RAM write is reset, FIFO output
       rings included. Only data words qualified by a reset valid, and RAM
       contents, go without. The list is in the implementation notes
       (Reset).
     - ``test_reset_idle.test_random_start_idle`` (both builds), which starts
       every register from a random value and checks the ports, the
       registers and the idle state up to a first read and write. It cannot
       see an unknown select of equal arms (Known issues).
   * - G21
     - With ``INT_RESERVE`` at 0, or a lane's ``QUOTA_MIN`` above what the
       reserves leave, no internal entry could be allocated, so a flip that
       had to invalidate a held line, or a victim recall, waited for ever
       behind requests that held every entry and waited on it.
     - High
     - ``INT_RESERVE`` reads 1 after a write of 0, and an internal entry
       within ``INT_RESERVE`` takes an entry that the lanes leave free for
       it even where a lane lacks it for its minimum. The same settings
       held a lane off for good, so a lane that holds no entry may now take
       one that the other lane lacks for its minimum, and ``QUOTA_MAX``
       reads 1 after a write of 0. The rules are in the Ordering section of
       the specification, and the bound of a lane held to few entries under
       Response bound.
     - ``test_gap_reserve`` (six tests, both builds, at full size and 64
       trackers), whose flip and recall tests failed before the change, the
       register checker's ``assert_reserve_in_range`` and
       ``assert_quota_max_nonzero``, and the tracker checker's
       ``internal_in_reserve_or_beside_minimums``.
   * - G22
     - Event 2 counted every atomic issued to the atomic unit, also those
       whose line was poisoned, which execute nothing.
     - Low
     - Event 2 counts the atomic unit's completions that return no poison,
       for host and accelerator atomics alike.
     - ``test_gap_events`` (three tests, both builds), which failed before
       the change, against the reference model's count of executed atomics.
   * - G23
     - ``INT_RESERVE`` held any value up to 511, but internal work never
       holds more than ``TRACKERS`` / 16 entries. The lanes still left the
       whole reserve free, so from ``TRACKERS`` less the writeback reserves
       on (224 in 1H and 192 in 2H at full size) no request of either lane
       was ever allocated. At 64 entries the reset value 8 already kept four
       entries that nothing could use.
     - High
     - ``INT_RESERVE`` holds 1 to the internal pool. A larger write is
       clamped to the pool and reads back clamped, and below 128 entries the
       reset value is the pool. The rule is in the Ordering section and
       under the Resources table of the specification.
     - ``test_gap_reserve`` (three new tests, both builds, at full size and
       64 trackers) and ``test_gap_quota_corners`` (50 corners of the five
       quota and reserve registers with both lanes loaded, 24 of which failed
       before the change), the read-back test, and the register checker's
       ``assert_reserve_in_range``.
