// Head events, retirement, wake-up and atomic forwarding of the line chains.
module ak_tracker_sched
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS = 256
) (
    input logic clk,
    input logic rst_n,

    // EVENTS
    input logic [NumLanes-1:0]                 link_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0] link_entry,
    input logic [NumLanes-1:0]                 link_head,

    input logic [NumLanes-1:0]                 solo_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0] solo_entry,

    input logic [NumMemChannels-1:0]                 write_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] write_done_entry,

    input logic                  amo_done_valid,
    input logic [EntryWidth-1:0] amo_done_entry,
    input logic                  amo_done_wrote,

    input logic                  amo_issue_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [EntryWidth-1:0] amo_issue_entry,  // upper bits stay zero below 256 entries
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  amo_issue_poison,

    input logic [NumLanes-1:0]                 response_fire,
    input logic [NumLanes-1:0][EntryWidth-1:0] response_entry,

    input  logic                  retire_queue_valid,
    input  logic [EntryWidth-1:0] retire_queue_entry,
    output logic                  retire_queue_pop,

    // ENTRY STATE
    input logic       [TRACKERS-1:0]                 entry_head,
    input logic       [TRACKERS-1:0]                 entry_next_valid,
    input logic       [TRACKERS-1:0][EntryWidth-1:0] entry_next,
    input logic       [TRACKERS-1:0]                 entry_fill_done,
    input logic       [TRACKERS-1:0]                 entry_claimed,
    input logic       [TRACKERS-1:0]                 entry_finished,
    input logic       [TRACKERS-1:0]                 entry_dirty,
    input logic       [TRACKERS-1:0]                 entry_parked,    // answered, held for its verdict
    input logic       [TRACKERS-1:0]                 entry_answered,  // a released writer's answer is sent
    input logic       [TRACKERS-1:0]                 entry_waiter_valid,
    input logic       [TRACKERS-1:0][EntryWidth-1:0] entry_waiter,
    input alloc_req_t [TRACKERS-1:0]                 entry_req,

    // QUEUE PUSHES
    output logic [NumSchedPushPorts-1:0]                 push_valid,
    output logic [NumSchedPushPorts-1:0][QueueWidth-1:0] push_queue,
    output logic [NumSchedPushPorts-1:0][EntryWidth-1:0] push_entry,

    output logic [NumSchedCohPorts-1:0]                    coh_push_valid,
    output logic [NumSchedCohPorts-1:0][CohQueueWidth-1:0] coh_push_queue,
    output logic [NumSchedCohPorts-1:0][   EntryWidth-1:0] coh_push_entry,

    // ENTRY UPDATES
    output logic [  NumHeadPorts-1:0]                 activate_valid,
    output logic [  NumHeadPorts-1:0][EntryWidth-1:0] activate_entry,
    input  logic [  NumHeadPorts-1:0]                 pass_bypass,  // went straight to the filter
    input  logic [  NumHeadPorts-1:0]                 head_device,  // on a device-biased page
    output logic [NumFinishPorts-1:0]                 finish_valid,
    output logic [NumFinishPorts-1:0][EntryWidth-1:0] finish_entry,
    output logic                                      claim_valid,
    output logic [    EntryWidth-1:0]                 claim_entry,
    output logic [NumRetirePorts-1:0]                 wake_valid,
    output logic [NumRetirePorts-1:0][EntryWidth-1:0] wake_entry,
    output logic [NumRetirePorts-1:0]                 retire_valid,
    output logic [NumRetirePorts-1:0][EntryWidth-1:0] retire_entry,

    // FORWARDED ATOMIC SUCCESSOR
    output logic                  forward_valid,
    output logic [EntryWidth-1:0] forward_entry,
    output logic                  forward_poison,
    input  logic                  forward_take
);


  localparam int unsigned IndexWidth = $clog2(TRACKERS);

  // Push ports in a fixed order. Pushes from one port keep their order in a
  // queue, which keeps the memory writes of a forwarded atomic chain in order.
  localparam int unsigned PortHead = 0;
  localparam int unsigned PortWrite = PortHead + NumHeadPorts;
  localparam int unsigned PortAmo = PortWrite + NumMemChannels;
  localparam int unsigned PortWaiter = NumHeadPorts;

  logic [NumRetirePorts-1:0]                 wake_valid_q;
  logic [NumRetirePorts-1:0][EntryWidth-1:0] wake_entry_q;
  logic                                      waiter_valid_q;
  logic [    EntryWidth-1:0]                 waiter_entry_q;

  logic [NumSchedPushPorts-1:0]                    push_valid_d;
  logic [NumSchedPushPorts-1:0][   QueueWidth-1:0] push_queue_d;
  logic [NumSchedPushPorts-1:0][   EntryWidth-1:0] push_entry_d;
  logic [ NumSchedCohPorts-1:0]                    coh_valid_d;
  logic [ NumSchedCohPorts-1:0][CohQueueWidth-1:0] coh_queue_d;
  logic [ NumSchedCohPorts-1:0][   EntryWidth-1:0] coh_entry_d;

  logic                                      forward_valid_q;
  logic [    EntryWidth-1:0]                 forward_entry_q;
  logic                                      forward_poison_q;

  function automatic logic [QueueWidth-1:0] write_queue(logic [LineAddrWidth-1:0] line);
    return channel_of(line) ? QueueWidth'(QueueWrite1) : QueueWidth'(QueueWrite0);
  endfunction

  function automatic logic [QueueWidth-1:0] response_queue(source_e source);
    return (source == SrcHost0) ? QueueWidth'(QueueResponse0) : QueueWidth'(QueueResponse1);
  endfunction

  function automatic logic [CohQueueWidth-1:0] pass_queue(logic [FilterBankWidth-1:0] bank);
    return CohQueueWidth'(bank);
  endfunction

  function automatic logic finish_now(logic [EntryWidth-1:0] entry);
    logic hit;
    hit = 1'b0;
    for (int port = 0; port < NumFinishPorts; port++) begin
      hit = hit || (finish_valid[port] && finish_entry[port] == entry);
    end
    return hit;
  endfunction

  // CASCADE
  // A woken forwarded atomic that has already finished retires at once on
  // its own port. Going through the retire queue would cost three cycles per
  // entry and hold a same-line atomic chain below one issue every two cycles.
  // Each wake port reads the flags and the successor of its entry in
  // parallel, and the cascade only picks among those reads, so no flag read
  // feeds a successor read in the same cycle.
  logic [TRACKERS-1:0]                       entry_done;  // claimed and finished
  logic [NumRetirePorts-1:0]                 wake_done;
  logic [NumRetirePorts-1:0]                 wake_next_valid;
  logic [NumRetirePorts-1:0][EntryWidth-1:0] wake_next;
  logic [NumRetirePorts-1:0]                 cascade_select;
  logic                                      cascade_valid;
  logic [EntryWidth-1:0]                     cascade_entry;
  logic                                      cascade_next_valid;
  logic [EntryWidth-1:0]                     cascade_next;

  assign entry_done = entry_claimed & entry_finished;

  always_comb begin
    for (int port = 0; port < NumRetirePorts; port++) begin
      wake_done[port]       = wake_valid_q[port] && entry_done[IndexWidth'(wake_entry_q[port])];
      wake_next_valid[port] = entry_next_valid[IndexWidth'(wake_entry_q[port])];
      wake_next[port]       = entry_next[IndexWidth'(wake_entry_q[port])];
    end
  end

  // Lowest woken port wins
  always_comb begin
    cascade_select = '0;
    cascade_valid  = 1'b0;
    for (int port = NumRetirePorts - 1; port >= 0; port--) begin
      if (wake_done[port]) begin
        cascade_select       = '0;
        cascade_select[port] = 1'b1;
        cascade_valid        = 1'b1;
      end
    end
  end

  always_comb begin
    cascade_entry      = '0;
    cascade_next_valid = 1'b0;
    cascade_next       = '0;
    for (int port = 0; port < NumRetirePorts; port++) begin
      if (cascade_select[port]) begin
        cascade_entry      = wake_entry_q[port];
        cascade_next_valid = wake_next_valid[port];
        cascade_next       = wake_next[port];
      end
    end
  end

  // HEAD EVENTS
  // A new head without a predecessor, or a successor woken by a retirement.
  logic [NumHeadPorts-1:0]                 head_valid;
  logic [NumHeadPorts-1:0][EntryWidth-1:0] head_entry;

  always_comb begin
    for (int port = 0; port < NumLanes; port++) begin
      head_valid[port] = link_valid[port] && link_head[port];
      head_entry[port] = link_entry[port];
    end
    for (int port = 0; port < NumRetirePorts; port++) begin
      head_valid[NumLanes+port] = wake_valid_q[port] && !cascade_select[port];
      head_entry[NumLanes+port] = wake_entry_q[port];
    end
  end

  // FINISH EVENTS
  always_comb begin
    finish_valid[0] = amo_done_valid && !amo_done_wrote &&
        !entry_dirty[IndexWidth'(amo_done_entry)];
    finish_entry[0] = amo_done_entry;
    for (int channel = 0; channel < NumMemChannels; channel++) begin
      finish_valid[1+channel] = write_done_valid[channel] &&
          entry_req[IndexWidth'(write_done_entry[channel])].op == TrkAtomic &&
          !entry_req[IndexWidth'(write_done_entry[channel])].poison;
      finish_entry[1+channel] = write_done_entry[channel];
    end
  end

  // PUSH DECISIONS
  // Each decision reads a few fields of the whole request record.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int port = 0; port < NumHeadPorts; port++) begin
      activate_valid[port] = head_valid[port] &&
          !(port >= NumLanes && entry_claimed[IndexWidth'(head_entry[port])]);
      activate_entry[port] = head_entry[port];
    end
  end

  always_comb begin
    push_valid_d = '0;
    push_queue_d = '0;
    push_entry_d = '0;
    coh_valid_d  = '0;
    coh_queue_d  = '0;
    coh_entry_d  = '0;

    // An active entry makes its filter pass first. A claimed atomic needs
    // none, because its predecessor's pass left the line with no holder, and
    // an entry on a device-biased page waits for a result slot instead.
    for (int port = 0; port < NumHeadPorts; port++) begin
      logic       [EntryWidth-1:0] entry;
      alloc_req_t                  req;
      logic                        claimed;
      entry   = head_entry[port];
      req     = entry_req[IndexWidth'(entry)];
      claimed = port >= NumLanes && entry_claimed[IndexWidth'(entry)];
      coh_entry_d[port] = entry;
      coh_valid_d[port] = activate_valid[port] && !pass_bypass[port];
      coh_queue_d[port] = head_device[port] ? CohQueueWidth'(QueueDevice) :
          pass_queue(req.line[FilterBankWidth-1:0]);
      push_entry_d[PortHead+port] = entry;
      push_queue_d[PortHead+port] = QueueWidth'(QueueRetire);
      push_valid_d[PortHead+port] = head_valid[port] && claimed &&
          (entry_finished[IndexWidth'(entry)] || finish_now(entry));
    end

    // A clean eviction answered at its link stage
    for (int port = 0; port < NumLanes; port++) begin
      alloc_req_t req;
      req = entry_req[IndexWidth'(solo_entry[port])];
      if (solo_valid[port] && req.op == TrkEvict) begin
        push_valid_d[PortHead+port] = 1'b1;
        push_queue_d[PortHead+port] = response_queue(req.source);
        push_entry_d[PortHead+port] = solo_entry[port];
      end
    end

    // The refused requester of a recall tries its pass again.
    coh_entry_d[PortWaiter] = waiter_entry_q;
    coh_valid_d[PortWaiter] = waiter_valid_q;
    coh_queue_d[PortWaiter] =
        pass_queue(entry_req[IndexWidth'(waiter_entry_q)].line[FilterBankWidth-1:0]);

    for (int channel = 0; channel < NumMemChannels; channel++) begin
      logic       [EntryWidth-1:0] entry;
      alloc_req_t                  req;
      entry = write_done_entry[channel];
      req = entry_req[IndexWidth'(entry)];
      push_entry_d[PortWrite+channel] = entry;
      if (req.op == TrkAtomic && !req.poison) begin
        push_valid_d[PortWrite+channel] = write_done_valid[channel] && entry_head[IndexWidth'(entry)];
        push_queue_d[PortWrite+channel] = QueueWidth'(QueueRetire);
      end else if (is_internal(req.op) || entry_answered[IndexWidth'(entry)]) begin
        push_valid_d[PortWrite+channel] = write_done_valid[channel];
        push_queue_d[PortWrite+channel] = QueueWidth'(QueueRetire);
      end else begin
        push_valid_d[PortWrite+channel] = write_done_valid[channel];
        push_queue_d[PortWrite+channel] = response_queue(req.source);
      end
    end

    // An atomic that changed nothing still writes a dirty slot.
    push_entry_d[PortAmo] = amo_done_entry;
    if (amo_done_wrote || entry_dirty[IndexWidth'(amo_done_entry)]) begin
      push_valid_d[PortAmo] = amo_done_valid;
      push_queue_d[PortAmo] = write_queue(entry_req[IndexWidth'(amo_done_entry)].line);
    end else begin
      push_valid_d[PortAmo] = amo_done_valid && entry_head[IndexWidth'(amo_done_entry)];
      push_queue_d[PortAmo] = QueueWidth'(QueueRetire);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */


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

  // RETIREMENT
  // Responses retire on their handshake, finished atomics and internal
  // entries through the retire queue or the cascade. A parked writeback
  // stays after its answer until it is released.
  assign retire_queue_pop = retire_queue_valid;

  always_comb begin
    for (int port = 0; port < NumLanes; port++) begin
      retire_valid[port] = response_fire[port] &&
          !entry_parked[IndexWidth'(response_entry[port])];
      retire_entry[port] = response_entry[port];
    end
    retire_valid[RetireQueuePort] = retire_queue_valid;
    retire_entry[RetireQueuePort] = retire_queue_entry;
    retire_valid[CascadePort]     = cascade_valid;
    retire_entry[CascadePort]     = cascade_entry;
  end

  // WAKE-UP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_valid_q   <= '0;
      waiter_valid_q <= 1'b0;
    end else begin
      for (int port = 0; port < NumRetirePorts; port++) begin
        if (port != CascadePort) begin
          wake_valid_q[port] <= retire_valid[port] &&
              entry_next_valid[IndexWidth'(retire_entry[port])];
        end
      end
      wake_valid_q[CascadePort] <= cascade_valid && cascade_next_valid;
      waiter_valid_q <= retire_queue_valid &&
          entry_waiter_valid[IndexWidth'(retire_queue_entry)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_entry_q   <= '0;
      waiter_entry_q <= '0;
    end else begin
      for (int port = 0; port < NumRetirePorts; port++) begin
        if (port != CascadePort) begin
          wake_entry_q[port] <= entry_next[IndexWidth'(retire_entry[port])];
        end
      end
      wake_entry_q[CascadePort] <= cascade_next;
      waiter_entry_q <= entry_waiter[IndexWidth'(retire_queue_entry)];
    end
  end

  assign wake_valid = wake_valid_q;
  assign wake_entry = wake_entry_q;

  // ATOMIC FORWARDING
  // A linked atomic successor with its operand in place is claimed when its
  // predecessor issues and is offered two cycles later.
  always_comb begin
    logic [EntryWidth-1:0] successor;
    successor = entry_next[IndexWidth'(amo_issue_entry)];
    claim_entry = successor;
    claim_valid = amo_issue_fire && entry_next_valid[IndexWidth'(amo_issue_entry)] &&
        entry_req[IndexWidth'(successor)].op == TrkAtomic && !entry_req[IndexWidth'(successor)].poison &&
        entry_fill_done[IndexWidth'(successor)];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_valid_q <= 1'b0;
    end else if (claim_valid) begin
      forward_valid_q <= 1'b1;
    end else if (forward_take) begin
      forward_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_entry_q  <= '0;
      forward_poison_q <= 1'b0;
    end else if (claim_valid) begin
      forward_entry_q  <= claim_entry;
      forward_poison_q <= amo_issue_poison;
    end
  end

  assign forward_valid  = forward_valid_q;
  assign forward_entry  = forward_entry_q;
  assign forward_poison = forward_poison_q;

endmodule
