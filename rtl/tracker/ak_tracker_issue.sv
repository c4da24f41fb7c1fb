// Issue registers towards the memory channels, the atomic unit and egress.
module ak_tracker_issue
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS = 256
) (
    input logic clk,
    input logic rst_n,

    // ENTRY STATE
    input alloc_req_t   [TRACKERS-1:0] entry_req,
    input logic         [TRACKERS-1:0] entry_dirty,
    input logic         [TRACKERS-1:0] entry_line_poison,
    input grant_state_e [TRACKERS-1:0] entry_grant,
    input logic         [TRACKERS-1:0] entry_stale,
    input logic         [TRACKERS-1:0] entry_dropped,  // stale already at the route

    // RESOURCE QUEUES
    input  logic [NumQueues-1:0]                 queue_valid,
    input  logic [NumQueues-1:0][EntryWidth-1:0] queue_entry,
    output logic [NumQueues-1:0]                 queue_pop,  // all but the retire queue

    // MEMORY
    ak_mem_cmd_if.tracker rd_cmd0,
    ak_mem_cmd_if.tracker rd_cmd1,
    ak_mem_cmd_if.tracker wr_cmd0,
    ak_mem_cmd_if.tracker wr_cmd1,

    input logic [NumMemChannels-1:0]                 cpl_read_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] cpl_read_entry,

    output logic [NumMemChannels-1:0]                 read_done_valid,  // memory data or a skip
    output logic [NumMemChannels-1:0][EntryWidth-1:0] read_done_entry,
    output logic [NumMemChannels-1:0]                 read_issue_valid,
    output logic [NumMemChannels-1:0]                 read_pop_valid,
    output logic [NumMemChannels-1:0][EntryWidth-1:0] read_pop_entry,
    output logic [NumMemChannels-1:0]                 read_fire,
    output logic [NumMemChannels-1:0]                 write_fire,

    // ATOMIC UNIT
    ak_amo_if.tracker amo,

    input  logic                  forward_valid,
    input  logic [EntryWidth-1:0] forward_entry,
    input  logic                  forward_poison,
    output logic                  forward_take,
    output logic                  amo_fire,

    // RESPONSES
    ak_rsp_if.src rsp0,
    ak_rsp_if.src rsp1,

    output logic [NumLanes-1:0]                 response_sent,
    output logic [NumLanes-1:0][EntryWidth-1:0] response_sent_entry,

    // A chained writeback found stale at its own pass is logged with its answer.
    output logic [NumLanes-1:0]                 stale_log_valid,
    output logic [NumLanes-1:0][EntryWidth-1:0] stale_log_entry
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);

  logic [NumLanes-1:0]                 response_fire;
  logic [NumLanes-1:0][EntryWidth-1:0] response_entry;

  assign queue_pop[QueueRetire] = 1'b0;

  // MEMORY COMMANDS
  // A read that leaves its queue for an entry whose slot already holds a
  // landed dirty line is not sent. It completes on the channel's read-done
  // port in the next cycle that has no memory completion.
  logic [NumMemChannels-1:0]                    read_valid_q;
  logic [NumMemChannels-1:0][   EntryWidth-1:0] read_entry_q;
  logic [NumMemChannels-1:0][LineAddrWidth-1:0] read_line_q;
  logic [NumMemChannels-1:0]                    read_ready;
  logic [NumMemChannels-1:0]                    skip_valid_q;
  logic [NumMemChannels-1:0][   EntryWidth-1:0] skip_entry_q;
  logic [NumMemChannels-1:0]                    write_valid_q;
  logic [NumMemChannels-1:0][   EntryWidth-1:0] write_entry_q;
  logic [NumMemChannels-1:0][LineAddrWidth-1:0] write_line_q;
  logic [NumMemChannels-1:0]                    write_poison_q;
  logic [NumMemChannels-1:0]                    write_ready;

  assign read_ready[0]  = rd_cmd0.ready;
  assign read_ready[1]  = rd_cmd1.ready;
  assign write_ready[0] = wr_cmd0.ready;
  assign write_ready[1] = wr_cmd1.ready;

  for (genvar channel = 0; channel < NumMemChannels; channel++) begin : g_channel
    localparam int unsigned ReadQueue = QueueRead0 + channel;
    localparam int unsigned WriteQueue = QueueWrite0 + channel;

    logic            popped_dirty;
    logic            skip_fire;
    /* verilator lint_off UNUSEDSIGNAL */
    alloc_req_t      write_req;  // operation, line and poison only
    /* verilator lint_on UNUSEDSIGNAL */

    assign queue_pop[ReadQueue]    = (!read_valid_q[channel] || read_ready[channel]) &&
        !skip_valid_q[channel];
    assign queue_pop[WriteQueue]   = !write_valid_q[channel] || write_ready[channel];
    assign popped_dirty            = entry_dirty[IndexWidth'(queue_entry[ReadQueue])];
    assign read_pop_valid[channel] = queue_pop[ReadQueue] && queue_valid[ReadQueue];
    assign read_pop_entry[channel] = queue_entry[ReadQueue];
    assign read_issue_valid[channel] = read_pop_valid[channel] && !popped_dirty;
    assign skip_fire               = skip_valid_q[channel] && !cpl_read_valid[channel];

    assign read_done_valid[channel] = cpl_read_valid[channel] || skip_fire;
    assign read_done_entry[channel] =
        cpl_read_valid[channel] ? cpl_read_entry[channel] : skip_entry_q[channel];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_valid_q[channel]  <= 1'b0;
        skip_valid_q[channel]  <= 1'b0;
        write_valid_q[channel] <= 1'b0;
      end else begin
        if (queue_pop[ReadQueue]) begin
          read_valid_q[channel] <= read_issue_valid[channel];
          skip_valid_q[channel] <= read_pop_valid[channel] && popped_dirty;
        end else if (skip_fire) begin
          skip_valid_q[channel] <= 1'b0;
        end
        if (queue_pop[WriteQueue]) begin
          write_valid_q[channel] <= queue_valid[WriteQueue];
        end
      end
    end

    // A forced write carries the poison of the line it writes, a host
    // write the poison of its own data.
    assign write_req = entry_req[IndexWidth'(queue_entry[WriteQueue])];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_entry_q[channel]   <= '0;
        read_line_q[channel]    <= '0;
        skip_entry_q[channel]   <= '0;
        write_entry_q[channel]  <= '0;
        write_line_q[channel]   <= '0;
        write_poison_q[channel] <= 1'b0;
      end else begin
        if (read_pop_valid[channel]) begin
          read_entry_q[channel] <= queue_entry[ReadQueue];
          read_line_q[channel]  <= entry_req[IndexWidth'(queue_entry[ReadQueue])].line;
          skip_entry_q[channel] <= queue_entry[ReadQueue];
        end
        if (queue_pop[WriteQueue] && queue_valid[WriteQueue]) begin
          write_entry_q[channel]  <= queue_entry[WriteQueue];
          write_line_q[channel]   <= write_req.line;
          write_poison_q[channel] <= is_write(write_req.op) ? write_req.poison :
              entry_line_poison[IndexWidth'(queue_entry[WriteQueue])];
        end
      end
    end
  end

  assign rd_cmd0.valid  = read_valid_q[0];
  assign rd_cmd0.entry  = read_entry_q[0];
  assign rd_cmd0.line   = read_line_q[0];
  assign rd_cmd0.poison = 1'b0;
  assign rd_cmd1.valid  = read_valid_q[1];
  assign rd_cmd1.entry  = read_entry_q[1];
  assign rd_cmd1.line   = read_line_q[1];
  assign rd_cmd1.poison = 1'b0;
  assign wr_cmd0.valid  = write_valid_q[0];
  assign wr_cmd0.entry  = write_entry_q[0];
  assign wr_cmd0.line   = write_line_q[0];
  assign wr_cmd0.poison = write_poison_q[0];
  assign wr_cmd1.valid  = write_valid_q[1];
  assign wr_cmd1.entry  = write_entry_q[1];
  assign wr_cmd1.line   = write_line_q[1];
  assign wr_cmd1.poison = write_poison_q[1];

  // ATOMIC ISSUE
  // A claimed successor goes out on the second pipeline advance after its
  // predecessor, and the queue waits meanwhile so that exactly one issue
  // can sit between them.
  logic       amo_valid_q;
  amo_issue_t amo_issue_q;
  logic       amo_slot_free;

  assign amo_fire = amo_valid_q && amo.issue_ready;
  assign amo_slot_free = !amo_valid_q || amo.issue_ready;
  assign forward_take = forward_valid && amo.issue_ready;
  assign queue_pop[QueueAmo] = amo_slot_free && !forward_valid;

  // Record builders take the whole request and use part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic amo_issue_t make_issue(logic [EntryWidth-1:0] entry, alloc_req_t req,
                                            logic line_poison, logic forward);
    /* verilator lint_on UNUSEDSIGNAL */
    amo_issue_t issue;
    issue.entry       = entry;
    issue.source      = req.source;
    issue.tag         = req.tag;
    issue.line        = req.line;
    issue.offset      = req.offset;
    issue.op          = req.amo_op;
    issue.size        = req.amo_size;
    issue.line_poison = line_poison;
    issue.forward     = forward;
    return issue;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amo_valid_q <= 1'b0;
    end else if (forward_take) begin
      amo_valid_q <= 1'b1;
    end else if (queue_pop[QueueAmo]) begin
      amo_valid_q <= queue_valid[QueueAmo];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amo_issue_q <= '0;
    end else if (forward_take) begin
      amo_issue_q <=
          make_issue(forward_entry, entry_req[IndexWidth'(forward_entry)], forward_poison, 1'b1);
    end else if (queue_pop[QueueAmo] && queue_valid[QueueAmo]) begin
      amo_issue_q <= make_issue(
          queue_entry[QueueAmo],
          entry_req[IndexWidth'(queue_entry[QueueAmo])],
          entry_line_poison[IndexWidth'(queue_entry[QueueAmo])],
          1'b0
      );
    end
  end

  // The old value carries its own poison to egress.
  /* verilator lint_off UNUSEDSIGNAL */
  logic amo_done_poison_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign amo_done_poison_unused = amo.done.poison;

  assign amo.issue_valid = amo_valid_q;
  assign amo.issue = amo_issue_q;

  // RESPONSES
  logic [NumLanes-1:0] response_valid_q;
  rsp_t [NumLanes-1:0] response_q;
  logic [NumLanes-1:0] response_ready;

  // A poisoned line is never granted. A writeback whose data was dropped as
  // stale is answered CMP whatever its poison.
  // Record builders take the whole request and use part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rsp_t make_response(logic [EntryWidth-1:0] entry, alloc_req_t req,
                                         logic line_poison, grant_state_e grant, logic stale);
    /* verilator lint_on UNUSEDSIGNAL */
    rsp_t response;
    response.source = req.source;
    response.tag    = req.tag;
    response.entry  = entry;
    response.state  = GrantI;
    response.poison = 1'b0;
    response.kind   = RspErr;
    response.code   = ErrPoison;
    if (is_write(req.op)) begin
      if (!req.poison || stale) begin
        response.kind = RspCmp;
        response.code = ErrNone;
      end
    end else if (req.op == TrkEvict) begin
      response.kind = RspCmp;
      response.code = ErrNone;
    end else if (req.op != TrkAtomic) begin
      response.kind   = RspDrs;
      response.code   = ErrNone;
      response.poison = line_poison;
      if (!line_poison && (req.op == TrkRdShared || req.op == TrkRdExcl)) begin
        response.state = grant;
      end
    end
    return response;
  endfunction

  assign response_ready[0] = rsp0.ready;
  assign response_ready[1] = rsp1.ready;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_response
    localparam int unsigned ResponseQueue = QueueResponse0 + lane;

    assign response_fire[lane]      = response_valid_q[lane] && response_ready[lane];
    assign response_entry[lane]     = response_q[lane].entry;
    assign queue_pop[ResponseQueue] = !response_valid_q[lane] || response_ready[lane];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        response_valid_q[lane] <= 1'b0;
        stale_log_valid[lane]  <= 1'b0;
      end else begin
        if (queue_pop[ResponseQueue]) begin
          response_valid_q[lane] <= queue_valid[ResponseQueue];
        end
        stale_log_valid[lane] <= queue_pop[ResponseQueue] && queue_valid[ResponseQueue] &&
            entry_req[IndexWidth'(queue_entry[ResponseQueue])].op == TrkWrEvict &&
            entry_stale[IndexWidth'(queue_entry[ResponseQueue])] &&
            !entry_dropped[IndexWidth'(queue_entry[ResponseQueue])];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stale_log_entry[lane] <= '0;
      end else begin
        stale_log_entry[lane] <= queue_entry[ResponseQueue];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        response_q[lane] <= '0;
      end else if (queue_pop[ResponseQueue] && queue_valid[ResponseQueue]) begin
        response_q[lane] <= make_response(
            queue_entry[ResponseQueue],
            entry_req[IndexWidth'(queue_entry[ResponseQueue])],
            entry_line_poison[IndexWidth'(queue_entry[ResponseQueue])],
            entry_grant[IndexWidth'(queue_entry[ResponseQueue])],
            entry_stale[IndexWidth'(queue_entry[ResponseQueue])]
        );
      end
    end
  end

  // A response retires its entry one cycle after the handshake. The egress
  // ready comes through the line buffer arbitration, and this keeps it away
  // from the free list, the line CAM and the wake-up reads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_sent <= '0;
    end else begin
      response_sent <= response_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_sent_entry <= '0;
    end else begin
      response_sent_entry <= response_entry;
    end
  end

  assign rsp0.valid = response_valid_q[0];
  assign rsp0.rsp   = response_q[0];
  assign rsp1.valid = response_valid_q[1];
  assign rsp1.rsp   = response_q[1];

  assign read_fire  = read_valid_q & read_ready;
  assign write_fire = write_valid_q & write_ready;

endmodule
