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

  // DEFERRED HEAD
  // A pop that leaves entries behind does not follow the link in its own
  // cycle. It records the popped entry, and the next cycle reads its link
  // from this register, so the ID read and the link read are never in
  // series. Until then the list's head_q is stale.
  logic                  pending_q;
  logic [MemIdWidth-1:0] pending_id_q;
  logic [IndexWidth-1:0] pending_index_q;
  logic [EntryWidth-1:0] pending_head;  // true head of the pending list
  logic                  pending_hit;

  logic [EntryWidth-1:0] current_head;
  logic                  lookup_sole;
  logic                  pop_leaves;
  logic                  append_to_empty;
  logic [IndexWidth-1:0] tail_index;

  assign pending_head = next_q[pending_index_q];
  assign pending_hit  = pending_q && pending_id_q == lookup_id;

  // LOOKUP
  assign current_head = pending_hit ? pending_head : head_q[lookup_id];
  assign lookup_valid = nonempty_q[lookup_id];
  assign lookup_entry = current_head;
  assign lookup_sole  = current_head == tail_q[lookup_id];
  assign pop_leaves   = pop && !lookup_sole;
  assign tail_index   = IndexWidth'(tail_q[append_id]);

  // An append to a list that loses its only entry in the same cycle starts a
  // new list, and must not link behind the stale tail.
  assign append_to_empty = !nonempty_q[append_id] || (pop && lookup_sole && lookup_id == append_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= pop_leaves;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_id_q    <= '0;
      pending_index_q <= '0;
    end else if (pop_leaves) begin
      pending_id_q    <= lookup_id;
      pending_index_q <= IndexWidth'(current_head);
    end
  end

  // HEAD AND TAIL UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      head_q     <= '0;
      tail_q     <= '0;
    end else begin
      // A pop of the pending list takes its head along instead.
      if (pending_q && !(pop && lookup_id == pending_id_q)) begin
        head_q[pending_id_q] <= pending_head;
      end

      if (pop && lookup_sole) begin
        nonempty_q[lookup_id] <= 1'b0;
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
  // already sit in another list with a live link. The link of a pending
  // entry holds until its read, because that entry was not a tail when it
  // was popped, and an entry appended again is a tail for a cycle before
  // anything links behind it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (append_valid && !append_to_empty) begin
      next_q[tail_index] <= append_entry;
    end
  end

endmodule
