// Lanes, tracker and shared resources of both builds.
module ak_dcoh_core
  import ak_pkg::*;
#(
    parameter int unsigned HOSTS       = 1,
    parameter bit          HAS_ACCEL   = 1'b1,
    parameter int unsigned TRACKERS    = 256,
    parameter int unsigned FILTER_SETS = 4096
) (
    input logic clk,
    input logic rst_n,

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

    // MEMORY CHANNELS
    output logic [NumMemChannels-1:0][  MemIdWidth-1:0] mem_awid,
    output logic [NumMemChannels-1:0][MemAddrWidth-1:0] mem_awaddr,
    output logic [NumMemChannels-1:0][             7:0] mem_awlen,
    output logic [NumMemChannels-1:0][             2:0] mem_awsize,
    output logic [NumMemChannels-1:0][             1:0] mem_awburst,
    output logic [NumMemChannels-1:0]                   mem_awvalid,
    input  logic [NumMemChannels-1:0]                   mem_awready,
    output logic [NumMemChannels-1:0][   LineWidth-1:0] mem_wdata,
    output logic [NumMemChannels-1:0][   LineBytes-1:0] mem_wstrb,
    output logic [NumMemChannels-1:0]                   mem_wlast,
    output logic [NumMemChannels-1:0]                   mem_wuser,
    output logic [NumMemChannels-1:0]                   mem_wvalid,
    input  logic [NumMemChannels-1:0]                   mem_wready,
    input  logic [NumMemChannels-1:0][  MemIdWidth-1:0] mem_bid,
    input  logic [NumMemChannels-1:0][             1:0] mem_bresp,
    input  logic [NumMemChannels-1:0]                   mem_bvalid,
    output logic [NumMemChannels-1:0]                   mem_bready,
    output logic [NumMemChannels-1:0][  MemIdWidth-1:0] mem_arid,
    output logic [NumMemChannels-1:0][MemAddrWidth-1:0] mem_araddr,
    output logic [NumMemChannels-1:0][             7:0] mem_arlen,
    output logic [NumMemChannels-1:0][             2:0] mem_arsize,
    output logic [NumMemChannels-1:0][             1:0] mem_arburst,
    output logic [NumMemChannels-1:0]                   mem_arvalid,
    input  logic [NumMemChannels-1:0]                   mem_arready,
    input  logic [NumMemChannels-1:0][  MemIdWidth-1:0] mem_rid,
    input  logic [NumMemChannels-1:0][   LineWidth-1:0] mem_rdata,
    input  logic [NumMemChannels-1:0][             1:0] mem_rresp,
    input  logic [NumMemChannels-1:0]                   mem_rlast,
    input  logic [NumMemChannels-1:0]                   mem_ruser,
    input  logic [NumMemChannels-1:0]                   mem_rvalid,
    output logic [NumMemChannels-1:0]                   mem_rready,

    // ACCELERATOR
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

    // APB
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic [ApbDataWidth-1:0] apb_pwdata,
    input  logic [             3:0] apb_pstrb,
    output logic                    apb_pready,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic                    apb_pslverr,

    output logic irq
);

  // SHARED STATE
  cfg_t                 cfg;
  logic                 init_done;
  logic                 tracker_init_done;
  logic                 idle;
  logic [NumEvents-1:0] events;
  logic [NumEvents-1:0] extra_events;
  logic                 host0_req_event;
  logic                 lane1_req_event;
  logic                 evt_atomic;
  logic                 evt_mem_read;
  logic                 evt_mem_write;
  logic                 evt_snoop_sent;
  logic                 evt_snoop_timeout;
  logic                 evt_filter_corr;
  logic                 evt_bias_flip;
  logic                 evt_table_read;
  logic                 evt_table_write;
  logic                 bias_init_done;
  logic                 bias_clear_start;
  logic                 bias_clear_busy;

  // UNIT CONNECTIONS
  ak_alloc_if alloc_lane0 ();
  ak_alloc_if alloc_lane1 ();

  ak_lbuf_wr_if lbuf_wr_lane0 ();
  ak_lbuf_wr_if lbuf_wr_lane1 ();
  ak_lbuf_wr_if lbuf_wr_mem0 ();
  ak_lbuf_wr_if lbuf_wr_mem1 ();
  ak_lbuf_wr_if lbuf_wr_amo ();
  ak_lbuf_wr_if lbuf_wr_snoop ();
  ak_lbuf_rd_if lbuf_rd_mem0 ();
  ak_lbuf_rd_if lbuf_rd_mem1 ();
  ak_lbuf_rd_if lbuf_rd_egress0 ();
  ak_lbuf_rd_if lbuf_rd_egress1 ();
  ak_lbuf_rd_if lbuf_rd_amo ();

  ak_opbuf_wr_if opbuf_wr_lane0 ();
  ak_opbuf_wr_if opbuf_wr_lane1 ();
  ak_opbuf_rd_if opbuf_rd_amo ();

  ak_mem_cmd_if rd_cmd0 ();
  ak_mem_cmd_if rd_cmd1 ();
  ak_mem_cmd_if wr_cmd0 ();
  ak_mem_cmd_if wr_cmd1 ();
  ak_mem_cpl_if mem_cpl0 ();
  ak_mem_cpl_if mem_cpl1 ();

  ak_amo_if amo ();
  ak_amo_rsp_if amo_old ();
  ak_amo_rsp_if amo_old_host0 ();
  ak_amo_rsp_if amo_old_lane1 ();

  ak_rsp_if trk_rsp0 ();
  ak_rsp_if trk_rsp1 ();

  ak_bisnp_if bisnp0 ();
  ak_bisnp_if bisnp1 ();
  ak_birsp_if birsp0 ();
  ak_birsp_if birsp1 ();
  ak_filter_if filter ();
  ak_snoop_if snoop ();
  ak_setinv_if setinv ();
  ak_bias_if bias_lookup ();
  ak_bias_flip_if bias_flip ();
  ak_bias_mem_if bias_mem ();
  ak_bias_mem_if bias_mem0 ();
  ak_bias_mem_if bias_mem1 ();

  ak_elog_if elog_ingress0 ();
  ak_elog_if elog_ingress1 ();
  ak_elog_if elog_tracker ();
  ak_elog_if elog_snoop ();
  ak_elog_if elog_filter ();
  ak_elog_if elog_accel ();
  ak_elog_if elog_bias ();

  // HOST LANES
  ak_dcoh_lanes #(
      .HOSTS(HOSTS)
  ) u_lanes (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .init_done         (init_done),
      .host_req_valid    (host_req_valid),
      .host_req_ready    (host_req_ready),
      .host_req_opcode   (host_req_opcode),
      .host_req_tag      (host_req_tag),
      .host_req_addr     (host_req_addr),
      .host_req_credit   (host_req_credit),
      .host_req_wb_credit(host_req_wb_credit),
      .host_rwd_valid    (host_rwd_valid),
      .host_rwd_ready    (host_rwd_ready),
      .host_rwd_opcode   (host_rwd_opcode),
      .host_rwd_tag      (host_rwd_tag),
      .host_rwd_addr     (host_rwd_addr),
      .host_rwd_amo_op   (host_rwd_amo_op),
      .host_rwd_amo_size (host_rwd_amo_size),
      .host_rwd_data     (host_rwd_data),
      .host_rwd_poison   (host_rwd_poison),
      .host_rwd_last     (host_rwd_last),
      .host_rwd_credit   (host_rwd_credit),
      .host_rwd_wb_credit(host_rwd_wb_credit),
      .host_birsp_valid  (host_birsp_valid),
      .host_birsp_ready  (host_birsp_ready),
      .host_birsp_tag    (host_birsp_tag),
      .host_birsp_state  (host_birsp_state),
      .host_birsp_data   (host_birsp_data),
      .host_birsp_poison (host_birsp_poison),
      .host_birsp_credit (host_birsp_credit),
      .host_ndr_valid    (host_ndr_valid),
      .host_ndr_ready    (host_ndr_ready),
      .host_ndr_opcode   (host_ndr_opcode),
      .host_ndr_tag      (host_ndr_tag),
      .host_ndr_err_code (host_ndr_err_code),
      .host_ndr_credit   (host_ndr_credit),
      .host_drs_valid    (host_drs_valid),
      .host_drs_ready    (host_drs_ready),
      .host_drs_tag      (host_drs_tag),
      .host_drs_data     (host_drs_data),
      .host_drs_poison   (host_drs_poison),
      .host_drs_state    (host_drs_state),
      .host_drs_credit   (host_drs_credit),
      .host_bisnp_valid  (host_bisnp_valid),
      .host_bisnp_ready  (host_bisnp_ready),
      .host_bisnp_opcode (host_bisnp_opcode),
      .host_bisnp_tag    (host_bisnp_tag),
      .host_bisnp_addr   (host_bisnp_addr),
      .host_bisnp_credit (host_bisnp_credit),
      .acc_awid          (acc_awid),
      .acc_awaddr        (acc_awaddr),
      .acc_awlen         (acc_awlen),
      .acc_awsize        (acc_awsize),
      .acc_awburst       (acc_awburst),
      .acc_awatop        (acc_awatop),
      .acc_awvalid       (acc_awvalid),
      .acc_awready       (acc_awready),
      .acc_wdata         (acc_wdata),
      .acc_wstrb         (acc_wstrb),
      .acc_wlast         (acc_wlast),
      .acc_wpoison       (acc_wpoison),
      .acc_wvalid        (acc_wvalid),
      .acc_wready        (acc_wready),
      .acc_bid           (acc_bid),
      .acc_bresp         (acc_bresp),
      .acc_bvalid        (acc_bvalid),
      .acc_bready        (acc_bready),
      .acc_arid          (acc_arid),
      .acc_araddr        (acc_araddr),
      .acc_arlen         (acc_arlen),
      .acc_arsize        (acc_arsize),
      .acc_arburst       (acc_arburst),
      .acc_arvalid       (acc_arvalid),
      .acc_arready       (acc_arready),
      .acc_rid           (acc_rid),
      .acc_rdata         (acc_rdata),
      .acc_rresp         (acc_rresp),
      .acc_rlast         (acc_rlast),
      .acc_rpoison       (acc_rpoison),
      .acc_rvalid        (acc_rvalid),
      .acc_rready        (acc_rready),
      .alloc_lane0       (alloc_lane0),
      .lbuf_wr_lane0     (lbuf_wr_lane0),
      .opbuf_wr_lane0    (opbuf_wr_lane0),
      .trk_rsp0          (trk_rsp0),
      .lbuf_rd_egress0   (lbuf_rd_egress0),
      .amo_old_host0     (amo_old_host0),
      .bisnp0            (bisnp0),
      .birsp0            (birsp0),
      .elog_ingress0     (elog_ingress0),
      .alloc_lane1       (alloc_lane1),
      .lbuf_wr_lane1     (lbuf_wr_lane1),
      .opbuf_wr_lane1    (opbuf_wr_lane1),
      .trk_rsp1          (trk_rsp1),
      .lbuf_rd_egress1   (lbuf_rd_egress1),
      .amo_old_lane1     (amo_old_lane1),
      .bisnp1            (bisnp1),
      .birsp1            (birsp1),
      .elog_ingress1     (elog_ingress1),
      .elog_accel        (elog_accel),
      .host0_req_event   (host0_req_event),
      .lane1_req_event   (lane1_req_event)
  );

  // SNOOP FILTER AND BACK-INVALIDATE ENGINE
  ak_snoop_filter #(
      .FILTER_SETS(FILTER_SETS),
      .TRACKERS   (TRACKERS),
      .HOSTS      (HOSTS)
  ) u_filter (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .filter         (filter),
      .setinv         (setinv),
      .elog           (elog_filter),
      .evt_filter_corr(evt_filter_corr)
  );

  ak_snoop_engine #(
      .HOSTS      (HOSTS),
      .FILTER_SETS(FILTER_SETS)
  ) u_snoop (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .snoop        (snoop),
      .setinv       (setinv),
      .filter       (filter),
      .birsp0       (birsp0),
      .birsp1       (birsp1),
      .bisnp0       (bisnp0),
      .bisnp1       (bisnp1),
      .lbuf_wr      (lbuf_wr_snoop),
      .elog         (elog_snoop),
      .snoop_sent   (evt_snoop_sent),
      .snoop_timeout(evt_snoop_timeout)
  );

  // Hosts get credits only once the tracker, the filter and the bias unit are ready.
  assign init_done = tracker_init_done && filter.init_done && bias_init_done;

  // TRACKER
  ak_tracker #(
      .TRACKERS(TRACKERS),
      .HOSTS   (HOSTS)
  ) u_tracker (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .alloc0       (alloc_lane0),
      .alloc1       (alloc_lane1),
      .filter       (filter),
      .snoop        (snoop),
      .bias         (bias_lookup),
      .bias_flip    (bias_flip),
      .rd_cmd0      (rd_cmd0),
      .rd_cmd1      (rd_cmd1),
      .wr_cmd0      (wr_cmd0),
      .wr_cmd1      (wr_cmd1),
      .cpl0         (mem_cpl0),
      .cpl1         (mem_cpl1),
      .amo          (amo),
      .rsp0         (trk_rsp0),
      .rsp1         (trk_rsp1),
      .elog         (elog_tracker),
      .init_done    (tracker_init_done),
      .idle         (idle),
      .evt_atomic   (evt_atomic),
      .evt_mem_read (evt_mem_read),
      .evt_mem_write(evt_mem_write)
  );

  // BIAS UNIT
  ak_bias_unit u_bias (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .clear_start    (bias_clear_start),
      .clear_busy     (bias_clear_busy),
      .bias           (bias_lookup),
      .flip           (bias_flip),
      .mem            (bias_mem),
      .elog           (elog_bias),
      .init_done      (bias_init_done),
      .evt_flip       (evt_bias_flip),
      .evt_table_read (evt_table_read),
      .evt_table_write(evt_table_write)
  );

  // Table lines go to the channel of their address like any line
  ak_bias_mem_split u_bias_mem_split (
      .clk     (clk),
      .rst_n   (rst_n),
      .unit    (bias_mem),
      .channel0(bias_mem0),
      .channel1(bias_mem1)
  );

  // BUFFERS
  ak_line_buffer #(
      .TRACKERS(TRACKERS)
  ) u_line_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_lane0  (lbuf_wr_lane0),
      .wr_lane1  (lbuf_wr_lane1),
      .wr_mem0   (lbuf_wr_mem0),
      .wr_mem1   (lbuf_wr_mem1),
      .wr_amo    (lbuf_wr_amo),
      .wr_snoop  (lbuf_wr_snoop),
      .rd_mem0   (lbuf_rd_mem0),
      .rd_mem1   (lbuf_rd_mem1),
      .rd_egress0(lbuf_rd_egress0),
      .rd_egress1(lbuf_rd_egress1),
      .rd_amo    (lbuf_rd_amo)
  );

  ak_operand_buffer #(
      .TRACKERS(TRACKERS)
  ) u_operand_buffer (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_lane0(opbuf_wr_lane0),
      .wr_lane1(opbuf_wr_lane1),
      .rd      (opbuf_rd_amo)
  );

  // ATOMIC UNIT
  ak_amo_unit u_amo_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .amo       (amo),
      .line_rd   (lbuf_rd_amo),
      .line_wr   (lbuf_wr_amo),
      .operand_rd(opbuf_rd_amo),
      .old_value (amo_old)
  );

  // Old values of host 0 go to its egress, everything else to lane 1
  logic old_to_host0;

  assign old_to_host0        = amo_old.rsp.source == SrcHost0;
  assign amo_old_host0.valid = amo_old.valid && old_to_host0;
  assign amo_old_host0.rsp   = amo_old.rsp;
  assign amo_old_lane1.valid = amo_old.valid && !old_to_host0;
  assign amo_old_lane1.rsp   = amo_old.rsp;
  assign amo_old.ready       = old_to_host0 ? amo_old_host0.ready : amo_old_lane1.ready;

  // MEMORY CHANNELS
  ak_mem_channel #(
      .CHANNEL (0),
      .TRACKERS(TRACKERS)
  ) u_mem0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_cmd (rd_cmd0),
      .wr_cmd (wr_cmd0),
      .cpl    (mem_cpl0),
      .slot_wr(lbuf_wr_mem0),
      .slot_rd(lbuf_rd_mem0),
      .bias   (bias_mem0),
      .awid   (mem_awid[0]),
      .awaddr (mem_awaddr[0]),
      .awlen  (mem_awlen[0]),
      .awsize (mem_awsize[0]),
      .awburst(mem_awburst[0]),
      .awvalid(mem_awvalid[0]),
      .awready(mem_awready[0]),
      .wdata  (mem_wdata[0]),
      .wstrb  (mem_wstrb[0]),
      .wlast  (mem_wlast[0]),
      .wuser  (mem_wuser[0]),
      .wvalid (mem_wvalid[0]),
      .wready (mem_wready[0]),
      .bid    (mem_bid[0]),
      .bresp  (mem_bresp[0]),
      .bvalid (mem_bvalid[0]),
      .bready (mem_bready[0]),
      .arid   (mem_arid[0]),
      .araddr (mem_araddr[0]),
      .arlen  (mem_arlen[0]),
      .arsize (mem_arsize[0]),
      .arburst(mem_arburst[0]),
      .arvalid(mem_arvalid[0]),
      .arready(mem_arready[0]),
      .rid    (mem_rid[0]),
      .rdata  (mem_rdata[0]),
      .rresp  (mem_rresp[0]),
      .rlast  (mem_rlast[0]),
      .ruser  (mem_ruser[0]),
      .rvalid (mem_rvalid[0]),
      .rready (mem_rready[0])
  );

  ak_mem_channel #(
      .CHANNEL (1),
      .TRACKERS(TRACKERS)
  ) u_mem1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_cmd (rd_cmd1),
      .wr_cmd (wr_cmd1),
      .cpl    (mem_cpl1),
      .slot_wr(lbuf_wr_mem1),
      .slot_rd(lbuf_rd_mem1),
      .bias   (bias_mem1),
      .awid   (mem_awid[1]),
      .awaddr (mem_awaddr[1]),
      .awlen  (mem_awlen[1]),
      .awsize (mem_awsize[1]),
      .awburst(mem_awburst[1]),
      .awvalid(mem_awvalid[1]),
      .awready(mem_awready[1]),
      .wdata  (mem_wdata[1]),
      .wstrb  (mem_wstrb[1]),
      .wlast  (mem_wlast[1]),
      .wuser  (mem_wuser[1]),
      .wvalid (mem_wvalid[1]),
      .wready (mem_wready[1]),
      .bid    (mem_bid[1]),
      .bresp  (mem_bresp[1]),
      .bvalid (mem_bvalid[1]),
      .bready (mem_bready[1]),
      .arid   (mem_arid[1]),
      .araddr (mem_araddr[1]),
      .arlen  (mem_arlen[1]),
      .arsize (mem_arsize[1]),
      .arburst(mem_arburst[1]),
      .arvalid(mem_arvalid[1]),
      .arready(mem_arready[1]),
      .rid    (mem_rid[1]),
      .rdata  (mem_rdata[1]),
      .rresp  (mem_rresp[1]),
      .rlast  (mem_rlast[1]),
      .ruser  (mem_ruser[1]),
      .rvalid (mem_rvalid[1]),
      .rready (mem_rready[1])
  );

  // REGISTERS
  always_comb begin
    events = '0;
    events[EvtHost0Req] = host0_req_event;
    events[EvtLane1Req] = lane1_req_event;
    events[EvtAtomic] = evt_atomic;
    events[EvtMemRead] = evt_mem_read;
    events[EvtMemWrite] = evt_mem_write;
    events[EvtSnoop] = evt_snoop_sent;
    events[EvtSnoopTimeout] = evt_snoop_timeout;
    events[EvtFilterCorr] = evt_filter_corr;
    events[EvtBiasFlip] = evt_bias_flip;
  end

  // Table reads and writes count as memory reads and writes
  always_comb begin
    extra_events = '0;
    extra_events[EvtMemRead] = evt_table_read;
    extra_events[EvtMemWrite] = evt_table_write;
  end

  ak_regs #(
      .HOSTS    (HOSTS),
      .HAS_ACCEL(HAS_ACCEL),
      .TRACKERS (TRACKERS)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (apb_psel),
      .penable      (apb_penable),
      .pwrite       (apb_pwrite),
      .paddr        (apb_paddr),
      .pwdata       (apb_pwdata),
      .pstrb        (apb_pstrb),
      .pready       (apb_pready),
      .prdata       (apb_prdata),
      .pslverr      (apb_pslverr),
      .cfg          (cfg),
      .elog_ingress0(elog_ingress0),
      .elog_ingress1(elog_ingress1),
      .elog_tracker (elog_tracker),
      .elog_snoop   (elog_snoop),
      .elog_filter  (elog_filter),
      .elog_accel   (elog_accel),
      .elog_bias    (elog_bias),
      .clear_start  (bias_clear_start),
      .clear_busy   (bias_clear_busy),
      .init_done    (init_done),
      .idle         (idle),
      .events       (events),
      .extra_events (extra_events),
      .irq          (irq)
  );

endmodule
