// Verdict on each message and its hand-off to the allocation queues or the error answer.
module ak_ingress_validate
  import ak_pkg::*;
  import ak_ingress_pkg::*;
#(
    parameter source_e SOURCE = SrcHost0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  decoded_t                 in_message,
    input  logic     [LineWidth-1:0] in_data,

    // ALLOCATION QUEUES
    output logic       queue_push_valid,
    output logic       queue_push_writeback,
    output lane_word_t queue_push,

    // MESSAGES THAT TAKE NO ENTRY
    output logic    release_valid,
    output logic    release_writeback,
    output ticket_t release_ticket,

    // ERROR RESPONSE AND LOG
    output logic        rsp_valid,
    input  logic        rsp_ready,
    output rsp_t        rsp,
    output logic        log_valid,
    input  logic        log_ready,
    output elog_entry_t log_entry,

    output logic message_done
);

  logic       load;
  action_e    action;
  alloc_req_t alloc;
  report_t    report;
  logic       report_needed;

  logic       report_valid_q;
  report_t    report_q;
  logic       rsp_done_q;
  logic       log_done_q;
  logic       rsp_finished;
  logic       log_finished;
  logic       leave;

  // VERDICT
  always_comb begin
    alloc.source = SOURCE;
    alloc.tag = in_message.header.tag;
    alloc.op = in_message.op;
    alloc.line = in_message.line;
    alloc.offset = in_message.header.addr[LineOffsetWidth-1:0];
    alloc.amo_op = amo_op_e'(in_message.header.amo_op);
    alloc.amo_size = amo_size_e'(in_message.header.amo_size);
    alloc.poison = in_message.header.poison;
    alloc.has_data = (in_message.op == TrkWr) || (in_message.op == TrkWrEvict);
    alloc.has_operand = in_message.op == TrkAtomic;
    alloc.shared = in_message.shared;
  end

  always_comb begin
    report.code = in_message.code;
    report.tag  = in_message.header.tag;
    report.addr = in_message.header.addr;
    if (in_message.header.reused) begin
      action = ActDrop;
      report.rsp = 1'b0;
      report.log = 1'b1;
      report.log_class = ElogTagReuse;
    end else if (in_message.code != ErrNone) begin
      action = ActError;
      report.rsp = 1'b1;
      report.log = 1'b1;
      report.log_class = in_message.log_class;
    end else begin
      action = ActAlloc;
      report.rsp = 1'b0;
      report.log = in_message.header.poison;
      report.log_class = in_message.log_class;
    end
  end

  assign report_needed = report.rsp || report.log;

  // A message waits here only while an earlier error answer or log entry is
  // still owed. The queues always have room, because ingress grants a message
  // only when its queue could take every message on its path.
  assign load = in_valid && in_ready;
  assign in_ready = !report_valid_q || leave;

  // HAND-OFF
  assign queue_push_valid = load && (action == ActAlloc);
  assign queue_push_writeback = in_message.header.writeback;
  assign queue_push.alloc = alloc;
  assign queue_push.ticket = in_message.header.ticket;
  assign queue_push.data = in_data;

  assign release_valid = load && (action != ActAlloc);
  assign release_writeback = in_message.header.writeback;
  assign release_ticket = in_message.header.ticket;

  // REPORT STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_q <= '0;
    end else if (load && report_needed) begin
      report_q <= report;
    end
  end

  assign rsp_valid = report_valid_q && report_q.rsp && !rsp_done_q;
  always_comb begin
    rsp = '0;
    rsp.source = SOURCE;
    rsp.tag = report_q.tag;
    rsp.kind = RspErr;
    rsp.code = report_q.code;
    rsp.state = GrantI;
  end

  assign log_valid = report_valid_q && report_q.log && !log_done_q;
  assign log_entry.class_id = report_q.log_class;
  assign log_entry.source = SOURCE;
  assign log_entry.tag = report_q.tag;
  assign log_entry.addr = report_q.addr;

  assign rsp_finished = !report_q.rsp || rsp_done_q || (rsp_valid && rsp_ready);
  assign log_finished = !report_q.log || log_done_q || (log_valid && log_ready);
  assign leave = report_valid_q && rsp_finished && log_finished;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
      rsp_done_q     <= 1'b0;
      log_done_q     <= 1'b0;
      message_done   <= 1'b0;
    end else begin
      if (in_ready) begin
        report_valid_q <= in_valid && report_needed;
      end
      if (leave) begin
        rsp_done_q <= 1'b0;
        log_done_q <= 1'b0;
      end else begin
        rsp_done_q <= rsp_done_q || (rsp_valid && rsp_ready);
        log_done_q <= log_done_q || (log_valid && log_ready);
      end
      message_done <= load;
    end
  end

endmodule
