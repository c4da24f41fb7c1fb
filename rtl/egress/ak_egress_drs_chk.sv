// Assertions bound into ak_egress_drs.
module ak_egress_drs_chk #(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [CountWidth-1:0] held,
    input logic [CountWidth-1:0] queued,
    input logic                  land_valid,
    input logic                  land_atomic,
    input logic                  push_ready,
    input logic                  lbuf_rsp_valid,
    input logic                  trk_ready,
    input logic                  amo_ready
);

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held <= CountWidth'(DEPTH))
  else $error("ak_egress_drs: more messages held than queue entries");

  a_held_covers_queue :
  assert property (@(posedge clk) disable iff (!rst_n) held == queued + CountWidth'(land_valid))
  else $error("ak_egress_drs: held count lost a message");

  a_landing_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> push_ready)
  else $error("ak_egress_drs: landing message found the queue full");

  a_line_data_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid && !land_atomic |-> lbuf_rsp_valid)
  else $error("ak_egress_drs: line data missing at landing");

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !(trk_ready && amo_ready))
  else $error("ak_egress_drs: tracker and atomic accepted together");

endmodule
