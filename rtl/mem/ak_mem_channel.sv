// AXI4 master for one memory channel, single-beat 64-byte bursts.
module ak_mem_channel
  import ak_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // read by the bound checker only
    parameter int unsigned CHANNEL  = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned TRACKERS = MaxTrackers
) (
    input logic clk,
    input logic rst_n,

    // TRACKER SIDE
    ak_mem_cmd_if.channel rd_cmd,
    ak_mem_cmd_if.channel wr_cmd,
    ak_mem_cpl_if.channel cpl,

    // LINE BUFFER CLIENTS
    ak_lbuf_wr_if.client slot_wr,
    ak_lbuf_rd_if.client slot_rd,

    // AXI4 WRITE ADDRESS
    output logic [  MemIdWidth-1:0] awid,
    output logic [MemAddrWidth-1:0] awaddr,
    output logic [             7:0] awlen,
    output logic [             2:0] awsize,
    output logic [             1:0] awburst,
    output logic                    awvalid,
    input  logic                    awready,

    // AXI4 WRITE DATA
    output logic [LineWidth-1:0] wdata,
    output logic [LineBytes-1:0] wstrb,
    output logic                 wlast,
    output logic                 wuser,
    output logic                 wvalid,
    input  logic                 wready,

    // AXI4 WRITE RESPONSE
    input  logic [MemIdWidth-1:0] bid,
    input  logic [           1:0] bresp,
    input  logic                  bvalid,
    output logic                  bready,

    // AXI4 READ ADDRESS
    output logic [  MemIdWidth-1:0] arid,
    output logic [MemAddrWidth-1:0] araddr,
    output logic [             7:0] arlen,
    output logic [             2:0] arsize,
    output logic [             1:0] arburst,
    output logic                    arvalid,
    input  logic                    arready,

    // AXI4 READ DATA
    input  logic [MemIdWidth-1:0] rid,
    input  logic [ LineWidth-1:0] rdata,
    input  logic [           1:0] rresp,
    /* verilator lint_off UNUSEDSIGNAL */  // every burst is one beat, the checker watches rlast
    input  logic                  rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  ruser,
    input  logic                  rvalid,
    output logic                  rready
);

  localparam logic [2:0] BurstSize = 3'd6;  // 64 bytes
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int unsigned CommandStageDepth = 2;
  localparam int unsigned AddressDepth = 2;
  localparam int unsigned ReadDataDepth = 2;
  localparam int unsigned SlotWriteDepth = 2;
  localparam int unsigned WriteCmdDepth = 4;
  localparam int unsigned WriteDataDepth = 4;
  localparam int unsigned WriteDataCountWidth = $clog2(WriteDataDepth + 1);
  localparam int unsigned AheadWidth = EntryWidth + 1;

  typedef struct packed {
    logic [MemIdWidth-1:0]    id;
    logic [LineAddrWidth-1:0] line;
  } address_t;

  typedef struct packed {
    logic [EntryWidth-1:0]    entry;
    logic [LineAddrWidth-1:0] line;
  } read_request_t;

  typedef struct packed {
    logic [EntryWidth-1:0]    entry;
    logic [LineAddrWidth-1:0] line;
    logic                     poison;
  } write_request_t;

  typedef struct packed {
    logic [EntryWidth-1:0] entry;
    logic                  poison;
  } write_cmd_t;

  typedef struct packed {
    logic [LineWidth-1:0] data;
    logic                 poison;
  } write_beat_t;

  typedef struct packed {
    logic [EntryWidth-1:0] entry;
    logic [LineWidth-1:0]  data;
    logic                  poison;
    logic                  error;
  } slot_write_t;

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    logic [LineWidth-1:0]  data;
    logic                  poison;
    logic                  error;
  } read_beat_t;

  // The channel bit line[2] stays out of the hash because it is constant here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MemIdWidth-1:0] id_hash(input logic [LineAddrWidth-1:0] line);
    return line[8:3] ^ line[14:9] ^ line[20:15];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The FIFO occupancy outputs are left open throughout.
  /* verilator lint_off PINCONNECTEMPTY */

  // COMMAND STAGES
  // Tracker commands are registered before the ID hash and the list update,
  // because they arrive late in the cycle. A two-entry stage keeps one
  // command a cycle with a ready that comes from a flop.
  read_request_t  rd_push;
  read_request_t  rd_staged;
  logic           rd_staged_valid;
  write_request_t wr_push;
  write_request_t wr_staged;
  logic           wr_staged_valid;
  logic           wr_staged_ready;
  logic           ar_push_ready;

  assign rd_push.entry  = rd_cmd.entry;
  assign rd_push.line   = rd_cmd.line;
  assign wr_push.entry  = wr_cmd.entry;
  assign wr_push.line   = wr_cmd.line;
  assign wr_push.poison = wr_cmd.poison;

  ak_fifo #(
      .WIDTH     ($bits(read_request_t)),
      .DEPTH     (CommandStageDepth),
      .OUTPUT_REG(1'b1)
  ) u_rd_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_cmd.valid),
      .push_ready(rd_cmd.ready),
      .push_data (rd_push),
      .pop_valid (rd_staged_valid),
      .pop_ready (ar_push_ready),
      .pop_data  (rd_staged),
      .count     (),
      .full      (),
      .empty     ()
  );

  ak_fifo #(
      .WIDTH     ($bits(write_request_t)),
      .DEPTH     (CommandStageDepth),
      .OUTPUT_REG(1'b1)
  ) u_wr_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_cmd.valid),
      .push_ready(wr_cmd.ready),
      .push_data (wr_push),
      .pop_valid (wr_staged_valid),
      .pop_ready (wr_staged_ready),
      .pop_data  (wr_staged),
      .count     (),
      .full      (),
      .empty     ()
  );

  // READ ADDRESS
  address_t ar_push;
  address_t ar_head;
  logic     rd_accept;

  assign ar_push.id   = id_hash(rd_staged.line);
  assign ar_push.line = rd_staged.line;
  assign rd_accept    = rd_staged_valid && ar_push_ready;

  ak_fifo #(
      .WIDTH($bits(address_t)),
      .DEPTH(AddressDepth)
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_staged_valid),
      .push_ready(ar_push_ready),
      .push_data (ar_push),
      .pop_valid (arvalid),
      .pop_ready (arready),
      .pop_data  (ar_head),
      .count     (),
      .full      (),
      .empty     ()
  );

  assign arid    = ar_head.id;
  assign araddr  = {ar_head.line, LineOffsetWidth'(0)};
  assign arlen   = '0;
  assign arsize  = BurstSize;
  assign arburst = BurstIncr;

  // READ LISTS
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic                        read_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [EntryWidth-1:0] read_head_entry;
  logic                        read_pop;
  logic                        slot_advance;

  read_beat_t                  r_push;
  read_beat_t                  r_head;
  logic                        r_head_valid;

  ak_mem_id_lists #(
      .TRACKERS(TRACKERS)
  ) u_read_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .append_valid(rd_accept),
      .append_id   (ar_push.id),
      .append_entry(rd_staged.entry),
      .lookup_id   (r_head.id),
      .lookup_valid(read_head_valid),
      .lookup_entry(read_head_entry),
      .pop         (read_pop)
  );

  // READ DATA
  // R beats wait in a two-entry queue so that rready and the ID of the head
  // beat come from flops. The queue fills, and rready falls, while the line
  // buffer refuses the write.
  assign r_push.id     = rid;
  assign r_push.data   = rdata;
  assign r_push.poison = ruser || rresp != RespOkay;
  assign r_push.error  = rresp != RespOkay;

  ak_fifo #(
      .WIDTH     ($bits(read_beat_t)),
      .DEPTH     (ReadDataDepth),
      .OUTPUT_REG(1'b1)
  ) u_r_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rvalid),
      .push_ready(rready),
      .push_data (r_push),
      .pop_valid (r_head_valid),
      .pop_ready (slot_advance),
      .pop_data  (r_head),
      .count     (),
      .full      (),
      .empty     ()
  );

  // SLOT WRITE STAGE
  // The beat takes its entry from the list on its way into this two-entry
  // stage. Its ready comes from a flop, which keeps the line buffer
  // arbitration off the list pop and the ID lookup.
  slot_write_t slot_push;
  slot_write_t slot_head;
  logic        slot_push_ready;
  logic        slot_valid;
  logic        slot_written;

  assign slot_advance     = slot_push_ready;
  assign read_pop         = r_head_valid && slot_advance;
  assign slot_push.entry  = read_head_entry;
  assign slot_push.data   = r_head.data;
  assign slot_push.poison = r_head.poison;
  assign slot_push.error  = r_head.error;
  assign slot_written     = slot_valid && slot_wr.ready;

  ak_fifo #(
      .WIDTH($bits(slot_write_t)),
      .DEPTH(SlotWriteDepth)
  ) u_slot_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(r_head_valid),
      .push_ready(slot_push_ready),
      .push_data (slot_push),
      .pop_valid (slot_valid),
      .pop_ready (slot_wr.ready),
      .pop_data  (slot_head),
      .count     (),
      .full      (),
      .empty     ()
  );

  assign slot_wr.valid = slot_valid;
  assign slot_wr.entry = slot_head.entry;
  assign slot_wr.data  = slot_head.data;

  // READ COMPLETION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl.rd_valid <= 1'b0;
    end else begin
      cpl.rd_valid <= slot_written;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_written) begin
      cpl.rd_entry  <= slot_head.entry;
      cpl.rd_poison <= slot_head.poison;
      cpl.rd_error  <= slot_head.error;
    end
  end

  // WRITE ADDRESS AND COMMAND
  address_t   aw_push;
  address_t   aw_head;
  logic       aw_push_ready;
  write_cmd_t wcmd_push;
  write_cmd_t wcmd_head;
  logic       wcmd_push_ready;
  logic       wcmd_head_valid;
  logic       wr_accept;

  assign aw_push.id       = id_hash(wr_staged.line);
  assign aw_push.line     = wr_staged.line;
  assign wcmd_push.entry  = wr_staged.entry;
  assign wcmd_push.poison = wr_staged.poison;
  assign wr_staged_ready  = aw_push_ready && wcmd_push_ready;
  assign wr_accept        = wr_staged_valid && wr_staged_ready;

  ak_fifo #(
      .WIDTH($bits(address_t)),
      .DEPTH(AddressDepth)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_staged_valid && wcmd_push_ready),
      .push_ready(aw_push_ready),
      .push_data (aw_push),
      .pop_valid (awvalid),
      .pop_ready (awready),
      .pop_data  (aw_head),
      .count     (),
      .full      (),
      .empty     ()
  );

  ak_fifo #(
      .WIDTH($bits(write_cmd_t)),
      .DEPTH(WriteCmdDepth)
  ) u_wcmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_staged_valid && aw_push_ready),
      .push_ready(wcmd_push_ready),
      .push_data (wcmd_push),
      .pop_valid (wcmd_head_valid),
      .pop_ready (slot_rd.req_ready && slot_rd.req_valid),
      .pop_data  (wcmd_head),
      .count     (),
      .full      (),
      .empty     ()
  );

  assign awid    = aw_head.id;
  assign awaddr  = {aw_head.line, LineOffsetWidth'(0)};
  assign awlen   = '0;
  assign awsize  = BurstSize;
  assign awburst = BurstIncr;

  // WRITE LISTS
  logic                  b_valid_q;
  logic [MemIdWidth-1:0] b_id_q;
  logic                  b_error_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic                  write_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EntryWidth-1:0] write_head_entry;

  ak_mem_id_lists #(
      .TRACKERS(TRACKERS)
  ) u_write_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .append_valid(wr_accept),
      .append_id   (aw_push.id),
      .append_entry(wr_staged.entry),
      .lookup_id   (b_id_q),
      .lookup_valid(write_head_valid),
      .lookup_entry(write_head_entry),
      .pop         (b_valid_q)
  );

  // SLOT READ FOR W
  // A slot read is started only while the W queue has room for its data, so
  // the line buffer response is never refused.
  logic        [WriteDataCountWidth-1:0] w_reserved_q;
  logic                                  slot_read_accept;
  logic                                  slot_read_pending_q;
  logic                                  slot_read_poison_q;
  logic                                  w_accept;
  write_beat_t                           w_push;
  write_beat_t                           w_head;
  logic                                  w_head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic                                  w_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slot_rd.req_valid = wcmd_head_valid && w_reserved_q < WriteDataCountWidth'(WriteDataDepth);
  assign slot_rd.req_entry = wcmd_head.entry;
  assign slot_read_accept = slot_rd.req_valid && slot_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_read_pending_q <= 1'b0;
      slot_read_poison_q  <= 1'b0;
    end else begin
      slot_read_pending_q <= slot_read_accept;
      slot_read_poison_q  <= wcmd_head.poison;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_reserved_q <= '0;
    end else if (slot_read_accept != w_accept) begin
      if (slot_read_accept) begin
        w_reserved_q <= w_reserved_q + 1'b1;
      end else begin
        w_reserved_q <= w_reserved_q - 1'b1;
      end
    end
  end

  // WRITE DATA
  assign w_push.data   = slot_rd.rsp_data;
  assign w_push.poison = slot_read_poison_q;

  ak_fifo #(
      .WIDTH($bits(write_beat_t)),
      .DEPTH(WriteDataDepth)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slot_read_pending_q),
      .push_ready(w_push_ready),
      .push_data (w_push),
      .pop_valid (w_head_valid),
      .pop_ready (w_accept),
      .pop_data  (w_head),
      .count     (),
      .full      (),
      .empty     ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // W follows its own AW by at least one cycle, counted here.
  logic [AheadWidth-1:0] aw_ahead_q;
  logic                  aw_accept;

  assign aw_accept = awvalid && awready;
  assign wvalid    = w_head_valid && aw_ahead_q != '0;
  assign w_accept  = wvalid && wready;
  assign wdata     = w_head.data;
  assign wuser     = w_head.poison;
  assign wstrb     = '1;
  assign wlast     = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_ahead_q <= '0;
    end else if (aw_accept != w_accept) begin
      if (aw_accept) begin
        aw_ahead_q <= aw_ahead_q + 1'b1;
      end else begin
        aw_ahead_q <= aw_ahead_q - 1'b1;
      end
    end
  end

  // WRITE RESPONSE
  // The list lookup sits one cycle behind the B port to keep bid off the
  // list decode. bready is high from the first cycle after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready    <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      bready    <= 1'b1;
      b_valid_q <= bvalid && bready;
    end
  end

  always_ff @(posedge clk) begin
    if (bvalid && bready) begin
      b_id_q    <= bid;
      b_error_q <= bresp != RespOkay;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl.wr_valid <= 1'b0;
    end else begin
      cpl.wr_valid <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      cpl.wr_entry <= write_head_entry;
      cpl.wr_error <= b_error_q;
    end
  end

endmodule
