// Per-ID order of accelerator bursts: outstanding beat counts and the send queue.
module ak_accel_order
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter int unsigned ENTRIES = 256,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input  logic                      alloc_valid,
    output logic                      alloc_ready,
    input  logic [    AccIdWidth-1:0] alloc_id,
    input  logic [BeatCountWidth-1:0] alloc_count,
    output logic [    IndexWidth-1:0] alloc_entry,

    // COMPLETION OF ONE BEAT
    input logic                  complete_valid,
    input logic [IndexWidth-1:0] complete_entry,

    // SEND ORDER
    output logic                  send_valid,
    input  logic                  send_ready,
    output logic [IndexWidth-1:0] send_entry,
    output logic [AccIdWidth-1:0] send_id
);

  localparam int unsigned Ids = 1 << AccIdWidth;
  localparam int unsigned QueueCountWidth = $clog2(ENTRIES + 1);
  localparam int unsigned Done = 0;
  localparam int unsigned Handoff = 1;

  logic                                            alloc_fire;
  logic                                            send_fire;

  // FREE LIST
  logic [       IndexWidth:0]                      fresh_q;
  logic                                            fresh_left;
  logic                                            recycled_valid;
  logic [     IndexWidth-1:0]                      recycled_entry;
  logic [QueueCountWidth-1:0]                      unused_recycled_count;
  logic                                            unused_recycled_ready;
  logic                                            unused_recycled_full;
  logic                                            unused_recycled_empty;

  // LISTS
  logic [            Ids-1:0]                      nonempty_q;
  logic [            Ids-1:0][     IndexWidth-1:0] tail_q;
  logic [        ENTRIES-1:0][     AccIdWidth-1:0] id_q;
  logic [        ENTRIES-1:0][ BeatCountWidth-1:0] remaining_q;
  logic [        ENTRIES-1:0]                      head_q;
  logic [        ENTRIES-1:0]                      has_next_q;
  logic [        ENTRIES-1:0][     IndexWidth-1:0] next_q;

  logic [     IndexWidth-1:0]                      tail_entry;
  logic                                            send_has_next;
  logic                                            sole_leaving;
  logic                                            append_to_empty;
  logic                                            handoff_valid_q;
  logic [     IndexWidth-1:0]                      handoff_entry_q;

  // SEND QUEUES
  logic                                            complete_to_zero;
  logic [                1:0]                      queue_push;
  logic [                1:0][     IndexWidth-1:0] queue_push_entry;
  logic [                1:0]                      unused_queue_push_ready;
  logic [                1:0]                      queue_valid;
  logic [                1:0][     IndexWidth-1:0] queue_entry;
  logic [                1:0]                      queue_pop;
  logic [                1:0][QueueCountWidth-1:0] unused_queue_count;
  logic [                1:0]                      unused_queue_full;
  logic [                1:0]                      unused_queue_empty;
  logic [                1:0]                      grant;
  logic                                            grant_index;

  // FREE LIST
  // Entries are handed out fresh after reset, and recycled in send order
  // once each has been used.
  assign fresh_left  = fresh_q != (IndexWidth + 1)'(ENTRIES);
  assign alloc_ready = fresh_left || recycled_valid;
  assign alloc_entry = fresh_left ? fresh_q[IndexWidth-1:0] : recycled_entry;
  assign alloc_fire  = alloc_valid && alloc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (alloc_fire && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  ak_fifo #(
      .WIDTH(IndexWidth),
      .DEPTH(ENTRIES)
  ) u_recycled (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(send_fire),
      .push_ready(unused_recycled_ready),
      .push_data (send_entry),
      .pop_valid (recycled_valid),
      .pop_ready (alloc_fire && !fresh_left),
      .pop_data  (recycled_entry),
      .count     (unused_recycled_count),
      .full      (unused_recycled_full),
      .empty     (unused_recycled_empty)
  );

  // APPEND
  // A burst that arrives as the only burst of its ID leaves starts a new
  // list, and must not link behind the leaving tail.
  assign tail_entry      = tail_q[alloc_id];
  assign send_has_next   = has_next_q[send_entry];
  assign sole_leaving    = send_fire && !send_has_next && (id_q[send_entry] == alloc_id);
  assign append_to_empty = !nonempty_q[alloc_id] || sole_leaving;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      tail_q     <= '0;
    end else begin
      if (send_fire && !send_has_next) begin
        nonempty_q[id_q[send_entry]] <= 1'b0;
      end
      if (alloc_fire) begin
        nonempty_q[alloc_id] <= 1'b1;
        tail_q[alloc_id]     <= alloc_entry;
      end
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q      <= '0;
      has_next_q  <= '0;
      remaining_q <= '0;
    end else begin
      if (complete_valid) begin
        remaining_q[complete_entry] <= remaining_q[complete_entry] - 1'b1;
      end
      if (send_fire) begin
        head_q[send_entry] <= 1'b0;
      end
      if (handoff_valid_q) begin
        head_q[handoff_entry_q] <= 1'b1;
      end
      if (alloc_fire) begin
        head_q[alloc_entry]      <= append_to_empty;
        has_next_q[alloc_entry]  <= 1'b0;
        remaining_q[alloc_entry] <= alloc_count;
        if (!append_to_empty) begin
          has_next_q[tail_entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_q   <= '0;
      next_q <= '0;
    end else if (alloc_fire) begin
      id_q[alloc_entry] <= alloc_id;
      if (!append_to_empty) begin
        next_q[tail_entry] <= alloc_entry;
      end
    end
  end

  // HANDOFF
  // The successor becomes head one cycle after its predecessor is sent, so
  // that the link read and the count check sit in different cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handoff_valid_q <= 1'b0;
    end else begin
      handoff_valid_q <= send_fire && send_has_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handoff_entry_q <= '0;
    end else if (send_fire) begin
      handoff_entry_q <= next_q[send_entry];
    end
  end

  // SEND QUEUES
  // A head whose last beat completes is queued by the completion, and a
  // burst already complete when it becomes head is queued by the handoff.
  // An entry sits in at most one queue, and only one per ID at a time.
  assign complete_to_zero = complete_valid && remaining_q[complete_entry] == BeatCountWidth'(1);

  assign queue_push[Done] = complete_to_zero && head_q[complete_entry];
  assign queue_push_entry[Done] = complete_entry;
  assign queue_push[Handoff] = handoff_valid_q && ((remaining_q[handoff_entry_q] == '0) ||
      (complete_to_zero && complete_entry == handoff_entry_q));
  assign queue_push_entry[Handoff] = handoff_entry_q;

  for (genvar queue = 0; queue < 2; queue++) begin : g_queue
    ak_fifo #(
        .WIDTH     (IndexWidth),
        .DEPTH     (ENTRIES),
        .OUTPUT_REG(1'b1)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(queue_push[queue]),
        .push_ready(unused_queue_push_ready[queue]),
        .push_data (queue_push_entry[queue]),
        .pop_valid (queue_valid[queue]),
        .pop_ready (queue_pop[queue]),
        .pop_data  (queue_entry[queue]),
        .count     (unused_queue_count[queue]),
        .full      (unused_queue_full[queue]),
        .empty     (unused_queue_empty[queue])
    );
  end

  ak_rr_arb #(
      .NUM_REQ(2)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (queue_valid),
      .advance    (send_fire),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign send_valid = queue_valid != '0;
  assign send_entry = queue_entry[grant_index];
  assign send_id    = id_q[send_entry];
  assign send_fire  = send_valid && send_ready;
  assign queue_pop  = grant & {2{send_ready}};

endmodule
