// Bounds on the share of lane 1's allocation slot taken by internal entries and waiter verdicts.
module ak_tracker_slot_chk #(
    parameter  int unsigned SLOT_SHARE        = 32,
    parameter  int unsigned INTERNAL_WAIT_MAX = 34,
    localparam int unsigned WaitWidth         = $clog2(INTERNAL_WAIT_MAX + 2)
) (
    input logic clk,
    input logic rst_n,

    // LANE 1
    input logic lane_ready,
    input logic lane_ready_writeback,
    input logic lane_fire,
    input logic offer_valid,

    // INTERNAL ENTRIES
    input logic internal_valid,
    input logic internal_room,
    input logic internal_take,
    input logic internal_due,

    // WAITER VERDICTS
    input logic slot_hold,
    input logic walk_hold
);

  localparam int unsigned ShareWidth = $clog2(SLOT_SHARE);
  localparam logic [ShareWidth-1:0] ShareLast = ShareWidth'(SLOT_SHARE - 1);

  // INTERNAL WAIT
  // An internal entry waits while it has room and a free entry on lane 1's
  // offer but gets no slot. Cycles in which a verdict holds the slot count
  // as waiting.
  logic                 internal_waiting;
  logic [WaitWidth-1:0] internal_waited_q;  // waiting cycles before this one

  assign internal_waiting = internal_valid && internal_room && offer_valid && !internal_take;

  always_ff @(posedge clk) begin
    if (!rst_n || !internal_waiting) begin
      internal_waited_q <= '0;
    end else if (internal_waited_q != '1) begin
      internal_waited_q <= internal_waited_q + 1'b1;
    end
  end

  // SPACING OF HELD SLOTS
  // A cycle in which the slot is kept for a verdict is counted as the
  // verdict's, even where an internal entry is due as well.
  logic internal_held;
  logic [ShareWidth-1:0] since_internal_q;
  logic [ShareWidth-1:0] since_verdict_q;
  logic [1:0] lane_own_fire_q;  // lane 1 allocated its own request, one and two cycles ago
  logic verdict_forced;

  assign internal_held  = internal_due && !slot_hold;
  assign verdict_forced = slot_hold && lane_own_fire_q[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_internal_q <= ShareLast;
      since_verdict_q  <= ShareLast;
      lane_own_fire_q  <= '0;
    end else begin
      if (internal_held) begin
        since_internal_q <= '0;
      end else if (since_internal_q != ShareLast) begin
        since_internal_q <= since_internal_q + 1'b1;
      end

      if (slot_hold) begin
        since_verdict_q <= '0;
      end else if (since_verdict_q != ShareLast) begin
        since_verdict_q <= since_verdict_q + 1'b1;
      end

      lane_own_fire_q <= {lane_own_fire_q[0], lane_fire && !internal_take};
    end
  end

  // WALK HOLD
  logic [ShareWidth-1:0] walk_held_q;  // held cycles in a row before this one

  always_ff @(posedge clk) begin
    if (!rst_n || !walk_hold) begin
      walk_held_q <= '0;
    end else if (walk_held_q != ShareLast) begin
      walk_held_q <= walk_held_q + 1'b1;
    end
  end

  // FORCED SLOT
  internal_forced_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      internal_due |-> internal_waited_q >= WaitWidth'(SLOT_SHARE - 1))
  else $error("ak_tracker: lane 1 held for an internal entry that waited too little");

  internal_forced_closes_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      internal_due |-> !lane_ready && !lane_ready_writeback)
  else $error("ak_tracker: lane 1 ready in a slot kept for an internal entry");

  // BOUNDS
  internal_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      internal_waiting |-> internal_waited_q < WaitWidth'(INTERNAL_WAIT_MAX))
  else $error("ak_tracker: an internal entry waited too long for lane 1's slot");

  internal_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      internal_held |-> since_internal_q == ShareLast)
  else $error("ak_tracker: lane 1 held for internal entries twice in %0d cycles", SLOT_SHARE);

  verdict_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_forced |-> since_verdict_q == ShareLast)
  else $error("ak_tracker: a verdict took lane 1's slot from a busy lane too soon");

  walk_hold_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) walk_hold |-> walk_held_q != ShareLast)
  else $error("ak_tracker: waiter walk held for more than %0d cycles in a row", SLOT_SHARE - 1);

  // COVERS
  internal_wait_reaches_share :
  cover property (@(posedge clk) disable iff (!rst_n)
      internal_waited_q == WaitWidth'(SLOT_SHARE - 1));

  internal_slot_forced :
  cover property (@(posedge clk) disable iff (!rst_n) internal_held && internal_take);

  walk_hold_reaches_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_hold && walk_held_q == ShareWidth'(SLOT_SHARE - 2));

  verdict_slot_forced :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_forced);

endmodule
