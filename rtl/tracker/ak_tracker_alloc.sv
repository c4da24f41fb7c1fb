// Allocation readies of both lanes from quotas and reserves, and the recall slot on lane 1.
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

    // RECALLS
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
    output pool_e      [NumLanes-1:0]                 alloc_pool,
    output logic       [NumLanes-1:0][CountWidth-1:0] lane_count,
    output logic                                      init_done
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);
  localparam int unsigned SignedWidth = CountWidth + 2;

  logic                                      init_done_q;

  function automatic pool_e pool_of(int lane, logic writeback);
    if (writeback) begin
      return (lane == 0) ? PoolWriteback0 : PoolWriteback1;
    end
    return (lane == 0) ? PoolLane0 : PoolLane1;
  endfunction
  logic [      NumLanes-1:0]                 writeback_lane;
  logic [      NumLanes-1:0]                 request_fire;
  logic [      NumLanes-1:0]                 writeback_fire;
  logic [      NumLanes-1:0][CountWidth-1:0] lane_count_q;
  logic [      NumLanes-1:0][CountWidth-1:0] writeback_count_q;
  logic [NumRetirePorts-1:0]                 released_valid_q;
  logic [NumRetirePorts-1:0][EntryWidth-1:0] released_entry_q;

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

  // ROOM FLAGS
  // Quotas and reserves are compared against next cycle's counts, so the
  // ready terms come straight from flops. A register write to the quota or
  // the reserve therefore takes effect one cycle late. The unused part of
  // each host's writeback reserve is held back from requests and recalls.
  logic [NumLanes-1:0]                 lane_room_q;
  logic [NumLanes-1:0]                 writeback_room_q;
  logic [NumLanes-1:0]                 none_left_q;
  logic                                one_left_q;
  logic                                recall_room_q;
  logic [NumLanes-1:0][CountWidth-1:0] lane_count_next;
  logic [NumLanes-1:0][CountWidth-1:0] writeback_count_next;
  logic [CountWidth-1:0]               free_next;

  always_comb begin
    free_next = free_count;
    for (int lane = 0; lane < NumLanes; lane++) begin
      free_next = free_next - CountWidth'(alloc_fire[lane]);
    end
    for (int port = 0; port < NumRetirePorts; port++) begin
      free_next = free_next + CountWidth'(retire_valid[port]);
    end
  end

  // Counts drop one cycle after the retirement, from a registered copy of
  // the retire ports, which keeps the 256-way pool read off the retire
  // paths. The counts only lag on the safe side. The pool field is still
  // intact then, because a released entry reaches an offer at the earliest
  // two cycles after its retirement.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_valid_q <= '0;
    end else begin
      released_valid_q <= retire_valid;
    end
  end

  always_ff @(posedge clk) begin
    released_entry_q <= retire_entry;
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [CountWidth-1:0] released;
      logic [CountWidth-1:0] written_back;
      released     = '0;
      written_back = '0;
      for (int port = 0; port < NumRetirePorts; port++) begin
        if (released_valid_q[port]) begin
          if (entry_pool[IndexWidth'(released_entry_q[port])] == pool_of(lane, 1'b0)) begin
            released = released + 1'b1;
          end
          if (entry_pool[IndexWidth'(released_entry_q[port])] == pool_of(lane, 1'b1)) begin
            written_back = written_back + 1'b1;
          end
        end
      end
      lane_count_next[lane] = lane_count_q[lane] + CountWidth'(request_fire[lane]) - released;
      writeback_count_next[lane] =
          writeback_count_q[lane] + CountWidth'(writeback_fire[lane]) - written_back;
    end
  end

  // KEPT ENTRIES
  // A lane at or above its QUOTA_MIN leaves free the entries that the other
  // lane still lacks to reach its own. A lane count drops one cycle after its
  // retirement, while the free count rises at once, so this cycle's
  // retirements are held back as well to avoid a lane taking an entry that
  // is about to be kept for the other.
  logic [   NumLanes-1:0]                  below_min;
  logic [   NumLanes-1:0][SignedWidth-1:0] kept;
  logic [SignedWidth-1:0]                  retiring;

  always_comb begin
    retiring = '0;
    for (int port = 0; port < NumRetirePorts; port++) begin
      retiring = retiring + SignedWidth'(retire_valid[port]);
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      below_min[lane] = lane_count_next[lane] < cfg.quota_min[lane];
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      int other;
      other = NumLanes - 1 - lane;
      kept[lane] = '0;
      if (!below_min[lane] && below_min[other]) begin
        kept[lane] = SignedWidth'(cfg.quota_min[other]) - SignedWidth'(lane_count_next[other]) +
            retiring;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_count_q      <= '0;
      writeback_count_q <= '0;
      lane_room_q       <= '0;
      writeback_room_q  <= '0;
      none_left_q       <= '1;
      one_left_q        <= 1'b0;
      recall_room_q     <= 1'b0;
    end else begin
      logic [SignedWidth-1:0] held_back;
      logic [SignedWidth-1:0] general;
      logic [SignedWidth-1:0] beside_writebacks;
      logic [SignedWidth-1:0] spare;
      held_back = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (writeback_lane[lane]) begin
          held_back = held_back + SignedWidth'(WRITEBACK_RESERVE) -
              SignedWidth'(writeback_count_next[lane]);
        end
      end
      beside_writebacks = SignedWidth'(free_next) - held_back;
      general = beside_writebacks - SignedWidth'(cfg.internal_reserve);
      spare = SignedWidth'(free_next) - SignedWidth'(cfg.internal_reserve);

      lane_count_q      <= lane_count_next;
      writeback_count_q <= writeback_count_next;
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_room_q[lane] <= lane_count_next[lane] < cfg.quota_max[lane];
        writeback_room_q[lane] <= writeback_lane[lane] &&
            writeback_count_next[lane] < CountWidth'(WRITEBACK_RESERVE);
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        none_left_q[lane] <= $signed(spare - (held_back + kept[lane])) <= 0;
      end
      one_left_q <= general == SignedWidth'(1);

      // A recall may share the cycle with a lane 0 request for the last entry.
      recall_room_q <= $signed(beside_writebacks) >= 2 ||
          ($signed(beside_writebacks) == 1 && $signed(general) <= 0);
    end
  end

  // RECALL SLOT
  // An internal entry takes lane 1's entry and CAM port for one cycle,
  // unless a released bias waiter holds the CAM port in that cycle.
  assign recall_take = init_done_q && recall_valid && recall_room_q && offer_valid[NumLanes-1] &&
      !slot_hold;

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
      slot_free[lane] = !(lane == NumLanes - 1 && (recall_take || slot_hold));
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
      alloc_pool[lane]     = pool_of(lane, writeback_fire[lane]);
    end
    if (recall_take) begin
      alloc_fire[NumLanes-1] = 1'b1;
      alloc_req[NumLanes-1]  = recall_req;
      alloc_pool[NumLanes-1] = PoolInternal;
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
