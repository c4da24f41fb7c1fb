// Assertions bound into ak_bias_unit.
module ak_bias_unit_chk
  import ak_pkg::*, ak_bias_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LOOKUPS AND RESOLVES
    input logic [       NumLanes-1:0] lookup_valid,
    input logic [       NumLanes-1:0] lookup_cacheable,
    input logic [       NumLanes-1:0] lookup_ready,
    input logic [       NumLanes-1:0] cacheable_ready,
    input logic                       steal_q,
    input logic                       resolve_valid,
    input logic                       resolve_on_lock,
    input logic [  BiasFillWidth-1:0] resolve_fill,
    input logic [  BiasLockWidth-1:0] resolve_lock,
    input logic [BiasFillBuffers-1:0] fill_release_list,
    input logic [      BiasLocks-1:0] lock_release_list,

    // FILL BUFFERS
    input fill_state_e [BiasFillBuffers-1:0]                       fill_state,
    input logic        [BiasFillBuffers-1:0][  TableLineWidth-1:0] fill_line,
    input logic        [BiasFillBuffers-1:0][    PagesPerLine-1:0] fill_mask,
    input logic        [BiasFillBuffers-1:0][WaiterCountWidth-1:0] fill_waiters,
    input logic        [       NumLanes-1:0]                       fill_alloc_valid,
    input logic        [       NumLanes-1:0][   BiasFillWidth-1:0] fill_alloc_slot,
    input logic                                                    fill_release_valid,
    input logic        [  BiasFillWidth-1:0]                       fill_release_slot,

    // LOCKS
    input lock_state_e [     BiasLocks-1:0]                       lock_state,
    input logic        [     BiasLocks-1:0][   PageAddrWidth-1:0] lock_page,
    input logic        [     BiasLocks-1:0][WaiterCountWidth-1:0] lock_waiters,
    input logic        [ LockTakePorts-1:0]                       lock_take_valid,
    input logic        [ LockTakePorts-1:0][   BiasLockWidth-1:0] lock_take_slot,
    input logic                                                   lock_release_valid,
    input logic        [ BiasLockWidth-1:0]                       lock_release_slot,
    input logic        [LockCountWidth-1:0]                       queue_count,

    // SEQUENCER
    input seq_state_e                           seq_state,
    input logic       [      BiasLockWidth-1:0] seq_slot,
    input logic       [      PageAddrWidth-1:0] seq_page,
    input logic       [FlipSnoopCountWidth-1:0] inv_in_use,
    input logic                                 cache_write_fill,
    input logic                                 cache_write_valid,
    input logic                                 seq_port_held,

    // HANDSHAKES
    input logic                             drain_valid,
    input logic                             drain_ready,
    input logic        [ PageAddrWidth-1:0] drain_page,
    input logic                             probe_valid,
    input logic                             probe_ready,
    input logic        [ LineAddrWidth-1:0] probe_line,
    input logic                             probe_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [ LineAddrWidth-1:0] probe_done_line,   // page bits only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             inv_valid,
    input logic                             inv_ready,
    input logic        [ LineAddrWidth-1:0] inv_line,
    input logic                             inv_done_valid,
    input logic                             rd_valid,
    input logic                             rd_ready,
    input logic        [ LineAddrWidth-1:0] rd_line,
    input logic        [ BiasFillWidth-1:0] rd_id,
    input logic                             rsp_valid,
    input logic        [ BiasFillWidth-1:0] rsp_id,
    input logic                             wr_valid,
    input logic                             wr_ready,
    input logic        [ LineAddrWidth-1:0] wr_line,
    input logic        [     LineBytes-1:0] wr_strobe,
    input logic        [TableByteWidth-1:0] wr_byte,
    input logic                             elog_valid,
    input logic                             elog_ready,
    input elog_entry_t                      elog_entry,

    // WRITE-BACKS OF BAD READS
    input logic [  DpaGranuleWidth-1:0] table_base,
    input logic                         clear_active,
    input logic                         rewrite_push,
    input logic [RewriteCountWidth-1:0] rewrite_pending,
    input logic                         rewrite_busy,
    input logic                         wr_done_valid
);

  // LANE READY
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    lookup_when_ready :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_valid[lane] |-> lookup_ready[lane])
    else $error("bias lookup on lane %0d while not ready", lane);

    cacheable_when_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[lane] && lookup_cacheable[lane] |-> cacheable_ready[lane])
    else $error("cacheable bias lookup on lane %0d while not ready", lane);
  end

  steal_keeps_lane0_free :
  assert property (@(posedge clk) disable iff (!rst_n) steal_q |-> !lookup_valid[0])
  else $error("lane 0 lookup in a cycle the sequencer reads the cache");

  // RESOLVE
  resolve_releasing_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve_valid |-> (resolve_on_lock ? lock_release_list[resolve_lock] :
                                           fill_release_list[resolve_fill]))
  else $error("resolve of a waiter list that is not being released");

  // FILL BUFFERS
  for (genvar slot = 0; slot < BiasFillBuffers; slot++) begin : g_fill
    free_fill_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_state[slot] == FillFree |-> fill_waiters[slot] == '0 && fill_mask[slot] == '0)
    else $error("free fill buffer %0d holds waiters", slot);

    for (genvar other = slot + 1; other < BiasFillBuffers; other++) begin : g_other
      one_fill_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          fill_state[slot] != FillFree && fill_state[other] != FillFree |->
          fill_line[slot] != fill_line[other])
      else $error("fill buffers %0d and %0d read one table line", slot, other);
    end
  end

  fill_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_alloc_valid[0] |-> fill_state[fill_alloc_slot[0]] == FillFree)
  else $error("lane 0 allocated a busy fill buffer");

  fill_alloc_free1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_alloc_valid[1] |-> fill_state[fill_alloc_slot[1]] == FillFree &&
      !(fill_alloc_valid[0] && fill_alloc_slot[0] == fill_alloc_slot[1]))
  else $error("lane 1 allocated a busy fill buffer");

  // Waiters are tracker entries, so no list can count more of them.
  for (genvar slot = 0; slot < BiasFillBuffers; slot++) begin : g_fill_bound
    fill_waiters_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_waiters[slot] <= WaiterCountWidth'(MaxTrackers))
    else $error("fill buffer %0d counts more waiters than tracker entries", slot);
  end

  for (genvar slot = 0; slot < BiasLocks; slot++) begin : g_lock_bound
    lock_waiters_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_waiters[slot] <= WaiterCountWidth'(MaxTrackers))
    else $error("lock %0d counts more waiters than tracker entries", slot);
  end

  fill_release_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_release_valid |-> fill_waiters[fill_release_slot] != '0)
  else $error("fill buffer waiter count underflow");

  rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> fill_state[rsp_id] == FillWait)
  else $error("table read data for fill buffer %0d with no read outstanding", rsp_id);

  // LOCKS
  for (genvar slot = 0; slot < BiasLocks; slot++) begin : g_lock
    free_lock_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_state[slot] == LockFree |-> lock_waiters[slot] == '0)
    else $error("free lock %0d holds waiters", slot);

    for (genvar other = slot + 1; other < BiasLocks; other++) begin : g_other
      one_lock_per_page :
      assert property (@(posedge clk) disable iff (!rst_n)
          lock_state[slot] != LockFree && lock_state[other] != LockFree |->
          lock_page[slot] != lock_page[other])
      else $error("locks %0d and %0d hold one page", slot, other);
    end
  end

  for (genvar port = 0; port < LockTakePorts; port++) begin : g_take
    take_free_lock :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_take_valid[port] |-> lock_state[lock_take_slot[port]] == LockFree)
    else $error("lock take port %0d took a busy entry", port);
  end

  lock_release_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_release_valid |-> lock_waiters[lock_release_slot] != '0)
  else $error("lock waiter count underflow");

  queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= LockCountWidth'(BiasLocks))
  else $error("device-to-host queue overflow");

  // SEQUENCER
  seq_holds_its_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state != SeqIdle |-> lock_state[seq_slot] == LockHeld && lock_page[seq_slot] == seq_page)
  else $error("flip runs without holding its page lock");

  snoop_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_in_use <= FlipSnoopCountWidth'(FlipSnoopsMax))
  else $error("flip uses more than %0d snoop entries", FlipSnoopsMax);

  table_write_after_recalls :
  assert property (@(posedge clk) disable iff (!rst_n) seq_state == SeqWrite |-> inv_in_use == '0)
  else $error("table byte written with recalls outstanding");

  probe_on_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_valid || inv_valid |-> seq_state == SeqProbe &&
      probe_line[LineAddrWidth-1:LinesPerPageWidth] == seq_page &&
      inv_line[LineAddrWidth-1:LinesPerPageWidth] == seq_page)
  else $error("probe or recall outside the flipping page");

  probe_answer_on_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_done_valid |-> seq_state == SeqProbe &&
      probe_done_line[LineAddrWidth-1:LinesPerPageWidth] == seq_page)
  else $error("probe answer outside the flipping page");

  recall_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) inv_done_valid |-> inv_in_use != '0)
  else $error("recall done with no recall outstanding");

  cache_port_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_write_valid && cache_write_fill |-> !seq_port_held)
  else $error("fill wrote the cache while the sequencer held it");

  // HANDSHAKES
  drain_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && !drain_ready |=> drain_valid && $stable(
      drain_page
  ))
  else $error("drain request changed while refused");

  probe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_valid && !probe_ready |=> probe_valid && $stable(
      probe_line
  ))
  else $error("probe changed while refused");

  inv_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid && !inv_ready |=> inv_valid && $stable(
      inv_line
  ))
  else $error("recall changed while refused");

  read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_line
  ) && $stable(
      rd_id
  ))
  else $error("table read changed while refused");

  write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_line
  ) && $stable(
      wr_strobe
  ) && $stable(
      wr_byte
  ))
  else $error("table write changed while refused");

  elog_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      elog_valid && !elog_ready |=> elog_valid && $stable(
      elog_entry
  ))
  else $error("error report changed while refused");

  // ANSWER REGISTER
  // The tracker links a request one cycle after its answer is decided. A
  // request decided in the cycle a lock is taken, without seeing it, has
  // therefore linked before the drain of the page, and a list still catches
  // arrivals in the cycle after its last waiter left.
  logic [BiasLocks-1:0][1:0] lock_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_age_q <= '0;
    end else begin
      for (int slot = 0; slot < BiasLocks; slot++) begin
        logic taken;
        taken = 1'b0;
        for (int port = 0; port < LockTakePorts; port++) begin
          if (lock_take_valid[port] && (lock_take_slot[port] == BiasLockWidth'(slot))) begin
            taken = 1'b1;
          end
        end
        if (taken) begin
          lock_age_q[slot] <= '0;
        end else if (lock_age_q[slot] != 2'd3) begin
          lock_age_q[slot] <= lock_age_q[slot] + 2'd1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < BiasLocks; slot++) begin : g_answer_lock
    drain_after_answered_links :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_valid && (lock_state[slot] != LockFree) && (lock_page[slot] == drain_page) |->
        lock_age_q[slot] != 2'd0)
    else $error("drain of page %h in the cycle after its lock %0d was taken", drain_page, slot);

    lock_catches_after_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_release_valid && (lock_release_slot == BiasLockWidth'(slot)) |=>
        lock_state[slot] != LockFree)
    else $error("lock %0d freed in the cycle after a waiter left it", slot);
  end

  for (genvar slot = 0; slot < BiasFillBuffers; slot++) begin : g_answer_fill
    fill_catches_after_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_release_valid && (fill_release_slot == BiasFillWidth'(slot)) |=>
        fill_state[slot] != FillFree)
    else $error("fill buffer %0d freed in the cycle after a waiter left it", slot);
  end

  // WRITE-BACKS OF BAD READS
  // The checker keeps its own queue of owed write-backs, each with the
  // address its read used, and the table writes issued since it was owed.
  localparam int unsigned OtherWritesMax = 2 * BiasRewrites - 1;
  localparam int unsigned OtherWritesWidth = $clog2(OtherWritesMax + 2);

  logic [BiasFillBuffers-1:0][   LineAddrWidth-1:0] read_address_q;
  logic [   BiasRewrites-1:0]                       owed_q;
  logic [   BiasRewrites-1:0][   LineAddrWidth-1:0] owed_address_q;
  logic [   BiasRewrites-1:0][OtherWritesWidth-1:0] owed_writes_q;
  logic [   RewriteWidth-1:0]                       owed_head_q;
  logic [   RewriteWidth-1:0]                       owed_tail_q;
  logic                                             owed_issued_q;
  logic                                             read_fire;
  logic                                             table_write_fire;
  logic                                             rewrite_fire;
  logic                                             rewrite_response;

  assign read_fire        = rd_valid && rd_ready;
  assign table_write_fire = wr_valid && wr_ready && !clear_active;
  assign rewrite_fire     = table_write_fire && rewrite_busy;
  assign rewrite_response = wr_done_valid && !clear_active && owed_issued_q;

  always_ff @(posedge clk) begin
    if (read_fire) begin
      read_address_q[rd_id] <= rd_line;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q        <= '0;
      owed_head_q   <= '0;
      owed_tail_q   <= '0;
      owed_issued_q <= 1'b0;
      owed_writes_q <= '0;
    end else begin
      for (int entry = 0; entry < BiasRewrites; entry++) begin
        if (table_write_fire && owed_q[entry] &&
            !(rewrite_fire && (owed_head_q == RewriteWidth'(entry))) &&
            !(owed_issued_q && (owed_head_q == RewriteWidth'(entry)))) begin
          owed_writes_q[entry] <= owed_writes_q[entry] + 1'b1;
        end
      end
      if (rewrite_push) begin
        owed_q[owed_tail_q]         <= 1'b1;
        owed_address_q[owed_tail_q] <= read_address_q[rsp_id];
        owed_writes_q[owed_tail_q]  <= '0;
        owed_tail_q                 <= owed_tail_q + 1'b1;
      end
      if (rewrite_fire) begin
        owed_issued_q <= 1'b1;
      end
      if (rewrite_response) begin
        owed_q[owed_head_q] <= 1'b0;
        owed_head_q         <= owed_head_q + 1'b1;
        owed_issued_q       <= 1'b0;
      end
    end
  end

  rewrite_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewrite_push |-> rewrite_pending < RewriteCountWidth'(BiasRewrites) && rsp_valid)
  else $error("bad table read with every write-back entry in use");

  rewrite_to_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewrite_fire |-> owed_q[owed_head_q] && !owed_issued_q &&
      wr_line == owed_address_q[owed_head_q] && wr_byte == '0)
  else
    $error(
        "write-back of table line %h, expected zeros at %h, the oldest bad read",
        wr_line,
        owed_address_q[owed_head_q]
    );

  one_rewrite_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_issued_q |-> rewrite_busy && !table_write_fire)
  else $error("table write issued while a write-back waits for its response");

  for (genvar entry = 0; entry < BiasRewrites; entry++) begin : g_rewrite
    read_after_rewrite :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_fire && owed_q[entry] |-> rd_line != owed_address_q[entry])
    else $error("table line %h read again before the response of its write-back", rd_line);

    rewrite_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        owed_q[entry] |-> owed_writes_q[entry] <= OtherWritesWidth'(OtherWritesMax))
    else
      $error(
          "write-back of table line %h waited for more than %0d table writes",
          owed_address_q[entry],
          OtherWritesMax
      );
  end

  // A fill buffer whose line has a write-back owed at the same address is
  // held back, which is the case that the read assertion above is about.
  logic read_held_back;

  always_comb begin
    read_held_back = 1'b0;
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      for (int entry = 0; entry < BiasRewrites; entry++) begin
        if ((fill_state[slot] == FillRead) && owed_q[entry] && (table_address(
                table_base, fill_line[slot]
            ) == owed_address_q[entry])) begin
          read_held_back = 1'b1;
        end
      end
    end
  end

  read_held_behind_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) read_held_back ##1 read_held_back);

endmodule
