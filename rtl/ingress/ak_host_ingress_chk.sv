// Assertions bound into ak_host_ingress.
module ak_host_ingress_chk
  import ak_pkg::*;
#(
    parameter source_e SOURCE = SrcHost0
) (
    input logic clk,
    input logic rst_n,
    input logic opened,
    input logic credit_enable,

    // HOST SIDE
    input logic req_valid,
    input logic req_ready,
    input logic req_credit,
    input logic rwd_valid,
    input logic rwd_ready,
    input logic rwd_credit,
    input logic birsp_valid,
    input logic birsp_ready,
    input logic birsp_credit,

    // ALLOCATION
    input logic                        alloc_valid,
    input logic                        alloc_ready,
    input alloc_req_t                  alloc_req,
    input logic       [EntryWidth-1:0] alloc_entry,
    input logic                        alloc_fill_valid,
    input logic       [EntryWidth-1:0] alloc_fill_entry,

    // SLOT WRITES
    input logic                    lbuf_valid,
    input logic                    lbuf_ready,
    input logic [  EntryWidth-1:0] lbuf_entry,
    input logic [   LineWidth-1:0] lbuf_data,
    input logic                    opbuf_valid,
    input logic                    opbuf_ready,
    input logic [  EntryWidth-1:0] opbuf_entry,
    input logic [OperandWidth-1:0] opbuf_data,

    // ERRORS
    input logic        rsp_valid,
    input logic        rsp_ready,
    input rsp_t        rsp,
    input logic        log_valid,
    input logic        log_ready,
    input elog_entry_t log_entry,

    // SNOOP RESPONSES
    input logic   birsp_out_valid,
    input logic   birsp_out_ready,
    input birsp_t birsp_out
);

  localparam int unsigned Slots = 1 << EntryWidth;
  localparam int unsigned HeldWidth = 8;

  logic [HeldWidth-1:0] req_held_q;  // credits the host holds
  logic [HeldWidth-1:0] rwd_held_q;
  logic [HeldWidth-1:0] birsp_held_q;
  logic [Slots-1:0] fill_owed_q;  // entries allocated with data still to write

  // CREDIT MODEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_held_q   <= '0;
      rwd_held_q   <= '0;
      birsp_held_q <= '0;
    end else begin
      req_held_q <= req_held_q + HeldWidth'(req_credit) - HeldWidth'(req_valid && req_ready);
      rwd_held_q <= rwd_held_q + HeldWidth'(rwd_credit) - HeldWidth'(rwd_valid && rwd_ready);
      birsp_held_q <= birsp_held_q + HeldWidth'(birsp_credit)
          - HeldWidth'(birsp_valid && birsp_ready);
    end
  end

  // RESET
  // The check starts one reset edge into reset, because the flops hold their
  // start-up values until that edge.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !req_ready && !rwd_ready && !birsp_ready && !req_credit && !rwd_credit &&
      !birsp_credit && !alloc_valid && !rsp_valid && !log_valid && !lbuf_valid && !opbuf_valid)
  else $error("ak_host_ingress: output active in reset");

  // CREDITS
  a_req_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) req_held_q <= HeldWidth'(ReqCredits))
  else $error("ak_host_ingress: more Req credits returned than granted");

  a_rwd_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rwd_held_q <= HeldWidth'(RwdCredits))
  else $error("ak_host_ingress: more RwD credits returned than granted");

  a_birsp_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) birsp_held_q <= HeldWidth'(BirspCredits))
  else $error("ak_host_ingress: more BIRsp credits returned than granted");

  a_no_credit_before_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_credit || rwd_credit || birsp_credit) |-> credit_enable)
  else $error("ak_host_ingress: credit returned before init done and enable");

  a_req_ready_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) opened && (req_held_q != '0) |-> req_ready)
  else $error("ak_host_ingress: Req ready low while the host holds a credit");

  a_rwd_ready_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) opened && (rwd_held_q != '0) |-> rwd_ready)
  else $error("ak_host_ingress: RwD ready low while the host holds a credit");

  a_birsp_ready_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      opened && (birsp_held_q != '0) |-> birsp_ready)
  else $error("ak_host_ingress: BIRsp ready low while the host holds a credit");

  // ALLOCATION HANDSHAKE
  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_ready |=> alloc_valid && $stable(
      alloc_req
  ))
  else $error("ak_host_ingress: allocation request dropped or changed before ready");

  a_alloc_source :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_req.source == SOURCE)
  else $error("ak_host_ingress: allocation request with a foreign source");

  a_alloc_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> alloc_req.op inside {TrkRd, TrkWr, TrkAtomic})
  else $error("ak_host_ingress: allocation of an operation ingress does not accept");

  // SLOT FILL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_owed_q <= '0;
    end else begin
      if (alloc_fill_valid) begin
        fill_owed_q[alloc_fill_entry] <= 1'b0;
      end
      if (alloc_valid && alloc_ready && (alloc_req.has_data || alloc_req.has_operand)) begin
        fill_owed_q[alloc_entry] <= 1'b1;
      end
    end
  end

  a_fill_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fill_valid |-> fill_owed_q[alloc_fill_entry])
  else $error("ak_host_ingress: fill reported for an entry that owes none");

  a_lbuf_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) lbuf_valid |-> fill_owed_q[lbuf_entry])
  else $error("ak_host_ingress: line write to an entry that owes no data");

  a_opbuf_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) opbuf_valid |-> fill_owed_q[opbuf_entry])
  else $error("ak_host_ingress: operand write to an entry that owes no operand");

  a_lbuf_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_valid && !lbuf_ready |=> lbuf_valid && $stable(
      lbuf_entry
  ) && $stable(
      lbuf_data
  ))
  else $error("ak_host_ingress: line write dropped or changed before ready");

  a_opbuf_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      opbuf_valid && !opbuf_ready |=> opbuf_valid && $stable(
      opbuf_entry
  ) && $stable(
      opbuf_data
  ))
  else $error("ak_host_ingress: operand write dropped or changed before ready");

  a_fill_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lbuf_valid && lbuf_ready) || (opbuf_valid && opbuf_ready) |=> alloc_fill_valid)
  else $error("ak_host_ingress: slot written without a fill report");

  // ERROR RESPONSE AND LOG
  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ))
  else $error("ak_host_ingress: error response dropped or changed before ready");

  a_rsp_is_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> (rsp.kind == RspErr) && (rsp.code != ErrNone) && (rsp.source == SOURCE))
  else $error("ak_host_ingress: error response without an error code");

  a_log_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid && !log_ready |=> log_valid && $stable(
      log_entry
  ))
  else $error("ak_host_ingress: log entry dropped or changed before ready");

  a_log_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid |-> (log_entry.class_id != ElogNone) && (log_entry.source == SOURCE))
  else $error("ak_host_ingress: log entry without a class");

  a_birsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      birsp_out_valid && !birsp_out_ready |=> birsp_out_valid && $stable(
      birsp_out
  ))
  else $error("ak_host_ingress: snoop response dropped or changed before ready");

endmodule
