// Resource ready queues kept as linked lists over one next-entry array.
module ak_tracker_queues
  import ak_pkg::*;
#(
    parameter  int unsigned TRACKERS   = 256,
    parameter  int unsigned NUM_QUEUES = 8,
    parameter  int unsigned NUM_PUSH   = 12,
    localparam int unsigned QueueWidth = $clog2(NUM_QUEUES),
    localparam int unsigned CountWidth = EntryWidth + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PUSH-1:0]                 push_valid,
    input logic [NUM_PUSH-1:0][QueueWidth-1:0] push_queue,
    input logic [NUM_PUSH-1:0][EntryWidth-1:0] push_entry,

    output logic [NUM_QUEUES-1:0]                 pop_valid,
    output logic [NUM_QUEUES-1:0][EntryWidth-1:0] pop_entry,
    input  logic [NUM_QUEUES-1:0]                 pop_ready
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);

  logic [  TRACKERS-1:0][EntryWidth-1:0] link_q;  // next entry in the same queue
  logic [NUM_QUEUES-1:0][EntryWidth-1:0] head_q;
  logic [NUM_QUEUES-1:0][EntryWidth-1:0] tail_q;
  logic [NUM_QUEUES-1:0][CountWidth-1:0] count_q;
  logic [NUM_QUEUES-1:0]                 filled_q;   // count above zero
  logic [NUM_QUEUES-1:0]                 several_q;  // count above one

  logic [NUM_QUEUES-1:0]                 pop_fire;
  logic [NUM_QUEUES-1:0]                 keeps_entries;
  logic [NUM_QUEUES-1:0][  NUM_PUSH-1:0] member;
  logic [  NUM_PUSH-1:0]                 link_write;
  logic [  NUM_PUSH-1:0][EntryWidth-1:0] link_address;

  // Queue numbers index these padded copies, so no read passes the end.
  localparam int unsigned IndexedQueues = 1 << QueueWidth;
  logic [IndexedQueues-1:0]                 indexed_valid;
  logic [IndexedQueues-1:0][EntryWidth-1:0] indexed_tail;

  always_comb begin
    indexed_valid = '0;
    indexed_tail  = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      indexed_valid[queue] = pop_valid[queue];
      indexed_tail[queue]  = tail_q[queue];
    end
  end

  // PUSH MEMBERSHIP
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      pop_valid[queue] = filled_q[queue];
      pop_fire[queue] = pop_ready[queue] && pop_valid[queue];
      keeps_entries[queue] = pop_fire[queue] ? several_q[queue] : filled_q[queue];
      for (int port = 0; port < NUM_PUSH; port++) begin
        member[queue][port] = push_valid[port] && (push_queue[port] == QueueWidth'(queue));
      end
    end
  end

  // PREDECESSOR OF EACH PUSH
  // A push follows the last earlier push to its queue this cycle, else the
  // queue tail. The tail link is written whenever the queue held entries at
  // the start of the cycle, even if the tail leaves it now, so that the pops
  // stay off the 256-way link decode. The stray link of a popped tail is
  // never read, and no other port writes it because an entry is never
  // pushed while it still sits in a queue.
  always_comb begin
    for (int port = 0; port < NUM_PUSH; port++) begin
      link_address[port] = indexed_tail[push_queue[port]];
      link_write[port]   = push_valid[port] && indexed_valid[push_queue[port]];
      for (int earlier = 0; earlier < port; earlier++) begin
        if (push_valid[earlier] && push_queue[earlier] == push_queue[port]) begin
          link_address[port] = push_entry[earlier];
          link_write[port]   = push_valid[port];
        end
      end
    end
  end

  // LINK STAGE
  // The link writes of a cycle are registered and written into the array
  // one cycle later, which keeps the push compares off the 256-way decode.
  // A head that advances meanwhile takes its link from the stage.
  logic [NUM_PUSH-1:0]                 staged_write_q;
  logic [NUM_PUSH-1:0][EntryWidth-1:0] staged_address_q;
  logic [NUM_PUSH-1:0][EntryWidth-1:0] staged_link_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_write_q <= '0;
    end else begin
      staged_write_q <= link_write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_address_q <= '0;
      staged_link_q    <= '0;
    end else begin
      staged_address_q <= link_address;
      staged_link_q    <= push_entry;
    end
  end

  // LINK ARRAY
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : g_link
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        link_q[entry] <= '0;
      end else begin
        for (int port = 0; port < NUM_PUSH; port++) begin
          if (staged_write_q[port] && staged_address_q[port] == EntryWidth'(entry)) begin
            link_q[entry] <= staged_link_q[port];
          end
        end
      end
    end
  end

  // HEAD, TAIL AND COUNT
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic                  any_push;
    logic [EntryWidth-1:0] first_entry;
    logic [EntryWidth-1:0] last_entry;
    logic [CountWidth-1:0] push_count;
    logic [CountWidth-1:0] count_after_push;
    logic [EntryWidth-1:0] head_link;

    always_comb begin
      head_link = link_q[IndexWidth'(head_q[queue])];
      for (int port = 0; port < NUM_PUSH; port++) begin
        if (staged_write_q[port] && staged_address_q[port] == head_q[queue]) begin
          head_link = staged_link_q[port];
        end
      end
    end

    always_comb begin
      any_push    = 1'b0;
      first_entry = '0;
      last_entry  = '0;
      push_count  = '0;
      for (int port = NUM_PUSH - 1; port >= 0; port--) begin
        if (member[queue][port]) begin
          first_entry = push_entry[port];
        end
      end
      for (int port = 0; port < NUM_PUSH; port++) begin
        if (member[queue][port]) begin
          any_push   = 1'b1;
          last_entry = push_entry[port];
          push_count = push_count + 1'b1;
        end
      end
    end

    // Both counts and their flags are formed ahead of the pop, which arrives
    // late from the output handshakes, so the pop only drives the final select.
    assign count_after_push = count_q[queue] + push_count;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_q[queue]    <= '0;
        tail_q[queue]    <= '0;
        count_q[queue]   <= '0;
        filled_q[queue]  <= 1'b0;
        several_q[queue] <= 1'b0;
      end else begin
        if (!keeps_entries[queue]) begin
          if (any_push) begin
            head_q[queue] <= first_entry;
          end
        end else if (pop_fire[queue]) begin
          head_q[queue] <= head_link;
        end
        if (any_push) begin
          tail_q[queue] <= last_entry;
        end
        count_q[queue] <= pop_fire[queue] ? count_after_push - 1'b1 : count_after_push;
        filled_q[queue] <= pop_fire[queue] ? count_after_push > CountWidth'(1) :
            count_after_push != '0;
        several_q[queue] <= pop_fire[queue] ? count_after_push > CountWidth'(2) :
            count_after_push > CountWidth'(1);
      end
    end
  end

  assign pop_entry = head_q;

endmodule
