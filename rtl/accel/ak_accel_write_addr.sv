// Write address checks, atomic decode and write burst allocation.
module ak_accel_write_addr
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter int unsigned WRITE_BURSTS = 256,
    parameter int unsigned READ_BURSTS = 256,
    parameter int unsigned READ_BEATS = 256,
    localparam int unsigned WriteWidth = $clog2(WRITE_BURSTS),
    localparam int unsigned ReadWidth = $clog2(READ_BURSTS),
    localparam int unsigned SlotWidth = $clog2(READ_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // WRITE ADDRESS
    input  logic     aw_valid,
    output logic     aw_ready,
    input  ax_t      aw,
    input  verdict_t verdict,
    input  atomic_t  atomic,

    // WRITE BURST ORDER
    output logic                      order_valid,
    input  logic                      order_ready,
    output logic [    AccIdWidth-1:0] order_id,
    output logic [BeatCountWidth-1:0] order_count,
    input  logic [    WriteWidth-1:0] order_entry,

    // READ SIDE OF AN ATOMIC THAT RETURNS DATA
    output logic                       read_valid,
    input  logic                       read_ready,
    output logic      [AccIdWidth-1:0] read_id,
    output axi_resp_e                  read_resp,
    output logic      [AxLenWidth-1:0] read_len,
    input  logic      [ ReadWidth-1:0] read_burst,
    input  logic      [ SlotWidth-1:0] read_slot,

    // BURST RECORD
    output logic                            record_write,
    output logic      [     WriteWidth-1:0] record_entry,
    output axi_resp_e                       record_resp,
    output logic                            record_returns_data,
    output logic      [      ReadWidth-1:0] record_read_burst,
    output logic      [      SlotWidth-1:0] record_read_slot,
    output logic      [LineOffsetWidth-1:0] record_offset,

    // TO THE WRITE DATA STAGE
    output logic                         info_valid,
    input  logic                         info_ready,
    output logic        [WriteWidth-1:0] info_entry,
    output write_kind_e                  info_kind,
    output axi_resp_e                    info_resp,
    output logic        [AxLenWidth-1:0] info_len,
    output ax_t                          info_ax,
    output atomic_t                      info_atomic,

    // ERROR LOG
    output logic        log_valid,
    input  logic        log_ready,
    output elog_entry_t log_entry
);

  logic is_atomic;
  logic refused;
  logic needs_read;
  logic log_valid_q;
  logic base_ready;
  logic fire;

  // CHECKS
  assign is_atomic = aw.atop != '0;
  assign refused = verdict.resp != RespOkay;
  assign needs_read = is_atomic && atomic.returns_data;

  // ALLOCATION
  // An atomic that returns data takes its R beats on the read side, even
  // when refused. The read-side request is raised only once everything else is ready, so
  // an accepted read allocation always goes with this burst.
  assign base_ready = aw_valid && order_ready && info_ready && !(refused && log_valid_q);
  assign read_valid = base_ready && needs_read;
  assign read_id = aw.id;
  assign read_resp = verdict.resp;
  assign read_len = (aw.atop == AtopCompare) ? aw.len >> 1 : aw.len;
  assign fire = base_ready && (!needs_read || read_ready);

  assign aw_ready = fire;
  assign order_valid = fire;
  assign order_id = aw.id;
  assign order_count = (refused || is_atomic) ? BeatCountWidth'(1) : BeatCountWidth'(aw.len) + 1'b1;

  assign record_write = fire;
  assign record_entry = order_entry;
  assign record_resp = verdict.resp;
  assign record_returns_data = needs_read && !refused;
  assign record_read_burst = read_burst;
  assign record_read_slot = read_slot;
  assign record_offset = aw.addr[LineOffsetWidth-1:0];

  // Every burst drains its AWLEN + 1 data beats, refused or not.
  assign info_valid = fire;
  assign info_entry = order_entry;
  assign info_kind = refused ? KindError : (is_atomic ? KindAtomic : KindWrite);
  assign info_resp = verdict.resp;
  assign info_len = aw.len;
  assign info_ax = aw;
  assign info_atomic = atomic;

  // ERROR LOG
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
    end else if (fire && refused) begin
      log_valid_q <= 1'b1;
    end else if (log_ready) begin
      log_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_entry <= '0;
    end else if (fire && refused) begin
      log_entry.class_id <= verdict.log_class;
      log_entry.source   <= SrcAccel;
      log_entry.tag      <= HostTagWidth'(aw.id);
      log_entry.addr     <= HostAddrWidth'(aw.addr);
    end
  end

  assign log_valid = log_valid_q;

endmodule
