// Allocation readies of both lanes from quotas and reserves, and the internal share of lane 1's slot.
module ak_tracker_alloc
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter  int unsigned TRACKERS          = 256,
    parameter  int unsigned HOSTS             = NumHosts,
    parameter  int unsigned WRITEBACK_RESERVE = 32,
    localparam int unsigned CountWidth        = EntryWidth + 1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,    // only the quota and reserve fields are used here
    /* verilator lint_on UNUSEDSIGNAL */

    // LANES
    input  logic       [NumLanes-1:0] lane_valid,
    input  alloc_req_t [NumLanes-1:0] lane_req,
    output logic       [NumLanes-1:0] lane_ready,
    output logic       [NumLanes-1:0] lane_ready_writeback,
    input  logic       [NumLanes-1:0] writeback_room,
    input  logic       [NumLanes-1:0] bias_ready,      // the bias unit takes the lane's lookup
    input  logic                      slot_hold,       // lane 1's slot links a released waiter
    output logic                      verdict_hold,    // keep lane 1's next slot for its requests

    // INTERNAL ENTRIES
    input  logic       recall_valid,
    input  alloc_req_t recall_req,
    output logic       recall_take,

    // FREE LIST
    input logic [NumLanes-1:0] offer_valid,
    input logic [CountWidth-1:0] free_count,

    input logic [NumRetirePorts-1:0]                 retire_valid,
    input logic [NumRetirePorts-1:0][EntryWidth-1:0] retire_entry,
    input pool_e [TRACKERS-1:0]                      entry_pool,

    // ALLOCATIONS
    output logic       [NumLanes-1:0]                 alloc_fire,
    output alloc_req_t [NumLanes-1:0]                 alloc_req,
    output logic       [NumLanes-1:0][CountWidth-1:0] lane_count,
    output logic                                      init_done
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);
  localparam int unsigned SignedWidth = CountWidth + 3;
  localparam int unsigned PortCountWidth = $clog2(NumRetirePorts + 1);

  // Longest wait of an internal entry or a waiter verdict for lane 1's slot
  // while lane 1 allocates every cycle
  localparam int unsigned SlotShare = 32;
  localparam int unsigned ShareWidth = $clog2(SlotShare);
  localparam int unsigned InternalEntries = internal_entries(TRACKERS);

  function automatic pool_e pool_of(int lane, logic writeback);
    if (writeback) begin
      return (lane == 0) ? PoolWriteback0 : PoolWriteback1;
    end
    return (lane == 0) ? PoolLane0 : PoolLane1;
  endfunction

  logic                                      init_done_q;
  logic [      NumLanes-1:0]                 writeback_lane;
  logic [      NumLanes-1:0]                 request_fire;
  logic [      NumLanes-1:0]                 writeback_fire;
  logic [      NumLanes-1:0][CountWidth-1:0] lane_count_q;
  logic [      NumLanes-1:0][CountWidth-1:0] writeback_count_q;
  logic [    CountWidth-1:0]                 internal_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done = init_done_q;

  // Only hosts write back, so the accelerator lane of the 1H build has no reserve.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      writeback_lane[lane] = lane < HOSTS;
    end
  end

  // RELEASES
  // A retirement reaches the counts in two register stages: the retire ports
  // are registered, then the pools of the retired entries are read and
  // counted. The free count rises one cycle after the retirement, so the
  // entries of the first stage are taken off it again below. The pool field
  // is still intact in the second stage, because a released entry reaches an
  // offer at the earliest two cycles after its retirement.
  logic [NumRetirePorts-1:0]                     released_valid_q;
  logic [NumRetirePorts-1:0][  EntryWidth-1:0]   released_entry_q;
  logic [      NumLanes-1:0][PortCountWidth-1:0] released_lane_q;
  logic [      NumLanes-1:0][PortCountWidth-1:0] released_writeback_q;
  logic [PortCountWidth-1:0]                     released_internal_q;
  logic [PortCountWidth-1:0]                     releasing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_valid_q <= '0;
      releasing_q      <= '0;
    end else begin
      logic [PortCountWidth-1:0] releasing;
      releasing = '0;
      for (int port = 0; port < NumRetirePorts; port++) begin
        releasing = releasing + PortCountWidth'(retire_valid[port]);
      end
      released_valid_q <= retire_valid;
      releasing_q      <= releasing;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_entry_q <= '0;
    end else begin
      released_entry_q <= retire_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_lane_q      <= '0;
      released_writeback_q <= '0;
      released_internal_q  <= '0;
    end else begin
      logic [NumLanes-1:0][PortCountWidth-1:0] lane_sum;
      logic [NumLanes-1:0][PortCountWidth-1:0] writeback_sum;
      logic [PortCountWidth-1:0]               internal_sum;
      lane_sum      = '0;
      writeback_sum = '0;
      internal_sum  = '0;
      for (int port = 0; port < NumRetirePorts; port++) begin
        pool_e pool;
        pool = entry_pool[IndexWidth'(released_entry_q[port])];
        if (released_valid_q[port]) begin
          for (int lane = 0; lane < NumLanes; lane++) begin
            lane_sum[lane] = lane_sum[lane] + PortCountWidth'(pool == pool_of(lane, 1'b0));
            writeback_sum[lane] =
                writeback_sum[lane] + PortCountWidth'(pool == pool_of(lane, 1'b1));
          end
          internal_sum = internal_sum + PortCountWidth'(pool == PoolInternal);
        end
      end
      released_lane_q      <= lane_sum;
      released_writeback_q <= writeback_sum;
      released_internal_q  <= internal_sum;
    end
  end

  // QUOTA SETTINGS
  // The quota and reserve fields are registered before the count arithmetic,
  // because the configuration port carries a full input delay. A register
  // write therefore reaches the room flags two cycles late.
  logic [NumHosts-1:0][EntryWidth:0] quota_min_q;
  logic [NumHosts-1:0][EntryWidth:0] quota_max_q;
  logic [EntryWidth:0]               internal_reserve_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quota_min_q        <= '0;
      quota_max_q        <= '0;
      internal_reserve_q <= '0;
    end else begin
      quota_min_q        <= cfg.quota_min;
      quota_max_q        <= cfg.quota_max;
      internal_reserve_q <= cfg.internal_reserve;
    end
  end

  // BASE COUNTS
  // Counts and free entries with the releases of the second stage applied,
  // from registers alone. The free count rises one cycle after a retirement,
  // so the retirements in the first stage are taken off it again.
  logic [NumLanes-1:0][CountWidth-1:0]  lane_base;
  logic [NumLanes-1:0][CountWidth-1:0]  writeback_base;
  logic [CountWidth-1:0]                internal_base;
  logic [NumLanes-1:0][SignedWidth-1:0] lacking;
  logic [NumLanes-1:0]                  below_min;
  logic                                 internal_below_reserve;
  logic [SignedWidth-1:0]               general;
  logic [SignedWidth-1:0]               beside_minimums;

  always_comb begin
    logic [SignedWidth-1:0] free_base;
    logic [SignedWidth-1:0] held_back;
    logic [SignedWidth-1:0] internal_unused;
    free_base = SignedWidth'(free_count) - SignedWidth'(releasing_q);
    held_back = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_base[lane] = lane_count_q[lane] - CountWidth'(released_lane_q[lane]);
      writeback_base[lane] = writeback_count_q[lane] - CountWidth'(released_writeback_q[lane]);
      if (writeback_lane[lane]) begin
        held_back = held_back + SignedWidth'(WRITEBACK_RESERVE) -
            SignedWidth'(writeback_base[lane]);
      end
      below_min[lane] = lane_base[lane] < quota_min_q[lane];
      lacking[lane] = '0;
      if (below_min[lane]) begin
        lacking[lane] = SignedWidth'(quota_min_q[lane]) - SignedWidth'(lane_base[lane]);
      end
    end
    internal_base = internal_count_q - CountWidth'(released_internal_q);
    internal_below_reserve = internal_base < internal_reserve_q;
    internal_unused = '0;
    if (internal_below_reserve) begin
      internal_unused = SignedWidth'(internal_reserve_q) - SignedWidth'(internal_base);
    end
    general = free_base - held_back - internal_unused;
    beside_minimums = free_base - held_back - lacking[0] - lacking[1];
  end

  // ROOM FLAGS
  // Every flag is a register. Its compares are made on the base counts for
  // each number of allocations that this cycle can bring, and the
  // allocations only pick one of them. A writeback uses its own reserve and
  // an internal entry the unused part of INT_RESERVE, so neither changes the
  // entries general to the lanes. A release lowers a count two cycles after
  // the retirement and frees room in the flags a cycle after that.
  localparam int unsigned Steps = 5;  // allocations of a cycle, from -1 to 3
  localparam int unsigned StepWidth = $clog2(Steps);

  logic [NumLanes-1:0] lane_room_q;
  logic [NumLanes-1:0] writeback_room_q;
  logic [NumLanes-1:0] none_left_q;
  logic                one_left_q;
  logic                internal_room_q;

  logic [NumLanes-1:0][Steps-1:0] none_left_at;
  logic [Steps-1:0]               none_general_at;
  logic [Steps-1:0]               one_left_at;
  logic [Steps-1:0]               internal_ample_at;
  logic [Steps-1:0]               internal_last_at;
  logic [NumLanes-1:0][1:0]       lane_room_at;
  logic [NumLanes-1:0][1:0]       writeback_room_at;
  logic [1:0]                     internal_limit_at;
  logic [1:0]                     internal_reserve_at;

  always_comb begin
    for (int step = 0; step < Steps; step++) begin
      logic [SignedWidth-1:0] taken;
      taken = SignedWidth'(step) - SignedWidth'(1);
      for (int lane = 0; lane < NumLanes; lane++) begin
        none_left_at[lane][step] = $signed(general - lacking[NumLanes-1-lane]) <= $signed(taken);
      end
      none_general_at[step]   = $signed(general) <= $signed(taken);
      one_left_at[step]       = general == taken + SignedWidth'(2);
      internal_ample_at[step] = $signed(beside_minimums) >= $signed(taken + SignedWidth'(3));
      internal_last_at[step]  = beside_minimums == taken + SignedWidth'(2);
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_room_at[lane][0] = lane_base[lane] < quota_max_q[lane];
      lane_room_at[lane][1] = lane_base[lane] + 1'b1 < quota_max_q[lane];
      writeback_room_at[lane][0] = writeback_lane[lane] &&
          writeback_base[lane] < CountWidth'(WRITEBACK_RESERVE);
      writeback_room_at[lane][1] = writeback_lane[lane] &&
          writeback_base[lane] + 1'b1 < CountWidth'(WRITEBACK_RESERVE);
    end
    internal_limit_at[0] = internal_base < CountWidth'(InternalEntries);
    internal_limit_at[1] = internal_base + 1'b1 < CountWidth'(InternalEntries);
    internal_reserve_at[0] = internal_base < internal_reserve_q;
    internal_reserve_at[1] = internal_base + 1'b1 < internal_reserve_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_count_q      <= '0;
      writeback_count_q <= '0;
      internal_count_q  <= '0;
      lane_room_q       <= '0;
      writeback_room_q  <= '0;
      none_left_q       <= '1;
      one_left_q        <= 1'b0;
      internal_room_q   <= 1'b0;
    end else begin
      logic [StepWidth-1:0] general_taken;
      logic [StepWidth-1:0] beside_taken;
      logic [NumLanes-1:0]  none_left;
      logic [NumLanes-1:0]  lane_room;
      general_taken = StepWidth'(request_fire[0]) + StepWidth'(request_fire[1]) +
          StepWidth'(recall_take && !internal_below_reserve);
      beside_taken = StepWidth'(request_fire[0] && !below_min[0]) +
          StepWidth'(request_fire[1] && !below_min[1]) + StepWidth'(recall_take);
      for (int lane = 0; lane < NumLanes; lane++) begin
        logic [StepWidth-1:0] other_filled;
        other_filled = StepWidth'(request_fire[NumLanes-1-lane] && below_min[NumLanes-1-lane]);
        // A lane that holds no entry may take one that the other lane lacks
        // for its QUOTA_MIN, so no setting of the minimums stops a lane.
        if (lane_base[lane] == '0 && !request_fire[lane]) begin
          none_left[lane] = none_general_at[general_taken+StepWidth'(1)];
        end else begin
          none_left[lane] = none_left_at[lane][general_taken+StepWidth'(1)-other_filled];
        end
        lane_room[lane] = lane_room_at[lane][request_fire[lane]];
        lane_count_q[lane] <= lane_base[lane] + CountWidth'(request_fire[lane]);
        writeback_count_q[lane] <= writeback_base[lane] + CountWidth'(writeback_fire[lane]);
        writeback_room_q[lane] <= writeback_room_at[lane][writeback_fire[lane]];
      end
      internal_count_q <= internal_base + CountWidth'(recall_take);
      lane_room_q      <= lane_room;
      none_left_q      <= none_left;
      one_left_q       <= one_left_at[general_taken];

      // Below INT_RESERVE an internal entry takes an entry that the lanes
      // leave free for it, even one that a lane lacks for its QUOTA_MIN,
      // because a flip or a victim recall that requests wait on must always
      // find an entry. Beyond the reserve it may share its cycle with a lane
      // 0 request, so it takes the last entry only where lane 0 cannot.
      internal_room_q <= internal_limit_at[recall_take] &&
          (internal_reserve_at[recall_take] ||
           internal_ample_at[beside_taken] ||
           (internal_last_at[beside_taken] && (none_left[0] || !lane_room[0])));
    end
  end

  // LANE 1 SLOT
  // Internal entries take lane 1's offer in a cycle in which lane 1 offers
  // nothing. Waiter verdicts are held off for a cycle after each lane 1
  // allocation. Either one that has waited SlotShare cycles gets the next
  // slot, with lane 1's readies low. A cycle kept for a verdict counts toward
  // an internal entry's wait, because a walk can release a waiter every other
  // cycle and would otherwise restart the wait without end.
  logic                  internal_due_q;
  logic [ShareWidth-1:0] internal_wait_q;
  logic                  lane_fired_q;
  logic [ShareWidth-1:0] walk_wait_q;
  logic                  internal_wants;
  logic                  internal_ready;

  assign internal_wants = init_done_q && recall_valid && internal_room_q && offer_valid[NumLanes-1];
  assign internal_ready = internal_wants && !slot_hold;
  assign recall_take = internal_ready && !lane_valid[NumLanes-1];
  assign verdict_hold = lane_fired_q && walk_wait_q != ShareWidth'(SlotShare - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      internal_due_q  <= 1'b0;
      internal_wait_q <= '0;
      lane_fired_q    <= 1'b0;
      walk_wait_q     <= '0;
    end else begin
      lane_fired_q <= alloc_fire[NumLanes-1] && !recall_take;
      if (internal_wants && !recall_take) begin
        if (!internal_due_q) begin
          internal_wait_q <= internal_wait_q + 1'b1;
        end
        internal_due_q <= internal_due_q || internal_wait_q == ShareWidth'(SlotShare - 2);
      end else begin
        internal_wait_q <= '0;
        internal_due_q  <= 1'b0;
      end
      if (verdict_hold) begin
        walk_wait_q <= walk_wait_q + 1'b1;
      end else begin
        walk_wait_q <= '0;
      end
    end
  end

  // LANE TURNS
  // A single entry left above the reserves goes to the lane whose turn it
  // is, else lane 0 would win every such entry and starve lane 1 while the
  // tracker is full. The turn passes after each allocation by one lane
  // alone, and in every cycle the lane holding it leaves the entry unused.
  // Ingress offers a request only while its ready is high, so the turn must
  // pass without seeing the other lane's request.
  logic [NumLanes-1:0] lane_allowed;
  logic [NumLanes-1:0] request_valid;
  logic                turn_q;  // lane that may take the last entry

  logic [NumLanes-1:0] slot_free;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      slot_free[lane] = !(lane == NumLanes - 1 && (internal_due_q || slot_hold));
      lane_ready_writeback[lane] = init_done_q && offer_valid[lane] && writeback_room_q[lane] &&
          writeback_room[lane] && slot_free[lane];
    end
  end

  // The bias term looks at the lane's request, so it stays out of the
  // writeback ready above.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_allowed[lane] = init_done_q && offer_valid[lane] && lane_room_q[lane] &&
          !none_left_q[lane] && slot_free[lane] && bias_ready[lane];
      request_valid[lane] = lane_valid[lane] && !is_writeback(lane_req[lane].op);
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_ready[lane] = lane_allowed[lane] &&
          (!one_left_q || turn_q == lane[0] || !lane_allowed[1-lane]);
    end
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      request_fire[lane]   = request_valid[lane] && lane_ready[lane];
      writeback_fire[lane] = lane_valid[lane] && is_writeback(lane_req[lane].op) &&
          lane_ready_writeback[lane];
      alloc_fire[lane]     = request_fire[lane] || writeback_fire[lane];
      alloc_req[lane]      = lane_req[lane];
    end
    if (recall_take) begin
      alloc_fire[NumLanes-1] = 1'b1;
      alloc_req[NumLanes-1]  = recall_req;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_q <= 1'b0;
    end else if (request_fire == 2'b01) begin
      turn_q <= 1'b1;
    end else if (request_fire == 2'b10) begin
      turn_q <= 1'b0;
    end else if (one_left_q && !request_fire[turn_q]) begin
      turn_q <= !turn_q;
    end
  end

  assign lane_count = lane_count_q;

endmodule
