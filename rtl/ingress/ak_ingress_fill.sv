// Post-allocation queue that writes slot data and reports the fill.
module ak_ingress_fill
  import ak_pkg::*;
  import ak_ingress_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  push_valid,
    output logic  push_ready,
    input  fill_t push,

    output logic                    lbuf_valid,
    input  logic                    lbuf_ready,
    output logic [  EntryWidth-1:0] lbuf_entry,
    output logic [   LineWidth-1:0] lbuf_data,
    output logic                    opbuf_valid,
    input  logic                    opbuf_ready,
    output logic [  EntryWidth-1:0] opbuf_entry,
    output logic [OperandWidth-1:0] opbuf_data,

    output logic                  fill_valid,
    output logic [EntryWidth-1:0] fill_entry,

    // WR_EVICT data written
    output logic    writeback_done,
    output ticket_t writeback_done_ticket
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic                   head_valid;
  logic                   head_ready;
  fill_t                  head;
  logic  [CountWidth-1:0] unused_count;
  logic                   unused_full;
  logic                   unused_empty;
  logic                   written;

  // The head is registered because its entry and kind feed the line buffer
  // arbitration, whose grants reach other units in the same cycle.
  ak_fifo #(
      .WIDTH     ($bits(fill_t)),
      .DEPTH     (DEPTH),
      .OUTPUT_REG(1'b1)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push),
      .pop_valid (head_valid),
      .pop_ready (head_ready),
      .pop_data  (head),
      .count     (unused_count),
      .full      (unused_full),
      .empty     (unused_empty)
  );

  // SLOT WRITE
  assign lbuf_valid  = head_valid && !head.operand;
  assign lbuf_entry  = head.entry;
  assign lbuf_data   = head.data;
  assign opbuf_valid = head_valid && head.operand;
  assign opbuf_entry = head.entry;
  assign opbuf_data  = head.data[OperandWidth-1:0];
  assign head_ready  = (lbuf_valid && lbuf_ready) || (opbuf_valid && opbuf_ready);
  assign written     = head_ready;

  // FILL REPORT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= written;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_entry <= '0;
    end else if (written) begin
      fill_entry <= head.report;
    end
  end

  assign writeback_done = written && head.writeback;
  assign writeback_done_ticket = head.ticket;

endmodule
