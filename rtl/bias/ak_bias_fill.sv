// Fill buffers: table line reads for bias cache misses, and the count of requests waiting on each.
module ak_bias_fill
  import ak_pkg::*, ak_bias_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic [DpaGranuleWidth-1:0] table_base,

    // NEW FILLS AND WAITERS
    input logic [NumLanes-1:0] alloc_valid,
    input logic [NumLanes-1:0][BiasFillWidth-1:0] alloc_slot,
    input logic [NumLanes-1:0][TableLineWidth-1:0] alloc_line,
    input logic [NumLanes-1:0] alloc_park,  // the line is cached, do not write it
    input logic [NumLanes-1:0] wait_valid,
    input logic [NumLanes-1:0][BiasFillWidth-1:0] wait_slot,
    input logic [NumLanes-1:0][PageIndexWidth-1:0] wait_page,
    input logic release_valid,  // a waiter left its list
    input logic [BiasFillWidth-1:0] release_slot,

    // FLIP UPDATE
    input logic flip_valid,
    input logic [TableLineWidth-1:0] flip_line,
    input logic [PageIndexWidth-1:0] flip_page,
    input logic flip_bias,
    input logic stale_all,  // the table was cleared under every read in flight

    // WRITE-BACKS OF BAD READS
    input logic [  BiasFillBuffers-1:0] read_held,  // the line's write-back is pending
    input logic [RewriteCountWidth-1:0] rewrite_pending,

    // STATE
    output logic        [BiasFillBuffers-1:0]                       busy,
    output fill_state_e [BiasFillBuffers-1:0]                       state,
    output logic        [BiasFillBuffers-1:0][  TableLineWidth-1:0] line,
    output logic        [BiasFillBuffers-1:0][    PagesPerLine-1:0] mask,
    output logic        [BiasFillBuffers-1:0][    PagesPerLine-1:0] bits,
    output logic        [BiasFillBuffers-1:0][WaiterCountWidth-1:0] waiters,
    output logic        [ FillCountWidth-1:0]                       free_count,
    output logic        [       NumLanes-1:0][   BiasFillWidth-1:0] free_pick,

    // TABLE READS
    output logic                     rd_valid,
    input  logic                     rd_ready,
    output logic [LineAddrWidth-1:0] rd_line,
    output logic [BiasFillWidth-1:0] rd_id,
    input  logic                     rsp_valid,
    input  logic [BiasFillWidth-1:0] rsp_id,
    input  logic [ PagesPerLine-1:0] rsp_bits,
    input  logic                     rsp_bad,    // poison or error, the line reads as host-biased

    // CACHE WRITE
    output logic                      cache_write_valid,
    input  logic                      cache_write_ready,
    output logic [TableLineWidth-1:0] cache_write_line,
    output logic [  PagesPerLine-1:0] cache_write_bits,

    // BAD READS
    output logic                       report_valid,
    output logic [  LineAddrWidth-1:0] report_line,
    output logic [DpaGranuleWidth-1:0] report_base,
    output logic [ TableLineWidth-1:0] report_table_line
);

  fill_state_e [BiasFillBuffers-1:0]                       state_q;
  logic        [BiasFillBuffers-1:0][  TableLineWidth-1:0] line_q;
  logic        [BiasFillBuffers-1:0][ DpaGranuleWidth-1:0] base_q;  // table base of the read
  logic        [BiasFillBuffers-1:0][    PagesPerLine-1:0] mask_q;
  logic        [BiasFillBuffers-1:0][    PagesPerLine-1:0] bits_q;
  logic        [BiasFillBuffers-1:0][WaiterCountWidth-1:0] count_q;
  logic        [BiasFillBuffers-1:0]                       stale_q;
  logic        [BiasFillBuffers-1:0]                       written_q;

  // READ ISSUE
  // The read on offer is held in a register with its address, so its payload
  // stays stable while the memory refuses it, even across a table move.
  logic                                                    offer_valid_q;
  logic        [  BiasFillWidth-1:0]                       offer_slot_q;
  logic        [  LineAddrWidth-1:0]                       offer_line_q;
  logic                                                    offer_fire;
  logic                                                    offer_load;
  logic                                                    read_room;
  logic        [BiasFillBuffers-1:0]                       read_request;
  logic        [BiasFillBuffers-1:0]                       read_grant;
  logic        [  BiasFillWidth-1:0]                       read_grant_slot;
  logic        [RewriteCountWidth-1:0]                     reads_out;
  logic        [BiasFillBuffers-1:0][   LineAddrWidth-1:0] slot_address;
  logic        [  LineAddrWidth-1:0]                       offer_address;

  // Every read outstanding or on offer may come back bad and need a
  // write-back entry, so together with the pending write-backs they stay
  // within the entries.
  always_comb begin
    reads_out = RewriteCountWidth'(offer_valid_q);
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      reads_out = reads_out + RewriteCountWidth'(state_q[slot] == FillWait);
    end
  end

  assign read_room  = ({1'b0, rewrite_pending} + {1'b0, reads_out}) <
      (RewriteCountWidth + 1)'(BiasRewrites);
  assign offer_fire = offer_valid_q && rd_ready;
  assign offer_load = (!offer_valid_q || offer_fire) && (read_request != '0) && read_room;

  always_comb begin
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      read_request[slot] = (state_q[slot] == FillRead) && !read_held[slot] &&
          !(offer_valid_q && (offer_slot_q == BiasFillWidth'(slot)));
    end
  end

  ak_rr_arb #(
      .NUM_REQ(BiasFillBuffers)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (read_request),
      .advance    (offer_load),
      .grant      (read_grant),
      .grant_index(read_grant_slot)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_slot_q  <= '0;
    end else if (offer_load) begin
      offer_valid_q <= 1'b1;
      offer_slot_q  <= read_grant_slot;
    end else if (offer_fire) begin
      offer_valid_q <= 1'b0;
    end
  end

  // Each buffer's address is summed beside the arbitration and the one-hot
  // grant selects it through an AND-OR, which keeps the adder out of the
  // round-robin path. An indexed select let synthesis share the adders again.
  always_comb begin
    offer_address = '0;
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      slot_address[slot] = table_address(table_base, line_q[slot]);
      offer_address = offer_address | (slot_address[slot] & {LineAddrWidth{read_grant[slot]}});
    end
  end

  always_ff @(posedge clk) begin
    if (offer_load) begin
      offer_line_q <= offer_address;
      base_q[read_grant_slot] <= table_base;
    end
  end

  assign rd_valid = offer_valid_q;
  assign rd_id    = offer_slot_q;
  assign rd_line  = offer_line_q;

  // CACHE WRITE
  // The line on offer to the cache is registered, which keeps the slot pick
  // out of the victim choice and the RAM write enables. A flip patches the
  // offered bits like the buffer's own.
  logic                       write_valid_q;
  logic [  BiasFillWidth-1:0] write_slot_q;
  logic [ TableLineWidth-1:0] write_line_q;
  logic [   PagesPerLine-1:0] write_bits_q;
  logic                       write_fire;
  logic                       write_load;
  logic                       landing_valid_q;  // accepted, lands in the cache this cycle
  logic [  BiasFillWidth-1:0] landing_slot_q;
  logic [BiasFillBuffers-1:0] write_request;
  logic [  BiasFillWidth-1:0] write_slot;

  always_comb begin
    write_slot = '0;
    for (int slot = BiasFillBuffers - 1; slot >= 0; slot--) begin
      write_request[slot] = (state_q[slot] == FillData) && !written_q[slot] &&
          !(write_valid_q && (write_slot_q == BiasFillWidth'(slot))) &&
          !(landing_valid_q && (landing_slot_q == BiasFillWidth'(slot)));
      if (write_request[slot]) begin
        write_slot = BiasFillWidth'(slot);
      end
    end
  end

  assign write_fire = write_valid_q && cache_write_ready;
  assign write_load = (!write_valid_q || write_fire) && (write_request != '0) && !stale_all;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landing_valid_q <= 1'b0;
    end else begin
      landing_valid_q <= write_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landing_slot_q <= '0;
    end else begin
      landing_slot_q <= write_slot_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (stale_all) begin
      write_valid_q <= 1'b0;
    end else if (write_load) begin
      write_valid_q <= 1'b1;
    end else if (write_fire) begin
      write_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot_q <= '0;
      write_line_q <= '0;
    end else if (write_load) begin
      write_slot_q <= write_slot;
      write_line_q <= line_q[write_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      write_bits_q <= bits_q[write_slot];
      if (flip_valid && (line_q[write_slot] == flip_line)) begin
        write_bits_q[flip_page] <= flip_bias;
      end
    end else if (flip_valid && (write_line_q == flip_line)) begin
      write_bits_q[flip_page] <= flip_bias;
    end
  end

  assign cache_write_valid = write_valid_q;
  assign cache_write_line  = write_line_q;
  assign cache_write_bits  = write_bits_q;

  // SLOT UPDATE
  logic [BiasFillBuffers-1:0]                       alloc_here;
  logic [BiasFillBuffers-1:0]                       park_here;
  logic [BiasFillBuffers-1:0]                       flip_here;
  logic [BiasFillBuffers-1:0]                       response_here;
  logic [BiasFillBuffers-1:0]                       joined;
  logic [BiasFillBuffers-1:0][    PagesPerLine-1:0] mask_add;
  logic [BiasFillBuffers-1:0][WaiterCountWidth-1:0] count_next;

  // Joins are counted one cycle late, which keeps the count's adder off the
  // decisions. A buffer with a join still to count is not freed, and no
  // waiter can be released before the cycle after its join.
  logic [BiasFillBuffers-1:0][1:0] joins;
  logic [BiasFillBuffers-1:0][1:0] joins_q;

  always_comb begin
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      alloc_here[slot] = 1'b0;
      park_here[slot] = 1'b0;
      flip_here[slot] = flip_valid && (state_q[slot] != FillFree) && (line_q[slot] == flip_line);
      response_here[slot] = rsp_valid && (rsp_id == BiasFillWidth'(slot));
      joined[slot] = 1'b0;
      joins[slot] = '0;
      mask_add[slot] = '0;
      count_next[slot] = count_q[slot] + WaiterCountWidth'(joins_q[slot]);
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (alloc_valid[lane] && (alloc_slot[lane] == BiasFillWidth'(slot))) begin
          alloc_here[slot] = 1'b1;
          park_here[slot]  = alloc_park[lane];
        end
        if (wait_valid[lane] && (wait_slot[lane] == BiasFillWidth'(slot))) begin
          mask_add[slot][wait_page[lane]] = 1'b1;
          joins[slot] = joins[slot] + 1'b1;
          joined[slot] = 1'b1;
        end
      end
      if (release_valid && (release_slot == BiasFillWidth'(slot))) begin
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= {BiasFillBuffers{FillFree}};
      count_q   <= '0;
      mask_q    <= '0;
      stale_q   <= '0;
      written_q <= '0;
    end else begin
      for (int slot = 0; slot < BiasFillBuffers; slot++) begin
        case (state_q[slot])
          FillFree: begin
            count_q[slot] <= count_next[slot];
            mask_q[slot]  <= mask_add[slot];
            if (alloc_here[slot]) begin
              state_q[slot]   <= FillRead;
              stale_q[slot]   <= 1'b0;
              written_q[slot] <= park_here[slot];
            end
          end
          FillRead: begin
            count_q[slot] <= count_next[slot];
            mask_q[slot]  <= mask_q[slot] | mask_add[slot];
            if (offer_fire && (offer_slot_q == BiasFillWidth'(slot))) begin
              state_q[slot] <= FillWait;
            end
          end
          FillWait: begin
            count_q[slot] <= count_next[slot];
            mask_q[slot]  <= mask_q[slot] | mask_add[slot];
            // Data that may predate a flip of one of its pages is read again.
            if (response_here[slot] && (stale_q[slot] || flip_here[slot] || stale_all)) begin
              state_q[slot] <= FillRead;
              stale_q[slot] <= 1'b0;
            end else if (response_here[slot]) begin
              state_q[slot] <= FillData;
            end else if (flip_here[slot] || stale_all) begin
              stale_q[slot] <= 1'b1;
            end
          end
          default: begin
            // Data read before the end of a clear is not cached
            if ((landing_valid_q && (landing_slot_q == BiasFillWidth'(slot))) || stale_all) begin
              written_q[slot] <= 1'b1;
            end
            // The buffer outlives its cache write by one cycle, so that a
            // lookup that read the old set still finds it.
            if (written_q[slot] && (count_q[slot] == '0) && !joined[slot] &&
                (joins_q[slot] == '0)) begin
              state_q[slot] <= FillFree;
              mask_q[slot]  <= '0;
            end else begin
              count_q[slot] <= count_next[slot];
              mask_q[slot]  <= mask_q[slot] | mask_add[slot];
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      for (int slot = 0; slot < BiasFillBuffers; slot++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          if ((state_q[slot] == FillFree) && alloc_valid[lane] &&
              (alloc_slot[lane] == BiasFillWidth'(slot))) begin
            line_q[slot] <= alloc_line[lane];
          end
        end
      end
    end
  end

  // Bits need no reset, they are read only in the states that load them
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      if ((state_q[slot] == FillWait) && response_here[slot]) begin
        bits_q[slot] <= rsp_bad ? '0 : rsp_bits;
      end else if ((state_q[slot] == FillData) && flip_here[slot]) begin
        bits_q[slot][flip_page] <= flip_bias;
      end
    end
  end

  // BAD READS
  // Reads that come back stale are read again and report nothing. A bad read
  // is logged and written back at the address it was read from.
  logic [BiasFillBuffers-1:0] report_slot;

  always_comb begin
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      report_slot[slot] = (state_q[slot] == FillWait) && response_here[slot] && rsp_bad &&
          !stale_q[slot] && !stale_all && !flip_here[slot];
    end
  end

  assign report_valid      = report_slot != '0;
  assign report_base       = base_q[rsp_id];
  assign report_table_line = line_q[rsp_id];
  assign report_line       = table_address(base_q[rsp_id], line_q[rsp_id]);

  // FREE SLOTS
  always_comb begin
    free_pick  = '0;
    free_count = '0;
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      busy[slot] = state_q[slot] != FillFree;
      if (!busy[slot]) begin
        free_count = free_count + 1'b1;
      end
    end
    for (int slot = BiasFillBuffers - 1; slot >= 0; slot--) begin
      if (!busy[slot]) begin
        free_pick[1] = free_pick[0];
        free_pick[0] = BiasFillWidth'(slot);
      end
    end
  end

  assign state   = state_q;
  assign line    = line_q;
  assign mask    = mask_q;
  assign bits    = bits_q;
  assign waiters = count_q;

endmodule
