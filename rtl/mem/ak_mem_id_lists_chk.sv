// Assertions bound into ak_mem_id_lists.
module ak_mem_id_lists_chk
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = MaxTrackers
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  append_valid,
    input logic [MemIdWidth-1:0] append_id,
    input logic [EntryWidth-1:0] append_entry,
    input logic [MemIdWidth-1:0] lookup_id,
    input logic                  lookup_valid,
    input logic [EntryWidth-1:0] lookup_entry,
    input logic                  pop
);

  // MEMBERSHIP
  logic [TRACKERS-1:0] member_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_q <= '0;
    end else begin
      if (pop) begin
        member_q[lookup_entry] <= 1'b0;
      end
      if (append_valid) begin
        member_q[append_entry] <= 1'b1;
      end
    end
  end

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({append_valid, pop}))
  else $error("ak_mem_id_lists: append or pop unknown");

  a_append_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid |-> int'(append_entry) < TRACKERS && !$isunknown(
      append_id
  ))
  else $error("ak_mem_id_lists: append entry past TRACKERS or unknown ID");

  a_append_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid |-> !member_q[append_entry] || (pop && lookup_entry == append_entry))
  else $error("ak_mem_id_lists: entry appended while already in a list");

  a_pop_id_known :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !$isunknown(lookup_id))
  else $error("ak_mem_id_lists: pop with an unknown ID");

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> lookup_valid)
  else $error("ak_mem_id_lists: pop of an empty list");

  a_head_member :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> member_q[lookup_entry])
  else $error("ak_mem_id_lists: head is not a listed entry");

endmodule
