// Assertions bound into ak_host_egress.
module ak_host_egress_chk
  import ak_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // INPUTS
    input logic                         trk_valid,
    input logic                         trk_ready,
    input rsp_kind_e                    trk_kind,
    input logic      [  EntryWidth-1:0] trk_entry,
    input logic                         err_valid,
    input logic                         err_ready,
    input logic                         amo_valid,
    input logic                         amo_ready,
    input logic                         snoop_valid,
    input logic                         snoop_ready,
    input logic                         snoop_sent,
    input logic                         lbuf_req_valid,
    input logic                         lbuf_req_ready,
    input logic      [  EntryWidth-1:0] lbuf_req_entry,
    input logic                         lbuf_rsp_valid,
    input logic                         tag_free_ndr_valid,
    input logic      [HostTagWidth-1:0] tag_free_ndr_tag,
    input logic                         tag_free_drs_valid,
    input logic      [HostTagWidth-1:0] tag_free_drs_tag,

    // LINK
    input logic                     ndr_valid,
    input logic                     ndr_ready,
    input logic [              1:0] ndr_opcode,
    input logic [ HostTagWidth-1:0] ndr_tag,
    input logic [ ErrCodeWidth-1:0] ndr_err_code,
    input logic                     ndr_credit,
    input logic                     drs_valid,
    input logic                     drs_ready,
    input logic [ HostTagWidth-1:0] drs_tag,
    input logic [    LineWidth-1:0] drs_data,
    input logic                     drs_poison,
    input logic [              1:0] drs_state,
    input logic                     drs_credit,
    input logic                     bisnp_valid,
    input logic                     bisnp_ready,
    input logic [              1:0] bisnp_opcode,
    input logic [SnoopTagWidth-1:0] bisnp_tag,
    input logic [HostAddrWidth-1:0] bisnp_addr,
    input logic                     bisnp_credit
);

  localparam int unsigned CountWidth = 32;
  localparam int unsigned MarkDepth = 16;
  localparam int unsigned MarkPtrWidth = $clog2(MarkDepth);

  logic [ TxCreditWidth:0] ndr_credits_q;
  logic [ TxCreditWidth:0] drs_credits_q;
  logic [ TxCreditWidth:0] bisnp_credits_q;

  logic                    ndr_accept;
  logic                    drs_accept;
  logic [  CountWidth-1:0] ndr_accepted_q;
  logic [  CountWidth-1:0] drs_accepted_q;
  logic [  CountWidth-1:0] ndr_sent_q;
  logic [  CountWidth-1:0] drs_sent_q;
  logic [  CountWidth-1:0] ndr_mark_q      [MarkDepth];
  logic [  CountWidth-1:0] drs_mark_q      [MarkDepth];
  logic [MarkPtrWidth-1:0] mark_write_q;
  logic [MarkPtrWidth-1:0] mark_read_q;

  // CREDIT MODEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_credits_q   <= '0;
      drs_credits_q   <= '0;
      bisnp_credits_q <= '0;
    end else begin
      ndr_credits_q <= ndr_credits_q + (TxCreditWidth + 1)'(ndr_credit)
          - (TxCreditWidth + 1)'(ndr_valid && ndr_ready);
      drs_credits_q <= drs_credits_q + (TxCreditWidth + 1)'(drs_credit)
          - (TxCreditWidth + 1)'(drs_valid && drs_ready);
      bisnp_credits_q <= bisnp_credits_q + (TxCreditWidth + 1)'(bisnp_credit)
          - (TxCreditWidth + 1)'(bisnp_valid && bisnp_ready);
    end
  end

  // RESET
  // The check starts one reset edge into reset, because the flops hold their
  // start-up values until that edge.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !ndr_valid && !drs_valid && !bisnp_valid && !lbuf_req_valid)
  else $error("ak_host_egress: output valid in reset");

  // LINK HANDSHAKES
  a_ndr_held :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_valid && !ndr_ready |=>
      ndr_valid && $stable(
      {ndr_opcode, ndr_tag, ndr_err_code}
  ))
  else $error("ak_host_egress: NDR dropped or changed before ready");

  a_drs_held :
  assert property (@(posedge clk) disable iff (!rst_n) drs_valid && !drs_ready |=>
      drs_valid && $stable(
      {drs_tag, drs_data, drs_poison, drs_state}
  ))
  else $error("ak_host_egress: DRS dropped or changed before ready");

  a_bisnp_held :
  assert property (@(posedge clk) disable iff (!rst_n) bisnp_valid && !bisnp_ready |=>
      bisnp_valid && $stable(
      {bisnp_opcode, bisnp_tag, bisnp_addr}
  ))
  else $error("ak_host_egress: BISnp dropped or changed before ready");

  a_ndr_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_valid |-> ndr_credits_q != '0)
  else $error("ak_host_egress: NDR offered without a credit");

  a_drs_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) drs_valid |-> drs_credits_q != '0)
  else $error("ak_host_egress: DRS offered without a credit");

  a_bisnp_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) bisnp_valid |-> bisnp_credits_q != '0)
  else $error("ak_host_egress: BISnp offered without a credit");

  a_drs_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      drs_valid |-> drs_state inside {GrantI, GrantS, GrantE})
  else $error("ak_host_egress: DRS with an unused state value");

  a_drs_poison_grants_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) drs_valid && drs_poison |-> drs_state == GrantI)
  else $error("ak_host_egress: poisoned DRS grants a cached state");

  a_ndr_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      ndr_valid |-> (ndr_opcode == NdrErr) == (ndr_err_code != ErrNone))
  else $error("ak_host_egress: NDR opcode and error code disagree");

  // LINE BUFFER READ
  a_lbuf_held :
  assert property (@(posedge clk) disable iff (!rst_n) lbuf_req_valid && !lbuf_req_ready |=>
      lbuf_req_valid && $stable(
      lbuf_req_entry
  ))
  else $error("ak_host_egress: line read dropped or changed before ready");

  a_lbuf_for_drs :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_req_valid |-> trk_valid && (trk_kind == RspDrs) && (lbuf_req_entry == trk_entry))
  else $error("ak_host_egress: line read without a DRS descriptor");

  a_lbuf_data_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_req_valid && lbuf_req_ready |=> lbuf_rsp_valid)
  else $error("ak_host_egress: line data missing the cycle after the read");

  // TAG RELEASE
  a_ndr_release :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_valid && ndr_ready |=>
      tag_free_ndr_valid && (tag_free_ndr_tag == $past(
      ndr_tag
  )))
  else $error("ak_host_egress: NDR left without releasing its tag");

  a_drs_release :
  assert property (@(posedge clk) disable iff (!rst_n) drs_valid && drs_ready |=>
      tag_free_drs_valid && (tag_free_drs_tag == $past(
      drs_tag
  )))
  else $error("ak_host_egress: DRS left without releasing its tag");

  a_release_only_after_send :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_free_ndr_valid || tag_free_drs_valid |->
      $past(
      ndr_valid && ndr_ready
  ) || $past(
      drs_valid && drs_ready
  ))
  else $error("ak_host_egress: tag released with no response sent");

  a_snoop_sent :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_sent == $past(
      bisnp_valid && bisnp_ready
  ))
  else $error("ak_host_egress: snoop sent pulse does not follow BISnp");

  // SNOOP AFTER RESPONSE
  // Each channel leaves in acceptance order, so a snoop may leave once each
  // channel has sent as many messages as it had accepted by the snoop's own
  // acceptance.
  assign ndr_accept = (trk_valid && trk_ready && (trk_kind != RspDrs)) || (err_valid && err_ready);
  assign drs_accept = (trk_valid && trk_ready && (trk_kind == RspDrs)) || (amo_valid && amo_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_accepted_q <= '0;
      drs_accepted_q <= '0;
      ndr_sent_q     <= '0;
      drs_sent_q     <= '0;
      mark_write_q   <= '0;
      mark_read_q    <= '0;
    end else begin
      ndr_accepted_q <= ndr_accepted_q + CountWidth'(ndr_accept);
      drs_accepted_q <= drs_accepted_q + CountWidth'(drs_accept);
      ndr_sent_q     <= ndr_sent_q + CountWidth'(ndr_valid && ndr_ready);
      drs_sent_q     <= drs_sent_q + CountWidth'(drs_valid && drs_ready);
      if (snoop_valid && snoop_ready) begin
        mark_write_q <= mark_write_q + 1'b1;
      end
      if (bisnp_valid && bisnp_ready) begin
        mark_read_q <= mark_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snoop_valid && snoop_ready) begin
      ndr_mark_q[mark_write_q] <= ndr_accepted_q + CountWidth'(ndr_accept);
      drs_mark_q[mark_write_q] <= drs_accepted_q + CountWidth'(drs_accept);
    end
  end

  a_one_ndr_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trk_valid && trk_ready && (trk_kind != RspDrs) && err_valid && err_ready))
  else $error("ak_host_egress: two NDR messages accepted in one cycle");

  a_one_drs_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trk_valid && trk_ready && (trk_kind == RspDrs) && amo_valid && amo_ready))
  else $error("ak_host_egress: two DRS messages accepted in one cycle");

  a_snoop_after_response :
  assert property (@(posedge clk) disable iff (!rst_n) bisnp_valid && bisnp_ready |->
      (ndr_sent_q >= ndr_mark_q[mark_read_q]) && (drs_sent_q >= drs_mark_q[mark_read_q]))
  else $error("ak_host_egress: BISnp overtook a response accepted before it");

  // NOTHING LOST OR DUPLICATED
  // A message leaves only for one taken in an earlier cycle, and a held
  // message leaves within ProgressBound cycles while its link is ready and
  // has a credit.
  localparam int unsigned ProgressBound = 4;
  localparam int unsigned StallWidth = 4;

  logic [StallWidth-1:0] ndr_stall_q;
  logic [StallWidth-1:0] drs_stall_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_stall_q <= '0;
      drs_stall_q <= '0;
    end else begin
      ndr_stall_q <= (ndr_sent_q != ndr_accepted_q && ndr_ready && ndr_credits_q != '0 &&
                      !(ndr_valid && ndr_ready)) ? ndr_stall_q + 1'b1 : '0;
      drs_stall_q <= (drs_sent_q != drs_accepted_q && drs_ready && drs_credits_q != '0 &&
                      !(drs_valid && drs_ready)) ? drs_stall_q + 1'b1 : '0;
    end
  end

  a_ndr_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_valid && ndr_ready |-> ndr_sent_q != ndr_accepted_q)
  else $error("ak_host_egress: NDR sent with no message taken");

  a_drs_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n) drs_valid && drs_ready |-> drs_sent_q != drs_accepted_q)
  else $error("ak_host_egress: DRS sent with no message taken");

  a_ndr_progress :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_stall_q <= StallWidth'(ProgressBound))
  else $error("ak_host_egress: NDR held with a ready, credited link");

  a_drs_progress :
  assert property (@(posedge clk) disable iff (!rst_n) drs_stall_q <= StallWidth'(ProgressBound))
  else $error("ak_host_egress: DRS held with a ready, credited link");

endmodule
