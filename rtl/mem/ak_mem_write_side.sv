// Write side of one memory channel, from the staged writes to AW, W and B.
module ak_mem_write_side
  import ak_pkg::*;
#(
    parameter  int unsigned TRACKERS     = MaxTrackers,
    parameter  int unsigned TABLE_WRITES = 32,           // table writes kept outstanding
    localparam int unsigned ByteWidth    = 8
) (
    input logic clk,
    input logic rst_n,

    // TRACKER WRITES
    input  logic                     wr_valid,
    output logic                     wr_ready,
    input  logic [   EntryWidth-1:0] wr_entry,
    input  logic [LineAddrWidth-1:0] wr_line,
    input  logic [   MemIdWidth-1:0] wr_id,
    input  logic                     wr_poison,

    // TABLE WRITES
    input  logic                     table_valid,
    output logic                     table_ready,
    input  logic [   MemIdWidth-1:0] table_id,
    input  logic [LineAddrWidth-1:0] table_line,
    input  logic [    LineBytes-1:0] table_strobe,
    input  logic [    ByteWidth-1:0] table_value,

    // COMPLETIONS
    output logic                  cpl_valid,
    output logic [EntryWidth-1:0] cpl_entry,
    output logic                  cpl_error,
    output logic                  table_done_valid,
    output logic                  table_done_error,

    // LINE BUFFER READS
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
    output logic                  bready
);

  localparam logic [2:0] BurstSize = 3'd6;  // 64 bytes
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int unsigned AddressDepth = 2;
  localparam int unsigned WriteCmdDepth = 4;
  localparam int unsigned WriteDataDepth = 4;
  localparam int unsigned WriteDataCountWidth = $clog2(WriteDataDepth + 1);
  localparam int unsigned AheadWidth = EntryWidth + 1;
  localparam int unsigned NumIds = 2 ** MemIdWidth;
  localparam int unsigned OrderWidth = EntryWidth + 2;  // older transactions of the same ID
  localparam int unsigned TableWriteWidth = $clog2(TABLE_WRITES);

  typedef struct packed {
    logic [MemIdWidth-1:0]    id;
    logic [LineAddrWidth-1:0] line;
  } address_t;

  typedef struct packed {
    logic [EntryWidth-1:0] entry;
    logic                  poison;
    logic                  table_line;
    logic [LineBytes-1:0]  strobe;
    logic [ByteWidth-1:0]  value;
  } write_cmd_t;

  typedef struct packed {
    logic [LineWidth-1:0] data;
    logic [LineBytes-1:0] strobe;
    logic                 poison;
    logic                 table_line;
  } write_beat_t;

  // The FIFO occupancy outputs are left open throughout.
  /* verilator lint_off PINCONNECTEMPTY */

  // WRITE ADDRESS AND COMMAND
  // Tracker and table writes take turns when both wait. A table write also
  // needs a free order slot.
  address_t                         aw_push;
  address_t                         aw_head;
  logic                             aw_push_ready;
  write_cmd_t                       wcmd_push;
  write_cmd_t                       wcmd_head;
  logic                             wcmd_push_ready;
  logic                             wcmd_head_valid;
  logic                             wr_accept;
  logic                             table_wr_accept;
  logic                             table_wr_can;
  logic                             aw_pick_table;
  logic                             aw_table_turn_q;
  logic                             aw_any;
  logic                             wcmd_take;
  logic       [   TABLE_WRITES-1:0] table_wr_valid_q;
  logic                             table_wr_full_q;
  logic       [TableWriteWidth-1:0] table_wr_free_slot;

  assign table_wr_can         = table_valid && !table_wr_full_q;
  assign aw_pick_table        = table_wr_can && (!wr_valid || aw_table_turn_q);
  assign aw_any               = wr_valid || table_wr_can;

  assign aw_push.id           = aw_pick_table ? table_id : wr_id;
  assign aw_push.line         = aw_pick_table ? table_line : wr_line;
  assign wcmd_push.entry      = wr_entry;
  assign wcmd_push.poison     = !aw_pick_table && wr_poison;
  assign wcmd_push.table_line = aw_pick_table;
  assign wcmd_push.strobe     = table_strobe;
  assign wcmd_push.value      = table_value;

  assign wr_ready             = aw_push_ready && wcmd_push_ready && !aw_pick_table;
  assign table_ready          = aw_push_ready && wcmd_push_ready && aw_pick_table;
  assign wr_accept            = wr_valid && wr_ready;
  assign table_wr_accept      = table_valid && table_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_table_turn_q <= 1'b0;
    end else if (wr_accept) begin
      aw_table_turn_q <= 1'b1;
    end else if (table_wr_accept) begin
      aw_table_turn_q <= 1'b0;
    end
  end

  ak_fifo #(
      .WIDTH($bits(address_t)),
      .DEPTH(AddressDepth)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_any && wcmd_push_ready),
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
      .push_valid(aw_any && aw_push_ready),
      .push_ready(wcmd_push_ready),
      .push_data (wcmd_push),
      .pop_valid (wcmd_head_valid),
      .pop_ready (wcmd_take),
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

  // WRITE ORDER
  // Write responses are sorted as they arrive, in the same way as the
  // channel sorts read beats, and leave the per-ID count a cycle later
  // (b_counted_q). A table write needs no identity, so its order slot is any
  // free one.
  logic                                    b_fire;
  logic                                    b_table;
  logic                                    b_valid_q;
  logic [  MemIdWidth-1:0]                 b_id_q;
  logic [TABLE_WRITES-1:0]                 b_table_match;
  logic [      NumIds-1:0][OrderWidth-1:0] write_count_q;
  logic                                    b_counted_q;
  logic [TABLE_WRITES-1:0][MemIdWidth-1:0] table_wr_id_q;
  logic [TABLE_WRITES-1:0][OrderWidth-1:0] table_wr_older_q;
  logic [TABLE_WRITES-1:0]                 table_wr_first_q;
  logic [  OrderWidth-1:0]                 table_wr_older;
  logic [  OrderWidth-1:0]                 table_wr_base;
  logic                                    table_wr_first;

  assign b_fire = bvalid && bready;

  always_comb begin
    for (int slot = 0; slot < TABLE_WRITES; slot++) begin
      b_table_match[slot] = table_wr_valid_q[slot] && table_wr_first_q[slot] &&
          table_wr_id_q[slot] == bid;
    end
  end

  assign b_table = b_fire && (b_table_match != '0);

  always_comb begin
    table_wr_free_slot = '0;
    for (int slot = TABLE_WRITES - 1; slot >= 0; slot--) begin
      if (!table_wr_valid_q[slot]) begin
        table_wr_free_slot = TableWriteWidth'(slot);
      end
    end
  end

  always_comb begin
    table_wr_base = write_count_q[table_id];
    if (b_counted_q && b_id_q == table_id) begin
      table_wr_base = table_wr_base - 1'b1;
    end
    if (b_fire && bid == table_id) begin
      table_wr_older = table_wr_base - 1'b1;
      table_wr_first = table_wr_base == OrderWidth'(1);
    end else begin
      table_wr_older = table_wr_base;
      table_wr_first = table_wr_base == '0;
    end
  end

  // The slots-full flag is kept in a flop so that the AND of every slot stays
  // off the write arbitration and the list append behind it.
  logic [TABLE_WRITES-1:0] table_wr_valid_next;

  always_comb begin
    table_wr_valid_next = table_wr_valid_q;
    for (int slot = 0; slot < TABLE_WRITES; slot++) begin
      if (b_table_match[slot] && b_fire) begin
        table_wr_valid_next[slot] = 1'b0;
      end
    end
    if (table_wr_accept) begin
      table_wr_valid_next[table_wr_free_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_wr_valid_q <= '0;
      table_wr_full_q  <= 1'b0;
    end else begin
      table_wr_valid_q <= table_wr_valid_next;
      table_wr_full_q  <= table_wr_valid_next == '1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_wr_id_q    <= '0;
      table_wr_older_q <= '0;
      table_wr_first_q <= '0;
    end else begin
      for (int slot = 0; slot < TABLE_WRITES; slot++) begin
        if (b_fire && table_wr_valid_q[slot] && !table_wr_first_q[slot] &&
            table_wr_id_q[slot] == bid) begin
          table_wr_older_q[slot] <= table_wr_older_q[slot] - 1'b1;
          table_wr_first_q[slot] <= table_wr_older_q[slot] == OrderWidth'(1);
        end
      end
      if (table_wr_accept) begin
        table_wr_id_q[table_wr_free_slot]    <= table_id;
        table_wr_older_q[table_wr_free_slot] <= table_wr_older;
        table_wr_first_q[table_wr_free_slot] <= table_wr_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_counted_q   <= 1'b0;
      write_count_q <= '0;
    end else begin
      b_counted_q <= b_fire;
      for (int id = 0; id < NumIds; id++) begin
        write_count_q[id] <= write_count_q[id] +
            OrderWidth'((wr_accept || table_wr_accept) && aw_push.id == MemIdWidth'(id)) -
            OrderWidth'(b_counted_q && b_id_q == MemIdWidth'(id));
      end
    end
  end

  // WRITE LISTS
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
      .append_entry(wr_entry),
      .lookup_id   (b_id_q),
      .lookup_valid(write_head_valid),
      .lookup_entry(write_head_entry),
      .pop         (b_valid_q)
  );

  // SLOT READ FOR W
  // A slot read is started only while the W queue has room for its data, so
  // the line buffer response is never refused. A table write needs no slot
  // read and takes the same one-cycle step to the W queue.
  logic        [WriteDataCountWidth-1:0] w_reserved_q;
  logic                                  w_room;
  logic                                  slot_read_accept;
  logic                                  table_data_accept;
  logic                                  slot_read_pending_q;
  logic                                  slot_read_poison_q;
  logic                                  table_data_pending_q;
  logic        [          LineBytes-1:0] table_strobe_q;
  logic        [          ByteWidth-1:0] table_value_q;
  logic                                  w_accept;
  write_beat_t                           w_push;
  write_beat_t                           w_head;
  logic                                  w_head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic                                  w_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w_room = w_reserved_q < WriteDataCountWidth'(WriteDataDepth);
  assign slot_rd.req_valid = wcmd_head_valid && !wcmd_head.table_line && w_room;
  assign slot_rd.req_entry = wcmd_head.entry;
  assign slot_read_accept = slot_rd.req_valid && slot_rd.req_ready;
  assign table_data_accept = wcmd_head_valid && wcmd_head.table_line && w_room;
  assign wcmd_take = slot_read_accept || table_data_accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_read_pending_q  <= 1'b0;
      table_data_pending_q <= 1'b0;
      slot_read_poison_q   <= 1'b0;
    end else begin
      slot_read_pending_q  <= slot_read_accept;
      table_data_pending_q <= table_data_accept;
      slot_read_poison_q   <= wcmd_head.poison;
    end
  end

  always_ff @(posedge clk) begin
    if (table_data_accept) begin
      table_strobe_q <= wcmd_head.strobe;
      table_value_q  <= wcmd_head.value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_reserved_q <= '0;
    end else if (wcmd_take != w_accept) begin
      if (wcmd_take) begin
        w_reserved_q <= w_reserved_q + 1'b1;
      end else begin
        w_reserved_q <= w_reserved_q - 1'b1;
      end
    end
  end

  // WRITE DATA
  assign w_push.data       = table_data_pending_q ? {LineBytes{table_value_q}} : slot_rd.rsp_data;
  assign w_push.strobe     = table_data_pending_q ? table_strobe_q : '1;
  assign w_push.poison     = !table_data_pending_q && slot_read_poison_q;
  assign w_push.table_line = table_data_pending_q;

  ak_fifo #(
      .WIDTH($bits(write_beat_t)),
      .DEPTH(WriteDataDepth)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slot_read_pending_q || table_data_pending_q),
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
  assign wstrb     = w_head.strobe;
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
      b_valid_q <= b_fire && !b_table;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_id_q    <= '0;
      b_error_q <= 1'b0;
    end else if (b_fire) begin
      b_id_q    <= bid;
      b_error_q <= bresp != RespOkay;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
    end else begin
      cpl_valid <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_entry <= '0;
      cpl_error <= 1'b0;
    end else if (b_valid_q) begin
      cpl_entry <= write_head_entry;
      cpl_error <= b_error_q;
    end
  end

  // TABLE WRITE RESPONSE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_done_valid <= 1'b0;
    end else begin
      table_done_valid <= b_table;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_done_error <= 1'b0;
    end else if (b_table) begin
      table_done_error <= bresp != RespOkay;
    end
  end

endmodule
