// Flat-port wrapper around the back-invalidate engine for the cocotb testbench.
module tb_snoop
  import ak_pkg::*;
#(
    parameter int unsigned HOSTS       = 2,
    parameter int unsigned FILTER_SETS = 4096
) (
    input  logic       clk,
    input  logic       rst_n,
    output logic [1:0] build_hosts,

    // CONFIGURATION
    input logic [                  2:0]                       win_valid,
    input logic [                  2:0][HostGranuleWidth-1:0] win_host_base,
    input logic [                  2:0][ DpaGranuleWidth-1:0] win_size,
    input logic [                  2:0][ DpaGranuleWidth-1:0] win_dpa_base,
    input logic [SnoopTimeoutWidth-1:0]                       timeout_cycles,
    input logic [                  7:0]                       quarantine_bound,
    input logic [                  2:0]                       contained,

    // SNOOP REQUESTS
    input  logic                     req_valid,
    output logic                     req_ready,
    input  logic [   EntryWidth-1:0] req_entry,
    input  logic [     NumHosts-1:0] req_hosts,
    input  logic [     NumHosts-1:0] req_excl,
    input  logic                     req_land,
    input  logic [LineAddrWidth-1:0] req_line,
    output logic                     done_valid,
    output logic [   EntryWidth-1:0] done_entry,
    output logic                     done_dirty,
    output logic                     done_poison,
    output logic                     done_timed_out,
    output logic                     land_valid,
    output logic [   EntryWidth-1:0] land_entry,
    input  logic                     land_ready,
    input  logic                     wb_check_valid,
    input  logic [     NumHosts-1:0] wb_check_host,
    input  logic [LineAddrWidth-1:0] wb_check_line,
    output logic                     wb_check_live,
    output logic                     wb_check_quarantined,

    // SET INVALIDATION
    input  logic                         setinv_valid,
    output logic                         setinv_ready,
    input  logic [    SetInvIdWidth-1:0] setinv_id,
    input  logic [FilterSetWidthMax-1:0] setinv_set,
    input  logic [         NumHosts-1:0] setinv_hosts,
    output logic                         setinv_done_valid,
    output logic [    SetInvIdWidth-1:0] setinv_done_id,
    output logic [         NumHosts-1:0] setinv_done_timed_out,

    // FILTER RESULTS
    input logic [FilterResultPorts-1:0]                    result_valid,
    input logic [FilterResultPorts-1:0][              1:0] result_grant,
    input logic [FilterResultPorts-1:0][              1:0] result_source,
    input logic [FilterResultPorts-1:0][LineAddrWidth-1:0] result_line,

    // HOST 0
    output logic                     bisnp0_valid,
    input  logic                     bisnp0_ready,
    output logic [              1:0] bisnp0_opcode,
    output logic [SnoopTagWidth-1:0] bisnp0_tag,
    output logic [HostAddrWidth-1:0] bisnp0_addr,
    input  logic                     bisnp0_sent,
    input  logic                     birsp0_valid,
    output logic                     birsp0_ready,
    input  logic [SnoopTagWidth-1:0] birsp0_tag,
    input  logic [              1:0] birsp0_state,
    input  logic [    LineWidth-1:0] birsp0_data,
    input  logic                     birsp0_poison,
    input  logic                     birsp0_arrived,
    input  logic [SnoopTagWidth-1:0] birsp0_arrived_tag,

    // HOST 1
    output logic                     bisnp1_valid,
    input  logic                     bisnp1_ready,
    output logic [              1:0] bisnp1_opcode,
    output logic [SnoopTagWidth-1:0] bisnp1_tag,
    output logic [HostAddrWidth-1:0] bisnp1_addr,
    input  logic                     bisnp1_sent,
    input  logic                     birsp1_valid,
    output logic                     birsp1_ready,
    input  logic [SnoopTagWidth-1:0] birsp1_tag,
    input  logic [              1:0] birsp1_state,
    input  logic [    LineWidth-1:0] birsp1_data,
    input  logic                     birsp1_poison,
    input  logic                     birsp1_arrived,
    input  logic [SnoopTagWidth-1:0] birsp1_arrived_tag,

    // LINE BUFFER
    output logic                  lbuf_valid,
    input  logic                  lbuf_ready,
    output logic [EntryWidth-1:0] lbuf_entry,
    output logic [ LineWidth-1:0] lbuf_data,

    // ERROR LOG
    output logic                     elog_valid,
    input  logic                     elog_ready,
    output logic [ErrClassWidth-1:0] elog_class,
    output logic [              1:0] elog_source,
    output logic [ HostTagWidth-1:0] elog_tag,
    output logic [HostAddrWidth-1:0] elog_addr,
    output logic                     elog_lost,

    // EVENTS
    output logic evt_snoop_sent,
    output logic evt_snoop_timeout
);

  cfg_t cfg;

  ak_snoop_if snoop ();
  ak_setinv_if setinv ();
  ak_filter_if filter ();
  ak_birsp_if birsp0 ();
  ak_birsp_if birsp1 ();
  ak_bisnp_if bisnp0 ();
  ak_bisnp_if bisnp1 ();
  ak_lbuf_wr_if lbuf_wr ();
  ak_elog_if elog ();

  assign build_hosts = 2'(HOSTS);

  // CONFIGURATION
  always_comb begin
    cfg = '0;
    for (int window = 0; window < NumHosts; window++) begin
      cfg.private_window[window] = '{
          valid: win_valid[window],
          host_base: win_host_base[window],
          size: win_size[window],
          dpa_base: win_dpa_base[window]
      };
    end
    for (int window = 0; window < NumHosts; window++) begin
      cfg.shared_window[window] = '{
          valid: win_valid[NumHosts],
          host_base: win_host_base[NumHosts],
          size: win_size[NumHosts],
          dpa_base: win_dpa_base[NumHosts]
      };
    end
    cfg.snoop_timeout    = timeout_cycles;
    cfg.quarantine_bound = quarantine_bound;
    cfg.contained        = contained;
  end

  // TRACKER SIDE
  assign snoop.req_valid = req_valid;
  assign req_ready = snoop.req_ready;
  assign snoop.req = '{
          entry: req_entry,
          hosts: req_hosts,
          excl_hosts: req_excl,
          land_dirty: req_land,
          line: req_line
      };
  assign done_valid = snoop.done_valid;
  assign done_entry = snoop.done.entry;
  assign done_dirty = snoop.done.dirty;
  assign done_poison = snoop.done.poison;
  assign done_timed_out = snoop.done.timed_out;
  assign land_valid = snoop.land_valid;
  assign land_entry = snoop.land_entry;
  assign snoop.land_ready = land_ready;
  assign snoop.wb_check_valid = wb_check_valid;
  assign snoop.wb_check_host = wb_check_host;
  assign snoop.wb_check_line = wb_check_line;
  assign wb_check_live = snoop.wb_check_live;
  assign wb_check_quarantined = snoop.wb_check_quarantined;

  // FILTER SIDE
  assign setinv.req_valid = setinv_valid;
  assign setinv_ready = setinv.req_ready;
  assign setinv.req = '{id: setinv_id, set: setinv_set, hosts: setinv_hosts};
  assign setinv_done_valid = setinv.done_valid;
  assign setinv_done_id = setinv.done_id;
  assign setinv_done_timed_out = setinv.done_timed_out;

  always_comb begin
    for (int port = 0; port < FilterResultPorts; port++) begin
      filter.result_valid[port]  = result_valid[port];
      filter.result[port]        = '0;
      filter.result[port].status = PassDone;
      filter.result[port].grant  = grant_state_e'(result_grant[port]);
      filter.result_source[port] = source_e'(result_source[port]);
      filter.result_line[port]   = result_line[port];
    end
  end

  // No set is held locked here. The bench's snoops do not keep the filter's
  // drain rule, so the answered check is left to the full design.
  assign setinv.held = '0;

  // HOSTS
  assign bisnp0_valid = bisnp0.valid;
  assign bisnp0.ready = bisnp0_ready;
  assign bisnp0_opcode = bisnp0.snp.opcode;
  assign bisnp0_tag = bisnp0.snp.tag;
  assign bisnp0_addr = bisnp0.snp.addr;
  assign bisnp0.sent = bisnp0_sent;
  assign birsp0.valid = birsp0_valid;
  assign birsp0_ready = birsp0.ready;
  assign birsp0.rsp = '{
          tag: birsp0_tag,
          state: snoop_rsp_e'(birsp0_state),
          data: birsp0_data,
          poison: birsp0_poison
      };
  assign birsp0.arrived = birsp0_arrived;
  assign birsp0.arrived_tag = birsp0_arrived_tag;

  assign bisnp1_valid = bisnp1.valid;
  assign bisnp1.ready = bisnp1_ready;
  assign bisnp1_opcode = bisnp1.snp.opcode;
  assign bisnp1_tag = bisnp1.snp.tag;
  assign bisnp1_addr = bisnp1.snp.addr;
  assign bisnp1.sent = bisnp1_sent;
  assign birsp1.valid = birsp1_valid;
  assign birsp1_ready = birsp1.ready;
  assign birsp1.rsp = '{
          tag: birsp1_tag,
          state: snoop_rsp_e'(birsp1_state),
          data: birsp1_data,
          poison: birsp1_poison
      };
  assign birsp1.arrived = birsp1_arrived;
  assign birsp1.arrived_tag = birsp1_arrived_tag;

  // LINE BUFFER AND ERROR LOG
  assign lbuf_valid = lbuf_wr.valid;
  assign lbuf_wr.ready = lbuf_ready;
  assign lbuf_entry = lbuf_wr.entry;
  assign lbuf_data = lbuf_wr.data;
  assign elog_valid = elog.valid;
  assign elog.ready = elog_ready;
  assign elog_class = elog.entry.class_id;
  assign elog_source = elog.entry.source;
  assign elog_tag = elog.entry.tag;
  assign elog_addr = elog.entry.addr;
  assign elog_lost = elog.lost;

  ak_snoop_engine #(
      .HOSTS      (HOSTS),
      .FILTER_SETS(FILTER_SETS),
      .WAIT_DEPTH (4)
  ) u_dut (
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
      .lbuf_wr      (lbuf_wr),
      .elog         (elog),
      .snoop_sent   (evt_snoop_sent),
      .snoop_timeout(evt_snoop_timeout)
  );

endmodule
