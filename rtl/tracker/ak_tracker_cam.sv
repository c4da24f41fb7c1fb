// Two-stage line CAM that finds the chain tail a new entry links behind.
module ak_tracker_cam
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS   = 256,
    parameter int unsigned NUM_RETIRE = 3
) (
    input logic clk,
    input logic rst_n,

    // COMPARE STAGE
    input logic [NumLanes-1:0]                    alloc_fire,
    input logic [NumLanes-1:0][   EntryWidth-1:0] alloc_entry,
    input logic [NumLanes-1:0][LineAddrWidth-1:0] alloc_line,

    input logic [TRACKERS-1:0]                    entry_valid,
    input logic [TRACKERS-1:0]                    entry_tail,
    input logic [TRACKERS-1:0][LineAddrWidth-1:0] entry_line,

    // LINK STAGE
    input logic [NUM_RETIRE-1:0]                 retire_valid,
    input logic [NUM_RETIRE-1:0][EntryWidth-1:0] retire_entry,
    input logic [  NumLanes-1:0]                 transparent,   // answered without joining the chain

    output logic [NumLanes-1:0]                 stage_valid,
    output logic [NumLanes-1:0][EntryWidth-1:0] stage_entry,
    output logic [NumLanes-1:0][  TRACKERS-1:0] stage_member,  // every entry on the line at compare
    output logic                                stage_pair,    // both lanes on one line
    output logic                                first_head,    // lane 0 finds no tail to follow
    output logic [NumLanes-1:0]                 stage_head,    // finds no tail, before the answer

    output logic [NumLanes-1:0]                 link_valid,
    output logic [NumLanes-1:0][EntryWidth-1:0] link_entry,
    output logic [NumLanes-1:0]                 link_head,
    output logic [NumLanes-1:0][EntryWidth-1:0] link_prev,
    output logic                                link_pair    // lane 1 follows lane 0 this cycle
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);

  logic [NumLanes-1:0]                    stage_valid_q;
  logic [NumLanes-1:0][   EntryWidth-1:0] stage_entry_q;
  logic [NumLanes-1:0][LineAddrWidth-1:0] stage_line_q;
  logic [NumLanes-1:0][     TRACKERS-1:0] match_q;
  logic [NumLanes-1:0][     TRACKERS-1:0] member_q;
  logic [NumLanes-1:0]                    bypass_q;
  logic [NumLanes-1:0][   EntryWidth-1:0] bypass_entry_q;
  logic                                   pair_q;

  logic [NumLanes-1:0][     TRACKERS-1:0] same_line;
  logic [NumLanes-1:0][     TRACKERS-1:0] match;
  logic [NumLanes-1:0]                    bypass;
  logic [NumLanes-1:0][   EntryWidth-1:0] bypass_entry;

  logic [NumLanes-1:0]                    cam_hit;
  logic [NumLanes-1:0][   EntryWidth-1:0] cam_entry;
  logic [NumLanes-1:0]                    cam_alive;
  logic [NumLanes-1:0]                    own_head;
  logic [NumLanes-1:0][   EntryWidth-1:0] own_prev;

  // COMPARE
  // Entries compared last cycle are not tails yet, so they are compared
  // against the link stage registers instead. Lane 1 of that cycle is the
  // younger one and wins. An entry of the link stage that is answered
  // without joining the chain is skipped, and the tail it would have
  // followed is still a tail in this cycle.
  // The compare comes one cycle after allocation, when the entries being
  // compared are valid already, so they are kept out of the line's members.
  logic [TRACKERS-1:0] comparing;

  always_comb begin
    comparing = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (alloc_fire[lane]) begin
        comparing[IndexWidth'(alloc_entry[lane])] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int entry = 0; entry < TRACKERS; entry++) begin
        same_line[lane][entry] = entry_valid[entry] && !comparing[entry] &&
            (entry_line[entry] == alloc_line[lane]);
        match[lane][entry]     = same_line[lane][entry] && entry_tail[entry];
      end
      bypass[lane] = 1'b0;
      bypass_entry[lane] = '0;
      for (int older = 0; older < NumLanes; older++) begin
        if (stage_valid_q[older] && !transparent[older] &&
            stage_line_q[older] == alloc_line[lane]) begin
          bypass[lane] = 1'b1;
          bypass_entry[lane] = stage_entry_q[older];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      pair_q        <= 1'b0;
    end else begin
      stage_valid_q <= alloc_fire;
      pair_q        <= (&alloc_fire) && (alloc_line[0] == alloc_line[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_entry_q  <= '0;
      stage_line_q   <= '0;
      match_q        <= '0;
      member_q       <= '0;
      bypass_q       <= '0;
      bypass_entry_q <= '0;
    end else begin
      stage_entry_q  <= alloc_entry;
      stage_line_q   <= alloc_line;
      match_q        <= match;
      member_q       <= same_line;
      bypass_q       <= bypass;
      bypass_entry_q <= bypass_entry;
    end
  end

  // SELECT
  // At most one valid tail holds a line, so the hit vector is encoded by OR.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      cam_hit[lane]   = match_q[lane] != '0;
      cam_entry[lane] = '0;
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (match_q[lane][entry]) begin
          cam_entry[lane] = cam_entry[lane] | EntryWidth'(entry);
        end
      end
    end
  end

  // RETIRE RECHECK
  // A tail that retired since the compare, or retires now, has no one to
  // wake its successor, so the new entry starts as the head of its line.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      cam_alive[lane] = entry_valid[IndexWidth'(cam_entry[lane])];
      for (int port = 0; port < NUM_RETIRE; port++) begin
        if (retire_valid[port] && retire_entry[port] == cam_entry[lane]) begin
          cam_alive[lane] = 1'b0;
        end
      end
    end
  end

  // LINK
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (bypass_q[lane]) begin
        own_head[lane] = 1'b0;
        own_prev[lane] = bypass_entry_q[lane];
      end else begin
        own_head[lane] = !(cam_hit[lane] && cam_alive[lane]);
        own_prev[lane] = cam_entry[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      link_valid[lane] = stage_valid_q[lane] && !transparent[lane];
      link_entry[lane] = stage_entry_q[lane];
      link_head[lane]  = own_head[lane];
      link_prev[lane]  = own_prev[lane];
    end
    link_pair = pair_q && (&stage_valid_q) && (transparent == '0);
    if (link_pair) begin
      link_head[1] = 1'b0;
      link_prev[1] = stage_entry_q[0];
    end
  end

  assign stage_valid  = stage_valid_q;
  assign stage_entry  = stage_entry_q;
  assign stage_member = member_q;
  assign stage_pair   = pair_q && (&stage_valid_q);
  assign first_head   = own_head[0];
  assign stage_head   = own_head;

endmodule
