// Filter pass issue, pass results, snoop issue and pending victim recalls.
module ak_tracker_pass
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS = 256,
    parameter int unsigned HOSTS    = NumHosts
) (
    input logic clk,
    input logic rst_n,

    input alloc_req_t [TRACKERS-1:0]               entry_req,
    input logic       [TRACKERS-1:0][NumHosts-1:0] entry_snoop_hosts,
    input logic       [TRACKERS-1:0][NumHosts-1:0] entry_snoop_excl,

    // PASS QUEUES
    input  logic [FilterBanks-1:0]                 queue_valid,
    input  logic [FilterBanks-1:0][EntryWidth-1:0] queue_entry,
    output logic [FilterBanks-1:0]                 queue_pop,

    // Head events may skip an empty pass queue.
    input  logic [NumHeadPorts-1:0]                 head_valid,
    input  logic [NumHeadPorts-1:0]                 head_early,   // may be a head, before the link answer
    input  logic [NumHeadPorts-1:0][EntryWidth-1:0] head_entry,
    input  logic [NumHeadPorts-1:0]                 head_device,
    output logic [NumHeadPorts-1:0]                 head_bypass,

    // DEVICE-BIASED ENTRIES
    input  logic                  device_valid,
    input  logic [EntryWidth-1:0] device_entry,
    output logic                  device_pop,

    // SNOOP QUEUES
    input  logic [NumSnoopQueues-1:0]                 snoop_queue_valid,
    input  logic [NumSnoopQueues-1:0][EntryWidth-1:0] snoop_queue_entry,
    output logic [NumSnoopQueues-1:0]                 snoop_queue_pop,

    // FILTER
    output logic         [FilterBanks-1:0] pass_valid,
    output filter_pass_t [FilterBanks-1:0] pass,
    input  logic         [FilterBanks-1:0] pass_ready,

    input logic           [FilterResultPorts-1:0]                        filter_result_valid,
    input filter_result_t [FilterResultPorts-1:0]                        filter_result,
    input logic           [FilterResultPorts-1:0][FilterSetWidthMax-1:0] busy_query_set,

    // SNOOP ENGINE
    output logic        snoop_valid,
    output snoop_req_t  snoop_req,
    input  logic        snoop_ready,
    input  logic        engine_done_valid,
    input  snoop_done_t engine_done,

    // RESULTS
    output logic           [FilterResultPorts-1:0] result_valid,
    output filter_result_t [FilterResultPorts-1:0] result,
    output logic           [FilterResultPorts-1:0] result_done,   // PassDone or PassLockedWb
    output logic           [FilterResultPorts-1:0] result_retry,  // back to its pass queue
    output logic           [FilterResultPorts-1:0] result_stale,  // WR_EVICT not the exclusive holder
    output logic           [FilterResultPorts-1:0] snoop_bypass,  // snoop issued without queueing

    // SNOOP COMPLETION
    output logic        done_valid,
    output snoop_done_t done,
    output logic        done_write,

    // VICTIM RECALLS
    output logic                         recall_valid,
    output alloc_req_t                   recall_req,
    output logic [FilterSetWidthMax-1:0] recall_set,
    output logic [   FilterWayWidth-1:0] recall_way,
    output logic [       EntryWidth-1:0] recall_waiter,
    input  logic                         recall_take,

    // BUSY WAYS
    // The answer comes from registered state only.
    input  logic [FilterResultPorts-1:0][FilterWays-1:0] entry_busy,
    output logic [FilterResultPorts-1:0][FilterWays-1:0] busy_ways
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);
  localparam int unsigned IssuePorts = 2;
  localparam int unsigned RecallDepth = 4;
  localparam int unsigned RecallWidth = $clog2(RecallDepth);
  localparam int unsigned RecallCountWidth = $clog2(RecallDepth + 1);

  // PASS ISSUE
  // Two bank queues are popped a cycle, which matches the result rate and
  // keeps the request read to two 256-way selects. Each bank holds its pass
  // in a register until the filter takes it.
  logic         [ FilterBanks-1:0]                   pass_valid_q;
  filter_pass_t [ FilterBanks-1:0]                   pass_q;
  logic         [ FilterBanks-1:0]                   bank_free;
  logic         [ FilterBanks-1:0]                   candidates;
  logic         [  IssuePorts-1:0][FilterBanks-1:0]  pick;
  logic         [  IssuePorts-1:0][ EntryWidth-1:0]  pick_entry;
  filter_pass_t [  IssuePorts-1:0]                   pick_pass;
  logic         [ FilterBanks-1:0]                   start_q;  // banks at or after the turn

  // Record builders take the whole request and use part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic filter_pass_t make_pass(logic [EntryWidth-1:0] entry, alloc_req_t req);
    /* verilator lint_on UNUSEDSIGNAL */
    filter_pass_t record;
    record.entry  = entry;
    record.source = req.source;
    record.op     = req.op;
    record.line   = req.line;
    record.shared = req.shared;
    return record;
  endfunction

  function automatic logic [FilterBanks-1:0] lowest(logic [FilterBanks-1:0] banks);
    return banks & ~(banks - FilterBanks'(1));
  endfunction

  function automatic logic [FilterBanks-1:0] first_from(logic [FilterBanks-1:0] banks,
                                                        logic [FilterBanks-1:0] start);
    return ((banks & start) != '0) ? lowest(banks & start) : lowest(banks);
  endfunction

  always_comb begin
    bank_free  = ~pass_valid_q | pass_ready;
    candidates = queue_valid & bank_free;
  end

  // Banks are searched from a rotating start, so a busy bank never keeps
  // another one waiting for long. The picks stay one-hot, because the pops
  // arrive late at the queue heads.
  always_comb begin
    pick[0] = first_from(candidates, start_q);
    pick[1] = first_from(candidates & ~pick[0], start_q);
    for (int port = 0; port < IssuePorts; port++) begin
      pick_entry[port] = '0;
      for (int bank = 0; bank < FilterBanks; bank++) begin
        if (pick[port][bank]) begin
          pick_entry[port] = pick_entry[port] | queue_entry[bank];
        end
      end
      pick_pass[port] = make_pass(pick_entry[port], entry_req[IndexWidth'(pick_entry[port])]);
    end
    queue_pop = pick[0] | pick[1];
  end

  // QUEUE BYPASS
  // A head event whose bank queue is empty and whose pass register is free
  // goes straight into the register, which saves the push register and the
  // queue cycle of every pass on a quiet bank. The register is loaded on
  // the early form of the head events, which ignores the link stage's
  // answer, and the answer only sets the valid bit. A lane head that is
  // answered at its link stage may therefore keep a later head from the
  // bank, which then goes through its queue.
  logic         [NumHeadPorts-1:0][FilterBanks-1:0] bypass_want;
  logic         [NumHeadPorts-1:0][FilterBanks-1:0] bypass_take;
  logic         [ FilterBanks-1:0]                  bank_load;
  logic         [ FilterBanks-1:0]                  bank_bypass;
  filter_pass_t [ FilterBanks-1:0]                  bypass_pass;

  // Each port wants at most one bank, and the lowest port that wants a bank
  // takes it, so the ports are compared in parallel rather than in turn.
  always_comb begin
    logic [FilterBanks-1:0] wanted;
    wanted = '0;
    for (int port = 0; port < NumHeadPorts; port++) begin
      logic [FilterBankWidth-1:0] bank;
      bank = entry_req[IndexWidth'(head_entry[port])].line[FilterBankWidth-1:0];
      bypass_want[port] = '0;
      bypass_want[port][bank] = head_early[port] && !head_device[port];
      bypass_want[port] = bypass_want[port] & ~queue_valid & bank_free;
      bypass_take[port] = bypass_want[port] & ~wanted;
      wanted = wanted | bypass_want[port];
    end
    bank_load = wanted;
  end

  always_comb begin
    bypass_pass = '0;
    for (int bank = 0; bank < FilterBanks; bank++) begin
      for (int port = 0; port < NumHeadPorts; port++) begin
        if (bypass_take[port][bank]) begin
          bypass_pass[bank] = make_pass(head_entry[port],
                                        entry_req[IndexWidth'(head_entry[port])]);
        end
      end
    end
  end

  always_comb begin
    bank_bypass = '0;
    for (int port = 0; port < NumHeadPorts; port++) begin
      head_bypass[port] = head_valid[port] && bypass_take[port] != '0;
      if (head_valid[port]) begin
        bank_bypass = bank_bypass | bypass_take[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_valid_q <= '0;
      start_q      <= '1;
    end else begin
      for (int bank = 0; bank < FilterBanks; bank++) begin
        if (queue_pop[bank] || bank_bypass[bank]) begin
          pass_valid_q[bank] <= 1'b1;
        end else if (pass_ready[bank]) begin
          pass_valid_q[bank] <= 1'b0;
        end
      end
      if (pick[0] != '0) begin
        logic [FilterBanks-1:0] after;
        after = ~(pick[0] | (pick[0] - FilterBanks'(1)));
        start_q <= (after != '0) ? after : '1;
      end
    end
  end

  // A bank is either loaded from a head event or picked, never both.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_q <= '0;
    end else begin
      for (int bank = 0; bank < FilterBanks; bank++) begin
        if (bank_load[bank]) begin
          pass_q[bank] <= bypass_pass[bank];
        end else if (pick[1][bank]) begin
          pass_q[bank] <= pick_pass[1];
        end else if (pick[0][bank]) begin
          pass_q[bank] <= pick_pass[0];
        end
      end
    end
  end

  assign pass_valid = pass_valid_q;
  assign pass       = pass_q;

  // RESULTS
  // The filter drives its results from flops, so entry state is read with
  // them directly.
  logic [FilterResultPorts-1:0] victim;
  logic [FilterResultPorts-1:0] victim_taken;
  logic [ RecallCountWidth-1:0] recall_count_q;

  // An entry on a device-biased page takes a result slot that the filter
  // leaves empty, with a result as for a line that no host holds.
  always_comb begin
    result_valid = filter_result_valid;
    result       = filter_result;
    device_pop   = 1'b0;
    for (int port = FilterResultPorts - 1; port >= 0; port--) begin
      if (device_valid && !filter_result_valid[port]) begin
        device_pop = 1'b1;
        result_valid = filter_result_valid;
        result = filter_result;
        result_valid[port] = 1'b1;
        result[port] = '0;
        result[port].entry = device_entry;
        result[port].status = PassDone;
        result[port].grant = GrantI;
      end
    end
  end

  // A victim that finds the recall list full is refused like a full set.
  always_comb begin
    logic [RecallCountWidth-1:0] used;
    used = recall_count_q;
    for (int port = 0; port < FilterResultPorts; port++) begin
      trk_op_e op;
      op = entry_req[IndexWidth'(result[port].entry)].op;
      victim[port] = result_valid[port] && result[port].status == PassVictim;
      victim_taken[port] = victim[port] && used < RecallCountWidth'(RecallDepth);
      used = used + RecallCountWidth'(victim_taken[port]);
      result_done[port] = result_valid[port] &&
          result[port].status inside {PassDone, PassLockedWb};
      result_retry[port] = result_valid[port] && !result_done[port] && !victim_taken[port];
      result_stale[port] = result_valid[port] && result[port].status == PassDone &&
          op == TrkWrEvict && !result[port].requester_excl;
    end
  end

  // RECALL LIST
  // Victims wait here for the lane 1 allocation slot. Their ways already
  // count as busy, so no other pass picks the same victim meanwhile.
  typedef struct packed {
    logic [LineAddrWidth-1:0]     line;
    logic [FilterSetWidthMax-1:0] set;
    logic [FilterWayWidth-1:0]    way;
    logic [EntryWidth-1:0]        waiter;
  } recall_t;

  recall_t [RecallDepth-1:0] recall_q;
  logic    [RecallDepth-1:0] recall_used_q;
  logic    [RecallWidth-1:0] recall_head_q;
  logic    [RecallWidth-1:0] recall_tail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recall_used_q  <= '0;
      recall_head_q  <= '0;
      recall_tail_q  <= '0;
      recall_count_q <= '0;
    end else begin
      logic [RecallWidth-1:0]      tail;
      logic [RecallCountWidth-1:0] count;
      tail  = recall_tail_q;
      count = recall_count_q;
      if (recall_take) begin
        recall_used_q[recall_head_q] <= 1'b0;
        recall_head_q <= recall_head_q + 1'b1;
        count = count - 1'b1;
      end
      for (int port = 0; port < FilterResultPorts; port++) begin
        if (victim_taken[port]) begin
          recall_used_q[tail] <= 1'b1;
          tail  = tail + 1'b1;
          count = count + 1'b1;
        end
      end
      recall_tail_q  <= tail;
      recall_count_q <= count;
    end
  end

  always_ff @(posedge clk) begin
    logic [RecallWidth-1:0] tail;
    if (!rst_n) begin
      recall_q <= '0;
    end else begin
      tail = recall_tail_q;
      for (int port = 0; port < FilterResultPorts; port++) begin
        if (victim_taken[port]) begin
          recall_q[tail].line   <= result[port].victim_line;
          recall_q[tail].set    <= result[port].set;
          recall_q[tail].way    <= result[port].victim_way;
          recall_q[tail].waiter <= result[port].entry;
          tail = tail + 1'b1;
        end
      end
    end
  end

  always_comb begin
    recall_valid      = recall_count_q != '0;
    recall_req        = '0;
    recall_req.source = SrcInternal;
    recall_req.op     = TrkIntEvict;
    recall_req.line   = recall_q[recall_head_q].line;
    recall_set        = recall_q[recall_head_q].set;
    recall_way        = recall_q[recall_head_q].way;
    recall_waiter     = recall_q[recall_head_q].waiter;
  end

  logic [FilterResultPorts-1:0][FilterWays-1:0] recall_busy;  // ways of pending recalls

  always_comb begin
    for (int port = 0; port < FilterResultPorts; port++) begin
      recall_busy[port] = '0;
      for (int slot = 0; slot < RecallDepth; slot++) begin
        if (recall_used_q[slot] && recall_q[slot].set == busy_query_set[port]) begin
          recall_busy[port][recall_q[slot].way] = 1'b1;
        end
      end
      busy_ways[port] = entry_busy[port] | recall_busy[port];
    end
  end

  // SNOOP ISSUE
  // The engine takes a snoop only while every target host is below its
  // share of the snoop slots. The tracker counts its own outstanding snoops
  // per host against the same share and presents only a snoop that fits, so
  // a host that stops answering holds up nothing but snoops that include it.
  // One slot of each host's share is left to every INV_SET that can be live,
  // so a snoop never waits in the engine for a slot that a set invalidation
  // holds. Snoops wait in one queue per set of targets and are taken in turn.
  localparam int unsigned HostShare = MaxSnoops / HOSTS - SetInvLive;
  localparam int unsigned ShareWidth = $clog2(MaxSnoops + 1);
  localparam int unsigned TurnWidth = $clog2(NumSnoopQueues);

  logic                                            snoop_valid_q;
  snoop_req_t                                      snoop_q;
  snoop_req_t                                      next_snoop;
  logic                                            snoop_slot_free;
  logic                                            snoop_load;
  logic       [      NumHosts-1:0][ShareWidth-1:0] outstanding_q;
  logic       [NumSnoopQueues-1:0]                 queue_pick;
  logic       [     TurnWidth-1:0]                 snoop_turn_q;

  // Record builders take the whole request and use part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic snoop_req_t make_snoop(logic [EntryWidth-1:0] entry, alloc_req_t req,
                                            logic [NumHosts-1:0] hosts,
                                            logic [NumHosts-1:0] excl_hosts);
    /* verilator lint_on UNUSEDSIGNAL */
    snoop_req_t record;
    record.entry      = entry;
    record.hosts      = hosts;
    record.excl_hosts = excl_hosts;
    record.land_dirty = !is_write(req.op);
    record.line       = req.line;
    return record;
  endfunction

  // The engine's ready comes late, so the pick is made for both of its
  // values and the ready only selects one of them at the end.
  logic [1:0]                     slot_free_if;
  logic [1:0][NumSnoopQueues-1:0] queue_pick_if;
  logic [1:0][FilterResultPorts-1:0] bypass_if;
  snoop_req_t [NumSnoopQueues-1:0] queue_snoop;
  snoop_req_t [FilterResultPorts-1:0] result_snoop;
  logic [FilterResultPorts-1:0]   result_fits_queue;  // done, with targets and no queue before it
  logic [FilterResultPorts-1:0][NumHosts-1:0] result_targets;

  always_comb begin
    for (int queue = 0; queue < NumSnoopQueues; queue++) begin
      queue_snoop[queue] = make_snoop(
          snoop_queue_entry[queue],
          entry_req[IndexWidth'(snoop_queue_entry[queue])],
          entry_snoop_hosts[IndexWidth'(snoop_queue_entry[queue])],
          entry_snoop_excl[IndexWidth'(snoop_queue_entry[queue])]
      );
    end
    for (int port = 0; port < FilterResultPorts; port++) begin
      logic queued;
      result_targets[port] = result[port].snoop_hosts;
      queued = 1'b0;
      for (int queue = 0; queue < NumSnoopQueues; queue++) begin
        if (result_targets[port] == NumHosts'(queue + 1)) begin
          queued = snoop_queue_valid[queue];
        end
      end
      result_fits_queue[port] = result_done[port] && result_targets[port] != '0 && !queued;
      result_snoop[port] = make_snoop(
          result[port].entry,
          entry_req[IndexWidth'(result[port].entry)],
          result_targets[port],
          result[port].snoop_excl
      );
    end
  end

  always_comb begin
    for (int ready = 0; ready < 2; ready++) begin
      logic [NumHosts-1:0]       room;
      logic [NumSnoopQueues-1:0] fits;
      slot_free_if[ready] = !snoop_valid_q || ready == 1;
      for (int host = 0; host < NumHosts; host++) begin
        room[host] = outstanding_q[host] +
            ShareWidth'(snoop_valid_q && ready == 1 && snoop_q.hosts[host]) <
            ShareWidth'(HostShare);
      end
      for (int queue = 0; queue < NumSnoopQueues; queue++) begin
        logic [NumHosts-1:0] targets;
        targets = NumHosts'(queue + 1);
        fits[queue] = snoop_queue_valid[queue] && (targets & ~room) == '0;
      end

      // One queue a cycle, the first that fits counting from the turn
      queue_pick_if[ready] = '0;
      for (int step = NumSnoopQueues - 1; step >= 0; step--) begin
        for (int queue = 0; queue < NumSnoopQueues; queue++) begin
          if ((int'(snoop_turn_q) + step) % NumSnoopQueues == queue && slot_free_if[ready] &&
              fits[queue]) begin
            queue_pick_if[ready] = '0;
            queue_pick_if[ready][queue] = 1'b1;
          end
        end
      end

      // A snoop decided while its queue is empty is loaded straight from the
      // pass result when no queue is taken, one port a cycle.
      bypass_if[ready] = '0;
      for (int port = FilterResultPorts - 1; port >= 0; port--) begin
        if (slot_free_if[ready] && queue_pick_if[ready] == '0 && result_fits_queue[port] &&
            (result_targets[port] & ~room) == '0) begin
          bypass_if[ready] = '0;
          bypass_if[ready][port] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    snoop_slot_free = slot_free_if[snoop_ready];
    queue_pick      = queue_pick_if[snoop_ready];
    snoop_bypass    = bypass_if[snoop_ready];
    snoop_queue_pop = queue_pick;
    snoop_load      = queue_pick != '0 || snoop_bypass != '0;
    next_snoop      = '0;
    for (int queue = 0; queue < NumSnoopQueues; queue++) begin
      if (queue_pick[queue]) begin
        next_snoop = queue_snoop[queue];
      end
    end
    for (int port = 0; port < FilterResultPorts; port++) begin
      if (snoop_bypass[port]) begin
        next_snoop = result_snoop[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_valid_q <= 1'b0;
      snoop_turn_q  <= '0;
    end else begin
      if (snoop_slot_free) begin
        snoop_valid_q <= snoop_load;
      end
      if (queue_pick != '0) begin
        snoop_turn_q <= (snoop_turn_q == TurnWidth'(NumSnoopQueues - 1)) ? '0 :
            snoop_turn_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_q <= '0;
    end else if (snoop_load) begin
      snoop_q <= next_snoop;
    end
  end

  assign snoop_valid = snoop_valid_q;
  assign snoop_req   = snoop_q;

  // Outstanding snoops per host, from the engine's handshake to its done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int host = 0; host < NumHosts; host++) begin
        outstanding_q[host] <= outstanding_q[host] +
            ShareWidth'(snoop_valid_q && snoop_ready && snoop_q.hosts[host]) -
            ShareWidth'(engine_done_valid &&
                        entry_snoop_hosts[IndexWidth'(engine_done.entry)][host]);
      end
    end
  end

  // SNOOP COMPLETION
  // The engine drives its completion from flops too.
  assign done_valid = engine_done_valid;
  assign done       = engine_done;
  assign done_write = is_write(entry_req[IndexWidth'(engine_done.entry)].op);

endmodule
