// Flat-port wrapper around the snoop filter for the cocotb testbench.
module tb_filter
  import ak_pkg::*;
#(
    parameter int unsigned FILTER_SETS = 4096,
    parameter int unsigned TRACKERS    = 256,
    parameter int unsigned HOSTS       = NumHosts
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic [FilterWays-1:0] way_mask0,
    input logic [FilterWays-1:0] way_mask1,
    input logic [FilterWays-1:0] shared_way_mask,

    // PASSES
    input  logic [FilterBanks-1:0]                    pass_valid,
    output logic [FilterBanks-1:0]                    pass_ready,
    input  logic [FilterBanks-1:0][   EntryWidth-1:0] pass_entry,
    input  logic [FilterBanks-1:0][              1:0] pass_source,
    input  logic [FilterBanks-1:0][              3:0] pass_op,
    input  logic [FilterBanks-1:0][LineAddrWidth-1:0] pass_line,
    input  logic [FilterBanks-1:0]                    pass_shared,

    // RESULTS
    output logic [FilterResultPorts-1:0]                        result_valid,
    output logic [FilterResultPorts-1:0][       EntryWidth-1:0] result_entry,
    output logic [FilterResultPorts-1:0][                  2:0] result_status,
    output logic [FilterResultPorts-1:0][         NumHosts-1:0] result_snoop_hosts,
    output logic [FilterResultPorts-1:0][         NumHosts-1:0] result_snoop_excl,
    output logic [FilterResultPorts-1:0][                  1:0] result_grant,
    output logic [FilterResultPorts-1:0]                        result_holds_way,
    output logic [FilterResultPorts-1:0][FilterSetWidthMax-1:0] result_set,
    output logic [FilterResultPorts-1:0][   FilterWayWidth-1:0] result_way,
    output logic [FilterResultPorts-1:0]                        result_requester_excl,
    output logic [FilterResultPorts-1:0]                        result_held,
    output logic [FilterResultPorts-1:0][    LineAddrWidth-1:0] result_victim_line,
    output logic [FilterResultPorts-1:0][   FilterWayWidth-1:0] result_victim_way,

    // BUSY WAYS
    output logic [FilterResultPorts-1:0]                        busy_query_valid,
    output logic [FilterResultPorts-1:0][FilterSetWidthMax-1:0] busy_query_set,
    input  logic [FilterResultPorts-1:0][       FilterWays-1:0] busy_ways,

    // SET INVALIDATION
    output logic                         setinv_req_valid,
    input  logic                         setinv_req_ready,
    output logic [    SetInvIdWidth-1:0] setinv_req_id,
    output logic [FilterSetWidthMax-1:0] setinv_req_set,
    output logic [         NumHosts-1:0] setinv_req_hosts,
    input  logic                         setinv_done_valid,
    input  logic [    SetInvIdWidth-1:0] setinv_done_id,
    input  logic [         NumHosts-1:0] setinv_done_timed_out,

    // ERROR LOG AND STATUS
    output logic                     elog_valid,
    input  logic                     elog_ready,
    output logic [ErrClassWidth-1:0] elog_class,
    output logic [              1:0] elog_source,
    output logic [ HostTagWidth-1:0] elog_tag,
    output logic [HostAddrWidth-1:0] elog_addr,
    output logic                     elog_lost,
    output logic                     init_done,
    output logic                     evt_filter_corr
);

  cfg_t cfg;

  ak_filter_if filter ();
  ak_setinv_if setinv ();
  ak_elog_if elog ();

  // CONFIGURATION
  always_comb begin
    cfg                    = '0;
    cfg.filter_way_mask[0] = way_mask0;
    cfg.filter_way_mask[1] = way_mask1;
    cfg.shared_way_mask    = shared_way_mask;
  end

  // PASSES
  for (genvar bank = 0; bank < FilterBanks; bank++) begin : g_bank
    assign filter.pass_valid[bank]  = pass_valid[bank];
    assign filter.pass[bank].entry  = pass_entry[bank];
    assign filter.pass[bank].source = source_e'(pass_source[bank]);
    assign filter.pass[bank].op     = trk_op_e'(pass_op[bank]);
    assign filter.pass[bank].line   = pass_line[bank];
    assign filter.pass[bank].shared = pass_shared[bank];
    assign pass_ready[bank]         = filter.pass_ready[bank];
  end

  // RESULTS AND BUSY WAYS
  for (genvar port = 0; port < FilterResultPorts; port++) begin : g_port
    assign result_valid[port]          = filter.result_valid[port];
    assign result_entry[port]          = filter.result[port].entry;
    assign result_status[port]         = filter.result[port].status;
    assign result_snoop_hosts[port]    = filter.result[port].snoop_hosts;
    assign result_snoop_excl[port]     = filter.result[port].snoop_excl;
    assign result_grant[port]          = filter.result[port].grant;
    assign result_holds_way[port]      = filter.result[port].holds_way;
    assign result_set[port]            = filter.result[port].set;
    assign result_way[port]            = filter.result[port].way;
    assign result_requester_excl[port] = filter.result[port].requester_excl;
    assign result_held[port]           = filter.result[port].held;
    assign result_victim_line[port]    = filter.result[port].victim_line;
    assign result_victim_way[port]     = filter.result[port].victim_way;

    assign busy_query_valid[port]      = filter.busy_query_valid[port];
    assign busy_query_set[port]        = filter.busy_query_set[port];
    assign filter.busy_ways[port]      = busy_ways[port];
  end

  assign init_done             = filter.init_done;

  // SET INVALIDATION
  assign setinv.req_ready      = setinv_req_ready;
  assign setinv.done_valid     = setinv_done_valid;
  assign setinv.done_id        = setinv_done_id;
  assign setinv.done_timed_out = setinv_done_timed_out;
  assign setinv_req_valid      = setinv.req_valid;
  assign setinv_req_id         = setinv.req.id;
  assign setinv_req_set        = setinv.req.set;
  assign setinv_req_hosts      = setinv.req.hosts;

  // ERROR LOG
  assign elog.ready            = elog_ready;
  assign elog_valid            = elog.valid;
  assign elog_class            = elog.entry.class_id;
  assign elog_source           = elog.entry.source;
  assign elog_tag              = elog.entry.tag;
  assign elog_addr             = elog.entry.addr;
  assign elog_lost             = elog.lost;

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
      .elog           (elog),
      .evt_filter_corr(evt_filter_corr)
  );

endmodule
