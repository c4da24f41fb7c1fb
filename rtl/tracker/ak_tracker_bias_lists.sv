// Fill and lock lists of entries waiting for their page's bias, and the walk that releases them.
module ak_tracker_bias_lists
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter  int unsigned TRACKERS   = 256,
    localparam int unsigned NumLists   = BiasFillBuffers + BiasLocks,
    localparam int unsigned CountWidth = EntryWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // ARRIVALS FROM THE LINK STAGE
    input logic         [NumLanes-1:0]                    stage_wait,
    input logic         [NumLanes-1:0][   EntryWidth-1:0] stage_entry,
    input bias_lookup_e [NumLanes-1:0]                    stage_result,
    input logic         [NumLanes-1:0][BiasFillWidth-1:0] stage_fill,
    input logic         [NumLanes-1:0][BiasLockWidth-1:0] stage_lock,

    // WALK
    input  logic                                              walk_hold,  // leave lane 1's next slot free
    input  logic         [BiasFillBuffers-1:0]                fill_release,
    input  logic         [      BiasLocks-1:0]                lock_release,
    input  alloc_req_t   [       TRACKERS-1:0]                entry_req,
    output logic                                              resolve_valid,
    output logic                                              resolve_on_lock,
    output logic         [  BiasFillWidth-1:0]                resolve_fill,
    output logic         [  BiasLockWidth-1:0]                resolve_lock,
    output logic         [  PageAddrWidth-1:0]                resolve_page,
    output logic                                              resolve_cacheable,
    input  bias_lookup_e                                      verdict,
    input  logic         [  BiasLockWidth-1:0]                verdict_lock,

    // WAITER WITH A VERDICT IN THIS CYCLE
    output logic                  release_pending,  // lane 1's slot is kept for its link
    output logic                  release_link,
    output logic                  release_device,
    output logic                  release_move,     // moved to the tail of a lock list
    output logic [EntryWidth-1:0] release_entry,
    output alloc_req_t            release_req,

    output logic [NumLists-1:0][CountWidth-1:0] list_count,
    output logic [NumLists-1:0][EntryWidth-1:0] list_head
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);
  localparam int unsigned ListWidth = $clog2(NumLists);
  localparam int unsigned NumAppends = 1 + NumLanes;  // moved waiter, lane 0, lane 1

  // The list state is kept for every list number, so no index passes the
  // end of an array. The numbers past the last lock list are never used.
  localparam int unsigned ListSlots = 1 << ListWidth;

  function automatic logic [ListWidth-1:0] fill_list(logic [BiasFillWidth-1:0] fill);
    return ListWidth'(fill);
  endfunction

  function automatic logic [ListWidth-1:0] lock_list(logic [BiasLockWidth-1:0] lock);
    return ListWidth'(BiasFillBuffers) + ListWidth'(lock);
  endfunction

  logic [ ListSlots-1:0][EntryWidth-1:0] head_q;
  logic [ ListSlots-1:0][EntryWidth-1:0] tail_q;
  logic [ ListSlots-1:0][CountWidth-1:0] count_q;
  logic [  TRACKERS-1:0][EntryWidth-1:0] next_q;

  logic                                  pending_q;
  logic                                  pending_on_lock_q;
  logic [ ListWidth-1:0]                 pending_list_q;
  logic [EntryWidth-1:0]                 pending_entry_q;
  alloc_req_t                            pending_req_q;

  // VERDICT
  // A fill list links on a known bias, moves on a lock and keeps its head
  // on a miss. A lock list links on a known bias and keeps its head on a
  // relock.
  logic leave;

  always_comb begin
    release_link = pending_q && (verdict == BiasHost || verdict == BiasDevice);
    release_move = pending_q && !pending_on_lock_q && verdict == BiasLocked;
    leave        = release_link || release_move;
  end

  assign release_pending = pending_q;
  assign release_device  = verdict == BiasDevice;
  assign release_entry   = pending_entry_q;
  assign release_req     = pending_req_q;

  // APPENDS
  // A moved waiter is older than any arrival of its cycle, and lane 0 is
  // older than lane 1.
  logic [NumAppends-1:0]                 append_valid;
  logic [NumAppends-1:0][ ListWidth-1:0] append_list;
  logic [NumAppends-1:0][EntryWidth-1:0] append_entry;

  always_comb begin
    append_valid[0] = release_move;
    append_list[0]  = lock_list(verdict_lock);
    append_entry[0] = pending_entry_q;
    for (int lane = 0; lane < NumLanes; lane++) begin
      append_valid[1+lane] = stage_wait[lane];
      append_list[1+lane]  = (stage_result[lane] == BiasMiss) ? fill_list(stage_fill[lane]) :
          lock_list(stage_lock[lane]);
      append_entry[1+lane] = stage_entry[lane];
    end
  end

  // LIST UPDATE
  logic [ ListSlots-1:0][EntryWidth-1:0] head_d;
  logic [ ListSlots-1:0][EntryWidth-1:0] tail_d;
  logic [ ListSlots-1:0][CountWidth-1:0] count_d;
  logic [NumAppends-1:0]                 chain_valid;  // append behind an existing tail
  logic [NumAppends-1:0][EntryWidth-1:0] chain_prev;

  // The links of a cycle's appends are written into the next-entry array one
  // cycle later, which keeps its write decode off the verdict. A waiter that
  // leaves in that cycle takes its successor from the pending write.
  logic [NumAppends-1:0]                 link_valid_q;
  logic [NumAppends-1:0][EntryWidth-1:0] link_prev_q;
  logic [NumAppends-1:0][EntryWidth-1:0] link_next_q;
  logic [EntryWidth-1:0]                 successor;

  always_comb begin
    successor = next_q[IndexWidth'(pending_entry_q)];
    for (int port = 0; port < NumAppends; port++) begin
      if (link_valid_q[port] && (link_prev_q[port] == pending_entry_q)) begin
        successor = link_next_q[port];
      end
    end
  end

  // Every list works out its appends in parallel. The leave and the appends
  // come late from the verdict, so the list flags are compared ahead of them.
  logic [ ListSlots-1:0]                 empty_q;  // count is zero
  logic [ ListSlots-1:0]                 single_q; // count is one
  logic [NumAppends-1:0][ ListSlots-1:0] append_hit;

  always_comb begin
    for (int port = 0; port < NumAppends; port++) begin
      for (int list = 0; list < ListSlots; list++) begin
        append_hit[port][list] = append_valid[port] && append_list[port] == ListWidth'(list);
      end
    end
  end

  always_comb begin
    for (int list = 0; list < ListSlots; list++) begin
      logic                  leave_hit;
      logic                  drained;  // empty once the leaving waiter is gone
      logic                  found;
      logic [EntryWidth-1:0] first;
      logic [EntryWidth-1:0] last;
      logic [CountWidth-1:0] added;
      leave_hit = leave && pending_list_q == ListWidth'(list);
      drained   = empty_q[list] || (single_q[list] && leave_hit);
      found     = 1'b0;
      first     = '0;
      last      = tail_q[list];
      added     = '0;
      for (int port = 0; port < NumAppends; port++) begin
        if (append_hit[port][list]) begin
          if (!found) begin
            first = append_entry[port];
          end
          found = 1'b1;
          last  = append_entry[port];
          added = added + 1'b1;
        end
      end
      head_d[list] = head_q[list];
      if (found && drained) begin
        head_d[list] = first;
      end else if (leave_hit) begin
        head_d[list] = successor;
      end
      tail_d[list]  = last;
      count_d[list] = count_q[list] + added - CountWidth'(leave_hit);
    end
  end

  // An append follows the last earlier append to its list in this cycle,
  // else the list tail unless the list is empty by then.
  always_comb begin
    for (int port = 0; port < NumAppends; port++) begin
      logic earlier_hit;
      earlier_hit       = 1'b0;
      chain_prev[port]  = tail_q[append_list[port]];
      for (int earlier = 0; earlier < port; earlier++) begin
        if (append_valid[earlier] && append_list[earlier] == append_list[port]) begin
          earlier_hit      = 1'b1;
          chain_prev[port] = append_entry[earlier];
        end
      end
      chain_valid[port] = append_valid[port] && (earlier_hit ||
          !(empty_q[append_list[port]] ||
            (single_q[append_list[port]] && leave && pending_list_q == append_list[port])));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q      <= '0;
      empty_q      <= '1;
      single_q     <= '0;
      link_valid_q <= '0;
    end else begin
      count_q      <= count_d;
      link_valid_q <= chain_valid;
      for (int list = 0; list < ListSlots; list++) begin
        empty_q[list]  <= count_d[list] == '0;
        single_q[list] <= count_d[list] == CountWidth'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_prev_q <= '0;
      link_next_q <= '0;
    end else begin
      link_prev_q <= chain_prev;
      link_next_q <= append_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : g_next
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_q[entry] <= '0;
      end else begin
        for (int port = 0; port < NumAppends; port++) begin
          if (link_valid_q[port] && link_prev_q[port] == EntryWidth'(entry)) begin
            next_q[entry] <= link_next_q[port];
          end
        end
      end
    end
  end

  // WALK
  // A list is not presented again until the verdict of its last waiter has
  // moved its head, so each list releases at most one waiter every two
  // cycles and a waiter left at the head is never presented twice in a row.
  logic [ NumLists-1:0] eligible;
  logic [ NumLists-1:0] grant;
  logic [ListWidth-1:0] pick;
  logic [EntryWidth-1:0] pick_entry;
  alloc_req_t            pick_req;

  always_comb begin
    for (int list = 0; list < NumLists; list++) begin
      logic released;
      released = (list < BiasFillBuffers) ? fill_release[list % BiasFillBuffers] :
          lock_release[(list - BiasFillBuffers) % BiasLocks];
      eligible[list] = released && !walk_hold && !empty_q[list] &&
          !(pending_q && pending_list_q == ListWidth'(list));
    end
  end

  ak_rr_arb #(
      .NUM_REQ(NumLists)
  ) u_walk_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .advance    (resolve_valid),
      .grant      (grant),
      .grant_index(pick)
  );

  always_comb begin
    pick_entry        = head_q[pick];
    pick_req          = entry_req[IndexWidth'(pick_entry)];
    resolve_valid     = eligible != '0;
    resolve_on_lock   = pick >= ListWidth'(BiasFillBuffers);
    resolve_fill      = BiasFillWidth'(pick);
    resolve_lock      = BiasLockWidth'(pick - ListWidth'(BiasFillBuffers));
    resolve_page      = pick_req.line[LineAddrWidth-1:LinesPerPageWidth];
    resolve_cacheable = pick_req.op == TrkRdShared || pick_req.op == TrkRdExcl;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= resolve_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_on_lock_q <= 1'b0;
      pending_list_q    <= '0;
      pending_entry_q   <= '0;
      pending_req_q     <= '0;
    end else begin
      pending_on_lock_q <= resolve_on_lock;
      pending_list_q    <= pick;
      pending_entry_q   <= pick_entry;
      pending_req_q     <= pick_req;
    end
  end

  assign list_count = count_q[NumLists-1:0];
  assign list_head  = head_q[NumLists-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_grant = ^grant;

endmodule
