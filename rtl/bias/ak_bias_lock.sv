// Page lock table: locked pages, their waiter counts and the queue of device-to-host flips.
module ak_bias_lock
  import ak_pkg::*, ak_bias_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TAKES
    // Port 0 serves the resolver or the sequencer, ports 1 and 2 the lanes.
    input logic [LockTakePorts-1:0]                    take_valid,
    input logic [LockTakePorts-1:0][BiasLockWidth-1:0] take_slot,
    input logic [LockTakePorts-1:0][PageAddrWidth-1:0] take_page,
    input logic [LockTakePorts-1:0]                    take_to_host, // queue a device-to-host flip

    // WAITERS
    input logic [NumLanes-1:0] wait_valid,
    input logic [NumLanes-1:0][BiasLockWidth-1:0] wait_slot,
    input logic move_valid,  // moved in from a fill buffer
    input logic [BiasLockWidth-1:0] move_slot,
    input logic release_valid,  // linked
    input logic [BiasLockWidth-1:0] release_slot,
    input logic relock_valid,  // a waiter needs a new flip
    input logic [BiasLockWidth-1:0] relock_slot,

    // SEQUENCER
    output logic                     queue_valid,
    output logic [BiasLockWidth-1:0] queue_slot,
    input  logic                     queue_pop,
    input  logic                     unlock_valid,
    input  logic [BiasLockWidth-1:0] unlock_slot,
    input  logic                     unlock_bias,

    // STATE
    output lock_state_e [     BiasLocks-1:0]                       state,
    output logic        [     BiasLocks-1:0][   PageAddrWidth-1:0] page,
    output logic        [     BiasLocks-1:0]                       bias,
    output logic        [     BiasLocks-1:0][WaiterCountWidth-1:0] waiters,
    output logic        [LockCountWidth-1:0]                       free_count,
    output logic        [ LockTakePorts-1:0][   BiasLockWidth-1:0] free_pick
);

  localparam int unsigned QueuePushes = LockTakePorts + 1;

  lock_state_e [     BiasLocks-1:0]                       state_q;
  logic        [     BiasLocks-1:0][   PageAddrWidth-1:0] page_q;
  logic        [     BiasLocks-1:0]                       bias_q;
  logic        [     BiasLocks-1:0][WaiterCountWidth-1:0] count_q;
  logic        [     BiasLocks-1:0][   BiasLockWidth-1:0] order_q;
  logic        [LockCountWidth-1:0]                       order_count_q;

  // WAITER COUNTS
  // Joins are counted one cycle late, which keeps the count's adder off the
  // decisions. A lock with a join still to count is not freed, and no waiter
  // can be released before the cycle after its join.
  localparam int unsigned JoinWidth = 2;

  logic        [     BiasLocks-1:0]                       taken;
  logic        [     BiasLocks-1:0]                       joined;
  logic        [     BiasLocks-1:0][       JoinWidth-1:0] joins;
  logic        [     BiasLocks-1:0][       JoinWidth-1:0] joins_q;
  logic        [     BiasLocks-1:0][WaiterCountWidth-1:0] count_next;

  always_comb begin
    for (int slot = 0; slot < BiasLocks; slot++) begin
      taken[slot] = 1'b0;
      joins[slot] = '0;
      for (int port = 0; port < LockTakePorts; port++) begin
        if (take_valid[port] && (take_slot[port] == BiasLockWidth'(slot))) begin
          taken[slot] = 1'b1;
        end
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (wait_valid[lane] && (wait_slot[lane] == BiasLockWidth'(slot))) begin
          joins[slot] = joins[slot] + 1'b1;
        end
      end
      if (move_valid && (move_slot == BiasLockWidth'(slot))) begin
        joins[slot] = joins[slot] + 1'b1;
      end
      joined[slot] = joins[slot] != '0;
      count_next[slot] = count_q[slot] + WaiterCountWidth'(joins_q[slot]);
      if (release_valid && (release_slot == BiasLockWidth'(slot))) begin
        count_next[slot] = count_next[slot] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      joins_q <= '0;
    end else begin
      joins_q <= joins;
    end
  end

  // ENTRY STATE
  // A released lock stays until its last waiter has been linked, and at
  // least one cycle after its unlock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {BiasLocks{LockFree}};
      count_q <= '0;
      bias_q  <= '0;
    end else begin
      for (int slot = 0; slot < BiasLocks; slot++) begin
        count_q[slot] <= count_next[slot];
        case (state_q[slot])
          LockFree: begin
            if (taken[slot]) begin
              state_q[slot] <= LockHeld;
            end
          end
          LockHeld: begin
            if (unlock_valid && (unlock_slot == BiasLockWidth'(slot))) begin
              state_q[slot] <= LockRelease;
              bias_q[slot]  <= unlock_bias;
            end
          end
          default: begin
            if (relock_valid && (relock_slot == BiasLockWidth'(slot))) begin
              state_q[slot] <= LockHeld;
            end else if ((count_q[slot] == '0) && !joined[slot] && (joins_q[slot] == '0)) begin
              state_q[slot] <= LockFree;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_q <= '0;
    end else begin
      for (int port = 0; port < LockTakePorts; port++) begin
        if (take_valid[port]) begin
          page_q[take_slot[port]] <= take_page[port];
        end
      end
    end
  end

  // DEVICE-TO-HOST QUEUE
  // Flips are queued in the order their locks were taken. Within a cycle
  // the resolver's waiter is the oldest, then lane 0, then lane 1.
  logic [   QueuePushes-1:0]                    push_valid;
  logic [   QueuePushes-1:0][BiasLockWidth-1:0] push_slot;
  logic [     BiasLocks-1:0][BiasLockWidth-1:0] order_next;
  logic [LockCountWidth-1:0]                    order_count_next;

  always_comb begin
    push_valid[0] = take_valid[0] && take_to_host[0];
    push_slot[0]  = take_slot[0];
    push_valid[1] = relock_valid;
    push_slot[1]  = relock_slot;
    for (int port = 1; port < LockTakePorts; port++) begin
      push_valid[port+1] = take_valid[port] && take_to_host[port];
      push_slot[port+1]  = take_slot[port];
    end

    order_next = order_q;
    order_count_next = order_count_q;
    if (queue_pop && (order_count_q != '0)) begin
      for (int index = 0; index < BiasLocks - 1; index++) begin
        order_next[index] = order_q[index+1];
      end
      order_count_next = order_count_q - 1'b1;
    end
    for (int push = 0; push < QueuePushes; push++) begin
      if (push_valid[push] && (order_count_next < LockCountWidth'(BiasLocks))) begin
        order_next[order_count_next[BiasLockWidth-1:0]] = push_slot[push];
        order_count_next = order_count_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      order_q       <= order_next;
      order_count_q <= order_count_next;
    end
  end

  assign queue_valid = order_count_q != '0;
  assign queue_slot  = order_q[0];

  // FREE ENTRIES
  always_comb begin
    free_pick  = '0;
    free_count = '0;
    for (int slot = BiasLocks - 1; slot >= 0; slot--) begin
      if (state_q[slot] == LockFree) begin
        for (int pick = LockTakePorts - 1; pick > 0; pick--) begin
          free_pick[pick] = free_pick[pick-1];
        end
        free_pick[0] = BiasLockWidth'(slot);
        free_count   = free_count + 1'b1;
      end
    end
  end

  assign state   = state_q;
  assign page    = page_q;
  assign bias    = bias_q;
  assign waiters = count_q;

endmodule
