// Request tracker: allocation, same-line chains, coherence steps and hand-off to every resource.
module ak_tracker
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS = 256,
    parameter int unsigned HOSTS    = NumHosts
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    ak_alloc_if.tracker alloc0,
    ak_alloc_if.tracker alloc1,

    ak_filter_if.tracker filter,
    ak_snoop_if.tracker  snoop,

    ak_bias_if.tracker      bias,
    ak_bias_flip_if.tracker bias_flip,

    ak_mem_cmd_if.tracker rd_cmd0,
    ak_mem_cmd_if.tracker rd_cmd1,
    ak_mem_cmd_if.tracker wr_cmd0,
    ak_mem_cmd_if.tracker wr_cmd1,

    ak_mem_cpl_if.tracker cpl0,
    ak_mem_cpl_if.tracker cpl1,

    ak_amo_if.tracker amo,

    ak_rsp_if.src rsp0,
    ak_rsp_if.src rsp1,

    ak_elog_if.src elog,

    output logic init_done,
    output logic idle,
    output logic evt_atomic,
    output logic evt_mem_read,
    output logic evt_mem_write
);

  localparam int unsigned CountWidth = EntryWidth + 1;

  // Each host's writeback reserve is as deep as its writeback queue in
  // ingress at full size, and scales with the entry count below that.
  localparam int unsigned WritebackReserve = TRACKERS / 8;
  localparam int unsigned ParkLimit = WritebackReserve / 2;
  localparam int unsigned ParkCountWidth = ParkLimit > 0 ? $clog2(ParkLimit + 1) : 1;

  // LANE SIGNALS
  logic       [      NumLanes-1:0]                 alloc_fire;
  alloc_req_t [      NumLanes-1:0]                 alloc_req;
  logic       [      NumLanes-1:0]                 fill_valid;
  logic       [      NumLanes-1:0][EntryWidth-1:0] fill_entry;

  logic       [NumMemChannels-1:0]                 cpl_read_valid;
  logic       [NumMemChannels-1:0][EntryWidth-1:0] cpl_read_entry;
  logic       [NumMemChannels-1:0]                 cpl_read_poison;
  logic       [NumMemChannels-1:0]                 cpl_read_error;
  logic       [NumMemChannels-1:0]                 write_done_valid;
  logic       [NumMemChannels-1:0][EntryWidth-1:0] write_done_entry;
  logic       [NumMemChannels-1:0]                 write_done_error;

  assign fill_valid       = {alloc1.fill_valid, alloc0.fill_valid};
  assign fill_entry       = {alloc1.fill_entry, alloc0.fill_entry};

  assign cpl_read_valid   = {cpl1.rd_valid, cpl0.rd_valid};
  assign cpl_read_entry   = {cpl1.rd_entry, cpl0.rd_entry};
  assign cpl_read_poison  = {cpl1.rd_poison, cpl0.rd_poison};
  assign cpl_read_error   = {cpl1.rd_error, cpl0.rd_error};
  assign write_done_valid = {cpl1.wr_valid, cpl0.wr_valid};
  assign write_done_entry = {cpl1.wr_entry, cpl0.wr_entry};
  assign write_done_error = {cpl1.wr_error, cpl0.wr_error};

  // ENTRY STATE
  logic         [TRACKERS-1:0]                    entry_valid;
  logic         [TRACKERS-1:0]                    entry_head;
  logic         [TRACKERS-1:0]                    entry_tail;
  logic         [TRACKERS-1:0]                    entry_next_valid;
  logic         [TRACKERS-1:0]                    entry_fill_done;
  logic         [TRACKERS-1:0]                    entry_read_done;
  logic         [TRACKERS-1:0]                    entry_claimed;
  logic         [TRACKERS-1:0]                    entry_finished;
  logic         [TRACKERS-1:0]                    entry_solo;
  pool_e        [TRACKERS-1:0]                    entry_pool;
  logic         [TRACKERS-1:0][   EntryWidth-1:0] entry_next;
  alloc_req_t   [TRACKERS-1:0]                    entry_req;

  logic         [TRACKERS-1:0]                    entry_pass_wait;
  logic         [TRACKERS-1:0]                    entry_passed;
  logic         [TRACKERS-1:0]                    entry_snoop_wait;
  logic         [TRACKERS-1:0]                    entry_merge_wait;
  logic         [TRACKERS-1:0]                    entry_merge_rejected;
  logic         [TRACKERS-1:0]                    entry_first_in_slot;
  logic         [TRACKERS-1:0]                    entry_second_in_slot;
  logic         [TRACKERS-1:0]                    entry_park_wait;
  logic         [TRACKERS-1:0]                    entry_parked;
  logic         [TRACKERS-1:0]                    release_ready;
  logic         [TRACKERS-1:0]                    release_kept;
  logic         [TRACKERS-1:0]                    entry_answered;
  logic         [TRACKERS-1:0]                    resume_ready;
  logic         [TRACKERS-1:0]                    entry_merge_first_kept;
  logic         [TRACKERS-1:0]                    entry_merge_second_kept;
  logic         [TRACKERS-1:0]                    entry_merge_set_refused;
  logic         [TRACKERS-1:0]                    entry_dirty;
  logic         [TRACKERS-1:0]                    entry_line_poison;
  logic         [TRACKERS-1:0]                    entry_stale;
  logic         [TRACKERS-1:0]                    entry_dropped;
  logic         [TRACKERS-1:0]                    entry_read_inflight;
  logic         [TRACKERS-1:0]                    entry_read_held;
  logic         [TRACKERS-1:0]                    entry_waiter_valid;
  logic         [TRACKERS-1:0][   EntryWidth-1:0] entry_waiter;
  grant_state_e [TRACKERS-1:0]                    entry_grant;
  logic         [TRACKERS-1:0][     NumHosts-1:0] entry_snoop_hosts;
  logic         [TRACKERS-1:0][     NumHosts-1:0] entry_snoop_excl;
  logic         [NumHosts-1:0][     TRACKERS-1:0] merge_open;
  logic         [TRACKERS-1:0]                    merge_taken;
  logic         [TRACKERS-1:0]                    entry_pass_refused;
  logic         [TRACKERS-1:0]                    entry_read_needed;

  // ALLOCATION AND CHAINS
  logic       [      NumLanes-1:0]                 offer_valid;
  logic       [      NumLanes-1:0][EntryWidth-1:0] offer_entry;
  alloc_req_t [      NumLanes-1:0]                 lane_req;
  logic       [    CountWidth-1:0]                 free_count;
  logic       [      NumLanes-1:0]                 writeback_room;
  logic                                            recall_valid;
  alloc_req_t                                      recall_req;
  logic       [FilterSetWidthMax-1:0]              recall_set;
  logic       [   FilterWayWidth-1:0]              recall_way;
  logic       [       EntryWidth-1:0]              recall_waiter;
  logic                                            recall_take;
  logic                                            internal_take;

  logic       [      NumLanes-1:0]                 stage_valid;
  logic       [      NumLanes-1:0][EntryWidth-1:0] stage_entry;
  logic       [      NumLanes-1:0][  TRACKERS-1:0] stage_member;
  logic                                            stage_pair;
  logic                                            first_head;
  logic       [      NumLanes-1:0]                 stage_head;
  logic       [      NumLanes-1:0]                 transparent;
  logic       [      NumLanes-1:0]                 solo_valid;
  logic       [      NumLanes-1:0][EntryWidth-1:0] solo_entry;
  logic       [      NumLanes-1:0]                 link_valid;
  logic       [      NumLanes-1:0][EntryWidth-1:0] link_entry;
  logic       [      NumLanes-1:0]                 link_head;
  logic       [      NumLanes-1:0][EntryWidth-1:0] link_prev;
  logic                                            link_pair;

  // BIAS
  alloc_req_t [    NumLanes-1:0] cam_req;
  logic       [NumHeadPorts-1:0] head_device;

  // QUEUES
  logic [   NumPushPorts-1:0]                    push_valid;
  logic [   NumPushPorts-1:0][   QueueWidth-1:0] push_queue;
  logic [   NumPushPorts-1:0][   EntryWidth-1:0] push_entry;
  logic                                          retire_queue_valid;
  logic [     EntryWidth-1:0]                    retire_queue_entry;

  logic [NumCohPushPorts-1:0]                    coh_push_valid;
  logic [NumCohPushPorts-1:0][CohQueueWidth-1:0] coh_push_queue;
  logic [NumCohPushPorts-1:0][   EntryWidth-1:0] coh_push_entry;
  logic [   NumCohQueues-1:0]                    coh_queue_valid;
  logic [   NumCohQueues-1:0][   EntryWidth-1:0] coh_queue_entry;
  logic [   NumCohQueues-1:0]                    coh_queue_pop;

  // EVENTS
  logic [  NumHeadPorts-1:0]                 activate_valid;
  logic [  NumHeadPorts-1:0]                 activate_early;
  logic [  NumHeadPorts-1:0][EntryWidth-1:0] activate_entry;
  logic [  NumHeadPorts-1:0]                 pass_bypass;
  logic [NumFinishPorts-1:0]                 finish_valid;
  logic [NumFinishPorts-1:0][EntryWidth-1:0] finish_entry;
  logic                                      claim_valid;
  logic [    EntryWidth-1:0]                 claim_entry;
  logic [NumRetirePorts-1:0]                 wake_valid;
  logic [NumRetirePorts-1:0][EntryWidth-1:0] wake_entry;
  logic [NumRetirePorts-1:0]                 retire_valid;
  logic [NumRetirePorts-1:0][EntryWidth-1:0] retire_entry;

  logic                                      forward_valid;
  logic [    EntryWidth-1:0]                 forward_entry;
  logic                                      forward_poison;
  logic                                      forward_take;

  logic                                      retire_queue_pop;
  logic [      NumLanes-1:0]                 response_sent_q;
  logic [      NumLanes-1:0][EntryWidth-1:0] response_sent_entry_q;
  logic                                      amo_fire;

  // PASSES AND SNOOPS
  logic           [FilterResultPorts-1:0]                        result_valid;
  filter_result_t [FilterResultPorts-1:0]                        result;
  logic           [FilterResultPorts-1:0]                        result_done;
  logic           [FilterResultPorts-1:0]                        result_retry;
  logic           [FilterResultPorts-1:0]                        result_stale;
  logic           [FilterResultPorts-1:0]                        result_reject;
  logic           [FilterResultPorts-1:0]                        result_merge;
  logic           [FilterResultPorts-1:0]                        result_own_stale;
  logic           [FilterResultPorts-1:0]                        snoop_bypass;
  logic           [2*FilterResultPorts-1:0]                      stale_pass_valid;
  logic           [2*FilterResultPorts-1:0][     EntryWidth-1:0] stale_pass_entry;
  logic           [FilterResultPorts-1:0][       FilterWays-1:0] entry_busy;

  logic                                         done_valid;
  snoop_done_t                                  done;
  logic                                         done_write;
  logic          [ NumMergePorts-1:0]           merge_done_valid;
  logic          [ NumMergePorts-1:0][EntryWidth-1:0] merge_done_entry;

  logic [NumLanes-1:0]                 merge_valid;
  logic [NumLanes-1:0]                 merge_second;
  logic [NumLanes-1:0][EntryWidth-1:0] merge_target;
  logic [NumLanes-1:0][EntryWidth-1:0] merge_writer;
  logic [NumLanes-1:0]                 route_valid;
  logic [NumLanes-1:0][EntryWidth-1:0] route_writer;
  logic [NumLanes-1:0][EntryWidth-1:0] route_target;
  logic [NumLanes-1:0][EntryWidth-1:0] route_slot;
  logic [NumLanes-1:0]                 route_merge;
  logic [NumLanes-1:0]                 route_second;
  logic [NumLanes-1:0]                 route_land;
  logic [NumLanes-1:0]                 route_stale;
  logic [NumLanes-1:0]                 route_kept;
  logic [NumLanes-1:0]                 route_live;
  logic [NumLanes-1:0]                 route_set_open;
  logic [NumLanes-1:0]                 route_park;
  logic [NumLanes-1:0]                 route_doubt;
  logic [NumLanes-1:0]                 route_poison;

  // PARKED WRITEBACKS
  logic                  park_event_valid;
  logic [EntryWidth-1:0] park_event_entry;
  logic                  park_event_release;
  logic [NumLanes-1:0]   park_room;

  // MEMORY READS
  logic [NumMemChannels-1:0]                 read_done_valid;
  logic [NumMemChannels-1:0][EntryWidth-1:0] read_done_entry;
  logic [NumMemChannels-1:0]                 read_issue_valid;
  logic [NumMemChannels-1:0]                 read_pop_valid;
  logic [NumMemChannels-1:0][EntryWidth-1:0] read_pop_entry;

  // INTAKE
  ak_tracker_intake #(
      .TRACKERS         (TRACKERS),
      .HOSTS            (HOSTS),
      .WRITEBACK_RESERVE(WritebackReserve)
  ) u_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .alloc0        (alloc0),
      .alloc1        (alloc1),
      .bias          (bias),
      .bias_flip     (bias_flip),
      .writeback_room(writeback_room),
      .alloc_fire    (alloc_fire),
      .alloc_req     (alloc_req),
      .offer_valid   (offer_valid),
      .offer_entry   (offer_entry),
      .lane_req      (lane_req),
      .free_count    (free_count),
      .init_done     (init_done),
      .recall_valid  (recall_valid),
      .recall_req    (recall_req),
      .recall_take   (recall_take),
      .internal_take (internal_take),
      .transparent   (transparent),
      .cam_req       (cam_req),
      .stage_valid   (stage_valid),
      .stage_entry   (stage_entry),
      .stage_member  (stage_member),
      .stage_pair    (stage_pair),
      .first_head    (first_head),
      .stage_head    (stage_head),
      .link_valid    (link_valid),
      .link_entry    (link_entry),
      .link_head     (link_head),
      .link_prev     (link_prev),
      .link_pair     (link_pair),
      .head_entry    (activate_entry),
      .head_device   (head_device),
      .entry_valid   (entry_valid),
      .entry_tail    (entry_tail),
      .entry_req     (entry_req),
      .entry_pool    (entry_pool),
      .result        (result),
      .result_done   (result_done),
      .retire_valid  (retire_valid),
      .retire_entry  (retire_entry)
  );

  assign idle = free_count == CountWidth'(TRACKERS);

  ak_tracker_entries #(
      .TRACKERS  (TRACKERS),
      .NUM_RETIRE(NumRetirePorts),
      .NUM_FINISH(NumFinishPorts)
  ) u_entries (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_fire     (alloc_fire),
      .alloc_entry    (offer_entry),
      .alloc_req      (alloc_req),
      .offer_valid    (offer_valid),
      .lane_req       (lane_req),
      .internal_fire  (internal_take),
      .link_valid     (link_valid),
      .link_entry     (link_entry),
      .link_head      (link_head),
      .link_prev      (link_prev),
      .link_pair      (link_pair),
      .solo_valid     (solo_valid),
      .solo_entry     (solo_entry),
      .fill_valid     (fill_valid),
      .fill_entry     (fill_entry),
      .read_done_valid(read_done_valid),
      .read_done_entry(read_done_entry),
      .claim_valid    (claim_valid),
      .claim_entry    (claim_entry),
      .finish_valid   (finish_valid),
      .finish_entry   (finish_entry),
      .wake_valid     (wake_valid),
      .wake_entry     (wake_entry),
      .retire_valid   (retire_valid),
      .retire_entry   (retire_entry),
      .valid          (entry_valid),
      .head           (entry_head),
      .tail           (entry_tail),
      .next_valid     (entry_next_valid),
      .fill_done      (entry_fill_done),
      .read_done      (entry_read_done),
      .claimed        (entry_claimed),
      .finished       (entry_finished),
      .solo           (entry_solo),
      .pool           (entry_pool),
      .next           (entry_next),
      .req            (entry_req)
  );

  // WRITEBACKS
  ak_tracker_writeback #(
      .TRACKERS(TRACKERS),
      .HOSTS   (HOSTS)
  ) u_writeback (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_fire          (alloc_fire),
      .alloc_req           (alloc_req),
      .compare_req         (cam_req),
      .room                (writeback_room),
      .stage_valid         (stage_valid),
      .stage_entry         (stage_entry),
      .stage_member        (stage_member),
      .stage_pair          (stage_pair),
      .first_head          (first_head),
      .merge_open          (merge_open),
      .merge_taken         (merge_taken),
      .entry_claimed       (entry_claimed),
      .entry_req           (entry_req),
      .wake_valid          (wake_valid),
      .wake_entry          (wake_entry),
      .filter_result_valid (filter.result_valid),
      .filter_result       (filter.result),
      .device_valid        (coh_queue_valid[QueueDevice]),
      .device_entry        (coh_queue_entry[QueueDevice]),
      .transparent         (transparent),
      .solo_valid          (solo_valid),
      .solo_entry          (solo_entry),
      .merge_valid         (merge_valid),
      .merge_second        (merge_second),
      .merge_target        (merge_target),
      .merge_writer        (merge_writer),
      .result_merge        (result_merge),
      .merge_rejected      (entry_merge_rejected),
      .merge_first_in_slot (entry_first_in_slot),
      .merge_second_in_slot(entry_second_in_slot),
      .merge_first_kept    (entry_merge_first_kept),
      .merge_second_kept   (entry_merge_second_kept),
      .merge_set_refused   (entry_merge_set_refused),
      .entry_passed        (entry_passed),
      .entry_refused       (entry_pass_refused),
      .entry_snoop_hosts   (entry_snoop_hosts),
      .park_room           (park_room),
      .read_inflight       (entry_read_inflight),
      .read_pop_valid      (read_pop_valid),
      .read_pop_entry      (read_pop_entry),
      .wb_check_valid      (snoop.wb_check_valid),
      .wb_check_host       (snoop.wb_check_host),
      .wb_check_line       (snoop.wb_check_line),
      .wb_check_live       (snoop.wb_check_live),
      .wb_check_line_live  (snoop.wb_check_line_live),
      .wb_check_quarantined(snoop.wb_check_quarantined),
      .wb_check_set_answered(snoop.wb_check_set_answered),
      .route_valid         (route_valid),
      .route_writer        (route_writer),
      .route_target        (route_target),
      .route_slot          (route_slot),
      .route_merge         (route_merge),
      .route_second        (route_second),
      .route_land          (route_land),
      .route_stale         (route_stale),
      .route_kept          (route_kept),
      .route_live          (route_live),
      .route_set_open      (route_set_open),
      .route_park          (route_park),
      .route_doubt         (route_doubt),
      .route_poison        (route_poison)
  );

  // The core combines the filter's init with the tracker's. Busy ways are
  // answered for every query.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_filter_init_done;
  logic unused_busy_query_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_filter_init_done = filter.init_done;
  assign unused_busy_query_valid = |filter.busy_query_valid;

  assign alloc0.route_valid = route_valid[0];
  assign alloc0.route_entry = route_writer[0];
  assign alloc0.route_slot  = route_slot[0];
  assign alloc1.route_valid = route_valid[1];
  assign alloc1.route_entry = route_writer[1];
  assign alloc1.route_slot  = route_slot[1];

  // COHERENCE STATE
  always_comb begin
    for (int entry = 0; entry < TRACKERS; entry++) begin
      entry_read_needed[entry] = needs_read(entry_req[entry].op, entry_req[entry].poison);
    end
  end

  ak_tracker_coherence #(
      .TRACKERS  (TRACKERS),
      .NUM_RETIRE(NumRetirePorts)
  ) u_coherence (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_fire      (alloc_fire),
      .alloc_entry     (offer_entry),
      .internal_fire   (recall_take),
      .internal_set    (recall_set),
      .internal_way    (recall_way),
      .internal_waiter (recall_waiter),
      .activate_valid  (activate_valid),
      .activate_entry  (activate_entry),
      .result_done     (result_done),
      .result_stale    (result_stale),
      .read_needed     (entry_read_needed),
      .result_merge    (result_merge),
      .result_retry    (result_retry),
      .result          (result),
      .done_valid      (done_valid),
      .done            (done),
      .done_write      (done_write),
      .land_valid      (snoop.land_valid),
      .land_entry      (snoop.land_entry),
      .land_ready      (snoop.land_ready),
      .merge_valid     (merge_valid),
      .merge_second    (merge_second),
      .merge_target    (merge_target),
      .merge_writer    (merge_writer),
      .route_valid     (route_valid),
      .route_writer    (route_writer),
      .route_target    (route_target),
      .route_merge     (route_merge),
      .route_second    (route_second),
      .route_land      (route_land),
      .route_stale     (route_stale),
      .route_kept      (route_kept),
      .route_live      (route_live),
      .route_set_open  (route_set_open),
      .route_park      (route_park),
      .route_doubt     (route_doubt),
      .route_poison    (route_poison),
      .fill_valid      (fill_valid),
      .fill_entry      (fill_entry),
      .park_event_valid  (park_event_valid),
      .park_event_entry  (park_event_entry),
      .park_event_release(park_event_release),
      .response_sent     (response_sent_q),
      .response_sent_entry(response_sent_entry_q),
      .read_issue_valid(read_issue_valid),
      .read_issue_entry(read_pop_entry),
      .read_pop_valid  (read_pop_valid),
      .read_pop_entry  (read_pop_entry),
      .read_real_valid (cpl_read_valid),
      .read_real_entry (cpl_read_entry),
      .read_real_poison(cpl_read_poison),
      .retire_valid    (retire_valid),
      .retire_entry    (retire_entry),
      .busy_query_set  (filter.busy_query_set),
      .busy_ways       (entry_busy),
      .pass_wait       (entry_pass_wait),
      .passed          (entry_passed),
      .snoop_wait      (entry_snoop_wait),
      .merge_wait      (entry_merge_wait),
      .merge_rejected  (entry_merge_rejected),
      .merge_first_in_slot (entry_first_in_slot),
      .merge_second_in_slot(entry_second_in_slot),
      .park_wait       (entry_park_wait),
      .parked          (entry_parked),
      .release_ready   (release_ready),
      .release_kept    (release_kept),
      .answered        (entry_answered),
      .resume_ready    (resume_ready),
      .merge_first_kept (entry_merge_first_kept),
      .merge_second_kept(entry_merge_second_kept),
      .merge_set_refused(entry_merge_set_refused),
      .dirty           (entry_dirty),
      .line_poison     (entry_line_poison),
      .stale           (entry_stale),
      .dropped         (entry_dropped),
      .read_inflight   (entry_read_inflight),
      .read_held       (entry_read_held),
      .waiter_valid    (entry_waiter_valid),
      .waiter          (entry_waiter),
      .grant           (entry_grant),
      .snoop_hosts     (entry_snoop_hosts),
      .snoop_excl      (entry_snoop_excl),
      .merge_open      (merge_open),
      .merge_taken     (merge_taken),
      .pass_refused    (entry_pass_refused),
      .result_reject   (result_reject),
      .result_own_stale(result_own_stale),
      .stale_log_valid (stale_pass_valid),
      .stale_log_entry (stale_pass_entry),
      .merge_done_valid(merge_done_valid),
      .merge_done_entry(merge_done_entry)
  );

  ak_tracker_park #(
      .TRACKERS  (TRACKERS),
      .PARK_LIMIT(ParkLimit)
  ) u_park (
      .clk          (clk),
      .rst_n        (rst_n),
      .route_park   (route_valid & route_park),
      .release_ready(release_ready),
      .resume_ready (resume_ready),
      .entry_req    (entry_req),
      .event_valid  (park_event_valid),
      .event_entry  (park_event_entry),
      .event_release(park_event_release),
      .room         (park_room)
  );

  // PASSES
  // A lane head is known early but for the link stage's answer, which comes
  // late from the merge select. Wake-ups come from registers.
  always_comb begin
    activate_early = activate_valid;
    for (int lane = 0; lane < NumLanes; lane++) begin
      activate_early[lane] = stage_valid[lane] && stage_head[lane];
    end
  end

  ak_tracker_pass #(
      .TRACKERS(TRACKERS),
      .HOSTS   (HOSTS)
  ) u_pass (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_req          (entry_req),
      .entry_snoop_hosts  (entry_snoop_hosts),
      .entry_snoop_excl   (entry_snoop_excl),
      .queue_valid        (coh_queue_valid[FilterBanks-1:0]),
      .queue_entry        (coh_queue_entry[FilterBanks-1:0]),
      .queue_pop          (coh_queue_pop[FilterBanks-1:0]),
      .head_valid         (activate_valid),
      .head_early         (activate_early),
      .head_entry         (activate_entry),
      .head_device        (head_device),
      .head_bypass        (pass_bypass),
      .device_valid       (coh_queue_valid[QueueDevice]),
      .device_entry       (coh_queue_entry[QueueDevice]),
      .device_pop         (coh_queue_pop[QueueDevice]),
      .snoop_queue_valid  (coh_queue_valid[QueueDevice-1:QueueSnoop]),
      .snoop_queue_entry  (coh_queue_entry[QueueDevice-1:QueueSnoop]),
      .snoop_queue_pop    (coh_queue_pop[QueueDevice-1:QueueSnoop]),
      .pass_valid         (filter.pass_valid),
      .pass               (filter.pass),
      .pass_ready         (filter.pass_ready),
      .filter_result_valid(filter.result_valid),
      .filter_result      (filter.result),
      .busy_query_set     (filter.busy_query_set),
      .snoop_valid        (snoop.req_valid),
      .snoop_req          (snoop.req),
      .snoop_ready        (snoop.req_ready),
      .engine_done_valid  (snoop.done_valid),
      .engine_done        (snoop.done),
      .result_valid       (result_valid),
      .result             (result),
      .result_done        (result_done),
      .result_retry       (result_retry),
      .result_stale       (result_stale),
      .snoop_bypass       (snoop_bypass),
      .done_valid         (done_valid),
      .done               (done),
      .done_write         (done_write),
      .recall_valid       (recall_valid),
      .recall_req         (recall_req),
      .recall_set         (recall_set),
      .recall_way         (recall_way),
      .recall_waiter      (recall_waiter),
      .recall_take        (recall_take),
      .entry_busy         (entry_busy),
      .busy_ways          (filter.busy_ways)
  );

  // SCHEDULING
  ak_tracker_sched #(
      .TRACKERS(TRACKERS)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_valid        (link_valid),
      .link_entry        (link_entry),
      .link_head         (link_head),
      .solo_valid        (solo_valid),
      .solo_entry        (solo_entry),
      .write_done_valid  (write_done_valid),
      .write_done_entry  (write_done_entry),
      .amo_done_valid    (amo.done_valid),
      .amo_done_entry    (amo.done.entry),
      .amo_done_wrote    (amo.done.wrote),
      .amo_issue_fire    (amo_fire),
      .amo_issue_entry   (amo.issue.entry),
      .amo_issue_poison  (amo.issue.line_poison),
      .response_fire     (response_sent_q),
      .response_entry    (response_sent_entry_q),
      .retire_queue_valid(retire_queue_valid),
      .retire_queue_entry(retire_queue_entry),
      .retire_queue_pop  (retire_queue_pop),
      .entry_head        (entry_head),
      .entry_next_valid  (entry_next_valid),
      .entry_next        (entry_next),
      .entry_fill_done   (entry_fill_done),
      .entry_claimed     (entry_claimed),
      .entry_finished    (entry_finished),
      .entry_dirty       (entry_dirty),
      .entry_parked      (entry_parked),
      .entry_answered    (entry_answered),
      .entry_waiter_valid(entry_waiter_valid),
      .entry_waiter      (entry_waiter),
      .entry_req         (entry_req),
      .push_valid        (push_valid[NumSchedPushPorts-1:0]),
      .push_queue        (push_queue[NumSchedPushPorts-1:0]),
      .push_entry        (push_entry[NumSchedPushPorts-1:0]),
      .coh_push_valid    (coh_push_valid[NumSchedCohPorts-1:0]),
      .coh_push_queue    (coh_push_queue[NumSchedCohPorts-1:0]),
      .coh_push_entry    (coh_push_entry[NumSchedCohPorts-1:0]),
      .activate_valid    (activate_valid),
      .activate_entry    (activate_entry),
      .pass_bypass       (pass_bypass),
      .head_device       (head_device),
      .finish_valid      (finish_valid),
      .finish_entry      (finish_entry),
      .claim_valid       (claim_valid),
      .claim_entry       (claim_entry),
      .wake_valid        (wake_valid),
      .wake_entry        (wake_entry),
      .retire_valid      (retire_valid),
      .retire_entry      (retire_entry),
      .forward_valid     (forward_valid),
      .forward_entry     (forward_entry),
      .forward_poison    (forward_poison),
      .forward_take      (forward_take)
  );

  ak_tracker_steps #(
      .TRACKERS(TRACKERS)
  ) u_steps (
      .clk             (clk),
      .rst_n           (rst_n),
      .result          (result),
      .result_done     (result_done),
      .result_retry    (result_retry),
      .result_reject   (result_reject),
      .result_stale    (result_own_stale),
      .result_merge    (result_merge),
      .snoop_bypass    (snoop_bypass),
      .done_valid      (done_valid),
      .done            (done),
      .done_write      (done_write),
      .merge_done_valid(merge_done_valid),
      .merge_done_entry(merge_done_entry),
      .read_done_valid (read_done_valid),
      .read_done_entry (read_done_entry),
      .fill_valid      (fill_valid),
      .fill_entry      (fill_entry),
      .park_event_valid  (park_event_valid),
      .park_event_entry  (park_event_entry),
      .park_event_release(park_event_release),
      .release_kept      (release_kept),
      .entry_req       (entry_req),
      .entry_passed    (entry_passed),
      .entry_snoop_wait(entry_snoop_wait),
      .entry_merge_wait(entry_merge_wait),
      .entry_park_wait (entry_park_wait),
      .entry_dirty     (entry_dirty),
      .entry_stale     (entry_stale),
      .entry_read_done (entry_read_done),
      .entry_fill_done (entry_fill_done),
      .entry_solo      (entry_solo),
      .entry_read_held (entry_read_held),
      .push_valid      (push_valid[NumPushPorts-1:NumSchedPushPorts]),
      .push_queue      (push_queue[NumPushPorts-1:NumSchedPushPorts]),
      .push_entry      (push_entry[NumPushPorts-1:NumSchedPushPorts]),
      .coh_push_valid  (coh_push_valid[NumCohPushPorts-1:NumSchedCohPorts]),
      .coh_push_queue  (coh_push_queue[NumCohPushPorts-1:NumSchedCohPorts]),
      .coh_push_entry  (coh_push_entry[NumCohPushPorts-1:NumSchedCohPorts])
  );

  ak_tracker_queues #(
      .TRACKERS  (TRACKERS),
      .NUM_QUEUES(NumCohQueues),
      .NUM_PUSH  (NumCohPushPorts)
  ) u_coh_queues (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(coh_push_valid),
      .push_queue(coh_push_queue),
      .push_entry(coh_push_entry),
      .pop_valid (coh_queue_valid),
      .pop_entry (coh_queue_entry),
      .pop_ready (coh_queue_pop)
  );

  // ISSUE, RESPONSES AND ERROR LOG
  ak_tracker_output #(
      .TRACKERS(TRACKERS)
  ) u_output (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_req          (entry_req),
      .entry_dirty        (entry_dirty),
      .entry_line_poison  (entry_line_poison),
      .entry_grant        (entry_grant),
      .entry_stale        (entry_stale),
      .entry_dropped      (entry_dropped),
      .push_valid         (push_valid),
      .push_queue         (push_queue),
      .push_entry         (push_entry),
      .retire_queue_valid (retire_queue_valid),
      .retire_queue_entry (retire_queue_entry),
      .retire_queue_pop   (retire_queue_pop),
      .rd_cmd0            (rd_cmd0),
      .rd_cmd1            (rd_cmd1),
      .wr_cmd0            (wr_cmd0),
      .wr_cmd1            (wr_cmd1),
      .cpl_read_valid     (cpl_read_valid),
      .cpl_read_entry     (cpl_read_entry),
      .cpl_read_poison    (cpl_read_poison),
      .cpl_read_error     (cpl_read_error),
      .write_done_valid   (write_done_valid),
      .write_done_entry   (write_done_entry),
      .write_done_error   (write_done_error),
      .read_done_valid    (read_done_valid),
      .read_done_entry    (read_done_entry),
      .read_issue_valid   (read_issue_valid),
      .read_pop_valid     (read_pop_valid),
      .read_pop_entry     (read_pop_entry),
      .amo                (amo),
      .forward_valid      (forward_valid),
      .forward_entry      (forward_entry),
      .forward_poison     (forward_poison),
      .forward_take       (forward_take),
      .amo_fire           (amo_fire),
      .rsp0               (rsp0),
      .rsp1               (rsp1),
      .response_sent      (response_sent_q),
      .response_sent_entry(response_sent_entry_q),
      .stale_route_valid  (route_valid & route_stale),
      .stale_route_entry  (route_writer),
      .stale_pass_valid   (stale_pass_valid),
      .stale_pass_entry   (stale_pass_entry),
      .elog               (elog),
      .evt_atomic         (evt_atomic),
      .evt_mem_read       (evt_mem_read),
      .evt_mem_write      (evt_mem_write)
  );

endmodule
