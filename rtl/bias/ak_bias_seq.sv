// Flip sequencer: one bias flip at a time, from lock to table write, cache update and unlock.
module ak_bias_seq
  import ak_pkg::*, ak_bias_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [DpaGranuleWidth-1:0] table_base,
    input  logic                       clear_busy,  // no flip starts while the table is cleared
    output logic                       idle,
    output logic                       writing,     // from the table write to the cache update

    // DEVICE-TO-HOST FLIPS, in lock order
    input  logic                                        queue_valid,
    input  logic [BiasLockWidth-1:0]                    queue_slot,
    output logic                                        queue_pop,
    input  logic [    BiasLocks-1:0][PageAddrWidth-1:0] lock_page,

    // HOST-TO-DEVICE FLIPS FROM THE HOT-PAGE DETECTOR
    input  logic                     trigger_valid,
    input  logic [PageAddrWidth-1:0] trigger_page,
    output logic                     trigger_accept,
    output logic                     hot_take_request,
    output logic [PageAddrWidth-1:0] hot_take_page,
    input  logic                     hot_take_grant,
    input  logic [BiasLockWidth-1:0] hot_take_slot,

    // UNLOCK
    output logic                     unlock_valid,
    output logic [BiasLockWidth-1:0] unlock_slot,
    output logic                     unlock_bias,

    // DRAIN
    output logic                     drain_valid,
    input  logic                     drain_ready,
    output logic [PageAddrWidth-1:0] drain_page,
    input  logic                     drain_done,

    // PROBES AND RECALLS
    output logic                     probe_valid,
    input  logic                     probe_ready,
    output logic [LineAddrWidth-1:0] probe_line,
    input  logic                     probe_done_valid,
    input  logic [LineAddrWidth-1:0] probe_done_line,
    input  logic                     probe_done_held,
    output logic                     inv_valid,
    input  logic                     inv_ready,
    output logic [LineAddrWidth-1:0] inv_line,
    input  logic                     inv_done_valid,
    input  logic [LineAddrWidth-1:0] inv_done_line,

    // TABLE WRITE
    output logic                     wr_valid,
    input  logic                     wr_ready,
    output logic [LineAddrWidth-1:0] wr_line,
    output logic [    LineBytes-1:0] wr_strobe,
    output logic                     wr_bias,
    input  logic                     wr_done_valid,
    input  logic                     wr_done_error,
    output logic                     write_error,

    // CACHE
    output logic                      steal_next,         // lane 0's read port is used next cycle
    output logic [TableLineWidth-1:0] steal_line,
    input  logic                      cache_hit,          // lane 0 answer, the cycle after the read
    input  logic [ CacheWayWidth-1:0] cache_way,
    input  logic [  PagesPerLine-1:0] cache_bits,
    output logic                      cache_port_held,    // fills may not write the cache
    output logic                      cache_write_valid,
    output logic [TableLineWidth-1:0] cache_write_line,
    output logic [ CacheWayWidth-1:0] cache_write_way,
    output logic [  PagesPerLine-1:0] cache_write_bits,

    // FILL BUFFER UPDATE
    output logic                      flip_valid,
    output logic [TableLineWidth-1:0] flip_line,
    output logic [PageIndexWidth-1:0] flip_page,
    output logic                      flip_bias,

    output logic evt_flip
);

  seq_state_e                     state_q;
  logic       [BiasLockWidth-1:0] slot_q;
  logic       [PageAddrWidth-1:0] page_q;
  logic                           to_device_q;
  logic                           dropped_q;  // a hot page found device-biased already
  logic                           update_hit_q;
  logic       [CacheWayWidth-1:0] update_way_q;
  logic       [ PagesPerLine-1:0] update_bits_q;
  logic       [ PagesPerLine-1:0] updated_bits;

  logic                           start_to_host;
  logic                           start_to_device;
  logic                           probes_finished;

  assign idle = state_q == SeqIdle;
  assign start_to_host = idle && !clear_busy && queue_valid;
  assign hot_take_request = idle && !clear_busy && !queue_valid && trigger_valid;
  assign hot_take_page = trigger_page;
  assign start_to_device = hot_take_request && hot_take_grant;
  assign trigger_accept = start_to_device;
  assign queue_pop = start_to_host;

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= SeqIdle;
      dropped_q <= 1'b0;
    end else begin
      case (state_q)
        SeqIdle: begin
          dropped_q <= 1'b0;
          if (start_to_host) begin
            state_q <= SeqDrain;
          end else if (start_to_device) begin
            state_q <= SeqCheck;
          end
        end
        SeqCheck: state_q <= SeqCheckRead;
        SeqCheckRead: state_q <= SeqCheckData;
        SeqCheckData: begin
          if (cache_hit && cache_bits[page_index_of(page_q)]) begin
            dropped_q <= 1'b1;
            state_q   <= SeqUnlock;
          end else begin
            state_q <= SeqDrain;
          end
        end
        SeqDrain: begin
          if (drain_ready) begin
            state_q <= SeqDrainWait;
          end
        end
        SeqDrainWait: begin
          if (drain_done) begin
            state_q <= to_device_q ? SeqProbe : SeqWrite;
          end
        end
        SeqProbe: begin
          if (probes_finished) begin
            state_q <= SeqWrite;
          end
        end
        SeqWrite: begin
          if (wr_ready) begin
            state_q <= SeqWriteWait;
          end
        end
        SeqWriteWait: begin
          if (wr_done_valid) begin
            state_q <= SeqUpdate;
          end
        end
        SeqUpdate: state_q <= SeqUpdateRead;
        SeqUpdateRead: state_q <= SeqUpdateData;
        SeqUpdateData: state_q <= SeqUpdateWrite;
        SeqUpdateWrite: state_q <= SeqUnlock;
        default: state_q <= SeqIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q       <= '0;
      page_q       <= '0;
      to_device_q  <= 1'b0;
      update_way_q <= '0;
    end else begin
      if (start_to_host) begin
        slot_q      <= queue_slot;
        page_q      <= lock_page[queue_slot];
        to_device_q <= 1'b0;
      end else if (start_to_device) begin
        slot_q      <= hot_take_slot;
        page_q      <= trigger_page;
        to_device_q <= 1'b1;
      end
      if (state_q == SeqUpdateData) begin
        update_way_q <= cache_way;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SeqUpdateData) begin
      update_bits_q <= updated_bits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_hit_q <= 1'b0;
    end else if (state_q == SeqUpdateData) begin
      update_hit_q <= cache_hit;
    end
  end

  always_comb begin
    updated_bits = cache_bits;
    updated_bits[page_index_of(page_q)] = to_device_q;
  end

  // DRAIN
  assign drain_valid = state_q == SeqDrain;
  assign drain_page  = page_q;

  // PROBES
  logic [FlipLineCountWidth-1:0] probe_next_q;
  logic [FlipLineCountWidth-1:0] probe_answers_q;
  logic [         FlipLines-1:0] held_q;
  logic [FlipLineCountWidth-1:0] held_count_q;
  logic                          probe_fire;

  assign probe_valid = (state_q == SeqProbe) && (probe_next_q < FlipLineCountWidth'(FlipLines));
  assign probe_line  = {page_q, probe_next_q[LinesPerPageWidth-1:0]};
  assign probe_fire  = probe_valid && probe_ready;

  // RECALLS
  // The recall on offer is registered. At most FlipSnoopsMax recalls are
  // offered or outstanding at once.
  logic                           inv_offer_valid_q;
  logic [  LinesPerPageWidth-1:0] inv_offer_index_q;
  logic [          FlipLines-1:0] inv_issued_q;
  logic [FlipSnoopCountWidth-1:0] inv_in_use_q;
  logic [ FlipLineCountWidth-1:0] inv_done_count_q;
  logic                           inv_fire;
  logic                           inv_load;
  logic                           inv_found;
  logic [  LinesPerPageWidth-1:0] inv_next_index;

  assign inv_valid = inv_offer_valid_q;
  assign inv_line  = {page_q, inv_offer_index_q};
  assign inv_fire  = inv_offer_valid_q && inv_ready;

  always_comb begin
    inv_found = 1'b0;
    inv_next_index = '0;
    for (int line = FlipLines - 1; line >= 0; line--) begin
      if (held_q[line] && !inv_issued_q[line]) begin
        inv_found = 1'b1;
        inv_next_index = LinesPerPageWidth'(line);
      end
    end
  end

  assign inv_load = (state_q == SeqProbe) && (!inv_offer_valid_q || inv_fire) && inv_found &&
      (inv_in_use_q < FlipSnoopCountWidth'(FlipSnoopsMax));

  assign probes_finished = (probe_answers_q == FlipLineCountWidth'(FlipLines)) &&
      (inv_done_count_q == held_count_q) && !inv_offer_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_next_q      <= '0;
      probe_answers_q   <= '0;
      held_q            <= '0;
      held_count_q      <= '0;
      inv_offer_valid_q <= 1'b0;
      inv_offer_index_q <= '0;
      inv_issued_q      <= '0;
      inv_in_use_q      <= '0;
      inv_done_count_q  <= '0;
    end else if (state_q == SeqIdle) begin
      probe_next_q      <= '0;
      probe_answers_q   <= '0;
      held_q            <= '0;
      held_count_q      <= '0;
      inv_offer_valid_q <= 1'b0;
      inv_issued_q      <= '0;
      inv_in_use_q      <= '0;
      inv_done_count_q  <= '0;
    end else begin
      if (probe_fire) begin
        probe_next_q <= probe_next_q + 1'b1;
      end
      if (probe_done_valid) begin
        probe_answers_q <= probe_answers_q + 1'b1;
        if (probe_done_held) begin
          held_q[probe_done_line[LinesPerPageWidth-1:0]] <= 1'b1;
          held_count_q <= held_count_q + 1'b1;
        end
      end
      if (inv_load) begin
        inv_offer_valid_q <= 1'b1;
        inv_offer_index_q <= inv_next_index;
        inv_issued_q[inv_next_index] <= 1'b1;
      end else if (inv_fire) begin
        inv_offer_valid_q <= 1'b0;
      end
      inv_in_use_q <= inv_in_use_q + FlipSnoopCountWidth'(inv_load) -
          FlipSnoopCountWidth'(inv_done_valid);
      if (inv_done_valid) begin
        inv_done_count_q <= inv_done_count_q + 1'b1;
      end
    end
  end

  // The page bits of answers are checked by the bound checker
  logic unused_done_lines;

  assign unused_done_lines = ^{inv_done_line, probe_done_line[LineAddrWidth-1:LinesPerPageWidth]};

  // TABLE WRITE
  assign wr_valid = state_q == SeqWrite;
  assign wr_line = table_address(table_base, table_line_of(page_q));
  assign wr_strobe = LineBytes'(1) << page_index_of(page_q);
  assign wr_bias = to_device_q;
  assign write_error = (state_q == SeqWriteWait) && wr_done_valid && wr_done_error;

  // A write-back of a bad read of this line must not land between the flip's
  // write and its update, or it would overwrite a byte that its strobe does
  // not leave out yet.
  assign writing = (state_q == SeqWrite) || (state_q == SeqWriteWait) || (state_q == SeqUpdate) ||
      (state_q == SeqUpdateRead) || (state_q == SeqUpdateData) || (state_q == SeqUpdateWrite);

  // CACHE UPDATE
  // The line is read again just before it is written, with fills held off
  // the write port from the cycle before the read, so the other 63 pages
  // keep their bits. The write lands in the unlock cycle, and a lookup that
  // reads the old word then still meets the lock in its answer stage.
  assign steal_next = (state_q == SeqCheck) || (state_q == SeqUpdate);
  assign steal_line = table_line_of(page_q);
  assign cache_port_held = (state_q == SeqUpdate) || (state_q == SeqUpdateRead) ||
      (state_q == SeqUpdateData) || (state_q == SeqUpdateWrite);
  assign cache_write_valid = (state_q == SeqUpdateWrite) && update_hit_q;
  assign cache_write_line = table_line_of(page_q);
  assign cache_write_way = update_way_q;
  assign cache_write_bits = update_bits_q;

  assign flip_valid = state_q == SeqUpdateWrite;
  assign flip_line = table_line_of(page_q);
  assign flip_page = page_index_of(page_q);
  assign flip_bias = to_device_q;

  // UNLOCK
  // A dropped flip leaves the page device-biased, as it found it.
  assign unlock_valid = state_q == SeqUnlock;
  assign unlock_slot = slot_q;
  assign unlock_bias = to_device_q;
  assign evt_flip = unlock_valid && !dropped_q;

endmodule
