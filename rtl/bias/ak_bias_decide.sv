// Answer-stage decisions of both lanes and of the waiter resolver.
module ak_bias_decide
  import ak_pkg::*, ak_bias_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic [DpaGranuleWidth-1:0] table_size,

    // LOOKUPS IN THE ANSWER STAGE
    input  logic         [NumLanes-1:0]                    stage_valid,
    input  logic         [NumLanes-1:0][PageAddrWidth-1:0] stage_page,
    input  logic         [NumLanes-1:0]                    stage_cacheable,
    input  logic         [NumLanes-1:0]                    stage_atomic,
    input  logic         [NumLanes-1:0]                    cache_hit,
    input  logic         [NumLanes-1:0][ PagesPerLine-1:0] cache_bits,
    output bias_lookup_e [NumLanes-1:0]                    result,
    output logic         [NumLanes-1:0][BiasFillWidth-1:0] result_fill,
    output logic         [NumLanes-1:0][BiasLockWidth-1:0] result_lock,
    output logic         [NumLanes-1:0]                    feed_valid,

    // RESOLVE REQUEST, registered by the caller
    input  logic                             resolve_valid,
    input  logic                             resolve_on_lock,
    input  logic         [BiasFillWidth-1:0] resolve_fill,
    input  logic         [BiasLockWidth-1:0] resolve_lock,
    input  logic         [PageAddrWidth-1:0] resolve_page,
    input  logic                             resolve_cacheable,
    output bias_lookup_e                     verdict,
    output logic         [BiasLockWidth-1:0] verdict_lock,

    // SEQUENCER TAKE OF A HOT PAGE
    input  logic                     hot_take_request,
    input  logic [PageAddrWidth-1:0] hot_take_page,
    output logic                     hot_take_grant,
    output logic [BiasLockWidth-1:0] hot_take_slot,

    // FILL BUFFERS
    input  fill_state_e [BiasFillBuffers-1:0]                     fill_state,
    input  logic        [BiasFillBuffers-1:0][TableLineWidth-1:0] fill_line,
    input  logic        [BiasFillBuffers-1:0][  PagesPerLine-1:0] fill_mask,
    input  logic        [BiasFillBuffers-1:0][  PagesPerLine-1:0] fill_bits,
    input  logic        [ FillCountWidth-1:0]                     fill_free_count,
    input  logic        [       NumLanes-1:0][ BiasFillWidth-1:0] fill_pick,
    output logic        [       NumLanes-1:0]                     fill_alloc_valid,
    output logic        [       NumLanes-1:0][ BiasFillWidth-1:0] fill_alloc_slot,
    output logic        [       NumLanes-1:0][TableLineWidth-1:0] fill_alloc_line,
    output logic        [       NumLanes-1:0]                     fill_alloc_park,
    output logic        [       NumLanes-1:0]                     fill_wait_valid,
    output logic        [       NumLanes-1:0][ BiasFillWidth-1:0] fill_wait_slot,
    output logic        [       NumLanes-1:0][PageIndexWidth-1:0] fill_wait_page,
    output logic                                                  fill_release_valid,
    output logic        [  BiasFillWidth-1:0]                     fill_release_slot,

    // LOCKS
    input  lock_state_e [     BiasLocks-1:0]                    lock_state,
    input  logic        [     BiasLocks-1:0][PageAddrWidth-1:0] lock_page,
    input  logic        [     BiasLocks-1:0]                    lock_bias,
    input  logic        [LockCountWidth-1:0]                    lock_free_count,
    input  logic        [ LockTakePorts-1:0][BiasLockWidth-1:0] lock_pick,
    output logic        [ LockTakePorts-1:0]                    lock_take_valid,
    output logic        [ LockTakePorts-1:0][BiasLockWidth-1:0] lock_take_slot,
    output logic        [ LockTakePorts-1:0][PageAddrWidth-1:0] lock_take_page,
    output logic        [ LockTakePorts-1:0]                    lock_take_to_host,
    output logic        [      NumLanes-1:0]                    lock_wait_valid,
    output logic        [      NumLanes-1:0][BiasLockWidth-1:0] lock_wait_slot,
    output logic                                                lock_move_valid,
    output logic        [ BiasLockWidth-1:0]                    lock_move_slot,
    output logic                                                lock_release_valid,
    output logic        [ BiasLockWidth-1:0]                    lock_release_slot,
    output logic                                                lock_relock_valid,
    output logic        [ BiasLockWidth-1:0]                    lock_relock_slot
);

  // SPARE FILL BUFFERS
  // Every RD_S and RD_E in this stage may take a fill buffer. A prefetch
  // goes only with three to spare beyond them, which the lane ready signals
  // count on.
  logic [1:0] promised;
  logic       fill_spare;

  always_comb begin
    promised = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      promised = promised + 2'(stage_valid[lane] && stage_cacheable[lane]);
    end
    fill_spare = {1'b0, fill_free_count} >= 5'(promised) + 5'd3;
  end

  // RESOLVER
  // A waiter that stays at the head of its list stops the walk, so the
  // request behind it, already sent, must stay as well.
  logic                     stop_valid_q;
  logic                     stop_on_lock_q;
  logic [BiasFillWidth-1:0] stop_index_q;
  logic                     stop;
  logic                     stopped;
  logic                     resolver_take;

  always_comb begin
    logic [BiasFillWidth-1:0] list_index;
    logic                     held;
    logic [BiasLockWidth-1:0] held_slot;
    logic                     page_bias;

    list_index = resolve_on_lock ? BiasFillWidth'(resolve_lock) : resolve_fill;
    page_bias = 1'b0;
    stopped = stop_valid_q && (stop_on_lock_q == resolve_on_lock) && (stop_index_q == list_index);
    held = 1'b0;
    held_slot = '0;
    for (int slot = 0; slot < BiasLocks; slot++) begin
      if ((lock_state[slot] != LockFree) && (lock_page[slot] == resolve_page)) begin
        held = 1'b1;
        held_slot = BiasLockWidth'(slot);
      end
    end

    verdict = BiasMiss;
    verdict_lock = resolve_lock;
    stop = 1'b0;
    resolver_take = 1'b0;
    fill_release_valid = 1'b0;
    fill_release_slot = resolve_fill;
    lock_move_valid = 1'b0;
    lock_move_slot = held_slot;
    lock_release_valid = 1'b0;
    lock_release_slot = resolve_lock;
    lock_relock_valid = 1'b0;
    lock_relock_slot = resolve_lock;

    if (resolve_valid && resolve_on_lock) begin
      page_bias = lock_bias[resolve_lock];
      verdict   = BiasLocked;
      if (stopped || (lock_state[resolve_lock] != LockRelease)) begin
        stop = 1'b1;
      end else if (resolve_cacheable && page_bias) begin
        // A read that needs the page host-biased locks it again
        lock_relock_valid = 1'b1;
        stop = 1'b1;
      end else begin
        verdict = page_bias ? BiasDevice : BiasHost;
        lock_release_valid = 1'b1;
      end
    end else if (resolve_valid) begin
      page_bias = fill_bits[resolve_fill][page_index_of(resolve_page)];
      if (stopped || (fill_state[resolve_fill] != FillData)) begin
        stop = 1'b1;
      end else if (held) begin
        verdict = BiasLocked;
        verdict_lock = held_slot;
        fill_release_valid = 1'b1;
        lock_move_valid = 1'b1;
      end else if (resolve_cacheable && page_bias && (lock_free_count != '0)) begin
        verdict = BiasLocked;
        verdict_lock = lock_pick[0];
        resolver_take = 1'b1;
        fill_release_valid = 1'b1;
        lock_move_valid = 1'b1;
        lock_move_slot = lock_pick[0];
      end else if (resolve_cacheable && page_bias) begin
        stop = 1'b1;
      end else begin
        verdict = page_bias ? BiasDevice : BiasHost;
        fill_release_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_valid_q <= 1'b0;
    end else begin
      stop_valid_q <= resolve_valid && stop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_on_lock_q <= 1'b0;
      stop_index_q   <= '0;
    end else begin
      stop_on_lock_q <= resolve_on_lock;
      stop_index_q   <= resolve_on_lock ? BiasFillWidth'(resolve_lock) : resolve_fill;
    end
  end

  // LANES
  // Lane 1 sees what lane 0 did in the same cycle, because lane 0's request
  // was allocated first.
  logic [     NumLanes-1:0]                     in_table;
  logic [     NumLanes-1:0]                     fill_match;
  logic [     NumLanes-1:0][ BiasFillWidth-1:0] fill_slot;
  logic [     NumLanes-1:0]                     fill_known;
  logic [     NumLanes-1:0]                     fill_waiting;
  logic [     NumLanes-1:0]                     page_locked;
  logic [     NumLanes-1:0][ BiasLockWidth-1:0] page_lock;
  logic [     NumLanes-1:0]                     known;
  logic [     NumLanes-1:0]                     bias;
  logic [LockTakePorts-1:0]                     take_valid;
  logic [LockTakePorts-1:0][ BiasLockWidth-1:0] take_slot;
  logic [LockTakePorts-1:0][ PageAddrWidth-1:0] take_page;
  logic [     NumLanes-1:0][TableLineWidth-1:0] stage_line;
  logic [     NumLanes-1:0][PageIndexWidth-1:0] stage_index;

  always_comb begin
    logic [1:0] fill_taken;
    logic [1:0] lock_taken;
    logic       prefetch_used;

    fill_taken = '0;
    lock_taken = 2'(resolver_take);
    prefetch_used = 1'b0;

    take_valid = '0;
    take_slot = '0;
    take_page = '0;
    result = {NumLanes{BiasHost}};
    result_fill = '0;
    result_lock = '0;
    feed_valid = '0;
    fill_alloc_valid = '0;
    fill_alloc_slot = '0;
    fill_alloc_line = '0;
    fill_alloc_park = '0;
    fill_wait_valid = '0;
    fill_wait_slot = '0;
    fill_wait_page = '0;
    lock_wait_valid = '0;
    lock_wait_slot = '0;
    take_valid[0] = resolver_take;
    take_slot[0] = lock_pick[0];
    take_page[0] = resolve_page;

    for (int lane = 0; lane < NumLanes; lane++) begin
      stage_line[lane] = table_line_of(stage_page[lane]);
      stage_index[lane] = page_index_of(stage_page[lane]);
      in_table[lane] = page_in_table(table_size, stage_page[lane]);

      // Fill buffer of the page's table line
      fill_match[lane] = 1'b0;
      fill_slot[lane] = '0;
      for (int slot = 0; slot < BiasFillBuffers; slot++) begin
        if ((fill_state[slot] != FillFree) && (fill_line[slot] == stage_line[lane])) begin
          fill_match[lane] = 1'b1;
          fill_slot[lane]  = BiasFillWidth'(slot);
        end
      end
      fill_known[lane] = fill_match[lane] && (fill_state[fill_slot[lane]] == FillData);
      fill_waiting[lane] = fill_match[lane] && fill_mask[fill_slot[lane]][stage_index[lane]];

      // Lock of the page
      page_locked[lane] = 1'b0;
      page_lock[lane] = '0;
      for (int slot = 0; slot < BiasLocks; slot++) begin
        if ((lock_state[slot] != LockFree) && (lock_page[slot] == stage_page[lane])) begin
          page_locked[lane] = 1'b1;
          page_lock[lane]   = BiasLockWidth'(slot);
        end
      end

      if (lane > 0) begin
        if (fill_alloc_valid[0] && (fill_alloc_line[0] == stage_line[lane])) begin
          fill_match[lane] = 1'b1;
          fill_slot[lane] = fill_alloc_slot[0];
          fill_known[lane] = 1'b0;
          fill_waiting[lane] = fill_wait_valid[0] && (fill_wait_page[0] == stage_index[lane]);
        end else if (fill_wait_valid[0] && (fill_wait_slot[0] == fill_slot[lane]) &&
                     fill_match[lane] && (fill_wait_page[0] == stage_index[lane])) begin
          fill_waiting[lane] = 1'b1;
        end
        if (take_valid[1] && (take_page[1] == stage_page[lane])) begin
          page_locked[lane] = 1'b1;
          page_lock[lane]   = take_slot[1];
        end
      end

      known[lane] = cache_hit[lane] || fill_known[lane];
      bias[lane] = fill_known[lane] ? fill_bits[fill_slot[lane]][stage_index[lane]] :
          cache_bits[lane][stage_index[lane]];

      // Decision
      result_fill[lane] = fill_slot[lane];
      result_lock[lane] = page_lock[lane];
      fill_alloc_slot[lane] = fill_pick[fill_taken[0]];
      fill_alloc_line[lane] = stage_line[lane];
      fill_wait_slot[lane] = fill_slot[lane];
      fill_wait_page[lane] = stage_index[lane];
      lock_wait_slot[lane] = page_lock[lane];

      if (!stage_valid[lane] || !in_table[lane]) begin
        result[lane] = BiasHost;
      end else if (fill_waiting[lane]) begin
        // Waiting atomics count, and the detector drops the page's flip
        // request while the wait lasts.
        result[lane] = BiasMiss;
        fill_wait_valid[lane] = 1'b1;
        feed_valid[lane] = stage_atomic[lane];
      end else if (page_locked[lane]) begin
        result[lane] = BiasLocked;
        lock_wait_valid[lane] = 1'b1;
        feed_valid[lane] = stage_atomic[lane];
      end else if (known[lane] && bias[lane] && stage_cacheable[lane] &&
                   (LockCountWidth'(lock_taken) >= lock_free_count)) begin
        // Every lock is taken, so the request parks on a fill buffer, which
        // reads the line again and asks for a lock when its waiters go.
        result[lane] = BiasMiss;
        fill_wait_valid[lane] = 1'b1;
        if (!fill_match[lane]) begin
          result_fill[lane] = fill_pick[fill_taken[0]];
          fill_alloc_valid[lane] = 1'b1;
          fill_alloc_park[lane] = 1'b1;
          fill_wait_slot[lane] = fill_pick[fill_taken[0]];
          fill_taken = fill_taken + 1'b1;
        end
      end else if (known[lane] && bias[lane] && stage_cacheable[lane]) begin
        // Device-to-host flip: the request becomes the first waiter
        result[lane] = BiasLocked;
        result_lock[lane] = lock_pick[lock_taken];
        take_valid[lane+1] = 1'b1;
        take_slot[lane+1] = lock_pick[lock_taken];
        take_page[lane+1] = stage_page[lane];
        lock_wait_valid[lane] = 1'b1;
        lock_wait_slot[lane] = lock_pick[lock_taken];
        lock_taken = lock_taken + 1'b1;
      end else if (known[lane]) begin
        result[lane] = bias[lane] ? BiasDevice : BiasHost;
        feed_valid[lane] = stage_atomic[lane] && !bias[lane];
      end else if (stage_cacheable[lane] && fill_match[lane]) begin
        result[lane] = BiasMiss;
        fill_wait_valid[lane] = 1'b1;
      end else if (stage_cacheable[lane]) begin
        result[lane] = BiasMiss;
        result_fill[lane] = fill_pick[fill_taken[0]];
        fill_alloc_valid[lane] = 1'b1;
        fill_wait_valid[lane] = 1'b1;
        fill_wait_slot[lane] = fill_pick[fill_taken[0]];
        fill_taken = fill_taken + 1'b1;
      end else begin
        result[lane] = BiasHost;
        feed_valid[lane] = stage_atomic[lane];
        // Other misses read the line ahead when buffers are spare
        if (!fill_match[lane] && fill_spare && !prefetch_used) begin
          prefetch_used = 1'b1;
          fill_alloc_valid[lane] = 1'b1;
          fill_taken = fill_taken + 1'b1;
        end
      end
    end
  end

  // SEQUENCER TAKE
  // A hot page is locked only in a cycle with no other take, when a lock is
  // free, the page is neither locked nor waited on in a fill buffer, and no
  // RD_S or RD_E of the page is in this stage, which could lock it or wait on
  // a fill in the same cycle. Other lookups of the page link now and are
  // drained by the flip.
  always_comb begin
    logic page_waited;
    logic page_locked_now;
    logic page_in_stage;

    page_waited = 1'b0;
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      if ((fill_state[slot] != FillFree) && (fill_line[slot] == table_line_of(
              hot_take_page
          )) && fill_mask[slot][page_index_of(
              hot_take_page
          )]) begin
        page_waited = 1'b1;
      end
    end
    page_locked_now = 1'b0;
    for (int slot = 0; slot < BiasLocks; slot++) begin
      if ((lock_state[slot] != LockFree) && (lock_page[slot] == hot_take_page)) begin
        page_locked_now = 1'b1;
      end
    end
    page_in_stage = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (stage_valid[lane] && stage_cacheable[lane] && (stage_page[lane] == hot_take_page)) begin
        page_in_stage = 1'b1;
      end
    end
    hot_take_grant = hot_take_request && (lock_free_count != '0) && (take_valid == '0) &&
        !page_waited && !page_locked_now && !page_in_stage;
    hot_take_slot = lock_pick[0];
  end

  // The resolver and the sequencer share take port 0. Only the resolver's
  // lock queues a device-to-host flip.
  always_comb begin
    lock_take_valid = take_valid;
    lock_take_slot = take_slot;
    lock_take_page = take_page;
    lock_take_to_host = take_valid;
    if (hot_take_grant) begin
      lock_take_valid[0] = 1'b1;
      lock_take_slot[0] = lock_pick[0];
      lock_take_page[0] = hot_take_page;
      lock_take_to_host[0] = 1'b0;
    end
  end

endmodule
