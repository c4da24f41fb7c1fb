// Flat-port wrapper around the request tracker for the cocotb testbench.
module tb_tracker
  import ak_pkg::*;
#(
    parameter  int unsigned TRACKERS        = 256,
    parameter  int unsigned HOSTS           = 2,
    localparam int unsigned QuarantineSlots = 8
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic [EntryWidth:0] quota_max0,
    input logic [EntryWidth:0] quota_max1,
    input logic [EntryWidth:0] internal_reserve,

    // LANES
    input  logic [NumLanes-1:0]                      alloc_valid,
    output logic [NumLanes-1:0]                      alloc_ready,
    output logic [NumLanes-1:0]                      alloc_ready_writeback,
    output logic [NumLanes-1:0][     EntryWidth-1:0] alloc_entry,
    input  logic [NumLanes-1:0][                1:0] alloc_source,
    input  logic [NumLanes-1:0][   HostTagWidth-1:0] alloc_tag,
    input  logic [NumLanes-1:0][                3:0] alloc_op,
    input  logic [NumLanes-1:0][  LineAddrWidth-1:0] alloc_line,
    input  logic [NumLanes-1:0][LineOffsetWidth-1:0] alloc_offset,
    input  logic [NumLanes-1:0][                3:0] alloc_amo_op,
    input  logic [NumLanes-1:0][                1:0] alloc_amo_size,
    input  logic [NumLanes-1:0]                      alloc_poison,
    input  logic [NumLanes-1:0]                      alloc_shared,
    input  logic [NumLanes-1:0]                      fill_valid,
    input  logic [NumLanes-1:0][     EntryWidth-1:0] fill_entry,
    output logic [NumLanes-1:0]                      route_valid,
    output logic [NumLanes-1:0][     EntryWidth-1:0] route_entry,
    output logic [NumLanes-1:0][     EntryWidth-1:0] route_slot,

    // SNOOP FILTER
    output logic [FilterBanks-1:0]                                  pass_valid,
    input  logic [FilterBanks-1:0]                                  pass_ready,
    output logic [FilterBanks-1:0][                 EntryWidth-1:0] pass_entry,
    output logic [FilterBanks-1:0][                            1:0] pass_source,
    output logic [FilterBanks-1:0][                            3:0] pass_op,
    output logic [FilterBanks-1:0][              LineAddrWidth-1:0] pass_line,
    output logic [FilterBanks-1:0]                                  pass_shared,
    input  logic [FilterResultPorts-1:0]                            result_valid,
    input  logic [FilterResultPorts-1:0][            EntryWidth-1:0] result_entry,
    input  logic [FilterResultPorts-1:0][                       2:0] result_status,
    input  logic [FilterResultPorts-1:0][              NumHosts-1:0] result_snoop_hosts,
    input  logic [FilterResultPorts-1:0][              NumHosts-1:0] result_snoop_excl,
    input  logic [FilterResultPorts-1:0][                       1:0] result_grant,
    input  logic [FilterResultPorts-1:0]                            result_holds_way,
    input  logic [FilterResultPorts-1:0][     FilterSetWidthMax-1:0] result_set,
    input  logic [FilterResultPorts-1:0][        FilterWayWidth-1:0] result_way,
    input  logic [FilterResultPorts-1:0]                            result_requester_excl,
    input  logic [FilterResultPorts-1:0][         LineAddrWidth-1:0] result_victim_line,
    input  logic [FilterResultPorts-1:0][        FilterWayWidth-1:0] result_victim_way,
    input  logic [FilterResultPorts-1:0][     FilterSetWidthMax-1:0] busy_query_set,
    output logic [FilterResultPorts-1:0][            FilterWays-1:0] busy_ways,
    input  logic                                                    filter_init_done,

    // BACK-INVALIDATE ENGINE
    output logic                     snoop_valid,
    input  logic                     snoop_ready,
    output logic [   EntryWidth-1:0] snoop_entry,
    output logic [     NumHosts-1:0] snoop_hosts,
    output logic [     NumHosts-1:0] snoop_excl,
    output logic                     snoop_land_dirty,
    output logic [LineAddrWidth-1:0] snoop_line,
    input  logic                     done_valid,
    input  logic [   EntryWidth-1:0] done_entry,
    input  logic                     done_dirty,
    input  logic                     done_poison,
    input  logic                     done_timed_out,
    input  logic                     land_valid,
    input  logic [   EntryWidth-1:0] land_entry,
    output logic                     land_ready,
    output logic                     wb_check_valid,
    output logic [     NumHosts-1:0] wb_check_host,
    output logic [LineAddrWidth-1:0] wb_check_line,
    input  logic [     NumHosts-1:0][QuarantineSlots-1:0]                    quarantine_valid,
    input  logic [     NumHosts-1:0][QuarantineSlots-1:0][LineAddrWidth-1:0] quarantine_line,

    // MEMORY COMMANDS
    output logic [NumMemChannels-1:0]                    rd_valid,
    input  logic [NumMemChannels-1:0]                    rd_ready,
    output logic [NumMemChannels-1:0][   EntryWidth-1:0] rd_entry,
    output logic [NumMemChannels-1:0][LineAddrWidth-1:0] rd_line,
    output logic [NumMemChannels-1:0]                    wr_valid,
    input  logic [NumMemChannels-1:0]                    wr_ready,
    output logic [NumMemChannels-1:0][   EntryWidth-1:0] wr_entry,
    output logic [NumMemChannels-1:0][LineAddrWidth-1:0] wr_line,
    output logic [NumMemChannels-1:0]                    wr_poison,

    // MEMORY COMPLETIONS
    input logic [NumMemChannels-1:0]                 cpl_rd_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] cpl_rd_entry,
    input logic [NumMemChannels-1:0]                 cpl_rd_poison,
    input logic [NumMemChannels-1:0]                 cpl_rd_error,
    input logic [NumMemChannels-1:0]                 cpl_wr_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] cpl_wr_entry,
    input logic [NumMemChannels-1:0]                 cpl_wr_error,

    // ATOMIC UNIT
    output logic                       amo_issue_valid,
    input  logic                       amo_issue_ready,
    output logic [     EntryWidth-1:0] amo_issue_entry,
    output logic [                1:0] amo_issue_source,
    output logic [   HostTagWidth-1:0] amo_issue_tag,
    output logic [  LineAddrWidth-1:0] amo_issue_line,
    output logic [LineOffsetWidth-1:0] amo_issue_offset,
    output logic [                3:0] amo_issue_op,
    output logic [                1:0] amo_issue_size,
    output logic                       amo_issue_line_poison,
    output logic                       amo_issue_forward,
    input  logic                       amo_done_valid,
    input  logic [     EntryWidth-1:0] amo_done_entry,
    input  logic                       amo_done_wrote,
    input  logic                       amo_done_poison,

    // RESPONSES
    output logic [NumLanes-1:0]                   rsp_valid,
    input  logic [NumLanes-1:0]                   rsp_ready,
    output logic [NumLanes-1:0][             1:0] rsp_source,
    output logic [NumLanes-1:0][HostTagWidth-1:0] rsp_tag,
    output logic [NumLanes-1:0][             1:0] rsp_kind,
    output logic [NumLanes-1:0][ErrCodeWidth-1:0] rsp_code,
    output logic [NumLanes-1:0][  EntryWidth-1:0] rsp_entry,
    output logic [NumLanes-1:0]                   rsp_poison,
    output logic [NumLanes-1:0][             1:0] rsp_state,

    // ERROR LOG
    output logic                     elog_valid,
    input  logic                     elog_ready,
    output logic [ErrClassWidth-1:0] elog_class,
    output logic [              1:0] elog_source,
    output logic [ HostTagWidth-1:0] elog_tag,
    output logic [HostAddrWidth-1:0] elog_addr,
    output logic                     elog_lost,

    // STATUS
    output logic init_done,
    output logic idle,
    output logic evt_atomic,
    output logic evt_mem_read,
    output logic evt_mem_write
);

  // INPUT REGISTERS
  // The bench writes each cycle's inputs at the falling edge before it, and
  // they reach the tracker here at the rising edge. The design then settles
  // once per cycle instead of a second time after the bench's writes.
  logic [NumLanes-1:0]                                         alloc_valid_q;
  logic [NumLanes-1:0][1:0]                                    alloc_source_q;
  logic [NumLanes-1:0][HostTagWidth-1:0]                       alloc_tag_q;
  logic [NumLanes-1:0][3:0]                                    alloc_op_q;
  logic [NumLanes-1:0][LineAddrWidth-1:0]                      alloc_line_q;
  logic [NumLanes-1:0][LineOffsetWidth-1:0]                    alloc_offset_q;
  logic [NumLanes-1:0][3:0]                                    alloc_amo_op_q;
  logic [NumLanes-1:0][1:0]                                    alloc_amo_size_q;
  logic [NumLanes-1:0]                                         alloc_poison_q;
  logic [NumLanes-1:0]                                         alloc_shared_q;
  logic [NumLanes-1:0]                                         fill_valid_q;
  logic [NumLanes-1:0][EntryWidth-1:0]                         fill_entry_q;
  logic [FilterBanks-1:0]                                      pass_ready_q;
  logic [FilterResultPorts-1:0]                                result_valid_q;
  logic [FilterResultPorts-1:0][EntryWidth-1:0]                result_entry_q;
  logic [FilterResultPorts-1:0][2:0]                           result_status_q;
  logic [FilterResultPorts-1:0][NumHosts-1:0]                  result_snoop_hosts_q;
  logic [FilterResultPorts-1:0][NumHosts-1:0]                  result_snoop_excl_q;
  logic [FilterResultPorts-1:0][1:0]                           result_grant_q;
  logic [FilterResultPorts-1:0]                                result_holds_way_q;
  logic [FilterResultPorts-1:0][FilterSetWidthMax-1:0]         result_set_q;
  logic [FilterResultPorts-1:0][FilterWayWidth-1:0]            result_way_q;
  logic [FilterResultPorts-1:0]                                result_requester_excl_q;
  logic [FilterResultPorts-1:0][LineAddrWidth-1:0]             result_victim_line_q;
  logic [FilterResultPorts-1:0][FilterWayWidth-1:0]            result_victim_way_q;
  logic [FilterResultPorts-1:0][FilterSetWidthMax-1:0]         busy_query_set_q;
  logic                                                        snoop_ready_q;
  logic                                                        done_valid_q;
  logic [EntryWidth-1:0]                                       done_entry_q;
  logic                                                        done_dirty_q;
  logic                                                        done_poison_q;
  logic                                                        done_timed_out_q;
  logic                                                        land_valid_q;
  logic [EntryWidth-1:0]                                       land_entry_q;
  logic [NumHosts-1:0][QuarantineSlots-1:0]                    quarantine_valid_q;
  logic [NumHosts-1:0][QuarantineSlots-1:0][LineAddrWidth-1:0] quarantine_line_q;
  logic [NumMemChannels-1:0]                                   rd_ready_q;
  logic [NumMemChannels-1:0]                                   wr_ready_q;
  logic [NumMemChannels-1:0]                                   cpl_rd_valid_q;
  logic [NumMemChannels-1:0][EntryWidth-1:0]                   cpl_rd_entry_q;
  logic [NumMemChannels-1:0]                                   cpl_rd_poison_q;
  logic [NumMemChannels-1:0]                                   cpl_rd_error_q;
  logic [NumMemChannels-1:0]                                   cpl_wr_valid_q;
  logic [NumMemChannels-1:0][EntryWidth-1:0]                   cpl_wr_entry_q;
  logic [NumMemChannels-1:0]                                   cpl_wr_error_q;
  logic                                                        amo_issue_ready_q;
  logic                                                        amo_done_valid_q;
  logic [EntryWidth-1:0]                                       amo_done_entry_q;
  logic                                                        amo_done_wrote_q;
  logic                                                        amo_done_poison_q;
  logic [NumLanes-1:0]                                         rsp_ready_q;
  logic                                                        elog_ready_q;

  always_ff @(posedge clk) begin
    alloc_valid_q           <= alloc_valid;
    alloc_source_q          <= alloc_source;
    alloc_tag_q             <= alloc_tag;
    alloc_op_q              <= alloc_op;
    alloc_line_q            <= alloc_line;
    alloc_offset_q          <= alloc_offset;
    alloc_amo_op_q          <= alloc_amo_op;
    alloc_amo_size_q        <= alloc_amo_size;
    alloc_poison_q          <= alloc_poison;
    alloc_shared_q          <= alloc_shared;
    fill_valid_q            <= fill_valid;
    fill_entry_q            <= fill_entry;
    pass_ready_q            <= pass_ready;
    result_valid_q          <= result_valid;
    result_entry_q          <= result_entry;
    result_status_q         <= result_status;
    result_snoop_hosts_q    <= result_snoop_hosts;
    result_snoop_excl_q     <= result_snoop_excl;
    result_grant_q          <= result_grant;
    result_holds_way_q      <= result_holds_way;
    result_set_q            <= result_set;
    result_way_q            <= result_way;
    result_requester_excl_q <= result_requester_excl;
    result_victim_line_q    <= result_victim_line;
    result_victim_way_q     <= result_victim_way;
    busy_query_set_q        <= busy_query_set;
    snoop_ready_q           <= snoop_ready;
    done_valid_q            <= done_valid;
    done_entry_q            <= done_entry;
    done_dirty_q            <= done_dirty;
    done_poison_q           <= done_poison;
    done_timed_out_q        <= done_timed_out;
    land_valid_q            <= land_valid;
    land_entry_q            <= land_entry;
    quarantine_valid_q      <= quarantine_valid;
    quarantine_line_q       <= quarantine_line;
    rd_ready_q              <= rd_ready;
    wr_ready_q              <= wr_ready;
    cpl_rd_valid_q          <= cpl_rd_valid;
    cpl_rd_entry_q          <= cpl_rd_entry;
    cpl_rd_poison_q         <= cpl_rd_poison;
    cpl_rd_error_q          <= cpl_rd_error;
    cpl_wr_valid_q          <= cpl_wr_valid;
    cpl_wr_entry_q          <= cpl_wr_entry;
    cpl_wr_error_q          <= cpl_wr_error;
    amo_issue_ready_q       <= amo_issue_ready;
    amo_done_valid_q        <= amo_done_valid;
    amo_done_entry_q        <= amo_done_entry;
    amo_done_wrote_q        <= amo_done_wrote;
    amo_done_poison_q       <= amo_done_poison;
    rsp_ready_q             <= rsp_ready;
    elog_ready_q            <= elog_ready;
  end

  cfg_t cfg;

  ak_alloc_if alloc[NumLanes] ();
  ak_mem_cmd_if rd_cmd[NumMemChannels] ();
  ak_mem_cmd_if wr_cmd[NumMemChannels] ();
  ak_mem_cpl_if cpl[NumMemChannels] ();
  ak_amo_if amo ();
  ak_rsp_if response[NumLanes] ();
  ak_elog_if elog ();
  ak_filter_if filter ();
  ak_snoop_if snoop ();

  // CONFIGURATION
  // The table size alternates every 2,048 cycles to empty the bias cache
  localparam int unsigned CacheEpochWidth = 11;

  logic [CacheEpochWidth:0] epoch_q;

  always_comb begin
    cfg                  = '0;
    cfg.quota_max[0]     = quota_max0;
    cfg.quota_max[1]     = quota_max1;
    cfg.internal_reserve = internal_reserve;
    cfg.bias_table_size  = epoch_q[CacheEpochWidth] ? '1 : {DpaGranuleWidth{1'b1}} - 1'b1;
  end

  // LANES AND RESPONSES
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    assign alloc[lane].valid           = alloc_valid_q[lane];
    assign alloc[lane].req.source      = source_e'(alloc_source_q[lane]);
    assign alloc[lane].req.tag         = alloc_tag_q[lane];
    assign alloc[lane].req.op          = trk_op_e'(alloc_op_q[lane]);
    assign alloc[lane].req.line        = alloc_line_q[lane];
    assign alloc[lane].req.offset      = alloc_offset_q[lane];
    assign alloc[lane].req.amo_op      = amo_op_e'(alloc_amo_op_q[lane]);
    assign alloc[lane].req.amo_size    = amo_size_e'(alloc_amo_size_q[lane]);
    assign alloc[lane].req.poison      = alloc_poison_q[lane];
    assign alloc[lane].req.has_data    = alloc_op_q[lane] == 4'(TrkWr) ||
                                         alloc_op_q[lane] == 4'(TrkWrEvict);
    assign alloc[lane].req.has_operand = alloc_op_q[lane] == 4'(TrkAtomic);
    assign alloc[lane].req.shared      = alloc_shared_q[lane];
    assign alloc[lane].fill_valid      = fill_valid_q[lane];
    assign alloc[lane].fill_entry      = fill_entry_q[lane];
    assign alloc_ready[lane]           = alloc[lane].ready;
    assign alloc_ready_writeback[lane] = alloc[lane].ready_writeback;
    assign alloc_entry[lane]           = alloc[lane].entry;
    assign route_valid[lane]           = alloc[lane].route_valid;
    assign route_entry[lane]           = alloc[lane].route_entry;
    assign route_slot[lane]            = alloc[lane].route_slot;

    assign response[lane].ready        = rsp_ready_q[lane];
    assign rsp_valid[lane]             = response[lane].valid;
    assign rsp_source[lane]            = response[lane].rsp.source;
    assign rsp_tag[lane]               = response[lane].rsp.tag;
    assign rsp_kind[lane]              = response[lane].rsp.kind;
    assign rsp_code[lane]              = response[lane].rsp.code;
    assign rsp_entry[lane]             = response[lane].rsp.entry;
    assign rsp_poison[lane]            = response[lane].rsp.poison;
    assign rsp_state[lane]             = response[lane].rsp.state;
  end

  // MEMORY
  for (genvar channel = 0; channel < NumMemChannels; channel++) begin : g_channel
    assign rd_cmd[channel].ready  = rd_ready_q[channel];
    assign rd_valid[channel]      = rd_cmd[channel].valid;
    assign rd_entry[channel]      = rd_cmd[channel].entry;
    assign rd_line[channel]       = rd_cmd[channel].line;
    assign wr_cmd[channel].ready  = wr_ready_q[channel];
    assign wr_valid[channel]      = wr_cmd[channel].valid;
    assign wr_entry[channel]      = wr_cmd[channel].entry;
    assign wr_line[channel]       = wr_cmd[channel].line;
    assign wr_poison[channel]     = wr_cmd[channel].poison;

    assign cpl[channel].rd_valid  = cpl_rd_valid_q[channel];
    assign cpl[channel].rd_entry  = cpl_rd_entry_q[channel];
    assign cpl[channel].rd_poison = cpl_rd_poison_q[channel];
    assign cpl[channel].rd_error  = cpl_rd_error_q[channel];
    assign cpl[channel].wr_valid  = cpl_wr_valid_q[channel];
    assign cpl[channel].wr_entry  = cpl_wr_entry_q[channel];
    assign cpl[channel].wr_error  = cpl_wr_error_q[channel];
  end

  // ATOMIC UNIT
  assign amo.issue_ready       = amo_issue_ready_q;
  assign amo.done_valid        = amo_done_valid_q;
  assign amo.done.entry        = amo_done_entry_q;
  assign amo.done.wrote        = amo_done_wrote_q;
  assign amo.done.poison       = amo_done_poison_q;
  assign amo_issue_valid       = amo.issue_valid;
  assign amo_issue_entry       = amo.issue.entry;
  assign amo_issue_source      = amo.issue.source;
  assign amo_issue_tag         = amo.issue.tag;
  assign amo_issue_line        = amo.issue.line;
  assign amo_issue_offset      = amo.issue.offset;
  assign amo_issue_op          = amo.issue.op;
  assign amo_issue_size        = amo.issue.size;
  assign amo_issue_line_poison = amo.issue.line_poison;
  assign amo_issue_forward     = amo.issue.forward;

  // SNOOP FILTER
  for (genvar bank = 0; bank < FilterBanks; bank++) begin : g_bank
    assign filter.pass_ready[bank] = pass_ready_q[bank];
    assign pass_valid[bank]        = filter.pass_valid[bank];
    assign pass_entry[bank]        = filter.pass[bank].entry;
    assign pass_source[bank]       = filter.pass[bank].source;
    assign pass_op[bank]           = filter.pass[bank].op;
    assign pass_line[bank]         = filter.pass[bank].line;
    assign pass_shared[bank]       = filter.pass[bank].shared;
  end

  for (genvar port = 0; port < FilterResultPorts; port++) begin : g_result
    assign filter.result_valid[port]          = result_valid_q[port];
    assign filter.result[port].entry          = result_entry_q[port];
    assign filter.result[port].status         = pass_status_e'(result_status_q[port]);
    assign filter.result[port].snoop_hosts    = result_snoop_hosts_q[port];
    assign filter.result[port].snoop_excl     = result_snoop_excl_q[port];
    assign filter.result[port].grant          = grant_state_e'(result_grant_q[port]);
    assign filter.result[port].holds_way      = result_holds_way_q[port];
    assign filter.result[port].set            = result_set_q[port];
    assign filter.result[port].way            = result_way_q[port];
    assign filter.result[port].requester_excl = result_requester_excl_q[port];
    assign filter.result[port].held           = 1'b0;
    assign filter.result[port].victim_line    = result_victim_line_q[port];
    assign filter.result[port].victim_way     = result_victim_way_q[port];
    assign filter.busy_query_valid[port]      = 1'b1;
    assign filter.busy_query_set[port]        = busy_query_set_q[port];
    assign busy_ways[port]                    = filter.busy_ways[port];
  end

  assign filter.init_done          = filter_init_done;

  // BACK-INVALIDATE ENGINE
  assign snoop.req_ready            = snoop_ready_q;
  assign snoop_valid                = snoop.req_valid;
  assign snoop_entry                = snoop.req.entry;
  assign snoop_hosts                = snoop.req.hosts;
  assign snoop_excl                 = snoop.req.excl_hosts;
  assign snoop_land_dirty           = snoop.req.land_dirty;
  assign snoop_line                 = snoop.req.line;
  assign snoop.done_valid           = done_valid_q;
  assign snoop.done.entry           = done_entry_q;
  assign snoop.done.dirty           = done_dirty_q;
  assign snoop.done.poison          = done_poison_q;
  assign snoop.done.timed_out       = done_timed_out_q;
  assign snoop.land_valid           = land_valid_q;
  assign snoop.land_entry           = land_entry_q;
  assign land_ready                 = snoop.land_ready;
  assign wb_check_valid             = snoop.wb_check_valid;
  assign wb_check_host              = snoop.wb_check_host;
  assign wb_check_line              = snoop.wb_check_line;
  assign snoop.wb_check_live        = 1'b0;
  assign snoop.wb_check_line_live = 1'b0;
  assign snoop.wb_check_set_answered = 1'b0;

  // The quarantine answer is needed in the cycle of the check, so the bench
  // keeps its quarantined lines in this small table.
  always_comb begin
    snoop.wb_check_quarantined = 1'b0;
    for (int host = 0; host < NumHosts; host++) begin
      for (int slot = 0; slot < QuarantineSlots; slot++) begin
        if (snoop.wb_check_host[host] && quarantine_valid_q[host][slot] &&
            quarantine_line_q[host][slot] == snoop.wb_check_line) begin
          snoop.wb_check_quarantined = 1'b1;
        end
      end
    end
  end

  // ERROR LOG
  assign elog.ready            = elog_ready_q;
  assign elog_valid            = elog.valid;
  assign elog_class            = elog.entry.class_id;
  assign elog_source           = elog.entry.source;
  assign elog_tag              = elog.entry.tag;
  assign elog_addr             = elog.entry.addr;
  assign elog_lost             = elog.lost;

  // BIAS UNIT
  // The real unit looks up every request, with every page in the table and
  // host-biased and no hot-page flips. The table memory answers each read
  // after 20 to 51 cycles, and the table size alternates every 2,048 cycles,
  // which empties the cache, so cacheable reads keep missing and their pages
  // keep queueing on fill lists.
  localparam int unsigned TableReadMin = 20;

  ak_bias_if bias ();
  ak_bias_flip_if bias_flip ();
  ak_bias_mem_if bias_mem ();
  ak_elog_if bias_elog ();

  logic [15:0]                               lfsr_q;
  logic [BiasFillBuffers-1:0]                table_busy_q;
  logic [BiasFillBuffers-1:0][5:0]           table_timer_q;
  logic                                      table_answer;
  logic [BiasFillWidth-1:0]                  table_answer_id;
  logic                                      table_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
      lfsr_q  <= 16'hACE1;
    end else begin
      epoch_q <= epoch_q + 1'b1;
      lfsr_q  <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  always_comb begin
    table_answer    = 1'b0;
    table_answer_id = '0;
    for (int id = BiasFillBuffers - 1; id >= 0; id--) begin
      if (table_busy_q[id] && table_timer_q[id] == '0) begin
        table_answer    = 1'b1;
        table_answer_id = BiasFillWidth'(id);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_busy_q  <= '0;
      table_write_q <= 1'b0;
    end else begin
      for (int id = 0; id < BiasFillBuffers; id++) begin
        if (table_busy_q[id] && table_timer_q[id] != '0) begin
          table_timer_q[id] <= table_timer_q[id] - 1'b1;
        end
      end
      if (table_answer) begin
        table_busy_q[table_answer_id] <= 1'b0;
      end
      if (bias_mem.rd_valid) begin
        table_busy_q[bias_mem.rd_id]  <= 1'b1;
        table_timer_q[bias_mem.rd_id] <= 6'(TableReadMin) + 6'(lfsr_q[4:0]);
      end
      table_write_q <= bias_mem.wr_valid;
    end
  end

  assign bias_mem.rd_ready      = 1'b1;
  assign bias_mem.rsp_valid     = table_answer;
  assign bias_mem.rsp_id        = table_answer_id;
  assign bias_mem.rsp_data      = '0;
  assign bias_mem.rsp_poison    = 1'b0;
  assign bias_mem.rsp_error     = 1'b0;
  assign bias_mem.wr_ready      = 1'b1;
  assign bias_mem.wr_done_valid = table_write_q;
  assign bias_mem.wr_done_error = 1'b0;
  assign bias_elog.ready        = 1'b1;

  /* verilator lint_off PINCONNECTEMPTY */
  ak_bias_unit u_bias (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .clear_start    (1'b0),
      .clear_busy     (),
      .bias           (bias),
      .flip           (bias_flip),
      .mem            (bias_mem),
      .elog           (bias_elog),
      .init_done      (),
      .evt_flip       (),
      .evt_table_read (),
      .evt_table_write()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  ak_tracker #(
      .TRACKERS(TRACKERS),
      .HOSTS   (HOSTS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .alloc0       (alloc[0]),
      .alloc1       (alloc[1]),
      .filter       (filter),
      .snoop        (snoop),
      .bias         (bias),
      .bias_flip    (bias_flip),
      .rd_cmd0      (rd_cmd[0]),
      .rd_cmd1      (rd_cmd[1]),
      .wr_cmd0      (wr_cmd[0]),
      .wr_cmd1      (wr_cmd[1]),
      .cpl0         (cpl[0]),
      .cpl1         (cpl[1]),
      .amo          (amo),
      .rsp0         (response[0]),
      .rsp1         (response[1]),
      .elog         (elog),
      .init_done    (init_done),
      .idle         (idle),
      .evt_atomic   (evt_atomic),
      .evt_mem_read (evt_mem_read),
      .evt_mem_write(evt_mem_write)
  );

endmodule
