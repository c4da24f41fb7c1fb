// Bound on the AW bursts of one memory write side that are ahead of their W beat.
module ak_mem_ahead_formal
  import ak_pkg::*;
#(
    parameter int unsigned AHEAD_LIMIT = 10
) (
    input logic clk,
    input logic rst_n,

    input logic                     wr_valid,
    input logic [   EntryWidth-1:0] wr_entry,
    input logic [LineAddrWidth-1:0] wr_line,
    input logic [   MemIdWidth-1:0] wr_id,
    input logic                     wr_poison,
    input logic                     table_valid,
    input logic [   MemIdWidth-1:0] table_id,
    input logic [LineAddrWidth-1:0] table_line,
    input logic [    LineBytes-1:0] table_strobe,
    input logic [              7:0] table_value,
    input logic                     slot_ready,
    input logic [    LineWidth-1:0] slot_data,
    input logic                     awready,
    input logic                     wready,
    input logic [   MemIdWidth-1:0] bid,
    input logic [              1:0] bresp,
    input logic                     bvalid
);

  localparam int unsigned CountWidth = EntryWidth + 4;

  // LINE BUFFER
  // Read data comes exactly one cycle after an accepted request.
  ak_lbuf_rd_if slot_rd ();
  logic slot_answer_q;

  assign slot_rd.req_ready = slot_ready;
  assign slot_rd.rsp_valid = slot_answer_q;
  assign slot_rd.rsp_data  = slot_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_answer_q <= 1'b0;
    end else begin
      slot_answer_q <= slot_rd.req_valid && slot_rd.req_ready;
    end
  end

  // DESIGN
  logic                    wr_ready;
  logic                    table_ready;
  logic                    cpl_valid;
  logic [  EntryWidth-1:0] cpl_entry;
  logic                    cpl_error;
  logic                    table_done_valid;
  logic                    table_done_error;
  logic [  MemIdWidth-1:0] awid;
  logic [MemAddrWidth-1:0] awaddr;
  logic [             7:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic                    awvalid;
  logic [   LineWidth-1:0] wdata;
  logic [   LineBytes-1:0] wstrb;
  logic                    wlast;
  logic                    wuser;
  logic                    wvalid;
  logic                    bready;

  ak_mem_write_side u_write_side (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_entry        (wr_entry),
      .wr_line         (wr_line),
      .wr_id           (wr_id),
      .wr_poison       (wr_poison),
      .table_valid     (table_valid),
      .table_ready     (table_ready),
      .table_id        (table_id),
      .table_line      (table_line),
      .table_strobe    (table_strobe),
      .table_value     (table_value),
      .cpl_valid       (cpl_valid),
      .cpl_entry       (cpl_entry),
      .cpl_error       (cpl_error),
      .table_done_valid(table_done_valid),
      .table_done_error(table_done_error),
      .slot_rd         (slot_rd),
      .awid            (awid),
      .awaddr          (awaddr),
      .awlen           (awlen),
      .awsize          (awsize),
      .awburst         (awburst),
      .awvalid         (awvalid),
      .awready         (awready),
      .wdata           (wdata),
      .wstrb           (wstrb),
      .wlast           (wlast),
      .wuser           (wuser),
      .wvalid          (wvalid),
      .wready          (wready),
      .bid             (bid),
      .bresp           (bresp),
      .bvalid          (bvalid),
      .bready          (bready)
  );

  // AHEAD COUNT AT THE PORTS
  // Every burst is one beat, so AW handshakes less W handshakes is the
  // design's own count. The count is wider than the design's, so a wrap
  // of the design's counter cannot hide here.
  logic [CountWidth-1:0] ahead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= ahead_q + CountWidth'(awvalid && awready) - CountWidth'(wvalid && wready);
    end
  end

  // DESIGN STATE
  // The invariants read the design's counters by hierarchical reference. The
  // AW and write command queues are pushed in the same cycle, and every W
  // slot that is reserved is a beat on its way to the W queue or in it.
  logic [CountWidth-1:0] aw_queued;
  logic [CountWidth-1:0] aw_ahead;
  logic [CountWidth-1:0] wcmd_queued;
  logic [CountWidth-1:0] w_reserved;
  logic [CountWidth-1:0] w_queued;
  logic                  slot_pending;
  logic                  table_pending;

  assign aw_queued     = CountWidth'(u_write_side.u_aw_fifo.count);
  assign aw_ahead      = CountWidth'(u_write_side.aw_ahead_q);
  assign wcmd_queued   = CountWidth'(u_write_side.u_wcmd_fifo.count);
  assign w_reserved    = CountWidth'(u_write_side.w_reserved_q);
  assign w_queued      = CountWidth'(u_write_side.u_w_fifo.count);
  assign slot_pending  = u_write_side.slot_read_pending_q;
  assign table_pending = u_write_side.table_data_pending_q;

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);

      aw_ahead_bounded :
      assert (ahead_q <= CountWidth'(AHEAD_LIMIT) &&
              (!(wvalid && wready) || ahead_q != '0 || (awvalid && awready)));

      // INDUCTION INVARIANTS
      ahead_matches_design :
      assert (ahead_q == aw_ahead);

      queues_within_depth :
      assert (aw_queued <= CountWidth'(u_write_side.u_aw_fifo.DEPTH) &&
              wcmd_queued <= CountWidth'(u_write_side.u_wcmd_fifo.DEPTH) &&
              w_queued <= CountWidth'(u_write_side.u_w_fifo.DEPTH) &&
              w_reserved <= CountWidth'(u_write_side.u_w_fifo.DEPTH));

      commands_balance :
      assert (aw_queued + aw_ahead == wcmd_queued + w_reserved);

      reserved_balance :
      assert (!(slot_pending && table_pending) &&
              w_queued + CountWidth'(slot_pending) + CountWidth'(table_pending) == w_reserved);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{wr_ready, table_ready, cpl_valid, cpl_entry, cpl_error,
                            table_done_valid, table_done_error, awid, awaddr, awlen, awsize,
                            awburst, wdata, wstrb, wlast, wuser, bready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
