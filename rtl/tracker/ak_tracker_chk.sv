// Assertions on the tracker handshakes, chains, queues, free list and coherence steps.
module ak_tracker_chk
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter  int unsigned TRACKERS          = 256,
    parameter  int unsigned HOSTS             = NumHosts,
    parameter  int unsigned WRITEBACK_RESERVE = 32,
    parameter  int unsigned PARK_COUNT_WIDTH  = 5,
    localparam int unsigned IndexWidth        = $clog2(TRACKERS),
    localparam int unsigned CountWidth        = EntryWidth + 1,
    localparam int unsigned BiasLists         = BiasFillBuffers + BiasLocks
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,    // quota and reserve fields only
    /* verilator lint_on UNUSEDSIGNAL */

    // ALLOCATION
    input logic       [  NumLanes-1:0]                 lane_valid,
    input logic       [  NumLanes-1:0]                 lane_ready,
    input logic       [  NumLanes-1:0]                 lane_ready_writeback,
    input alloc_req_t [  NumLanes-1:0]                 lane_req,
    input logic       [  NumLanes-1:0]                 alloc_fire,
    input logic                                        recall_take,
    input logic       [  NumLanes-1:0]                 offer_valid,
    input logic       [  NumLanes-1:0][EntryWidth-1:0] offer_entry,
    input logic       [  NumLanes-1:0][CountWidth-1:0] lane_count,
    input logic       [  NumLanes-1:0][CountWidth-1:0] writeback_count,
    input logic       [CountWidth-1:0]                 internal_count,
    input logic       [CountWidth-1:0]                 free_count,

    // ENTRIES AND CHAINS
    input logic [      TRACKERS-1:0]                 entry_valid,
    input logic [      TRACKERS-1:0]                 entry_head,
    input logic [      TRACKERS-1:0]                 entry_solo,
    input logic [      TRACKERS-1:0]                 entry_next_valid,
    input logic [      TRACKERS-1:0][EntryWidth-1:0] entry_next,
    input logic [      NumLanes-1:0][  TRACKERS-1:0] cam_match,
    input logic [      NumLanes-1:0]                 cam_stage_valid,
    input logic [      NumLanes-1:0]                 link_valid,
    input logic [      NumLanes-1:0]                 link_head,
    input logic [      NumLanes-1:0][EntryWidth-1:0] link_prev,
    input logic [NumRetirePorts-1:0]                 retire_valid,
    input logic [NumRetirePorts-1:0][EntryWidth-1:0] retire_entry,
    input logic [NumRetirePorts-1:0]                 wake_valid,
    input logic [NumRetirePorts-1:0][EntryWidth-1:0] wake_entry,

    // COHERENCE STATE
    input logic [TRACKERS-1:0] entry_pass_wait,
    input logic [TRACKERS-1:0] entry_passed,
    input logic [TRACKERS-1:0] entry_snoop_wait,
    input logic [TRACKERS-1:0] entry_merge_wait,
    input logic [TRACKERS-1:0] entry_dirty,

    // WRITEBACK MERGES
    input logic [     TRACKERS-1:0][           1:0] entry_merge_pending,
    input logic [NumMergePorts-1:0]                 merge_done_valid,
    input logic [NumMergePorts-1:0][EntryWidth-1:0] merge_done_entry,
    input logic [     NumLanes-1:0]                 merge_staged,
    input logic [     NumLanes-1:0][EntryWidth-1:0] merge_staged_target,
    input logic [     NumLanes-1:0]                 merge_staged_second,
    input logic [     TRACKERS-1:0]                 merge_first_taken,
    input logic [     TRACKERS-1:0]                 merge_second_taken,
    input logic [     TRACKERS-1:0]                 merge_first_judge,
    input logic [     TRACKERS-1:0]                 merge_second_judge,

    // PARKED WRITEBACKS
    input logic [TRACKERS-1:0]                 entry_park_wait,
    input logic [TRACKERS-1:0]                 entry_parked,
    input logic [TRACKERS-1:0]                 first_parked,
    input logic [TRACKERS-1:0]                 second_parked,
    input logic                                park_event_valid,
    input logic [EntryWidth-1:0]               park_event_entry,
    input logic                                park_event_release,
    input logic [TRACKERS-1:0]                 release_kept,
    input logic [NumLanes-1:0][PARK_COUNT_WIDTH-1:0] park_count,

    // QUEUES
    input logic [NumPushPorts-1:0]                 push_valid,
    input logic [NumPushPorts-1:0][EntryWidth-1:0] push_entry,
    input logic [   NumQueues-1:0][CountWidth-1:0] queue_count,
    input logic [   NumQueues-1:0]                 queue_pop,
    input logic [   NumQueues-1:0][EntryWidth-1:0] queue_head,

    input logic [NumCohPushPorts-1:0]                 coh_push_valid,
    input logic [NumCohPushPorts-1:0][EntryWidth-1:0] coh_push_entry,
    input logic [   NumCohQueues-1:0][CountWidth-1:0] coh_queue_count,
    input logic [   NumCohQueues-1:0]                 coh_queue_pop,
    input logic [   NumCohQueues-1:0][EntryWidth-1:0] coh_queue_head,

    // COMPLETIONS
    input logic [NumMemChannels-1:0] read_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] read_done_entry,
    input logic [NumMemChannels-1:0] write_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] write_done_entry,
    input logic amo_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [EntryWidth-1:0] amo_done_entry,  // upper bits zero below 256 entries
    /* verilator lint_on UNUSEDSIGNAL */

    // FILTER AND SNOOP ENGINE
    input logic         [      FilterBanks-1:0] pass_valid,
    input logic         [      FilterBanks-1:0] pass_ready,
    input filter_pass_t [      FilterBanks-1:0] pass,
    input logic         [FilterResultPorts-1:0] result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input filter_result_t [FilterResultPorts-1:0] result,  // entry, status and snoops only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       snoop_valid,
    input logic       snoop_ready,
    input snoop_req_t snoop_req,
    input logic       done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input snoop_done_t done,  // entry only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  land_valid,
    input logic                  land_ready,
    input logic [EntryWidth-1:0] land_entry,

    // OUTPUT HANDSHAKES
    input logic [NumMemChannels-1:0]                    read_valid,
    input logic [NumMemChannels-1:0]                    read_ready,
    input logic [NumMemChannels-1:0][   EntryWidth-1:0] read_entry,
    input logic [NumMemChannels-1:0][LineAddrWidth-1:0] read_line,
    input logic [NumMemChannels-1:0]                    write_valid,
    input logic [NumMemChannels-1:0]                    write_ready,
    input logic [NumMemChannels-1:0][   EntryWidth-1:0] write_entry,
    input logic [NumMemChannels-1:0][LineAddrWidth-1:0] write_line,
    input logic [NumMemChannels-1:0]                    write_poison,

    input logic       amo_valid,
    input logic       amo_ready,
    input amo_issue_t amo_issue,
    input logic       forward_valid,

    input logic [NumLanes-1:0] response_valid,
    input logic [NumLanes-1:0] response_ready,
    input rsp_t [NumLanes-1:0] response,

    input logic        elog_valid,
    input logic        elog_ready,
    input elog_entry_t elog_entry,

    // BIAS
    input logic       [NumLanes-1:0] bias_lookup_valid,
    input logic       [NumLanes-1:0] bias_lookup_ready,
    input logic       [NumLanes-1:0] bias_cacheable_ready,
    input logic       [NumLanes-1:0] bias_lookup_cacheable,
    input logic       [NumLanes-1:0] bias_lane_ready,
    input logic                      slot_hold,
    input logic                      internal_due,
    input logic       [NumLanes-1:0] stage_wait,
    input alloc_req_t [TRACKERS-1:0] entry_req,
    input logic       [TRACKERS-1:0] entry_linked,

    input logic [BiasLists-1:0][CountWidth-1:0] list_count,
    input logic [BiasLists-1:0][EntryWidth-1:0] list_head,
    input logic [BiasFillBuffers-1:0]           fill_release,
    input logic [      BiasLocks-1:0]           lock_release,
    input logic                                 resolve_valid,
    input logic                                 resolve_on_lock,
    input logic [  BiasFillWidth-1:0]           resolve_fill,
    input logic [  BiasLockWidth-1:0]           resolve_lock,
    input logic                                 release_link,
    input logic [     EntryWidth-1:0]           release_entry,

    input logic                drain_valid,
    input logic                drain_ready,
    input logic                drain_done,
    input logic                drain_active,
    input logic [TRACKERS-1:0] drain_member,

    input logic                       internal_take,
    input logic                       victim_take,
    input logic                       probe_ready,
    input logic                       inv_ready,
    input logic [ProbeCountWidth-1:0] probe_count,
    input logic                       probe_done_valid,

    input logic idle
);

  logic [NumLanes-1:0] link_prev_retiring;
  logic [NumLanes-1:0] writeback_valid;
  logic [NumLanes-1:0] request_valid;
  logic [NumLanes-1:0] request_fire;
  logic [NumLanes-1:0] writeback_fire;
  logic [NumLanes-1:0] lane_fire;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      link_prev_retiring[lane] = 1'b0;
      for (int port = 0; port < NumRetirePorts; port++) begin
        if (retire_valid[port] && retire_entry[port] == link_prev[lane]) begin
          link_prev_retiring[lane] = 1'b1;
        end
      end
      writeback_valid[lane] = lane_valid[lane] && is_writeback(lane_req[lane].op);
      request_valid[lane]   = lane_valid[lane] && !is_writeback(lane_req[lane].op);
      request_fire[lane]    = request_valid[lane] && lane_ready[lane];
      writeback_fire[lane]  = writeback_valid[lane] && lane_ready_writeback[lane];
      lane_fire[lane]       = request_fire[lane] || writeback_fire[lane];
    end
  end

  // The tracker registers quota and reserve and compares them with
  // registered flags, so a register write reaches allocation two cycles
  // late. The checks use the settings of two cycles before.
  logic [  NumLanes-1:0][CountWidth-1:0] quota_held_q;
  logic [  NumLanes-1:0][CountWidth-1:0] min_held_q;
  logic [CountWidth-1:0]                 reserve_held_q;
  logic [  NumLanes-1:0][CountWidth-1:0] quota_seen_q;
  logic [  NumLanes-1:0][CountWidth-1:0] cfg_seen_min_q;
  logic [CountWidth-1:0]                 reserve_seen_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      quota_held_q[lane]   <= CountWidth'(cfg.quota_max[lane]);
      min_held_q[lane]     <= CountWidth'(cfg.quota_min[lane]);
      quota_seen_q[lane]   <= quota_held_q[lane];
      cfg_seen_min_q[lane] <= min_held_q[lane];
    end
    reserve_held_q <= CountWidth'(cfg.internal_reserve);
    reserve_seen_q <= reserve_held_q;
  end

  // RESERVES
  // Requests of one cycle together never dip into the unused part of the
  // internal reserve or of a writeback reserve. Internal entries never dip
  // into the writeback reserves, take what a lane lacks to reach its
  // QUOTA_MIN only from the unused internal reserve, and stay within their
  // own limit.
  localparam int unsigned SumWidth = CountWidth + 3;

  logic [SumWidth-1:0] held_back;
  logic [SumWidth-1:0] internal_unused;
  logic [SumWidth-1:0] lacking;
  logic [SumWidth-1:0] taken;

  always_comb begin
    held_back = '0;
    lacking   = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane < HOSTS) begin
        held_back = held_back + SumWidth'(WRITEBACK_RESERVE) - SumWidth'(writeback_count[lane]);
      end
      if (lane_count[lane] < cfg_seen_min_q[lane]) begin
        lacking = lacking + SumWidth'(cfg_seen_min_q[lane]) - SumWidth'(lane_count[lane]);
      end
    end
    internal_unused = '0;
    if (internal_count < reserve_seen_q) begin
      internal_unused = SumWidth'(reserve_seen_q) - SumWidth'(internal_count);
    end
    taken = SumWidth'(request_fire[0]) + SumWidth'(request_fire[1]);
  end

  reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_fire != '0 |-> SumWidth'(free_count) >= held_back + internal_unused + taken);

  internal_in_reserve_or_beside_minimums :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_take |-> internal_count < CountWidth'(internal_entries(TRACKERS)) &&
      ((internal_count < reserve_seen_q &&
        SumWidth'(free_count) >= held_back + internal_unused + taken) ||
       SumWidth'(free_count) >= held_back + lacking + taken + 1'b1));

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_reserve
    if (lane < HOSTS) begin : g_host
      writeback_reserve_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          writeback_fire[lane] |-> writeback_count[lane] < CountWidth'(WRITEBACK_RESERVE));
    end else begin : g_accelerator
      no_accelerator_writeback :
      assert property (@(posedge clk) disable iff (!rst_n) !lane_ready_writeback[lane]);
    end
  end

  // LANE FAIRNESS
  // A lane that could take an entry but sees the other lane take it instead
  // wins the next such contest.
  logic [NumLanes-1:0] passed_over;
  logic [NumLanes-1:0] passed_over_q;

  // A lane held by the bias unit or by a waiter link leaves its turn unused,
  // and the turn then passes on, as it does for a lane with no request.
  logic [NumLanes-1:0] lane_held;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_held[lane] = !bias_lane_ready[lane] ||
          (lane == NumLanes - 1 && (slot_hold || internal_due));
    end
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      passed_over[lane] = request_valid[lane] && !lane_ready[lane] && offer_valid[lane] &&
          !recall_take && !lane_held[lane] && lane_count[lane] < quota_seen_q[lane] &&
          SumWidth'(free_count) > held_back + internal_unused + lacking &&
          request_fire[1-lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_over_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (request_fire[lane] || lane_held[lane]) begin
          passed_over_q[lane] <= 1'b0;
        end else if (passed_over[lane]) begin
          passed_over_q[lane] <= 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_fair
    lanes_alternate :
    assert property (@(posedge clk) disable iff (!rst_n)
        passed_over[lane] |-> !passed_over_q[lane]);
  end

  // LANE PROTOCOL
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    lane_holds_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[lane] && !lane_fire[lane] |=>
        lane_valid[lane] && $stable(
        lane_req[lane]
    ));

    offered_entry_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        offer_valid[lane] |-> !entry_valid[IndexWidth'(offer_entry[lane])]);

    quota_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        request_fire[lane] |-> lane_count[lane] < quota_seen_q[lane]);

    host_operations_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[lane] |->
        lane_req[lane].op inside {TrkRd, TrkRdShared, TrkRdExcl, TrkEvict, TrkWr, TrkWrEvict,
                                  TrkAtomic});

    one_tail_per_line :
    assert property (@(posedge clk) disable iff (!rst_n) cam_stage_valid[lane] |-> $onehot0(
        cam_match[lane]
    ));

    link_behind_living_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_valid[lane] && !link_head[lane] |->
        entry_valid[IndexWidth'(link_prev[lane])] && !link_prev_retiring[lane]);
  end

  recall_on_lane_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_take |-> alloc_fire[NumLanes-1] && !lane_valid[NumLanes-1]);

  distinct_offers :
  assert property (@(posedge clk) disable iff (!rst_n)
      &offer_valid |-> offer_entry[0] != offer_entry[1]);

  free_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= CountWidth'(TRACKERS));

  idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle == (entry_valid == '0));

  // RETIREMENT AND WAKE-UP
  logic [NumRetirePorts-1:0] retire_woken;

  always_comb begin
    for (int port = 0; port < NumRetirePorts; port++) begin
      retire_woken[port] = 1'b0;
      for (int waker = 0; waker < NumRetirePorts; waker++) begin
        if (wake_valid[waker] && wake_entry[waker] == retire_entry[port]) begin
          retire_woken[port] = 1'b1;
        end
      end
    end
  end

  // Successor of each retiring entry, one cycle later
  logic [NumRetirePorts-1:0]                 wake_due_q;
  logic [NumRetirePorts-1:0][EntryWidth-1:0] wake_expected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_due_q <= '0;
    end else begin
      for (int port = 0; port < NumRetirePorts; port++) begin
        wake_due_q[port] <= retire_valid[port] && entry_next_valid[IndexWidth'(retire_entry[port])];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NumRetirePorts; port++) begin
      wake_expected_q[port] <= entry_next[IndexWidth'(retire_entry[port])];
    end
  end

  for (genvar port = 0; port < NumRetirePorts; port++) begin : g_retire
    // The cascade retires an entry in the cycle it is woken.
    retire_only_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_valid[port] |->
        entry_valid[IndexWidth'(retire_entry[port])] &&
        (entry_head[IndexWidth'(retire_entry[port])] ||
         (port == CascadePort && retire_woken[port])));

    // Nothing that still waits on the filter or a snoop may leave.
    retire_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_valid[port] |->
        !entry_pass_wait[IndexWidth'(retire_entry[port])] &&
        !entry_snoop_wait[IndexWidth'(retire_entry[port])] &&
        !entry_merge_wait[IndexWidth'(retire_entry[port])]);

    // A wake names the successor of the entry that retired on the same port
    // one cycle earlier, so a cascade retirement always follows its predecessor.
    wake_after_retire :
    assert property (@(posedge clk) disable iff (!rst_n)
        wake_valid[port] == wake_due_q[port] &&
        (!wake_valid[port] || wake_entry[port] == wake_expected_q[port]));

    wake_only_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        wake_valid[port] |->
        entry_valid[IndexWidth'(wake_entry[port])] && !entry_head[IndexWidth'(wake_entry[port])]);

    for (genvar other = port + 1; other < NumRetirePorts; other++) begin : g_other
      retire_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          retire_valid[port] && retire_valid[other] |-> retire_entry[port] != retire_entry[other]);
    end
  end

  // DIRTY SLOTS
  // A slot that holds a landed line, or a timed-out snoop's poison, reaches
  // memory before its owner retires.
  logic [TRACKERS-1:0] written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (alloc_fire[lane]) begin
          written_q[IndexWidth'(offer_entry[lane])] <= 1'b0;
        end
      end
      for (int channel = 0; channel < NumMemChannels; channel++) begin
        if (write_done_valid[channel]) begin
          written_q[IndexWidth'(write_done_entry[channel])] <= 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < NumRetirePorts; port++) begin : g_dirty
    dirty_written_before_retire :
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_valid[port] && entry_dirty[IndexWidth'(retire_entry[port])] |->
        written_q[IndexWidth'(retire_entry[port])]);
  end

  // QUEUES
  // The queues write the link of a tail that leaves in the same cycle, which
  // is only safe while an entry sits in one queue of a group at a time.
  logic [TRACKERS-1:0] queued_q;
  logic [TRACKERS-1:0] coh_queued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q     <= '0;
      coh_queued_q <= '0;
    end else begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        if (queue_pop[queue]) begin
          queued_q[IndexWidth'(queue_head[queue])] <= 1'b0;
        end
      end
      for (int port = 0; port < NumPushPorts; port++) begin
        if (push_valid[port]) begin
          queued_q[IndexWidth'(push_entry[port])] <= 1'b1;
        end
      end
      for (int queue = 0; queue < NumCohQueues; queue++) begin
        if (coh_queue_pop[queue]) begin
          coh_queued_q[IndexWidth'(coh_queue_head[queue])] <= 1'b0;
        end
      end
      for (int port = 0; port < NumCohPushPorts; port++) begin
        if (coh_push_valid[port]) begin
          coh_queued_q[IndexWidth'(coh_push_entry[port])] <= 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < NumPushPorts; port++) begin : g_push
    push_valid_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid[port] |-> entry_valid[IndexWidth'(push_entry[port])]);

    push_not_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid[port] |-> !queued_q[IndexWidth'(push_entry[port])]);

    for (genvar other = port + 1; other < NumPushPorts; other++) begin : g_other
      push_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          push_valid[port] && push_valid[other] |-> push_entry[port] != push_entry[other]);
    end
  end

  for (genvar port = 0; port < NumCohPushPorts; port++) begin : g_coh_push
    coh_push_valid_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        coh_push_valid[port] |-> entry_valid[IndexWidth'(coh_push_entry[port])]);

    coh_push_not_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        coh_push_valid[port] |-> !coh_queued_q[IndexWidth'(coh_push_entry[port])]);

    for (genvar other = port + 1; other < NumCohPushPorts; other++) begin : g_other
      coh_push_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          coh_push_valid[port] && coh_push_valid[other] |->
          coh_push_entry[port] != coh_push_entry[other]);
    end
  end

  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_queue
    queue_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_count[queue] <= CountWidth'(TRACKERS));
  end

  for (genvar queue = 0; queue < NumCohQueues; queue++) begin : g_coh_queue
    coh_queue_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        coh_queue_count[queue] <= CountWidth'(TRACKERS));
  end

  // COMPLETIONS
  for (genvar channel = 0; channel < NumMemChannels; channel++) begin : g_completion
    read_done_for_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_done_valid[channel] |-> entry_valid[IndexWidth'(read_done_entry[channel])]);

    write_done_for_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_done_valid[channel] |-> entry_valid[IndexWidth'(write_done_entry[channel])]);
  end

  amo_done_for_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_done_valid |-> entry_valid[IndexWidth'(amo_done_entry)]);

  // FILTER PASSES
  for (genvar bank = 0; bank < FilterBanks; bank++) begin : g_pass
    pass_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_valid[bank] && !pass_ready[bank] |=> pass_valid[bank] && $stable(
        pass[bank]
    ));

    pass_in_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_valid[bank] |-> pass[bank].line[FilterBankWidth-1:0] == FilterBankWidth'(bank));
  end

  for (genvar port = 0; port < FilterResultPorts; port++) begin : g_result
    result_for_waiting_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[port] |->
        entry_valid[IndexWidth'(result[port].entry)] &&
        entry_pass_wait[IndexWidth'(result[port].entry)]);
  end

  // SNOOPS
  snoop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_valid && !snoop_ready |=> snoop_valid && $stable(
      snoop_req
  ));

  snoop_for_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_valid |-> entry_snoop_wait[IndexWidth'(snoop_req.entry)] && snoop_req.hosts != '0);

  done_for_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> entry_snoop_wait[IndexWidth'(done.entry)]);

  landing_for_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid && land_ready |-> entry_snoop_wait[IndexWidth'(land_entry)]);

  // OUTPUT HANDSHAKES
  for (genvar channel = 0; channel < NumMemChannels; channel++) begin : g_command
    read_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[channel] && !read_ready[channel] |=>
        read_valid[channel] && $stable(
        read_entry[channel]
    ) && $stable(
        read_line[channel]
    ));

    write_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[channel] && !write_ready[channel] |=>
        write_valid[channel] && $stable(
        write_entry[channel]
    ) && $stable(
        write_line[channel]
    ) && $stable(
        write_poison[channel]
    ));

    read_on_own_channel :
    assert property (@(posedge clk) disable iff (!rst_n) read_valid[channel] |-> channel_of(
        read_line[channel]
    ) == channel[0]);

    write_on_own_channel :
    assert property (@(posedge clk) disable iff (!rst_n) write_valid[channel] |-> channel_of(
        write_line[channel]
    ) == channel[0]);

    // A landed line is never overwritten by memory data.
    read_not_over_landing :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[channel] |-> entry_passed[IndexWidth'(read_entry[channel])] &&
        !entry_dirty[IndexWidth'(read_entry[channel])]);

    // The device never writes a line a host may still write.
    write_after_snoop :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[channel] |->
        !entry_snoop_wait[IndexWidth'(write_entry[channel])] &&
        !entry_merge_wait[IndexWidth'(write_entry[channel])]);
  end

  amo_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_valid && !amo_ready |=> amo_valid && $stable(
      amo_issue
  ));

  amo_after_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_valid && !amo_issue.forward |->
      entry_passed[IndexWidth'(amo_issue.entry)] &&
      !entry_snoop_wait[IndexWidth'(amo_issue.entry)] &&
      !entry_merge_wait[IndexWidth'(amo_issue.entry)]);

  // A claimed successor goes out on the cycle after the pipeline advances.
  forward_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_valid && amo_ready |=> amo_valid && amo_issue.forward);

  forward_not_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_valid && amo_issue.forward |-> !entry_head[IndexWidth'(amo_issue.entry)]);

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_response
    response_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        response_valid[lane] && !response_ready[lane] |=>
        response_valid[lane] && $stable(
        response[lane]
    ));

    response_routed :
    assert property (@(posedge clk) disable iff (!rst_n)
        response_valid[lane] |-> (response[lane].source == SrcHost0) == (lane == 0));

    response_for_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        response_valid[lane] |-> entry_valid[IndexWidth'(response[lane].entry)]);

    response_after_snoop :
    assert property (@(posedge clk) disable iff (!rst_n)
        response_valid[lane] |->
        entry_solo[IndexWidth'(response[lane].entry)] ||
        (entry_passed[IndexWidth'(response[lane].entry)] &&
         !entry_snoop_wait[IndexWidth'(response[lane].entry)] &&
         !entry_merge_wait[IndexWidth'(response[lane].entry)]));

    poisoned_line_not_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        response_valid[lane] && response[lane].poison |-> response[lane].state == GrantI);
  end

  elog_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      elog_valid && !elog_ready |=> elog_valid && $stable(
      elog_entry
  ));

  // BIAS LOOKUPS
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_bias_lane
    lookup_while_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        bias_lookup_valid[lane] |->
        bias_lookup_ready[lane] && (bias_cacheable_ready[lane] || !bias_lookup_cacheable[lane]));

    lookup_on_allocation :
    assert property (@(posedge clk) disable iff (!rst_n)
        bias_lookup_valid[lane] |-> alloc_fire[lane] && !is_writeback(lane_req[lane].op));

    waiter_not_linked :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_wait[lane] |-> !link_valid[lane]);
  end

  verdict_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_hold |-> !alloc_fire[NumLanes-1] && !lane_ready[NumLanes-1] &&
      !lane_ready_writeback[NumLanes-1]);

  // WAITER LISTS
  logic [CountWidth+$clog2(BiasLists)-1:0] waiters;

  always_comb begin
    waiters = '0;
    for (int list = 0; list < BiasLists; list++) begin
      waiters = waiters + (CountWidth + $clog2(BiasLists))'(list_count[list]);
    end
  end

  waiters_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiters <= (CountWidth + $clog2(BiasLists))'(TRACKERS));

  resolve_released_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve_valid |->
      (resolve_on_lock ? lock_release[resolve_lock] : fill_release[resolve_fill]) &&
      (resolve_on_lock ? list_count[BiasFillBuffers+int'(resolve_lock)] :
          list_count[resolve_fill]) != '0);

  resolve_unlinked_waiter :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve_valid |->
      entry_valid[IndexWidth'(list_head[resolve_on_lock ? BiasFillBuffers + int'(resolve_lock) :
          int'(resolve_fill)])] &&
      !entry_linked[IndexWidth'(list_head[resolve_on_lock ? BiasFillBuffers + int'(resolve_lock) :
          int'(resolve_fill)])]);

  release_unlinked_waiter :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_link |->
      entry_valid[IndexWidth'(release_entry)] && !entry_linked[IndexWidth'(release_entry)] &&
      !is_writeback(entry_req[IndexWidth'(release_entry)].op) &&
      !is_internal(entry_req[IndexWidth'(release_entry)].op));

  // DRAIN
  drain_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> drain_active ##1 !drain_done);

  drain_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && !drain_ready |=> drain_valid);

  drain_members_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (drain_member & ~entry_valid) == '0);

  // FLIP ENTRIES
  internal_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({victim_take, probe_ready, inv_ready}) &&
      internal_take == (victim_take || probe_ready || inv_ready));

  probe_answers_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) probe_count <= ProbeCountWidth'(ProbeSlots));

  probe_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) probe_done_valid |-> probe_count != '0);

  for (genvar port = 0; port < NumRetirePorts; port++) begin : g_flip_retire
    if (port != RetireQueuePort) begin : g_other_port
      flip_recall_on_retire_queue :
      assert property (@(posedge clk) disable iff (!rst_n)
          retire_valid[port] |->
          !is_internal(entry_req[IndexWidth'(retire_entry[port])].op));
    end
  end

  // EXCLUSIVE HOLDERS AND DEVICE WRITES
  // An entry's snoop is outstanding from the engine's handshake to its done.
  // While a snoop with an exclusive target is outstanding, a host may still
  // write its line back, so no memory write of that line may go out.
  logic [TRACKERS-1:0] snoop_out_q;
  logic [TRACKERS-1:0] excl_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_out_q <= '0;
      excl_out_q  <= '0;
    end else begin
      if (done_valid) begin
        snoop_out_q[IndexWidth'(done.entry)] <= 1'b0;
        excl_out_q[IndexWidth'(done.entry)]  <= 1'b0;
      end
      if (snoop_valid && snoop_ready) begin
        snoop_out_q[IndexWidth'(snoop_req.entry)] <= 1'b1;
        excl_out_q[IndexWidth'(snoop_req.entry)]  <= snoop_req.excl_hosts != '0;
      end
    end
  end

  // SNOOP CAP
  // Snoops held in the engine per host, counted from the handshakes. One slot
  // of each host's share stays free for every INV_SET that can be live.
  localparam int unsigned SnoopRequestCap = MaxSnoops / HOSTS - SetInvLive;
  localparam int unsigned SnoopHeldWidth = $clog2(MaxSnoops + 1);

  logic [TRACKERS-1:0][NumHosts-1:0]       snoop_targets_q;
  logic [NumHosts-1:0][SnoopHeldWidth-1:0] snoop_held_q;

  always_ff @(posedge clk) begin
    if (snoop_valid && snoop_ready) begin
      snoop_targets_q[IndexWidth'(snoop_req.entry)] <= snoop_req.hosts;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_held_q <= '0;
    end else begin
      for (int host = 0; host < NumHosts; host++) begin
        snoop_held_q[host] <= snoop_held_q[host] +
            SnoopHeldWidth'(snoop_valid && snoop_ready && snoop_req.hosts[host]) -
            SnoopHeldWidth'(done_valid && snoop_targets_q[IndexWidth'(done.entry)][host]);
      end
    end
  end

  function automatic logic line_held(logic [LineAddrWidth-1:0] line);
    logic held;
    held = 1'b0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (excl_out_q[entry] && entry_req[entry].line == line) begin
        held = 1'b1;
      end
    end
    return held;
  endfunction

  single_snoop_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_valid && snoop_ready |-> !snoop_out_q[IndexWidth'(snoop_req.entry)]);

  snoop_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> snoop_out_q[IndexWidth'(done.entry)]);

  // A kept parked writeback is written while its target may still snoop the
  // line. That write comes before the target's memory read and its own
  // write, and data from the snoop lands in the target's slot, so it wins.
  logic [TRACKERS-1:0] parked_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_write_q <= '0;
    end else begin
      if (park_event_valid && park_event_release &&
          release_kept[IndexWidth'(park_event_entry)]) begin
        parked_write_q[IndexWidth'(park_event_entry)] <= 1'b1;
      end
      for (int port = 0; port < NumRetirePorts; port++) begin
        if (retire_valid[port]) begin
          parked_write_q[IndexWidth'(retire_entry[port])] <= 1'b0;
        end
      end
    end
  end

  for (genvar channel = 0; channel < NumMemChannels; channel++) begin : g_held_line
    no_write_while_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[channel] && write_ready[channel] &&
        !parked_write_q[IndexWidth'(write_entry[channel])] |-> !line_held(write_line[channel]));
  end

  for (genvar host = 0; host < NumHosts; host++) begin : g_snoop_cap
    snoop_slot_left_for_setinv :
    assert property (@(posedge clk) disable iff (!rst_n)
        snoop_held_q[host] <= SnoopHeldWidth'(SnoopRequestCap))
    else $error("ak_tracker: snoops to host %0d take a slot left for INV_SET", host);
  end

  // MERGE PLACES
  // A target hears that its merges are done only once every writer merged
  // into it has filled, and never holds more writers than it has places.
  logic merge_places_over;

  always_comb begin
    merge_places_over = 1'b0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      merge_places_over = merge_places_over || entry_merge_pending[entry] > 2'(NumHosts);
    end
  end

  merge_places_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_places_over)
  else $error("ak_tracker: an entry holds more merged writers than merge places");

  // Every place taken is judged exactly once before its target retires, and
  // no target takes a step while a merged writer's data is still to land.
  // A merge staged now was decided with the step.
  logic [TRACKERS-1:0] first_judged_q;
  logic [TRACKERS-1:0] second_judged_q;
  logic                judged_twice;
  logic                retired_unjudged;
  logic                step_before_landing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_judged_q  <= '0;
      second_judged_q <= '0;
    end else begin
      first_judged_q  <= first_judged_q | merge_first_judge;
      second_judged_q <= second_judged_q | merge_second_judge;
      for (int port = 0; port < NumRetirePorts; port++) begin
        if (retire_valid[port]) begin
          first_judged_q[IndexWidth'(retire_entry[port])]  <= 1'b0;
          second_judged_q[IndexWidth'(retire_entry[port])] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    judged_twice     = ((merge_first_judge & first_judged_q) |
        (merge_second_judge & second_judged_q)) != '0;
    retired_unjudged = 1'b0;
    for (int port = 0; port < NumRetirePorts; port++) begin
      logic [IndexWidth-1:0] entry;
      entry = IndexWidth'(retire_entry[port]);
      retired_unjudged = retired_unjudged || (retire_valid[port] &&
          ((merge_first_taken[entry] && !first_judged_q[entry] && !merge_first_judge[entry]) ||
           (merge_second_taken[entry] && !second_judged_q[entry] &&
            !merge_second_judge[entry])));
    end
    step_before_landing = 1'b0;
    for (int port = 0; port < NumPushPorts; port++) begin
      logic [IndexWidth-1:0] entry;
      entry = IndexWidth'(push_entry[port]);
      if (push_valid[port]) begin
        step_before_landing = step_before_landing || entry_merge_pending[entry] != '0;
        for (int lane = 0; lane < NumLanes; lane++) begin
          step_before_landing = step_before_landing ||
              (merge_staged[lane] && merge_staged_target[lane] == push_entry[port]);
        end
      end
    end
  end

  merge_judged_once :
  assert property (@(posedge clk) disable iff (!rst_n) !judged_twice)
  else $error("ak_tracker: a merge place is judged twice");

  merge_judged_before_retire :
  assert property (@(posedge clk) disable iff (!rst_n) !retired_unjudged)
  else $error("ak_tracker: an entry retires with a merge place not judged");

  merge_landed_before_step :
  assert property (@(posedge clk) disable iff (!rst_n) !step_before_landing)
  else $error("ak_tracker: an entry takes a step before its merged data has landed");

  for (genvar port = 0; port < NumMergePorts; port++) begin : g_merge_done
    merge_done_after_last_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_done_valid[port] |->
        entry_merge_pending[IndexWidth'(merge_done_entry[port])] == '0)
    else $error("ak_tracker: merge done for entry %0d with a merged writer still to fill",
                merge_done_entry[port]);
  end

  // PARKED WRITEBACKS
  // A parked writer retires only after it is released, a target that waits
  // for a kept parked writer takes a step only when it resumes, and a host
  // never parks more writebacks than half its reserve. Pushes are
  // registered, so they are compared with the flags of the cycle before.
  logic [TRACKERS-1:0] park_block_q;
  logic                push_while_parked;
  logic                retire_while_parked;
  logic                two_parked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_block_q <= '0;
    end else begin
      park_block_q <= entry_park_wait;
      if (park_event_valid && !park_event_release) begin
        park_block_q[IndexWidth'(park_event_entry)] <= 1'b0;
      end
    end
  end

  always_comb begin
    push_while_parked = 1'b0;
    for (int port = 0; port < NumPushPorts; port++) begin
      push_while_parked = push_while_parked ||
          (push_valid[port] && park_block_q[IndexWidth'(push_entry[port])]);
    end
    retire_while_parked = 1'b0;
    for (int port = 0; port < NumRetirePorts; port++) begin
      retire_while_parked = retire_while_parked ||
          (retire_valid[port] && entry_parked[IndexWidth'(retire_entry[port])]) ||
          (retire_valid[port] && port != RetireQueuePort &&
           parked_write_q[IndexWidth'(retire_entry[port])]);
    end
    two_parked = (first_parked & second_parked) != '0;
  end

  park_no_step_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) !push_while_parked)
  else $error("ak_tracker: an entry takes a step while it waits for a parked writeback");

  // Its target watches the retire queue alone for it.
  park_no_retire_while_parked :
  assert property (@(posedge clk) disable iff (!rst_n) !retire_while_parked)
  else $error("ak_tracker: a parked writeback retires before its release or past the retire queue");

  park_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) !two_parked)
  else $error("ak_tracker: both merge places of an entry are parked");

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_park
    park_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        park_count[lane] <= PARK_COUNT_WIDTH'(WRITEBACK_RESERVE / 2))
    else $error("ak_tracker: host %0d parks more writebacks than half its reserve", lane);
  end

  park_kept_released :
  cover property (@(posedge clk) disable iff (!rst_n)
      park_event_valid && park_event_release && release_kept[IndexWidth'(park_event_entry)]);

  park_stale_released :
  cover property (@(posedge clk) disable iff (!rst_n)
      park_event_valid && park_event_release && !release_kept[IndexWidth'(park_event_entry)]);

  // MERGES BESIDE A PASS
  // A merge decided in the cycle of its target's pass is staged one cycle
  // later. It is allowed only when that pass also makes the target wait for
  // the writer's host, so a second place needs a snoop of the host and a
  // first place needs the host to be the exclusive holder.
  logic [FilterResultPorts-1:0]                 pass_done_q;
  logic [FilterResultPorts-1:0][EntryWidth-1:0] pass_entry_q;
  logic [FilterResultPorts-1:0][  NumHosts-1:0] pass_snoop_hosts_q;
  logic [FilterResultPorts-1:0][  NumHosts-1:0] pass_snoop_excl_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_done_q <= '0;
    end else begin
      for (int port = 0; port < FilterResultPorts; port++) begin
        pass_done_q[port] <= result_valid[port] && result[port].status == PassDone;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < FilterResultPorts; port++) begin
      pass_entry_q[port]       <= result[port].entry;
      pass_snoop_hosts_q[port] <= result[port].snoop_hosts;
      pass_snoop_excl_q[port]  <= result[port].snoop_excl;
    end
  end

  logic                merge_after_quiet_pass;
  logic [TRACKERS-1:0] quiet_merge;  // second place staged at a pass that does not snoop it

  always_comb begin
    merge_after_quiet_pass = 1'b0;
    quiet_merge            = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int port = 0; port < FilterResultPorts; port++) begin
        if (merge_staged[lane] && pass_done_q[port] &&
            pass_entry_q[port] == merge_staged_target[lane]) begin
          merge_after_quiet_pass = merge_after_quiet_pass || (merge_staged_second[lane] ?
              !pass_snoop_hosts_q[port][lane] : !pass_snoop_excl_q[port][lane]);
        end
        if (merge_staged[lane] && merge_staged_second[lane] && result_valid[port] &&
            result[port].status == PassDone && result[port].entry == merge_staged_target[lane] &&
            !result[port].snoop_hosts[lane]) begin
          quiet_merge[IndexWidth'(merge_staged_target[lane])] = 1'b1;
        end
      end
    end
  end

  merge_beside_pass_snooped :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_after_quiet_pass)
  else $error("ak_tracker: a merge was decided with a pass that does not wait for its writer");

  // QUIET PASS COVERS
  // A second place staged in the cycle of a pass that sends its host no
  // snoop, and its target taking no step until the merge is done.
  logic [TRACKERS-1:0] quiet_target_q;
  logic [TRACKERS-1:0] quiet_stepped_q;
  logic [TRACKERS-1:0] quiet_pushed;
  logic                quiet_held;

  always_comb begin
    quiet_pushed = '0;
    for (int port = 0; port < NumPushPorts; port++) begin
      if (push_valid[port]) begin
        quiet_pushed[IndexWidth'(push_entry[port])] = 1'b1;
      end
    end
    quiet_held = 1'b0;
    for (int port = 0; port < NumMergePorts; port++) begin
      quiet_held = quiet_held || (merge_done_valid[port] &&
          quiet_target_q[IndexWidth'(merge_done_entry[port])] &&
          !quiet_stepped_q[IndexWidth'(merge_done_entry[port])] &&
          !quiet_pushed[IndexWidth'(merge_done_entry[port])]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_target_q  <= '0;
      quiet_stepped_q <= '0;
    end else begin
      quiet_target_q  <= quiet_target_q | quiet_merge;
      quiet_stepped_q <= (quiet_stepped_q | (quiet_target_q & quiet_pushed)) & ~quiet_merge;
      for (int port = 0; port < NumRetirePorts; port++) begin
        if (retire_valid[port]) begin
          quiet_target_q[IndexWidth'(retire_entry[port])]  <= 1'b0;
          quiet_stepped_q[IndexWidth'(retire_entry[port])] <= 1'b0;
        end
      end
    end
  end

  second_merge_at_quiet_pass :
  cover property (@(posedge clk) disable iff (!rst_n) quiet_merge != '0);

  quiet_target_held_to_landing :
  cover property (@(posedge clk) disable iff (!rst_n) quiet_held);

  localparam int unsigned CoverCountWidth = 16;

  /* verilator lint_off UNUSEDSIGNAL */  // read by the testbench only
  logic [CoverCountWidth-1:0] quiet_merge_count_q;
  logic [CoverCountWidth-1:0] quiet_held_count_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_merge_count_q <= '0;
      quiet_held_count_q  <= '0;
    end else begin
      quiet_merge_count_q <= quiet_merge_count_q + CoverCountWidth'(quiet_merge != '0);
      quiet_held_count_q  <= quiet_held_count_q + CoverCountWidth'(quiet_held);
    end
  end

endmodule
