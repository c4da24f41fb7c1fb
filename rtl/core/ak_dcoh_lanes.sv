// Host 0 lane and lane 1, which is host 1 or the accelerator port.
module ak_dcoh_lanes
  import ak_pkg::*;
#(
    parameter int unsigned HOSTS = 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic init_done,

    // HOST PORTS
    input  logic [HOSTS-1:0]                    host_req_valid,
    output logic [HOSTS-1:0]                    host_req_ready,
    input  logic [HOSTS-1:0][              3:0] host_req_opcode,
    input  logic [HOSTS-1:0][ HostTagWidth-1:0] host_req_tag,
    input  logic [HOSTS-1:0][HostAddrWidth-1:0] host_req_addr,
    output logic [HOSTS-1:0]                    host_req_credit,
    output logic [HOSTS-1:0]                    host_req_wb_credit,
    input  logic [HOSTS-1:0]                    host_rwd_valid,
    output logic [HOSTS-1:0]                    host_rwd_ready,
    input  logic [HOSTS-1:0][              3:0] host_rwd_opcode,
    input  logic [HOSTS-1:0][ HostTagWidth-1:0] host_rwd_tag,
    input  logic [HOSTS-1:0][HostAddrWidth-1:0] host_rwd_addr,
    input  logic [HOSTS-1:0][              3:0] host_rwd_amo_op,
    input  logic [HOSTS-1:0][              1:0] host_rwd_amo_size,
    input  logic [HOSTS-1:0][    LineWidth-1:0] host_rwd_data,
    input  logic [HOSTS-1:0]                    host_rwd_poison,
    input  logic [HOSTS-1:0]                    host_rwd_last,
    output logic [HOSTS-1:0]                    host_rwd_credit,
    output logic [HOSTS-1:0]                    host_rwd_wb_credit,
    input  logic [HOSTS-1:0]                    host_birsp_valid,
    output logic [HOSTS-1:0]                    host_birsp_ready,
    input  logic [HOSTS-1:0][SnoopTagWidth-1:0] host_birsp_tag,
    input  logic [HOSTS-1:0][              1:0] host_birsp_state,
    input  logic [HOSTS-1:0][    LineWidth-1:0] host_birsp_data,
    input  logic [HOSTS-1:0]                    host_birsp_poison,
    output logic [HOSTS-1:0]                    host_birsp_credit,
    output logic [HOSTS-1:0]                    host_ndr_valid,
    input  logic [HOSTS-1:0]                    host_ndr_ready,
    output logic [HOSTS-1:0][              1:0] host_ndr_opcode,
    output logic [HOSTS-1:0][ HostTagWidth-1:0] host_ndr_tag,
    output logic [HOSTS-1:0][ ErrCodeWidth-1:0] host_ndr_err_code,
    input  logic [HOSTS-1:0]                    host_ndr_credit,
    output logic [HOSTS-1:0]                    host_drs_valid,
    input  logic [HOSTS-1:0]                    host_drs_ready,
    output logic [HOSTS-1:0][ HostTagWidth-1:0] host_drs_tag,
    output logic [HOSTS-1:0][    LineWidth-1:0] host_drs_data,
    output logic [HOSTS-1:0]                    host_drs_poison,
    output logic [HOSTS-1:0][              1:0] host_drs_state,
    input  logic [HOSTS-1:0]                    host_drs_credit,
    output logic [HOSTS-1:0]                    host_bisnp_valid,
    input  logic [HOSTS-1:0]                    host_bisnp_ready,
    output logic [HOSTS-1:0][              1:0] host_bisnp_opcode,
    output logic [HOSTS-1:0][SnoopTagWidth-1:0] host_bisnp_tag,
    output logic [HOSTS-1:0][HostAddrWidth-1:0] host_bisnp_addr,
    input  logic [HOSTS-1:0]                    host_bisnp_credit,

    // ACCELERATOR
    // Inputs stay unread in the two-host build.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    AccIdWidth-1:0] acc_awid,
    input  logic [  AccAddrWidth-1:0] acc_awaddr,
    input  logic [               7:0] acc_awlen,
    input  logic [               2:0] acc_awsize,
    input  logic [               1:0] acc_awburst,
    input  logic [               5:0] acc_awatop,
    input  logic                      acc_awvalid,
    output logic                      acc_awready,
    input  logic [     LineWidth-1:0] acc_wdata,
    input  logic [     LineBytes-1:0] acc_wstrb,
    input  logic                      acc_wlast,
    input  logic [AccPoisonWidth-1:0] acc_wpoison,
    input  logic                      acc_wvalid,
    output logic                      acc_wready,
    output logic [    AccIdWidth-1:0] acc_bid,
    output logic [               1:0] acc_bresp,
    output logic                      acc_bvalid,
    input  logic                      acc_bready,
    input  logic [    AccIdWidth-1:0] acc_arid,
    input  logic [  AccAddrWidth-1:0] acc_araddr,
    input  logic [               7:0] acc_arlen,
    input  logic [               2:0] acc_arsize,
    input  logic [               1:0] acc_arburst,
    input  logic                      acc_arvalid,
    output logic                      acc_arready,
    output logic [    AccIdWidth-1:0] acc_rid,
    output logic [     LineWidth-1:0] acc_rdata,
    output logic [               1:0] acc_rresp,
    output logic                      acc_rlast,
    output logic [AccPoisonWidth-1:0] acc_rpoison,
    output logic                      acc_rvalid,
    input  logic                      acc_rready,
    /* verilator lint_on UNUSEDSIGNAL */

    // LANE 0
    ak_alloc_if.lane      alloc_lane0,
    ak_lbuf_wr_if.client  lbuf_wr_lane0,
    ak_opbuf_wr_if.client opbuf_wr_lane0,
    ak_rsp_if.dst         trk_rsp0,
    ak_lbuf_rd_if.client  lbuf_rd_egress0,
    ak_amo_rsp_if.dst     amo_old_host0,
    ak_bisnp_if.egress    bisnp0,
    ak_birsp_if.ingress   birsp0,
    ak_elog_if.src        elog_ingress0,

    // LANE 1
    ak_alloc_if.lane      alloc_lane1,
    ak_lbuf_wr_if.client  lbuf_wr_lane1,
    ak_opbuf_wr_if.client opbuf_wr_lane1,
    ak_rsp_if.dst         trk_rsp1,
    ak_lbuf_rd_if.client  lbuf_rd_egress1,
    ak_amo_rsp_if.dst     amo_old_lane1,
    ak_bisnp_if.egress    bisnp1,
    ak_birsp_if.ingress   birsp1,
    ak_elog_if.src        elog_ingress1,
    ak_elog_if.src        elog_accel,

    output logic host0_req_event,
    output logic lane1_req_event
);

  ak_rsp_if err_rsp0 ();
  ak_rsp_if err_rsp1 ();
  ak_tag_free_if tag_free0 ();
  ak_tag_free_if tag_free1 ();

  // HOST 0
  ak_host_ingress #(
      .SOURCE   (SrcHost0),
      .TWO_HOSTS(HOSTS == 2)
  ) u_ingress0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .init_done    (init_done),
      .req_valid    (host_req_valid[0]),
      .req_ready    (host_req_ready[0]),
      .req_opcode   (host_req_opcode[0]),
      .req_tag      (host_req_tag[0]),
      .req_addr     (host_req_addr[0]),
      .req_credit   (host_req_credit[0]),
      .req_wb_credit(host_req_wb_credit[0]),
      .rwd_valid    (host_rwd_valid[0]),
      .rwd_ready    (host_rwd_ready[0]),
      .rwd_opcode   (host_rwd_opcode[0]),
      .rwd_tag      (host_rwd_tag[0]),
      .rwd_addr     (host_rwd_addr[0]),
      .rwd_amo_op   (host_rwd_amo_op[0]),
      .rwd_amo_size (host_rwd_amo_size[0]),
      .rwd_data     (host_rwd_data[0]),
      .rwd_poison   (host_rwd_poison[0]),
      .rwd_last     (host_rwd_last[0]),
      .rwd_credit   (host_rwd_credit[0]),
      .rwd_wb_credit(host_rwd_wb_credit[0]),
      .birsp_valid  (host_birsp_valid[0]),
      .birsp_ready  (host_birsp_ready[0]),
      .birsp_tag    (host_birsp_tag[0]),
      .birsp_state  (host_birsp_state[0]),
      .birsp_data   (host_birsp_data[0]),
      .birsp_poison (host_birsp_poison[0]),
      .birsp_credit (host_birsp_credit[0]),
      .alloc        (alloc_lane0),
      .lbuf_wr      (lbuf_wr_lane0),
      .opbuf_wr     (opbuf_wr_lane0),
      .err_rsp      (err_rsp0),
      .elog         (elog_ingress0),
      .tag_free     (tag_free0),
      .birsp        (birsp0),
      .req_event    (host0_req_event)
  );

  ak_host_egress u_egress0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .trk_rsp     (trk_rsp0),
      .err_rsp     (err_rsp0),
      .amo_rsp     (amo_old_host0),
      .snoop       (bisnp0),
      .lbuf_rd     (lbuf_rd_egress0),
      .tag_free    (tag_free0),
      .ndr_valid   (host_ndr_valid[0]),
      .ndr_ready   (host_ndr_ready[0]),
      .ndr_opcode  (host_ndr_opcode[0]),
      .ndr_tag     (host_ndr_tag[0]),
      .ndr_err_code(host_ndr_err_code[0]),
      .ndr_credit  (host_ndr_credit[0]),
      .drs_valid   (host_drs_valid[0]),
      .drs_ready   (host_drs_ready[0]),
      .drs_tag     (host_drs_tag[0]),
      .drs_data    (host_drs_data[0]),
      .drs_poison  (host_drs_poison[0]),
      .drs_state   (host_drs_state[0]),
      .drs_credit  (host_drs_credit[0]),
      .bisnp_valid (host_bisnp_valid[0]),
      .bisnp_ready (host_bisnp_ready[0]),
      .bisnp_opcode(host_bisnp_opcode[0]),
      .bisnp_tag   (host_bisnp_tag[0]),
      .bisnp_addr  (host_bisnp_addr[0]),
      .bisnp_credit(host_bisnp_credit[0])
  );

  // LANE 1
  if (HOSTS == 2) begin : g_host1
    ak_host_ingress #(
        .SOURCE   (SrcHost1),
        .TWO_HOSTS(1'b1)
    ) u_ingress1 (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (cfg),
        .init_done    (init_done),
        .req_valid    (host_req_valid[HOSTS-1]),
        .req_ready    (host_req_ready[HOSTS-1]),
        .req_opcode   (host_req_opcode[HOSTS-1]),
        .req_tag      (host_req_tag[HOSTS-1]),
        .req_addr     (host_req_addr[HOSTS-1]),
        .req_credit   (host_req_credit[HOSTS-1]),
        .req_wb_credit(host_req_wb_credit[HOSTS-1]),
        .rwd_valid    (host_rwd_valid[HOSTS-1]),
        .rwd_ready    (host_rwd_ready[HOSTS-1]),
        .rwd_opcode   (host_rwd_opcode[HOSTS-1]),
        .rwd_tag      (host_rwd_tag[HOSTS-1]),
        .rwd_addr     (host_rwd_addr[HOSTS-1]),
        .rwd_amo_op   (host_rwd_amo_op[HOSTS-1]),
        .rwd_amo_size (host_rwd_amo_size[HOSTS-1]),
        .rwd_data     (host_rwd_data[HOSTS-1]),
        .rwd_poison   (host_rwd_poison[HOSTS-1]),
        .rwd_last     (host_rwd_last[HOSTS-1]),
        .rwd_credit   (host_rwd_credit[HOSTS-1]),
        .rwd_wb_credit(host_rwd_wb_credit[HOSTS-1]),
        .birsp_valid  (host_birsp_valid[HOSTS-1]),
        .birsp_ready  (host_birsp_ready[HOSTS-1]),
        .birsp_tag    (host_birsp_tag[HOSTS-1]),
        .birsp_state  (host_birsp_state[HOSTS-1]),
        .birsp_data   (host_birsp_data[HOSTS-1]),
        .birsp_poison (host_birsp_poison[HOSTS-1]),
        .birsp_credit (host_birsp_credit[HOSTS-1]),
        .alloc        (alloc_lane1),
        .lbuf_wr      (lbuf_wr_lane1),
        .opbuf_wr     (opbuf_wr_lane1),
        .err_rsp      (err_rsp1),
        .elog         (elog_ingress1),
        .tag_free     (tag_free1),
        .birsp        (birsp1),
        .req_event    (lane1_req_event)
    );

    ak_host_egress u_egress1 (
        .clk         (clk),
        .rst_n       (rst_n),
        .trk_rsp     (trk_rsp1),
        .err_rsp     (err_rsp1),
        .amo_rsp     (amo_old_lane1),
        .snoop       (bisnp1),
        .lbuf_rd     (lbuf_rd_egress1),
        .tag_free    (tag_free1),
        .ndr_valid   (host_ndr_valid[HOSTS-1]),
        .ndr_ready   (host_ndr_ready[HOSTS-1]),
        .ndr_opcode  (host_ndr_opcode[HOSTS-1]),
        .ndr_tag     (host_ndr_tag[HOSTS-1]),
        .ndr_err_code(host_ndr_err_code[HOSTS-1]),
        .ndr_credit  (host_ndr_credit[HOSTS-1]),
        .drs_valid   (host_drs_valid[HOSTS-1]),
        .drs_ready   (host_drs_ready[HOSTS-1]),
        .drs_tag     (host_drs_tag[HOSTS-1]),
        .drs_data    (host_drs_data[HOSTS-1]),
        .drs_poison  (host_drs_poison[HOSTS-1]),
        .drs_state   (host_drs_state[HOSTS-1]),
        .drs_credit  (host_drs_credit[HOSTS-1]),
        .bisnp_valid (host_bisnp_valid[HOSTS-1]),
        .bisnp_ready (host_bisnp_ready[HOSTS-1]),
        .bisnp_opcode(host_bisnp_opcode[HOSTS-1]),
        .bisnp_tag   (host_bisnp_tag[HOSTS-1]),
        .bisnp_addr  (host_bisnp_addr[HOSTS-1]),
        .bisnp_credit(host_bisnp_credit[HOSTS-1])
    );
  end else begin : g_accel
    ak_accel_port u_accel (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg),
        .init_done(init_done),
        .awid     (acc_awid),
        .awaddr   (acc_awaddr),
        .awlen    (acc_awlen),
        .awsize   (acc_awsize),
        .awburst  (acc_awburst),
        .awatop   (acc_awatop),
        .awvalid  (acc_awvalid),
        .awready  (acc_awready),
        .wdata    (acc_wdata),
        .wstrb    (acc_wstrb),
        .wlast    (acc_wlast),
        .wpoison  (acc_wpoison),
        .wvalid   (acc_wvalid),
        .wready   (acc_wready),
        .bid      (acc_bid),
        .bresp    (acc_bresp),
        .bvalid   (acc_bvalid),
        .bready   (acc_bready),
        .arid     (acc_arid),
        .araddr   (acc_araddr),
        .arlen    (acc_arlen),
        .arsize   (acc_arsize),
        .arburst  (acc_arburst),
        .arvalid  (acc_arvalid),
        .arready  (acc_arready),
        .rid      (acc_rid),
        .rdata    (acc_rdata),
        .rresp    (acc_rresp),
        .rlast    (acc_rlast),
        .rpoison  (acc_rpoison),
        .rvalid   (acc_rvalid),
        .rready   (acc_rready),
        .alloc    (alloc_lane1),
        .lbuf_wr  (lbuf_wr_lane1),
        .opbuf_wr (opbuf_wr_lane1),
        .trk_rsp  (trk_rsp1),
        .lbuf_rd  (lbuf_rd_egress1),
        .amo_rsp  (amo_old_lane1),
        .elog     (elog_accel),
        .req_event(lane1_req_event)
    );

    // Host 1 has no ingress or egress in this build
    assign elog_ingress1.valid = 1'b0;
    assign elog_ingress1.entry = '0;
    assign elog_ingress1.lost  = 1'b0;
    assign birsp1.valid        = 1'b0;
    assign birsp1.rsp          = '0;
    assign birsp1.arrived      = 1'b0;
    assign birsp1.arrived_tag  = '0;
    assign bisnp1.ready        = 1'b0;
    assign bisnp1.sent         = 1'b0;
  end

  // The 2H build has no accelerator port, so its outputs stay low
  if (HOSTS == 2) begin : g_no_accel
    assign acc_awready      = 1'b0;
    assign acc_wready       = 1'b0;
    assign acc_bid          = '0;
    assign acc_bresp        = '0;
    assign acc_bvalid       = 1'b0;
    assign acc_arready      = 1'b0;
    assign acc_rid          = '0;
    assign acc_rdata        = '0;
    assign acc_rresp        = '0;
    assign acc_rlast        = 1'b0;
    assign acc_rpoison      = '0;
    assign acc_rvalid       = 1'b0;

    assign elog_accel.valid = 1'b0;
    assign elog_accel.entry = '0;
    assign elog_accel.lost  = 1'b0;
  end

endmodule
