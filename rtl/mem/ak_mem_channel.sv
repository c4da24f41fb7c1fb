// AXI4 master for one memory channel, single-beat 64-byte bursts.
module ak_mem_channel
  import ak_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // read by the bound checker only
    parameter int unsigned CHANNEL = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned TRACKERS = MaxTrackers,
    parameter int unsigned TABLE_WRITES = 32  // table writes kept outstanding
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

    // BIAS TABLE LINES OF THIS CHANNEL
    ak_bias_mem_if.memory bias,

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
  localparam int unsigned NumIds = 2 ** MemIdWidth;
  localparam int unsigned OrderWidth = EntryWidth + 2;  // older transactions of the same ID
  localparam int unsigned TableReads = BiasFillBuffers;
  localparam int unsigned ByteWidth = 8;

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
    logic [MemIdWidth-1:0]    id;
    logic [LineAddrWidth-1:0] line;
    logic [BiasFillWidth-1:0] fill;
  } table_read_t;

  typedef struct packed {
    logic [MemIdWidth-1:0]    id;
    logic [LineAddrWidth-1:0] line;
    logic [LineBytes-1:0]     strobe;
    logic [ByteWidth-1:0]     value;
  } table_write_t;

  typedef struct packed {
    logic [EntryWidth-1:0] entry;
    logic [LineWidth-1:0]  data;
    logic                  poison;
    logic                  error;
  } slot_write_t;

  typedef struct packed {
    logic [MemIdWidth-1:0]    id;
    logic [LineWidth-1:0]     data;
    logic                     poison;      // RUSER
    logic                     error;       // SLVERR or DECERR
    logic                     table_line;
    logic [BiasFillWidth-1:0] fill;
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
  logic           ar_take_tracker;
  logic           ar_take_table;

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
      .pop_ready (ar_take_tracker),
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

  // TABLE STAGES
  table_read_t  table_rd_push;
  table_read_t  table_rd_staged;
  logic         table_rd_staged_valid;
  table_write_t table_wr_push;
  table_write_t table_wr_staged;
  logic         table_wr_staged_valid;
  logic         table_wr_staged_ready;

  assign table_rd_push.id     = id_hash(bias.rd_line);
  assign table_rd_push.line   = bias.rd_line;
  assign table_rd_push.fill   = bias.rd_id;
  assign table_wr_push.id     = id_hash(bias.wr_line);
  assign table_wr_push.line   = bias.wr_line;
  assign table_wr_push.strobe = bias.wr_strobe;
  assign table_wr_push.value  = bias.wr_byte;

  ak_fifo #(
      .WIDTH     ($bits(table_read_t)),
      .DEPTH     (CommandStageDepth),
      .OUTPUT_REG(1'b1)
  ) u_table_rd_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(bias.rd_valid),
      .push_ready(bias.rd_ready),
      .push_data (table_rd_push),
      .pop_valid (table_rd_staged_valid),
      .pop_ready (ar_take_table),
      .pop_data  (table_rd_staged),
      .count     (),
      .full      (),
      .empty     ()
  );

  ak_fifo #(
      .WIDTH     ($bits(table_write_t)),
      .DEPTH     (CommandStageDepth),
      .OUTPUT_REG(1'b1)
  ) u_table_wr_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(bias.wr_valid),
      .push_ready(bias.wr_ready),
      .push_data (table_wr_push),
      .pop_valid (table_wr_staged_valid),
      .pop_ready (table_wr_staged_ready),
      .pop_data  (table_wr_staged),
      .count     (),
      .full      (),
      .empty     ()
  );

  // READ ADDRESS
  // Tracker and table reads take turns when both wait.
  address_t ar_push;
  address_t ar_head;
  logic     ar_pick_table;
  logic     ar_table_turn_q;
  logic     rd_accept;
  logic     table_rd_accept;

  assign ar_pick_table   = table_rd_staged_valid && (!rd_staged_valid || ar_table_turn_q);
  assign ar_push.id      = ar_pick_table ? table_rd_staged.id : id_hash(rd_staged.line);
  assign ar_push.line    = ar_pick_table ? table_rd_staged.line : rd_staged.line;
  assign ar_take_tracker = ar_push_ready && !ar_pick_table;
  assign ar_take_table   = ar_push_ready && ar_pick_table;
  assign rd_accept       = rd_staged_valid && ar_take_tracker;
  assign table_rd_accept = table_rd_staged_valid && ar_take_table;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_table_turn_q <= 1'b0;
    end else if (rd_accept) begin
      ar_table_turn_q <= 1'b1;
    end else if (table_rd_accept) begin
      ar_table_turn_q <= 1'b0;
    end
  end

  ak_fifo #(
      .WIDTH($bits(address_t)),
      .DEPTH(AddressDepth)
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_staged_valid || table_rd_staged_valid),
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

  // READ ORDER
  // Beats of one ID return in issue order, so a table read owns the beat that
  // arrives once every older read of its ID has returned. The number of older
  // reads is taken at issue from a per-ID count of every read outstanding,
  // and falls with every beat of the ID. Beats are sorted as they arrive,
  // ahead of the R queue. A beat leaves the per-ID count a cycle later, which
  // keeps rid off the counters, so the count read at issue has it taken off.
  logic                                     r_fire;
  logic                                     r_table;
  logic                                     r_counted_q;
  logic [   MemIdWidth-1:0]                 r_counted_id_q;
  logic [   TableReads-1:0]                 r_table_match;
  logic [BiasFillWidth-1:0]                 r_table_fill;
  logic [       NumIds-1:0][OrderWidth-1:0] read_count_q;
  logic [   TableReads-1:0]                 table_rd_valid_q;
  logic [   TableReads-1:0][MemIdWidth-1:0] table_rd_id_q;
  logic [   TableReads-1:0][OrderWidth-1:0] table_rd_older_q;
  logic [   TableReads-1:0]                 table_rd_first_q;
  logic [   OrderWidth-1:0]                 table_rd_older;

  assign r_fire = rvalid && rready;

  always_comb begin
    r_table_fill = '0;
    for (int slot = 0; slot < TableReads; slot++) begin
      r_table_match[slot] = table_rd_valid_q[slot] && table_rd_first_q[slot] &&
          table_rd_id_q[slot] == rid;
      if (r_table_match[slot]) begin
        r_table_fill = BiasFillWidth'(slot);
      end
    end
  end

  assign r_table = r_fire && (r_table_match != '0);

  // A beat arriving in the issue cycle is taken off last, to keep rid near
  // the end of the path.
  logic [OrderWidth-1:0] table_rd_base;
  logic                  table_rd_first;

  always_comb begin
    table_rd_base = read_count_q[table_rd_staged.id];
    if (r_counted_q && r_counted_id_q == table_rd_staged.id) begin
      table_rd_base = table_rd_base - 1'b1;
    end
    if (r_fire && rid == table_rd_staged.id) begin
      table_rd_older = table_rd_base - 1'b1;
      table_rd_first = table_rd_base == OrderWidth'(1);
    end else begin
      table_rd_older = table_rd_base;
      table_rd_first = table_rd_base == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_rd_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < TableReads; slot++) begin
        if (r_table_match[slot] && r_fire) begin
          table_rd_valid_q[slot] <= 1'b0;
        end
      end
      if (table_rd_accept) begin
        table_rd_valid_q[table_rd_staged.fill] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_rd_id_q    <= '0;
      table_rd_older_q <= '0;
      table_rd_first_q <= '0;
    end else begin
      for (int slot = 0; slot < TableReads; slot++) begin
        if (r_fire && table_rd_valid_q[slot] && !table_rd_first_q[slot] &&
            table_rd_id_q[slot] == rid) begin
          table_rd_older_q[slot] <= table_rd_older_q[slot] - 1'b1;
          table_rd_first_q[slot] <= table_rd_older_q[slot] == OrderWidth'(1);
        end
      end
      if (table_rd_accept) begin
        table_rd_id_q[table_rd_staged.fill]    <= table_rd_staged.id;
        table_rd_older_q[table_rd_staged.fill] <= table_rd_older;
        table_rd_first_q[table_rd_staged.fill] <= table_rd_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_counted_q  <= 1'b0;
      read_count_q <= '0;
    end else begin
      r_counted_q <= r_fire;
      for (int id = 0; id < NumIds; id++) begin
        read_count_q[id] <= read_count_q[id] +
            OrderWidth'((rd_accept || table_rd_accept) && ar_push.id == MemIdWidth'(id)) -
            OrderWidth'(r_counted_q && r_counted_id_q == MemIdWidth'(id));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_counted_id_q <= '0;
    end else begin
      r_counted_id_q <= rid;
    end
  end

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
  logic                        r_head_pop;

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
  // buffer refuses the write. A table beat leaves the queue at once.
  assign r_push.id         = rid;
  assign r_push.data       = rdata;
  assign r_push.poison     = ruser;
  assign r_push.error      = rresp != RespOkay;
  assign r_push.table_line = r_table_match != '0;
  assign r_push.fill       = r_table_fill;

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
      .pop_ready (r_head_pop),
      .pop_data  (r_head),
      .count     (),
      .full      (),
      .empty     ()
  );

  assign r_head_pop = r_head.table_line || slot_advance;

  // TABLE READ DATA
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bias.rsp_valid <= 1'b0;
    end else begin
      bias.rsp_valid <= r_head_valid && r_head.table_line;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bias.rsp_id     <= '0;
      bias.rsp_poison <= 1'b0;
      bias.rsp_error  <= 1'b0;
    end else if (r_head_valid && r_head.table_line) begin
      bias.rsp_id     <= r_head.fill;
      bias.rsp_poison <= r_head.poison;
      bias.rsp_error  <= r_head.error;
    end
  end

  always_ff @(posedge clk) begin
    if (r_head_valid && r_head.table_line) begin
      bias.rsp_data <= r_head.data;
    end
  end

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
  assign read_pop         = r_head_valid && !r_head.table_line && slot_advance;
  assign slot_push.entry  = read_head_entry;
  assign slot_push.data   = r_head.data;
  assign slot_push.poison = r_head.poison || r_head.error;
  assign slot_push.error  = r_head.error;
  assign slot_written     = slot_valid && slot_wr.ready;

  ak_fifo #(
      .WIDTH($bits(slot_write_t)),
      .DEPTH(SlotWriteDepth)
  ) u_slot_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(r_head_valid && !r_head.table_line),
      .push_ready(slot_push_ready),
      .push_data (slot_push),
      .pop_valid (slot_valid),
      .pop_ready (slot_wr.ready),
      .pop_data  (slot_head),
      .count     (),
      .full      (),
      .empty     ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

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
    if (!rst_n) begin
      cpl.rd_entry  <= '0;
      cpl.rd_poison <= 1'b0;
      cpl.rd_error  <= 1'b0;
    end else if (slot_written) begin
      cpl.rd_entry  <= slot_head.entry;
      cpl.rd_poison <= slot_head.poison;
      cpl.rd_error  <= slot_head.error;
    end
  end

  // WRITE SIDE
  logic [MemIdWidth-1:0] wr_staged_id;

  assign wr_staged_id = id_hash(wr_staged.line);

  ak_mem_write_side #(
      .TRACKERS    (TRACKERS),
      .TABLE_WRITES(TABLE_WRITES)
  ) u_write_side (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_valid        (wr_staged_valid),
      .wr_ready        (wr_staged_ready),
      .wr_entry        (wr_staged.entry),
      .wr_line         (wr_staged.line),
      .wr_id           (wr_staged_id),
      .wr_poison       (wr_staged.poison),
      .table_valid     (table_wr_staged_valid),
      .table_ready     (table_wr_staged_ready),
      .table_id        (table_wr_staged.id),
      .table_line      (table_wr_staged.line),
      .table_strobe    (table_wr_staged.strobe),
      .table_value     (table_wr_staged.value),
      .cpl_valid       (cpl.wr_valid),
      .cpl_entry       (cpl.wr_entry),
      .cpl_error       (cpl.wr_error),
      .table_done_valid(bias.wr_done_valid),
      .table_done_error(bias.wr_done_error),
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

endmodule
