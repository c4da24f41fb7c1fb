// Read address checks, burst split into line reads, and read-side allocation.
module ak_accel_read_split
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter  int unsigned READ_BURSTS = 256,
    parameter  int unsigned READ_BEATS  = 256,
    parameter  int unsigned LANE_DEPTH  = 4,
    localparam int unsigned BurstWidth  = $clog2(READ_BURSTS),
    localparam int unsigned SlotWidth   = $clog2(READ_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // READ ADDRESS
    input  logic     ar_valid,
    output logic     ar_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // size and burst are judged in the verdict
    input  ax_t      ar,
    /* verilator lint_on UNUSEDSIGNAL */
    input  verdict_t verdict,

    // READ-SIDE ALLOCATION FOR ATOMICS THAT RETURN DATA
    input  logic                       atomic_valid,
    output logic                       atomic_ready,
    input  logic      [AccIdWidth-1:0] atomic_id,
    input  axi_resp_e                  atomic_resp,   // refused atomics get their R beats here
    input  logic      [AxLenWidth-1:0] atomic_len,
    output logic      [BurstWidth-1:0] atomic_burst,
    output logic      [ SlotWidth-1:0] atomic_slot,

    // BURST ORDER
    output logic                      order_valid,
    input  logic                      order_ready,
    output logic [    AccIdWidth-1:0] order_id,
    output logic [BeatCountWidth-1:0] order_count,
    input  logic [    BurstWidth-1:0] order_entry,

    // BEAT SLOTS
    output logic                 slot_valid,
    input  logic                 slot_ready,
    input  logic [SlotWidth-1:0] slot,

    // BURST AND BEAT RECORDS
    output logic                       burst_write,
    output logic      [BurstWidth-1:0] burst_entry,
    output logic      [AxLenWidth-1:0] burst_len,
    output axi_resp_e                  burst_resp,
    output logic                       beat_write,
    output logic      [ SlotWidth-1:0] beat_slot,
    output logic      [BurstWidth-1:0] beat_burst,
    output logic                       beat_first,
    output logic      [ SlotWidth-1:0] beat_previous,

    // LINE READS
    output logic      lane_valid,
    input  logic      lane_ready,
    output lane_req_t lane_req,

    // BURSTS REFUSED WHOLE, COMPLETED WITHOUT A LINE READ
    output logic                  local_valid,
    input  logic                  local_ready,
    output logic [BurstWidth-1:0] local_burst,

    // ERROR LOG
    output logic        log_valid,
    input  logic        log_ready,
    output elog_entry_t log_entry
);

  localparam int unsigned LaneCountWidth = $clog2(LANE_DEPTH + 1);
  localparam int unsigned Split = 0;
  localparam int unsigned Atomic = 1;

  // CHECKS
  logic                           refused;

  // SPLIT STATE
  logic                           active_q;
  logic      [    BurstWidth-1:0] active_burst_q;
  logic      [ LineAddrWidth-1:0] active_line_q;
  logic      [     BeatWidth-1:0] active_left_q;  // beats still to split
  logic      [     SlotWidth-1:0] active_previous_q;

  logic                           start_wants;
  logic                           beat_wants;
  logic                           split_resources;
  logic                           atomic_resources;
  logic                           atomic_refused;
  logic      [               1:0] request;
  logic      [               1:0] grant;
  logic                           unused_grant_index;
  logic                           start_fire;
  logic                           beat_fire;
  logic                           atomic_fire;

  logic                           local_valid_q;
  logic                           log_valid_q;
  logic                           lane_push;
  lane_req_t                      lane_push_req;
  logic                           lane_room;
  logic      [LaneCountWidth-1:0] unused_lane_count;
  logic                           unused_lane_full;
  logic                           unused_lane_empty;

  // CHECKS
  assign refused = verdict.resp != RespOkay;

  // WHAT EACH REQUESTER NEEDS
  // A refused burst takes a burst entry only. A good burst takes its entry
  // and first slot together, then one slot a beat.
  assign start_wants = ar_valid && !active_q && (refused ? (!local_valid_q && !log_valid_q) :
      lane_room);
  assign beat_wants = active_q && lane_room;
  assign split_resources = (start_wants && order_ready && (refused || slot_ready)) ||
      (beat_wants && slot_ready);
  assign atomic_refused = atomic_resp != RespOkay;
  assign atomic_resources = order_ready && (atomic_refused ? !local_valid_q : slot_ready);

  assign request[Split] = split_resources;
  assign request[Atomic] = atomic_valid && atomic_resources;

  ak_rr_arb #(
      .NUM_REQ(2)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (start_fire || beat_fire || atomic_fire),
      .grant      (grant),
      .grant_index(unused_grant_index)
  );

  assign start_fire = grant[Split] && start_wants;
  assign beat_fire = grant[Split] && beat_wants;
  assign atomic_fire = grant[Atomic];
  assign atomic_ready = atomic_fire;
  assign atomic_burst = order_entry;
  assign atomic_slot = slot;
  assign ar_ready = start_fire;

  // BURST ENTRY AND SLOT
  assign order_valid = atomic_fire || start_fire;
  assign order_id = atomic_fire ? atomic_id : ar.id;
  assign order_count = (atomic_fire || refused) ? BeatCountWidth'(1) :
      BeatCountWidth'(ar.len) + 1'b1;
  assign slot_valid = (atomic_fire && !atomic_refused) || beat_fire || (start_fire && !refused);

  assign burst_write = order_valid;
  assign burst_entry = order_entry;
  assign burst_len = atomic_fire ? atomic_len : ar.len;
  assign burst_resp = atomic_fire ? atomic_resp : verdict.resp;

  assign beat_write = slot_valid;
  assign beat_slot = slot;
  assign beat_burst = beat_fire ? active_burst_q : order_entry;
  assign beat_first = !beat_fire;
  assign beat_previous = active_previous_q;

  // SPLIT STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (start_fire && !refused) begin
      active_q <= ar.len[BeatWidth-1:0] != '0;
    end else if (beat_fire) begin
      active_q <= active_left_q != BeatWidth'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_burst_q    <= '0;
      active_line_q     <= '0;
      active_left_q     <= '0;
      active_previous_q <= '0;
    end else if (start_fire) begin
      active_burst_q    <= order_entry;
      active_line_q     <= ar.addr[AccAddrWidth-1:LineOffsetWidth] + 1'b1;
      active_left_q     <= ar.len[BeatWidth-1:0];
      active_previous_q <= slot;
    end else if (beat_fire) begin
      active_line_q     <= active_line_q + 1'b1;
      active_left_q     <= active_left_q - 1'b1;
      active_previous_q <= slot;
    end
  end

  // LINE READS
  assign lane_push = beat_fire || (start_fire && !refused);

  always_comb begin
    lane_push_req = '0;
    lane_push_req.op = TrkRd;
    lane_push_req.line = beat_fire ? active_line_q : ar.addr[AccAddrWidth-1:LineOffsetWidth];
    lane_push_req.tag = {TagRead, IndexLimitWidth'(slot)};
  end

  ak_fifo #(
      .WIDTH     ($bits(lane_req_t)),
      .DEPTH     (LANE_DEPTH),
      .OUTPUT_REG(1'b1)
  ) u_lane_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lane_push),
      .push_ready(lane_room),
      .push_data (lane_push_req),
      .pop_valid (lane_valid),
      .pop_ready (lane_ready),
      .pop_data  (lane_req),
      .count     (unused_lane_count),
      .full      (unused_lane_full),
      .empty     (unused_lane_empty)
  );

  // REFUSED BURSTS
  // The refusal completes the burst entry through the response intake, so
  // every burst reaches the send queue the same way.
  // A refused atomic is logged by the write side.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_valid_q <= 1'b0;
      log_valid_q   <= 1'b0;
    end else begin
      if ((start_fire && refused) || (atomic_fire && atomic_refused)) begin
        local_valid_q <= 1'b1;
      end else if (local_ready) begin
        local_valid_q <= 1'b0;
      end
      if (start_fire && refused) begin
        log_valid_q <= 1'b1;
      end else if (log_ready) begin
        log_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_burst <= '0;
      log_entry   <= '0;
    end else begin
      if ((start_fire && refused) || (atomic_fire && atomic_refused)) begin
        local_burst <= order_entry;
      end
      if (start_fire && refused) begin
        log_entry.class_id <= verdict.log_class;
        log_entry.source   <= SrcAccel;
        log_entry.tag      <= HostTagWidth'(ar.id);
        log_entry.addr     <= HostAddrWidth'(ar.addr);
      end
    end
  end

  assign local_valid = local_valid_q;
  assign log_valid   = log_valid_q;

endmodule
