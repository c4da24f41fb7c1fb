// Read return: beat slots, read data buffer and the R channel in per-ID order.
module ak_accel_read_return
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter  int unsigned READ_BURSTS = 256,
    parameter  int unsigned READ_BEATS  = 256,
    parameter  int unsigned OUT_DEPTH   = 4,
    localparam int unsigned BurstWidth  = $clog2(READ_BURSTS),
    localparam int unsigned SlotWidth   = $clog2(READ_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // SLOT ALLOCATION
    input  logic                 slot_valid,
    output logic                 slot_ready,
    output logic [SlotWidth-1:0] slot,

    // RECORDS FROM THE SPLIT
    input logic                       burst_write,
    input logic      [BurstWidth-1:0] burst_entry,
    input logic      [AxLenWidth-1:0] burst_len,
    input axi_resp_e                  burst_resp,
    input logic                       beat_write,
    input logic      [ SlotWidth-1:0] beat_slot,
    input logic                       beat_first,
    input logic      [ SlotWidth-1:0] beat_previous,
    input logic      [BurstWidth-1:0] beat_burst,

    // LANDING FROM THE INTAKE
    input logic                      data_write,
    input logic      [SlotWidth-1:0] data_slot,
    input logic      [LineWidth-1:0] data,
    input logic                      beat_land,
    input logic      [SlotWidth-1:0] beat_land_slot,
    input logic                      beat_land_poison,
    input axi_resp_e                 beat_land_resp,

    // BURSTS IN SEND ORDER
    input  logic                  send_valid,
    output logic                  send_ready,
    input  logic [BurstWidth-1:0] send_entry,
    input  logic [AccIdWidth-1:0] send_id,

    // READ DATA CHANNEL
    output logic                      rvalid,
    input  logic                      rready,
    output logic [    AccIdWidth-1:0] rid,
    output logic [     LineWidth-1:0] rdata,
    output logic [     RespWidth-1:0] rresp,
    output logic                      rlast,
    output logic [AccPoisonWidth-1:0] rpoison,
    output logic                      line_sent  // a beat that held a slot left on R
);

  typedef struct packed {
    logic [AccIdWidth-1:0]     id;
    logic [LineWidth-1:0]      data;
    axi_resp_e                 resp;
    logic                      last;
    logic [AccPoisonWidth-1:0] poison;
    logic                      from_slot;
  } r_word_t;

  localparam int unsigned FreeCountWidth = $clog2(READ_BEATS + 1);
  localparam int unsigned OutCountWidth = $clog2(OUT_DEPTH + 1);

  // FREE SLOTS
  logic      [       SlotWidth:0]                 fresh_q;
  logic                                           fresh_left;
  logic                                           recycled_valid;
  logic      [     SlotWidth-1:0]                 recycled_slot;
  logic                                           slot_fire;
  logic                                           release_slot;
  logic                                           unused_recycled_ready;
  logic      [FreeCountWidth-1:0]                 unused_recycled_count;
  logic                                           unused_recycled_full;
  logic                                           unused_recycled_empty;

  // RECORDS
  logic      [   READ_BURSTS-1:0][AxLenWidth-1:0] burst_len_q;
  axi_resp_e [   READ_BURSTS-1:0]                 burst_resp_q;
  logic      [   READ_BURSTS-1:0][ SlotWidth-1:0] first_q;
  logic      [    READ_BEATS-1:0][ SlotWidth-1:0] next_q;
  logic      [    READ_BEATS-1:0]                 poison_q;
  axi_resp_e [    READ_BEATS-1:0]                 resp_q;

  // STREAMER
  logic                                           active_q;
  logic      [    AccIdWidth-1:0]                 id_q;
  axi_resp_e                                      refused_q;  // whole-burst answer, or okay
  logic      [    AxLenWidth-1:0]                 left_q;
  logic      [     SlotWidth-1:0]                 slot_q;
  logic      [ OutCountWidth-1:0]                 held_q;
  logic                                           space;
  logic                                           issue;
  logic                                           issue_last;
  logic                                           load;
  logic                                           sent;

  logic                                           stage_valid_q;
  r_word_t                                        stage_q;
  logic      [     LineWidth-1:0]                 ram_data;
  r_word_t                                        out_push;
  r_word_t                                        out_head;
  logic                                           unused_out_ready;
  logic      [ OutCountWidth-1:0]                 unused_out_count;
  logic                                           unused_out_full;
  logic                                           unused_out_empty;

  // FREE SLOTS
  assign fresh_left = fresh_q != (SlotWidth + 1)'(READ_BEATS);
  assign slot_ready = fresh_left || recycled_valid;
  assign slot       = fresh_left ? fresh_q[SlotWidth-1:0] : recycled_slot;
  assign slot_fire  = slot_valid && slot_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (slot_fire && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  ak_fifo #(
      .WIDTH(SlotWidth),
      .DEPTH(READ_BEATS)
  ) u_recycled (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(release_slot),
      .push_ready(unused_recycled_ready),
      .push_data (slot_q),
      .pop_valid (recycled_valid),
      .pop_ready (slot_fire && !fresh_left),
      .pop_data  (recycled_slot),
      .count     (unused_recycled_count),
      .full      (unused_recycled_full),
      .empty     (unused_recycled_empty)
  );

  // RECORDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_len_q  <= '0;
      burst_resp_q <= '0;
      first_q      <= '0;
      next_q       <= '0;
      poison_q     <= '0;
      resp_q       <= '0;
    end else begin
      if (burst_write) begin
        burst_len_q[burst_entry]  <= burst_len;
        burst_resp_q[burst_entry] <= burst_resp;
      end
      if (beat_write) begin
        if (beat_first) begin
          first_q[beat_burst] <= beat_slot;
        end else begin
          next_q[beat_previous] <= beat_slot;
        end
      end
      if (beat_land) begin
        poison_q[beat_land_slot] <= beat_land_poison;
        resp_q[beat_land_slot]   <= beat_land_resp;
      end
    end
  end

  // DATA BUFFER
  ak_ram_1r1w #(
      .DEPTH(READ_BEATS),
      .WIDTH(LineWidth)
  ) u_data (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (data_write),
      .waddr(data_slot),
      .wdata(data),
      .re   (release_slot),
      .raddr(slot_q),
      .rdata(ram_data)
  );

  // STREAMER
  // A burst is sent once every beat has landed, so its beats leave back to
  // back. held_q counts beats from issue until R takes them, which keeps a
  // place free in the output queue for every beat in the stage.
  assign space        = held_q != OutCountWidth'(OUT_DEPTH);
  assign issue        = active_q && space;
  assign issue_last   = issue && (left_q == '0);
  assign load         = send_valid && (!active_q || issue_last);
  assign send_ready   = load;
  assign release_slot = issue && (refused_q == RespOkay);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
    end else if (issue_last) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_q      <= '0;
      refused_q <= RespOkay;
      left_q    <= '0;
      slot_q    <= '0;
    end else if (load) begin
      id_q      <= send_id;
      refused_q <= burst_resp_q[send_entry];
      left_q    <= burst_len_q[send_entry];
      slot_q    <= first_q[send_entry];
    end else if (issue) begin
      left_q <= left_q - 1'b1;
      slot_q <= next_q[slot_q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q        <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      held_q        <= held_q + OutCountWidth'(issue) - OutCountWidth'(sent);
      stage_valid_q <= issue;
    end
  end

  // A refused burst carries no data. Poisoned data goes out with every
  // RPOISON bit set, and any beat that is not OKAY carries zeros.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (issue) begin
      stage_q.id        <= id_q;
      stage_q.data      <= '0;
      stage_q.last      <= left_q == '0;
      stage_q.resp      <= (refused_q != RespOkay) ? refused_q : resp_q[slot_q];
      stage_q.poison    <= {AccPoisonWidth{(refused_q == RespOkay) && poison_q[slot_q]}};
      stage_q.from_slot <= refused_q == RespOkay;
    end
  end

  always_comb begin
    out_push = stage_q;
    out_push.data = (stage_q.resp == RespOkay) ? ram_data : '0;
  end

  // OUTPUT QUEUE
  ak_fifo #(
      .WIDTH($bits(r_word_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage_valid_q),
      .push_ready(unused_out_ready),
      .push_data (out_push),
      .pop_valid (rvalid),
      .pop_ready (rready),
      .pop_data  (out_head),
      .count     (unused_out_count),
      .full      (unused_out_full),
      .empty     (unused_out_empty)
  );

  assign sent      = rvalid && rready;
  assign rid       = out_head.id;
  assign rdata     = out_head.data;
  assign rresp     = out_head.resp;
  assign rlast     = out_head.last;
  assign rpoison   = out_head.poison;

  assign line_sent = sent && out_head.from_slot;

endmodule
