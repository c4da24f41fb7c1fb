// Host egress: NDR, DRS and BISnp channels with credits and tag release.
module ak_host_egress
  import ak_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ak_rsp_if.dst         trk_rsp,
    ak_rsp_if.dst         err_rsp,
    ak_amo_rsp_if.dst     amo_rsp,
    ak_bisnp_if.egress    snoop,
    ak_lbuf_rd_if.client  lbuf_rd,
    ak_tag_free_if.egress tag_free,

    // NDR
    output logic                    ndr_valid,
    input  logic                    ndr_ready,
    output logic [             1:0] ndr_opcode,
    output logic [HostTagWidth-1:0] ndr_tag,
    output logic [ErrCodeWidth-1:0] ndr_err_code,
    input  logic                    ndr_credit,

    // DRS
    output logic                    drs_valid,
    input  logic                    drs_ready,
    output logic [HostTagWidth-1:0] drs_tag,
    output logic [   LineWidth-1:0] drs_data,
    output logic                    drs_poison,
    output logic [             1:0] drs_state,
    input  logic                    drs_credit,

    // BISNP
    output logic                     bisnp_valid,
    input  logic                     bisnp_ready,
    output logic [              1:0] bisnp_opcode,
    output logic [SnoopTagWidth-1:0] bisnp_tag,
    output logic [HostAddrWidth-1:0] bisnp_addr,
    input  logic                     bisnp_credit
);

  localparam int unsigned NdrDepth = 4;
  localparam int unsigned DrsDepth = 4;
  localparam int unsigned SnoopDepth = 4;
  localparam int unsigned HeldWidth = $clog2(((NdrDepth > DrsDepth) ? NdrDepth : DrsDepth) + 1);

  logic                 trk_is_drs;
  logic                 ndr_trk_ready;
  logic                 drs_trk_ready;
  logic [HeldWidth-1:0] ndr_held_next;
  logic [HeldWidth-1:0] drs_held_next;
  logic                 ndr_sent;
  logic                 drs_sent;

  // TRACKER SPLIT
  assign trk_is_drs = trk_rsp.rsp.kind == RspDrs;
  assign trk_rsp.ready = trk_is_drs ? drs_trk_ready : ndr_trk_ready;

  // NDR
  ak_egress_ndr #(
      .DEPTH(NdrDepth)
  ) u_ndr (
      .clk         (clk),
      .rst_n       (rst_n),
      .trk_valid   (trk_rsp.valid && !trk_is_drs),
      .trk_ready   (ndr_trk_ready),
      .trk_rsp     (trk_rsp.rsp),
      .err_valid   (err_rsp.valid),
      .err_ready   (err_rsp.ready),
      .err_rsp     (err_rsp.rsp),
      .ndr_valid   (ndr_valid),
      .ndr_ready   (ndr_ready),
      .ndr_opcode  (ndr_opcode),
      .ndr_tag     (ndr_tag),
      .ndr_err_code(ndr_err_code),
      .ndr_credit  (ndr_credit),
      .held_next   (ndr_held_next),
      .sent        (ndr_sent)
  );

  // DRS
  ak_egress_drs #(
      .DEPTH(DrsDepth)
  ) u_drs (
      .clk           (clk),
      .rst_n         (rst_n),
      .trk_valid     (trk_rsp.valid && trk_is_drs),
      .trk_ready     (drs_trk_ready),
      .trk_rsp       (trk_rsp.rsp),
      .amo_valid     (amo_rsp.valid),
      .amo_ready     (amo_rsp.ready),
      .amo_rsp       (amo_rsp.rsp),
      .lbuf_req_valid(lbuf_rd.req_valid),
      .lbuf_req_ready(lbuf_rd.req_ready),
      .lbuf_req_entry(lbuf_rd.req_entry),
      .lbuf_rsp_valid(lbuf_rd.rsp_valid),
      .lbuf_rsp_data (lbuf_rd.rsp_data),
      .drs_valid     (drs_valid),
      .drs_ready     (drs_ready),
      .drs_tag       (drs_tag),
      .drs_data      (drs_data),
      .drs_poison    (drs_poison),
      .drs_state     (drs_state),
      .drs_credit    (drs_credit),
      .held_next     (drs_held_next),
      .sent          (drs_sent)
  );

  // BISNP
  ak_egress_snoop #(
      .DEPTH     (SnoopDepth),
      .HELD_WIDTH(HeldWidth)
  ) u_snoop (
      .clk          (clk),
      .rst_n        (rst_n),
      .snoop_valid  (snoop.valid),
      .snoop_ready  (snoop.ready),
      .snoop        (snoop.snp),
      .snoop_sent   (snoop.sent),
      .ndr_held_next(ndr_held_next),
      .ndr_sent     (ndr_sent),
      .drs_held_next(drs_held_next),
      .drs_sent     (drs_sent),
      .bisnp_valid  (bisnp_valid),
      .bisnp_ready  (bisnp_ready),
      .bisnp_opcode (bisnp_opcode),
      .bisnp_tag    (bisnp_tag),
      .bisnp_addr   (bisnp_addr),
      .bisnp_credit (bisnp_credit)
  );

  // TAG RELEASE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_free.ndr_valid <= 1'b0;
      tag_free.drs_valid <= 1'b0;
    end else begin
      tag_free.ndr_valid <= ndr_sent;
      tag_free.drs_valid <= drs_sent;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_free.ndr_tag <= '0;
      tag_free.drs_tag <= '0;
    end else begin
      if (ndr_sent) begin
        tag_free.ndr_tag <= ndr_tag;
      end
      if (drs_sent) begin
        tag_free.drs_tag <= drs_tag;
      end
    end
  end

endmodule
