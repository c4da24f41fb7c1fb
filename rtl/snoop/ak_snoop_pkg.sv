// Types and address helpers of the back-invalidate engine.
package ak_snoop_pkg;

  import ak_pkg::*;

  localparam int unsigned NumSnoopTags = 1 << SnoopTagWidth;
  localparam int unsigned GranuleLineWidth = WindowGranuleWidth - LineOffsetWidth;
  localparam int unsigned HostLineWidth = HostAddrWidth - LineOffsetWidth;
  localparam int unsigned QuarantineBoundWidth = 8;  // QUARANTINE register
  localparam int unsigned RspStateWidth = $bits(snoop_rsp_e);  // reserved values included

  // Elapsed time is compared one check round after the timeout at the latest,
  // so one bit above the register keeps the difference from wrapping.
  localparam int unsigned StampWidth = SnoopTimeoutWidth + 1;

  // TAG TABLE
  typedef enum logic [1:0] {
    TagFree        = 2'd0,
    TagBusy        = 2'd1,  // index is the slot of the snoop
    TagQuarantined = 2'd2,  // index is the quarantine entry
    TagRetired     = 2'd3   // released unanswered, unused until the host is contained
  } tag_state_e;

  typedef struct packed {
    tag_state_e                state;
    logic [SnoopSlotWidth-1:0] index;
  } tag_entry_t;

  // SLOTS
  typedef enum logic [2:0] {
    SlotFree    = 3'd0,
    SlotQueued  = 3'd1,  // waiting for egress
    SlotIssued  = 3'd2,  // taken by egress, not yet on the link
    SlotSent    = 3'd3,  // on the link, timer running
    SlotDone    = 3'd4,  // resolved, the request waits for its other target
    SlotTagless = 3'd5   // host out of tags, never sent, expired at its next check
  } slot_state_e;

  localparam int unsigned SnoopHostWidth = 1;  // host of a slot

  // Slots 0 to 31 belong to host 0 and 32 to 63 to host 1 in the 2H build.
  function automatic logic [SnoopHostWidth-1:0] snoop_host(int unsigned hosts,
                                                           logic [SnoopSlotWidth-1:0] slot);
    return (hosts == 2) ? slot[SnoopSlotWidth-1] : 1'b0;
  endfunction

  typedef enum logic [1:0] {
    RspMatch    = 2'd0,
    RspUnknown  = 2'd1,
    RspLate     = 2'd2,
    RspBadState = 2'd3
  } rsp_class_e;

  // Word of the issue queue in front of egress
  typedef struct packed {
    logic [SnoopSlotWidth-1:0] slot;
    snoop_opcode_e             opcode;
    logic [SnoopTagWidth-1:0]  tag;
    logic [HostLineWidth-1:0]  host_line;
  } issue_t;

  // REVERSE TRANSLATION
  typedef struct packed {
    logic                     hit;
    logic [HostLineWidth-1:0] host_line;
  } host_line_t;

  // A host granule past the top of the host address space is no hit, because
  // no host address translates to it.
  function automatic host_line_t window_reverse(window_t window, logic [LineAddrWidth-1:0] line);
    host_line_t                       result;
    logic       [DpaGranuleWidth-1:0] offset;
    logic       [ HostGranuleWidth:0] host_granule;
    offset = line[LineAddrWidth-1:GranuleLineWidth] - window.dpa_base;
    host_granule = {1'b0, window.host_base} + (HostGranuleWidth + 1)'(offset);
    result.hit = window.valid && (offset < window.size) && !host_granule[HostGranuleWidth];
    result.host_line = {host_granule[HostGranuleWidth-1:0], line[GranuleLineWidth-1:0]};
    return result;
  endfunction

endpackage
