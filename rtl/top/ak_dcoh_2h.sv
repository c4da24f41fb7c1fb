// Two-host build, host 1 on lane 1 and no accelerator port.
module ak_dcoh_2h
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = 256,
    parameter int unsigned FILTER_SETS = 4096
) (
    input logic clk,
    input logic rst_n,

    // HOST 0 REQ
    input  logic                     h0_req_valid,
    output logic                     h0_req_ready,
    input  logic [              3:0] h0_req_opcode,
    input  logic [ HostTagWidth-1:0] h0_req_tag,
    input  logic [HostAddrWidth-1:0] h0_req_addr,
    output logic                     h0_req_credit,
    output logic                     h0_req_wb_credit,

    // HOST 0 RWD
    input  logic                     h0_rwd_valid,
    output logic                     h0_rwd_ready,
    input  logic [              3:0] h0_rwd_opcode,
    input  logic [ HostTagWidth-1:0] h0_rwd_tag,
    input  logic [HostAddrWidth-1:0] h0_rwd_addr,
    input  logic [              3:0] h0_rwd_amo_op,
    input  logic [              1:0] h0_rwd_amo_size,
    input  logic [    LineWidth-1:0] h0_rwd_data,
    input  logic                     h0_rwd_poison,
    input  logic                     h0_rwd_last,
    output logic                     h0_rwd_credit,
    output logic                     h0_rwd_wb_credit,

    // HOST 0 BIRSP
    input  logic                     h0_birsp_valid,
    output logic                     h0_birsp_ready,
    input  logic [SnoopTagWidth-1:0] h0_birsp_tag,
    input  logic [              1:0] h0_birsp_state,
    input  logic [    LineWidth-1:0] h0_birsp_data,
    input  logic                     h0_birsp_poison,
    output logic                     h0_birsp_credit,

    // HOST 0 NDR
    output logic                    h0_ndr_valid,
    input  logic                    h0_ndr_ready,
    output logic [             1:0] h0_ndr_opcode,
    output logic [HostTagWidth-1:0] h0_ndr_tag,
    output logic [ErrCodeWidth-1:0] h0_ndr_err_code,
    input  logic                    h0_ndr_credit,

    // HOST 0 DRS
    output logic                    h0_drs_valid,
    input  logic                    h0_drs_ready,
    output logic [HostTagWidth-1:0] h0_drs_tag,
    output logic [   LineWidth-1:0] h0_drs_data,
    output logic                    h0_drs_poison,
    output logic [             1:0] h0_drs_state,
    input  logic                    h0_drs_credit,

    // HOST 0 BISNP
    output logic                     h0_bisnp_valid,
    input  logic                     h0_bisnp_ready,
    output logic [              1:0] h0_bisnp_opcode,
    output logic [SnoopTagWidth-1:0] h0_bisnp_tag,
    output logic [HostAddrWidth-1:0] h0_bisnp_addr,
    input  logic                     h0_bisnp_credit,

    // HOST 1 REQ
    input  logic                     h1_req_valid,
    output logic                     h1_req_ready,
    input  logic [              3:0] h1_req_opcode,
    input  logic [ HostTagWidth-1:0] h1_req_tag,
    input  logic [HostAddrWidth-1:0] h1_req_addr,
    output logic                     h1_req_credit,
    output logic                     h1_req_wb_credit,

    // HOST 1 RWD
    input  logic                     h1_rwd_valid,
    output logic                     h1_rwd_ready,
    input  logic [              3:0] h1_rwd_opcode,
    input  logic [ HostTagWidth-1:0] h1_rwd_tag,
    input  logic [HostAddrWidth-1:0] h1_rwd_addr,
    input  logic [              3:0] h1_rwd_amo_op,
    input  logic [              1:0] h1_rwd_amo_size,
    input  logic [    LineWidth-1:0] h1_rwd_data,
    input  logic                     h1_rwd_poison,
    input  logic                     h1_rwd_last,
    output logic                     h1_rwd_credit,
    output logic                     h1_rwd_wb_credit,

    // HOST 1 BIRSP
    input  logic                     h1_birsp_valid,
    output logic                     h1_birsp_ready,
    input  logic [SnoopTagWidth-1:0] h1_birsp_tag,
    input  logic [              1:0] h1_birsp_state,
    input  logic [    LineWidth-1:0] h1_birsp_data,
    input  logic                     h1_birsp_poison,
    output logic                     h1_birsp_credit,

    // HOST 1 NDR
    output logic                    h1_ndr_valid,
    input  logic                    h1_ndr_ready,
    output logic [             1:0] h1_ndr_opcode,
    output logic [HostTagWidth-1:0] h1_ndr_tag,
    output logic [ErrCodeWidth-1:0] h1_ndr_err_code,
    input  logic                    h1_ndr_credit,

    // HOST 1 DRS
    output logic                    h1_drs_valid,
    input  logic                    h1_drs_ready,
    output logic [HostTagWidth-1:0] h1_drs_tag,
    output logic [   LineWidth-1:0] h1_drs_data,
    output logic                    h1_drs_poison,
    output logic [             1:0] h1_drs_state,
    input  logic                    h1_drs_credit,

    // HOST 1 BISNP
    output logic                     h1_bisnp_valid,
    input  logic                     h1_bisnp_ready,
    output logic [              1:0] h1_bisnp_opcode,
    output logic [SnoopTagWidth-1:0] h1_bisnp_tag,
    output logic [HostAddrWidth-1:0] h1_bisnp_addr,
    input  logic                     h1_bisnp_credit,

    // MEMORY CHANNEL 0
    output logic [  MemIdWidth-1:0] m0_awid,
    output logic [MemAddrWidth-1:0] m0_awaddr,
    output logic [             7:0] m0_awlen,
    output logic [             2:0] m0_awsize,
    output logic [             1:0] m0_awburst,
    output logic                    m0_awvalid,
    input  logic                    m0_awready,
    output logic [   LineWidth-1:0] m0_wdata,
    output logic [   LineBytes-1:0] m0_wstrb,
    output logic                    m0_wlast,
    output logic                    m0_wuser,
    output logic                    m0_wvalid,
    input  logic                    m0_wready,
    input  logic [  MemIdWidth-1:0] m0_bid,
    input  logic [             1:0] m0_bresp,
    input  logic                    m0_bvalid,
    output logic                    m0_bready,
    output logic [  MemIdWidth-1:0] m0_arid,
    output logic [MemAddrWidth-1:0] m0_araddr,
    output logic [             7:0] m0_arlen,
    output logic [             2:0] m0_arsize,
    output logic [             1:0] m0_arburst,
    output logic                    m0_arvalid,
    input  logic                    m0_arready,
    input  logic [  MemIdWidth-1:0] m0_rid,
    input  logic [   LineWidth-1:0] m0_rdata,
    input  logic [             1:0] m0_rresp,
    input  logic                    m0_rlast,
    input  logic                    m0_ruser,
    input  logic                    m0_rvalid,
    output logic                    m0_rready,

    // MEMORY CHANNEL 1
    output logic [  MemIdWidth-1:0] m1_awid,
    output logic [MemAddrWidth-1:0] m1_awaddr,
    output logic [             7:0] m1_awlen,
    output logic [             2:0] m1_awsize,
    output logic [             1:0] m1_awburst,
    output logic                    m1_awvalid,
    input  logic                    m1_awready,
    output logic [   LineWidth-1:0] m1_wdata,
    output logic [   LineBytes-1:0] m1_wstrb,
    output logic                    m1_wlast,
    output logic                    m1_wuser,
    output logic                    m1_wvalid,
    input  logic                    m1_wready,
    input  logic [  MemIdWidth-1:0] m1_bid,
    input  logic [             1:0] m1_bresp,
    input  logic                    m1_bvalid,
    output logic                    m1_bready,
    output logic [  MemIdWidth-1:0] m1_arid,
    output logic [MemAddrWidth-1:0] m1_araddr,
    output logic [             7:0] m1_arlen,
    output logic [             2:0] m1_arsize,
    output logic [             1:0] m1_arburst,
    output logic                    m1_arvalid,
    input  logic                    m1_arready,
    input  logic [  MemIdWidth-1:0] m1_rid,
    input  logic [   LineWidth-1:0] m1_rdata,
    input  logic [             1:0] m1_rresp,
    input  logic                    m1_rlast,
    input  logic                    m1_ruser,
    input  logic                    m1_rvalid,
    output logic                    m1_rready,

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

  localparam int unsigned Hosts = 2;

  // HOST PORT ARRAYS
  logic [Hosts-1:0]                    host_req_valid;
  logic [Hosts-1:0]                    host_req_ready;
  logic [Hosts-1:0][              3:0] host_req_opcode;
  logic [Hosts-1:0][ HostTagWidth-1:0] host_req_tag;
  logic [Hosts-1:0][HostAddrWidth-1:0] host_req_addr;
  logic [Hosts-1:0]                    host_req_credit;
  logic [Hosts-1:0]                    host_req_wb_credit;
  logic [Hosts-1:0]                    host_rwd_valid;
  logic [Hosts-1:0]                    host_rwd_ready;
  logic [Hosts-1:0][              3:0] host_rwd_opcode;
  logic [Hosts-1:0][ HostTagWidth-1:0] host_rwd_tag;
  logic [Hosts-1:0][HostAddrWidth-1:0] host_rwd_addr;
  logic [Hosts-1:0][              3:0] host_rwd_amo_op;
  logic [Hosts-1:0][              1:0] host_rwd_amo_size;
  logic [Hosts-1:0][    LineWidth-1:0] host_rwd_data;
  logic [Hosts-1:0]                    host_rwd_poison;
  logic [Hosts-1:0]                    host_rwd_last;
  logic [Hosts-1:0]                    host_rwd_credit;
  logic [Hosts-1:0]                    host_rwd_wb_credit;
  logic [Hosts-1:0]                    host_birsp_valid;
  logic [Hosts-1:0]                    host_birsp_ready;
  logic [Hosts-1:0][SnoopTagWidth-1:0] host_birsp_tag;
  logic [Hosts-1:0][              1:0] host_birsp_state;
  logic [Hosts-1:0][    LineWidth-1:0] host_birsp_data;
  logic [Hosts-1:0]                    host_birsp_poison;
  logic [Hosts-1:0]                    host_birsp_credit;
  logic [Hosts-1:0]                    host_ndr_valid;
  logic [Hosts-1:0]                    host_ndr_ready;
  logic [Hosts-1:0][              1:0] host_ndr_opcode;
  logic [Hosts-1:0][ HostTagWidth-1:0] host_ndr_tag;
  logic [Hosts-1:0][ ErrCodeWidth-1:0] host_ndr_err_code;
  logic [Hosts-1:0]                    host_ndr_credit;
  logic [Hosts-1:0]                    host_drs_valid;
  logic [Hosts-1:0]                    host_drs_ready;
  logic [Hosts-1:0][ HostTagWidth-1:0] host_drs_tag;
  logic [Hosts-1:0][    LineWidth-1:0] host_drs_data;
  logic [Hosts-1:0]                    host_drs_poison;
  logic [Hosts-1:0][              1:0] host_drs_state;
  logic [Hosts-1:0]                    host_drs_credit;
  logic [Hosts-1:0]                    host_bisnp_valid;
  logic [Hosts-1:0]                    host_bisnp_ready;
  logic [Hosts-1:0][              1:0] host_bisnp_opcode;
  logic [Hosts-1:0][SnoopTagWidth-1:0] host_bisnp_tag;
  logic [Hosts-1:0][HostAddrWidth-1:0] host_bisnp_addr;
  logic [Hosts-1:0]                    host_bisnp_credit;

  assign host_req_valid[0]    = h0_req_valid;
  assign h0_req_ready         = host_req_ready[0];
  assign host_req_opcode[0]   = h0_req_opcode;
  assign host_req_tag[0]      = h0_req_tag;
  assign host_req_addr[0]     = h0_req_addr;
  assign h0_req_credit        = host_req_credit[0];
  assign h0_req_wb_credit     = host_req_wb_credit[0];
  assign host_rwd_valid[0]    = h0_rwd_valid;
  assign h0_rwd_ready         = host_rwd_ready[0];
  assign host_rwd_opcode[0]   = h0_rwd_opcode;
  assign host_rwd_tag[0]      = h0_rwd_tag;
  assign host_rwd_addr[0]     = h0_rwd_addr;
  assign host_rwd_amo_op[0]   = h0_rwd_amo_op;
  assign host_rwd_amo_size[0] = h0_rwd_amo_size;
  assign host_rwd_data[0]     = h0_rwd_data;
  assign host_rwd_poison[0]   = h0_rwd_poison;
  assign host_rwd_last[0]     = h0_rwd_last;
  assign h0_rwd_credit        = host_rwd_credit[0];
  assign h0_rwd_wb_credit     = host_rwd_wb_credit[0];
  assign host_birsp_valid[0]  = h0_birsp_valid;
  assign h0_birsp_ready       = host_birsp_ready[0];
  assign host_birsp_tag[0]    = h0_birsp_tag;
  assign host_birsp_state[0]  = h0_birsp_state;
  assign host_birsp_data[0]   = h0_birsp_data;
  assign host_birsp_poison[0] = h0_birsp_poison;
  assign h0_birsp_credit      = host_birsp_credit[0];
  assign h0_ndr_valid         = host_ndr_valid[0];
  assign host_ndr_ready[0]    = h0_ndr_ready;
  assign h0_ndr_opcode        = host_ndr_opcode[0];
  assign h0_ndr_tag           = host_ndr_tag[0];
  assign h0_ndr_err_code      = host_ndr_err_code[0];
  assign host_ndr_credit[0]   = h0_ndr_credit;
  assign h0_drs_valid         = host_drs_valid[0];
  assign host_drs_ready[0]    = h0_drs_ready;
  assign h0_drs_tag           = host_drs_tag[0];
  assign h0_drs_data          = host_drs_data[0];
  assign h0_drs_poison        = host_drs_poison[0];
  assign h0_drs_state         = host_drs_state[0];
  assign host_drs_credit[0]   = h0_drs_credit;
  assign h0_bisnp_valid       = host_bisnp_valid[0];
  assign host_bisnp_ready[0]  = h0_bisnp_ready;
  assign h0_bisnp_opcode      = host_bisnp_opcode[0];
  assign h0_bisnp_tag         = host_bisnp_tag[0];
  assign h0_bisnp_addr        = host_bisnp_addr[0];
  assign host_bisnp_credit[0] = h0_bisnp_credit;


  assign host_req_valid[1]    = h1_req_valid;
  assign h1_req_ready         = host_req_ready[1];
  assign host_req_opcode[1]   = h1_req_opcode;
  assign host_req_tag[1]      = h1_req_tag;
  assign host_req_addr[1]     = h1_req_addr;
  assign h1_req_credit        = host_req_credit[1];
  assign h1_req_wb_credit     = host_req_wb_credit[1];
  assign host_rwd_valid[1]    = h1_rwd_valid;
  assign h1_rwd_ready         = host_rwd_ready[1];
  assign host_rwd_opcode[1]   = h1_rwd_opcode;
  assign host_rwd_tag[1]      = h1_rwd_tag;
  assign host_rwd_addr[1]     = h1_rwd_addr;
  assign host_rwd_amo_op[1]   = h1_rwd_amo_op;
  assign host_rwd_amo_size[1] = h1_rwd_amo_size;
  assign host_rwd_data[1]     = h1_rwd_data;
  assign host_rwd_poison[1]   = h1_rwd_poison;
  assign host_rwd_last[1]     = h1_rwd_last;
  assign h1_rwd_credit        = host_rwd_credit[1];
  assign h1_rwd_wb_credit     = host_rwd_wb_credit[1];
  assign host_birsp_valid[1]  = h1_birsp_valid;
  assign h1_birsp_ready       = host_birsp_ready[1];
  assign host_birsp_tag[1]    = h1_birsp_tag;
  assign host_birsp_state[1]  = h1_birsp_state;
  assign host_birsp_data[1]   = h1_birsp_data;
  assign host_birsp_poison[1] = h1_birsp_poison;
  assign h1_birsp_credit      = host_birsp_credit[1];
  assign h1_ndr_valid         = host_ndr_valid[1];
  assign host_ndr_ready[1]    = h1_ndr_ready;
  assign h1_ndr_opcode        = host_ndr_opcode[1];
  assign h1_ndr_tag           = host_ndr_tag[1];
  assign h1_ndr_err_code      = host_ndr_err_code[1];
  assign host_ndr_credit[1]   = h1_ndr_credit;
  assign h1_drs_valid         = host_drs_valid[1];
  assign host_drs_ready[1]    = h1_drs_ready;
  assign h1_drs_tag           = host_drs_tag[1];
  assign h1_drs_data          = host_drs_data[1];
  assign h1_drs_poison        = host_drs_poison[1];
  assign h1_drs_state         = host_drs_state[1];
  assign host_drs_credit[1]   = h1_drs_credit;
  assign h1_bisnp_valid       = host_bisnp_valid[1];
  assign host_bisnp_ready[1]  = h1_bisnp_ready;
  assign h1_bisnp_opcode      = host_bisnp_opcode[1];
  assign h1_bisnp_tag         = host_bisnp_tag[1];
  assign h1_bisnp_addr        = host_bisnp_addr[1];
  assign host_bisnp_credit[1] = h1_bisnp_credit;

  // The accelerator outputs of the core are left open in this build.
  /* verilator lint_off PINCONNECTEMPTY */
  ak_dcoh_core #(
      .HOSTS      (Hosts),
      .HAS_ACCEL  (1'b0),
      .TRACKERS   (TRACKERS),
      .FILTER_SETS(FILTER_SETS)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .mem_awid          ({m1_awid, m0_awid}),
      .mem_awaddr        ({m1_awaddr, m0_awaddr}),
      .mem_awlen         ({m1_awlen, m0_awlen}),
      .mem_awsize        ({m1_awsize, m0_awsize}),
      .mem_awburst       ({m1_awburst, m0_awburst}),
      .mem_awvalid       ({m1_awvalid, m0_awvalid}),
      .mem_awready       ({m1_awready, m0_awready}),
      .mem_wdata         ({m1_wdata, m0_wdata}),
      .mem_wstrb         ({m1_wstrb, m0_wstrb}),
      .mem_wlast         ({m1_wlast, m0_wlast}),
      .mem_wuser         ({m1_wuser, m0_wuser}),
      .mem_wvalid        ({m1_wvalid, m0_wvalid}),
      .mem_wready        ({m1_wready, m0_wready}),
      .mem_bid           ({m1_bid, m0_bid}),
      .mem_bresp         ({m1_bresp, m0_bresp}),
      .mem_bvalid        ({m1_bvalid, m0_bvalid}),
      .mem_bready        ({m1_bready, m0_bready}),
      .mem_arid          ({m1_arid, m0_arid}),
      .mem_araddr        ({m1_araddr, m0_araddr}),
      .mem_arlen         ({m1_arlen, m0_arlen}),
      .mem_arsize        ({m1_arsize, m0_arsize}),
      .mem_arburst       ({m1_arburst, m0_arburst}),
      .mem_arvalid       ({m1_arvalid, m0_arvalid}),
      .mem_arready       ({m1_arready, m0_arready}),
      .mem_rid           ({m1_rid, m0_rid}),
      .mem_rdata         ({m1_rdata, m0_rdata}),
      .mem_rresp         ({m1_rresp, m0_rresp}),
      .mem_rlast         ({m1_rlast, m0_rlast}),
      .mem_ruser         ({m1_ruser, m0_ruser}),
      .mem_rvalid        ({m1_rvalid, m0_rvalid}),
      .mem_rready        ({m1_rready, m0_rready}),
      .acc_awid          ('0),
      .acc_awaddr        ('0),
      .acc_awlen         ('0),
      .acc_awsize        ('0),
      .acc_awburst       ('0),
      .acc_awatop        ('0),
      .acc_awvalid       ('0),
      .acc_awready       (),
      .acc_wdata         ('0),
      .acc_wstrb         ('0),
      .acc_wlast         ('0),
      .acc_wpoison       ('0),
      .acc_wvalid        ('0),
      .acc_wready        (),
      .acc_bid           (),
      .acc_bresp         (),
      .acc_bvalid        (),
      .acc_bready        ('0),
      .acc_arid          ('0),
      .acc_araddr        ('0),
      .acc_arlen         ('0),
      .acc_arsize        ('0),
      .acc_arburst       ('0),
      .acc_arvalid       ('0),
      .acc_arready       (),
      .acc_rid           (),
      .acc_rdata         (),
      .acc_rresp         (),
      .acc_rlast         (),
      .acc_rpoison       (),
      .acc_rvalid        (),
      .acc_rready        ('0),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pready        (apb_pready),
      .apb_prdata        (apb_prdata),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
