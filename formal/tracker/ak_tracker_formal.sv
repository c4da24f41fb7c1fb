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
    input logic                elog_ready,

    // SNOOP FILTER
    input logic [      FilterBanks-1:0]                 pass_ready,
    input logic [FilterResultPorts-1:0]                 result_valid,
    input logic [FilterResultPorts-1:0][IndexWidth-1:0] result_entry,
    input logic [FilterResultPorts-1:0][           1:0] result_status,  // done, full, locked, set error
    input logic [FilterResultPorts-1:0][  NumHosts-1:0] result_snoop_hosts,
    input logic [FilterResultPorts-1:0][  NumHosts-1:0] result_snoop_excl,
    input logic [FilterResultPorts-1:0]                 result_holds_way,
    input logic [FilterResultPorts-1:0]                 result_set,
    input logic [FilterResultPorts-1:0]                 result_way,

    // BACK-INVALIDATE ENGINE
    input logic                  snoop_ready,
    input logic                  snoop_done_valid,
    input logic [IndexWidth-1:0] snoop_done_entry,
    input logic                  snoop_done_dirty,
    input logic                  snoop_done_poison,
    input logic                  snoop_done_timed_out,
    input logic                  land_valid,
    input logic [IndexWidth-1:0] land_entry,

    // BIAS UNIT
    input logic         [       NumLanes-1:0]                    bias_lookup_ready,
    input logic         [       NumLanes-1:0]                    bias_cacheable_ready,
    input bias_lookup_e [       NumLanes-1:0]                    bias_result,
    input logic         [       NumLanes-1:0][BiasFillWidth-1:0] bias_result_fill,
    input logic         [       NumLanes-1:0][BiasLockWidth-1:0] bias_result_lock,
    input logic         [BiasFillBuffers-1:0]                    bias_fill_release,
    input logic         [      BiasLocks-1:0]                    bias_lock_release,
    input bias_lookup_e                                          bias_verdict,
    input logic         [  BiasLockWidth-1:0]                    bias_verdict_lock,
    input logic                                                  bias_drain_valid,
    input logic                                                  bias_drain_page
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

  // SNOOP FILTER
  // Results come for passes taken in an earlier cycle, in any order, at most
  // two a cycle. For the uncached operations of the harness the grant is
  // always GrantI. A refused pass names no holder.
  ak_bias_if bias ();
  ak_bias_flip_if bias_flip ();

  logic [TRACKERS-1:0] pass_out_q;
  logic [TRACKERS-1:0] pass_taken;
  logic [TRACKERS-1:0] result_taken;
  logic                pass_single_ok;
  logic                env_result_ok;
  logic                filter_fair;

  always_comb begin
    pass_taken     = '0;
    result_taken   = '0;
    pass_single_ok = 1'b1;
    for (int bank = 0; bank < FilterBanks; bank++) begin
      if (filter.pass_valid[bank] && filter.pass_ready[bank]) begin
        if (IndexWidth'(filter.pass[bank].entry) >= TRACKERS || pass_out_q[IndexWidth'(filter.pass[bank].entry)] ||
            pass_taken[IndexWidth'(filter.pass[bank].entry)]) begin
          pass_single_ok = 1'b0;
        end
        pass_taken[IndexWidth'(filter.pass[bank].entry)] = 1'b1;
      end
    end
    env_result_ok = !(&result_valid && result_entry[0] == result_entry[1]);
    for (int port = 0; port < FilterResultPorts; port++) begin
      if (result_valid[port]) begin
        result_taken[result_entry[port]] = 1'b1;
        env_result_ok = env_result_ok && pass_out_q[result_entry[port]] &&
            (result_snoop_excl[port] & ~result_snoop_hosts[port]) == '0 &&
            result_snoop_excl[port] != 2'b11 &&
            (result_status[port] == 2'd0 || (result_snoop_hosts[port] == '0 && !result_holds_way[port]));
      end
    end
    filter_fair = (&pass_ready) &&
        ($countones(result_valid) == ($countones(pass_out_q) > 1 ? 2 : $countones(pass_out_q))) &&
        (!result_valid[0] || result_status[0] == 2'd0) && (!result_valid[1] || result_status[1] == 2'd0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_out_q <= '0;
    end else begin
      pass_out_q <= (pass_out_q & ~result_taken) | pass_taken;
    end
  end

  always_comb begin
    filter.pass_ready       = pass_ready;
    filter.busy_query_valid = '0;
    filter.busy_query_set   = '0;
    filter.init_done        = 1'b1;
    for (int port = 0; port < FilterResultPorts; port++) begin
      filter.result_valid[port]       = result_valid[port];
      filter.result[port]             = '0;
      filter.result[port].entry       = EntryWidth'(result_entry[port]);
      filter.result[port].snoop_hosts = result_snoop_hosts[port];
      filter.result[port].snoop_excl  = result_snoop_excl[port];
      filter.result[port].grant       = GrantI;
      filter.result[port].holds_way   = result_holds_way[port];
      filter.result[port].set         = FilterSetWidthMax'(result_set[port]);
      filter.result[port].way         = FilterWayWidth'(result_way[port]);
      case (result_status[port])
        2'd1: filter.result[port].status = PassFull;
        2'd2: filter.result[port].status = PassLocked;
        2'd3: filter.result[port].status = PassSetErr;
        default: filter.result[port].status = PassDone;
      endcase
    end
  end

  // BACK-INVALIDATE ENGINE
  // The landing and done rules are in the shadow. No writeback is sent, so
  // the writeback check answers nothing.
  assign snoop.req_ready            = snoop_ready;
  assign snoop.done_valid           = snoop_done_valid;
  assign snoop.done.entry           = EntryWidth'(snoop_done_entry);
  assign snoop.done.dirty           = snoop_done_dirty;
  assign snoop.done.poison          = snoop_done_poison;
  assign snoop.done.timed_out       = snoop_done_timed_out;
  assign snoop.land_valid           = land_valid;
  assign snoop.land_entry           = EntryWidth'(land_entry);
  assign snoop.wb_check_live        = 1'b0;
  assign snoop.wb_check_line_live = 1'b0;
  assign snoop.wb_check_quarantined = 1'b0;
  assign snoop.wb_check_set_answered = 1'b0;

  // BIAS UNIT
  // Lookup results, releases and verdicts are free. A drain request is held
  // until it is taken. Flip probes and recalls are never sent.
  logic drain_held_q;
  logic bias_fair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_held_q <= 1'b0;
    end else begin
      drain_held_q <= bias.drain_valid && !bias.drain_ready;
    end
  end

  assign bias.lookup_ready     = bias_lookup_ready;
  assign bias.cacheable_ready  = bias_cacheable_ready;
  assign bias.result           = bias_result;
  assign bias.result_fill      = bias_result_fill;
  assign bias.result_lock      = bias_result_lock;
  assign bias.fill_release     = bias_fill_release;
  assign bias.lock_release     = bias_lock_release;
  assign bias.verdict          = bias_verdict;
  assign bias.verdict_lock     = bias_verdict_lock;
  assign bias.drain_valid      = bias_drain_valid;
  assign bias.drain_page       = PageAddrWidth'(bias_drain_page);
  assign bias_flip.probe_valid = 1'b0;
  assign bias_flip.probe_line  = '0;
  assign bias_flip.inv_valid   = 1'b0;
  assign bias_flip.inv_line    = '0;

  logic bias_drain_page_q;

  always_ff @(posedge clk) begin
    bias_drain_page_q <= bias_drain_page;
  end

  // BIAS WAITERS
  // Both lines of the harness are on one page. While some request of the
  // page waits in a list, a new lookup of the page joins that list, as the
  // bias unit keeps a page's waiters in one fill buffer or one lock. A
  // verdict either links the head or leaves it in its own list.
  // The answer to a lookup is decided in the cycle after the lookup and
  // comes from the unit's answer register one cycle later, so the rules
  // below apply to the result two cycles after the lookup.
  logic [NumLanes-1:0]      lookup_answer_q;
  logic [NumLanes-1:0]      lookup_q;
  logic [TRACKERS:0]        waiters_q;
  logic                     list_on_lock_q;
  logic [BiasFillWidth-1:0] list_id_q;
  logic                     resolve_q;
  logic [NumLanes-1:0]      result_waits;
  logic [NumLanes-1:0]      result_in_list;
  logic                     verdict_links;
  logic                     env_bias_ok;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      result_waits[lane] = lookup_q[lane] && bias_result[lane] inside {BiasMiss, BiasLocked};
      result_in_list[lane] = bias_result[lane] == BiasMiss ?
          (!list_on_lock_q && bias_result_fill[lane] == list_id_q) :
          (list_on_lock_q && BiasFillWidth'(bias_result_lock[lane]) == list_id_q);
    end
    verdict_links = resolve_q && bias_verdict inside {BiasHost, BiasDevice};
    env_bias_ok = 1'b1;
    if (lookup_q[0] && waiters_q != '0 && !(result_waits[0] && result_in_list[0])) begin
      env_bias_ok = 1'b0;
    end
    if (lookup_q[1] && (waiters_q != '0 || result_waits[0]) && !(result_waits[1] &&
        (waiters_q != '0 ? result_in_list[1] : (bias_result[1] == bias_result[0] &&
         bias_result_fill[1] == bias_result_fill[0] && bias_result_lock[1] == bias_result_lock[0])))) begin
      env_bias_ok = 1'b0;
    end
    if (resolve_q && !verdict_links && !(bias_verdict == (list_on_lock_q ? BiasLocked : BiasMiss) &&
        (!list_on_lock_q || BiasFillWidth'(bias_verdict_lock) == list_id_q))) begin
      env_bias_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_answer_q <= '0;
      lookup_q       <= '0;
      waiters_q      <= '0;
      list_on_lock_q <= 1'b0;
      list_id_q      <= '0;
      resolve_q      <= 1'b0;
    end else begin
      lookup_answer_q <= bias.lookup_valid & bias.lookup_ready;
      lookup_q  <= lookup_answer_q;
      resolve_q <= bias.resolve_valid;
      waiters_q <= waiters_q + (TRACKERS + 1)'(result_waits[0]) + (TRACKERS + 1)'(result_waits[1]) -
          (TRACKERS + 1)'(verdict_links);
      if (waiters_q == '0) begin
        for (int lane = NumLanes - 1; lane >= 0; lane--) begin
          if (result_waits[lane]) begin
            list_on_lock_q <= bias_result[lane] == BiasLocked;
            list_id_q      <= bias_result[lane] == BiasLocked ?
                BiasFillWidth'(bias_result_lock[lane]) : bias_result_fill[lane];
          end
        end
      end
    end
  end

  logic env_drain_ok;

  assign env_drain_ok = !drain_held_q || (bias_drain_valid && bias_drain_page == bias_drain_page_q);
  assign bias_fair = (&bias_lookup_ready) && (&bias_cacheable_ready) &&
      bias_result == {NumLanes{BiasHost}} && (&bias_fill_release) && (&bias_lock_release) &&
      bias_verdict == BiasHost && bias_drain_valid == drain_held_q;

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
  logic                      env_snoop_done_ok;
  logic                      env_land_ok;
  logic                      snoop_request_ok;
  logic [NumMemChannels-1:0] write_while_held_ok;
  logic                      cover_dirty_write;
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
      .snoop_valid            (snoop.req_valid),
      .snoop_ready            (snoop.req_ready),
      .snoop_req              (snoop.req),
      .snoop_done_valid       (snoop.done_valid),
      .snoop_done             (snoop.done),
      .land_valid             (snoop.land_valid),
      .land_ready             (snoop.land_ready),
      .land_entry             (snoop.land_entry),
      .idle                   (idle),
      .env_alloc_ok           (env_alloc_ok),
      .env_fill_ok            (env_fill_ok),
      .env_read_done_ok       (env_read_done_ok),
      .env_write_done_ok      (env_write_done_ok),
      .env_amo_done_ok        (env_amo_done_ok),
      .env_snoop_done_ok      (env_snoop_done_ok),
      .env_land_ok            (env_land_ok),
      .snoop_request_ok       (snoop_request_ok),
      .write_while_held_ok    (write_while_held_ok),
      .cover_dirty_write      (cover_dirty_write),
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
      assume (env_snoop_done_ok);
      assume (env_land_ok);
      assume (env_result_ok);
      assume (env_drain_ok);
      assume (env_bias_ok);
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
      assume (filter_fair);
      assume (bias_fair);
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
      single_snoop : assert (snoop_request_ok);
      single_pass : assert (pass_single_ok);
`endif
`ifdef AK_CHECK_ORDER
      same_line_issue_order : assert (issue_order_ok);
      read_after_write : assert (read_after_write_ok);
      same_line_write_order : assert (write_order_ok);
      same_line_atomic_order : assert (amo_order_ok);
      no_write_while_held_channel0 : assert (write_while_held_ok[0]);
      no_write_while_held_channel1 : assert (write_while_held_ok[1]);
`endif
`ifdef AK_CHECK_ENTRIES
      entry_free_lane0 : assert (alloc_ok[0]);
      entry_free_lane1 : assert (alloc_ok[1]);
      idle_only_when_empty : assert (idle_ok);
`endif
`ifdef AK_CHECK_DRAIN
      drain_to_idle : assert (drain_ok);
`endif
`ifdef AK_CHECK_COVER_PATHS
      reach_dirty_write : cover (cover_dirty_write);
      reach_bias_link : cover (verdict_links);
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
