// Error reports and event pulses of the request tracker.
module ak_tracker_elog
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = 256
) (
    input logic clk,
    input logic rst_n,

    input alloc_req_t [TRACKERS-1:0] entry_req,

    // MEMORY COMPLETIONS
    input logic [NumMemChannels-1:0]                 read_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] read_done_entry,
    input logic [NumMemChannels-1:0]                 read_done_poison,
    input logic [NumMemChannels-1:0]                 read_done_error,
    input logic [NumMemChannels-1:0]                 write_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] write_done_entry,
    input logic [NumMemChannels-1:0]                 write_done_error,

    // STALE WRITEBACKS
    input logic [NumLanes-1:0]                          stale_route_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0]          stale_route_entry,
    input logic [2*FilterResultPorts-1:0]                 stale_pass_valid,  // both places of each result
    input logic [2*FilterResultPorts-1:0][EntryWidth-1:0] stale_pass_entry,
    input logic [NumLanes-1:0]                          stale_answer_valid,
    input logic [NumLanes-1:0][EntryWidth-1:0]          stale_answer_entry,

    ak_elog_if.src elog,

    // EVENTS
    input  logic [NumMemChannels-1:0] read_fire,
    input  logic [NumMemChannels-1:0] write_fire,
    input  logic                      amo_executed,  // an atomic done on a line without poison
    output logic                      evt_atomic,
    output logic                      evt_mem_read,
    output logic                      evt_mem_write
);

  localparam int unsigned IndexWidth = $clog2(TRACKERS);
  localparam int unsigned EventWidth = 16;
  localparam int unsigned NumStaleSources = 2 * NumLanes + 2 * FilterResultPorts;
  localparam int unsigned NumSources = 2 * NumMemChannels + NumStaleSources;

  // ERROR LOG
  // Each source has a small FIFO. A report that finds its FIFO full is
  // dropped and counted through the lost pulse.
  logic        [     NumSources-1:0]                  push;
  logic        [     NumSources-1:0]                  push_ready;
  elog_entry_t [     NumSources-1:0]                  push_entry;
  logic        [     NumSources-1:0]                  pending;
  elog_entry_t [     NumSources-1:0]                  pending_entry;
  logic        [     NumSources-1:0]                  grant;
  logic                                               load;
  logic                                               valid_q;
  elog_entry_t                                        entry_q;
  logic                                               lost_q;
  logic        [NumStaleSources-1:0]                  stale_valid_q;
  logic        [NumStaleSources-1:0][EntryWidth-1:0]  stale_entry_q;

  // Record builders take the whole request and use part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elog_entry_t make_report(elog_class_e class_id, alloc_req_t req);
    /* verilator lint_on UNUSEDSIGNAL */
    elog_entry_t report;
    report.class_id = class_id;
    report.source   = req.source;
    report.tag      = req.tag;
    report.addr     = HostAddrWidth'({req.line, LineOffsetWidth'(0)});
    return report;
  endfunction

  // Stale writebacks are registered before their request is read, because
  // some of them name the writer through another entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_valid_q <= '0;
    end else begin
      stale_valid_q <= {stale_answer_valid, stale_pass_valid, stale_route_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_entry_q <= '0;
    end else begin
      stale_entry_q <= {stale_answer_entry, stale_pass_entry, stale_route_entry};
    end
  end

  always_comb begin
    for (int channel = 0; channel < NumMemChannels; channel++) begin
      push[channel] = read_done_valid[channel] && read_done_poison[channel];
      push_entry[channel] = make_report(
        read_done_error[channel] ? ElogMemReadErr : ElogMemPoison,
        entry_req[IndexWidth'(read_done_entry[channel])]
      );
      push[NumMemChannels+channel] = write_done_valid[channel] && write_done_error[channel];
      push_entry[NumMemChannels+channel] =
          make_report(ElogMemWriteErr, entry_req[IndexWidth'(write_done_entry[channel])]);
    end
    for (int source = 0; source < NumStaleSources; source++) begin
      push[2*NumMemChannels+source] = stale_valid_q[source];
      push_entry[2*NumMemChannels+source] =
          make_report(ElogStaleWriteback, entry_req[IndexWidth'(stale_entry_q[source])]);
    end
  end

  for (genvar source = 0; source < NumSources; source++) begin : g_fifo
    ak_fifo #(
        .WIDTH($bits(elog_entry_t)),
        .DEPTH(2)
    ) u_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(push[source]),
        .push_ready(push_ready[source]),
        .push_data(push_entry[source]),
        .pop_valid(pending[source]),
        .pop_ready(grant[source] && load),
        .pop_data(pending_entry[source]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count(),  // occupancy is not needed, push_ready tells full
        .full(),
        .empty()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  ak_rr_arb #(
      .NUM_REQ(NumSources)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pending),
      .advance    (load),
      .grant      (grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_index()  // the one-hot grant selects the report
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign load = (!valid_q || elog.ready) && (pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      lost_q  <= 1'b0;
    end else begin
      if (load) begin
        valid_q <= 1'b1;
      end else if (elog.ready) begin
        valid_q <= 1'b0;
      end
      lost_q <= (push & ~push_ready) != '0;
    end
  end

  // The one-hot grant selects the report, so no index passes the last source.
  elog_entry_t granted_entry;

  always_comb begin
    granted_entry = '0;
    for (int source = 0; source < NumSources; source++) begin
      if (grant[source]) begin
        granted_entry = granted_entry | pending_entry[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (load) begin
      entry_q <= granted_entry;
    end
  end

  assign elog.valid = valid_q;
  assign elog.entry = entry_q;
  assign elog.lost  = lost_q;

  // EVENT PULSES
  // Two memory commands can leave in one cycle while an event input counts
  // one per cycle, so the surplus is held back and pulsed later.
  logic [EventWidth-1:0] read_backlog_q;
  logic [EventWidth-1:0] write_backlog_q;
  logic                  evt_atomic_q;
  logic                  evt_mem_read_q;
  logic                  evt_mem_write_q;

  function automatic logic [EventWidth-1:0] drain_backlog(logic [EventWidth-1:0] backlog,
                                                          logic [NumMemChannels-1:0] fire);
    logic [EventWidth+1:0] total;
    total = (EventWidth + 2)'(backlog) + (EventWidth + 2)'(fire[0]) + (EventWidth + 2)'(fire[1]);
    if (total != '0) begin
      total = total - 1'b1;
    end
    return (total > (EventWidth + 2)'({EventWidth{1'b1}})) ? '1 : EventWidth'(total);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_backlog_q  <= '0;
      write_backlog_q <= '0;
      evt_atomic_q    <= 1'b0;
      evt_mem_read_q  <= 1'b0;
      evt_mem_write_q <= 1'b0;
    end else begin
      read_backlog_q  <= drain_backlog(read_backlog_q, read_fire);
      write_backlog_q <= drain_backlog(write_backlog_q, write_fire);
      evt_atomic_q    <= amo_executed;
      evt_mem_read_q  <= (read_backlog_q != '0) || (read_fire != '0);
      evt_mem_write_q <= (write_backlog_q != '0) || (write_fire != '0);
    end
  end

  assign evt_atomic    = evt_atomic_q;
  assign evt_mem_read  = evt_mem_read_q;
  assign evt_mem_write = evt_mem_write_q;

endmodule
