// Assertions bound into ak_accel_port.
module ak_accel_port_chk
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter int unsigned READ_BEATS = 256,
    parameter int unsigned WRITE_BURSTS = 256,
    parameter int unsigned OWED_WIDTH = 14,
    parameter int unsigned LINE_COUNT_WIDTH = 10,
    parameter int unsigned WRITE_COUNT_WIDTH = 9
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic init_done,

    // AXI
    input logic                         awvalid,
    input logic                         awready,
    input logic [       AxLenWidth-1:0] awlen,
    input logic                         wvalid,
    input logic                         wready,
    input logic                         bvalid,
    input logic                         bready,
    input logic [       AccIdWidth-1:0] bid,
    input logic [        RespWidth-1:0] bresp,
    input logic                         arready,
    input logic                         rvalid,
    input logic                         rready,
    input logic [       AccIdWidth-1:0] rid,
    input logic [        LineWidth-1:0] rdata,
    input logic [        RespWidth-1:0] rresp,
    input logic                         rlast,
    input logic [   AccPoisonWidth-1:0] rpoison,
    input logic [       OWED_WIDTH-1:0] owed,
    input logic [       AxLenWidth-1:0] arlen,
    input logic                         arvalid,
    input logic [ LINE_COUNT_WIDTH-1:0] read_lines,
    input logic                         read_line_sent,
    input logic [WRITE_COUNT_WIDTH-1:0] write_bursts,

    // LANE
    input logic                           alloc_valid,
    input logic                           alloc_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // records are checked field by field
    input alloc_req_t                     alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [  EntryWidth-1:0] alloc_entry,
    input logic                           fill_valid,
    input logic        [  EntryWidth-1:0] fill_entry,
    input logic                           lbuf_wr_valid,
    input logic                           lbuf_wr_ready,
    input logic        [  EntryWidth-1:0] lbuf_wr_entry,
    input logic        [   LineWidth-1:0] lbuf_wr_data,
    input logic                           opbuf_wr_valid,
    input logic                           opbuf_wr_ready,
    input logic        [  EntryWidth-1:0] opbuf_wr_entry,
    input logic        [OperandWidth-1:0] opbuf_wr_data,
    input logic                           trk_valid,
    input logic                           trk_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input rsp_t                           trk_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           lbuf_rd_req_valid,
    input logic                           lbuf_rd_req_ready,
    input logic        [  EntryWidth-1:0] lbuf_rd_req_entry,
    input logic                           amo_valid,
    input logic                           amo_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input amo_rsp_t                       amo_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           elog_valid,
    input logic                           elog_ready,
    input elog_entry_t                    elog_entry
);

  localparam int unsigned SlotWidth = $clog2(READ_BEATS);
  localparam int unsigned WriteWidth = $clog2(WRITE_BURSTS);
  localparam int unsigned Entries = 1 << EntryWidth;

  logic                                        alloc_fire;
  logic                                        trk_fire;
  logic                                        amo_fire;
  logic                                        alloc_read;
  logic [   SlotWidth-1:0]                     alloc_slot;
  logic [  WriteWidth-1:0]                     alloc_burst;
  logic [   SlotWidth-1:0]                     trk_slot;
  logic [  WriteWidth-1:0]                     trk_burst;
  logic [  WriteWidth-1:0]                     amo_burst;

  logic [  READ_BEATS-1:0]                     read_out_q;
  logic [WRITE_BURSTS-1:0][BeatCountWidth-1:0] write_out_q;
  logic [     Entries-1:0]                     fill_owed_q;
  logic [     Entries-1:0]                     fill_done_q;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign trk_fire = trk_valid && trk_ready;
  assign amo_fire = amo_valid && amo_ready;
  assign alloc_read = alloc_req.tag[IndexLimitWidth] == TagRead;
  assign alloc_slot = alloc_req.tag[SlotWidth-1:0];
  assign alloc_burst = alloc_req.tag[WriteWidth-1:0];
  assign trk_slot = trk_rsp.tag[SlotWidth-1:0];
  assign trk_burst = trk_rsp.tag[WriteWidth-1:0];
  assign amo_burst = amo_rsp.tag[WriteWidth-1:0];

  // RESET AND OPENING
  // The check starts one edge into reset, because the flops hold their
  // start-up values until that edge, and covers the first cycle after it.
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n ##1 1'b1 |-> !awready && !wready && !arready && !bvalid &&
      !rvalid && !alloc_valid && !lbuf_wr_valid && !opbuf_wr_valid && !lbuf_rd_req_valid &&
      !elog_valid && !fill_valid)
  else $error("ak_accel_port: ready or valid up in reset or in the cycle after it");

  a_address_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) (awready || arready) |-> $past(
      init_done && enable
  ))
  else $error("ak_accel_port: address channel ready before INIT_DONE and ENABLE");

  a_data_owed :
  assert property (@(posedge clk) disable iff (!rst_n) wready |-> owed != '0)
  else $error("ak_accel_port: write data taken with no burst owing it");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        awvalid,
        awready,
        wvalid,
        wready,
        bvalid,
        arready,
        rvalid,
        alloc_valid,
        trk_ready,
        amo_ready,
        elog_valid
      }
  ))
  else $error("ak_accel_port: handshake unknown");

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && awready |-> int'(owed) + int'(awlen) + 1 < (1 << OWED_WIDTH))
  else $error("ak_accel_port: owed beat count would overflow");

  // HELD TRANSFERS
  a_read_lines_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && arready && arlen < AxLenWidth'(MaxBeats) |->
      int'(read_lines) + int'(arlen) + 1 <= READ_BEATS)
  else $error("ak_accel_port: read taken past the line limit");

  a_read_lines_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) read_line_sent |-> read_lines != '0)
  else $error("ak_accel_port: R beat of a slot with no line held");

  a_write_bursts_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && awready |-> int'(write_bursts) < WRITE_BURSTS)
  else $error("ak_accel_port: write taken past the burst limit");

  a_write_bursts_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> write_bursts != '0)
  else $error("ak_accel_port: B with no write burst held");

  // AXI OUTPUTS
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast, rpoison}
  ))
  else $error("ak_accel_port: R changed while stalled");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("ak_accel_port: B changed while stalled");

  a_r_poison_whole :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rpoison == '0 || rpoison == '1)
  else $error("ak_accel_port: RPOISON partly set");

  a_r_error_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rresp != RespOkay |-> rdata == '0)
  else $error("ak_accel_port: error beat carries data");

  // LANE REQUESTS
  a_alloc_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_ready)
  else $error("ak_accel_port: lane request raised without ready");

  a_alloc_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> alloc_req.source == SrcAccel && !alloc_req.shared &&
      (alloc_read == (alloc_req.op == TrkRd)) &&
      (alloc_req.op == TrkRd || alloc_req.op == TrkWr || alloc_req.op == TrkAtomic) &&
      alloc_req.has_data == (alloc_req.op == TrkWr) &&
      alloc_req.has_operand == (alloc_req.op == TrkAtomic) &&
      (alloc_req.op == TrkWr || !alloc_req.poison))
  else $error("ak_accel_port: malformed lane request");

  // TAGS IN FLIGHT
  // A read tag is one slot, so it is never reused before its response. A
  // write tag names the burst and counts one response per line request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out_q  <= '0;
      write_out_q <= '0;
    end else begin
      if (trk_fire && trk_rsp.tag[IndexLimitWidth] == TagRead) begin
        read_out_q[trk_slot] <= 1'b0;
      end
      if (alloc_fire && alloc_read) begin
        read_out_q[alloc_slot] <= 1'b1;
      end
      for (int burst = 0; burst < WRITE_BURSTS; burst++) begin
        write_out_q[burst] <= write_out_q[burst] +
            BeatCountWidth'(alloc_fire && !alloc_read && alloc_burst == WriteWidth'(burst)) -
            BeatCountWidth'(trk_fire && trk_rsp.tag[IndexLimitWidth] == TagWrite &&
                            trk_burst == WriteWidth'(burst)) -
            BeatCountWidth'(amo_fire && amo_burst == WriteWidth'(burst));
      end
    end
  end

  a_read_tag_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && alloc_read |-> !read_out_q[alloc_slot] &&
      alloc_req.tag[IndexLimitWidth-1:SlotWidth] == '0)
  else $error("ak_accel_port: read tag %0d reused while in flight", alloc_req.tag);

  a_write_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && !alloc_read |-> alloc_req.tag[IndexLimitWidth-1:WriteWidth] == '0)
  else $error("ak_accel_port: write tag %0d past the burst table", alloc_req.tag);

  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_fire |-> trk_rsp.source == SrcAccel && (trk_rsp.tag[IndexLimitWidth] == TagRead ?
      read_out_q[trk_slot] && trk_rsp.kind == RspDrs :
      write_out_q[trk_burst] != '0 && trk_rsp.kind != RspDrs))
  else $error("ak_accel_port: response for tag %0d that is not in flight", trk_rsp.tag);

  a_value_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_fire |-> amo_rsp.source == SrcAccel && amo_rsp.tag[IndexLimitWidth] == TagWrite &&
      write_out_q[amo_burst] != '0)
  else $error("ak_accel_port: old value for tag %0d that is not in flight", amo_rsp.tag);

  // SLOT FILLS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_owed_q <= '0;
      fill_done_q <= '0;
    end else begin
      if ((lbuf_wr_valid && lbuf_wr_ready) || (opbuf_wr_valid && opbuf_wr_ready)) begin
        fill_done_q[lbuf_wr_valid?lbuf_wr_entry : opbuf_wr_entry] <= 1'b1;
      end
      if (fill_valid) begin
        fill_owed_q[fill_entry] <= 1'b0;
        fill_done_q[fill_entry] <= 1'b0;
      end
      if (alloc_fire && (alloc_req.has_data || alloc_req.has_operand)) begin
        fill_owed_q[alloc_entry] <= 1'b1;
      end
    end
  end

  // One boolean rather than an and of implications, because Verilator 5.052
  // reports a second failing arm of an and even while disable iff holds.
  a_fill_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!lbuf_wr_valid || fill_owed_q[lbuf_wr_entry]) &&
      (!opbuf_wr_valid || fill_owed_q[opbuf_wr_entry]) &&
      (!fill_valid || fill_owed_q[fill_entry] && fill_done_q[fill_entry]))
  else $error("ak_accel_port: slot fill for an entry that owes none");

  a_fill_one_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) !(lbuf_wr_valid && opbuf_wr_valid))
  else $error("ak_accel_port: line and operand slot written at once");

  // HANDSHAKES TOWARDS THE BUFFERS AND THE LOG
  a_lbuf_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_wr_valid && !lbuf_wr_ready |=> lbuf_wr_valid && $stable(
      {lbuf_wr_entry, lbuf_wr_data}
  ))
  else $error("ak_accel_port: line slot write withdrawn");

  a_opbuf_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      opbuf_wr_valid && !opbuf_wr_ready |=> opbuf_wr_valid && $stable(
      {opbuf_wr_entry, opbuf_wr_data}
  ))
  else $error("ak_accel_port: operand slot write withdrawn");

  a_lbuf_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_rd_req_valid && !lbuf_rd_req_ready |=> lbuf_rd_req_valid && $stable(
      lbuf_rd_req_entry
  ))
  else $error("ak_accel_port: slot read withdrawn");

  a_lbuf_rd_with_drs :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_rd_req_valid |-> trk_valid && trk_rsp.kind == RspDrs &&
      lbuf_rd_req_entry == trk_rsp.entry && (lbuf_rd_req_ready == trk_ready))
  else $error("ak_accel_port: slot read that is not the DRS on offer");

  a_elog_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      elog_valid && !elog_ready |=> elog_valid && $stable(
      elog_entry
  ))
  else $error("ak_accel_port: error report withdrawn");

  a_elog_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      elog_valid |-> elog_entry.source == SrcAccel && (elog_entry.class_id == ElogAccSlvErr ||
      elog_entry.class_id == ElogAccDecErr || elog_entry.class_id == ElogWritePoison ||
      elog_entry.class_id == ElogContained))
  else $error("ak_accel_port: report of an unexpected class");

endmodule
