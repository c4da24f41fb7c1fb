// Per-entry request fields, flags and chain links.
module ak_tracker_entries
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS   = 256,
    parameter int unsigned NUM_RETIRE = 3,
    parameter int unsigned NUM_FINISH = 3
) (
    input logic clk,
    input logic rst_n,

    // EVENTS
    input logic       [NumLanes-1:0]                 alloc_fire,
    input logic       [NumLanes-1:0][EntryWidth-1:0] alloc_entry,   // the lane's offer
    input alloc_req_t [NumLanes-1:0]                 alloc_req,
    input logic       [NumLanes-1:0]                 offer_valid,
    input alloc_req_t [NumLanes-1:0]                 lane_req,
    input logic                                      internal_fire,  // an internal entry takes lane 1's offer

    input logic [NumLanes-1:0]                 link_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0] link_entry,
    input logic [NumLanes-1:0]                 link_head,
    input logic [NumLanes-1:0][EntryWidth-1:0] link_prev,
    input logic                                link_pair,

    input logic [NumLanes-1:0]                 solo_valid,  // answered without joining the chain
    input logic [NumLanes-1:0][EntryWidth-1:0] solo_entry,

    input logic [NumLanes-1:0]                 fill_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0] fill_entry,

    input logic [NumMemChannels-1:0]                 read_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] read_done_entry,

    input logic                  claim_valid,  // taken as a forwarded atomic successor
    input logic [EntryWidth-1:0] claim_entry,

    input logic [NUM_FINISH-1:0]                 finish_valid,
    input logic [NUM_FINISH-1:0][EntryWidth-1:0] finish_entry,

    input logic [NUM_RETIRE-1:0]                 wake_valid,
    input logic [NUM_RETIRE-1:0][EntryWidth-1:0] wake_entry,

    input logic [NUM_RETIRE-1:0]                 retire_valid,
    input logic [NUM_RETIRE-1:0][EntryWidth-1:0] retire_entry,

    // STATE
    output logic [TRACKERS-1:0] valid,
    output logic [TRACKERS-1:0] head,
    output logic [TRACKERS-1:0] tail,
    output logic [TRACKERS-1:0] next_valid,
    output logic [TRACKERS-1:0] fill_done,
    output logic [TRACKERS-1:0] read_done,
    output logic [TRACKERS-1:0] claimed,
    output logic [TRACKERS-1:0] finished,
    output logic [TRACKERS-1:0] solo,

    output pool_e      [TRACKERS-1:0]                 pool,
    output logic       [TRACKERS-1:0][EntryWidth-1:0] next,
    output alloc_req_t [TRACKERS-1:0]                 req
);

  // REQUEST FIELDS
  // A free entry on offer takes its lane's request in every cycle, whether
  // the lane allocates or not, so the late handshake steers no field write.
  // An internal entry that takes lane 1's offer is written one cycle later
  // from a register. Nothing reads the fields of an entry in the cycle after
  // its allocation, and the pool only after its retirement.
  logic                       internal_q;
  logic       [EntryWidth-1:0] internal_entry_q;
  alloc_req_t                  internal_req_q;
  pool_e      [  NumLanes-1:0] lane_pool;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (is_writeback(lane_req[lane].op)) begin
        lane_pool[lane] = (lane == 0) ? PoolWriteback0 : PoolWriteback1;
      end else begin
        lane_pool[lane] = (lane == 0) ? PoolLane0 : PoolLane1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      internal_q <= 1'b0;
    end else begin
      internal_q <= internal_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      internal_entry_q <= '0;
      internal_req_q   <= '0;
    end else begin
      internal_entry_q <= alloc_entry[NumLanes-1];
      internal_req_q   <= alloc_req[NumLanes-1];
    end
  end

  // CHAIN LINKS
  // A follower is written into the next-entry array one cycle after its link
  // stage, which keeps the link stage's late answer off the array write. The
  // array read shows the staged follower until then.
  logic [NumLanes-1:0]                 follow_q;
  logic [NumLanes-1:0][EntryWidth-1:0] follow_prev_q;
  logic [NumLanes-1:0][EntryWidth-1:0] follow_entry_q;
  logic [TRACKERS-1:0][EntryWidth-1:0] next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_q <= '0;
    end else begin
      for (int port = 0; port < NumLanes; port++) begin
        follow_q[port] <= link_valid[port] && !link_head[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_prev_q  <= '0;
      follow_entry_q <= '0;
    end else begin
      follow_prev_q  <= link_prev;
      follow_entry_q <= link_entry;
    end
  end

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : g_entry
    logic [NumLanes-1:0] alloc_hit;
    logic [NumLanes-1:0] link_hit;
    logic [NumLanes-1:0] follow_hit;
    logic                solo_hit;
    logic                fill_hit;
    logic                wake_hit;
    logic                retire_hit;
    logic                finish_hit;
    logic                claim_hit;
    logic                read_hit;

    // EVENT DECODE
    always_comb begin
      solo_hit   = 1'b0;
      fill_hit   = 1'b0;
      wake_hit   = 1'b0;
      retire_hit = 1'b0;
      finish_hit = 1'b0;
      read_hit   = 1'b0;
      for (int port = 0; port < NumLanes; port++) begin
        alloc_hit[port] = alloc_fire[port] && alloc_entry[port] == EntryWidth'(entry);
        link_hit[port] = link_valid[port] && link_entry[port] == EntryWidth'(entry);
        follow_hit[port] = link_valid[port] && !link_head[port] &&
            link_prev[port] == EntryWidth'(entry);
        solo_hit = solo_hit || (solo_valid[port] && solo_entry[port] == EntryWidth'(entry));
        fill_hit = fill_hit || (fill_valid[port] && fill_entry[port] == EntryWidth'(entry));
      end
      for (int port = 0; port < NumMemChannels; port++) begin
        if (read_done_valid[port] && read_done_entry[port] == EntryWidth'(entry)) begin
          read_hit = 1'b1;
        end
      end
      for (int port = 0; port < NUM_RETIRE; port++) begin
        wake_hit = wake_hit || (wake_valid[port] && wake_entry[port] == EntryWidth'(entry));
        retire_hit = retire_hit || (retire_valid[port] && retire_entry[port] == EntryWidth'(entry));
      end
      for (int port = 0; port < NUM_FINISH; port++) begin
        finish_hit = finish_hit || (finish_valid[port] && finish_entry[port] == EntryWidth'(entry));
      end
      claim_hit = claim_valid && claim_entry == EntryWidth'(entry);
    end

    // FLAGS
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[entry]      <= 1'b0;
        head[entry]       <= 1'b0;
        tail[entry]       <= 1'b0;
        next_valid[entry] <= 1'b0;
        fill_done[entry]  <= 1'b0;
        read_done[entry]  <= 1'b0;
        claimed[entry]    <= 1'b0;
        finished[entry]   <= 1'b0;
        solo[entry]       <= 1'b0;
      end else if (|alloc_hit) begin
        valid[entry]      <= 1'b1;
        head[entry]       <= 1'b0;
        tail[entry]       <= 1'b0;
        next_valid[entry] <= 1'b0;
        fill_done[entry]  <= fill_hit;
        read_done[entry]  <= 1'b0;
        claimed[entry]    <= 1'b0;
        finished[entry]   <= 1'b0;
        solo[entry]       <= 1'b0;
      end else begin
        if (retire_hit) begin
          valid[entry] <= 1'b0;
        end
        if (wake_hit) begin
          head[entry] <= 1'b1;
        end
        for (int port = 0; port < NumLanes; port++) begin
          if (link_hit[port]) begin
            head[entry] <= link_head[port];
            tail[entry] <= !(port == 0 && link_pair);
          end
        end
        if (solo_hit) begin
          head[entry] <= 1'b1;
          solo[entry] <= 1'b1;
        end
        if (|follow_hit) begin
          tail[entry]       <= 1'b0;
          next_valid[entry] <= 1'b1;
        end
        if (fill_hit) begin
          fill_done[entry] <= 1'b1;
        end
        if (read_hit) begin
          read_done[entry] <= 1'b1;
        end
        if (claim_hit) begin
          claimed[entry] <= 1'b1;
        end
        if (finish_hit) begin
          finished[entry] <= 1'b1;
        end
      end
    end

    // FIELDS
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req[entry]    <= '0;
        pool[entry]   <= PoolLane0;
        next_q[entry] <= '0;
      end else begin
        for (int port = 0; port < NumLanes; port++) begin
          if (offer_valid[port] && alloc_entry[port] == EntryWidth'(entry)) begin
            req[entry]  <= lane_req[port];
            pool[entry] <= lane_pool[port];
          end
          if (follow_q[port] && follow_prev_q[port] == EntryWidth'(entry)) begin
            next_q[entry] <= follow_entry_q[port];
          end
        end
        if (internal_q && internal_entry_q == EntryWidth'(entry)) begin
          req[entry]  <= internal_req_q;
          pool[entry] <= PoolInternal;
        end
      end
    end

    always_comb begin
      next[entry] = next_q[entry];
      for (int port = 0; port < NumLanes; port++) begin
        if (follow_q[port] && follow_prev_q[port] == EntryWidth'(entry)) begin
          next[entry] = follow_entry_q[port];
        end
      end
    end
  end

endmodule
