// Tracker side of the bias unit: lookups, unlinked waiters, drains and the flip's internal entries.
module ak_tracker_bias
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS = 256
) (
    input logic clk,
    input logic rst_n,

    ak_bias_if.tracker      bias,
    ak_bias_flip_if.tracker flip,

    // LANES
    input  alloc_req_t [NumLanes-1:0] lane_req,
    output logic       [NumLanes-1:0] lane_bias_ready,  // the lane's request may be looked up
    output logic                      slot_hold,        // lane 1's slot links a released waiter
    input  logic                      verdict_hold,     // lane 1 keeps its next slot

    input logic       [NumLanes-1:0]                 alloc_fire,
    input logic       [NumLanes-1:0][EntryWidth-1:0] alloc_entry,
    input alloc_req_t [NumLanes-1:0]                 alloc_req,

    // INTAKE REGISTER
    output logic       [NumLanes-1:0]                 intake_fire,
    output logic       [NumLanes-1:0][EntryWidth-1:0] intake_entry,
    output alloc_req_t [NumLanes-1:0]                 intake_req,

    // LINK STAGE
    input  logic [    NumLanes-1:0]                 stage_valid,
    input  logic [    NumLanes-1:0][EntryWidth-1:0] stage_entry,
    output logic [    NumLanes-1:0]                 stage_wait,   // joins a waiter list
    input  logic [    NumLanes-1:0]                 link_valid,
    input  logic [    NumLanes-1:0][EntryWidth-1:0] link_entry,
    input  logic [NumHeadPorts-1:0][EntryWidth-1:0] head_entry,
    output logic [NumHeadPorts-1:0]                 head_device,  // makes no filter pass

    // INTERNAL ENTRIES ON LANE 1'S SLOT
    input  logic       recall_valid,
    input  alloc_req_t recall_req,
    output logic       recall_take,
    output logic       internal_valid,
    output alloc_req_t internal_req,
    input  logic       internal_take,

    // ENTRY STATE AND EVENTS
    input logic       [TRACKERS-1:0] entry_valid,
    input alloc_req_t [TRACKERS-1:0] entry_req,

    input filter_result_t [FilterResultPorts-1:0] result,
    input logic           [FilterResultPorts-1:0] result_done,

    input logic [NumRetirePorts-1:0]                 retire_valid,
    input logic [NumRetirePorts-1:0][EntryWidth-1:0] retire_entry
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);
  localparam int unsigned NumLists = BiasFillBuffers + BiasLocks;
  localparam int unsigned CountWidth = EntryWidth + 1;
  localparam int unsigned ProbeWordWidth = LineAddrWidth + 1;

  function automatic logic cacheable(trk_op_e op);
    return op == TrkRdShared || op == TrkRdExcl;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PageAddrWidth-1:0] page_of(logic [LineAddrWidth-1:0] line);
    /* verilator lint_on UNUSEDSIGNAL */
    return line[LineAddrWidth-1:LinesPerPageWidth];
  endfunction

  // LOOKUPS
  // Every lane request but a writeback is looked up in its allocation cycle.
  // Internal entries and released waiters are not. The answer is registered
  // in the bias unit and arrives two cycles later, in the link stage.
  logic [NumLanes-1:0] lookup_valid;
  logic [NumLanes-1:0] answer_lookup_q;
  logic [NumLanes-1:0] stage_lookup_q;
  logic                waiter_device_q;
  logic                stage_waiter_device_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_bias_ready[lane] = bias.lookup_ready[lane] &&
          (bias.cacheable_ready[lane] || !cacheable(lane_req[lane].op));
      lookup_valid[lane] = alloc_fire[lane] && !is_writeback(alloc_req[lane].op) &&
          !is_internal(alloc_req[lane].op);
      bias.lookup_valid[lane]     = lookup_valid[lane];
      bias.lookup_page[lane]      = page_of(alloc_req[lane].line);
      bias.lookup_cacheable[lane] = cacheable(alloc_req[lane].op);
      bias.lookup_atomic[lane]    = alloc_req[lane].op == TrkAtomic;
    end
  end

  // WAITER LISTS
  // Every verdict keeps lane 1's slot, so while an internal entry waits the
  // walk leaves every other slot free. Parked reads retry until a lock is
  // free, and the flip that frees it needs its probes and recalls.
  logic       walk_hold;
  logic       release_pending;
  logic       release_link;
  logic       release_device;
  logic       release_move;
  logic [EntryWidth-1:0] release_entry;
  alloc_req_t release_req;
  logic [NumLists-1:0][EntryWidth-1:0] list_head;
  logic [NumLists-1:0][CountWidth-1:0] list_count;

  ak_tracker_bias_lists #(
      .TRACKERS(TRACKERS)
  ) u_lists (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_wait       (stage_wait),
      .stage_entry      (stage_entry),
      .stage_result     (bias.result),
      .stage_fill       (bias.result_fill),
      .stage_lock       (bias.result_lock),
      .walk_hold        (walk_hold),
      .fill_release     (bias.fill_release),
      .lock_release     (bias.lock_release),
      .entry_req        (entry_req),
      .resolve_valid    (bias.resolve_valid),
      .resolve_on_lock  (bias.resolve_on_lock),
      .resolve_fill     (bias.resolve_fill),
      .resolve_lock     (bias.resolve_lock),
      .resolve_page     (bias.resolve_page),
      .resolve_cacheable(bias.resolve_cacheable),
      .verdict          (bias.verdict),
      .verdict_lock     (bias.verdict_lock),
      .release_pending  (release_pending),
      .release_link     (release_link),
      .release_device   (release_device),
      .release_move     (release_move),
      .release_entry    (release_entry),
      .release_req      (release_req),
      .list_count       (list_count),
      .list_head        (list_head)
  );

  // A verdict arrives one cycle after its resolve, so lane 1's slot is kept
  // free in that cycle and the waiter takes lane 1's place in the intake
  // register. It then compares one cycle after its verdict and links in the
  // next, like a request allocated in the verdict cycle, ahead of every
  // request that can still find its page unlocked.
  assign slot_hold = release_pending;
  assign walk_hold = (release_pending && internal_valid) || verdict_hold;

  always_comb begin
    intake_fire  = alloc_fire;
    intake_entry = alloc_entry;
    intake_req   = alloc_req;
    if (release_link) begin
      intake_fire[NumLanes-1]  = 1'b1;
      intake_entry[NumLanes-1] = release_entry;
      intake_req[NumLanes-1]   = release_req;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_lookup_q       <= '0;
      stage_lookup_q        <= '0;
      waiter_device_q       <= 1'b0;
      stage_waiter_device_q <= 1'b0;
    end else begin
      answer_lookup_q       <= lookup_valid;
      stage_lookup_q        <= answer_lookup_q;
      waiter_device_q       <= release_link && release_device;
      stage_waiter_device_q <= waiter_device_q;
    end
  end

  // LINK STAGE
  logic [NumLanes-1:0] stage_device;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      stage_wait[lane] = stage_valid[lane] && stage_lookup_q[lane] &&
          (bias.result[lane] == BiasMiss || bias.result[lane] == BiasLocked);
      if (stage_lookup_q[lane]) begin
        stage_device[lane] = bias.result[lane] == BiasDevice;
      end else begin
        stage_device[lane] = lane == NumLanes - 1 && stage_waiter_device_q;
      end
    end
  end

  // DEVICE-BIASED ENTRIES
  logic [TRACKERS-1:0] device_q;
  logic [TRACKERS-1:0] linked_q;
  logic [TRACKERS-1:0] link_now;
  logic [TRACKERS-1:0] retire_now;

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : g_entry
    always_comb begin
      link_now[entry]   = 1'b0;
      retire_now[entry] = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        link_now[entry] = link_now[entry] ||
            (link_valid[lane] && link_entry[lane] == EntryWidth'(entry));
      end
      for (int port = 0; port < NumRetirePorts; port++) begin
        retire_now[entry] = retire_now[entry] ||
            (retire_valid[port] && retire_entry[port] == EntryWidth'(entry));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        linked_q[entry] <= 1'b0;
      end else if (link_now[entry]) begin
        linked_q[entry] <= 1'b1;
      end else if (retire_now[entry]) begin
        linked_q[entry] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        device_q[entry] <= 1'b0;
      end else begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (link_valid[lane] && link_entry[lane] == EntryWidth'(entry)) begin
            device_q[entry] <= stage_device[lane];
          end
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumHeadPorts; port++) begin
      if (port < NumLanes) begin
        head_device[port] = stage_device[port%NumLanes];
      end else begin
        head_device[port] = device_q[IndexWidth'(head_entry[port])];
      end
    end
  end

  // DRAIN
  // The snapshot holds every linked entry on the page, those linking in the
  // handshake cycle included, and loses each one as it retires.
  logic                drain_active_q;
  logic [TRACKERS-1:0] member_q;
  logic                drain_fire;

  assign bias.drain_ready = !drain_active_q;
  assign drain_fire = bias.drain_valid && !drain_active_q;
  assign bias.drain_done = drain_active_q && member_q == '0;

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : g_drain
    logic on_page;

    assign on_page = page_of(entry_req[entry].line) == bias.drain_page;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        member_q[entry] <= 1'b0;
      end else if (drain_fire) begin
        member_q[entry] <= on_page && ((entry_valid[entry] && linked_q[entry]) ||
            link_now[entry]) && !retire_now[entry];
      end else if (retire_now[entry]) begin
        member_q[entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_active_q <= 1'b0;
    end else if (drain_fire) begin
      drain_active_q <= 1'b1;
    end else if (member_q == '0) begin
      drain_active_q <= 1'b0;
    end
  end

  // INTERNAL ENTRIES
  // Victim recalls go first, then flip recalls, then probes. Probes are held
  // back while every probe answer slot is spoken for.
  logic [ProbeCountWidth-1:0] probe_count_q;
  logic                       probe_room;
  logic                       want_inv;
  logic                       want_probe;

  assign probe_room = probe_count_q < ProbeCountWidth'(ProbeSlots);
  assign want_inv   = flip.inv_valid && !recall_valid;
  assign want_probe = flip.probe_valid && probe_room && !recall_valid && !flip.inv_valid;

  always_comb begin
    internal_valid = recall_valid || flip.inv_valid || (flip.probe_valid && probe_room);
    internal_req   = recall_req;
    if (!recall_valid) begin
      internal_req        = '0;
      internal_req.source = SrcInternal;
      internal_req.op     = flip.inv_valid ? TrkIntFlipInv : TrkIntProbe;
      internal_req.line   = flip.inv_valid ? flip.inv_line : flip.probe_line;
    end
  end

  assign recall_take      = internal_take && recall_valid;
  assign flip.inv_ready   = internal_take && want_inv;
  assign flip.probe_ready = internal_take && want_probe;

  // PROBE ANSWERS
  // Each result port has a queue as deep as the probe limit, so neither can
  // overflow. The queues are emptied one answer a cycle in turn.
  logic [FilterResultPorts-1:0]                     answer_push;
  logic [FilterResultPorts-1:0][ProbeWordWidth-1:0] answer_word;
  logic [FilterResultPorts-1:0]                     answer_valid;
  logic [FilterResultPorts-1:0][ProbeWordWidth-1:0] answer_head;
  logic [FilterResultPorts-1:0]                     answer_pop;
  logic                                             answer_turn_q;

  for (genvar port = 0; port < FilterResultPorts; port++) begin : g_answer
    logic [ProbeCountWidth-1:0] unused_count;
    logic                            unused_full;
    logic                            unused_empty;
    logic                            unused_push_ready;

    assign answer_push[port] = result_done[port] &&
        entry_req[IndexWidth'(result[port].entry)].op == TrkIntProbe;
    assign answer_word[port] = {entry_req[IndexWidth'(result[port].entry)].line, result[port].held};

    ak_fifo #(
        .WIDTH(ProbeWordWidth),
        .DEPTH(ProbeSlots)
    ) u_answers (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(answer_push[port]),
        .push_ready(unused_push_ready),
        .push_data (answer_word[port]),
        .pop_valid (answer_valid[port]),
        .pop_ready (answer_pop[port]),
        .pop_data  (answer_head[port]),
        .count     (unused_count),
        .full      (unused_full),
        .empty     (unused_empty)
    );
  end

  always_comb begin
    answer_pop = '0;
    if (answer_valid[1] && (answer_turn_q || !answer_valid[0])) begin
      answer_pop[1] = 1'b1;
    end else if (answer_valid[0]) begin
      answer_pop[0] = 1'b1;
    end
    flip.probe_done_valid = answer_pop != '0;
    flip.probe_done_line  = answer_pop[1] ? answer_head[1][ProbeWordWidth-1:1] :
        answer_head[0][ProbeWordWidth-1:1];
    flip.probe_done_held  = answer_pop[1] ? answer_head[1][0] : answer_head[0][0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_count_q <= '0;
      answer_turn_q <= 1'b0;
    end else begin
      probe_count_q <= probe_count_q + ProbeCountWidth'(flip.probe_ready) -
          ProbeCountWidth'(flip.probe_done_valid);
      if (flip.probe_done_valid) begin
        answer_turn_q <= !answer_pop[1];
      end
    end
  end

  // RECALL RETIREMENT
  // Internal entries retire only through the retire queue, one a cycle.
  logic                     inv_done_q;
  logic [LineAddrWidth-1:0] inv_done_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv_done_q <= 1'b0;
    end else begin
      inv_done_q <= retire_valid[RetireQueuePort] &&
          entry_req[IndexWidth'(retire_entry[RetireQueuePort])].op == TrkIntFlipInv;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv_done_line_q <= '0;
    end else begin
      inv_done_line_q <= entry_req[IndexWidth'(retire_entry[RetireQueuePort])].line;
    end
  end

  assign flip.inv_done_valid = inv_done_q;
  assign flip.inv_done_line  = inv_done_line_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lists;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_lists = ^{list_head, list_count, release_move};

endmodule
