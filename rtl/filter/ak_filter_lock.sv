// Lock table and set invalidation sequencer of the snoop filter.
module ak_filter_lock
  import ak_pkg::*, ak_filter_pkg::*;
#(
    parameter  int unsigned FILTER_SETS = 4096,
    parameter  int unsigned HOSTS       = NumHosts,
    localparam int unsigned SetBits     = set_bits(FILTER_SETS)
) (
    input logic clk,
    input logic rst_n,

    // UNCORRECTABLE SETS
    input logic [NumPassLanes-1:0]              lock_request,
    input logic [NumPassLanes-1:0][SetBits-1:0] lock_request_set,

    // LOCK TABLE
    output logic [LockEntries-1:0]              lock_valid,
    output logic [LockEntries-1:0][SetBits-1:0] lock_set,

    // BUSY POLL
    input  logic                  poll_port_free,
    output logic                  poll_valid,
    output logic [   SetBits-1:0] poll_set,
    input  logic [FilterWays-1:0] poll_busy,
    output logic                  poll_hold,       // keep the poll lane empty next cycle

    // SET CLEAR
    output logic               clear_valid,
    output logic [SetBits-1:0] clear_set,
    input  logic               clear_fire,

    ak_setinv_if.filter setinv,
    ak_elog_if.src      elog
);

  localparam int unsigned EntryIndexWidth = $clog2(LockEntries);
  localparam int unsigned StarveWidth = 3;
  localparam logic [NumHosts-1:0] HostMask = NumHosts'((1 << HOSTS) - 1);

  lock_state_e [LockEntries-1:0]              state_q;
  logic        [LockEntries-1:0][SetBits-1:0] set_q;
  lock_state_e [LockEntries-1:0]              state_next;

  logic        [LockEntries-1:0]              idle;
  logic        [LockEntries-1:0]              draining;
  logic        [LockEntries-1:0]              ready;
  logic        [LockEntries-1:0]              sending;
  logic        [LockEntries-1:0]              waiting;
  logic        [LockEntries-1:0]              clearing;

  always_comb begin
    for (int entry = 0; entry < LockEntries; entry++) begin
      idle[entry]     = state_q[entry] == LockIdle;
      draining[entry] = state_q[entry] == LockDrain;
      ready[entry]    = state_q[entry] == LockReady;
      sending[entry]  = state_q[entry] == LockSend;
      waiting[entry]  = state_q[entry] == LockWait;
      clearing[entry] = state_q[entry] == LockClear;
    end
  end

  assign lock_valid = ~idle;
  assign lock_set   = set_q;

  // ALLOCATION
  // One set is locked a cycle. A second uncorrectable set in the same cycle,
  // or one that finds the table full, is only refused, and its retry locks
  // it once an entry is free.
  logic                   alloc_request;
  logic [    SetBits-1:0] alloc_set;
  logic [LockEntries-1:0] alloc_grant;
  logic                   alloc_fire;

  assign alloc_request = lock_request != '0;
  assign alloc_set     = lock_request[0] ? lock_request_set[0] : lock_request_set[1];

  always_comb begin
    alloc_grant = '0;
    for (int entry = LockEntries - 1; entry >= 0; entry--) begin
      if (idle[entry]) begin
        alloc_grant = '0;
        alloc_grant[entry] = alloc_request;
      end
    end
  end

  assign alloc_fire = alloc_grant != '0;

  // BUSY POLL
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    LockEntries-1:0] poll_grant;  // the index is used instead
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EntryIndexWidth-1:0] poll_index;
  logic                       poll_pending_q;
  logic [EntryIndexWidth-1:0] poll_entry_q;
  logic                       poll_clear_q;
  logic [    StarveWidth-1:0] starve_q;

  ak_rr_arb #(
      .NUM_REQ(LockEntries)
  ) u_poll_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (draining),
      .advance    (poll_valid),
      .grant      (poll_grant),
      .grant_index(poll_index)
  );

  assign poll_valid = (draining != '0) && poll_port_free;
  assign poll_set   = set_q[poll_index];
  assign poll_hold  = starve_q == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poll_pending_q <= 1'b0;
      starve_q       <= '0;
    end else begin
      poll_pending_q <= poll_valid;
      if (poll_valid || (draining == '0)) begin
        starve_q <= '0;
      end else if (starve_q != '1) begin
        starve_q <= starve_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poll_entry_q <= '0;
      poll_clear_q <= 1'b0;
    end else if (poll_valid) begin
      poll_entry_q <= poll_index;
      poll_clear_q <= poll_busy == '0;
    end
  end

  // ENGINE REQUEST
  // Every entry has its own context in the engine, named by the entry index,
  // so the INV_SETs of different sets are out at once. One request is on the
  // port at a time.
  logic                   port_busy;
  logic [LockEntries-1:0] start_grant;
  logic [LockEntries-1:0] clear_grant;
  logic [LockEntries-1:0] done_hit;

  assign port_busy = sending != '0;

  always_comb begin
    start_grant = '0;
    clear_grant = '0;
    for (int entry = LockEntries - 1; entry >= 0; entry--) begin
      if (ready[entry]) begin
        start_grant        = '0;
        start_grant[entry] = !port_busy;
      end
      if (clearing[entry]) begin
        clear_grant        = '0;
        clear_grant[entry] = 1'b1;
      end
    end
  end

  always_comb begin
    setinv.req       = '0;
    setinv.req.hosts = HostMask;
    for (int entry = 0; entry < LockEntries; entry++) begin
      if (sending[entry]) begin
        setinv.req.id  = SetInvIdWidth'(entry);
        setinv.req.set = FilterSetWidthMax'(set_q[entry]);
      end
    end
  end

  assign setinv.req_valid = port_busy;

  // The engine's context of an entry is current from the accept of its
  // request until the set is rewritten.
  assign setinv.held = SetInvLive'(waiting | clearing);

  always_comb begin
    for (int entry = 0; entry < LockEntries; entry++) begin
      done_hit[entry] = setinv.done_valid && setinv.done_id == SetInvIdWidth'(entry);
    end
  end

  // SET CLEAR
  // The clear claims its bank a cycle ahead from a register, so the issue
  // logic sees the claim without the entry select in front of it. The claim
  // holds until no lane writes the bank in the same cycle.
  logic                   clear_valid_q;
  logic [    SetBits-1:0] clear_set_q;
  logic [LockEntries-1:0] clear_entry_q;
  logic [LockEntries-1:0] clear_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_valid_q <= 1'b0;
    end else if (!clear_valid_q || clear_fire) begin
      clear_valid_q <= clear_pick != '0;
    end
  end

  assign clear_pick = clear_grant & ~(clear_entry_q &{LockEntries{clear_valid_q}});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_entry_q <= '0;
      clear_set_q   <= '0;
    end else if (!clear_valid_q || clear_fire) begin
      clear_entry_q <= clear_pick;
      for (int entry = 0; entry < LockEntries; entry++) begin
        if (clear_pick[entry]) begin
          clear_set_q <= set_q[entry];
        end
      end
    end
  end

  assign clear_valid = clear_valid_q;
  assign clear_set   = clear_set_q;

  // ENTRY STATES
  always_comb begin
    state_next = state_q;
    for (int entry = 0; entry < LockEntries; entry++) begin
      unique case (state_q[entry])
        LockIdle: begin
          if (alloc_grant[entry]) begin
            state_next[entry] = LockDrain;
          end
        end
        LockDrain: begin
          if (poll_pending_q && poll_clear_q && (poll_entry_q == EntryIndexWidth'(entry))) begin
            state_next[entry] = LockReady;
          end
        end
        LockReady: begin
          if (start_grant[entry]) begin
            state_next[entry] = LockSend;
          end
        end
        LockSend: begin
          if (setinv.req_ready) begin
            state_next[entry] = LockWait;
          end
        end
        LockWait: begin
          if (done_hit[entry]) begin
            state_next[entry] = LockClear;
          end
        end
        LockClear: begin
          if (clear_fire && clear_entry_q[entry]) begin
            state_next[entry] = LockIdle;
          end
        end
        default: begin
          state_next[entry] = LockIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {LockEntries{LockIdle}};
    end else begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_q <= '0;
    end else begin
      for (int entry = 0; entry < LockEntries; entry++) begin
        if (alloc_grant[entry]) begin
          set_q[entry] <= alloc_set;
        end
      end
    end
  end

  // Hosts that timed out are dropped with the rest of the set.
  logic unused_timed_out;

  assign unused_timed_out = ^setinv.done_timed_out;

  // ERROR LOG
  // One report per locked set. A report that finds the queue full is counted
  // as lost.
  logic [SetBits-1:0] report_set;
  logic               report_push_ready;
  logic               lost_q;

  ak_fifo #(
      .WIDTH(SetBits),
      .DEPTH(LockEntries)
  ) u_reports (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(alloc_fire),
      .push_ready(report_push_ready),
      .push_data (alloc_set),
      .pop_valid (elog.valid),
      .pop_ready (elog.ready),
      .pop_data  (report_set),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     (),                   // push_ready tells full
      .full      (),
      .empty     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else begin
      lost_q <= alloc_fire && !report_push_ready;
    end
  end

  // The address of an internal error is the DPA of the set.
  always_comb begin
    elog.entry          = '0;
    elog.entry.class_id = ElogFilterEcc;
    elog.entry.source   = SrcInternal;
    elog.entry.addr     = HostAddrWidth'({report_set, LineOffsetWidth'(0)});
  end

  assign elog.lost = lost_q;

endmodule
