// Lane port of the accelerator: read and write arbitration, then the slot fill.
module ak_accel_lane
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter int unsigned FILL_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // LINE READS
    input  logic      read_valid,
    output logic      read_ready,
    input  lane_req_t read_req,

    // LINE WRITES AND ATOMICS
    input  logic                      write_valid,
    output logic                      write_ready,
    input  lane_req_t                 write_req,
    input  logic      [LineWidth-1:0] write_data,

    // TRACKER ALLOCATION
    output logic                        alloc_valid,
    input  logic                        alloc_ready,
    output alloc_req_t                  alloc_req,
    input  logic       [EntryWidth-1:0] alloc_entry,
    output logic                        fill_valid,
    output logic       [EntryWidth-1:0] fill_entry,

    // SLOT WRITES
    output logic                    lbuf_valid,
    input  logic                    lbuf_ready,
    output logic [  EntryWidth-1:0] lbuf_entry,
    output logic [   LineWidth-1:0] lbuf_data,
    output logic                    opbuf_valid,
    input  logic                    opbuf_ready,
    output logic [  EntryWidth-1:0] opbuf_entry,
    output logic [OperandWidth-1:0] opbuf_data,

    output logic req_event
);

  typedef struct packed {
    logic                  operand;  // operand buffer, else line buffer
    logic [EntryWidth-1:0] entry;
    logic [LineWidth-1:0]  data;
  } fill_t;

  localparam int unsigned Read = 0;
  localparam int unsigned Write = 1;
  localparam int unsigned FillCountWidth = $clog2(FILL_DEPTH + 1);

  logic      [               1:0] request;
  logic      [               1:0] grant;
  logic                           unused_grant_index;
  logic                           fill_room;
  lane_req_t                      chosen;
  fill_t                          fill_push;
  logic                           fill_head_valid;
  fill_t                          fill_head;
  logic                           fill_written;
  logic      [FillCountWidth-1:0] unused_fill_count;
  logic                           unused_fill_full;
  logic                           unused_fill_empty;

  // ARBITRATION
  // The choice is made without the tracker's ready, because that ready looks
  // at the chosen request's opcode. Valid still goes up only while ready is
  // high, and a write only while its fill has room.
  assign request[Read]  = read_valid;
  assign request[Write] = write_valid && fill_room;

  ak_rr_arb #(
      .NUM_REQ(2)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (alloc_valid),
      .grant      (grant),
      .grant_index(unused_grant_index)
  );

  assign alloc_valid = request != '0 && alloc_ready;
  assign read_ready  = grant[Read] && alloc_ready;
  assign write_ready = grant[Write] && alloc_ready;
  assign chosen      = grant[Write] ? write_req : read_req;

  always_comb begin
    alloc_req             = '0;
    alloc_req.source      = SrcAccel;
    alloc_req.tag         = chosen.tag;
    alloc_req.op          = chosen.op;
    alloc_req.line        = chosen.line;
    alloc_req.offset      = chosen.offset;
    alloc_req.amo_op      = chosen.amo_op;
    alloc_req.amo_size    = chosen.amo_size;
    alloc_req.poison      = chosen.poison;
    alloc_req.has_data    = chosen.op == TrkWr;
    alloc_req.has_operand = chosen.op == TrkAtomic;
    alloc_req.shared      = 1'b0;
  end

  // SLOT FILL
  assign fill_push.operand = write_req.op == TrkAtomic;
  assign fill_push.entry   = alloc_entry;
  assign fill_push.data    = write_data;

  ak_fifo #(
      .WIDTH     ($bits(fill_t)),
      .DEPTH     (FILL_DEPTH),
      .OUTPUT_REG(1'b1)
  ) u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_ready),
      .push_ready(fill_room),
      .push_data (fill_push),
      .pop_valid (fill_head_valid),
      .pop_ready (fill_written),
      .pop_data  (fill_head),
      .count     (unused_fill_count),
      .full      (unused_fill_full),
      .empty     (unused_fill_empty)
  );

  assign lbuf_valid   = fill_head_valid && !fill_head.operand;
  assign lbuf_entry   = fill_head.entry;
  assign lbuf_data    = fill_head.data;
  assign opbuf_valid  = fill_head_valid && fill_head.operand;
  assign opbuf_entry  = fill_head.entry;
  assign opbuf_data   = fill_head.data[OperandWidth-1:0];
  assign fill_written = (lbuf_valid && lbuf_ready) || (opbuf_valid && opbuf_ready);

  // FILL REPORT AND EVENT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
      req_event  <= 1'b0;
    end else begin
      fill_valid <= fill_written;
      req_event  <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_entry <= '0;
    end else if (fill_written) begin
      fill_entry <= fill_head.entry;
    end
  end

endmodule
