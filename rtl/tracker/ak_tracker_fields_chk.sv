// Assertions that no entry's request fields are read before their write has landed.
module ak_tracker_fields_chk
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter  int unsigned TRACKERS   = 256,
    localparam int unsigned IndexWidth = $clog2(TRACKERS),
    localparam int unsigned NumStale   = 2 * NumLanes + 2 * FilterResultPorts
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input logic [NumLanes-1:0] alloc_fire,
    input logic [NumLanes-1:0][EntryWidth-1:0] offer_entry,
    input logic internal_take,  // lane 1's offer holds an internal entry

    // LINE CAM COMPARE
    input logic [NumLanes-1:0]               compare_valid,
    input logic [NumLanes-1:0][TRACKERS-1:0] compare_match,

    // HEAD EVENTS AND CHAINS
    input logic [NumHeadPorts-1:0] head_valid,
    input logic [NumHeadPorts-1:0][EntryWidth-1:0] head_entry,
    input logic [NumHeadPorts-1:0] early_valid,  // pass bypass, before the link answer
    input logic [NumHeadPorts-1:0][EntryWidth-1:0] early_entry,
    input logic [NumLanes-1:0] solo_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0] solo_entry,
    input logic waiter_valid,  // refused requester of a recall
    input logic [EntryWidth-1:0] waiter_entry,
    input logic amo_fire,
    input logic [EntryWidth-1:0] amo_entry,
    input logic [TRACKERS-1:0] entry_next_valid,
    input logic [TRACKERS-1:0][EntryWidth-1:0] entry_next,

    // WAKE-UPS AND RETIREMENT
    input logic [NumRetirePorts-1:0]                 wake_valid,
    input logic [NumRetirePorts-1:0][EntryWidth-1:0] wake_entry,
    input logic [NumRetirePorts-1:0]                 retire_valid,
    input logic [NumRetirePorts-1:0][EntryWidth-1:0] retire_entry,
    input logic [NumRetirePorts-1:0]                 release_valid,  // pool read after retirement
    input logic [NumRetirePorts-1:0][EntryWidth-1:0] release_entry,

    // PASS RESULTS AND COMPLETIONS
    input logic           [FilterResultPorts-1:0]                 result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input filter_result_t [FilterResultPorts-1:0]                 result,            // entry only
    input snoop_done_t                                            done,              // entry only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                   done_valid,
    input logic           [    NumMergePorts-1:0]                 merge_done_valid,
    input logic           [    NumMergePorts-1:0][EntryWidth-1:0] merge_done_entry,
    input logic           [   NumMemChannels-1:0]                 read_done_valid,
    input logic           [   NumMemChannels-1:0][EntryWidth-1:0] read_done_entry,
    input logic           [   NumMemChannels-1:0]                 write_done_valid,
    input logic           [   NumMemChannels-1:0][EntryWidth-1:0] write_done_entry,
    input logic                                                   amo_done_valid,
    input logic           [       EntryWidth-1:0]                 amo_done_entry,
    input logic           [         NumLanes-1:0]                 fill_valid,
    input logic           [         NumLanes-1:0][EntryWidth-1:0] fill_entry,
    input logic                                                   park_valid,
    input logic           [       EntryWidth-1:0]                 park_entry,

    // QUEUE HEADS
    input logic [   NumQueues-1:0]                 queue_pop,
    input logic [   NumQueues-1:0][EntryWidth-1:0] queue_entry,
    input logic [NumCohQueues-1:0]                 coh_queue_pop,
    input logic [NumCohQueues-1:0][EntryWidth-1:0] coh_queue_entry,
    input logic                                    forward_take,
    input logic [  EntryWidth-1:0]                 forward_entry,

    // BIAS WAITERS AND ERROR LOG
    input logic                                  resolve_valid,
    input logic [EntryWidth-1:0]                 resolve_entry,
    input logic [  NumStale-1:0]                 stale_valid,
    input logic [  NumStale-1:0][EntryWidth-1:0] stale_entry
);

  // UNWRITTEN ENTRIES
  // An entry on offer takes its lane's request at the end of every cycle, so
  // its fields hold the request only from the cycle after its allocation. An
  // internal entry is written one cycle later still, from a register.
  logic                  internal_q;
  logic [EntryWidth-1:0] internal_entry_q;
  logic [  TRACKERS-1:0] unwritten;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      internal_q <= 1'b0;
    end else begin
      internal_q <= internal_take;
    end
  end

  always_ff @(posedge clk) begin
    internal_entry_q <= offer_entry[NumLanes-1];
  end

  always_comb begin
    unwritten = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (alloc_fire[lane]) begin
        unwritten[IndexWidth'(offer_entry[lane])] = 1'b1;
      end
    end
    if (internal_q) begin
      unwritten[IndexWidth'(internal_entry_q)] = 1'b1;
    end
  end

  function automatic logic read_early(logic valid, logic [EntryWidth-1:0] entry);
    return valid && unwritten[IndexWidth'(entry)];
  endfunction

  // READS BY ENTRY NUMBER
  logic [     NumHeadPorts-1:0] head_early;
  logic [     NumHeadPorts-1:0] bypass_early;
  logic [         NumLanes-1:0] solo_early;
  logic                         waiter_early;
  logic                         claim_early;
  logic [   NumRetirePorts-1:0] wake_early;
  logic [   NumRetirePorts-1:0] retire_early;
  logic [   NumRetirePorts-1:0] release_early;
  logic [FilterResultPorts-1:0] result_early;
  logic                         done_early;
  logic [    NumMergePorts-1:0] merge_done_early;
  logic [   NumMemChannels-1:0] read_done_early;
  logic [   NumMemChannels-1:0] write_done_early;
  logic                         amo_done_early;
  logic [         NumLanes-1:0] fill_early;
  logic                         park_early;
  logic [        NumQueues-1:0] queue_early;
  logic [     NumCohQueues-1:0] coh_queue_early;
  logic                         forward_early;
  logic                         resolve_early;
  logic [         NumStale-1:0] stale_early;
  logic [         NumLanes-1:0] compare_early;
  logic                         claim_valid;
  logic [       EntryWidth-1:0] claim_entry;
  logic                         any_read;

  always_comb begin
    for (int port = 0; port < NumHeadPorts; port++) begin
      head_early[port]   = read_early(head_valid[port], head_entry[port]);
      bypass_early[port] = read_early(early_valid[port], early_entry[port]);
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      solo_early[lane]    = read_early(solo_valid[lane], solo_entry[lane]);
      fill_early[lane]    = read_early(fill_valid[lane], fill_entry[lane]);
      compare_early[lane] = compare_valid[lane] && (compare_match[lane] & unwritten) != '0;
    end
    for (int port = 0; port < NumRetirePorts; port++) begin
      wake_early[port]    = read_early(wake_valid[port], wake_entry[port]);
      retire_early[port]  = read_early(retire_valid[port], retire_entry[port]);
      release_early[port] = read_early(release_valid[port], release_entry[port]);
    end
    for (int port = 0; port < FilterResultPorts; port++) begin
      result_early[port] = read_early(result_valid[port], result[port].entry);
    end
    for (int port = 0; port < NumMergePorts; port++) begin
      merge_done_early[port] = read_early(merge_done_valid[port], merge_done_entry[port]);
    end
    for (int channel = 0; channel < NumMemChannels; channel++) begin
      read_done_early[channel]  = read_early(read_done_valid[channel], read_done_entry[channel]);
      write_done_early[channel] = read_early(write_done_valid[channel], write_done_entry[channel]);
    end
    for (int queue = 0; queue < NumQueues; queue++) begin
      queue_early[queue] = read_early(queue_pop[queue], queue_entry[queue]);
    end
    for (int queue = 0; queue < NumCohQueues; queue++) begin
      coh_queue_early[queue] = read_early(coh_queue_pop[queue], coh_queue_entry[queue]);
    end
    for (int source = 0; source < NumStale; source++) begin
      stale_early[source] = read_early(stale_valid[source], stale_entry[source]);
    end

    // The successor of an issuing atomic is read to see whether it is claimed.
    claim_valid = amo_fire && entry_next_valid[IndexWidth'(amo_entry)];
    claim_entry = entry_next[IndexWidth'(amo_entry)];
    claim_early = read_early(claim_valid, claim_entry);
    waiter_early = read_early(waiter_valid, waiter_entry);
    done_early = read_early(done_valid, done.entry);
    amo_done_early = read_early(amo_done_valid, amo_done_entry);
    park_early = read_early(park_valid, park_entry);
    forward_early = read_early(forward_take, forward_entry);
    resolve_early = read_early(resolve_valid, resolve_entry);

    any_read = (head_valid | early_valid) != '0 || (solo_valid | fill_valid) != '0 ||
        (wake_valid | retire_valid | release_valid) != '0 || result_valid != '0 ||
        merge_done_valid != '0 || (read_done_valid | write_done_valid) != '0 ||
        queue_pop != '0 || coh_queue_pop != '0 || stale_valid != '0 || claim_valid ||
        waiter_valid || done_valid || amo_done_valid || park_valid || forward_take ||
        resolve_valid;
  end

  // ASSERTIONS
  compare_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) compare_early == '0)
  else $error("ak_tracker: the line CAM compares an entry whose line is not written yet");

  head_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) head_early == '0)
  else $error("ak_tracker: a head event reads an entry before its fields are written");

  bypass_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_early == '0)
  else $error("ak_tracker: a pass bypass reads an entry before its fields are written");

  solo_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) solo_early == '0)
  else $error("ak_tracker: a solo answer reads an entry before its fields are written");

  waiter_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) !waiter_early)
  else $error("ak_tracker: a recall's waiter is read before its fields are written");

  claim_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) !claim_early)
  else $error("ak_tracker: an atomic successor is read before its fields are written");

  wake_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) wake_early == '0)
  else $error("ak_tracker: a wake-up reads an entry before its fields are written");

  retire_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) retire_early == '0)
  else $error("ak_tracker: a retirement reads an entry before its fields are written");

  release_pool_written :
  assert property (@(posedge clk) disable iff (!rst_n) release_early == '0)
  else $error("ak_tracker: a release reads the pool of an entry that is allocated again");

  result_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) result_early == '0)
  else $error("ak_tracker: a pass result reads an entry before its fields are written");

  done_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) !done_early)
  else $error("ak_tracker: a snoop done reads an entry before its fields are written");

  merge_done_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) merge_done_early == '0)
  else $error("ak_tracker: a merge done reads an entry before its fields are written");

  read_done_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_done_early == '0)
  else $error("ak_tracker: a read done reads an entry before its fields are written");

  write_done_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) write_done_early == '0)
  else $error("ak_tracker: a write done reads an entry before its fields are written");

  amo_done_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) !amo_done_early)
  else $error("ak_tracker: an atomic done reads an entry before its fields are written");

  fill_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) fill_early == '0)
  else $error("ak_tracker: a slot fill reads an entry before its fields are written");

  park_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) !park_early)
  else $error("ak_tracker: a park event reads an entry before its fields are written");

  queue_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) queue_early == '0)
  else $error("ak_tracker: a resource queue pop reads an entry before its fields are written");

  coh_queue_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) coh_queue_early == '0)
  else $error("ak_tracker: a coherence queue pop reads an entry before its fields are written");

  forward_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) !forward_early)
  else $error("ak_tracker: a forwarded atomic is read before its fields are written");

  resolve_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) !resolve_early)
  else $error("ak_tracker: a bias resolve reads a waiter before its fields are written");

  stale_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) stale_early == '0)
  else $error("ak_tracker: a stale writeback report reads an entry before its fields are written");

  // COVERS
  // Lane 1's offer is taken in the cycle in which the internal entry before
  // it is written, and entries are read in that cycle.
  internal_then_offer_taken :
  cover property (@(posedge clk) disable iff (!rst_n) internal_take ##1 alloc_fire[NumLanes-1]);

  read_while_internal_written :
  cover property (@(posedge clk) disable iff (!rst_n) internal_q && any_read);

endmodule
