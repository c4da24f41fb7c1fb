// Formal harness of the request tracker at a small size.
module ak_tracker_formal
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = 4,
    parameter int unsigned DRAIN_BOUND = 40,
    parameter int unsigned LINE_SELECT_WIDTH = 1,
    parameter int unsigned TAG_SELECT_WIDTH = 2,
    parameter int unsigned DRAIN_START = 2,
    localparam int unsigned IndexWidth = $clog2(TRACKERS)
) (
    input logic clk,
    input logic rst_n,

    // LANES
    input logic [NumLanes-1:0] lane_valid,
    input logic [NumLanes-1:0][1:0] lane_op,  // 1 write, 2 atomic, else read
    input logic [NumLanes-1:0][LINE_SELECT_WIDTH-1:0] lane_line,
    input logic [NumLanes-1:0][TAG_SELECT_WIDTH-1:0] lane_tag,
    input logic [NumLanes-1:0] lane_poison,
    input logic [NumLanes-1:0] lane_fill_valid,
    input logic [NumLanes-1:0][IndexWidth-1:0] lane_fill_entry,

    // MEMORY
    input logic [NumMemChannels-1:0]                 read_ready,
    input logic [NumMemChannels-1:0]                 write_ready,
    input logic [NumMemChannels-1:0]                 read_done_valid,
    input logic [NumMemChannels-1:0][IndexWidth-1:0] read_done_entry,
    input logic [NumMemChannels-1:0]                 read_done_poison,
    input logic [NumMemChannels-1:0]                 read_done_error,
    input logic [NumMemChannels-1:0]                 write_done_valid,
    input logic [NumMemChannels-1:0][IndexWidth-1:0] write_done_entry,
    input logic [NumMemChannels-1:0]                 write_done_error,

    // ATOMIC UNIT
    input logic                  amo_issue_ready,
    input logic                  amo_done_valid,
    input logic [IndexWidth-1:0] amo_done_entry,
    input logic                  amo_done_wrote,
    input logic                  amo_done_poison,

    // RESPONSES AND LOG
    input logic [NumLanes-1:0] response_ready,
    input logic                elog_ready
);

  // INTERFACES
  ak_alloc_if alloc0 ();
  ak_alloc_if alloc1 ();
  ak_mem_cmd_if rd_cmd0 ();
  ak_mem_cmd_if rd_cmd1 ();
  ak_mem_cmd_if wr_cmd0 ();
  ak_mem_cmd_if wr_cmd1 ();
  ak_mem_cpl_if cpl0 ();
  ak_mem_cpl_if cpl1 ();
  ak_amo_if amo ();
  ak_rsp_if rsp0 ();
  ak_rsp_if rsp1 ();
  ak_elog_if elog ();
  ak_filter_if filter ();
  ak_snoop_if snoop ();

  cfg_t cfg;
  logic init_done;
  logic idle;
  logic evt_atomic;
  logic evt_mem_read;
  logic evt_mem_write;

  // Quota at full size and no internal reserve, so every entry is usable.
  always_comb begin
    cfg                  = '0;
    cfg.enable           = 1'b1;
    cfg.quota_max[0]     = (EntryWidth + 1)'(TRACKERS);
    cfg.quota_max[1]     = (EntryWidth + 1)'(TRACKERS);
    cfg.internal_reserve = '0;
  end

  // REQUESTS
  alloc_req_t [NumLanes-1:0] request;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      request[lane]          = '0;
      request[lane].source   = (lane == 0) ? SrcHost0 : SrcHost1;
      request[lane].tag      = HostTagWidth'(lane_tag[lane]);
      request[lane].line     = LineAddrWidth'({lane_line[lane], 2'b00});
      request[lane].amo_op   = AmoAdd;
      request[lane].amo_size = AmoSize64;
      case (lane_op[lane])
        2'd1: request[lane].op = TrkWr;
        2'd2: request[lane].op = TrkAtomic;
        default: request[lane].op = TrkRd;
      endcase
      request[lane].has_data    = request[lane].op == TrkWr;
      request[lane].has_operand = request[lane].op == TrkAtomic;
      request[lane].poison      = lane_poison[lane];
    end
  end

  assign alloc0.valid      = lane_valid[0];
  assign alloc0.req        = request[0];
  assign alloc0.fill_valid = lane_fill_valid[0];
  assign alloc0.fill_entry = EntryWidth'(lane_fill_entry[0]);
  assign alloc1.valid      = lane_valid[1];
  assign alloc1.req        = request[1];
  assign alloc1.fill_valid = lane_fill_valid[1];
  assign alloc1.fill_entry = EntryWidth'(lane_fill_entry[1]);

  // MEMORY AND ATOMIC UNIT
  assign rd_cmd0.ready     = read_ready[0];
  assign rd_cmd1.ready     = read_ready[1];
  assign wr_cmd0.ready     = write_ready[0];
  assign wr_cmd1.ready     = write_ready[1];

  assign cpl0.rd_valid     = read_done_valid[0];
  assign cpl0.rd_entry     = EntryWidth'(read_done_entry[0]);
  assign cpl0.rd_poison    = read_done_poison[0];
  assign cpl0.rd_error     = read_done_error[0];
  assign cpl0.wr_valid     = write_done_valid[0];
  assign cpl0.wr_entry     = EntryWidth'(write_done_entry[0]);
  assign cpl0.wr_error     = write_done_error[0];
  assign cpl1.rd_valid     = read_done_valid[1];
  assign cpl1.rd_entry     = EntryWidth'(read_done_entry[1]);
  assign cpl1.rd_poison    = read_done_poison[1];
  assign cpl1.rd_error     = read_done_error[1];
  assign cpl1.wr_valid     = write_done_valid[1];
  assign cpl1.wr_entry     = EntryWidth'(write_done_entry[1]);
  assign cpl1.wr_error     = write_done_error[1];

  assign amo.issue_ready   = amo_issue_ready;
  assign amo.done_valid    = amo_done_valid;
  assign amo.done.entry    = EntryWidth'(amo_done_entry);
  assign amo.done.wrote    = amo_done_wrote;
  assign amo.done.poison   = amo_done_poison;

  // FILTER AND SNOOP ENGINE
  // The filter takes every pass at once and finds no holder one cycle
  // later, as for a line no host caches. The tracker issues at most two
  // passes a cycle, which matches the two result ports, and no snoop.
  logic [FilterResultPorts-1:0]                 answer_valid_q;
  logic [FilterResultPorts-1:0][EntryWidth-1:0] answer_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid_q <= '0;
    end else begin
      answer_valid_q[0] <= filter.pass_valid != '0;
      answer_valid_q[1] <= (filter.pass_valid & (filter.pass_valid - 1'b1)) != '0;
    end
  end

  always_ff @(posedge clk) begin
    logic first;
    first = 1'b1;
    for (int bank = 0; bank < FilterBanks; bank++) begin
      if (filter.pass_valid[bank]) begin
        if (first) begin
          answer_entry_q[0] <= filter.pass[bank].entry;
        end else begin
          answer_entry_q[1] <= filter.pass[bank].entry;
        end
        first = 1'b0;
      end
    end
  end

  always_comb begin
    filter.pass_ready       = '1;
    filter.busy_query_valid = '0;
    filter.busy_query_set   = '0;
    filter.init_done        = 1'b1;
    for (int port = 0; port < FilterResultPorts; port++) begin
      filter.result_valid[port]        = answer_valid_q[port];
      filter.result[port]              = '0;
      filter.result[port].entry        = answer_entry_q[port];
      filter.result[port].status       = PassDone;
      filter.result[port].grant        = GrantI;
    end
  end

  // Every page host-biased and no flip, so no waiter list is ever used
  ak_bias_if bias ();
  ak_bias_flip_if bias_flip ();

  assign bias.lookup_ready          = '1;
  assign bias.cacheable_ready       = '1;
  assign bias.result                = {NumLanes{BiasHost}};
  assign bias.result_fill           = '0;
  assign bias.result_lock           = '0;
  assign bias.fill_release          = '0;
  assign bias.lock_release          = '0;
  assign bias.verdict               = BiasHost;
  assign bias.verdict_lock          = '0;
  assign bias.drain_valid           = 1'b0;
  assign bias.drain_page            = '0;
  assign bias_flip.probe_valid      = 1'b0;
  assign bias_flip.probe_line       = '0;
  assign bias_flip.inv_valid        = 1'b0;
  assign bias_flip.inv_line         = '0;

  assign snoop.req_ready            = 1'b1;
  assign snoop.done_valid           = 1'b0;
  assign snoop.done                 = '0;
  assign snoop.land_valid           = 1'b0;
  assign snoop.land_entry           = '0;
  assign snoop.wb_check_live        = 1'b0;
  assign snoop.wb_check_quarantined = 1'b0;

  assign rsp0.ready        = response_ready[0];
  assign rsp1.ready        = response_ready[1];
  assign elog.ready        = elog_ready;

  // DESIGN
  ak_tracker #(
      .TRACKERS(TRACKERS)
  ) u_tracker (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .alloc0       (alloc0),
      .alloc1       (alloc1),
      .filter       (filter),
      .snoop        (snoop),
      .bias         (bias),
      .bias_flip    (bias_flip),
      .rd_cmd0      (rd_cmd0),
      .rd_cmd1      (rd_cmd1),
      .wr_cmd0      (wr_cmd0),
      .wr_cmd1      (wr_cmd1),
      .cpl0         (cpl0),
      .cpl1         (cpl1),
      .amo          (amo),
      .rsp0         (rsp0),
      .rsp1         (rsp1),
      .elog         (elog),
      .init_done    (init_done),
      .idle         (idle),
      .evt_atomic   (evt_atomic),
      .evt_mem_read (evt_mem_read),
      .evt_mem_write(evt_mem_write)
  );

  // SHADOW
  logic [      NumLanes-1:0] env_alloc_ok;
  logic [      NumLanes-1:0] env_fill_ok;
  logic [NumMemChannels-1:0] env_read_done_ok;
  logic [NumMemChannels-1:0] env_write_done_ok;
  logic                      env_amo_done_ok;
  logic                      fair_quiet;
  logic [      NumLanes-1:0] response_ok;
  logic                      amo_issue_ok;
  logic [NumMemChannels-1:0] read_command_ok;
  logic [NumMemChannels-1:0] write_command_ok;
  logic                      issue_order_ok;
  logic                      read_after_write_ok;
  logic                      write_order_ok;
  logic                      amo_order_ok;
  logic [      NumLanes-1:0] alloc_ok;
  logic                      idle_ok;
  logic                      drain_ok;
  logic                      cover_full;
  logic                      cover_pair;
  logic                      cover_forward;
  logic                      cover_retire_at_compare;
  logic                      cover_retire_at_link;
  logic                      cover_drained;

  ak_tracker_shadow #(
      .TRACKERS   (TRACKERS),
      .DRAIN_BOUND(DRAIN_BOUND)
  ) u_shadow (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .alloc_valid            ({alloc1.valid, alloc0.valid}),
      .alloc_ready            ({alloc1.ready, alloc0.ready}),
      .alloc_entry            ({alloc1.entry, alloc0.entry}),
      .alloc_req              ({alloc1.req, alloc0.req}),
      .fill_valid             ({alloc1.fill_valid, alloc0.fill_valid}),
      .fill_entry             ({alloc1.fill_entry, alloc0.fill_entry}),
      .read_valid             ({rd_cmd1.valid, rd_cmd0.valid}),
      .read_ready             ({rd_cmd1.ready, rd_cmd0.ready}),
      .read_entry             ({rd_cmd1.entry, rd_cmd0.entry}),
      .read_line              ({rd_cmd1.line, rd_cmd0.line}),
      .write_valid            ({wr_cmd1.valid, wr_cmd0.valid}),
      .write_ready            ({wr_cmd1.ready, wr_cmd0.ready}),
      .write_entry            ({wr_cmd1.entry, wr_cmd0.entry}),
      .write_line             ({wr_cmd1.line, wr_cmd0.line}),
      .write_poison           ({wr_cmd1.poison, wr_cmd0.poison}),
      .read_done_valid        ({cpl1.rd_valid, cpl0.rd_valid}),
      .read_done_entry        ({cpl1.rd_entry, cpl0.rd_entry}),
      .read_done_poison       ({cpl1.rd_poison, cpl0.rd_poison}),
      .read_done_error        ({cpl1.rd_error, cpl0.rd_error}),
      .write_done_valid       ({cpl1.wr_valid, cpl0.wr_valid}),
      .write_done_entry       ({cpl1.wr_entry, cpl0.wr_entry}),
      .amo_valid              (amo.issue_valid),
      .amo_ready              (amo.issue_ready),
      .amo_issue              (amo.issue),
      .amo_done_valid         (amo.done_valid),
      .amo_done               (amo.done),
      .response_valid         ({rsp1.valid, rsp0.valid}),
      .response_ready         ({rsp1.ready, rsp0.ready}),
      .response               ({rsp1.rsp, rsp0.rsp}),
      .idle                   (idle),
      .env_alloc_ok           (env_alloc_ok),
      .env_fill_ok            (env_fill_ok),
      .env_read_done_ok       (env_read_done_ok),
      .env_write_done_ok      (env_write_done_ok),
      .env_amo_done_ok        (env_amo_done_ok),
      .fair_quiet             (fair_quiet),
      .response_ok            (response_ok),
      .amo_issue_ok           (amo_issue_ok),
      .read_command_ok        (read_command_ok),
      .write_command_ok       (write_command_ok),
      .issue_order_ok         (issue_order_ok),
      .read_after_write_ok    (read_after_write_ok),
      .write_order_ok         (write_order_ok),
      .amo_order_ok           (amo_order_ok),
      .alloc_ok               (alloc_ok),
      .idle_ok                (idle_ok),
      .drain_ok               (drain_ok),
      .drain_count            (),
      .cover_full             (cover_full),
      .cover_pair             (cover_pair),
      .cover_forward          (cover_forward),
      .cover_retire_at_compare(cover_retire_at_compare),
      .cover_retire_at_link   (cover_retire_at_link),
      .cover_drained          (cover_drained)
  );

  // RESET
  // The solver starts from any state, so the first cycle is forced into reset
  // and the checks start one cycle later.
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // ENVIRONMENT
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (env_alloc_ok[0]);
      assume (env_alloc_ok[1]);
      assume (env_fill_ok[0]);
      assume (env_fill_ok[1]);
      assume (env_read_done_ok[0]);
      assume (env_read_done_ok[1]);
      assume (env_write_done_ok[0]);
      assume (env_write_done_ok[1]);
      assume (env_amo_done_ok);
    end
  end

  // DRAIN PHASE
  // For the drain check the stimulus stops at DRAIN_START and the
  // environment is fair from then on.
  logic [7:0] cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

`ifdef AK_FAIR_AFTER_START
  always_comb begin
    if (!first_q && cycle_q >= 8'(DRAIN_START)) begin
      assume (fair_quiet);
    end
  end
`endif

  // PROPERTIES
  always_comb begin
    if (!first_q) begin
`ifdef AK_CHECK_RESPONSE
      single_response_lane0 : assert (response_ok[0]);
      single_response_lane1 : assert (response_ok[1]);
      single_atomic_issue : assert (amo_issue_ok);
      single_read_channel0 : assert (read_command_ok[0]);
      single_read_channel1 : assert (read_command_ok[1]);
      single_write_channel0 : assert (write_command_ok[0]);
      single_write_channel1 : assert (write_command_ok[1]);
`endif
`ifdef AK_CHECK_ORDER
      same_line_issue_order : assert (issue_order_ok);
      read_after_write : assert (read_after_write_ok);
      same_line_write_order : assert (write_order_ok);
      same_line_atomic_order : assert (amo_order_ok);
`endif
`ifdef AK_CHECK_ENTRIES
      entry_free_lane0 : assert (alloc_ok[0]);
      entry_free_lane1 : assert (alloc_ok[1]);
      idle_only_when_empty : assert (idle_ok);
`endif
`ifdef AK_CHECK_DRAIN
      drain_to_idle : assert (drain_ok);
`endif
`ifdef AK_CHECK_COVER
      reach_full : cover (cover_full);
      reach_same_cycle_pair : cover (cover_pair);
      reach_forwarded_atomic : cover (cover_forward);
      reach_retire_at_compare : cover (cover_retire_at_compare);
      reach_retire_at_link : cover (cover_retire_at_link);
      reach_drained : cover (cover_drained);
`endif
    end
  end

  // Unused outputs of the harness
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{init_done, evt_atomic, evt_mem_read, evt_mem_write, elog.valid,
                            elog.entry, elog.lost, fair_quiet};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
