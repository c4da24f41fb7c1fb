// Free tracker entries with one registered offer per lane.
module ak_tracker_free_list
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = 256,
    parameter int unsigned NUM_RELEASE = 3,
    localparam int unsigned CountWidth = EntryWidth + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [NumLanes-1:0]                 take,
    output logic [NumLanes-1:0]                 offer_valid,
    output logic [NumLanes-1:0][EntryWidth-1:0] offer_entry,

    input logic [NUM_RELEASE-1:0]                 release_valid,
    input logic [NUM_RELEASE-1:0][EntryWidth-1:0] release_entry,

    output logic [CountWidth-1:0] free_count
);

  localparam int unsigned SlotWidth = $clog2(TRACKERS);
  localparam int unsigned StoredAtReset = TRACKERS - NumLanes;
  localparam int unsigned LaneIndexWidth = $clog2(NumLanes);

  logic [   TRACKERS-1:0][EntryWidth-1:0] slot_q;
  logic [  SlotWidth-1:0]                 read_q;
  logic [  SlotWidth-1:0]                 write_q;
  logic [ CountWidth-1:0]                 stored_q;
  logic [   NumLanes-1:0]                 offer_valid_q;
  logic [   NumLanes-1:0][EntryWidth-1:0] offer_entry_q;

  logic [   NumLanes-1:0]                 kept;
  logic [   NumLanes-1:0]                 refill;
  logic [   NumLanes-1:0][EntryWidth-1:0] head_entry;
  logic [   NumLanes-1:0]                 head_stored;
  logic [   NumLanes-1:0][EntryWidth-1:0] refill_entry;
  logic [ CountWidth-1:0]                 refill_count;
  logic [NUM_RELEASE-1:0][ SlotWidth-1:0] release_slot;
  logic [ CountWidth-1:0]                 release_count;

  if (TRACKERS < 4 || TRACKERS > MaxTrackers || (TRACKERS & (TRACKERS - 1)) != 0) begin : g_bad_size
    $error("ak_tracker_free_list: TRACKERS must be a power of two from 4 to 256");
  end

  // REFILL ORDER
  // Lane 0 refills from the head slot, lane 1 from the slot after any lane 0
  // refill. The first slots are read before the takes are known, so a take
  // only steers a select in front of the offer registers.
  always_comb begin
    for (int rank = 0; rank < NumLanes; rank++) begin
      head_entry[rank]  = slot_q[read_q+SlotWidth'(rank)];
      head_stored[rank] = stored_q > CountWidth'(rank);
    end
  end

  always_comb begin
    refill_count = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      kept[lane] = offer_valid_q[lane] && !take[lane];
      refill_entry[lane] = head_entry[refill_count[LaneIndexWidth-1:0]];
      refill[lane] = !kept[lane] && head_stored[refill_count[LaneIndexWidth-1:0]];
      refill_count = refill_count + CountWidth'(refill[lane]);
    end
  end

  // RELEASE COMPACTION
  always_comb begin
    release_count = '0;
    for (int port = 0; port < NUM_RELEASE; port++) begin
      release_slot[port] = write_q + SlotWidth'(release_count);
      release_count = release_count + CountWidth'(release_valid[port]);
    end
  end

  // SLOTS
  // Slots are loaded with entry numbers in reset, so they are reset like control state.
  for (genvar slot = 0; slot < TRACKERS; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_q[slot] <= EntryWidth'((slot + NumLanes) % TRACKERS);
      end else begin
        for (int port = 0; port < NUM_RELEASE; port++) begin
          if (release_valid[port] && release_slot[port] == SlotWidth'(slot)) begin
            slot_q[slot] <= release_entry[port];
          end
        end
      end
    end
  end

  // POINTERS AND OFFERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q        <= '0;
      write_q       <= SlotWidth'(StoredAtReset);
      stored_q      <= CountWidth'(StoredAtReset);
      offer_valid_q <= '1;
      for (int lane = 0; lane < NumLanes; lane++) begin
        offer_entry_q[lane] <= EntryWidth'(lane);
      end
    end else begin
      read_q   <= read_q + SlotWidth'(refill_count);
      write_q  <= write_q + SlotWidth'(release_count);
      stored_q <= stored_q - refill_count + release_count;
      for (int lane = 0; lane < NumLanes; lane++) begin
        offer_valid_q[lane] <= kept[lane] || refill[lane];
        if (refill[lane]) begin
          offer_entry_q[lane] <= refill_entry[lane];
        end
      end
    end
  end

  assign offer_valid = offer_valid_q;
  assign offer_entry = offer_entry_q;
  assign free_count  = stored_q + CountWidth'(offer_valid_q[0]) + CountWidth'(offer_valid_q[1]);

endmodule
