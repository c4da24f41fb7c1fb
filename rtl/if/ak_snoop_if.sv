// Snoops from the tracker to the back-invalidate engine, dirty landings and writeback checks.
interface ak_snoop_if;
  import ak_pkg::*;

  // Snoop of one line on behalf of a tracker entry
  logic        req_valid;
  logic        req_ready;
  snoop_req_t  req;

  // Every target answered or timed out
  logic        done_valid;
  snoop_done_t done;

  // Dirty landing: the engine asks before it writes a dirty line into the
  // entry's slot. The tracker grants only while no memory read of the entry
  // can still write the slot, and marks the slot dirty in the granting cycle.
  logic                  land_valid;
  logic                  land_ready;
  logic [EntryWidth-1:0] land_entry;

  // WR_EVICT check against live and quarantined snoops, answered in the same cycle
  logic                     wb_check_valid;
  logic [NumHosts-1:0]      wb_check_host;     // one-hot writer
  logic [LineAddrWidth-1:0] wb_check_line;
  logic                     wb_check_live;     // live INV to the host for the line, or live INV_SET for its set
  logic                     wb_check_line_live;  // live INV to the host for the line
  logic                     wb_check_quarantined;  // quarantined tag of the host for the line or its set
  logic                     wb_check_set_answered;  // the host has answered the INV_SET of the line's locked set

  modport tracker(
      output req_valid, output req, input req_ready,
      input done_valid, input done,
      input land_valid, input land_entry, output land_ready,
      output wb_check_valid, output wb_check_host, output wb_check_line,
      input wb_check_live, input wb_check_line_live, input wb_check_quarantined,
      input wb_check_set_answered
  );
  modport engine(
      input req_valid, input req, output req_ready,
      output done_valid, output done,
      output land_valid, output land_entry, input land_ready,
      input wb_check_valid, input wb_check_host, input wb_check_line,
      output wb_check_live, output wb_check_line_live, output wb_check_quarantined,
      output wb_check_set_answered
  );
endinterface
