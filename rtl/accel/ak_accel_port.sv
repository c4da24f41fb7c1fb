// Accelerator AXI5 slave port, lane 1 of the 1H build.
module ak_accel_port
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter int unsigned READ_BURSTS  = 256,
    parameter int unsigned READ_BEATS   = 256,
    parameter int unsigned WRITE_BURSTS = 256
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,  // the port reads the enable, its containment bit and the bias table
    /* verilator lint_on UNUSEDSIGNAL */
    input logic init_done,

    // WRITE ADDRESS
    input  logic [  AccIdWidth-1:0] awid,
    input  logic [AccAddrWidth-1:0] awaddr,
    input  logic [  AxLenWidth-1:0] awlen,
    input  logic [ AxSizeWidth-1:0] awsize,
    input  logic [AxBurstWidth-1:0] awburst,
    input  logic [   AtopWidth-1:0] awatop,
    input  logic                    awvalid,
    output logic                    awready,

    // WRITE DATA
    input  logic [     LineWidth-1:0] wdata,
    input  logic [     LineBytes-1:0] wstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      wlast,    // beats are counted from AWLEN
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [AccPoisonWidth-1:0] wpoison,
    input  logic                      wvalid,
    output logic                      wready,

    // WRITE RESPONSE
    output logic [AccIdWidth-1:0] bid,
    output logic [ RespWidth-1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,

    // READ ADDRESS
    input  logic [  AccIdWidth-1:0] arid,
    input  logic [AccAddrWidth-1:0] araddr,
    input  logic [  AxLenWidth-1:0] arlen,
    input  logic [ AxSizeWidth-1:0] arsize,
    input  logic [AxBurstWidth-1:0] arburst,
    input  logic                    arvalid,
    output logic                    arready,

    // READ DATA
    output logic [    AccIdWidth-1:0] rid,
    output logic [     LineWidth-1:0] rdata,
    output logic [     RespWidth-1:0] rresp,
    output logic                      rlast,
    output logic [AccPoisonWidth-1:0] rpoison,
    output logic                      rvalid,
    input  logic                      rready,

    // LANE
    ak_alloc_if.lane      alloc,
    ak_lbuf_wr_if.client  lbuf_wr,
    ak_opbuf_wr_if.client opbuf_wr,
    ak_rsp_if.dst         trk_rsp,
    ak_lbuf_rd_if.client  lbuf_rd,
    ak_amo_rsp_if.dst     amo_rsp,
    ak_elog_if.src        elog,

    output logic req_event
);

  localparam int unsigned ReadWidth = $clog2(READ_BURSTS);
  localparam int unsigned SlotWidth = $clog2(READ_BEATS);
  localparam int unsigned WriteWidth = $clog2(WRITE_BURSTS);

  // Lines held by reads and atomics, which may pass READ_BEATS by the
  // reservations of reads not yet split
  localparam int unsigned LineCountWidth = SlotWidth + 2;
  localparam int unsigned WriteCountWidth = WriteWidth + 1;

  // Beats owed by accepted write bursts, at most every burst in flight
  // between AW and the data stage times 256
  localparam int unsigned OwedWidth = 14;

  // Log sources
  localparam int unsigned LogRead = 0;
  localparam int unsigned LogAddr = 1;
  localparam int unsigned LogData = 2;
  localparam int unsigned NumLogs = 3;

  if (READ_BURSTS > (1 << IndexLimitWidth) || READ_BEATS > (1 << IndexLimitWidth) ||
      WRITE_BURSTS > (1 << IndexLimitWidth)) begin : g_bad_size
    $error("ak_accel_port: a reorder index must fit the tag below its direction bit");
  end

  logic                              open_q;
  logic        [      OwedWidth-1:0] owed_q;
  logic        [ LineCountWidth-1:0] read_lines_q;
  logic        [WriteCountWidth-1:0] write_bursts_q;
  logic                              ar_fits;
  logic                              aw_fits;
  logic                              ar_taken;
  logic                              atomic_slot_taken;
  logic                              read_line_sent;

  // INPUT QUEUES
  axi_resp_e                         ar_resp;
  logic                              aw_room;
  logic                              aw_head_valid;
  logic                              aw_head_ready;
  write_word_t                       aw_head;
  logic                              w_room;
  logic                              w_head_valid;
  logic                              w_head_ready;
  w_beat_t                           w_head;
  logic                              ar_room;
  logic                              ar_head_valid;
  logic                              ar_head_ready;
  read_word_t                        ar_head;

  // READ SIDE
  logic                              read_order_valid;
  logic                              read_order_ready;
  logic        [     AccIdWidth-1:0] read_order_id;
  logic        [ BeatCountWidth-1:0] read_order_count;
  logic        [      ReadWidth-1:0] read_order_entry;
  logic                              read_complete_valid;
  logic        [      ReadWidth-1:0] read_complete_burst;
  logic                              read_send_valid;
  logic                              read_send_ready;
  logic        [      ReadWidth-1:0] read_send_entry;
  logic        [     AccIdWidth-1:0] read_send_id;

  logic                              slot_valid;
  logic                              slot_ready;
  logic        [      SlotWidth-1:0] slot;
  logic                              burst_write;
  logic        [      ReadWidth-1:0] burst_entry;
  logic        [     AxLenWidth-1:0] burst_len;
  axi_resp_e                         burst_resp;
  logic                              beat_write;
  logic        [      SlotWidth-1:0] beat_slot;
  logic        [      ReadWidth-1:0] beat_burst;
  logic                              beat_first;
  logic        [      SlotWidth-1:0] beat_previous;

  logic                              atomic_read_valid;
  logic                              atomic_read_ready;
  logic        [     AccIdWidth-1:0] atomic_read_id;
  axi_resp_e                         atomic_read_resp;
  logic        [     AxLenWidth-1:0] atomic_read_len;
  logic        [      ReadWidth-1:0] atomic_read_burst;
  logic        [      SlotWidth-1:0] atomic_read_slot;

  logic                              lane_read_valid;
  logic                              lane_read_ready;
  lane_req_t                         lane_read_req;
  logic                              read_local_valid;
  logic                              read_local_ready;
  logic        [      ReadWidth-1:0] read_local_burst;

  // WRITE SIDE
  logic                              write_order_valid;
  logic                              write_order_ready;
  logic        [     AccIdWidth-1:0] write_order_id;
  logic        [ BeatCountWidth-1:0] write_order_count;
  logic        [     WriteWidth-1:0] write_order_entry;
  logic                              write_complete_valid;
  logic        [     WriteWidth-1:0] write_complete_entry;
  axi_resp_e                         write_complete_resp;
  logic                              write_send_valid;
  logic                              write_send_ready;
  logic        [     WriteWidth-1:0] write_send_entry;
  logic        [     AccIdWidth-1:0] write_send_id;

  logic                              record_write;
  logic        [     WriteWidth-1:0] record_entry;
  axi_resp_e                         record_resp;
  logic                              record_returns_data;
  logic        [      ReadWidth-1:0] record_read_burst;
  logic        [      SlotWidth-1:0] record_read_slot;
  logic        [LineOffsetWidth-1:0] record_offset;

  logic                              info_valid;
  logic                              info_ready;
  logic        [     WriteWidth-1:0] info_entry;
  write_kind_e                       info_kind;
  axi_resp_e                         info_resp;
  logic        [     AxLenWidth-1:0] info_len;
  ax_t                               info_ax;
  atomic_t                           info_atomic;

  logic                              lane_write_valid;
  logic                              lane_write_ready;
  lane_req_t                         lane_write_req;
  logic        [      LineWidth-1:0] lane_write_data;
  logic                              write_local_valid;
  logic                              write_local_ready;
  logic        [     WriteWidth-1:0] write_local_entry;
  axi_resp_e                         write_local_resp;
  logic                              write_local_atomic;

  // LANDING
  logic                              data_write;
  logic        [      SlotWidth-1:0] data_slot;
  logic        [      LineWidth-1:0] land_data;
  logic                              beat_land;
  logic        [      SlotWidth-1:0] beat_land_slot;
  logic                              beat_land_poison;
  axi_resp_e                         beat_land_resp;
  logic                              unused_lbuf_rsp_valid;
  logic                              unused_writeback_route;

  // ERROR LOG
  logic        [        NumLogs-1:0] log_valid;
  logic        [        NumLogs-1:0] log_ready;
  elog_entry_t [        NumLogs-1:0] log_entry;
  logic        [        NumLogs-1:0] log_grant;
  logic        [$clog2(NumLogs)-1:0] unused_log_grant_index;
  elog_entry_t                       log_chosen;
  logic                              elog_valid_q;
  logic                              elog_load;

  // OPENING
  // Address channels follow INIT_DONE and ENABLE. Write data is taken for
  // accepted bursts only, so it follows them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= init_done && cfg.enable;
    end
  end

  assign awready = open_q && aw_room && aw_fits;
  assign arready = open_q && ar_room && ar_fits;
  assign wready = (owed_q != '0) && w_room;

  // HELD TRANSFERS
  // A read holds its lines from its handshake until each beat leaves on R,
  // and a write its burst until B, so the limits hold at the channels and not
  // only in the tables behind the queues. A burst longer than a page is
  // refused and holds no line, so it is never kept waiting for lines. ARLEN
  // is only looked at with ARVALID, because it may be unknown without it.
  assign ar_taken = arvalid && arready;
  assign atomic_slot_taken = atomic_read_valid && atomic_read_ready &&
      (atomic_read_resp == RespOkay);
  assign ar_fits = !arvalid || (arlen >= AxLenWidth'(MaxBeats)) ||
      (LineCountWidth'(arlen) + read_lines_q < LineCountWidth'(READ_BEATS));
  assign aw_fits = write_bursts_q < WriteCountWidth'(WRITE_BURSTS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_lines_q <= '0;
    end else begin
      read_lines_q <= read_lines_q +
          ((ar_taken && (ar_resp == RespOkay)) ? LineCountWidth'(arlen) + 1'b1 : '0) +
          LineCountWidth'(atomic_slot_taken) - LineCountWidth'(read_line_sent);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_bursts_q <= '0;
    end else begin
      write_bursts_q <= write_bursts_q + WriteCountWidth'(awvalid && awready) -
          WriteCountWidth'(bvalid && bready);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + ((awvalid && awready) ? OwedWidth'(awlen) + 1'b1 : '0) -
          OwedWidth'(wvalid && wready);
    end
  end

  // ADDRESS CHECKS AND INPUT QUEUES
  ak_accel_input u_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .awid         (awid),
      .awaddr       (awaddr),
      .awlen        (awlen),
      .awsize       (awsize),
      .awburst      (awburst),
      .awatop       (awatop),
      .aw_push      (awvalid && awready),
      .aw_room      (aw_room),
      .wdata        (wdata),
      .wstrb        (wstrb),
      .wpoison      (wpoison),
      .w_push       (wvalid && wready),
      .w_room       (w_room),
      .arid         (arid),
      .araddr       (araddr),
      .arlen        (arlen),
      .arsize       (arsize),
      .arburst      (arburst),
      .ar_push      (arvalid && arready),
      .ar_room      (ar_room),
      .ar_resp      (ar_resp),
      .aw_head_valid(aw_head_valid),
      .aw_head_ready(aw_head_ready),
      .aw_head      (aw_head),
      .w_head_valid (w_head_valid),
      .w_head_ready (w_head_ready),
      .w_head       (w_head),
      .ar_head_valid(ar_head_valid),
      .ar_head_ready(ar_head_ready),
      .ar_head      (ar_head)
  );

  // READ SPLIT
  ak_accel_read_split #(
      .READ_BURSTS(READ_BURSTS),
      .READ_BEATS (READ_BEATS)
  ) u_read_split (
      .clk          (clk),
      .rst_n        (rst_n),
      .ar_valid     (ar_head_valid),
      .ar_ready     (ar_head_ready),
      .ar           (ar_head.ax),
      .verdict      (ar_head.verdict),
      .atomic_valid (atomic_read_valid),
      .atomic_ready (atomic_read_ready),
      .atomic_id    (atomic_read_id),
      .atomic_resp  (atomic_read_resp),
      .atomic_len   (atomic_read_len),
      .atomic_burst (atomic_read_burst),
      .atomic_slot  (atomic_read_slot),
      .order_valid  (read_order_valid),
      .order_ready  (read_order_ready),
      .order_id     (read_order_id),
      .order_count  (read_order_count),
      .order_entry  (read_order_entry),
      .slot_valid   (slot_valid),
      .slot_ready   (slot_ready),
      .slot         (slot),
      .burst_write  (burst_write),
      .burst_entry  (burst_entry),
      .burst_len    (burst_len),
      .burst_resp   (burst_resp),
      .beat_write   (beat_write),
      .beat_slot    (beat_slot),
      .beat_burst   (beat_burst),
      .beat_first   (beat_first),
      .beat_previous(beat_previous),
      .lane_valid   (lane_read_valid),
      .lane_ready   (lane_read_ready),
      .lane_req     (lane_read_req),
      .local_valid  (read_local_valid),
      .local_ready  (read_local_ready),
      .local_burst  (read_local_burst),
      .log_valid    (log_valid[LogRead]),
      .log_ready    (log_ready[LogRead]),
      .log_entry    (log_entry[LogRead])
  );

  ak_accel_order #(
      .ENTRIES(READ_BURSTS)
  ) u_read_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (read_order_valid),
      .alloc_ready   (read_order_ready),
      .alloc_id      (read_order_id),
      .alloc_count   (read_order_count),
      .alloc_entry   (read_order_entry),
      .complete_valid(read_complete_valid),
      .complete_entry(read_complete_burst),
      .send_valid    (read_send_valid),
      .send_ready    (read_send_ready),
      .send_entry    (read_send_entry),
      .send_id       (read_send_id)
  );

  // WRITE ADDRESS AND DATA
  ak_accel_write_addr #(
      .WRITE_BURSTS(WRITE_BURSTS),
      .READ_BURSTS (READ_BURSTS),
      .READ_BEATS  (READ_BEATS)
  ) u_write_addr (
      .clk                (clk),
      .rst_n              (rst_n),
      .aw_valid           (aw_head_valid),
      .aw_ready           (aw_head_ready),
      .aw                 (aw_head.ax),
      .verdict            (aw_head.verdict),
      .atomic             (aw_head.atomic),
      .order_valid        (write_order_valid),
      .order_ready        (write_order_ready),
      .order_id           (write_order_id),
      .order_count        (write_order_count),
      .order_entry        (write_order_entry),
      .read_valid         (atomic_read_valid),
      .read_ready         (atomic_read_ready),
      .read_id            (atomic_read_id),
      .read_resp          (atomic_read_resp),
      .read_len           (atomic_read_len),
      .read_burst         (atomic_read_burst),
      .read_slot          (atomic_read_slot),
      .record_write       (record_write),
      .record_entry       (record_entry),
      .record_resp        (record_resp),
      .record_returns_data(record_returns_data),
      .record_read_burst  (record_read_burst),
      .record_read_slot   (record_read_slot),
      .record_offset      (record_offset),
      .info_valid         (info_valid),
      .info_ready         (info_ready),
      .info_entry         (info_entry),
      .info_kind          (info_kind),
      .info_resp          (info_resp),
      .info_len           (info_len),
      .info_ax            (info_ax),
      .info_atomic        (info_atomic),
      .log_valid          (log_valid[LogAddr]),
      .log_ready          (log_ready[LogAddr]),
      .log_entry          (log_entry[LogAddr])
  );

  ak_accel_write_data #(
      .WRITE_BURSTS(WRITE_BURSTS)
  ) u_write_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .info_valid  (info_valid),
      .info_ready  (info_ready),
      .info_entry  (info_entry),
      .info_kind   (info_kind),
      .info_resp   (info_resp),
      .info_len    (info_len),
      .info_ax     (info_ax),
      .info_atomic (info_atomic),
      .w_valid     (w_head_valid),
      .w_ready     (w_head_ready),
      .w           (w_head),
      .lane_valid  (lane_write_valid),
      .lane_ready  (lane_write_ready),
      .lane_req    (lane_write_req),
      .lane_data   (lane_write_data),
      .local_valid (write_local_valid),
      .local_ready (write_local_ready),
      .local_entry (write_local_entry),
      .local_resp  (write_local_resp),
      .local_atomic(write_local_atomic),
      .log_valid   (log_valid[LogData]),
      .log_ready   (log_ready[LogData]),
      .log_entry   (log_entry[LogData])
  );

  ak_accel_order #(
      .ENTRIES(WRITE_BURSTS)
  ) u_write_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (write_order_valid),
      .alloc_ready   (write_order_ready),
      .alloc_id      (write_order_id),
      .alloc_count   (write_order_count),
      .alloc_entry   (write_order_entry),
      .complete_valid(write_complete_valid),
      .complete_entry(write_complete_entry),
      .send_valid    (write_send_valid),
      .send_ready    (write_send_ready),
      .send_entry    (write_send_entry),
      .send_id       (write_send_id)
  );

  // LANE
  ak_accel_lane u_lane (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_valid (lane_read_valid),
      .read_ready (lane_read_ready),
      .read_req   (lane_read_req),
      .write_valid(lane_write_valid),
      .write_ready(lane_write_ready),
      .write_req  (lane_write_req),
      .write_data (lane_write_data),
      .alloc_valid(alloc.valid),
      .alloc_ready(alloc.ready),
      .alloc_req  (alloc.req),
      .alloc_entry(alloc.entry),
      .fill_valid (alloc.fill_valid),
      .fill_entry (alloc.fill_entry),
      .lbuf_valid (lbuf_wr.valid),
      .lbuf_ready (lbuf_wr.ready),
      .lbuf_entry (lbuf_wr.entry),
      .lbuf_data  (lbuf_wr.data),
      .opbuf_valid(opbuf_wr.valid),
      .opbuf_ready(opbuf_wr.ready),
      .opbuf_entry(opbuf_wr.entry),
      .opbuf_data (opbuf_wr.data),
      .req_event  (req_event)
  );

  // RESPONSE INTAKE
  ak_accel_intake #(
      .READ_BURSTS (READ_BURSTS),
      .READ_BEATS  (READ_BEATS),
      .WRITE_BURSTS(WRITE_BURSTS)
  ) u_intake (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_valid           (trk_rsp.valid),
      .trk_ready           (trk_rsp.ready),
      .trk_rsp             (trk_rsp.rsp),
      .amo_valid           (amo_rsp.valid),
      .amo_ready           (amo_rsp.ready),
      .amo_rsp             (amo_rsp.rsp),
      .lbuf_req_valid      (lbuf_rd.req_valid),
      .lbuf_req_ready      (lbuf_rd.req_ready),
      .lbuf_req_entry      (lbuf_rd.req_entry),
      .lbuf_rsp_data       (lbuf_rd.rsp_data),
      .read_local_valid    (read_local_valid),
      .read_local_ready    (read_local_ready),
      .read_local_burst    (read_local_burst),
      .write_local_valid   (write_local_valid),
      .write_local_ready   (write_local_ready),
      .write_local_entry   (write_local_entry),
      .write_local_resp    (write_local_resp),
      .write_local_atomic  (write_local_atomic),
      .beat_write          (beat_write),
      .beat_slot           (beat_slot),
      .beat_burst          (beat_burst),
      .record_write        (record_write),
      .record_entry        (record_entry),
      .record_returns_data (record_returns_data),
      .record_read_burst   (record_read_burst),
      .record_read_slot    (record_read_slot),
      .record_offset       (record_offset),
      .data_write          (data_write),
      .data_slot           (data_slot),
      .data                (land_data),
      .beat_land           (beat_land),
      .beat_land_slot      (beat_land_slot),
      .beat_land_poison    (beat_land_poison),
      .beat_land_resp      (beat_land_resp),
      .read_complete_valid (read_complete_valid),
      .read_complete_burst (read_complete_burst),
      .write_complete_valid(write_complete_valid),
      .write_complete_entry(write_complete_entry),
      .write_complete_resp (write_complete_resp)
  );

  // The accelerator never writes back, so the writeback ready and routes
  // stay unread.
  assign unused_lbuf_rsp_valid = lbuf_rd.rsp_valid;
  assign unused_writeback_route = ^{alloc.ready_writeback, alloc.route_valid, alloc.route_entry,
                                    alloc.route_slot};

  // RETURN CHANNELS
  ak_accel_read_return #(
      .READ_BURSTS(READ_BURSTS),
      .READ_BEATS (READ_BEATS)
  ) u_read_return (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_valid      (slot_valid),
      .slot_ready      (slot_ready),
      .slot            (slot),
      .burst_write     (burst_write),
      .burst_entry     (burst_entry),
      .burst_len       (burst_len),
      .burst_resp      (burst_resp),
      .beat_write      (beat_write),
      .beat_slot       (beat_slot),
      .beat_first      (beat_first),
      .beat_previous   (beat_previous),
      .beat_burst      (beat_burst),
      .data_write      (data_write),
      .data_slot       (data_slot),
      .data            (land_data),
      .beat_land       (beat_land),
      .beat_land_slot  (beat_land_slot),
      .beat_land_poison(beat_land_poison),
      .beat_land_resp  (beat_land_resp),
      .send_valid      (read_send_valid),
      .send_ready      (read_send_ready),
      .send_entry      (read_send_entry),
      .send_id         (read_send_id),
      .rvalid          (rvalid),
      .rready          (rready),
      .rid             (rid),
      .rdata           (rdata),
      .rresp           (rresp),
      .rlast           (rlast),
      .rpoison         (rpoison),
      .line_sent       (read_line_sent)
  );

  ak_accel_write_return #(
      .WRITE_BURSTS(WRITE_BURSTS)
  ) u_write_return (
      .clk           (clk),
      .rst_n         (rst_n),
      .record_write  (record_write),
      .record_entry  (record_entry),
      .record_resp   (record_resp),
      .complete_valid(write_complete_valid),
      .complete_entry(write_complete_entry),
      .complete_resp (write_complete_resp),
      .send_valid    (write_send_valid),
      .send_ready    (write_send_ready),
      .send_entry    (write_send_entry),
      .send_id       (write_send_id),
      .bvalid        (bvalid),
      .bready        (bready),
      .bid           (bid),
      .bresp         (bresp)
  );

  // ERROR LOG
  // Each source holds its report until taken, so none is ever lost.
  ak_rr_arb #(
      .NUM_REQ(NumLogs)
  ) u_log_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (log_valid),
      .advance    (elog_load && log_valid != '0),
      .grant      (log_grant),
      .grant_index(unused_log_grant_index)
  );

  // The grant is one-hot, so the report is picked by AND-OR without an
  // index past the last source.
  always_comb begin
    log_chosen = '0;
    for (int source = 0; source < NumLogs; source++) begin
      log_chosen = log_chosen | (log_entry[source] & {$bits(elog_entry_t) {log_grant[source]}});
    end
  end

  assign elog_load = !elog_valid_q || elog.ready;
  assign log_ready = log_grant & {NumLogs{elog_load}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elog_valid_q <= 1'b0;
    end else if (elog_load) begin
      elog_valid_q <= log_valid != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elog.entry <= '0;
    end else if (elog_load && log_valid != '0) begin
      elog.entry <= log_chosen;
    end
  end

  assign elog.valid = elog_valid_q;
  assign elog.lost  = 1'b0;

endmodule
