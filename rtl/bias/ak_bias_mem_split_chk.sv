// Assertions on the table port split.
module ak_bias_mem_split_chk
  import ak_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      rd_valid,
    input logic                      rd_ready,
    input logic [ LineAddrWidth-1:0] rd_line,
    input logic                      wr_valid,
    input logic                      wr_ready,
    input logic [ LineAddrWidth-1:0] wr_line,
    input logic [NumMemChannels-1:0] channel_rd_valid,
    input logic [NumMemChannels-1:0] channel_wr_valid,
    input logic [NumMemChannels-1:0] channel_rsp_valid,
    input logic [NumMemChannels-1:0] answer_room,
    input logic [NumMemChannels-1:0] channel_done,
    input logic                      rsp_valid,
    input logic                      wr_done_valid,
    input logic                      wr_done_error
);

  // ROUTING
  a_read_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      channel_rd_valid == (rd_valid ? (NumMemChannels'(1) << channel_of(
      rd_line
  )) : '0))
  else $error("ak_bias_mem_split: table read sent to the wrong channel");

  a_write_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      channel_wr_valid == (wr_valid ? (NumMemChannels'(1) << channel_of(
      wr_line
  )) : '0))
  else $error("ak_bias_mem_split: table write sent to the wrong channel");

  // ANSWERS
  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) (channel_rsp_valid & ~answer_room) == '0)
  else $error("ak_bias_mem_split: table data arrived with its queue full");

  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_error |-> wr_done_valid)
  else $error("ak_bias_mem_split: write error without a write response");

  // Every response in is one response out, one a cycle at most.
  logic [7:0] done_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_owed_q <= '0;
    end else begin
      done_owed_q <= done_owed_q + 8'(channel_done[0]) + 8'(channel_done[1]) - 8'(wr_done_valid);
    end
  end

  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> done_owed_q != '0)
  else $error("ak_bias_mem_split: write response out with none in");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rd_ready, wr_ready, rsp_valid, wr_done_valid}
  ))
  else $error("ak_bias_mem_split: ready or valid unknown");

endmodule
