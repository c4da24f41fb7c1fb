// Assertions that a page with waiters keeps its later lookups in the list that holds them.
module ak_bias_waiter_chk
  import ak_pkg::*, ak_bias_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [DpaGranuleWidth-1:0] table_size,

    // LOOKUPS AND ANSWERS
    input logic         [NumLanes-1:0]                    lookup_valid,
    input logic         [NumLanes-1:0][PageAddrWidth-1:0] lookup_page,
    input bias_lookup_e [NumLanes-1:0]                    result,
    input logic         [NumLanes-1:0][BiasFillWidth-1:0] result_fill,
    input logic         [NumLanes-1:0][BiasLockWidth-1:0] result_lock,

    // RESOLVES AND VERDICTS
    input logic                             resolve_valid,
    input logic                             resolve_on_lock,
    input logic         [BiasFillWidth-1:0] resolve_fill,
    input logic         [BiasLockWidth-1:0] resolve_lock,
    input logic         [PageAddrWidth-1:0] resolve_page,
    input bias_lookup_e                     verdict,
    input logic         [BiasLockWidth-1:0] verdict_lock
);

  localparam int unsigned CountWidth = WaiterCountWidth;

  // ANSWERS
  // A lookup is decided in the next cycle and answered from a register one
  // cycle later. Pages past the table size of the decision are answered
  // BiasHost whatever waits on them.
  logic [NumLanes-1:0]                    decided_q;
  logic [NumLanes-1:0]                    answered_q;
  logic [NumLanes-1:0][PageAddrWidth-1:0] decided_page_q;
  logic [NumLanes-1:0][PageAddrWidth-1:0] answered_page_q;
  logic [NumLanes-1:0]                    decided_in_table_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_q  <= '0;
      answered_q <= '0;
    end else begin
      decided_q  <= lookup_valid;
      answered_q <= decided_q;
    end
  end

  always_ff @(posedge clk) begin
    decided_page_q  <= lookup_page;
    answered_page_q <= decided_page_q;
    for (int lane = 0; lane < NumLanes; lane++) begin
      decided_in_table_q[lane] <= page_in_table(table_size, decided_page_q[lane]);
    end
  end

  // VERDICTS
  // A verdict answers the resolve of the cycle before.
  logic                     resolved_q;
  logic                     resolved_on_lock_q;
  logic [BiasFillWidth-1:0] resolved_fill_q;
  logic [BiasLockWidth-1:0] resolved_lock_q;
  logic [PageAddrWidth-1:0] resolved_page_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resolved_q <= 1'b0;
    end else begin
      resolved_q <= resolve_valid;
    end
  end

  always_ff @(posedge clk) begin
    resolved_on_lock_q <= resolve_on_lock;
    resolved_fill_q    <= resolve_fill;
    resolved_lock_q    <= resolve_lock;
    resolved_page_q    <= resolve_page;
  end

  // WAITERS PER LIST
  // A fill list holds waiters of one table line, a lock list of one page.
  // The pages of a fill list are kept until the list is empty.
  logic [BiasFillBuffers-1:0][    CountWidth-1:0] fill_count_q;
  logic [BiasFillBuffers-1:0][TableLineWidth-1:0] fill_line_q;
  logic [BiasFillBuffers-1:0][  PagesPerLine-1:0] fill_pages_q;
  logic [      BiasLocks-1:0][    CountWidth-1:0] lock_count_q;
  logic [      BiasLocks-1:0][ PageAddrWidth-1:0] lock_page_q;

  function automatic logic fill_holds(logic [CountWidth-1:0] count, logic [TableLineWidth-1:0] line,
                                      logic [PagesPerLine-1:0] pages,
                                      logic [PageAddrWidth-1:0] page);
    return count != '0 && line == table_line_of(page) && pages[page_index_of(page)];
  endfunction

  // EVENTS OF THIS CYCLE
  logic                                   fill_leave;
  logic                                   lock_leave;
  logic                                   move;
  logic [NumLanes-1:0]                    fill_join;
  logic [NumLanes-1:0]                    lock_join;
  logic [NumLanes-1:0]                    waited_on_fill;  // the page has waiters in a fill list
  logic [NumLanes-1:0]                    waited_on_lock;  // in a lock list only
  logic [NumLanes-1:0][BiasFillWidth-1:0] waited_fill;
  logic [NumLanes-1:0][BiasLockWidth-1:0] waited_lock;
  logic [NumLanes-1:0]                    fill_answer_kept;
  logic [NumLanes-1:0]                    lock_answer_kept;
  logic [NumLanes-1:0]                    fill_line_kept;
  logic [NumLanes-1:0]                    lock_page_kept;
  logic                                   move_page_kept;
  logic                                   move_to_held_lock;
  logic                                   move_to_lock_kept;
  logic                                   leave_from_waiters;

  always_comb begin
    logic                     locked;
    logic [BiasLockWidth-1:0] locked_by;

    fill_leave = resolved_q && !resolved_on_lock_q &&
        verdict inside {BiasHost, BiasDevice, BiasLocked};
    lock_leave = resolved_q && resolved_on_lock_q && verdict inside {BiasHost, BiasDevice};
    move = fill_leave && verdict == BiasLocked;
    leave_from_waiters = !(fill_leave && fill_count_q[resolved_fill_q] == '0) &&
        !(lock_leave && lock_count_q[resolved_lock_q] == '0);

    // A fill list's waiter of a page that has waiters in a lock list goes to
    // the tail of that lock, never to a link.
    locked = 1'b0;
    locked_by = '0;
    for (int lock = 0; lock < BiasLocks; lock++) begin
      if (lock_count_q[lock] != '0 && lock_page_q[lock] == resolved_page_q) begin
        locked    = 1'b1;
        locked_by = BiasLockWidth'(lock);
      end
    end
    move_to_held_lock = resolved_q && !resolved_on_lock_q && locked;
    move_to_lock_kept = verdict == BiasMiss || (verdict == BiasLocked && verdict_lock == locked_by);
    move_page_kept = !(move && lock_count_q[verdict_lock] != '0 &&
                       lock_page_q[verdict_lock] != resolved_page_q);

    for (int lane = 0; lane < NumLanes; lane++) begin
      fill_join[lane] = answered_q[lane] && result[lane] == BiasMiss;
      lock_join[lane] = answered_q[lane] && result[lane] == BiasLocked;
    end

    // Lane 1 sees lane 0's join of the same cycle.
    for (int lane = 0; lane < NumLanes; lane++) begin
      waited_on_fill[lane] = 1'b0;
      waited_on_lock[lane] = 1'b0;
      waited_fill[lane]    = '0;
      waited_lock[lane]    = '0;
      for (int fill = 0; fill < BiasFillBuffers; fill++) begin
        if (fill_holds(
                fill_count_q[fill], fill_line_q[fill], fill_pages_q[fill], answered_page_q[lane]
            ) || (lane > 0 && fill_join[0] && result_fill[0] == BiasFillWidth'(fill) &&
                  answered_page_q[0] == answered_page_q[lane])) begin
          waited_on_fill[lane] = 1'b1;
          waited_fill[lane]    = BiasFillWidth'(fill);
        end
      end
      for (int lock = 0; lock < BiasLocks; lock++) begin
        if ((lock_count_q[lock] != '0 && lock_page_q[lock] == answered_page_q[lane]) ||
            (lane > 0 && lock_join[0] && result_lock[0] == BiasLockWidth'(lock) &&
             answered_page_q[0] == answered_page_q[lane])) begin
          waited_on_lock[lane] = !waited_on_fill[lane];
          waited_lock[lane]    = BiasLockWidth'(lock);
        end
      end
      waited_on_fill[lane] = waited_on_fill[lane] && decided_in_table_q[lane];
      waited_on_lock[lane] = waited_on_lock[lane] && decided_in_table_q[lane];

      // A locked page still waited on in its fill buffer is answered with the
      // buffer, whose verdicts then move it behind the lock's waiters.
      fill_answer_kept[lane] = result[lane] == BiasMiss && result_fill[lane] == waited_fill[lane];
      lock_answer_kept[lane] = result[lane] == BiasMiss ||
          (result[lane] == BiasLocked && result_lock[lane] == waited_lock[lane]);

      fill_line_kept[lane] = !(fill_join[lane] && fill_count_q[result_fill[lane]] != '0 &&
                               fill_line_q[result_fill[lane]] != table_line_of(
          answered_page_q[lane]));
      lock_page_kept[lane] = !(lock_join[lane] && lock_count_q[result_lock[lane]] != '0 &&
                               lock_page_q[result_lock[lane]] != answered_page_q[lane]);
    end
  end

  // LIST UPDATE
  // The lists an answer or a move joins, and the list a verdict leaves.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_count_q <= '0;
      lock_count_q <= '0;
    end else begin
      for (int fill = 0; fill < BiasFillBuffers; fill++) begin
        logic [CountWidth-1:0] kept;
        logic [CountWidth-1:0] added;
        kept  = fill_count_q[fill] -
            CountWidth'(fill_leave && resolved_fill_q == BiasFillWidth'(fill));
        added = '0;
        for (int lane = 0; lane < NumLanes; lane++) begin
          added = added + CountWidth'(fill_join[lane] && result_fill[lane] == BiasFillWidth'(fill));
        end
        fill_count_q[fill] <= kept + added;
      end
      for (int lock = 0; lock < BiasLocks; lock++) begin
        logic [CountWidth-1:0] kept;
        logic [CountWidth-1:0] added;
        kept  = lock_count_q[lock] -
            CountWidth'(lock_leave && resolved_lock_q == BiasLockWidth'(lock));
        added = CountWidth'(move && verdict_lock == BiasLockWidth'(lock));
        for (int lane = 0; lane < NumLanes; lane++) begin
          added = added + CountWidth'(lock_join[lane] && result_lock[lane] == BiasLockWidth'(lock));
        end
        lock_count_q[lock] <= kept + added;
      end
    end
  end

  // A list that empties in this cycle keeps only the pages of its new
  // waiters.
  always_ff @(posedge clk) begin
    for (int fill = 0; fill < BiasFillBuffers; fill++) begin
      logic [PagesPerLine-1:0] pages;
      if (fill_count_q[fill] ==
          CountWidth'(fill_leave && resolved_fill_q == BiasFillWidth'(fill))) begin
        pages = '0;
      end else begin
        pages = fill_pages_q[fill];
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (fill_join[lane] && result_fill[lane] == BiasFillWidth'(fill)) begin
          pages[page_index_of(answered_page_q[lane])] = 1'b1;
          fill_line_q[fill] <= table_line_of(answered_page_q[lane]);
        end
      end
      fill_pages_q[fill] <= pages;
    end
    for (int lock = 0; lock < BiasLocks; lock++) begin
      if (move && verdict_lock == BiasLockWidth'(lock)) begin
        lock_page_q[lock] <= resolved_page_q;
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lock_join[lane] && result_lock[lane] == BiasLockWidth'(lock)) begin
          lock_page_q[lock] <= answered_page_q[lane];
        end
      end
    end
  end

  // ASSERTIONS
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    waited_page_keeps_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        answered_q[lane] && waited_on_fill[lane] |-> fill_answer_kept[lane])
    else $error("bias: lane %0d answer leaves the fill list of its page's waiters", lane);

    waited_page_keeps_lock :
    assert property (@(posedge clk) disable iff (!rst_n)
        answered_q[lane] && waited_on_lock[lane] |-> lock_answer_kept[lane])
    else $error("bias: lane %0d answer leaves the lock list of its page's waiters", lane);

    fill_list_one_line :
    assert property (@(posedge clk) disable iff (!rst_n) fill_line_kept[lane])
    else $error("bias: lane %0d joins a fill list of another table line", lane);

    lock_list_one_page :
    assert property (@(posedge clk) disable iff (!rst_n) lock_page_kept[lane])
    else $error("bias: lane %0d joins a lock list of another page", lane);

    waited_fill_page_asked_again :
    cover property (@(posedge clk) disable iff (!rst_n) answered_q[lane] && waited_on_fill[lane]);

    waited_lock_page_asked_again :
    cover property (@(posedge clk) disable iff (!rst_n)
        answered_q[lane] && waited_on_lock[lane] && result[lane] == BiasLocked);

    waited_lock_page_on_fill :
    cover property (@(posedge clk) disable iff (!rst_n)
        answered_q[lane] && waited_on_lock[lane] && result[lane] == BiasMiss);
  end

  waited_fill_moves_to_lock :
  assert property (@(posedge clk) disable iff (!rst_n) move_to_held_lock |-> move_to_lock_kept)
  else $error("bias: a fill waiter leaves for a link while its page has lock waiters");

  moved_waiter_lock_page :
  assert property (@(posedge clk) disable iff (!rst_n) move_page_kept)
  else $error("bias: a fill waiter moves to a lock list of another page");

  leave_counted_waiter :
  assert property (@(posedge clk) disable iff (!rst_n) leave_from_waiters)
  else $error("bias: a verdict takes a waiter from a list that holds none");

endmodule
