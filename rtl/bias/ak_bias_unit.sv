// Bias unit: bias cache, fill buffers, page locks, hot-page detector, flip sequencer and table clear.
module ak_bias_unit
  import ak_pkg::*, ak_bias_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,  // flip and table fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic clear_start,  // BIAS_CLEAR written with 1
    output logic clear_busy,

    ak_bias_if.bias      bias,
    ak_bias_flip_if.bias flip,
    ak_bias_mem_if.bias  mem,
    ak_elog_if.src       elog,

    output logic init_done,
    output logic evt_flip,
    output logic evt_table_read,
    output logic evt_table_write
);

  localparam int unsigned ReportDepth = 4;
  localparam int unsigned NumReportSources = 2;

  // CONFIGURATION
  // A new table base or size makes every cached line stale.
  logic [DpaGranuleWidth-1:0] table_base;
  logic [DpaGranuleWidth-1:0] table_size;
  logic [DpaGranuleWidth-1:0] table_base_q;
  logic [DpaGranuleWidth-1:0] table_size_q;
  logic                       table_moved;
  logic                       init_done_q;

  // Configuration is used one cycle after the register write, from flops.
  logic [  HotCountWidth-1:0] threshold_q;
  logic [   HotTimeWidth-1:0] window_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_base_q <= '0;
      table_size_q <= '0;
      threshold_q  <= '0;
      window_q     <= '0;
      init_done_q  <= 1'b0;
    end else begin
      table_base_q <= cfg.bias_table_base;
      table_size_q <= cfg.bias_table_size;
      threshold_q  <= cfg.flip_threshold;
      window_q     <= cfg.flip_window;
      init_done_q  <= 1'b1;
    end
  end

  assign table_base = table_base_q;
  assign table_size = table_size_q;
  assign table_moved = (table_base_q != cfg.bias_table_base) ||
      (table_size_q != cfg.bias_table_size);
  assign init_done = init_done_q;

  // ANSWER STAGE REGISTERS
  logic [NumLanes-1:0]                    stage_valid_q;
  logic [NumLanes-1:0][PageAddrWidth-1:0] stage_page_q;
  logic [NumLanes-1:0]                    stage_cacheable_q;
  logic [NumLanes-1:0]                    stage_atomic_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= bias.lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_page_q      <= '0;
      stage_cacheable_q <= '0;
      stage_atomic_q    <= '0;
    end else begin
      stage_page_q      <= bias.lookup_page;
      stage_cacheable_q <= bias.lookup_cacheable;
      stage_atomic_q    <= bias.lookup_atomic;
    end
  end

  // RESOLVE REQUEST
  logic                     resolve_valid_q;
  logic                     resolve_on_lock_q;
  logic [BiasFillWidth-1:0] resolve_fill_q;
  logic [BiasLockWidth-1:0] resolve_lock_q;
  logic [PageAddrWidth-1:0] resolve_page_q;
  logic                     resolve_cacheable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resolve_valid_q <= 1'b0;
    end else begin
      resolve_valid_q <= bias.resolve_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resolve_on_lock_q   <= 1'b0;
      resolve_fill_q      <= '0;
      resolve_lock_q      <= '0;
      resolve_page_q      <= '0;
      resolve_cacheable_q <= 1'b0;
    end else begin
      resolve_on_lock_q   <= bias.resolve_on_lock;
      resolve_fill_q      <= bias.resolve_fill;
      resolve_lock_q      <= bias.resolve_lock;
      resolve_page_q      <= bias.resolve_page;
      resolve_cacheable_q <= bias.resolve_cacheable;
    end
  end

  // SUBUNIT SIGNALS
  logic                                                    steal_next;
  logic                                                    steal_q;
  logic        [ TableLineWidth-1:0]                       steal_line;
  logic        [       NumLanes-1:0]                       cache_read_valid;
  logic        [       NumLanes-1:0][  TableLineWidth-1:0] cache_read_line;
  logic        [       NumLanes-1:0]                       cache_read_touch;
  logic        [       NumLanes-1:0]                       cache_hit;
  logic        [       NumLanes-1:0][   CacheWayWidth-1:0] cache_hit_way;
  logic        [       NumLanes-1:0][    PagesPerLine-1:0] cache_hit_bits;
  logic                                                    cache_write_valid;
  logic                                                    cache_write_fill;
  logic        [ TableLineWidth-1:0]                       cache_write_line;
  logic        [  CacheWayWidth-1:0]                       cache_write_way;
  logic        [   PagesPerLine-1:0]                       cache_write_bits;
  logic                                                    cache_invalidate;

  logic        [       NumLanes-1:0]                       feed_valid;
  logic        [       NumLanes-1:0]                       feed_valid_q;
  logic        [       NumLanes-1:0][   PageAddrWidth-1:0] feed_page_q;

  fill_state_e [BiasFillBuffers-1:0]                       fill_state;
  logic        [BiasFillBuffers-1:0]                       fill_busy;
  logic        [BiasFillBuffers-1:0][  TableLineWidth-1:0] fill_line;
  logic        [BiasFillBuffers-1:0][    PagesPerLine-1:0] fill_mask;
  logic        [BiasFillBuffers-1:0][    PagesPerLine-1:0] fill_bits;
  logic        [BiasFillBuffers-1:0][WaiterCountWidth-1:0] fill_waiters;
  logic        [ FillCountWidth-1:0]                       fill_free_count;
  logic        [       NumLanes-1:0][   BiasFillWidth-1:0] fill_pick;
  logic        [       NumLanes-1:0]                       fill_alloc_valid;
  logic        [       NumLanes-1:0][   BiasFillWidth-1:0] fill_alloc_slot;
  logic        [       NumLanes-1:0][  TableLineWidth-1:0] fill_alloc_line;
  logic        [       NumLanes-1:0]                       fill_alloc_park;
  logic        [       NumLanes-1:0]                       fill_wait_valid;
  logic        [       NumLanes-1:0][   BiasFillWidth-1:0] fill_wait_slot;
  logic        [       NumLanes-1:0][  PageIndexWidth-1:0] fill_wait_page;
  logic                                                    fill_release_valid;
  logic        [  BiasFillWidth-1:0]                       fill_release_slot;
  logic                                                    fill_write_valid;
  logic                                                    fill_write_ready;
  logic        [ TableLineWidth-1:0]                       fill_write_line;
  logic        [   PagesPerLine-1:0]                       fill_write_bits;
  logic                                                    read_report_valid;
  logic        [  LineAddrWidth-1:0]                       read_report_line;
  logic        [DpaGranuleWidth-1:0]                       read_report_base;
  logic        [ TableLineWidth-1:0]                       read_report_table_line;
  logic        [BiasFillBuffers-1:0]                       read_held;
  logic        [RewriteCountWidth-1:0]                     rewrite_pending;
  logic                                                    rewrite_busy;
  logic                                                    rewrite_wr_valid;
  logic        [  LineAddrWidth-1:0]                       rewrite_wr_line;
  logic        [      LineBytes-1:0]                       rewrite_wr_strobe;
  logic                                                    rewrite_write_error;
  logic        [  LineAddrWidth-1:0]                       rewrite_write_error_line;

  lock_state_e [      BiasLocks-1:0]                       lock_state;
  logic        [      BiasLocks-1:0][   PageAddrWidth-1:0] lock_page;
  logic        [      BiasLocks-1:0]                       lock_bias;
  logic        [      BiasLocks-1:0][WaiterCountWidth-1:0] lock_waiters;
  logic        [ LockCountWidth-1:0]                       lock_free_count;
  logic        [  LockTakePorts-1:0][   BiasLockWidth-1:0] lock_pick;
  logic        [  LockTakePorts-1:0]                       lock_take_valid;
  logic        [  LockTakePorts-1:0][   BiasLockWidth-1:0] lock_take_slot;
  logic        [  LockTakePorts-1:0][   PageAddrWidth-1:0] lock_take_page;
  logic        [  LockTakePorts-1:0]                       lock_take_to_host;
  logic        [       NumLanes-1:0]                       lock_wait_valid;
  logic        [       NumLanes-1:0][   BiasLockWidth-1:0] lock_wait_slot;
  logic                                                    lock_move_valid;
  logic        [  BiasLockWidth-1:0]                       lock_move_slot;
  logic                                                    lock_release_valid;
  logic        [  BiasLockWidth-1:0]                       lock_release_slot;
  logic                                                    lock_relock_valid;
  logic        [  BiasLockWidth-1:0]                       lock_relock_slot;
  logic                                                    queue_valid;
  logic        [  BiasLockWidth-1:0]                       queue_slot;
  logic                                                    queue_pop;
  logic                                                    unlock_valid;
  logic        [  BiasLockWidth-1:0]                       unlock_slot;
  logic                                                    unlock_bias;

  logic                                                    trigger_valid;
  logic        [  PageAddrWidth-1:0]                       trigger_page;
  logic                                                    trigger_accept;
  logic                                                    hot_take_request;
  logic        [  PageAddrWidth-1:0]                       hot_take_page;
  logic                                                    hot_take_grant;
  logic        [  BiasLockWidth-1:0]                       hot_take_slot;

  logic                                                    seq_idle;
  logic                                                    seq_writing;
  logic                                                    seq_port_held;
  logic                                                    seq_write_valid;
  logic        [ TableLineWidth-1:0]                       seq_write_line;
  logic        [  CacheWayWidth-1:0]                       seq_write_way;
  logic        [   PagesPerLine-1:0]                       seq_write_bits;
  logic                                                    flip_update_valid;
  logic        [ TableLineWidth-1:0]                       flip_update_line;
  logic        [ PageIndexWidth-1:0]                       flip_update_page;
  logic                                                    flip_update_bias;
  logic                                                    seq_wr_valid;
  logic        [  LineAddrWidth-1:0]                       seq_wr_line;
  logic        [      LineBytes-1:0]                       seq_wr_strobe;
  logic                                                    seq_wr_bias;
  logic                                                    seq_write_error;

  logic                                                    clear_active;
  logic                                                    clear_done;
  logic                                                    clear_wr_valid;
  logic        [  LineAddrWidth-1:0]                       clear_wr_line;
  logic                                                    clear_write_error;
  logic        [  LineAddrWidth-1:0]                       clear_write_error_line;

  // CACHE
  // The sequencer borrows lane 0's copy for a cycle, which lane 0's ready
  // signals keep free of lookups.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steal_q <= 1'b0;
    end else begin
      steal_q <= steal_next;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      cache_read_valid[lane] = bias.lookup_valid[lane];
      cache_read_line[lane]  = table_line_of(bias.lookup_page[lane]);
      cache_read_touch[lane] = 1'b1;
    end
    if (steal_q) begin
      cache_read_valid[0] = 1'b1;
      cache_read_line[0]  = steal_line;
      cache_read_touch[0] = 1'b0;
    end
  end

  // A fill may not write while the sequencer updates a line, nor in the
  // cycle the cache is emptied, because its write would land after that.
  assign fill_write_ready  = !seq_port_held && !cache_invalidate;
  assign cache_write_valid = seq_write_valid || (fill_write_valid && fill_write_ready);
  assign cache_write_fill  = !seq_write_valid;
  assign cache_write_line  = seq_write_valid ? seq_write_line : fill_write_line;
  assign cache_write_way   = seq_write_way;
  assign cache_write_bits  = seq_write_valid ? seq_write_bits : fill_write_bits;
  assign cache_invalidate  = clear_done || table_moved;

  ak_bias_cache u_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_valid (cache_read_valid),
      .read_line  (cache_read_line),
      .read_touch (cache_read_touch),
      .hit        (cache_hit),
      .hit_way    (cache_hit_way),
      .hit_bits   (cache_hit_bits),
      .write_valid(cache_write_valid),
      .write_fill (cache_write_fill),
      .write_line (cache_write_line),
      .write_way  (cache_write_way),
      .write_bits (cache_write_bits),
      .invalidate (cache_invalidate)
  );

  // ANSWER STAGE DECISIONS
  bias_lookup_e [NumLanes-1:0]                    answer;
  logic         [NumLanes-1:0][BiasFillWidth-1:0] answer_fill;
  logic         [NumLanes-1:0][BiasLockWidth-1:0] answer_lock;

  ak_bias_decide u_decide (
      .clk               (clk),
      .rst_n             (rst_n),
      .table_size        (table_size),
      .stage_valid       (stage_valid_q),
      .stage_page        (stage_page_q),
      .stage_cacheable   (stage_cacheable_q),
      .stage_atomic      (stage_atomic_q),
      .cache_hit         (cache_hit),
      .cache_bits        (cache_hit_bits),
      .result            (answer),
      .result_fill       (answer_fill),
      .result_lock       (answer_lock),
      .feed_valid        (feed_valid),
      .resolve_valid     (resolve_valid_q),
      .resolve_on_lock   (resolve_on_lock_q),
      .resolve_fill      (resolve_fill_q),
      .resolve_lock      (resolve_lock_q),
      .resolve_page      (resolve_page_q),
      .resolve_cacheable (resolve_cacheable_q),
      .verdict           (bias.verdict),
      .verdict_lock      (bias.verdict_lock),
      .hot_take_request  (hot_take_request),
      .hot_take_page     (hot_take_page),
      .hot_take_grant    (hot_take_grant),
      .hot_take_slot     (hot_take_slot),
      .fill_state        (fill_state),
      .fill_line         (fill_line),
      .fill_mask         (fill_mask),
      .fill_bits         (fill_bits),
      .fill_free_count   (fill_free_count),
      .fill_pick         (fill_pick),
      .fill_alloc_valid  (fill_alloc_valid),
      .fill_alloc_slot   (fill_alloc_slot),
      .fill_alloc_line   (fill_alloc_line),
      .fill_alloc_park   (fill_alloc_park),
      .fill_wait_valid   (fill_wait_valid),
      .fill_wait_slot    (fill_wait_slot),
      .fill_wait_page    (fill_wait_page),
      .fill_release_valid(fill_release_valid),
      .fill_release_slot (fill_release_slot),
      .lock_state        (lock_state),
      .lock_page         (lock_page),
      .lock_bias         (lock_bias),
      .lock_free_count   (lock_free_count),
      .lock_pick         (lock_pick),
      .lock_take_valid   (lock_take_valid),
      .lock_take_slot    (lock_take_slot),
      .lock_take_page    (lock_take_page),
      .lock_take_to_host (lock_take_to_host),
      .lock_wait_valid   (lock_wait_valid),
      .lock_wait_slot    (lock_wait_slot),
      .lock_move_valid   (lock_move_valid),
      .lock_move_slot    (lock_move_slot),
      .lock_release_valid(lock_release_valid),
      .lock_release_slot (lock_release_slot),
      .lock_relock_valid (lock_relock_valid),
      .lock_relock_slot  (lock_relock_slot)
  );

  // ANSWER REGISTER
  // The tracker links from the registered answer, one cycle after the
  // decision. Every take, join and count of the decision is already in the
  // fill buffers and locks by then, so nothing that happens in that cycle can
  // make the answer wrong.
  bias_lookup_e [NumLanes-1:0]                    answer_q;
  logic         [NumLanes-1:0][BiasFillWidth-1:0] answer_fill_q;
  logic         [NumLanes-1:0][BiasLockWidth-1:0] answer_lock_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_q      <= {NumLanes{BiasHost}};
      answer_fill_q <= '0;
      answer_lock_q <= '0;
    end else begin
      answer_q      <= answer;
      answer_fill_q <= answer_fill;
      answer_lock_q <= answer_lock;
    end
  end

  assign bias.result      = answer_q;
  assign bias.result_fill = answer_fill_q;
  assign bias.result_lock = answer_lock_q;

  // FILL BUFFERS
  ak_bias_fill u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_base       (table_base),
      .alloc_valid      (fill_alloc_valid),
      .alloc_slot       (fill_alloc_slot),
      .alloc_line       (fill_alloc_line),
      .alloc_park       (fill_alloc_park),
      .wait_valid       (fill_wait_valid),
      .wait_slot        (fill_wait_slot),
      .wait_page        (fill_wait_page),
      .release_valid    (fill_release_valid),
      .release_slot     (fill_release_slot),
      .flip_valid       (flip_update_valid),
      .flip_line        (flip_update_line),
      .flip_page        (flip_update_page),
      .flip_bias        (flip_update_bias),
      .stale_all        (clear_done),
      .read_held        (read_held),
      .rewrite_pending  (rewrite_pending),
      .busy             (fill_busy),
      .state            (fill_state),
      .line             (fill_line),
      .mask             (fill_mask),
      .bits             (fill_bits),
      .waiters          (fill_waiters),
      .free_count       (fill_free_count),
      .free_pick        (fill_pick),
      .rd_valid         (mem.rd_valid),
      .rd_ready         (mem.rd_ready),
      .rd_line          (mem.rd_line),
      .rd_id            (mem.rd_id),
      .rsp_valid        (mem.rsp_valid),
      .rsp_id           (mem.rsp_id),
      .rsp_bits         (line_bias_bits(mem.rsp_data)),
      .rsp_bad          (mem.rsp_poison || mem.rsp_error),
      .cache_write_valid(fill_write_valid),
      .cache_write_ready(fill_write_ready),
      .cache_write_line (fill_write_line),
      .cache_write_bits (fill_write_bits),
      .report_valid     (read_report_valid),
      .report_line      (read_report_line),
      .report_base      (read_report_base),
      .report_table_line(read_report_table_line)
  );

  // WRITE-BACKS OF BAD READS
  // A write-back goes ahead of the next flip's table write, but never between
  // a flip's write and its update, so the flip's byte is left out in time.
  ak_bias_rewrite u_rewrite (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_base      (table_base),
      .push_valid      (read_report_valid),
      .push_base       (read_report_base),
      .push_line       (read_report_table_line),
      .pending         (rewrite_pending),
      .fill_line       (fill_line),
      .fill_held       (read_held),
      .flip_valid      (flip_update_valid),
      .flip_line       (flip_update_line),
      .flip_page       (flip_update_page),
      .allowed         (!seq_writing && !clear_busy),
      .busy            (rewrite_busy),
      .wr_valid        (rewrite_wr_valid),
      .wr_ready        (mem.wr_ready && !clear_active),
      .wr_line         (rewrite_wr_line),
      .wr_strobe       (rewrite_wr_strobe),
      .wr_done_valid   (mem.wr_done_valid && !clear_active),
      .wr_done_error   (mem.wr_done_error),
      .write_error     (rewrite_write_error),
      .write_error_line(rewrite_write_error_line)
  );

  // Only bit 0 of each table byte is read
  logic unused_line_bits;

  assign unused_line_bits = ^mem.rsp_data;

  // LOCK TABLE
  ak_bias_lock u_lock (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_valid   (lock_take_valid),
      .take_slot    (lock_take_slot),
      .take_page    (lock_take_page),
      .take_to_host (lock_take_to_host),
      .wait_valid   (lock_wait_valid),
      .wait_slot    (lock_wait_slot),
      .move_valid   (lock_move_valid),
      .move_slot    (lock_move_slot),
      .release_valid(lock_release_valid),
      .release_slot (lock_release_slot),
      .relock_valid (lock_relock_valid),
      .relock_slot  (lock_relock_slot),
      .queue_valid  (queue_valid),
      .queue_slot   (queue_slot),
      .queue_pop    (queue_pop),
      .unlock_valid (unlock_valid),
      .unlock_slot  (unlock_slot),
      .unlock_bias  (unlock_bias),
      .state        (lock_state),
      .page         (lock_page),
      .bias         (lock_bias),
      .waiters      (lock_waiters),
      .free_count   (lock_free_count),
      .free_pick    (lock_pick)
  );

  // HOT-PAGE DETECTOR
  // Atomics reach it one cycle after the answer stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_valid_q <= '0;
    end else begin
      feed_valid_q <= feed_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_page_q <= '0;
    end else begin
      feed_page_q <= stage_page_q;
    end
  end

  ak_bias_hot u_hot (
      .clk           (clk),
      .rst_n         (rst_n),
      .threshold     (threshold_q),
      .window        (window_q),
      .feed_valid    (feed_valid_q),
      .feed_page     (feed_page_q),
      .trigger_valid (trigger_valid),
      .trigger_page  (trigger_page),
      .trigger_accept(trigger_accept)
  );

  // FLIP SEQUENCER
  ak_bias_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_base       (table_base),
      .clear_busy       (clear_busy),
      .idle             (seq_idle),
      .writing          (seq_writing),
      .queue_valid      (queue_valid),
      .queue_slot       (queue_slot),
      .queue_pop        (queue_pop),
      .lock_page        (lock_page),
      .trigger_valid    (trigger_valid),
      .trigger_page     (trigger_page),
      .trigger_accept   (trigger_accept),
      .hot_take_request (hot_take_request),
      .hot_take_page    (hot_take_page),
      .hot_take_grant   (hot_take_grant),
      .hot_take_slot    (hot_take_slot),
      .unlock_valid     (unlock_valid),
      .unlock_slot      (unlock_slot),
      .unlock_bias      (unlock_bias),
      .drain_valid      (bias.drain_valid),
      .drain_ready      (bias.drain_ready),
      .drain_page       (bias.drain_page),
      .drain_done       (bias.drain_done),
      .probe_valid      (flip.probe_valid),
      .probe_ready      (flip.probe_ready),
      .probe_line       (flip.probe_line),
      .probe_done_valid (flip.probe_done_valid),
      .probe_done_line  (flip.probe_done_line),
      .probe_done_held  (flip.probe_done_held),
      .inv_valid        (flip.inv_valid),
      .inv_ready        (flip.inv_ready),
      .inv_line         (flip.inv_line),
      .inv_done_valid   (flip.inv_done_valid),
      .inv_done_line    (flip.inv_done_line),
      .wr_valid         (seq_wr_valid),
      .wr_ready         (mem.wr_ready && !clear_active && !rewrite_busy),
      .wr_line          (seq_wr_line),
      .wr_strobe        (seq_wr_strobe),
      .wr_bias          (seq_wr_bias),
      .wr_done_valid    (mem.wr_done_valid && !clear_active && !rewrite_busy),
      .wr_done_error    (mem.wr_done_error),
      .write_error      (seq_write_error),
      .steal_next       (steal_next),
      .steal_line       (steal_line),
      .cache_hit        (cache_hit[0]),
      .cache_way        (cache_hit_way[0]),
      .cache_bits       (cache_hit_bits[0]),
      .cache_port_held  (seq_port_held),
      .cache_write_valid(seq_write_valid),
      .cache_write_line (seq_write_line),
      .cache_write_way  (seq_write_way),
      .cache_write_bits (seq_write_bits),
      .flip_valid       (flip_update_valid),
      .flip_line        (flip_update_line),
      .flip_page        (flip_update_page),
      .flip_bias        (flip_update_bias),
      .evt_flip         (evt_flip)
  );

  // TABLE CLEAR
  ak_bias_clear u_clear (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_base      (table_base),
      .table_size      (table_size),
      .start           (clear_start),
      .flip_idle       (seq_idle && !rewrite_busy),
      .busy            (clear_busy),
      .active          (clear_active),
      .done            (clear_done),
      .wr_valid        (clear_wr_valid),
      .wr_ready        (mem.wr_ready && clear_active),
      .wr_line         (clear_wr_line),
      .wr_done_valid   (mem.wr_done_valid),
      .wr_done_error   (mem.wr_done_error),
      .write_error     (clear_write_error),
      .write_error_line(clear_write_error_line)
  );

  // TABLE WRITE PORT
  // A write-back starts only outside a flip's write and update, and a flip's
  // write waits behind it, so at most one of them has a write outstanding.
  always_comb begin
    if (clear_active) begin
      mem.wr_valid  = clear_wr_valid;
      mem.wr_line   = clear_wr_line;
      mem.wr_strobe = '1;
      mem.wr_byte   = '0;
    end else if (rewrite_busy) begin
      mem.wr_valid  = rewrite_wr_valid;
      mem.wr_line   = rewrite_wr_line;
      mem.wr_strobe = rewrite_wr_strobe;
      mem.wr_byte   = '0;
    end else begin
      mem.wr_valid  = seq_wr_valid;
      mem.wr_line   = seq_wr_line;
      mem.wr_strobe = seq_wr_strobe;
      mem.wr_byte   = TableByteWidth'(seq_wr_bias);
    end
  end

  assign evt_table_read = mem.rd_valid && mem.rd_ready;
  assign evt_table_write = mem.wr_valid && mem.wr_ready;

  // LANE READY
  // A lane may present an RD_S or RD_E only while a fill buffer is sure to be
  // free for it in its answer stage, counting what the lookups and the prefetch
  // of this cycle and the next may take. Locks need no such reserve, because
  // a read that finds every lock taken parks on a fill buffer.
  logic [         1:0] promised_now;
  logic [         1:0] cacheable_now;
  logic [         3:0] fill_floor;
  logic [NumLanes-1:0] lookup_ready_q;
  logic [NumLanes-1:0] cacheable_ready_q;

  always_comb begin
    promised_now  = '0;
    cacheable_now = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      promised_now  = promised_now + 2'(stage_valid_q[lane] && stage_cacheable_q[lane]);
      cacheable_now = cacheable_now + 2'(bias.lookup_valid[lane] && bias.lookup_cacheable[lane]);
    end
    fill_floor = spare_after(spare_after(4'(fill_free_count), promised_now), cacheable_now);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_ready_q    <= '0;
      cacheable_ready_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        lookup_ready_q[lane] <= !(lane == 0 && steal_next);
        cacheable_ready_q[lane] <= !(lane == 0 && steal_next) && (fill_floor > 4'(lane));
      end
    end
  end

  assign bias.lookup_ready    = lookup_ready_q;
  assign bias.cacheable_ready = cacheable_ready_q;

  // WAITER LISTS
  always_comb begin
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      bias.fill_release[slot] = fill_state[slot] == FillData;
    end
    for (int slot = 0; slot < BiasLocks; slot++) begin
      bias.lock_release[slot] = lock_state[slot] == LockRelease;
    end
  end

  // ERROR LOG
  // Poisoned table reads and failed table writes queue separately, so both
  // can be reported in one cycle. A report that finds its queue full is lost.
  logic [NumReportSources-1:0]                    report_push;
  logic [NumReportSources-1:0][LineAddrWidth-1:0] report_push_line;
  logic [NumReportSources-1:0]                    report_push_ready;
  logic [NumReportSources-1:0]                    report_valid;
  logic [NumReportSources-1:0]                    report_pop;
  logic [NumReportSources-1:0][LineAddrWidth-1:0] report_line;
  logic [NumReportSources-1:0]                    report_grant;
  logic                                           report_index;
  logic                                           lost_q;

  assign report_push[0]      = read_report_valid;
  assign report_push_line[0] = read_report_line;
  assign report_push[1] = seq_write_error || clear_write_error || rewrite_write_error;
  assign report_push_line[1] = clear_write_error ? clear_write_error_line :
      rewrite_write_error ? rewrite_write_error_line : seq_wr_line;

  for (genvar source = 0; source < NumReportSources; source++) begin : g_report
    ak_fifo #(
        .WIDTH(LineAddrWidth),
        .DEPTH(ReportDepth)
    ) u_reports (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(report_push[source]),
        .push_ready(report_push_ready[source]),
        .push_data (report_push_line[source]),
        .pop_valid (report_valid[source]),
        .pop_ready (report_pop[source]),
        .pop_data  (report_line[source]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count     (),                           // push_ready tells full
        .full      (),
        .empty     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // A refused report keeps its source, so the entry stays stable.
  logic held_q;
  logic held_index_q;
  logic arb_index;

  ak_rr_arb #(
      .NUM_REQ(NumReportSources)
  ) u_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (report_valid),
      .advance    (elog.valid && elog.ready && !held_q),
      .grant      (report_grant),
      .grant_index(arb_index)
  );

  assign report_index = held_q ? held_index_q : arb_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      held_index_q <= 1'b0;
    end else begin
      held_q       <= elog.valid && !elog.ready;
      held_index_q <= report_index;
    end
  end

  always_comb begin
    report_pop = '0;
    report_pop[report_index] = elog.valid && elog.ready;
  end

  logic unused_grant;

  assign unused_grant = ^report_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else begin
      lost_q <= (report_push & ~report_push_ready) != '0;
    end
  end

  always_comb begin
    elog.entry          = '0;
    elog.entry.class_id = (report_index == 1'b0) ? ElogBiasRead : ElogMemWriteErr;
    elog.entry.source   = SrcInternal;
    elog.entry.addr     = HostAddrWidth'({report_line[report_index], LineOffsetWidth'(0)});
  end

  assign elog.valid = report_valid != '0;
  assign elog.lost  = lost_q;

  logic unused_state;

  assign unused_state = ^{fill_busy, fill_waiters, lock_waiters, cache_hit_way[NumLanes-1:1]};

endmodule
