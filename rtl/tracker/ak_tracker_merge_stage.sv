// Registered merge, route, verdict and fill stages of the tracker's writeback
// merges, with the merge verdicts of the pass results.
module ak_tracker_merge_stage
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter  int unsigned TRACKERS    = 256,
    localparam int unsigned HostWidth   = $clog2(NumHosts),
    localparam int unsigned DigitWidth  = EntryWidth / 2,
    localparam int unsigned DigitValues = 1 << DigitWidth
) (
    input logic clk,
    input logic rst_n,

    // PASS RESULTS
    input logic           [FilterResultPorts-1:0] result_done,  // PassDone or PassLockedWb
    input logic           [FilterResultPorts-1:0] result_stale, // own WR_EVICT not exclusive
    input logic           [FilterResultPorts-1:0] result_retry, // back to its pass queue
    input filter_result_t [FilterResultPorts-1:0] result,

    // WRITEBACK MERGES
    input logic [NumLanes-1:0]                 merge_valid,  // link stage decision
    input logic [NumLanes-1:0]                 merge_second, // takes the other host's place
    input logic [NumLanes-1:0][EntryWidth-1:0] merge_target,
    input logic [NumLanes-1:0][EntryWidth-1:0] merge_writer,

    input logic [NumLanes-1:0]                 route_valid,  // writeback routed
    input logic [NumLanes-1:0][EntryWidth-1:0] route_writer,
    input logic [NumLanes-1:0][EntryWidth-1:0] route_target,
    input logic [NumLanes-1:0]                 route_merge,
    input logic [NumLanes-1:0]                 route_second,
    input logic [NumLanes-1:0]                 route_land,
    input logic [NumLanes-1:0]                 route_stale,
    input logic [NumLanes-1:0]                 route_kept,
    input logic [NumLanes-1:0]                 route_live,    // a snoop of the writer was live
    input logic [NumLanes-1:0]                 route_set_open,
    input logic [NumLanes-1:0]                 route_park,
    input logic [NumLanes-1:0]                 route_doubt,
    input logic [NumLanes-1:0]                 route_poison,

    input logic [NumLanes-1:0]                 fill_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0] fill_entry,

    // ENTRY FLAGS
    input logic [TRACKERS-1:0]                           merge_taken_q,
    input logic [TRACKERS-1:0][HostWidth-1:0]            merge_host,
    input logic [TRACKERS-1:0][EntryWidth-1:0]           merged_writer,
    input logic [TRACKERS-1:0][EntryWidth-1:0]           merge_second_writer,
    input logic [TRACKERS-1:0]                           merge_second_early,
    input logic [TRACKERS-1:0]                           merge_routed,
    input logic [TRACKERS-1:0]                           merge_bad,
    input logic [TRACKERS-1:0]                           merge_confirmed,
    input logic [TRACKERS-1:0]                           merge_second_kept,
    input logic [TRACKERS-1:0]                           merge_set_refused,
    input logic [TRACKERS-1:0]                           first_set_open,
    input logic [TRACKERS-1:0]                           second_set_open,
    input logic [TRACKERS-1:0]                           first_parked,
    input logic [TRACKERS-1:0]                           second_parked,
    input logic [TRACKERS-1:0]                           first_in_slot,
    input logic [TRACKERS-1:0]                           second_in_slot,
    input logic [TRACKERS-1:0]                           first_lost,  // overwritten before judged
    input logic [TRACKERS-1:0]                           second_lost,
    input logic [TRACKERS-1:0]                           check_live_q,
    input logic [TRACKERS-1:0][1:0]                      merge_pending,
    input logic [TRACKERS-1:0]                           merged,
    input logic [TRACKERS-1:0][EntryWidth-1:0]           merged_into,

    // STAGES
    output logic [NumLanes-1:0]                 merge_staged_q,
    output logic [NumLanes-1:0][EntryWidth-1:0] merge_target_q,
    output logic [NumLanes-1:0][EntryWidth-1:0] merge_writer_q,
    output logic [NumLanes-1:0][DigitValues-1:0] first_high_q,   // staged first place, decoded
    output logic [NumLanes-1:0][DigitValues-1:0] first_low_q,
    output logic [NumLanes-1:0][DigitValues-1:0] second_high_q,  // staged second place, decoded
    output logic [NumLanes-1:0][DigitValues-1:0] second_low_q,

    output logic [NumLanes-1:0]                 route_staged_q,
    output logic [NumLanes-1:0][EntryWidth-1:0] route_writer_q,
    output logic [NumLanes-1:0][EntryWidth-1:0] route_target_q,
    output logic [NumLanes-1:0]                 route_merge_q,
    output logic [NumLanes-1:0]                 route_second_q,
    output logic [NumLanes-1:0]                 route_land_q,
    output logic [NumLanes-1:0]                 route_stale_q,
    output logic [NumLanes-1:0]                 route_kept_q,
    output logic [NumLanes-1:0]                 route_live_q,
    output logic [NumLanes-1:0]                 route_set_open_q,
    output logic [NumLanes-1:0]                 route_park_q,
    output logic [NumLanes-1:0]                 route_doubt_q,
    output logic [NumLanes-1:0]                 route_poison_q,

    output logic [FilterResultPorts-1:0]                 reject_staged_q,
    output logic [FilterResultPorts-1:0]                 verdict_staged_q,
    output logic [FilterResultPorts-1:0]                 doubt_staged_q,
    output logic [FilterResultPorts-1:0]                 first_kept_staged_q,
    output logic [FilterResultPorts-1:0]                 first_drop_staged_q,
    output logic [FilterResultPorts-1:0]                 second_kept_staged_q,
    output logic [FilterResultPorts-1:0]                 second_judged_staged_q,
    output logic [FilterResultPorts-1:0][EntryWidth-1:0] verdict_entry_q,
    output logic [FilterResultPorts-1:0]                 park_kept_staged_q,
    output logic [FilterResultPorts-1:0]                 park_stale_staged_q,
    output logic [FilterResultPorts-1:0][EntryWidth-1:0] park_writer_q,

    output logic [NumLanes-1:0]                 fill_merged_q,
    output logic [NumLanes-1:0][EntryWidth-1:0] fill_target_q,

    // PER-PORT ANSWERS
    output logic [FilterResultPorts-1:0]                 result_reject,  // routed merge dropped now
    output logic [FilterResultPorts-1:0]                 result_own_stale,
    output logic [2*FilterResultPorts-1:0]                 stale_log_valid,  // first, then second places
    output logic [2*FilterResultPorts-1:0][EntryWidth-1:0] stale_log_entry,
    output logic [NumMergePorts-1:0]                     merge_done_valid,
    output logic [NumMergePorts-1:0][EntryWidth-1:0]     merge_done_entry
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);

  logic [FilterResultPorts-1:0]        result_verdict;  // a merge not yet routed fails
  logic [FilterResultPorts-1:0]        result_poison;  // kept data may have been overwritten
  logic [FilterResultPorts-1:0]        result_first_kept;
  logic [FilterResultPorts-1:0]        result_first_drop;
  logic [FilterResultPorts-1:0]        result_second_kept;
  logic [FilterResultPorts-1:0]        result_second_judged;
  logic [FilterResultPorts-1:0]        result_park_stale;
  logic [FilterResultPorts-1:0]        park_kept_result;
  logic [FilterResultPorts-1:0][EntryWidth-1:0] result_park_writer;
  logic [NumLanes-1:0]                 fill_merged;
  logic [NumLanes-1:0][EntryWidth-1:0] fill_target;
  logic [NumLanes-1:0]                 fill_last;
  logic [NumMergePorts-1:0]            merge_done_q;
  logic [NumLanes-1:0]                 merge_second_q;

  // STALE WRITEBACKS
  // A place that landed before the target's pass without being judged at its
  // route is judged here, the first place by whether the pass finds its host
  // the exclusive holder and the second by whether the pass snoops its host.
  // A first place not yet routed fails at its route instead, unless the
  // route judges it under set invalidation.
  //
  // The first refusal by a locked set judges the waiting places under set
  // invalidation, because the retried pass finds the set empty. The first
  // kept place stands, and when both wait the one whose data is in the slot
  // is the first. A place routed after that refusal is judged so at the next
  // refusal by a locked set, not by a set error, which may still clear. A
  // place whose host had answered the INV_SET at its check is left to the
  // pass.
  //
  // A stale place whose data is in the slot leaves the slot to memory. A
  // kept parked place does too, and its writer writes it to memory before
  // the target reads. A kept place whose data was overwritten before it was
  // judged poisons the line.
  always_comb begin
    for (int port = 0; port < FilterResultPorts; port++) begin
      logic [IndexWidth-1:0] target;
      logic                  taken;
      logic [ HostWidth-1:0] host;
      logic [ HostWidth-1:0] other;
      logic [EntryWidth-1:0] writer;
      logic [EntryWidth-1:0] second_writer;
      logic                  routed;
      logic                  bad;
      logic                  confirmed;
      logic                  early;
      logic                  second_kept;
      logic                  live;
      logic                  locked;
      logic                  relocked;
      logic                  first_open;
      logic                  second_open;
      logic                  first_locked;
      logic                  second_locked;
      logic                  exclusive;
      logic                  snooped;
      logic                  first_wait;
      logic                  first_stale;
      logic                  first_kept;
      logic                  second_pending;
      logic                  second_stale;
      logic                  second_kept_now;
      logic                  first_park;
      logic                  second_park;
      logic                  first_slot;
      logic                  second_slot;
      logic                  first_gone;
      logic                  second_gone;
      logic                  park_kept;
      target        = IndexWidth'(result[port].entry);
      taken         = merge_taken_q[target];
      host          = merge_host[target];
      writer        = merged_writer[target];
      second_writer = merge_second_writer[target];
      routed        = merge_routed[target];
      bad           = merge_bad[target];
      confirmed     = merge_confirmed[target];
      early         = merge_second_early[target];
      second_kept   = merge_second_kept[target];
      live          = check_live_q[target];
      first_open    = first_set_open[target];
      second_open   = second_set_open[target];
      first_park    = first_parked[target];
      second_park   = second_parked[target];
      first_slot    = first_in_slot[target];
      second_slot   = second_in_slot[target];
      first_gone    = first_lost[target];
      second_gone   = second_lost[target];
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (merge_staged_q[lane] && merge_target_q[lane] == result[port].entry) begin
          if (merge_second_q[lane]) begin
            second_writer = merge_writer_q[lane];
          end else begin
            taken  = 1'b1;
            host   = HostWidth'(lane);
            writer = merge_writer_q[lane];
          end
        end
        if (route_staged_q[lane] && route_merge_q[lane] &&
            route_target_q[lane] == result[port].entry) begin
          if (!route_second_q[lane]) begin
            routed     = 1'b1;
            bad        = route_stale_q[lane];
            confirmed  = route_kept_q[lane];
            first_open = route_set_open_q[lane];
            first_park = route_park_q[lane];
            if (route_land_q[lane]) begin
              first_slot  = 1'b1;
              second_slot = 1'b0;
              second_gone = second_gone || early;
            end
          end else if (route_land_q[lane]) begin
            early       = !route_kept_q[lane];
            second_kept = route_kept_q[lane];
            second_open = route_set_open_q[lane];
            second_slot = 1'b1;
            first_gone  = first_gone || (first_slot && !confirmed);
            first_slot  = 1'b0;
          end else if (route_park_q[lane]) begin
            second_park = 1'b1;
            second_open = route_set_open_q[lane];
          end
        end
        if (route_staged_q[lane] && route_writer_q[lane] == result[port].entry) begin
          live = route_live_q[lane];
        end
      end
      other         = host ^ HostWidth'(1);
      locked        = result_retry[port] && result[port].status inside {PassLocked, PassSetErr} &&
          !merge_set_refused[target];
      relocked      = result_retry[port] && result[port].status == PassLocked;
      first_locked  = first_open && (locked || relocked);
      second_locked = second_open && (locked || relocked);
      exclusive     = result[port].status == PassDone && result[port].snoop_excl[host];
      snooped       = result[port].status == PassDone && result[port].snoop_hosts[other];
      first_wait    = taken && routed && !bad && !confirmed;

      second_pending = early || second_park;

      first_stale  = first_wait && ((result_done[port] && !exclusive) ||
          (first_locked && (early || second_kept)));
      first_kept   = first_wait &&
          ((result_done[port] && exclusive) || (first_locked && !early && !second_kept));
      second_stale = second_pending && ((result_done[port] && !snooped) ||
          (second_locked && (confirmed || first_kept)));
      second_kept_now = second_pending && (result_done[port] || second_locked) && !second_stale;
      park_kept = (first_park && first_kept) || (second_park && second_kept_now);

      result_first_kept[port]    = first_kept;
      result_first_drop[port]    = first_stale;
      result_second_judged[port] = second_pending && (result_done[port] || second_locked);
      result_second_kept[port]   = second_kept_now;
      park_kept_result[port]     = park_kept;
      result_park_stale[port]    = (first_park && first_stale) || (second_park && second_stale);
      result_park_writer[port]   = first_park ? writer : second_writer;

      stale_log_valid[port]                   = first_stale;
      stale_log_entry[port]                   = writer;
      stale_log_valid[FilterResultPorts+port] = second_stale;
      stale_log_entry[FilterResultPorts+port] = second_writer;

      result_poison[port] = (first_kept && first_gone) || (second_kept_now && second_gone);
      result_reject[port] = (first_stale && first_slot) || (second_stale && second_slot) ||
          park_kept;
      result_verdict[port] = result_done[port] && taken && !exclusive && !routed;
      result_own_stale[port] = result_stale[port] && !live;
    end
  end

  // MERGE STAGE
  // A merge decision of the link stage comes from a select over every entry,
  // so it is registered before the per-entry writes. Until it is applied the
  // staged merge is forwarded to every reader of the merge flags.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_staged_q <= '0;
    end else begin
      merge_staged_q <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_second_q <= '0;
      merge_target_q <= '0;
      merge_writer_q <= '0;
    end else begin
      merge_second_q <= merge_second;
      merge_target_q <= merge_target;
      merge_writer_q <= merge_writer;
    end
  end

  // Every entry compares itself with the staged targets, so each target is
  // also kept as two decoded digits, one place to a pair of registers. An
  // entry then needs one AND of a high and a low digit, and no register of
  // the stage drives more than a sixteenth of the entries.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_high_q  <= '0;
      first_low_q   <= '0;
      second_high_q <= '0;
      second_low_q  <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        logic [DigitValues-1:0] high;
        logic [DigitValues-1:0] low;
        high = '0;
        low  = '0;
        high[merge_target[lane][EntryWidth-1:DigitWidth]] = 1'b1;
        low[merge_target[lane][DigitWidth-1:0]]           = 1'b1;
        first_high_q[lane]  <= (merge_valid[lane] && !merge_second[lane]) ? high : '0;
        first_low_q[lane]   <= low;
        second_high_q[lane] <= (merge_valid[lane] && merge_second[lane]) ? high : '0;
        second_low_q[lane]  <= low;
      end
    end
  end

  // VERDICT STAGE
  // The verdicts read the target's merge flags over every entry, so they are
  // registered before the per-entry writes too, and forwarded like a route.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_kept_staged_q     <= '0;
      park_stale_staged_q    <= '0;
      reject_staged_q        <= '0;
      verdict_staged_q       <= '0;
      doubt_staged_q         <= '0;
      first_kept_staged_q    <= '0;
      first_drop_staged_q    <= '0;
      second_kept_staged_q   <= '0;
      second_judged_staged_q <= '0;
    end else begin
      park_kept_staged_q     <= park_kept_result;
      park_stale_staged_q    <= result_park_stale;
      reject_staged_q        <= result_reject;
      verdict_staged_q       <= result_verdict;
      doubt_staged_q         <= result_poison;
      first_kept_staged_q    <= result_first_kept;
      first_drop_staged_q    <= result_first_drop;
      second_kept_staged_q   <= result_second_kept;
      second_judged_staged_q <= result_second_judged;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_entry_q <= '0;
      park_writer_q   <= '0;
    end else begin
      for (int port = 0; port < FilterResultPorts; port++) begin
        verdict_entry_q[port] <= result[port].entry;
        park_writer_q[port]   <= result_park_writer[port];
      end
    end
  end

  // ROUTE STAGE
  // A route leaves its queue after reads of the target's flags over every
  // entry, so it is registered before the per-entry writes as well. The
  // dirty, poison and stale outputs show a staged route at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_staged_q <= '0;
    end else begin
      route_staged_q <= route_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_writer_q   <= '0;
      route_target_q   <= '0;
      route_merge_q    <= '0;
      route_second_q   <= '0;
      route_land_q     <= '0;
      route_stale_q    <= '0;
      route_kept_q     <= '0;
      route_live_q     <= '0;
      route_set_open_q <= '0;
      route_park_q     <= '0;
      route_doubt_q    <= '0;
      route_poison_q   <= '0;
    end else begin
      route_writer_q   <= route_writer;
      route_target_q   <= route_target;
      route_merge_q    <= route_merge;
      route_second_q   <= route_second;
      route_land_q     <= route_land;
      route_stale_q    <= route_stale;
      route_kept_q     <= route_kept;
      route_live_q     <= route_live;
      route_set_open_q <= route_set_open;
      route_park_q     <= route_park;
      route_doubt_q    <= route_doubt;
      route_poison_q   <= route_poison;
    end
  end

  // FILL STAGE
  // The writer's fill means its data is in the target slot. The writer's
  // target comes from a select over every entry, so the fill is registered
  // before the target counts it, in step with the staged merges.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic staged;
      staged            = 1'b0;
      fill_target[lane] = merged_into[IndexWidth'(fill_entry[lane])];
      for (int port = 0; port < NumLanes; port++) begin
        if (merge_staged_q[port] && merge_writer_q[port] == fill_entry[lane]) begin
          staged            = 1'b1;
          fill_target[lane] = merge_target_q[port];
        end
      end
      fill_merged[lane] = fill_valid[lane] && (merged[IndexWidth'(fill_entry[lane])] || staged);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_merged_q <= '0;
    end else begin
      fill_merged_q <= fill_merged;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_target_q <= '0;
    end else begin
      fill_target_q <= fill_target;
    end
  end

  // MERGE DONE
  // The target is told once, at the fill of the last writer merged into it
  // so far, and on one lane only when both fill in the same cycle. A merge
  // staged when the answer leaves holds it back for the next writer's fill.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [1:0] fills;
      logic       later;
      logic       merging;
      fills   = '0;
      later   = 1'b0;
      merging = 1'b0;
      for (int other = 0; other < NumLanes; other++) begin
        if (fill_merged_q[other] && fill_target_q[other] == fill_target_q[lane]) begin
          fills = fills + 2'd1;
          if (other > lane) begin
            later = 1'b1;
          end
        end
        if (merge_staged_q[other] && merge_target_q[other] == fill_target_q[lane]) begin
          merging = 1'b1;
        end
      end
      fill_last[lane] = fill_merged_q[lane] && !later && !merging &&
          merge_pending[IndexWidth'(fill_target_q[lane])] == fills;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_done_q <= '0;
    end else begin
      merge_done_q <= fill_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_done_entry <= '0;
    end else begin
      merge_done_entry <= fill_target_q;
    end
  end

  always_comb begin
    for (int port = 0; port < NumMergePorts; port++) begin
      merge_done_valid[port] = merge_done_q[port];
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (merge_staged_q[lane] && merge_target_q[lane] == merge_done_entry[port]) begin
          merge_done_valid[port] = 1'b0;
        end
      end
    end
  end

endmodule
