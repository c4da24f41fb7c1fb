// Assertions bound into ak_mem_write_side.
module ak_mem_write_side_chk
  import ak_pkg::*;
#(
    parameter int unsigned TABLE_WRITES = 32
) (
    input logic clk,
    input logic rst_n,

    // AXI4
    input logic [MemIdWidth-1:0] bid,
    input logic                  bvalid,
    input logic                  bready,
    input logic [ LineWidth-1:0] wdata,
    input logic [ LineBytes-1:0] wstrb,
    input logic                  wlast,
    input logic                  wuser,
    input logic                  wvalid,

    // LINE BUFFER
    input logic slot_rd_rsp_valid,

    // INTERNAL
    input logic                write_head_valid,
    input logic                write_pop,
    input logic                slot_read_pending,
    input logic                w_push_ready,
    input logic [EntryWidth:0] aw_ahead,
    input logic                w_table,

    // ORDER SORTING
    input logic                    wr_accept,
    input logic                    table_wr_accept,
    input logic [  MemIdWidth-1:0] aw_push_id,
    input logic                    b_table,
    input logic [TABLE_WRITES-1:0] b_table_match,
    input logic [TABLE_WRITES-1:0] table_wr_busy
);

  localparam int unsigned NumIds = 2 ** MemIdWidth;

  // BURST SHAPE
  a_w_shape :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast && (w_table || wstrb == '1))
  else $error("ak_mem_write_side: W is not a full last beat");

  a_w_table_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && w_table |-> !wuser && wdata == {LineBytes{wdata[7:0]}})
  else $error("ak_mem_write_side: table write poisoned or not one byte value");

  // RESPONSE ROUTING
  a_b_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) write_pop |-> write_head_valid)
  else $error("ak_mem_write_side: B for an ID with no write outstanding");

  // SLOT READS
  a_slot_rd_response :
  assert property (@(posedge clk) disable iff (!rst_n) slot_rd_rsp_valid == slot_read_pending)
  else $error("ak_mem_write_side: slot read data out of step with its request");

  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) slot_read_pending |-> w_push_ready)
  else $error("ak_mem_write_side: slot read data arrived with the W queue full");

  // TABLE WRITES
  a_table_wr_slot :
  assert property (@(posedge clk) disable iff (!rst_n) table_wr_accept |-> table_wr_busy != '1)
  else $error("ak_mem_write_side: table write issued with every order slot busy");

  a_b_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(b_table_match))
  else $error("ak_mem_write_side: two table writes claim one response");

  a_one_aw_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_accept && table_wr_accept))
  else $error("ak_mem_write_side: tracker and table write issued in one cycle");

  // Reference order of every ID, kept as queues of owners (1 for a table
  // line), which the write sorting must match.
  bit write_owner_q[NumIds][$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NumIds; id++) begin
        write_owner_q[id].delete();
      end
    end else begin
      if (bvalid && bready) begin
        if (write_owner_q[bid].size() == 0) begin
          $error("ak_mem_write_side: B on ID %0d with no write outstanding", bid);
        end else begin
          if (write_owner_q[bid][0] != b_table) begin
            $error("ak_mem_write_side: B on ID %0d given to the %s", bid,
                   b_table ? "table" : "tracker");
          end
          write_owner_q[bid].pop_front();
        end
      end
      if (wr_accept || table_wr_accept) begin
        write_owner_q[aw_push_id].push_back(table_wr_accept);
      end
    end
  end

  // AW AHEAD OF W
  // At most the queued write commands and the W beats in flight can have
  // their AW out, which keeps the ahead count far inside its width.
  localparam int unsigned AheadLimit = 10;

  a_aw_ahead_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) aw_ahead <= (EntryWidth + 1)'(AheadLimit))
  else $error("ak_mem_write_side: more than %0d AW bursts ahead of their W", AheadLimit);

endmodule
