// Parked writebacks: the release and resume picker and the per-host park limit.
module ak_tracker_park
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS   = 256,
    parameter int unsigned PARK_LIMIT = 16
) (
    input logic clk,
    input logic rst_n,

    // PARK ROUTES
    input logic [NumLanes-1:0] route_park,  // a writeback of the lane's host parks now

    // CANDIDATES
    input logic       [TRACKERS-1:0] release_ready,  // judged writer with its data in its slot
    input logic       [TRACKERS-1:0] resume_ready,   // target whose parked writer has retired
    input alloc_req_t [TRACKERS-1:0] entry_req,

    // EVENT
    output logic                  event_valid,
    output logic [EntryWidth-1:0] event_entry,
    output logic                  event_release,  // a writer is released, else a target resumes

    output logic [NumLanes-1:0] room  // the lane's host may park one more writeback
);

  localparam int unsigned CountWidth = PARK_LIMIT > 0 ? $clog2(PARK_LIMIT + 1) : 1;

  // PICKER
  // Releases go first, because a target resumes only after its writer has
  // written and retired. An event clears its flags one cycle after it
  // leaves, so the picker rests in that cycle instead of masking the entry.
  function automatic logic [EntryWidth-1:0] lowest_entry(logic [TRACKERS-1:0] candidates);
    logic [TRACKERS-1:0]   below;  // a candidate at a lower index
    logic [TRACKERS-1:0]   lowest;
    logic [EntryWidth-1:0] index;
    below = candidates << 1;
    for (int shift = 1; shift < TRACKERS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    lowest = candidates & ~below;
    index  = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (lowest[entry]) begin
        index = index | EntryWidth'(entry);
      end
    end
    return index;
  endfunction

  logic                  pick_valid;
  logic [EntryWidth-1:0] pick_entry;
  logic                  pick_release;

  always_comb begin
    pick_release = release_ready != '0;
    pick_valid   = !event_valid && (pick_release || resume_ready != '0);
    pick_entry   = pick_release ? lowest_entry(release_ready) : lowest_entry(resume_ready);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_entry   <= '0;
      event_release <= '0;
    end else begin
      event_entry   <= pick_entry;
      event_release <= pick_release;
    end
  end

  // PARK LIMIT
  // A host keeps at most PARK_LIMIT writebacks parked, so its writeback
  // reserve always has entries left for the writebacks that answer a set
  // invalidation. Parks are counted a cycle late, off the route's path, so
  // the room keeps one place for a park that is not counted yet.
  logic [NumLanes-1:0][CountWidth-1:0] count_q;
  logic [NumLanes-1:0]                 room_q;
  logic [NumLanes-1:0]                 parked_q;
  logic [NumLanes-1:0]                 freed;

  always_comb begin
    freed = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      freed[lane] = event_valid && event_release &&
          entry_req[$clog2(TRACKERS)'(event_entry)].source == source_e'(lane);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q  <= '0;
      room_q   <= '0;
      parked_q <= '0;
    end else begin
      parked_q <= route_park;
      for (int lane = 0; lane < NumLanes; lane++) begin
        logic [CountWidth:0] next;
        next = (CountWidth + 1)'(count_q[lane]) + (CountWidth + 1)'(parked_q[lane]) -
            (CountWidth + 1)'(freed[lane]);
        count_q[lane] <= CountWidth'(next);
        room_q[lane]  <= next + 1'b1 < (CountWidth + 1)'(PARK_LIMIT);
      end
    end
  end

  assign room = room_q;

endmodule
