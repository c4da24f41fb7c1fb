// Write data stage: pairs beats with their burst and turns them into line requests.
module ak_accel_write_data
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter  int unsigned WRITE_BURSTS = 256,
    parameter  int unsigned INFO_DEPTH   = 4,
    parameter  int unsigned LANE_DEPTH   = 2,
    localparam int unsigned WriteWidth   = $clog2(WRITE_BURSTS)
) (
    input logic clk,
    input logic rst_n,

    // BURSTS FROM THE ADDRESS STAGE
    input  logic                         info_valid,
    output logic                         info_ready,
    input  logic        [WriteWidth-1:0] info_entry,
    input  write_kind_e                  info_kind,
    input  axi_resp_e                    info_resp,
    input  logic        [AxLenWidth-1:0] info_len,
    input  ax_t                          info_ax,
    input  atomic_t                      info_atomic,

    // WRITE DATA
    input  logic    w_valid,
    output logic    w_ready,
    input  w_beat_t w,

    // LINE WRITES AND ATOMICS
    output logic                      lane_valid,
    input  logic                      lane_ready,
    output lane_req_t                 lane_req,
    output logic      [LineWidth-1:0] lane_data,

    // BEATS ANSWERED WITHOUT A LINE REQUEST
    output logic                       local_valid,
    input  logic                       local_ready,
    output logic      [WriteWidth-1:0] local_entry,
    output axi_resp_e                  local_resp,
    output logic                       local_atomic,

    // ERROR LOG
    output logic        log_valid,
    input  logic        log_ready,
    output elog_entry_t log_entry
);

  typedef struct packed {
    logic [WriteWidth-1:0] entry;
    write_kind_e           kind;
    axi_resp_e             resp;
    logic [AxLenWidth-1:0] len;
    ax_t                   ax;
    atomic_t               atomic;
  } info_t;

  typedef struct packed {
    lane_req_t            req;
    logic [LineWidth-1:0] data;
  } lane_word_t;

  localparam int unsigned InfoCountWidth = $clog2(INFO_DEPTH + 1);
  localparam int unsigned LaneCountWidth = $clog2(LANE_DEPTH + 1);

  info_t                            info_push;
  logic                             head_valid;
  info_t                            head;
  logic                             head_pop;
  logic        [InfoCountWidth-1:0] unused_info_count;
  logic                             unused_info_full;
  logic                             unused_info_empty;

  logic        [    AxLenWidth-1:0] beat_q;
  logic                             logged_q;
  logic                             last;
  logic                             full_strobe;
  logic                             poisoned;
  logic                             atomic_ok;

  logic                             wants_lane;
  logic                             wants_local;
  logic                             wants_log;
  elog_class_e                      log_class;
  logic                             lane_room;
  logic                             fire;

  logic                             local_valid_q;
  logic                             log_valid_q;
  lane_word_t                       lane_push;
  lane_word_t                       lane_head;
  logic        [LaneCountWidth-1:0] unused_lane_count;
  logic                             unused_lane_full;
  logic                             unused_lane_empty;

  // BURST QUEUE
  assign info_push.entry  = info_entry;
  assign info_push.kind   = info_kind;
  assign info_push.resp   = info_resp;
  assign info_push.len    = info_len;
  assign info_push.ax     = info_ax;
  assign info_push.atomic = info_atomic;

  ak_fifo #(
      .WIDTH     ($bits(info_t)),
      .DEPTH     (INFO_DEPTH),
      .OUTPUT_REG(1'b1)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_valid),
      .push_ready(info_ready),
      .push_data (info_push),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (unused_info_count),
      .full      (unused_info_full),
      .empty     (unused_info_empty)
  );

  // BEAT VERDICT
  // A beat with a partial strobe is dropped and the burst answered SLVERR.
  // Poison goes down with the line, and its CMP comes back as ERR.
  assign last        = beat_q == head.len;
  assign full_strobe = &w.strobe;
  assign poisoned    = |w.poison;
  assign atomic_ok   = ((w.strobe & head.atomic.lanes) == head.atomic.lanes) && !poisoned;

  always_comb begin
    wants_lane  = 1'b0;
    wants_local = 1'b0;
    wants_log   = 1'b0;
    log_class   = ElogAccSlvErr;
    unique case (head.kind)
      KindWrite: begin
        wants_lane  = full_strobe;
        wants_local = !full_strobe;
        wants_log   = !logged_q && (poisoned || !full_strobe);
        log_class   = full_strobe ? ElogWritePoison : ElogAccSlvErr;
      end
      KindAtomic: begin
        wants_lane  = atomic_ok;
        wants_local = !atomic_ok;
        wants_log   = !atomic_ok;
        log_class   = poisoned ? ElogWritePoison : ElogAccSlvErr;
      end
      default: begin
        wants_local = last;
      end
    endcase
  end

  assign fire = head_valid && w_valid && (!wants_lane || lane_room) &&
      (!wants_local || !local_valid_q) && (!wants_log || !log_valid_q);
  assign w_ready = fire;
  assign head_pop = fire && last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q   <= '0;
      logged_q <= 1'b0;
    end else if (fire) begin
      beat_q   <= last ? '0 : beat_q + 1'b1;
      logged_q <= !last && (logged_q || wants_log);
    end
  end

  // LINE REQUESTS
  always_comb begin
    lane_push = '0;
    lane_push.req.line = head.ax.addr[AccAddrWidth-1:LineOffsetWidth] + LineAddrWidth'(beat_q);
    lane_push.req.tag = {TagWrite, IndexLimitWidth'(head.entry)};
    if (head.kind == KindAtomic) begin
      lane_push.req.op = TrkAtomic;
      lane_push.req.offset = head.atomic.offset;
      lane_push.req.amo_op = head.atomic.op;
      lane_push.req.amo_size = head.atomic.size;
      lane_push.data = LineWidth'(operand_slot(head.atomic, w.data));
    end else begin
      lane_push.req.op = TrkWr;
      lane_push.req.poison = poisoned;
      lane_push.data = w.data;
    end
  end

  ak_fifo #(
      .WIDTH     ($bits(lane_word_t)),
      .DEPTH     (LANE_DEPTH),
      .OUTPUT_REG(1'b1)
  ) u_lane_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fire && wants_lane),
      .push_ready(lane_room),
      .push_data (lane_push),
      .pop_valid (lane_valid),
      .pop_ready (lane_ready),
      .pop_data  (lane_head),
      .count     (unused_lane_count),
      .full      (unused_lane_full),
      .empty     (unused_lane_empty)
  );

  assign lane_req  = lane_head.req;
  assign lane_data = lane_head.data;

  // LOCAL ANSWERS AND LOG
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_valid_q <= 1'b0;
      log_valid_q   <= 1'b0;
    end else begin
      if (fire && wants_local) begin
        local_valid_q <= 1'b1;
      end else if (local_ready) begin
        local_valid_q <= 1'b0;
      end
      if (fire && wants_log) begin
        log_valid_q <= 1'b1;
      end else if (log_ready) begin
        log_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_entry  <= '0;
      local_resp   <= RespOkay;
      local_atomic <= 1'b0;
      log_entry    <= '0;
    end else begin
      if (fire && wants_local) begin
        local_entry  <= head.entry;
        local_resp   <= (head.kind == KindError) ? head.resp : RespSlvErr;
        local_atomic <= head.kind == KindAtomic;
      end
      if (fire && wants_log) begin
        log_entry.class_id <= log_class;
        log_entry.source   <= SrcAccel;
        log_entry.tag      <= HostTagWidth'(head.ax.id);
        log_entry.addr     <= HostAddrWidth'(head.ax.addr);
      end
    end
  end

  assign local_valid = local_valid_q;
  assign log_valid   = log_valid_q;

endmodule
