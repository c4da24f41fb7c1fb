// Flat-port wrapper around the atomic unit for the cocotb testbench.
module tb_amo
  import ak_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ISSUE AND DONE
    input  logic                       issue_valid,
    output logic                       issue_ready,
    input  logic [     EntryWidth-1:0] issue_entry,
    input  logic [                1:0] issue_source,
    input  logic [   HostTagWidth-1:0] issue_tag,
    input  logic [  LineAddrWidth-1:0] issue_line,
    input  logic [LineOffsetWidth-1:0] issue_offset,
    input  logic [                3:0] issue_op,
    input  logic [                1:0] issue_size,
    input  logic                       issue_line_poison,
    input  logic                       issue_forward,
    output logic                       done_valid,
    output logic [     EntryWidth-1:0] done_entry,
    output logic                       done_wrote,
    output logic                       done_poison,

    // LINE BUFFER
    output logic                  line_rd_req_valid,
    input  logic                  line_rd_req_ready,
    output logic [EntryWidth-1:0] line_rd_req_entry,
    input  logic                  line_rd_rsp_valid,
    input  logic [ LineWidth-1:0] line_rd_rsp_data,
    output logic                  line_wr_valid,
    input  logic                  line_wr_ready,
    output logic [EntryWidth-1:0] line_wr_entry,
    output logic [ LineWidth-1:0] line_wr_data,

    // OPERAND BUFFER
    output logic                    operand_rd_req_valid,
    output logic [  EntryWidth-1:0] operand_rd_req_entry,
    input  logic [OperandWidth-1:0] operand_rd_rsp_data,

    // OLD VALUE
    output logic                    old_value_valid,
    input  logic                    old_value_ready,
    output logic [             1:0] old_value_source,
    output logic [HostTagWidth-1:0] old_value_tag,
    output logic [AmoDataWidth-1:0] old_value_data,
    output logic                    old_value_poison
);

  ak_amo_if amo ();
  ak_lbuf_rd_if line_rd ();
  ak_lbuf_wr_if line_wr ();
  ak_opbuf_rd_if operand_rd ();
  ak_amo_rsp_if old_value ();

  // ISSUE
  assign amo.issue_valid       = issue_valid;
  assign amo.issue.entry       = issue_entry;
  assign amo.issue.source      = source_e'(issue_source);
  assign amo.issue.tag         = issue_tag;
  assign amo.issue.line        = issue_line;
  assign amo.issue.offset      = issue_offset;
  assign amo.issue.op          = amo_op_e'(issue_op);
  assign amo.issue.size        = amo_size_e'(issue_size);
  assign amo.issue.line_poison = issue_line_poison;
  assign amo.issue.forward     = issue_forward;
  assign issue_ready           = amo.issue_ready;
  assign done_valid            = amo.done_valid;
  assign done_entry            = amo.done.entry;
  assign done_wrote            = amo.done.wrote;
  assign done_poison           = amo.done.poison;

  // LINE BUFFER
  assign line_rd_req_valid     = line_rd.req_valid;
  assign line_rd_req_entry     = line_rd.req_entry;
  assign line_rd.req_ready     = line_rd_req_ready;
  assign line_rd.rsp_valid     = line_rd_rsp_valid;
  assign line_rd.rsp_data      = line_rd_rsp_data;
  assign line_wr_valid         = line_wr.valid;
  assign line_wr_entry         = line_wr.entry;
  assign line_wr_data          = line_wr.data;
  assign line_wr.ready         = line_wr_ready;

  // OPERAND BUFFER
  assign operand_rd_req_valid  = operand_rd.req_valid;
  assign operand_rd_req_entry  = operand_rd.req_entry;
  assign operand_rd.rsp_data   = operand_rd_rsp_data;

  // OLD VALUE
  assign old_value_valid       = old_value.valid;
  assign old_value_source      = old_value.rsp.source;
  assign old_value_tag         = old_value.rsp.tag;
  assign old_value_data        = old_value.rsp.data;
  assign old_value_poison      = old_value.rsp.poison;
  assign old_value.ready       = old_value_ready;

  ak_amo_unit u_amo_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .amo       (amo.unit),
      .line_rd   (line_rd.client),
      .line_wr   (line_wr.client),
      .operand_rd(operand_rd.client),
      .old_value (old_value.src)
  );

endmodule
