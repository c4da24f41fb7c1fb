// Per-entry pass, snoop, merge and dirty-slot state, with the busy-way answer.
module ak_tracker_coherence
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS   = 256,
    parameter int unsigned NUM_RETIRE = 4
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input logic [NumLanes-1:0]                        alloc_fire,
    input logic [NumLanes-1:0][       EntryWidth-1:0] alloc_entry,
    input logic                                       internal_fire,    // lane 1 slot holds a recall
    input logic               [FilterSetWidthMax-1:0] internal_set,
    input logic               [   FilterWayWidth-1:0] internal_way,
    input logic               [       EntryWidth-1:0] internal_waiter,

    // ACTIVATION
    input logic [NumHeadPorts-1:0]                 activate_valid,
    input logic [NumHeadPorts-1:0][EntryWidth-1:0] activate_entry,

    // PASS RESULTS
    input logic           [FilterResultPorts-1:0] result_done,  // PassDone or PassLockedWb
    input logic           [FilterResultPorts-1:0] result_stale, // own WR_EVICT not exclusive
    input logic           [FilterResultPorts-1:0] result_retry,  // back to its pass queue
    input filter_result_t [FilterResultPorts-1:0] result,
    input logic           [         TRACKERS-1:0] read_needed,  // the entry reads memory
    input logic           [FilterResultPorts-1:0] result_merge,  // a writeback merges into it now

    // SNOOP ENGINE
    input  logic                  done_valid,
    input  snoop_done_t           done,
    input  logic                  done_write,  // owner is a full-line write
    input  logic                  land_valid,
    input  logic [EntryWidth-1:0] land_entry,
    output logic                  land_ready,

    // WRITEBACK MERGES
    input logic [NumLanes-1:0]                 merge_valid,  // link stage decision
    input logic [NumLanes-1:0]                 merge_second, // takes the other host's place
    input logic [NumLanes-1:0][EntryWidth-1:0] merge_target,
    input logic [NumLanes-1:0][EntryWidth-1:0] merge_writer,

    input logic [NumLanes-1:0]                 route_valid,  // writeback routed
    input logic [NumLanes-1:0][EntryWidth-1:0] route_writer,
    input logic [NumLanes-1:0][EntryWidth-1:0] route_target,
    input logic [NumLanes-1:0]                 route_merge,
    input logic [NumLanes-1:0]                 route_second,
    input logic [NumLanes-1:0]                 route_land,
    input logic [NumLanes-1:0]                 route_stale,
    input logic [NumLanes-1:0]                 route_kept,
    input logic [NumLanes-1:0]                 route_live,    // a snoop of the writer was live
    input logic [NumLanes-1:0]                 route_set_open,  // may be judged at a locked refusal
    input logic [NumLanes-1:0]                 route_park,
    input logic [NumLanes-1:0]                 route_doubt,
    input logic [NumLanes-1:0]                 route_poison,

    input logic [NumLanes-1:0]                 fill_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0] fill_entry,

    // PARKED WRITEBACKS
    input logic                  park_event_valid,
    input logic [EntryWidth-1:0] park_event_entry,
    input logic                  park_event_release,  // the writer, else the target
    input logic [NumLanes-1:0]                 response_sent,
    input logic [NumLanes-1:0][EntryWidth-1:0] response_sent_entry,

    // READS
    input logic [NumMemChannels-1:0]                 read_issue_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] read_issue_entry,
    input logic [NumMemChannels-1:0]                 read_pop_valid,    // leaves its queue now
    input logic [NumMemChannels-1:0][EntryWidth-1:0] read_pop_entry,
    input logic [NumMemChannels-1:0]                 read_real_valid,   // memory completion
    input logic [NumMemChannels-1:0][EntryWidth-1:0] read_real_entry,
    input logic [NumMemChannels-1:0]                 read_real_poison,

    // RETIREMENT
    input logic [NUM_RETIRE-1:0]                 retire_valid,
    input logic [NUM_RETIRE-1:0][EntryWidth-1:0] retire_entry,

    // BUSY WAYS
    input  logic [FilterResultPorts-1:0][FilterSetWidthMax-1:0] busy_query_set,
    output logic [FilterResultPorts-1:0][       FilterWays-1:0] busy_ways,

    // STATE
    output logic [TRACKERS-1:0]                pass_wait,
    output logic [TRACKERS-1:0]                passed,
    output logic [TRACKERS-1:0]                snoop_wait,
    output logic [TRACKERS-1:0]                merge_wait,
    output logic [TRACKERS-1:0]                merge_rejected,
    output logic [TRACKERS-1:0]                merge_first_in_slot,
    output logic [TRACKERS-1:0]                merge_second_in_slot,
    output logic [TRACKERS-1:0]                park_wait,      // the target waits for a parked writer
    output logic [TRACKERS-1:0]                parked,         // the writer's data waits in its slot
    output logic [TRACKERS-1:0]                release_ready,
    output logic [TRACKERS-1:0]                release_kept,
    output logic [TRACKERS-1:0]                answered,  // a parked writer's answer is sent
    output logic [TRACKERS-1:0]                resume_ready,
    output logic [TRACKERS-1:0]                merge_first_kept,
    output logic [TRACKERS-1:0]                merge_second_kept,
    output logic [TRACKERS-1:0]                merge_set_refused,  // a pass met a locked set
    output logic [TRACKERS-1:0]                dirty,
    output logic [TRACKERS-1:0]                line_poison,
    output logic [TRACKERS-1:0]                stale,
    output logic [TRACKERS-1:0]                dropped,
    output logic [TRACKERS-1:0]                read_inflight,
    output logic [TRACKERS-1:0]                read_held,
    output logic [TRACKERS-1:0]                waiter_valid,
    output logic [TRACKERS-1:0][EntryWidth-1:0] waiter,
    output grant_state_e [TRACKERS-1:0]        grant,
    output logic [TRACKERS-1:0][NumHosts-1:0]  snoop_hosts,
    output logic [TRACKERS-1:0][NumHosts-1:0]  snoop_excl,
    output logic [NumHosts-1:0][TRACKERS-1:0]  merge_open,  // a writeback of the host may merge
    output logic [TRACKERS-1:0]                merge_taken,  // first merge place taken
    output logic [TRACKERS-1:0]                pass_refused,  // a pass was refused since allocation

    // PER-PORT ANSWERS
    output logic [FilterResultPorts-1:0]                 result_reject,  // routed merge dropped now
    output logic [FilterResultPorts-1:0]                 result_own_stale,
    output logic [2*FilterResultPorts-1:0]                 stale_log_valid,
    output logic [2*FilterResultPorts-1:0][EntryWidth-1:0] stale_log_entry,
    output logic [NumMergePorts-1:0]                     merge_done_valid,
    output logic [NumMergePorts-1:0][EntryWidth-1:0]     merge_done_entry
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);
  localparam int unsigned HostWidth = $clog2(NumHosts);
  localparam int unsigned DigitWidth = EntryWidth / 2;
  localparam int unsigned DigitValues = 1 << DigitWidth;

  // Merge bookkeeping of a target entry. The first place is judged by the
  // target's pass, the second place by its own route after that pass.
  logic [TRACKERS-1:0]                 merge_taken_q;
  logic [TRACKERS-1:0]                 merge_second_taken;
  logic [TRACKERS-1:0]                 merge_second_early;  // landed before the pass, no live snoop
  logic [TRACKERS-1:0][EntryWidth-1:0] merge_second_writer;
  logic [TRACKERS-1:0][1:0]            merge_pending;  // merged writers not yet filled
  logic [TRACKERS-1:0]                 merge_routed;
  logic [TRACKERS-1:0]                 merge_bad;      // the writer was found stale at its route
  logic [TRACKERS-1:0]                 merge_confirmed;  // the first place is kept
  logic [TRACKERS-1:0]                 merge_second_kept_q;
  logic [TRACKERS-1:0]                 first_set_open;   // the writer had not answered the INV_SET
  logic [TRACKERS-1:0]                 second_set_open;
  logic [TRACKERS-1:0]                 set_refused_q;
  logic [TRACKERS-1:0]                 first_parked_q;   // the place waits in its writer's slot
  logic [TRACKERS-1:0]                 second_parked_q;
  logic [TRACKERS-1:0]                 first_slot_q;     // the slot holds the place's data
  logic [TRACKERS-1:0]                 second_slot_q;
  logic [TRACKERS-1:0]                 first_lost_q;     // overwritten before it was judged
  logic [TRACKERS-1:0]                 second_lost_q;
  logic [TRACKERS-1:0]                 park_wait_q;
  logic [TRACKERS-1:0]                 park_ready_q;     // the kept parked writer has retired
  logic [TRACKERS-1:0][EntryWidth-1:0] park_writer;
  logic [TRACKERS-1:0]                 doubt_q;          // a place was dropped for want of room
  logic [TRACKERS-1:0]                 parked_q;         // writer side
  logic [TRACKERS-1:0]                 release_q;
  logic [TRACKERS-1:0]                 release_kept_q;
  logic [TRACKERS-1:0]                 answered_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic [TRACKERS-1:0]                 first_judge;      // a place is judged in this cycle
  logic [TRACKERS-1:0]                 second_judge;
  /* verilator lint_on UNUSEDSIGNAL */

  // Writeback side
  logic [TRACKERS-1:0]                 check_live;
  logic [TRACKERS-1:0]                 not_exclusive;
  logic [TRACKERS-1:0][ HostWidth-1:0] merge_host;
  logic [TRACKERS-1:0][EntryWidth-1:0] merged_writer;

  // Merged writer side
  logic [TRACKERS-1:0]                 merged;
  logic [TRACKERS-1:0][EntryWidth-1:0] merged_into;

  // Merge decisions of the link stage, applied one cycle later
  logic [NumLanes-1:0]                 merge_staged_q;
  logic [NumLanes-1:0][EntryWidth-1:0] merge_target_q;
  logic [NumLanes-1:0][EntryWidth-1:0] merge_writer_q;
  logic [NumLanes-1:0][DigitValues-1:0] first_high_q;
  logic [NumLanes-1:0][DigitValues-1:0] first_low_q;
  logic [NumLanes-1:0][DigitValues-1:0] second_high_q;
  logic [NumLanes-1:0][DigitValues-1:0] second_low_q;
  logic [TRACKERS-1:0]                 first_staged;   // a staged merge takes the first place
  logic [TRACKERS-1:0]                 second_staged;  // a staged merge takes the second place
  logic [TRACKERS-1:0][ HostWidth-1:0] first_host;
  logic [TRACKERS-1:0]                 merge_wait_q;

  // Writeback routes, applied one cycle later
  logic [NumLanes-1:0]                 route_staged_q;
  logic [NumLanes-1:0][EntryWidth-1:0] route_writer_q;
  logic [NumLanes-1:0][EntryWidth-1:0] route_target_q;
  logic [NumLanes-1:0]                 route_merge_q;
  logic [NumLanes-1:0]                 route_second_q;
  logic [NumLanes-1:0]                 route_land_q;
  logic [NumLanes-1:0]                 route_stale_q;
  logic [NumLanes-1:0]                 route_kept_q;
  logic [NumLanes-1:0]                 route_live_q;
  logic [NumLanes-1:0]                 route_set_open_q;
  logic [NumLanes-1:0]                 route_park_q;
  logic [NumLanes-1:0]                 route_doubt_q;
  logic [NumLanes-1:0]                 route_poison_q;
  logic [TRACKERS-1:0]                 dirty_q;
  logic [TRACKERS-1:0]                 line_poison_q;
  logic [TRACKERS-1:0]                 dropped_q;
  logic [TRACKERS-1:0]                 check_live_q;

  // Merge verdicts of the pass results, applied one cycle later
  logic [FilterResultPorts-1:0]                 reject_staged_q;
  logic [FilterResultPorts-1:0]                 verdict_staged_q;
  logic [FilterResultPorts-1:0]                 doubt_staged_q;
  logic [FilterResultPorts-1:0]                 first_kept_staged_q;
  logic [FilterResultPorts-1:0]                 first_drop_staged_q;
  logic [FilterResultPorts-1:0]                 second_kept_staged_q;
  logic [FilterResultPorts-1:0]                 second_judged_staged_q;
  logic [FilterResultPorts-1:0][EntryWidth-1:0] verdict_entry_q;
  logic [FilterResultPorts-1:0]                 park_kept_staged_q;
  logic [FilterResultPorts-1:0]                 park_stale_staged_q;
  logic [FilterResultPorts-1:0][EntryWidth-1:0] park_writer_q;
  logic [TRACKERS-1:0]                          merge_rejected_q;

  // Writer fills, counted one cycle later
  logic [NumLanes-1:0]                 fill_merged_q;
  logic [NumLanes-1:0][EntryWidth-1:0] fill_target_q;

  // Busy ways
  logic [TRACKERS-1:0]                        hold_valid;
  logic [TRACKERS-1:0][FilterSetWidthMax-1:0] hold_set;
  logic [TRACKERS-1:0][   FilterWayWidth-1:0] hold_way;

  // MERGE STAGES
  ak_tracker_merge_stage #(
      .TRACKERS(TRACKERS)
  ) u_merge_stage (
      .clk                (clk),
      .rst_n              (rst_n),
      .result_done        (result_done),
      .result_stale       (result_stale),
      .result_retry       (result_retry),
      .result             (result),
      .merge_valid        (merge_valid),
      .merge_second       (merge_second),
      .merge_target       (merge_target),
      .merge_writer       (merge_writer),
      .route_valid        (route_valid),
      .route_writer       (route_writer),
      .route_target       (route_target),
      .route_merge        (route_merge),
      .route_second       (route_second),
      .route_land         (route_land),
      .route_stale        (route_stale),
      .route_kept         (route_kept),
      .route_live         (route_live),
      .route_set_open     (route_set_open),
      .route_park         (route_park),
      .route_doubt        (route_doubt),
      .route_poison       (route_poison),
      .fill_valid         (fill_valid),
      .fill_entry         (fill_entry),
      .merge_taken_q      (merge_taken_q),
      .merge_host         (merge_host),
      .merged_writer      (merged_writer),
      .merge_second_writer(merge_second_writer),
      .merge_second_early (merge_second_early),
      .merge_routed       (merge_routed),
      .merge_bad          (merge_bad),
      .merge_confirmed    (merge_confirmed),
      .merge_second_kept  (merge_second_kept),
      .merge_set_refused  (set_refused_q),
      .first_set_open     (first_set_open),
      .second_set_open    (second_set_open),
      .first_parked       (first_parked_q),
      .second_parked      (second_parked_q),
      .first_in_slot      (first_slot_q),
      .second_in_slot     (second_slot_q),
      .first_lost         (first_lost_q),
      .second_lost        (second_lost_q),
      .check_live_q       (check_live_q),
      .merge_pending      (merge_pending),
      .merged             (merged),
      .merged_into        (merged_into),
      .merge_staged_q     (merge_staged_q),
      .merge_target_q     (merge_target_q),
      .merge_writer_q     (merge_writer_q),
      .first_high_q       (first_high_q),
      .first_low_q        (first_low_q),
      .second_high_q      (second_high_q),
      .second_low_q       (second_low_q),
      .route_staged_q     (route_staged_q),
      .route_writer_q     (route_writer_q),
      .route_target_q     (route_target_q),
      .route_merge_q      (route_merge_q),
      .route_second_q     (route_second_q),
      .route_land_q       (route_land_q),
      .route_stale_q      (route_stale_q),
      .route_kept_q       (route_kept_q),
      .route_live_q       (route_live_q),
      .route_set_open_q   (route_set_open_q),
      .route_park_q       (route_park_q),
      .route_doubt_q      (route_doubt_q),
      .route_poison_q     (route_poison_q),
      .reject_staged_q    (reject_staged_q),
      .verdict_staged_q   (verdict_staged_q),
      .doubt_staged_q     (doubt_staged_q),
      .first_kept_staged_q   (first_kept_staged_q),
      .first_drop_staged_q   (first_drop_staged_q),
      .second_kept_staged_q  (second_kept_staged_q),
      .second_judged_staged_q(second_judged_staged_q),
      .verdict_entry_q    (verdict_entry_q),
      .park_kept_staged_q (park_kept_staged_q),
      .park_stale_staged_q(park_stale_staged_q),
      .park_writer_q      (park_writer_q),
      .fill_merged_q      (fill_merged_q),
      .fill_target_q      (fill_target_q),
      .result_reject      (result_reject),
      .result_own_stale   (result_own_stale),
      .stale_log_valid    (stale_log_valid),
      .stale_log_entry    (stale_log_entry),
      .merge_done_valid   (merge_done_valid),
      .merge_done_entry   (merge_done_entry)
  );

  // Staged merges count as taken places until they are applied.
  assign merge_wait  = merge_wait_q | first_staged | second_staged;
  assign merge_taken = merge_taken_q | first_staged;

  assign stale = dropped | (not_exclusive & ~check_live);
  assign merge_set_refused = set_refused_q;

  // LANDING
  // A dirty line may land only while no memory read of the entry can still
  // write the slot. A read that is still queued is skipped when it leaves.
  always_comb begin
    land_ready = land_valid && !read_inflight[IndexWidth'(land_entry)];
    for (int channel = 0; channel < NumMemChannels; channel++) begin
      if (read_pop_valid[channel] && read_pop_entry[channel] == land_entry) begin
        land_ready = 1'b0;
      end
    end
  end

  // PER-ENTRY STATE
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : g_entry
    logic                         alloc_hit;
    logic                         internal_hit;
    logic                         activate_hit;
    logic                         done_hit;
    logic                         land_hit;
    logic                         result_hit;
    logic         [NumHosts-1:0]  result_snoop_hosts;
    logic         [NumHosts-1:0]  result_snoop_excl;
    grant_state_e                 result_grant;
    logic                         result_holds;
    logic [FilterSetWidthMax-1:0] result_set;
    logic [FilterWayWidth-1:0]    result_way;
    logic                         reject_now;
    logic                         reject_kept;
    logic                         own_stale_now;
    logic                         verdict_now;
    logic                         doubt_poison_now;
    logic                         first_kept_now;
    logic                         first_drop_now;
    logic                         second_kept_now;
    logic                         second_judged_now;
    logic                         refused_now;
    logic                         locked_now;
    logic                         result_merge_now;
    logic                         hold_read_now;
    logic                         merge_hit;
    logic                         second_hit;
    logic         [EntryWidth-1:0] second_writer_now;
    logic                   [1:0] merge_hits;
    logic                   [1:0] merge_fills;
    logic         [HostWidth-1:0] merge_host_now;
    logic         [EntryWidth-1:0] merge_writer_now;
    logic                         writer_hit;
    logic         [EntryWidth-1:0] writer_target_now;
    logic                         route_target_hit;
    logic                         route_land_now;
    logic                         route_second_now;
    logic                         second_land_now;
    logic                         first_land_now;
    logic                         route_park_now;
    logic                         route_doubt_hit;
    logic                         route_writer_park;
    logic                         park_kept_now;
    logic                         park_stale_now;
    logic         [EntryWidth-1:0] park_writer_now;
    logic                         release_now;
    logic                         release_kept_now;
    logic                         event_hit;
    logic                         resume_hit;
    logic                         park_retire_now;
    logic                         place_parked;
    logic                         answer_hit;
    logic                         route_stale_now;
    logic                         route_kept_now;
    logic                         route_open_now;
    logic                         second_route_own;
    logic                         route_poison_now;
    logic                         route_writer_stale;
    logic                         route_writer_hit;
    logic                         route_writer_live;
    logic                         merge_done_hit;
    logic                         issue_hit;
    logic                         real_hit;
    logic                         real_poison;
    logic                         retire_hit;
    logic                         poison_next;

    // EVENT DECODE
    always_comb begin
      alloc_hit = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        alloc_hit = alloc_hit || (alloc_fire[lane] && alloc_entry[lane] == EntryWidth'(entry));
      end
      internal_hit = internal_fire && alloc_entry[NumLanes-1] == EntryWidth'(entry);

      activate_hit = 1'b0;
      for (int port = 0; port < NumHeadPorts; port++) begin
        activate_hit = activate_hit ||
            (activate_valid[port] && activate_entry[port] == EntryWidth'(entry));
      end

      result_hit         = 1'b0;
      result_snoop_hosts = '0;
      result_snoop_excl  = '0;
      result_grant       = GrantI;
      result_holds       = 1'b0;
      result_set         = '0;
      result_way         = '0;
      own_stale_now      = 1'b0;
      for (int port = 0; port < FilterResultPorts; port++) begin
        if (result_done[port] && result[port].entry == EntryWidth'(entry)) begin
          result_hit         = 1'b1;
          result_snoop_hosts = result[port].snoop_hosts;
          result_snoop_excl  = result[port].snoop_excl;
          result_grant       = result[port].grant;
          result_holds       = result[port].holds_way;
          result_set         = result[port].set;
          result_way         = result[port].way;
          own_stale_now      = result_stale[port];
        end
      end

      refused_now      = 1'b0;
      locked_now       = 1'b0;
      result_merge_now = 1'b0;
      for (int port = 0; port < FilterResultPorts; port++) begin
        if (result[port].entry == EntryWidth'(entry)) begin
          refused_now = refused_now || result_retry[port];
          locked_now  = locked_now ||
              (result_retry[port] && result[port].status inside {PassLocked, PassSetErr});
          result_merge_now = result_merge_now || (result_done[port] && result_merge[port]);
        end
      end

      reject_now        = 1'b0;
      verdict_now       = 1'b0;
      doubt_poison_now  = 1'b0;
      first_kept_now    = 1'b0;
      first_drop_now    = 1'b0;
      second_kept_now   = 1'b0;
      second_judged_now = 1'b0;
      park_kept_now    = 1'b0;
      park_stale_now   = 1'b0;
      park_writer_now  = '0;
      release_now      = 1'b0;
      release_kept_now = 1'b0;
      for (int port = 0; port < FilterResultPorts; port++) begin
        if (verdict_entry_q[port] == EntryWidth'(entry)) begin
          park_kept_now   = park_kept_now || park_kept_staged_q[port];
          park_stale_now  = park_stale_now || park_stale_staged_q[port];
          park_writer_now = park_writer_q[port];
        end
        if ((park_kept_staged_q[port] || park_stale_staged_q[port]) &&
            park_writer_q[port] == EntryWidth'(entry)) begin
          release_now      = 1'b1;
          release_kept_now = park_kept_staged_q[port];
        end
      end

      event_hit  = park_event_valid && park_event_entry == EntryWidth'(entry);
      answer_hit = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        answer_hit = answer_hit ||
            (response_sent[lane] && response_sent_entry[lane] == EntryWidth'(entry));
      end
      resume_hit = event_hit && !park_event_release;

      for (int port = 0; port < FilterResultPorts; port++) begin
        if (verdict_entry_q[port] == EntryWidth'(entry)) begin
          reject_now        = reject_now || reject_staged_q[port];
          verdict_now       = verdict_now || verdict_staged_q[port];
          doubt_poison_now  = doubt_poison_now || doubt_staged_q[port];
          first_kept_now    = first_kept_now || first_kept_staged_q[port];
          first_drop_now    = first_drop_now || first_drop_staged_q[port];
          second_kept_now   = second_kept_now || second_kept_staged_q[port];
          second_judged_now = second_judged_now || second_judged_staged_q[port];
        end
      end

      done_hit = done_valid && done.entry == EntryWidth'(entry);
      land_hit = land_ready && land_entry == EntryWidth'(entry);

      merge_hit         = 1'b0;
      second_hit        = 1'b0;
      second_writer_now = '0;
      merge_hits        = '0;
      merge_host_now    = '0;
      merge_writer_now  = '0;
      writer_hit        = 1'b0;
      writer_target_now = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (first_high_q[lane][entry/DigitValues] && first_low_q[lane][entry%DigitValues]) begin
          merge_hits       = merge_hits + 2'd1;
          merge_hit        = 1'b1;
          merge_host_now   = HostWidth'(lane);
          merge_writer_now = merge_writer_q[lane];
        end
        if (second_high_q[lane][entry/DigitValues] && second_low_q[lane][entry%DigitValues]) begin
          merge_hits        = merge_hits + 2'd1;
          second_hit        = 1'b1;
          second_writer_now = merge_writer_q[lane];
        end
        if (merge_staged_q[lane] && merge_writer_q[lane] == EntryWidth'(entry)) begin
          writer_hit        = 1'b1;
          writer_target_now = merge_target_q[lane];
        end
      end

      route_target_hit   = 1'b0;
      route_park_now     = 1'b0;
      route_doubt_hit    = 1'b0;
      route_writer_park  = 1'b0;
      route_land_now     = 1'b0;
      route_second_now   = 1'b0;
      route_stale_now    = 1'b0;
      route_kept_now     = 1'b0;
      route_open_now     = 1'b0;
      second_route_own = 1'b0;
      route_poison_now   = 1'b0;
      route_writer_stale = 1'b0;
      route_writer_hit   = 1'b0;
      route_writer_live  = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (route_staged_q[lane] && route_merge_q[lane] &&
            route_target_q[lane] == EntryWidth'(entry)) begin
          route_target_hit = 1'b1;
          route_park_now   = route_park_q[lane];
          route_land_now   = route_land_q[lane];
          route_second_now = route_second_q[lane];
          route_stale_now  = route_stale_q[lane];
          route_kept_now   = route_kept_q[lane];
          route_open_now   = route_set_open_q[lane];
          route_poison_now = route_poison_q[lane];
        end
        // A second place that does not land routes to its own slot.
        if (route_staged_q[lane] && route_second_q[lane] && !route_merge_q[lane] &&
            route_target_q[lane] == EntryWidth'(entry)) begin
          second_route_own = 1'b1;
        end
        if (route_staged_q[lane] && route_doubt_q[lane] &&
            route_target_q[lane] == EntryWidth'(entry)) begin
          route_doubt_hit = 1'b1;
        end
        if (route_staged_q[lane] && route_writer_q[lane] == EntryWidth'(entry)) begin
          route_writer_hit   = 1'b1;
          route_writer_park  = route_park_q[lane];
          route_writer_stale = route_stale_q[lane];
          route_writer_live  = route_live_q[lane];
        end
      end

      // A second place that lands beside a failed first place keeps its data.
      second_land_now = route_target_hit && route_second_now && route_land_now;
      first_land_now  = route_target_hit && !route_second_now && route_land_now;
      reject_kept     = reject_now && !second_land_now && !first_land_now;
      place_parked    = first_parked_q[entry] || second_parked_q[entry] ||
          (route_target_hit && route_park_now);

      // A parked writer always retires through the retire queue.
      park_retire_now = retire_valid[RetireQueuePort] &&
          retire_entry[RetireQueuePort] == park_writer[entry];

      merge_done_hit = 1'b0;
      for (int port = 0; port < NumMergePorts; port++) begin
        merge_done_hit = merge_done_hit ||
            (merge_done_valid[port] && merge_done_entry[port] == EntryWidth'(entry));
      end

      // The read of a pass waits while a merged writeback still writes the
      // slot. The entry's own flags decide it, so no select over every entry
      // feeds this write.
      hold_read_now = read_needed[entry] &&
          (((merge_wait_q[entry] || merge_hit || second_hit || result_merge_now) && !merge_done_hit) ||
           (park_wait_q[entry] && !resume_hit) || park_kept_now || park_stale_now || place_parked);

      merge_fills = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (fill_merged_q[lane] && fill_target_q[lane] == EntryWidth'(entry)) begin
          merge_fills = merge_fills + 2'd1;
        end
      end

      issue_hit   = 1'b0;
      real_hit    = 1'b0;
      real_poison = 1'b0;
      for (int channel = 0; channel < NumMemChannels; channel++) begin
        issue_hit = issue_hit ||
            (read_issue_valid[channel] && read_issue_entry[channel] == EntryWidth'(entry));
        if (read_real_valid[channel] && read_real_entry[channel] == EntryWidth'(entry)) begin
          real_hit    = 1'b1;
          real_poison = read_real_poison[channel];
        end
      end

      retire_hit = 1'b0;
      for (int port = 0; port < NUM_RETIRE; port++) begin
        retire_hit = retire_hit || (retire_valid[port] && retire_entry[port] == EntryWidth'(entry));
      end
    end

    assign first_staged[entry] = merge_hit;
    assign second_staged[entry] = second_hit;
    assign first_host[entry] = merge_hit ? merge_host_now : merge_host[entry];
    assign dirty[entry] = doubt_q[entry] || route_doubt_hit ||
        (!reject_kept && (dirty_q[entry] || (route_target_hit && route_land_now)));
    assign line_poison[entry] = doubt_q[entry] || route_doubt_hit || doubt_poison_now || (!reject_kept &&
        ((route_target_hit && route_land_now) ? route_poison_now : line_poison_q[entry]));
    assign merge_rejected[entry] = merge_rejected_q[entry] || verdict_now;
    assign merge_first_in_slot[entry] = first_land_now ||
        (first_slot_q[entry] && !reject_kept && !second_land_now);
    assign merge_second_in_slot[entry] = second_land_now ||
        (second_slot_q[entry] && !reject_kept && !first_land_now);

    // Parked writebacks
    // A target with a parked place waits from its route to its resume,
    // so its pass never reads memory before the verdict is known.
    assign park_wait[entry]     = park_wait_q[entry] || park_kept_now || park_stale_now ||
        place_parked;
    assign parked[entry]        = parked_q[entry] || (route_writer_hit && route_writer_park);
    assign release_ready[entry] = release_q[entry] && answered_q[entry];
    assign answered[entry]      = answered_q[entry];
    assign release_kept[entry]  = release_kept_q[entry];
    assign resume_ready[entry]  = park_wait_q[entry] && park_ready_q[entry] && !merge_wait_q[entry];
    assign merge_first_kept[entry] = merge_confirmed[entry] || first_kept_now ||
        (route_target_hit && !route_second_now && route_kept_now);
    assign merge_second_kept[entry] = merge_second_kept_q[entry] || second_kept_now ||
        (second_land_now && route_kept_now);

    // Judgements of the two places
    assign first_judge[entry] = first_kept_now || first_drop_now ||
        (route_target_hit && !route_second_now && (route_kept_now || route_stale_now));
    assign second_judge[entry] = second_judged_now || second_route_own ||
        (route_target_hit && route_second_now && route_kept_now);
    assign dropped[entry] = route_writer_hit ? route_writer_stale : dropped_q[entry];
    assign check_live[entry] = route_writer_hit ? route_writer_live : check_live_q[entry];

    // LINE POISON
    // A landed line, then memory data, then a timeout, in the order they can
    // happen. A rejected merge leaves the slot to the memory read. The staged
    // route and verdict come from the cycle before.
    always_comb begin
      poison_next = line_poison_q[entry];
      if (route_target_hit && route_land_now) begin
        poison_next = route_poison_now;
      end
      if (reject_kept) begin
        poison_next = 1'b0;
      end
      if (doubt_poison_now) begin
        poison_next = 1'b1;
      end
      if (real_hit) begin
        poison_next = poison_next || real_poison;
      end
      if (done_hit) begin
        if (done.timed_out && !done_write) begin
          poison_next = 1'b1;
        end else if (done.dirty) begin
          poison_next = done.poison;
        end
      end
    end

    // FLAGS
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pass_wait[entry]           <= 1'b0;
        passed[entry]              <= 1'b0;
        snoop_wait[entry]          <= 1'b0;
        merge_wait_q[entry]        <= 1'b0;
        merge_taken_q[entry]       <= 1'b0;
        merge_second_taken[entry]  <= 1'b0;
        first_parked_q[entry]      <= 1'b0;
        second_parked_q[entry]     <= 1'b0;
        first_slot_q[entry]        <= 1'b0;
        second_slot_q[entry]       <= 1'b0;
        first_lost_q[entry]        <= 1'b0;
        second_lost_q[entry]       <= 1'b0;
        park_wait_q[entry]         <= 1'b0;
        park_ready_q[entry]        <= 1'b0;
        doubt_q[entry]             <= 1'b0;
        parked_q[entry]            <= 1'b0;
        release_q[entry]           <= 1'b0;
        release_kept_q[entry]      <= 1'b0;
        answered_q[entry]          <= 1'b0;
        merge_second_early[entry]  <= 1'b0;
        pass_refused[entry]        <= 1'b0;
        merge_pending[entry]       <= '0;
        merge_routed[entry]        <= 1'b0;
        merge_bad[entry]           <= 1'b0;
        merge_confirmed[entry]     <= 1'b0;
        merge_second_kept_q[entry] <= 1'b0;
        first_set_open[entry]      <= 1'b0;
        second_set_open[entry]     <= 1'b0;
        set_refused_q[entry]       <= 1'b0;
        merge_rejected_q[entry]    <= 1'b0;
        merged[entry]              <= 1'b0;
        dirty_q[entry]             <= 1'b0;
        line_poison_q[entry]       <= 1'b0;
        dropped_q[entry]           <= 1'b0;
        check_live_q[entry]        <= 1'b0;
        not_exclusive[entry]       <= 1'b0;
        read_inflight[entry]       <= 1'b0;
        read_held[entry]           <= 1'b0;
        hold_valid[entry]          <= 1'b0;
        waiter_valid[entry]        <= 1'b0;
      end else if (alloc_hit) begin
        pass_wait[entry]           <= 1'b0;
        passed[entry]              <= 1'b0;
        snoop_wait[entry]          <= 1'b0;
        merge_wait_q[entry]        <= 1'b0;
        merge_taken_q[entry]       <= 1'b0;
        merge_second_taken[entry]  <= 1'b0;
        first_parked_q[entry]      <= 1'b0;
        second_parked_q[entry]     <= 1'b0;
        first_slot_q[entry]        <= 1'b0;
        second_slot_q[entry]       <= 1'b0;
        first_lost_q[entry]        <= 1'b0;
        second_lost_q[entry]       <= 1'b0;
        park_wait_q[entry]         <= 1'b0;
        park_ready_q[entry]        <= 1'b0;
        doubt_q[entry]             <= 1'b0;
        parked_q[entry]            <= 1'b0;
        release_q[entry]           <= 1'b0;
        release_kept_q[entry]      <= 1'b0;
        answered_q[entry]          <= 1'b0;
        merge_second_early[entry]  <= 1'b0;
        pass_refused[entry]        <= 1'b0;
        merge_pending[entry]       <= '0;
        merge_routed[entry]        <= 1'b0;
        merge_bad[entry]           <= 1'b0;
        merge_confirmed[entry]     <= 1'b0;
        merge_second_kept_q[entry] <= 1'b0;
        first_set_open[entry]      <= 1'b0;
        second_set_open[entry]     <= 1'b0;
        set_refused_q[entry]       <= 1'b0;
        merge_rejected_q[entry]    <= 1'b0;
        merged[entry]              <= 1'b0;
        dirty_q[entry]             <= 1'b0;
        line_poison_q[entry]       <= 1'b0;
        dropped_q[entry]           <= 1'b0;
        check_live_q[entry]        <= 1'b0;
        not_exclusive[entry]       <= 1'b0;
        read_inflight[entry]       <= 1'b0;
        read_held[entry]           <= 1'b0;
        hold_valid[entry]          <= internal_hit;
        waiter_valid[entry]        <= internal_hit;
      end else begin
        line_poison_q[entry] <= poison_next;

        if (activate_hit) begin
          pass_wait[entry] <= 1'b1;
        end

        // A staged route or verdict is older than the events of this cycle.
        // A landed second place keeps a later first-place route from landing
        // and its data from being cleared when the first place fails.
        if (route_target_hit && !route_second_now) begin
          merge_routed[entry]    <= 1'b1;
          merge_bad[entry]       <= route_stale_now;
          merge_confirmed[entry] <= route_kept_now;
          first_set_open[entry]  <= route_open_now;
        end
        if (first_kept_now) begin
          merge_confirmed[entry] <= 1'b1;
        end
        if (first_drop_now) begin
          merge_bad[entry] <= 1'b1;
        end
        if (second_judged_now) begin
          merge_second_early[entry] <= 1'b0;
        end
        if (second_kept_now) begin
          merge_second_kept_q[entry] <= 1'b1;
        end
        if (route_target_hit && route_land_now) begin
          dirty_q[entry] <= 1'b1;
        end
        if (second_land_now) begin
          merge_second_early[entry]  <= !route_kept_now;
          merge_second_kept_q[entry] <= route_kept_now;
          second_set_open[entry]     <= route_open_now;
        end
        if (route_writer_hit) begin
          dropped_q[entry]    <= route_writer_stale;
          check_live_q[entry] <= route_writer_live;
        end

        // PARKED PLACES
        // Only one place of a target can park, because a place parks only
        // while the other's data is in the slot.
        if (first_land_now) begin
          first_slot_q[entry]  <= 1'b1;
          second_slot_q[entry] <= 1'b0;
          if (second_slot_q[entry] && merge_second_early[entry]) begin
            second_lost_q[entry] <= 1'b1;
          end
        end else if (second_land_now) begin
          first_slot_q[entry]  <= 1'b0;
          second_slot_q[entry] <= 1'b1;
          if (first_slot_q[entry] && !merge_confirmed[entry]) begin
            first_lost_q[entry] <= 1'b1;
          end
        end else if (reject_kept) begin
          first_slot_q[entry]  <= 1'b0;
          second_slot_q[entry] <= 1'b0;
        end
        if (route_target_hit && route_park_now) begin
          first_parked_q[entry]  <= !route_second_now;
          second_parked_q[entry] <= route_second_now;
        end else if (park_kept_now || park_stale_now) begin
          first_parked_q[entry]  <= 1'b0;
          second_parked_q[entry] <= 1'b0;
        end
        if (route_doubt_hit) begin
          doubt_q[entry] <= 1'b1;
        end
        if (park_kept_now || park_stale_now) begin
          park_wait_q[entry]  <= 1'b1;
          park_ready_q[entry] <= park_stale_now;
        end else if (resume_hit) begin
          park_wait_q[entry]  <= 1'b0;
          park_ready_q[entry] <= 1'b0;
        end else if (park_wait_q[entry] && park_retire_now) begin
          park_ready_q[entry] <= 1'b1;
        end

        // Writer side
        if (route_writer_hit && route_writer_park) begin
          parked_q[entry] <= 1'b1;
        end else if (event_hit && park_event_release) begin
          parked_q[entry] <= 1'b0;
        end
        if (parked_q[entry] && answer_hit) begin
          answered_q[entry] <= 1'b1;
        end
        if (release_now) begin
          release_q[entry]      <= 1'b1;
          release_kept_q[entry] <= release_kept_now;
        end else if (event_hit && park_event_release) begin
          release_q[entry] <= 1'b0;
        end
        if (reject_kept) begin
          dirty_q[entry] <= 1'b0;
        end
        if (verdict_now) begin
          merge_rejected_q[entry] <= 1'b1;
        end

        if (result_hit) begin
          pass_wait[entry]  <= 1'b0;
          passed[entry]     <= 1'b1;
          snoop_wait[entry] <= result_snoop_hosts != '0;
          if (result_holds) begin
            hold_valid[entry] <= 1'b1;
          end
          if (own_stale_now) begin
            not_exclusive[entry] <= 1'b1;
          end
          if (hold_read_now) begin
            read_held[entry] <= 1'b1;
          end
        end
        if (refused_now) begin
          pass_refused[entry] <= 1'b1;
        end
        if (locked_now) begin
          set_refused_q[entry] <= 1'b1;
        end

        if (done_hit) begin
          snoop_wait[entry] <= 1'b0;
          if (done.timed_out && !done_write) begin
            dirty_q[entry] <= 1'b1;
          end
        end

        if (land_hit) begin
          dirty_q[entry] <= 1'b1;
        end

        merge_pending[entry] <= merge_pending[entry] + merge_hits - merge_fills;
        if (merge_hit || second_hit) begin
          merge_wait_q[entry] <= 1'b1;
        end
        if (merge_hit) begin
          merge_taken_q[entry] <= 1'b1;
        end
        if (second_hit) begin
          merge_second_taken[entry] <= 1'b1;
        end
        if (writer_hit) begin
          merged[entry] <= 1'b1;
        end

        if (((resume_hit && !merge_wait[entry]) || (merge_done_hit && !park_wait[entry])) &&
            !(result_hit && hold_read_now)) begin
          read_held[entry] <= 1'b0;
        end
        if (merge_done_hit) begin
          if (!merge_hit && !second_hit) begin
            merge_wait_q[entry] <= 1'b0;
          end
        end

        if (issue_hit) begin
          read_inflight[entry] <= 1'b1;
        end
        if (real_hit) begin
          read_inflight[entry] <= 1'b0;
        end

        if (retire_hit) begin
          hold_valid[entry] <= 1'b0;
        end
      end
    end

    // FIELDS
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_set[entry]            <= '0;
        hold_way[entry]            <= '0;
        waiter[entry]              <= '0;
        grant[entry]               <= GrantI;
        snoop_hosts[entry]         <= '0;
        snoop_excl[entry]          <= '0;
        merge_host[entry]          <= '0;
        merged_writer[entry]       <= '0;
        merge_second_writer[entry] <= '0;
        park_writer[entry]         <= '0;
        merged_into[entry]         <= '0;
      end else begin
        if (internal_hit) begin
          hold_set[entry]     <= internal_set;
          hold_way[entry]     <= internal_way;
          waiter[entry]       <= internal_waiter;
        end else if (result_hit && result_holds) begin
          hold_set[entry] <= result_set;
          hold_way[entry] <= result_way;
        end
        if (result_hit) begin
          grant[entry]       <= result_grant;
          snoop_hosts[entry] <= result_snoop_hosts;
          snoop_excl[entry]  <= result_snoop_excl;
        end
        if (merge_hit) begin
          merge_host[entry]   <= merge_host_now;
          merged_writer[entry] <= merge_writer_now;
        end
        if (second_hit) begin
          merge_second_writer[entry] <= second_writer_now;
        end
        if (park_kept_now) begin
          park_writer[entry] <= park_writer_now;
        end
        if (writer_hit) begin
          merged_into[entry] <= writer_target_now;
        end
      end
    end
  end

  // MERGE CANDIDATES
  // Each host has a place of its own, so a writeback from a host that does
  // not own the line cannot keep the owner's writeback from merging.
  always_comb begin
    for (int host = 0; host < NumHosts; host++) begin
      for (int entry = 0; entry < TRACKERS; entry++) begin
        merge_open[host][entry] =
            (!merge_taken[entry] ||
             (!merge_second_taken[entry] && !second_staged[entry] &&
              first_host[entry] != HostWidth'(host))) &&
            (pass_wait[entry] || (snoop_wait[entry] && snoop_hosts[entry][host]));
      end
    end
  end

  // BUSY WAYS
  // Every entry that holds a way is compared with each query set.
  always_comb begin
    for (int port = 0; port < FilterResultPorts; port++) begin
      busy_ways[port] = '0;
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (hold_valid[entry] && hold_set[entry] == busy_query_set[port]) begin
          busy_ways[port][hold_way[entry]] = 1'b1;
        end
      end
    end
  end

endmodule
