// Writeback and clean-eviction decisions at the link stage, and writeback routes.
module ak_tracker_writeback
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS = 256,
    parameter int unsigned HOSTS    = NumHosts
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input logic       [NumLanes-1:0] alloc_fire,
    input alloc_req_t [NumLanes-1:0] alloc_req,
    input alloc_req_t [NumLanes-1:0] compare_req,  // in the line CAM compare
    output logic      [NumLanes-1:0] room,         // a writeback may be allocated

    // LINK STAGE
    input logic [NumLanes-1:0]                 stage_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0] stage_entry,
    input logic [NumLanes-1:0][  TRACKERS-1:0] stage_member,
    input logic                                stage_pair,
    input logic                                first_head,  // lane 0 would head its line

    input logic [      NumHosts-1:0][  TRACKERS-1:0] merge_open,
    input logic [      TRACKERS-1:0]                 merge_taken,    // first place taken
    input logic [      TRACKERS-1:0]                 entry_claimed,
    input alloc_req_t [TRACKERS-1:0]                 entry_req,
    input logic [NumRetirePorts-1:0]                 wake_valid,
    input logic [NumRetirePorts-1:0][EntryWidth-1:0] wake_entry,

    // Pass results as the filter drives them, and the device-biased entry
    // that takes the lowest result slot the filter leaves empty.
    input logic           [FilterResultPorts-1:0] filter_result_valid,
    input filter_result_t [FilterResultPorts-1:0] filter_result,
    input logic                                   device_valid,
    input logic           [       EntryWidth-1:0] device_entry,

    output logic [NumLanes-1:0]                 transparent,
    output logic [NumLanes-1:0]                 solo_valid,
    output logic [NumLanes-1:0][EntryWidth-1:0] solo_entry,
    output logic [NumLanes-1:0]                 merge_valid,
    output logic [NumLanes-1:0]                 merge_second,
    output logic [NumLanes-1:0][EntryWidth-1:0] merge_target,
    output logic [NumLanes-1:0][EntryWidth-1:0] merge_writer,
    output logic [FilterResultPorts-1:0]        result_merge,  // the port's target merges now

    // ROUTE STAGE
    input logic [TRACKERS-1:0]                merge_rejected,   // the pass failed the first place
    input logic [TRACKERS-1:0]                merge_first_in_slot,  // the slot holds that place's data
    input logic [TRACKERS-1:0]                merge_second_in_slot,
    input logic [TRACKERS-1:0]                merge_first_kept,
    input logic [TRACKERS-1:0]                merge_second_kept,
    input logic [TRACKERS-1:0]                merge_set_refused,  // refused by a locked set
    input logic [TRACKERS-1:0]                entry_passed,
    input logic [TRACKERS-1:0]                entry_refused,
    input logic [TRACKERS-1:0][NumHosts-1:0]  entry_snoop_hosts,
    input logic [NumLanes-1:0]                park_room,
    input logic [TRACKERS-1:0]                read_inflight,
    input logic [NumMemChannels-1:0]                 read_pop_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] read_pop_entry,

    output logic                     wb_check_valid,
    output logic [     NumHosts-1:0] wb_check_host,
    output logic [LineAddrWidth-1:0] wb_check_line,
    input  logic                     wb_check_live,
    input  logic                     wb_check_line_live,
    input  logic                     wb_check_quarantined,
    input  logic                     wb_check_set_answered,

    output logic [NumLanes-1:0]                 route_valid,
    output logic [NumLanes-1:0][EntryWidth-1:0] route_writer,
    output logic [NumLanes-1:0][EntryWidth-1:0] route_target,
    output logic [NumLanes-1:0][EntryWidth-1:0] route_slot,
    output logic [NumLanes-1:0]                 route_merge,
    output logic [NumLanes-1:0]                 route_second,
    output logic [NumLanes-1:0]                 route_land,
    output logic [NumLanes-1:0]                 route_stale,
    output logic [NumLanes-1:0]                 route_kept,    // judged and kept at the route
    output logic [NumLanes-1:0]                 route_live,
    output logic [NumLanes-1:0]                 route_set_open,  // may be judged at a locked refusal
    output logic [NumLanes-1:0]                 route_park,    // data waits in the writer's slot
    output logic [NumLanes-1:0]                 route_doubt,   // no room to park: dropped, line poisoned
    output logic [NumLanes-1:0]                 route_poison
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);
  localparam int unsigned RouteDepth = 4;
  localparam int unsigned CreditWidth = $clog2(RouteDepth + 1);

  typedef struct packed {
    logic [EntryWidth-1:0]    writer;
    logic                     merge;
    logic                     second;        // the other host holds the first place
    logic [EntryWidth-1:0]    target;
    logic                     target_write;  // the target keeps its own data
    logic                     poison;
    logic [LineAddrWidth-1:0] line;
  } route_t;

  // LINK STAGE REQUESTS
  logic    [NumLanes-1:0] stage_writeback_q;
  logic    [NumLanes-1:0] stage_evict_q;
  logic    [NumLanes-1:0] stage_poison_q;
  logic                   first_write_q;  // lane 0 is a full-line write
  logic    [NumLanes-1:0][LineAddrWidth-1:0] stage_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_write_q     <= 1'b0;
      stage_writeback_q <= '0;
      stage_evict_q     <= '0;
      stage_poison_q    <= '0;
      stage_line_q      <= '0;
    end else begin
      first_write_q <= is_write(compare_req[0].op);
      for (int lane = 0; lane < NumLanes; lane++) begin
        stage_writeback_q[lane] <= compare_req[lane].op == TrkWrEvict;
        stage_evict_q[lane]     <= compare_req[lane].op == TrkEvict;
        stage_poison_q[lane]    <= compare_req[lane].poison;
        stage_line_q[lane]      <= compare_req[lane].line;
      end
    end
  end

  // MERGE TARGET
  // The target is the active entry of the line: one that waits for its pass
  // or has a snoop to the writer's host outstanding. It becomes active in
  // this cycle if a wake-up or a same-cycle head on lane 0 names it, because
  // those set their flags only in the next cycle.
  typedef struct packed {
    logic                  merge;
    logic                  second;
    logic                  transparent;
    logic [EntryWidth-1:0] target;
    logic                  target_write;
    logic [FilterResultPorts-1:0] at_result;  // the target's pass is on this port now
  } decision_t;

  // Full-line writes keep their own data, so a writeback merged into one lands nothing.
  // A flip probe snoops no one, so its pass could never confirm a merged
  // writeback, and it is never a target.
  logic [TRACKERS-1:0] entry_write;
  logic [TRACKERS-1:0] entry_probe;

  always_comb begin
    for (int entry = 0; entry < TRACKERS; entry++) begin
      entry_write[entry] = is_write(entry_req[entry].op);
      entry_probe[entry] = entry_req[entry].op == TrkIntProbe;
    end
  end

  // Pass results of this cycle by entry. The valid bits arrive late and
  // decide where the device-biased entry goes, so every term is worked out
  // without them and they only select among the terms at the end of the
  // decision. A device result is PassDone with no holder to snoop.
  logic [FilterResultPorts-1:0]               device_slot;  // the device entry takes this slot if it is empty
  logic [FilterResultPorts-1:0]               result_ok;
  logic [FilterResultPorts-1:0][NumLanes-1:0] port_keeps;
  logic [FilterResultPorts-1:0][NumLanes-1:0] port_snoops;
  logic [FilterResultPorts-1:0][TRACKERS-1:0] result_at;
  logic [TRACKERS-1:0]                        device_at;

  always_comb begin
    for (int port = 0; port < FilterResultPorts; port++) begin
      device_slot[port] = device_valid;
      for (int lower = 0; lower < port; lower++) begin
        device_slot[port] = device_slot[port] && filter_result_valid[lower];
      end
      result_ok[port] = filter_result[port].status inside {PassDone, PassLockedWb};
      for (int lane = 0; lane < NumLanes; lane++) begin
        port_keeps[port][lane] =
            filter_result[port].status == PassDone && filter_result[port].snoop_excl[lane];
        port_snoops[port][lane] =
            filter_result[port].status == PassDone && filter_result[port].snoop_hosts[lane];
      end
      for (int entry = 0; entry < TRACKERS; entry++) begin
        result_at[port][entry] = result_ok[port] &&
            filter_result[port].entry == EntryWidth'(entry);
      end
    end
    for (int entry = 0; entry < TRACKERS; entry++) begin
      device_at[entry] = device_entry == EntryWidth'(entry);
    end
  end

  // Record builders take the whole result and use part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic decision_t decide(int lane, logic [TRACKERS-1:0] member,
                                       logic [TRACKERS-1:0] open, logic pair_head,
                                       logic [EntryWidth-1:0] pair_entry, logic pair_write,
                                       logic taken, logic taken_second,
                                       logic [EntryWidth-1:0] taken_target);
    /* verilator lint_on UNUSEDSIGNAL */
    decision_t             decision;
    logic [TRACKERS-1:0]   candidates;
    logic                  active;    // the line has an active entry
    logic                  found;
    logic                  second;
    logic [EntryWidth-1:0] target;
    logic                  target_write;
    logic                  spare;     // a wake-up or lane 0's new head, when none is active
    logic [EntryWidth-1:0] spare_entry;
    logic                  spare_write;
    logic                  result_now;
    logic                  result_keeps;
    logic                  result_snoops;
    logic [FilterResultPorts-1:0] result_port;
    logic [FilterResultPorts-1:0] filter_hit;
    logic                  device_hit;
    candidates = member & open & ~entry_probe;
    active = candidates != '0;
    target = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (candidates[entry]) begin
        target = target | EntryWidth'(entry);
      end
    end
    spare       = 1'b0;
    spare_entry = '0;
    spare_write = 1'b0;
    for (int port = 0; port < NumRetirePorts; port++) begin
      if (!spare && wake_valid[port] && member[IndexWidth'(wake_entry[port])] &&
          !entry_claimed[IndexWidth'(wake_entry[port])] &&
          !entry_probe[IndexWidth'(wake_entry[port])]) begin
        spare       = 1'b1;
        spare_entry = wake_entry[port];
        spare_write = entry_write[IndexWidth'(wake_entry[port])];
      end
    end
    if (!spare && pair_head) begin
      spare       = 1'b1;
      spare_entry = pair_entry;
      spare_write = pair_write;
    end
    found        = active || spare;
    target_write = active ? (candidates & entry_write) != '0 : spare_write;
    second       = (candidates & merge_taken) != '0;
    if (!active) begin
      target = spare_entry;
    end
    if (taken && target == taken_target) begin
      if (taken_second) begin
        found = 1'b0;
      end else begin
        second = 1'b1;
      end
    end

    // A pass of the target decided in this cycle takes a first place only if
    // the writer's host was the exclusive holder, and a second place only if
    // it snoops the writer's host. Either way the target then waits for a
    // snoop answer that comes after the writer's data.
    for (int port = 0; port < FilterResultPorts; port++) begin
      filter_hit[port] = active ? (candidates & result_at[port]) != '0 :
          result_ok[port] && filter_result[port].entry == spare_entry;
    end
    device_hit = active ? (candidates & device_at) != '0 : device_entry == spare_entry;

    result_keeps  = 1'b0;
    result_snoops = 1'b0;
    for (int port = 0; port < FilterResultPorts; port++) begin
      result_port[port] = filter_result_valid[port] ? filter_hit[port] :
          device_slot[port] && device_hit;
      result_keeps  = result_keeps ||
          (filter_result_valid[port] && filter_hit[port] && port_keeps[port][lane]);
      result_snoops = result_snoops ||
          (filter_result_valid[port] && filter_hit[port] && port_snoops[port][lane]);
    end
    result_now = result_port != '0;

    decision.merge = (lane < HOSTS) && stage_valid[lane] && stage_writeback_q[lane] && found &&
        (!result_now || (second ? result_snoops : result_keeps));
    decision.second = decision.merge && second;
    decision.transparent = decision.merge || ((lane < HOSTS) && stage_valid[lane] &&
        stage_evict_q[lane] && (member != '0 || pair_head || (lane > 0 && stage_pair)));
    decision.target = target;
    decision.target_write = target_write;
    decision.at_result = decision.merge ? result_port : '0;
    return decision;
  endfunction

  // Lane 1 is the younger of a same-cycle pair, so it sees lane 0's
  // decision and may take lane 0's new head as its target.
  decision_t first;
  decision_t second;

  always_comb begin
    first = decide(0, stage_member[0], merge_open[0], 1'b0, '0, 1'b0, 1'b0, 1'b0, '0);
  end

  always_comb begin
    second = decide(1, stage_member[1], merge_open[1],
                    stage_pair && !first.transparent && first_head, stage_entry[0],
                    first_write_q, first.merge, first.second, first.target);
  end

  logic [NumLanes-1:0][EntryWidth-1:0] target;
  logic [NumLanes-1:0]                 target_write;

  always_comb begin
    target_write = {second.target_write, first.target_write};
    merge_valid  = {second.merge, first.merge};
    merge_second = {second.second, first.second};
    transparent  = {second.transparent, first.transparent};
    target       = {second.target, first.target};
    merge_target = target;
    merge_writer = stage_entry;
    solo_valid   = transparent;
    solo_entry   = stage_entry;
    result_merge = second.at_result | first.at_result;
  end

  // ROUTE QUEUES
  // Every writeback waits here for its quarantine check and, when it merges,
  // for the target's slot to be free of memory reads.
  logic   [NumLanes-1:0]                  push_valid;
  route_t [NumLanes-1:0]                  push_route;
  logic   [NumLanes-1:0]                  head_valid;
  route_t [NumLanes-1:0]                  head_route;
  logic   [NumLanes-1:0]                  head_pop;
  logic   [NumLanes-1:0]                  checked_q;
  logic   [NumLanes-1:0]                  quarantined_q;
  logic   [NumLanes-1:0]                  live_q;
  logic   [NumLanes-1:0]                  line_live_q;
  logic   [NumLanes-1:0]                  locked_q;  // the target had met a locked set at the check
  logic   [NumLanes-1:0]                  answered_q;  // the writer had answered the set's INV_SET
  logic   [NumLanes-1:0]                  check_request;
  logic   [NumLanes-1:0]                  check_grant;
  logic                                   check_turn_q;
  logic   [NumLanes-1:0][CreditWidth-1:0] credit_q;
  logic   [NumLanes-1:0]                  room_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      push_valid[lane]              = (lane < HOSTS) && stage_valid[lane] && stage_writeback_q[lane];
      push_route[lane].writer       = stage_entry[lane];
      push_route[lane].merge        = merge_valid[lane];
      push_route[lane].second       = merge_second[lane];
      push_route[lane].target       = target[lane];
      push_route[lane].target_write = target_write[lane];
      push_route[lane].poison       = stage_poison_q[lane];
      push_route[lane].line         = stage_line_q[lane];
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_route_queue
    ak_fifo #(
        .WIDTH($bits(route_t)),
        .DEPTH(RouteDepth)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid[lane]),
        /* verilator lint_off PINCONNECTEMPTY */
        .push_ready(),  // the credit count keeps the queue from overflowing
        /* verilator lint_on PINCONNECTEMPTY */
        .push_data (push_route[lane]),
        .pop_valid (head_valid[lane]),
        .pop_ready (head_pop[lane]),
        .pop_data  (head_route[lane]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count     (),
        .full      (),
        .empty     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // QUARANTINE CHECK
  // One check a cycle, taken in turn when both lanes want it.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      check_request[lane] = head_valid[lane] && !checked_q[lane];
    end
    check_grant = '0;
    if (check_request[check_turn_q]) begin
      check_grant[check_turn_q] = 1'b1;
    end else if (check_request[!check_turn_q]) begin
      check_grant[!check_turn_q] = 1'b1;
    end
  end

  always_comb begin
    wb_check_valid = check_grant != '0;
    wb_check_host  = check_grant;
    wb_check_line  = check_grant[1] ? head_route[1].line : head_route[0].line;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_turn_q <= 1'b0;
    end else if (check_grant != '0) begin
      check_turn_q <= !check_grant[1];
    end
  end

  // ROUTE
  // A live INV of the line passes the check by itself. Otherwise a merge
  // stands only if the target's pass, when it has come, found the writer
  // exclusive. A merge in the second place without a live snoop waits for
  // the target's pass and stands only if that pass snoops the writer, whose
  // answer then comes after this data. It waits no longer once the target's
  // pass is refused, because the refusal may wait for a snoop answer of this
  // host that is held behind this writeback. It then lands at once and is
  // judged at the next pass or locked-set refusal.
  //
  // A writer with a live INV_SET, or one checked before the target's pass
  // first met a locked set, is judged under set invalidation. The set has
  // lost its record, so the first place of the two to be kept stands. A
  // writer checked after that refusal without a live INV_SET waits for the
  // next refusal by a locked set, or else the next pass judges it, because
  // a set error that has not locked the set may still clear. A writer that
  // had answered the INV_SET of the locked set at its check sent everything
  // it held before the answer, so the pass judges it in every case.
  //
  // A place not judged at its route parks when the slot holds the other
  // place's data: its data waits in the writer's own slot until the place
  // is judged, and a kept one is written to memory by the writer. A host
  // whose park limit is reached drops the writeback instead and poisons the
  // target's line, because either data may be the owner's. A parked route
  // still waits for the target's slot as a landing would, which keeps the
  // park decision off the queue's pop.
  //
  // A route waits out a pass result of its target, so that it is judged
  // either before the pass or after it. Lane 1 waits while lane 0 routes to
  // the same target, so the two places are never judged in one cycle.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic                  quarantined;
      logic                  live;
      logic                  line_live;
      logic                  locked;
      logic                  answered;
      logic                  rejected;
      logic                  set_judged;
      logic                  other_kept;
      logic                  judged;
      logic                  land;
      logic                  may_land;  // before the park decision
      logic                  pending;
      logic                  occupied;
      logic                  park;
      logic                  doubt;
      logic                  slot_free;
      logic                  decided;
      logic                  result_hit;
      logic [EntryWidth-1:0] slot_owner;
      slot_owner  = head_route[lane].target;
      quarantined = check_grant[lane] ? wb_check_quarantined : quarantined_q[lane];
      live        = check_grant[lane] ? wb_check_live : live_q[lane];
      line_live   = check_grant[lane] ? wb_check_line_live : line_live_q[lane];
      locked      = check_grant[lane] ? merge_set_refused[IndexWidth'(slot_owner)] :
          locked_q[lane];
      answered    = check_grant[lane] ? wb_check_set_answered : answered_q[lane];
      other_kept  = head_route[lane].second ? merge_first_kept[IndexWidth'(slot_owner)] :
          merge_second_kept[IndexWidth'(slot_owner)];
      set_judged  = head_route[lane].merge && !line_live &&
          (live || (merge_set_refused[IndexWidth'(slot_owner)] && !locked && !answered));
      rejected    = merge_rejected[IndexWidth'(slot_owner)] && head_route[lane].merge && !live;
      judged      = live || entry_passed[IndexWidth'(slot_owner)];
      decided     = 1'b1;
      if (head_route[lane].second) begin
        rejected = !live && entry_passed[IndexWidth'(slot_owner)] &&
            !entry_snoop_hosts[IndexWidth'(slot_owner)][lane];
        decided  = live || entry_passed[IndexWidth'(slot_owner)] ||
            entry_refused[IndexWidth'(slot_owner)];
      end
      if (set_judged) begin
        rejected = other_kept;
        judged   = 1'b1;
        decided  = 1'b1;
      end
      result_hit = device_valid && device_entry == slot_owner &&
          filter_result_valid != '1;
      for (int port = 0; port < FilterResultPorts; port++) begin
        result_hit = result_hit ||
            (filter_result_valid[port] && filter_result[port].entry == slot_owner);
      end
      land = head_route[lane].merge && !head_route[lane].target_write && !quarantined && !rejected;
      may_land = land;
      occupied = head_route[lane].second ? merge_first_in_slot[IndexWidth'(slot_owner)] :
          merge_second_in_slot[IndexWidth'(slot_owner)];
      pending = land && !judged;
      park    = pending && occupied && park_room[lane];
      doubt   = pending && occupied && !park_room[lane];
      land    = land && !park && !doubt;
      slot_free = !read_inflight[IndexWidth'(slot_owner)];
      for (int channel = 0; channel < NumMemChannels; channel++) begin
        if (read_pop_valid[channel] && read_pop_entry[channel] == slot_owner) begin
          slot_free = 1'b0;
        end
      end

      head_pop[lane]     = head_valid[lane] && (checked_q[lane] || check_grant[lane]) &&
          decided && (!may_land || slot_free) && !(head_route[lane].merge && result_hit);
      route_writer[lane] = head_route[lane].writer;
      route_target[lane] = slot_owner;
      route_slot[lane]   = land ? slot_owner : head_route[lane].writer;
      route_merge[lane]  = head_route[lane].merge && (!head_route[lane].second || land || park);
      route_second[lane] = head_route[lane].second;
      route_land[lane]   = land;
      route_stale[lane]  = quarantined || rejected || doubt;
      route_kept[lane]   = head_route[lane].merge && !quarantined && !rejected && judged;
      route_live[lane]   = live && !quarantined;
      route_set_open[lane] = !answered;
      route_park[lane]   = park;
      route_doubt[lane]  = doubt;
      route_poison[lane] = head_route[lane].poison;
    end

    if (head_pop[0] && head_route[0].merge && head_route[1].merge &&
        head_route[0].target == head_route[1].target) begin
      head_pop[1] = 1'b0;
    end
    route_valid = head_pop;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (head_pop[lane]) begin
          checked_q[lane] <= 1'b0;
        end else if (check_grant[lane]) begin
          checked_q[lane] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quarantined_q <= '0;
      live_q        <= '0;
      line_live_q   <= '0;
      locked_q      <= '0;
      answered_q    <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (check_grant[lane]) begin
          quarantined_q[lane] <= wb_check_quarantined;
          live_q[lane]        <= wb_check_live;
          line_live_q[lane]   <= wb_check_line_live;
          locked_q[lane]      <= merge_set_refused[IndexWidth'(head_route[lane].target)];
          answered_q[lane]    <= wb_check_set_answered;
        end
      end
    end
  end

  // CREDITS
  // A writeback holds a queue place from its allocation to its route.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '0;
      room_q   <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        logic [CreditWidth-1:0] next;
        next = credit_q[lane] +
            CreditWidth'(alloc_fire[lane] && alloc_req[lane].op == TrkWrEvict) -
            CreditWidth'(head_pop[lane]);
        credit_q[lane] <= next;
        room_q[lane]   <= (lane < HOSTS) && next < CreditWidth'(RouteDepth);
      end
    end
  end

  assign room = room_q;

endmodule
