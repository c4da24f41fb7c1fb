// Reference state of every tracker entry, rebuilt from the tracker ports alone.
module ak_tracker_shadow
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = 256,
    parameter int unsigned DRAIN_BOUND = 64,
    localparam int unsigned IndexWidth = $clog2(TRACKERS),
    localparam int unsigned DrainWidth = $clog2(DRAIN_BOUND + 1)
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input logic       [NumLanes-1:0]                 alloc_valid,
    input logic       [NumLanes-1:0]                 alloc_ready,
    input logic       [NumLanes-1:0][EntryWidth-1:0] alloc_entry,
    input alloc_req_t [NumLanes-1:0]                 alloc_req,
    input logic       [NumLanes-1:0]                 fill_valid,
    input logic       [NumLanes-1:0][EntryWidth-1:0] fill_entry,

    // MEMORY COMMANDS AND COMPLETIONS
    input logic [NumMemChannels-1:0]                    read_valid,
    input logic [NumMemChannels-1:0]                    read_ready,
    input logic [NumMemChannels-1:0][   EntryWidth-1:0] read_entry,
    input logic [NumMemChannels-1:0][LineAddrWidth-1:0] read_line,
    input logic [NumMemChannels-1:0]                    write_valid,
    input logic [NumMemChannels-1:0]                    write_ready,
    input logic [NumMemChannels-1:0][   EntryWidth-1:0] write_entry,
    input logic [NumMemChannels-1:0][LineAddrWidth-1:0] write_line,
    input logic [NumMemChannels-1:0]                    write_poison,

    input logic [NumMemChannels-1:0]                 read_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] read_done_entry,
    input logic [NumMemChannels-1:0]                 read_done_poison,
    input logic [NumMemChannels-1:0]                 read_done_error,
    input logic [NumMemChannels-1:0]                 write_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] write_done_entry,

    // ATOMIC UNIT
    input logic       amo_valid,
    input logic       amo_ready,
    input amo_issue_t amo_issue,
    input logic       amo_done_valid,
    input amo_done_t  amo_done,

    // RESPONSES
    input logic [NumLanes-1:0] response_valid,
    input logic [NumLanes-1:0] response_ready,
    input rsp_t [NumLanes-1:0] response,

    // SNOOPS AND DIRTY LANDINGS
    input logic                  snoop_valid,
    input logic                  snoop_ready,
    input snoop_req_t            snoop_req,
    input logic                  snoop_done_valid,
    input snoop_done_t           snoop_done,
    input logic                  land_valid,
    input logic                  land_ready,
    input logic [EntryWidth-1:0] land_entry,

    input logic idle,

    // ENVIRONMENT CONTRACTS
    output logic [      NumLanes-1:0] env_alloc_ok,
    output logic [      NumLanes-1:0] env_fill_ok,
    output logic [NumMemChannels-1:0] env_read_done_ok,
    output logic [NumMemChannels-1:0] env_write_done_ok,
    output logic                      env_amo_done_ok,
    output logic                      env_snoop_done_ok,
    output logic                      env_land_ok,
    output logic                      fair_quiet,         // nothing new and nothing held back

    // SINGLE RESPONSE
    output logic [      NumLanes-1:0] response_ok,
    output logic                      amo_issue_ok,
    output logic [NumMemChannels-1:0] read_command_ok,
    output logic [NumMemChannels-1:0] write_command_ok,
    output logic                      snoop_request_ok,
    output logic [NumMemChannels-1:0] write_while_held_ok,  // no write under an exclusive snoop

    // SAME-LINE ORDER
    output logic issue_order_ok,
    output logic read_after_write_ok,
    output logic write_order_ok,
    output logic amo_order_ok,

    // ENTRIES AND DRAIN
    output logic [  NumLanes-1:0] alloc_ok,
    output logic                  idle_ok,
    output logic                  drain_ok,
    output logic [DrainWidth-1:0] drain_count,

    // REACHABILITY
    output logic cover_full,
    output logic cover_pair,
    output logic cover_forward,
    output logic cover_retire_at_compare,
    output logic cover_retire_at_link,
    output logic cover_drained,
    output logic cover_dirty_write
);

  typedef logic [TRACKERS-1:0] entry_set_t;

  // ENTRY STATE
  entry_set_t live_q;
  entry_set_t lane_q;
  source_e [TRACKERS-1:0] source_q;
  logic [TRACKERS-1:0][HostTagWidth-1:0] tag_q;
  trk_op_e [TRACKERS-1:0] op_q;
  logic [TRACKERS-1:0][LineAddrWidth-1:0] line_q;
  logic [TRACKERS-1:0][LineOffsetWidth-1:0] offset_q;
  amo_op_e [TRACKERS-1:0] amo_op_q;
  amo_size_e [TRACKERS-1:0] amo_size_q;
  entry_set_t poison_q;
  entry_set_t filled_q;
  entry_set_t read_fired_q;
  entry_set_t read_out_q;  // read issued, data not back
  entry_set_t read_channel_q;
  entry_set_t read_poison_q;
  entry_set_t write_fired_q;
  entry_set_t write_out_q;
  entry_set_t write_channel_q;
  entry_set_t write_acked_q;
  entry_set_t amo_fired_q;
  entry_set_t amo_out_q;  // issued, done not back
  entry_set_t amo_ripe_q;  // done may come now
  entry_set_t amo_line_poison_q;
  entry_set_t done_q;
  entry_set_t done_wrote_q;
  entry_set_t responded_q;
  entry_set_t [TRACKERS-1:0] older_q;  // live same-line entries allocated earlier
  entry_set_t snoop_out_q;  // snoop accepted, done not back
  entry_set_t snoop_excl_q;  // that snoop has an exclusive target
  entry_set_t snoop_land_q;  // that snoop may land a dirty line
  entry_set_t landed_q;
  entry_set_t dirty_q;  // landed or timed out: the entry owes a memory write
  entry_set_t dirty_poison_q;
  logic land_held_q;
  logic [EntryWidth-1:0] land_held_entry_q;
  entry_set_t [TRACKERS-1:0] amo_before_q;  // atomics issued earlier, not done

  logic [NumLanes-1:0] held_q;
  alloc_req_t [NumLanes-1:0] held_req_q;
  logic [NumLanes-1:0] alloc_fire_q;
  entry_set_t alloc_tail_q;  // tails the last allocations hit
  logic [DrainWidth-1:0] drain_count_q;
  logic worked_q;

  // PORT EVENTS
  logic [NumLanes-1:0] alloc_fire;
  logic [NumLanes-1:0][IndexWidth-1:0] alloc_index;
  logic [NumLanes-1:0] alloc_in_range;
  logic [NumLanes-1:0][IndexWidth-1:0] fill_index;
  logic [NumLanes-1:0] fill_in_range;
  logic [NumMemChannels-1:0] read_fire;
  logic [NumMemChannels-1:0][IndexWidth-1:0] read_index;
  logic [NumMemChannels-1:0] read_in_range;
  logic [NumMemChannels-1:0] write_fire;
  logic [NumMemChannels-1:0][IndexWidth-1:0] write_index;
  logic [NumMemChannels-1:0] write_in_range;
  logic [NumMemChannels-1:0][IndexWidth-1:0] read_done_index;
  logic [NumMemChannels-1:0] read_done_in_range;
  logic [NumMemChannels-1:0][IndexWidth-1:0] write_done_index;
  logic [NumMemChannels-1:0] write_done_in_range;
  logic amo_fire;
  logic [IndexWidth-1:0] amo_index;
  logic amo_in_range;
  logic [IndexWidth-1:0] done_index;
  logic done_in_range;
  logic [NumLanes-1:0] response_fire;
  logic snoop_fire;
  logic [IndexWidth-1:0] snoop_index;
  logic [IndexWidth-1:0] snoop_done_index;
  logic [IndexWidth-1:0] land_index;
  logic land_fire;
  logic [NumLanes-1:0][IndexWidth-1:0] response_index;
  logic [NumLanes-1:0] response_in_range;

  function automatic logic in_range(logic [EntryWidth-1:0] entry);
    return (EntryWidth + 1)'(entry) < (EntryWidth + 1)'(TRACKERS);
  endfunction

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      alloc_fire[lane]        = alloc_valid[lane] && alloc_ready[lane];
      alloc_index[lane]       = IndexWidth'(alloc_entry[lane]);
      alloc_in_range[lane]    = in_range(alloc_entry[lane]);
      fill_index[lane]        = IndexWidth'(fill_entry[lane]);
      fill_in_range[lane]     = in_range(fill_entry[lane]);
      response_fire[lane]     = response_valid[lane] && response_ready[lane];
      response_index[lane]    = IndexWidth'(response[lane].entry);
      response_in_range[lane] = in_range(response[lane].entry);
    end
    for (int channel = 0; channel < NumMemChannels; channel++) begin
      read_fire[channel]           = read_valid[channel] && read_ready[channel];
      read_index[channel]          = IndexWidth'(read_entry[channel]);
      read_in_range[channel]       = in_range(read_entry[channel]);
      write_fire[channel]          = write_valid[channel] && write_ready[channel];
      write_index[channel]         = IndexWidth'(write_entry[channel]);
      write_in_range[channel]      = in_range(write_entry[channel]);
      read_done_index[channel]     = IndexWidth'(read_done_entry[channel]);
      read_done_in_range[channel]  = in_range(read_done_entry[channel]);
      write_done_index[channel]    = IndexWidth'(write_done_entry[channel]);
      write_done_in_range[channel] = in_range(write_done_entry[channel]);
    end
    amo_fire      = amo_valid && amo_ready;
    amo_index     = IndexWidth'(amo_issue.entry);
    amo_in_range  = in_range(amo_issue.entry);
    done_index    = IndexWidth'(amo_done.entry);
    done_in_range = in_range(amo_done.entry);
    snoop_fire       = snoop_valid && snoop_ready;
    snoop_index      = IndexWidth'(snoop_req.entry);
    snoop_done_index = IndexWidth'(snoop_done.entry);
    land_index       = IndexWidth'(land_entry);
    land_fire        = land_valid && land_ready;
  end

  // EVENTS PER ENTRY
  entry_set_t                alloc_hit;
  entry_set_t                fill_hit;
  entry_set_t                read_hit;
  entry_set_t                write_hit;
  entry_set_t                amo_hit;
  entry_set_t                read_done_hit;
  entry_set_t                read_done_poisoned;
  entry_set_t                write_done_hit;
  entry_set_t                done_hit;
  entry_set_t                response_hit;
  entry_set_t                dies;
  entry_set_t                started;
  entry_set_t                pending_write;
  entry_set_t                unsent_write;
  entry_set_t                unissued_atomic;
  entry_set_t                needs_fill;
  entry_set_t                tail;
  entry_set_t                has_younger;
  entry_set_t [NumLanes-1:0] same_line;  // live entries on each lane's new line
  entry_set_t [NumLanes-1:0] older_row;

  always_comb begin
    alloc_hit          = '0;
    fill_hit           = '0;
    read_hit           = '0;
    write_hit          = '0;
    amo_hit            = '0;
    read_done_hit      = '0;
    read_done_poisoned = '0;
    write_done_hit     = '0;
    done_hit           = '0;
    response_hit       = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (alloc_fire[lane] && alloc_in_range[lane]) begin
        alloc_hit[alloc_index[lane]] = 1'b1;
      end
      if (fill_valid[lane] && fill_in_range[lane]) begin
        fill_hit[fill_index[lane]] = 1'b1;
      end
      if (response_fire[lane] && response_in_range[lane]) begin
        response_hit[response_index[lane]] = 1'b1;
      end
    end
    for (int channel = 0; channel < NumMemChannels; channel++) begin
      if (read_fire[channel] && read_in_range[channel]) begin
        read_hit[read_index[channel]] = 1'b1;
      end
      if (write_fire[channel] && write_in_range[channel]) begin
        write_hit[write_index[channel]] = 1'b1;
      end
      if (read_done_valid[channel] && read_done_in_range[channel]) begin
        read_done_hit[read_done_index[channel]]      = 1'b1;
        read_done_poisoned[read_done_index[channel]] = read_done_poison[channel];
      end
      if (write_done_valid[channel] && write_done_in_range[channel]) begin
        write_done_hit[write_done_index[channel]] = 1'b1;
      end
    end
    if (amo_fire && amo_in_range) begin
      amo_hit[amo_index] = 1'b1;
    end
    if (amo_done_valid && done_in_range) begin
      done_hit[done_index] = 1'b1;
    end
  end

  // ENTRY CONDITIONS
  always_comb begin
    for (int entry = 0; entry < TRACKERS; entry++) begin
      logic is_atomic;
      logic is_write;
      logic may_write;
      is_atomic = op_q[entry] == TrkAtomic;
      is_write = op_q[entry] == TrkWr;
      may_write = is_write || dirty_q[entry] ||
          (is_atomic && !poison_q[entry] && !(done_q[entry] && !done_wrote_q[entry]));

      // An entry retires with its last event: response, atomic done or the
      // write response, whichever it still owes.
      dies[entry] = live_q[entry] && !snoop_out_q[entry] &&
          (responded_q[entry] || response_hit[entry] || (is_atomic && !poison_q[entry])) &&
          (!is_atomic || poison_q[entry] || done_q[entry] || done_hit[entry]) &&
          (!(is_write || dirty_q[entry] || (is_atomic && !poison_q[entry] &&
              (done_hit[entry] ? amo_done.wrote : done_wrote_q[entry]))) ||
           write_acked_q[entry] || write_done_hit[entry]) &&
          (response_hit[entry] || done_hit[entry] || write_done_hit[entry]);
      started[entry] = read_fired_q[entry] || write_fired_q[entry] || amo_fired_q[entry] ||
          responded_q[entry] || read_hit[entry] || write_hit[entry] || amo_hit[entry] ||
          response_hit[entry];
      pending_write[entry] = may_write && !write_acked_q[entry];
      unsent_write[entry] = may_write && !write_fired_q[entry];
      unissued_atomic[entry] = is_atomic && !poison_q[entry] && !amo_fired_q[entry];
      needs_fill[entry] = live_q[entry] && (is_write || is_atomic) && !filled_q[entry];
    end

    has_younger = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (live_q[entry]) begin
        has_younger = has_younger | older_q[entry];
      end
    end
    tail = live_q & ~has_younger;

    // Lane 0 is the older of a same-cycle pair.
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int entry = 0; entry < TRACKERS; entry++) begin
        same_line[lane][entry] = live_q[entry] && line_q[entry] == alloc_req[lane].line;
      end
      older_row[lane] = same_line[lane] & ~dies;
    end
    if (alloc_fire[0] && alloc_in_range[0] && alloc_req[0].line == alloc_req[1].line) begin
      older_row[1][alloc_index[0]] = 1'b1;
    end
  end

  entry_set_t alloc_tail;

  always_comb begin
    alloc_tail = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (alloc_fire[lane]) begin
        alloc_tail = alloc_tail | (same_line[lane] & tail & ~dies);
      end
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q            <= '0;
      lane_q            <= '0;
      source_q          <= '{default: SrcHost0};
      tag_q             <= '0;
      op_q              <= '{default: TrkRd};

      offset_q          <= '0;
      amo_op_q          <= '{default: AmoAdd};
      amo_size_q        <= '{default: AmoSize32};
      poison_q          <= '0;
      filled_q          <= '0;
      read_fired_q      <= '0;
      read_out_q        <= '0;
      read_channel_q    <= '0;
      read_poison_q     <= '0;
      write_fired_q     <= '0;
      write_out_q       <= '0;
      write_channel_q   <= '0;
      write_acked_q     <= '0;
      amo_fired_q       <= '0;
      amo_out_q         <= '0;
      amo_ripe_q        <= '0;
      amo_line_poison_q <= '0;
      done_q            <= '0;
      done_wrote_q      <= '0;
      responded_q       <= '0;
      snoop_out_q       <= '0;
      snoop_excl_q      <= '0;
      snoop_land_q      <= '0;
      landed_q          <= '0;
      dirty_q           <= '0;
      dirty_poison_q    <= '0;
      for (int entry = 0; entry < TRACKERS; entry++) begin
        line_q[entry]       <= '0;
        older_q[entry]      <= '0;
        amo_before_q[entry] <= '0;
      end
    end else begin
      if (snoop_fire && in_range(snoop_req.entry)) begin
        snoop_out_q[snoop_index]  <= 1'b1;
        snoop_excl_q[snoop_index] <= snoop_req.excl_hosts != '0;
        snoop_land_q[snoop_index] <= snoop_req.land_dirty;
      end
      if (land_fire && in_range(land_entry)) begin
        landed_q[land_index] <= 1'b1;
        dirty_q[land_index]  <= 1'b1;
      end
      if (snoop_done_valid && in_range(snoop_done.entry)) begin
        snoop_out_q[snoop_done_index] <= 1'b0;
        if (snoop_done.timed_out && op_q[snoop_done_index] != TrkWr) begin
          dirty_q[snoop_done_index]        <= 1'b1;
          dirty_poison_q[snoop_done_index] <= 1'b1;
        end else if (snoop_done.dirty) begin
          dirty_poison_q[snoop_done_index] <= snoop_done.poison;
        end
      end

      for (int entry = 0; entry < TRACKERS; entry++) begin
        older_q[entry]      <= older_q[entry] & ~dies & ~alloc_hit;
        amo_before_q[entry] <= amo_before_q[entry] & ~done_hit;

        if (fill_hit[entry]) begin
          filled_q[entry] <= 1'b1;
        end
        if (dies[entry]) begin
          live_q[entry] <= 1'b0;
        end
        if (response_hit[entry]) begin
          responded_q[entry] <= 1'b1;
        end
        if (done_hit[entry]) begin
          done_q[entry]       <= 1'b1;
          done_wrote_q[entry] <= amo_done.wrote;
          amo_out_q[entry]    <= 1'b0;
          amo_ripe_q[entry]   <= 1'b0;
        end else if (amo_out_q[entry]) begin
          amo_ripe_q[entry] <= 1'b1;
        end
        if (read_done_hit[entry]) begin
          read_out_q[entry]    <= 1'b0;
          read_poison_q[entry] <= read_done_poisoned[entry];
        end
        if (write_done_hit[entry]) begin
          write_out_q[entry]   <= 1'b0;
          write_acked_q[entry] <= 1'b1;
        end
      end

      for (int channel = 0; channel < NumMemChannels; channel++) begin
        if (read_fire[channel] && read_in_range[channel]) begin
          read_fired_q[read_index[channel]]   <= 1'b1;
          read_out_q[read_index[channel]]     <= 1'b1;
          read_channel_q[read_index[channel]] <= channel[0];
        end
        if (write_fire[channel] && write_in_range[channel]) begin
          write_fired_q[write_index[channel]]   <= 1'b1;
          write_out_q[write_index[channel]]     <= 1'b1;
          write_channel_q[write_index[channel]] <= channel[0];
        end
      end

      if (amo_fire && amo_in_range) begin
        amo_fired_q[amo_index]       <= 1'b1;
        amo_out_q[amo_index]         <= 1'b1;
        amo_line_poison_q[amo_index] <= amo_issue.line_poison;
        amo_before_q[amo_index]      <= amo_out_q & ~done_hit;
      end

      for (int lane = 0; lane < NumLanes; lane++) begin
        if (alloc_fire[lane] && alloc_in_range[lane]) begin
          live_q[alloc_index[lane]]            <= 1'b1;
          lane_q[alloc_index[lane]]            <= lane[0];
          source_q[alloc_index[lane]]          <= alloc_req[lane].source;
          tag_q[alloc_index[lane]]             <= alloc_req[lane].tag;
          op_q[alloc_index[lane]]              <= alloc_req[lane].op;
          line_q[alloc_index[lane]]            <= alloc_req[lane].line;
          offset_q[alloc_index[lane]]          <= alloc_req[lane].offset;
          amo_op_q[alloc_index[lane]]          <= alloc_req[lane].amo_op;
          amo_size_q[alloc_index[lane]]        <= alloc_req[lane].amo_size;
          poison_q[alloc_index[lane]]          <= alloc_req[lane].poison;
          filled_q[alloc_index[lane]]          <= 1'b0;
          read_fired_q[alloc_index[lane]]      <= 1'b0;
          read_out_q[alloc_index[lane]]        <= 1'b0;
          read_poison_q[alloc_index[lane]]     <= 1'b0;
          write_fired_q[alloc_index[lane]]     <= 1'b0;
          write_out_q[alloc_index[lane]]       <= 1'b0;
          write_acked_q[alloc_index[lane]]     <= 1'b0;
          amo_fired_q[alloc_index[lane]]       <= 1'b0;
          amo_out_q[alloc_index[lane]]         <= 1'b0;
          amo_ripe_q[alloc_index[lane]]        <= 1'b0;
          amo_line_poison_q[alloc_index[lane]] <= 1'b0;
          done_q[alloc_index[lane]]            <= 1'b0;
          done_wrote_q[alloc_index[lane]]      <= 1'b0;
          responded_q[alloc_index[lane]]       <= 1'b0;
          older_q[alloc_index[lane]]           <= older_row[lane];
          snoop_out_q[alloc_index[lane]]       <= 1'b0;
          snoop_excl_q[alloc_index[lane]]      <= 1'b0;
          snoop_land_q[alloc_index[lane]]      <= 1'b0;
          landed_q[alloc_index[lane]]          <= 1'b0;
          dirty_q[alloc_index[lane]]           <= 1'b0;
          dirty_poison_q[alloc_index[lane]]    <= 1'b0;
          amo_before_q[alloc_index[lane]]      <= '0;
        end
      end
    end
  end

  // LANE HOLD AND LINK STAGE HISTORY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q       <= '0;
      held_req_q   <= '0;
      land_held_q  <= 1'b0;
      alloc_fire_q <= '0;
      alloc_tail_q <= '0;
    end else begin
      held_q       <= alloc_valid & ~alloc_ready;
      held_req_q   <= alloc_req;
      land_held_q  <= land_valid && !land_ready;
      alloc_fire_q <= alloc_fire;
      alloc_tail_q <= alloc_tail;
    end
  end

  always_ff @(posedge clk) begin
    land_held_entry_q <= land_entry;
  end

  // ENVIRONMENT CONTRACTS
  // The engine lands a dirty line only for a snoop that may land, from an
  // exclusive target, once, and holds the request until it is taken. Its
  // done reports exactly whether a line landed.
  always_comb begin
    env_land_ok = (!land_held_q || (land_valid && land_entry == land_held_entry_q)) &&
        (!land_valid || (in_range(land_entry) && snoop_out_q[land_index] &&
         snoop_land_q[land_index] && snoop_excl_q[land_index] && !landed_q[land_index]));
    env_snoop_done_ok = !snoop_done_valid || (
        in_range(snoop_done.entry) && snoop_out_q[snoop_done_index] &&
        !(land_valid && land_entry == snoop_done.entry) &&
        snoop_done.dirty == landed_q[snoop_done_index] &&
        (snoop_done.dirty || !snoop_done.poison));
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      alloc_req_t request;
      logic       tag_free;
      request  = alloc_req[lane];
      tag_free = 1'b1;
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (live_q[entry] && source_q[entry] == request.source && tag_q[entry] == request.tag) begin
          tag_free = 1'b0;
        end
      end
      env_alloc_ok[lane] = !alloc_valid[lane] || (
          (request.op inside {TrkRd, TrkWr, TrkAtomic}) &&
          ((request.source == SrcHost0) == (lane == 0)) &&
          (request.source != SrcInternal) &&
          (request.has_data == (request.op == TrkWr)) &&
          (request.has_operand == (request.op == TrkAtomic)) &&
          tag_free &&
          (!held_q[lane] || request == held_req_q[lane]));
      env_alloc_ok[lane] = env_alloc_ok[lane] && (!held_q[lane] || alloc_valid[lane]);

      env_fill_ok[lane] = !fill_valid[lane] ||
          (fill_in_range[lane] && needs_fill[fill_index[lane]] && lane_q[fill_index[lane]] == lane[0]);
    end

    for (int channel = 0; channel < NumMemChannels; channel++) begin
      env_read_done_ok[channel] = !read_done_valid[channel] || (
          read_done_in_range[channel] &&
          read_out_q[read_done_index[channel]] &&
          read_channel_q[read_done_index[channel]] == channel[0] &&
          (!read_done_error[channel] || read_done_poison[channel]));
      env_write_done_ok[channel] = !write_done_valid[channel] || (
          write_done_in_range[channel] &&
          write_out_q[write_done_index[channel]] &&
          write_channel_q[write_done_index[channel]] == channel[0]);
    end

    // The atomic unit is an in-order pipe of at least two stages.
    env_amo_done_ok = !amo_done_valid || (
        done_in_range &&
        amo_out_q[done_index] &&
        amo_ripe_q[done_index] &&
        (amo_before_q[done_index] & amo_out_q) == '0 &&
        (!amo_line_poison_q[done_index] || (!amo_done.wrote && amo_done.poison)));
  end

  // FAIR DRAIN
  logic [      NumLanes-1:0] fill_owed;
  logic [NumMemChannels-1:0] read_owed;
  logic [NumMemChannels-1:0] write_owed;
  logic                      amo_owed;
  logic                      snoop_owed;

  always_comb begin
    fill_owed  = '0;
    read_owed  = '0;
    write_owed = '0;
    amo_owed   = 1'b0;
    snoop_owed = 1'b0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (snoop_out_q[entry] && !(land_valid && land_index == IndexWidth'(entry))) begin
        snoop_owed = 1'b1;
      end
      if (needs_fill[entry]) begin
        fill_owed[lane_q[entry]] = 1'b1;
      end
      if (read_out_q[entry]) begin
        read_owed[read_channel_q[entry]] = 1'b1;
      end
      if (write_out_q[entry]) begin
        write_owed[write_channel_q[entry]] = 1'b1;
      end
      if (amo_ripe_q[entry] && (amo_before_q[entry] & amo_out_q) == '0) begin
        amo_owed = 1'b1;
      end
    end
    fair_quiet = (alloc_valid == '0) && (&read_ready) && (&write_ready) && amo_ready &&
        (&response_ready) && ((fill_owed & ~fill_valid) == '0) &&
        ((read_owed & ~read_done_valid) == '0) && ((write_owed & ~write_done_valid) == '0) &&
        (!amo_owed || amo_done_valid) && snoop_ready && (!snoop_owed || snoop_done_valid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_count_q <= '0;
      worked_q      <= 1'b0;
    end else begin
      if (!fair_quiet) begin
        drain_count_q <= '0;
      end else if (drain_count_q != DrainWidth'(DRAIN_BOUND)) begin
        drain_count_q <= drain_count_q + 1'b1;
      end
      if (alloc_fire != '0) begin
        worked_q <= 1'b1;
      end
    end
  end

  assign drain_count = drain_count_q;

  // SINGLE RESPONSE
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic      [IndexWidth-1:0] entry;
      rsp_kind_e                  kind;
      err_code_e                  code;
      logic                       content_ok;
      entry = response_index[lane];
      kind  = response[lane].kind;
      code  = response[lane].code;
      case (op_q[entry])
        TrkRd:
        content_ok = kind == RspDrs && code == ErrNone &&
            response[lane].poison == (dirty_q[entry] ? dirty_poison_q[entry] : read_poison_q[entry]) &&
            (read_fired_q[entry] || landed_q[entry]) && !read_out_q[entry];
        TrkWr:
        content_ok = (poison_q[entry] ? (kind == RspErr && code == ErrPoison) :
            (kind == RspCmp && code == ErrNone)) && write_acked_q[entry];
        TrkAtomic:
        content_ok = poison_q[entry] && filled_q[entry] && kind == RspErr && code == ErrPoison;
        default: content_ok = 1'b0;
      endcase
      response_ok[lane] = !response_fire[lane] || (
          response_in_range[lane] && live_q[entry] && !responded_q[entry] && content_ok &&
          !snoop_out_q[entry] &&
          response[lane].state == GrantI &&
          response[lane].tag == tag_q[entry] && response[lane].source == source_q[entry] &&
          ((response[lane].source == SrcHost0) == (lane == 0)));
    end
    if (&response_fire && response[0].entry == response[1].entry) begin
      response_ok[1] = 1'b0;
    end

    amo_issue_ok = !amo_fire || (
        amo_in_range && live_q[amo_index] && op_q[amo_index] == TrkAtomic &&
        !poison_q[amo_index] && filled_q[amo_index] && !amo_fired_q[amo_index] &&
        !snoop_out_q[amo_index] &&
        amo_issue.tag == tag_q[amo_index] && amo_issue.source == source_q[amo_index] &&
        amo_issue.line == line_q[amo_index] && amo_issue.offset == offset_q[amo_index] &&
        amo_issue.op == amo_op_q[amo_index] && amo_issue.size == amo_size_q[amo_index] &&
        (amo_issue.forward ? !read_fired_q[amo_index] :
            ((read_fired_q[amo_index] || landed_q[amo_index]) && !read_out_q[amo_index] &&
             amo_issue.line_poison == (dirty_q[amo_index] ? dirty_poison_q[amo_index] :
                                       read_poison_q[amo_index]))));

    for (int channel = 0; channel < NumMemChannels; channel++) begin
      logic [IndexWidth-1:0] entry;
      entry = read_index[channel];
      read_command_ok[channel] = !read_fire[channel] || (
          read_in_range[channel] && live_q[entry] && !read_fired_q[entry] &&
          !amo_fired_q[entry] && !landed_q[entry] && read_line[channel] == line_q[entry] &&
          channel_of(line_q[entry]) == channel[0] &&
          (op_q[entry] == TrkRd || (op_q[entry] == TrkAtomic && !poison_q[entry])));

      entry = write_index[channel];
      write_command_ok[channel] = !write_fire[channel] || (
          write_in_range[channel] && live_q[entry] && !write_fired_q[entry] &&
          !snoop_out_q[entry] &&
          write_line[channel] == line_q[entry] && channel_of(line_q[entry]) == channel[0] &&
          ((op_q[entry] == TrkWr && filled_q[entry] && write_poison[channel] == poison_q[entry]) ||
           (op_q[entry] == TrkAtomic && done_q[entry] && done_wrote_q[entry] &&
            !write_poison[channel]) ||
           (dirty_q[entry] && write_poison[channel] == dirty_poison_q[entry] &&
            (op_q[entry] != TrkAtomic || poison_q[entry] || done_q[entry]))));

      // No memory write of a line while a host still holds it exclusive
      write_while_held_ok[channel] = 1'b1;
      for (int other = 0; other < TRACKERS; other++) begin
        if (write_fire[channel] && live_q[other] && snoop_out_q[other] && snoop_excl_q[other] &&
            line_q[other] == write_line[channel]) begin
          write_while_held_ok[channel] = 1'b0;
        end
      end
    end
  end

  // SNOOP REQUESTS
  always_comb begin
    snoop_request_ok = !snoop_fire || (
        in_range(snoop_req.entry) && live_q[snoop_index] && !snoop_out_q[snoop_index] &&
        snoop_req.line == line_q[snoop_index] && snoop_req.hosts != '0 &&
        (snoop_req.excl_hosts & ~snoop_req.hosts) == '0 &&
        snoop_req.land_dirty == (op_q[snoop_index] != TrkWr));
  end

  // SAME-LINE ORDER
  // An older entry issuing in the same cycle counts as having issued.
  always_comb begin
    issue_order_ok      = 1'b1;
    read_after_write_ok = 1'b1;
    write_order_ok      = 1'b1;
    amo_order_ok        = 1'b1;
    for (int channel = 0; channel < NumMemChannels; channel++) begin
      if (read_fire[channel] && read_in_range[channel]) begin
        if ((older_q[read_index[channel]] & live_q & ~started) != '0) begin
          issue_order_ok = 1'b0;
        end
        if ((older_q[read_index[channel]] & live_q & pending_write) != '0) begin
          read_after_write_ok = 1'b0;
        end
      end
      if (write_fire[channel] && write_in_range[channel]) begin
        if ((older_q[write_index[channel]] & live_q & ~started) != '0) begin
          issue_order_ok = 1'b0;
        end
        if ((older_q[write_index[channel]] & live_q & unsent_write) != '0) begin
          write_order_ok = 1'b0;
        end
      end
    end
    if (amo_fire && amo_in_range) begin
      if ((older_q[amo_index] & live_q & ~started) != '0) begin
        issue_order_ok = 1'b0;
      end
      if ((older_q[amo_index] & live_q & unissued_atomic) != '0) begin
        amo_order_ok = 1'b0;
      end
    end
  end

  // ENTRIES AND DRAIN
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      alloc_ok[lane] = !alloc_fire[lane] || (alloc_in_range[lane] && !live_q[alloc_index[lane]]);
    end
    if (&alloc_fire && alloc_entry[0] == alloc_entry[1]) begin
      alloc_ok[1] = 1'b0;
    end
    idle_ok  = !idle || live_q == '0;
    drain_ok = drain_count_q != DrainWidth'(DRAIN_BOUND) || idle;
  end

  // REACHABILITY
  // Either the compare stage sees the tail still valid while it retires, or
  // the link stage sees the tail retire one cycle after the compare. Both
  // covers are raised in the link stage cycle.
  logic retire_at_compare;
  logic retire_at_compare_q;

  always_comb begin
    retire_at_compare = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (alloc_fire[lane] && (same_line[lane] & tail & dies & response_hit) != '0) begin
        retire_at_compare = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_at_compare_q <= 1'b0;
    end else begin
      retire_at_compare_q <= retire_at_compare;
    end
  end

  always_comb begin
    cover_full    = live_q == '1;
    cover_pair    = (&alloc_fire) && alloc_req[0].line == alloc_req[1].line;
    cover_forward = amo_fire && amo_issue.forward;
    cover_retire_at_compare = retire_at_compare_q;
    cover_retire_at_link = (alloc_fire_q != '0) && (alloc_tail_q & dies & response_hit) != '0;
    cover_drained = worked_q && drain_count_q == DrainWidth'(DRAIN_BOUND) && idle;
    cover_dirty_write = 1'b0;
    for (int channel = 0; channel < NumMemChannels; channel++) begin
      if (write_fire[channel] && write_in_range[channel] && landed_q[write_index[channel]] &&
          op_q[write_index[channel]] == TrkRd) begin
        cover_dirty_write = 1'b1;
      end
    end
  end

endmodule
