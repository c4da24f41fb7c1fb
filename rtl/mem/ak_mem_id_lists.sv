// Per-ID linked lists of tracker entries in AXI issue order.
module ak_mem_id_lists
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = MaxTrackers
) (
    input logic clk,
    input logic rst_n,

    // APPEND AT ISSUE
    input logic                  append_valid,
    input logic [MemIdWidth-1:0] append_id,
    input logic [EntryWidth-1:0] append_entry,

    // HEAD OF ONE ID
    input  logic [MemIdWidth-1:0] lookup_id,
    output logic                  lookup_valid,
    output logic [EntryWidth-1:0] lookup_entry,
    input  logic                  pop
);

  localparam int unsigned Ids = 2 ** MemIdWidth;
  localparam int unsigned IndexWidth = $clog2(TRACKERS);

  // LIST STATE
  logic [       Ids-1:0]                 nonempty_q;
  logic [       Ids-1:0][EntryWidth-1:0] head_q;
  logic [       Ids-1:0][EntryWidth-1:0] tail_q;
  logic [  TRACKERS-1:0][EntryWidth-1:0] next_q;  // link to the younger entry of the same list

  logic                                  lookup_sole;
  logic                                  append_to_empty;
  logic [IndexWidth-1:0]                 head_index;
  logic [IndexWidth-1:0]                 tail_index;

  // LOOKUP
  assign lookup_valid = nonempty_q[lookup_id];
  assign lookup_entry = head_q[lookup_id];
  assign lookup_sole = head_q[lookup_id] == tail_q[lookup_id];
  assign head_index = IndexWidth'(head_q[lookup_id]);
  assign tail_index = IndexWidth'(tail_q[append_id]);

  // An append to a list that loses its only entry in the same cycle starts a
  // new list, and must not link behind the stale tail.
  assign append_to_empty = !nonempty_q[append_id] || (pop && lookup_sole && lookup_id == append_id);

  // HEAD AND TAIL UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      head_q     <= '0;
      tail_q     <= '0;
    end else begin
      if (pop) begin
        if (lookup_sole) begin
          nonempty_q[lookup_id] <= 1'b0;
        end else begin
          head_q[lookup_id] <= next_q[head_index];
        end
      end

      if (append_valid) begin
        nonempty_q[append_id] <= 1'b1;
        tail_q[append_id]     <= append_entry;
        if (append_to_empty) begin
          head_q[append_id] <= append_entry;
        end
      end
    end
  end

  // LINKS
  // Only written for a list that keeps an entry, because a stale tail can
  // already sit in another list with a live link.
  always_ff @(posedge clk) begin
    if (append_valid && !append_to_empty) begin
      next_q[tail_index] <= append_entry;
    end
  end

endmodule
