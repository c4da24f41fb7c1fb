// Formal harness of one host egress: every response taken leaves exactly once.
module ak_egress_formal
  import ak_pkg::*;
#(
    parameter int unsigned PROGRESS_BOUND = 4
) (
    input logic clk,
    input logic rst_n,

    // SOURCES
    input logic                    trk_valid,
    input rsp_t                    trk_rsp,
    input logic                    err_valid,
    input rsp_t                    err_rsp,
    input logic                    amo_valid,
    input amo_rsp_t                amo_rsp,
    input logic                    snoop_valid,
    input bisnp_t                  snoop_snp,
    input logic                    lbuf_ready,
    input logic [   LineWidth-1:0] lbuf_data,
    input logic [HostTagWidth-1:0] watched_tag,

    // LINK
    input logic ndr_ready,
    input logic ndr_credit,
    input logic drs_ready,
    input logic drs_credit,
    input logic bisnp_ready,
    input logic bisnp_credit
);

  localparam int unsigned HeldWidth = 5;
  localparam int unsigned StallWidth = 4;

  ak_rsp_if trk ();
  ak_rsp_if err ();
  ak_amo_rsp_if amo ();
  ak_bisnp_if snoop ();
  ak_lbuf_rd_if lbuf_rd ();
  ak_tag_free_if tag_free ();

  logic                     ndr_valid;
  logic [              1:0] ndr_opcode;
  logic [ HostTagWidth-1:0] ndr_tag;
  logic [ ErrCodeWidth-1:0] ndr_err_code;
  logic                     drs_valid;
  logic [ HostTagWidth-1:0] drs_tag;
  logic [    LineWidth-1:0] drs_data;
  logic                     drs_poison;
  logic [              1:0] drs_state;
  logic                     bisnp_valid;
  logic [              1:0] bisnp_opcode;
  logic [SnoopTagWidth-1:0] bisnp_tag;
  logic [HostAddrWidth-1:0] bisnp_addr;

  assign trk.valid  = trk_valid;
  assign trk.rsp    = trk_rsp;
  assign err.valid  = err_valid;
  assign err.rsp    = err_rsp;
  assign amo.valid  = amo_valid;
  assign amo.rsp    = amo_rsp;
  assign snoop.valid = snoop_valid;
  assign snoop.snp   = snoop_snp;

  // Line data comes exactly one cycle after an accepted read.
  logic lbuf_answer_q;

  assign lbuf_rd.req_ready = lbuf_ready;
  assign lbuf_rd.rsp_valid = lbuf_answer_q;
  assign lbuf_rd.rsp_data  = lbuf_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lbuf_answer_q <= 1'b0;
    end else begin
      lbuf_answer_q <= lbuf_rd.req_valid && lbuf_rd.req_ready;
    end
  end

  // DESIGN
  ak_host_egress u_egress (
      .clk         (clk),
      .rst_n       (rst_n),
      .trk_rsp     (trk),
      .err_rsp     (err),
      .amo_rsp     (amo),
      .snoop       (snoop),
      .lbuf_rd     (lbuf_rd),
      .tag_free    (tag_free),
      .ndr_valid   (ndr_valid),
      .ndr_ready   (ndr_ready),
      .ndr_opcode  (ndr_opcode),
      .ndr_tag     (ndr_tag),
      .ndr_err_code(ndr_err_code),
      .ndr_credit  (ndr_credit),
      .drs_valid   (drs_valid),
      .drs_ready   (drs_ready),
      .drs_tag     (drs_tag),
      .drs_data    (drs_data),
      .drs_poison  (drs_poison),
      .drs_state   (drs_state),
      .drs_credit  (drs_credit),
      .bisnp_valid (bisnp_valid),
      .bisnp_ready (bisnp_ready),
      .bisnp_opcode(bisnp_opcode),
      .bisnp_tag   (bisnp_tag),
      .bisnp_addr  (bisnp_addr),
      .bisnp_credit(bisnp_credit)
  );

  // COUNTS AT THE PORTS
  // Messages taken and not yet sent, on each channel and for one free tag.
  logic                    ndr_take;
  logic                    drs_take;
  logic                    ndr_send;
  logic                    drs_send;
  logic                    ndr_take_watched;
  logic                    drs_take_watched;
  logic [   HeldWidth-1:0] ndr_held_q;
  logic [   HeldWidth-1:0] drs_held_q;
  logic [   HeldWidth-1:0] ndr_watched_q;
  logic [   HeldWidth-1:0] drs_watched_q;
  logic [TxCreditWidth:0] ndr_credits_q;
  logic [TxCreditWidth:0] drs_credits_q;
  logic [TxCreditWidth:0] bisnp_credits_q;
  logic [  StallWidth-1:0] ndr_stall_q;
  logic [  StallWidth-1:0] drs_stall_q;

  assign ndr_take = (trk.valid && trk.ready && trk.rsp.kind != RspDrs) || (err.valid && err.ready);
  assign drs_take = (trk.valid && trk.ready && trk.rsp.kind == RspDrs) || (amo.valid && amo.ready);
  assign ndr_send = ndr_valid && ndr_ready;
  assign drs_send = drs_valid && drs_ready;
  assign ndr_take_watched = (trk.valid && trk.ready && trk.rsp.kind != RspDrs &&
                             trk.rsp.tag == watched_tag) ||
      (err.valid && err.ready && err.rsp.tag == watched_tag);
  assign drs_take_watched = (trk.valid && trk.ready && trk.rsp.kind == RspDrs &&
                             trk.rsp.tag == watched_tag) ||
      (amo.valid && amo.ready && amo.rsp.tag == watched_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_held_q      <= '0;
      drs_held_q      <= '0;
      ndr_watched_q   <= '0;
      drs_watched_q   <= '0;
      ndr_credits_q   <= '0;
      drs_credits_q   <= '0;
      bisnp_credits_q <= '0;
      ndr_stall_q     <= '0;
      drs_stall_q     <= '0;
    end else begin
      ndr_held_q <= ndr_held_q + HeldWidth'(ndr_take) - HeldWidth'(ndr_send);
      drs_held_q <= drs_held_q + HeldWidth'(drs_take) - HeldWidth'(drs_send);
      ndr_watched_q <= ndr_watched_q + HeldWidth'(ndr_take_watched) -
          HeldWidth'(ndr_send && ndr_tag == watched_tag);
      drs_watched_q <= drs_watched_q + HeldWidth'(drs_take_watched) -
          HeldWidth'(drs_send && drs_tag == watched_tag);
      ndr_credits_q <= ndr_credits_q + (TxCreditWidth + 1)'(ndr_credit) -
          (TxCreditWidth + 1)'(ndr_send);
      drs_credits_q <= drs_credits_q + (TxCreditWidth + 1)'(drs_credit) -
          (TxCreditWidth + 1)'(drs_send);
      bisnp_credits_q <= bisnp_credits_q + (TxCreditWidth + 1)'(bisnp_credit) -
          (TxCreditWidth + 1)'(bisnp_valid && bisnp_ready);

      // A held message waits only while the link is not ready or has no credit.
      ndr_stall_q <= (ndr_held_q != '0 && ndr_ready && ndr_credits_q != '0 && !ndr_send) ?
          ndr_stall_q + 1'b1 : '0;
      drs_stall_q <= (drs_held_q != '0 && drs_ready && drs_credits_q != '0 && !drs_send) ?
          drs_stall_q + 1'b1 : '0;
    end
  end

  // ENVIRONMENT
  // Every source holds its message stable until it is taken, and the host
  // never returns more credits than the counters hold.
  logic       first_q = 1'b1;
  logic       trk_held_q;
  logic       err_held_q;
  logic       amo_held_q;
  logic       snoop_held_q;
  rsp_t       trk_rsp_q;
  rsp_t       err_rsp_q;
  amo_rsp_t   amo_rsp_q;
  bisnp_t     snoop_snp_q;
  logic [HostTagWidth-1:0] watched_tag_q;

  always_ff @(posedge clk) begin
    first_q       <= 1'b0;
    trk_held_q    <= rst_n && trk.valid && !trk.ready;
    err_held_q    <= rst_n && err.valid && !err.ready;
    amo_held_q    <= rst_n && amo.valid && !amo.ready;
    snoop_held_q  <= rst_n && snoop.valid && !snoop.ready;
    trk_rsp_q     <= trk_rsp;
    err_rsp_q     <= err_rsp;
    amo_rsp_q     <= amo_rsp;
    snoop_snp_q   <= snoop_snp;
    watched_tag_q <= watched_tag;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (watched_tag == watched_tag_q);
      assume (!trk_held_q || (trk_valid && trk_rsp == trk_rsp_q));
      assume (!err_held_q || (err_valid && err_rsp == err_rsp_q));
      assume (!amo_held_q || (amo_valid && amo_rsp == amo_rsp_q));
      assume (!snoop_held_q || (snoop_valid && snoop_snp == snoop_snp_q));
      assume (!trk_valid || trk_rsp.state != 2'd3);
      assume (!trk_valid || !trk_rsp.poison || trk_rsp.state == GrantI);
      assume (!ndr_credit || ndr_credits_q < (TxCreditWidth + 1)'(255));
      assume (!drs_credit || drs_credits_q < (TxCreditWidth + 1)'(255));
      assume (!bisnp_credit || bisnp_credits_q < (TxCreditWidth + 1)'(255));
    end
  end

  // PROPERTIES
  always_comb begin
    if (!first_q && rst_n) begin
      ndr_sent_once : assert (!ndr_send || ndr_held_q != '0);
      drs_sent_once : assert (!drs_send || drs_held_q != '0);
      ndr_tag_sent_once : assert (!(ndr_send && ndr_tag == watched_tag) || ndr_watched_q != '0);
      drs_tag_sent_once : assert (!(drs_send && drs_tag == watched_tag) || drs_watched_q != '0);
      ndr_progress : assert (ndr_stall_q <= StallWidth'(PROGRESS_BOUND));
      drs_progress : assert (drs_stall_q <= StallWidth'(PROGRESS_BOUND));
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{ndr_opcode, ndr_err_code, drs_data, drs_poison, drs_state,
                            bisnp_opcode, bisnp_tag, bisnp_addr, tag_free.ndr_valid,
                            tag_free.ndr_tag, tag_free.drs_valid, tag_free.drs_tag, snoop.sent};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
