// Steps after the filter pass: memory reads, snoops, and the step that needs the line.
module ak_tracker_steps
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS = 256
) (
    input logic clk,
    input logic rst_n,

    // EVENTS
    input filter_result_t [FilterResultPorts-1:0] result,
    input logic           [FilterResultPorts-1:0] result_done,
    input logic           [FilterResultPorts-1:0] result_retry,
    input logic           [FilterResultPorts-1:0] result_reject,
    input logic           [FilterResultPorts-1:0] result_stale,
    input logic           [FilterResultPorts-1:0] result_merge,  // a writeback merges into it now
    input logic           [FilterResultPorts-1:0] snoop_bypass,

    input logic        done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input snoop_done_t done,  // entry and timeout only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        done_write,

    input logic [NumMergePorts-1:0]                 merge_done_valid,
    input logic [NumMergePorts-1:0][EntryWidth-1:0] merge_done_entry,

    input logic [NumMemChannels-1:0]                 read_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] read_done_entry,

    input logic [NumLanes-1:0]                 fill_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0] fill_entry,

    input logic                   park_event_valid,
    input logic [ EntryWidth-1:0] park_event_entry,
    input logic                   park_event_release,  // the writer, else the target
    input logic [  TRACKERS-1:0]  release_kept,  // the released writer was kept

    // ENTRY STATE
    input alloc_req_t [TRACKERS-1:0] entry_req,
    input logic       [TRACKERS-1:0] entry_passed,
    input logic       [TRACKERS-1:0] entry_snoop_wait,
    input logic       [TRACKERS-1:0] entry_merge_wait,
    input logic       [TRACKERS-1:0] entry_park_wait,
    input logic       [TRACKERS-1:0] entry_dirty,
    input logic       [TRACKERS-1:0] entry_stale,
    input logic       [TRACKERS-1:0] entry_read_done,
    input logic       [TRACKERS-1:0] entry_fill_done,
    input logic       [TRACKERS-1:0] entry_solo,
    input logic       [TRACKERS-1:0] entry_read_held,

    // RESOURCE QUEUE PUSHES
    output logic [NumStepPorts-1:0]                 push_valid,
    output logic [NumStepPorts-1:0][QueueWidth-1:0] push_queue,
    output logic [NumStepPorts-1:0][EntryWidth-1:0] push_entry,

    // COHERENCE QUEUE PUSHES
    output logic [FilterResultPorts-1:0]                    coh_push_valid,
    output logic [FilterResultPorts-1:0][CohQueueWidth-1:0] coh_push_queue,
    output logic [FilterResultPorts-1:0][   EntryWidth-1:0] coh_push_entry
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);

  // Ports in priority order. When two conditions of an entry are met in one
  // cycle, the event of the higher port pushes, and a lower port only looks
  // at the registered flags of the higher ones.
  localparam int unsigned PortResult = 0;
  localparam int unsigned PortDone = PortResult + FilterResultPorts;
  localparam int unsigned PortMerge = PortDone + 1;
  localparam int unsigned PortRead = PortMerge + NumMergePorts;
  localparam int unsigned PortFill = PortRead + NumMemChannels;
  localparam int unsigned PortPark = PortFill + NumLanes;

  function automatic logic [QueueWidth-1:0] read_queue(logic [LineAddrWidth-1:0] line);
    return channel_of(line) ? QueueWidth'(QueueRead1) : QueueWidth'(QueueRead0);
  endfunction

  function automatic logic [QueueWidth-1:0] write_queue(logic [LineAddrWidth-1:0] line);
    return channel_of(line) ? QueueWidth'(QueueWrite1) : QueueWidth'(QueueWrite0);
  endfunction

  function automatic logic [QueueWidth-1:0] response_queue(source_e source);
    return (source == SrcHost0) ? QueueWidth'(QueueResponse0) : QueueWidth'(QueueResponse1);
  endfunction

  // The step once the line is final. A dirty slot is written to memory
  // first, and the write completion then sends the response or retires.
  // Record builders take the whole request and use part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [QueueWidth-1:0] step_queue(alloc_req_t req, logic dirty, logic stale);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [QueueWidth-1:0] queue;
    if (req.op == TrkWr) begin
      queue = write_queue(req.line);
    end else if (req.op == TrkWrEvict) begin
      queue = stale ? response_queue(req.source) : write_queue(req.line);
    end else if (req.op == TrkAtomic && !req.poison) begin
      queue = QueueWidth'(QueueAmo);
    end else if (dirty) begin
      queue = write_queue(req.line);
    end else if (is_internal(req.op)) begin
      queue = QueueWidth'(QueueRetire);
    end else begin
      queue = response_queue(req.source);
    end
    return queue;
  endfunction

  // SAME-CYCLE EVENTS
  function automatic logic fill_now(logic [EntryWidth-1:0] entry);
    logic hit;
    hit = 1'b0;
    for (int port = 0; port < NumLanes; port++) begin
      hit = hit || (fill_valid[port] && fill_entry[port] == entry);
    end
    return hit;
  endfunction

  function automatic logic read_now(logic [EntryWidth-1:0] entry);
    logic hit;
    hit = 1'b0;
    for (int port = 0; port < NumMemChannels; port++) begin
      hit = hit || (read_done_valid[port] && read_done_entry[port] == entry);
    end
    return hit;
  endfunction

  function automatic logic merge_now(logic [EntryWidth-1:0] entry);
    logic hit;
    hit = 1'b0;
    for (int port = 0; port < NumMergePorts; port++) begin
      hit = hit || (merge_done_valid[port] && merge_done_entry[port] == entry);
    end
    return hit;
  endfunction

  // A target with a parked place waits as for a merge until it resumes.
  function automatic logic waiting(logic [EntryWidth-1:0] entry);
    logic resumed;
    resumed = park_event_valid && !park_event_release && park_event_entry == entry;
    return (entry_merge_wait[IndexWidth'(entry)] && !merge_now(entry)) ||
        (entry_park_wait[IndexWidth'(entry)] && !resumed);
  endfunction

  function automatic logic parking(logic [EntryWidth-1:0] entry);
    logic resumed;
    resumed = park_event_valid && !park_event_release && park_event_entry == entry;
    return entry_park_wait[IndexWidth'(entry)] && !resumed;
  endfunction

  logic [FilterResultPorts-1:0]                    read_hold;  // read waits for a merged writeback
  logic [NumStepPorts-1:0]                      push_valid_d;
  logic [NumStepPorts-1:0][     QueueWidth-1:0] push_queue_d;
  logic [NumStepPorts-1:0][     EntryWidth-1:0] push_entry_d;
  logic [FilterResultPorts-1:0]                    coh_valid_d;
  logic [FilterResultPorts-1:0][CohQueueWidth-1:0] coh_queue_d;
  logic [FilterResultPorts-1:0][   EntryWidth-1:0] coh_entry_d;

  always_comb begin
    read_hold    = '0;
    push_valid_d = '0;
    push_queue_d = '0;
    push_entry_d = '0;
    coh_valid_d  = '0;
    coh_queue_d  = '0;
    coh_entry_d  = '0;

    // PASS RESULTS
    // Reads and atomics read memory at once, in parallel with any snoop.
    // While a merged writeback is still writing the slot, the read waits for
    // it, because a merge dropped at this pass would otherwise let the
    // writeback's data land over the memory data.
    for (int port = 0; port < FilterResultPorts; port++) begin
      logic [EntryWidth-1:0] entry;
      alloc_req_t            req;
      logic                  snooped;
      logic                  filled;
      entry   = result[port].entry;
      req     = entry_req[IndexWidth'(entry)];
      snooped = result[port].snoop_hosts != '0;
      filled  = !needs_fill(req.op) || entry_fill_done[IndexWidth'(entry)] || fill_now(entry);
      push_entry_d[PortResult+port] = entry;
      read_hold[port] = result_done[port] && needs_read(req.op, req.poison) &&
          (waiting(entry) || result_merge[port]);
      if (needs_read(req.op, req.poison)) begin
        push_valid_d[PortResult+port] = result_done[port] && !read_hold[port];
        push_queue_d[PortResult+port] = read_queue(req.line);
      end else begin
        push_valid_d[PortResult+port] = result_done[port] && !snooped && filled &&
            !waiting(entry) && !result_merge[port];
        push_queue_d[PortResult+port] = step_queue(
            req,
            entry_dirty[IndexWidth'(entry)] && !result_reject[port],
            entry_stale[IndexWidth'(entry)] || result_stale[port]
        );
      end

      coh_entry_d[port] = entry;
      if (result_retry[port]) begin
        coh_valid_d[port] = 1'b1;
        coh_queue_d[port] = CohQueueWidth'(req.line[FilterBankWidth-1:0]);
      end else begin
        coh_valid_d[port] = result_done[port] && snooped && !snoop_bypass[port];
        coh_queue_d[port] = CohQueueWidth'(snoop_queue(result[port].snoop_hosts));
      end
    end

    // SNOOP DONE
    // A timed-out snoop leaves the line poisoned, and every owner but a
    // full-line write then writes it to memory.
    begin
      logic [EntryWidth-1:0] entry;
      alloc_req_t            req;
      logic                  read_ok;
      logic                  filled;
      entry   = done.entry;
      req     = entry_req[IndexWidth'(entry)];
      read_ok = !needs_read(req.op, req.poison) || entry_read_done[IndexWidth'(entry)] ||
          read_now(entry);
      filled  = !needs_fill(req.op) || entry_fill_done[IndexWidth'(entry)] || fill_now(entry);
      push_entry_d[PortDone] = entry;
      push_valid_d[PortDone] = done_valid && entry_passed[IndexWidth'(entry)] && read_ok &&
          filled && !waiting(entry);
      push_queue_d[PortDone] = step_queue(
          req,
          entry_dirty[IndexWidth'(entry)] || (done.timed_out && !done_write),
          entry_stale[IndexWidth'(entry)]
      );
    end

    // MERGED WRITEBACK DONE
    for (int port = 0; port < NumMergePorts; port++) begin
      logic [EntryWidth-1:0] entry;
      alloc_req_t            req;
      logic                  read_ok;
      logic                  filled;
      entry   = merge_done_entry[port];
      req     = entry_req[IndexWidth'(entry)];
      read_ok = !needs_read(req.op, req.poison) || entry_read_done[IndexWidth'(entry)] ||
          read_now(entry);
      filled  = !needs_fill(req.op) || entry_fill_done[IndexWidth'(entry)] || fill_now(entry);
      push_entry_d[PortMerge+port] = entry;
      if (entry_read_held[IndexWidth'(entry)]) begin
        push_valid_d[PortMerge+port] = merge_done_valid[port] && !parking(entry);
        push_queue_d[PortMerge+port] = read_queue(req.line);
      end else begin
        push_valid_d[PortMerge+port] = merge_done_valid[port] && !parking(entry) &&
            entry_passed[IndexWidth'(entry)] && !entry_snoop_wait[IndexWidth'(entry)] &&
            read_ok && filled;
        push_queue_d[PortMerge+port] =
            step_queue(req, entry_dirty[IndexWidth'(entry)], entry_stale[IndexWidth'(entry)]);
      end
    end

    // MEMORY READ DONE
    for (int channel = 0; channel < NumMemChannels; channel++) begin
      logic [EntryWidth-1:0] entry;
      alloc_req_t            req;
      logic                  filled;
      entry  = read_done_entry[channel];
      req    = entry_req[IndexWidth'(entry)];
      filled = !needs_fill(req.op) || entry_fill_done[IndexWidth'(entry)] || fill_now(entry);
      push_entry_d[PortRead+channel] = entry;
      push_valid_d[PortRead+channel] = read_done_valid[channel] &&
          entry_passed[IndexWidth'(entry)] && !entry_snoop_wait[IndexWidth'(entry)] &&
          !entry_merge_wait[IndexWidth'(entry)] && !entry_park_wait[IndexWidth'(entry)] && filled;
      push_queue_d[PortRead+channel] =
          step_queue(req, entry_dirty[IndexWidth'(entry)], entry_stale[IndexWidth'(entry)]);
    end

    // SLOT FILLED
    // A writeback answered at its link stage only waits for its data.
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [EntryWidth-1:0] entry;
      alloc_req_t            req;
      logic                  read_ok;
      entry   = fill_entry[lane];
      req     = entry_req[IndexWidth'(entry)];
      read_ok = !needs_read(req.op, req.poison) || entry_read_done[IndexWidth'(entry)];
      push_entry_d[PortFill+lane] = entry;
      if (entry_solo[IndexWidth'(entry)]) begin
        push_valid_d[PortFill+lane] = fill_valid[lane];
        push_queue_d[PortFill+lane] = response_queue(req.source);
      end else begin
        push_valid_d[PortFill+lane] = fill_valid[lane] && entry_passed[IndexWidth'(entry)] &&
            !entry_snoop_wait[IndexWidth'(entry)] && !entry_merge_wait[IndexWidth'(entry)] &&
            !entry_park_wait[IndexWidth'(entry)] && read_ok;
        push_queue_d[PortFill+lane] =
            step_queue(req, entry_dirty[IndexWidth'(entry)], entry_stale[IndexWidth'(entry)]);
      end
    end

    // PARKED WRITEBACKS
    // A released writer was answered at its fill. It writes its data when
    // it was kept and retires at once otherwise. A resumed target goes on as
    // after its last merge.
    begin
      logic [EntryWidth-1:0] entry;
      alloc_req_t            req;
      logic                  read_ok;
      logic                  filled;
      logic                  merging;  // a merge staged with the resume finishes it instead
      entry   = park_event_entry;
      merging = entry_merge_wait[IndexWidth'(entry)] && !merge_now(entry);
      req     = entry_req[IndexWidth'(entry)];
      read_ok = !needs_read(req.op, req.poison) || entry_read_done[IndexWidth'(entry)] ||
          read_now(entry);
      filled  = !needs_fill(req.op) || entry_fill_done[IndexWidth'(entry)] || fill_now(entry);
      push_entry_d[PortPark] = entry;
      if (park_event_release) begin
        push_valid_d[PortPark] = park_event_valid;
        push_queue_d[PortPark] = release_kept[IndexWidth'(entry)] ? write_queue(req.line) :
            QueueWidth'(QueueRetire);
      end else if (entry_read_held[IndexWidth'(entry)]) begin
        push_valid_d[PortPark] = park_event_valid && !merging;
        push_queue_d[PortPark] = read_queue(req.line);
      end else begin
        push_valid_d[PortPark] = park_event_valid && !merging && entry_passed[IndexWidth'(entry)] &&
            !entry_snoop_wait[IndexWidth'(entry)] && read_ok && filled;
        push_queue_d[PortPark] =
            step_queue(req, entry_dirty[IndexWidth'(entry)], entry_stale[IndexWidth'(entry)]);
      end
    end
  end

  // Pushes are registered to keep the queue link logic off the event paths.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid     <= '0;
      coh_push_valid <= '0;
    end else begin
      push_valid     <= push_valid_d;
      coh_push_valid <= coh_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_queue     <= '0;
      push_entry     <= '0;
      coh_push_queue <= '0;
      coh_push_entry <= '0;
    end else begin
      push_queue     <= push_queue_d;
      push_entry     <= push_entry_d;
      coh_push_queue <= coh_queue_d;
      coh_push_entry <= coh_entry_d;
    end
  end

endmodule
