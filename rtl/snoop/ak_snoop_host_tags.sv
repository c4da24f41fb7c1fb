// Snoop tags of one host: tag table, free tags, quarantine and the writeback check.
module ak_snoop_host_tags
  import ak_pkg::*, ak_snoop_pkg::*;
#(
    parameter  int unsigned QUARANTINE_DEPTH     = 32,
    parameter  int unsigned SET_BITS             = 12,
    localparam int unsigned QuarantineIndexWidth = $clog2(QUARANTINE_DEPTH)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [QuarantineBoundWidth-1:0] quarantine_bound,
    input logic                            contained,

    // ALLOCATION
    output logic                      offer_valid,
    output logic [ SnoopTagWidth-1:0] offer_tag,
    output logic                      tagless,      // no free tag and none busy
    input  logic                      take,         // a target of the host takes its slot
    input  logic [SnoopSlotWidth-1:0] take_slot,

    // LOOKUP
    input  logic       [       SnoopTagWidth-1:0] lookup_tag,
    output tag_entry_t                            lookup_entry,
    input  logic       [       SnoopTagWidth-1:0] arrival_tag,
    output tag_entry_t                            arrival_entry,
    input  logic       [QuarantineIndexWidth-1:0] held_index,
    input  logic       [       SnoopTagWidth-1:0] held_tag,
    output logic                                  held_still,     // entry still quarantines the tag

    // RESOLUTION
    input logic                            free_valid,     // answered or late, tag goes back
    input logic [       SnoopTagWidth-1:0] free_tag,
    input logic                            free_late,
    input logic [QuarantineIndexWidth-1:0] free_index,
    input logic                            timeout_valid,
    input logic [       SnoopTagWidth-1:0] timeout_tag,
    input logic                            timeout_set,    // INV_SET, line holds the set
    input logic [       LineAddrWidth-1:0] timeout_line,

    // EXCLUSIVE GRANTS
    input logic [FilterResultPorts-1:0] grant_valid,  // line granted E to the host
    input logic [FilterResultPorts-1:0][LineAddrWidth-1:0] grant_line,

    // WRITEBACK CHECK
    input  logic [LineAddrWidth-1:0] check_line,
    output logic                     check_quarantined
);

  localparam int unsigned NumWrites = 6;
  localparam int unsigned WriteTake = 0;
  localparam int unsigned WriteFree = 1;
  localparam int unsigned WriteTimeout = 2;
  localparam int unsigned WriteEvict = 3;
  localparam int unsigned WriteExpire = 4;
  localparam int unsigned WriteSweep = 5;
  localparam int unsigned BoundWidth = QuarantineBoundWidth + 1;
  localparam int unsigned BusyWidth = $clog2(NumSnoopTags + 1);

  tag_state_e [        NumSnoopTags-1:0]                     state_q;
  logic       [        NumSnoopTags-1:0][SnoopSlotWidth-1:0] index_q;

  logic       [           NumWrites-1:0]                     write_valid;
  logic       [           NumWrites-1:0][ SnoopTagWidth-1:0] write_tag;
  tag_entry_t [           NumWrites-1:0]                     write_entry;

  logic       [    QUARANTINE_DEPTH-1:0]                     held_q;
  logic       [    QUARANTINE_DEPTH-1:0][ SnoopTagWidth-1:0] held_tag_q;
  logic       [    QUARANTINE_DEPTH-1:0]                     held_set_q;
  logic       [    QUARANTINE_DEPTH-1:0][ LineAddrWidth-1:0] held_line_q;
  logic       [    QUARANTINE_DEPTH-1:0]                     held_granted_q;  // writebacks pass
  logic       [    QUARANTINE_DEPTH-1:0]                     granted;
  logic       [    QUARANTINE_DEPTH-1:0]                     held_match;
  logic       [QuarantineIndexWidth-1:0]                     newest_q;
  logic       [QuarantineIndexWidth-1:0]                     oldest;
  logic                                                      bound_zero;
  logic                                                      bound_short;
  logic                                                      quarantine_write;
  logic                                                      evict;
  logic                                                      expire;

  logic                                                      take_tag;
  logic       [           BusyWidth-1:0]                     busy_q;
  logic                                                      busy_up;
  logic                                                      busy_down;

  logic       [       SnoopTagWidth-1:0]                     sweep_q;
  logic                                                      sweep_found;
  logic                                                      sweep;
  logic                                                      give_valid;
  logic       [       SnoopTagWidth-1:0]                     give;

  if (QUARANTINE_DEPTH < 2 || QUARANTINE_DEPTH > MaxSnoops ||
      (QUARANTINE_DEPTH & (QUARANTINE_DEPTH - 1)) != 0) begin : g_bad_depth
    $error("ak_snoop_host_tags: QUARANTINE_DEPTH must be a power of two up to MaxSnoops");
  end

  function automatic tag_entry_t apply_writes(
      logic [SnoopTagWidth-1:0] tag, tag_entry_t current, logic [NumWrites-1:0] valid,
      logic [NumWrites-1:0][SnoopTagWidth-1:0] tags, tag_entry_t [NumWrites-1:0] entries);
    tag_entry_t next;
    next = current;
    for (int port = 0; port < NumWrites; port++) begin
      if (valid[port] && tags[port] == tag) begin
        next = entries[port];
      end
    end
    return next;
  endfunction

  // An INV entry covers its line and an INV_SET entry every line of its set
  function automatic logic covers(logic set_wide, logic [LineAddrWidth-1:0] held_line,
                                  logic [LineAddrWidth-1:0] line);
    return held_line[SET_BITS-1:0] == line[SET_BITS-1:0] &&
        (set_wide || held_line[LineAddrWidth-1:SET_BITS] == line[LineAddrWidth-1:SET_BITS]);
  endfunction

  // FREE TAGS
  ak_snoop_free_list #(
      .DEPTH(NumSnoopTags),
      .WIDTH(SnoopTagWidth),
      .FIRST(0)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .offer_valid(offer_valid),
      .offer      (offer_tag),
      .take       (take_tag),
      .give_valid (give_valid),
      .give       (give),
      /* verilator lint_off PINCONNECTEMPTY */
      .count      ()              // the offer tells empty
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign give_valid = free_valid || sweep;
  assign give       = free_valid ? free_tag : sweep_q;

  // BUSY COUNT
  // A target that finds every tag quarantined or retired takes its slot
  // without one. The count of busy tags keeps that test off the tag table.
  assign take_tag   = take && offer_valid;
  assign busy_up    = take_tag;
  assign busy_down  = (free_valid && !free_late) || timeout_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (busy_up != busy_down) begin
      busy_q <= busy_up ? busy_q + 1'b1 : busy_q - 1'b1;
    end
  end

  assign tagless          = !offer_valid && busy_q == '0;

  // QUARANTINE ORDER
  // Entries are written in timeout order, so the tag quarantined QUARANTINE
  // timeouts ago sits that many entries behind the newest. A bound at or
  // above the depth lets the overwrite release the oldest entry instead.
  assign bound_zero       = quarantine_bound == '0;
  assign bound_short      = BoundWidth'(quarantine_bound) < BoundWidth'(QUARANTINE_DEPTH);
  assign oldest           = newest_q - quarantine_bound[QuarantineIndexWidth-1:0];
  assign quarantine_write = timeout_valid && !bound_zero;
  assign evict            = quarantine_write && held_q[newest_q];
  assign expire           = quarantine_write && bound_short && held_q[oldest];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q   <= '0;
      newest_q <= '0;
    end else begin
      if (free_valid && free_late) begin
        held_q[free_index] <= 1'b0;
      end
      if (expire) begin
        held_q[oldest] <= 1'b0;
      end
      if (quarantine_write) begin
        held_q[newest_q] <= 1'b1;
      end
      if (timeout_valid) begin
        newest_q <= newest_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_tag_q  <= '0;
      held_set_q  <= '0;
      held_line_q <= '0;
    end else if (quarantine_write) begin
      held_tag_q[newest_q]  <= timeout_tag;
      held_set_q[newest_q]  <= timeout_set;
      held_line_q[newest_q] <= timeout_line;
    end
  end

  // RECYCLING
  // While the host is contained its retired tags go back to the free list,
  // one tag looked at a cycle, after any tag freed by a response.
  assign sweep_found = contained && state_q[sweep_q] == TagRetired;
  assign sweep       = sweep_found && !free_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q <= '0;
    end else if (contained && !(sweep_found && free_valid)) begin
      sweep_q <= sweep_q + 1'b1;
    end
  end

  // TABLE WRITES
  always_comb begin
    write_valid = '0;
    write_tag = '0;
    write_entry = '0;

    write_valid[WriteTake] = take_tag;
    write_tag[WriteTake] = offer_tag;
    write_entry[WriteTake] = '{state: TagBusy, index: take_slot};

    write_valid[WriteFree] = free_valid;
    write_tag[WriteFree] = free_tag;
    write_entry[WriteFree] = '{state: TagFree, index: '0};

    write_valid[WriteTimeout] = timeout_valid;
    write_tag[WriteTimeout] = timeout_tag;
    write_entry[WriteTimeout] = bound_zero ?
    '{state: TagRetired, index: '0}
    :
    '{state: TagQuarantined, index: SnoopSlotWidth'(newest_q)};

    write_valid[WriteEvict] = evict;
    write_tag[WriteEvict] = held_tag_q[newest_q];
    write_entry[WriteEvict] = '{state: TagRetired, index: '0};

    write_valid[WriteExpire] = expire;
    write_tag[WriteExpire] = held_tag_q[oldest];
    write_entry[WriteExpire] = '{state: TagRetired, index: '0};

    write_valid[WriteSweep] = sweep;
    write_tag[WriteSweep] = sweep_q;
    write_entry[WriteSweep] = '{state: TagFree, index: '0};
  end

  for (genvar tag = 0; tag < NumSnoopTags; tag++) begin : g_tag
    tag_entry_t next;

    assign next = apply_writes(
        SnoopTagWidth'(tag),
        '{state: state_q[tag], index: index_q[tag]},
        write_valid,
        write_tag,
        write_entry
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q[tag] <= TagFree;
      end else begin
        state_q[tag] <= next.state;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        index_q[tag] <= '0;
      end else begin
        index_q[tag] <= next.index;
      end
    end
  end

  // LOOKUP
  // The entry is read before this cycle's writes. A response taken with it is
  // checked again against the slot or the quarantine entry in the next cycle.
  assign lookup_entry = '{state: state_q[lookup_tag], index: index_q[lookup_tag]};
  assign arrival_entry = '{state: state_q[arrival_tag], index: index_q[arrival_tag]};
  assign held_still = held_q[held_index] && held_tag_q[held_index] == held_tag;

  // REGRANTS
  // An exclusive grant of a covered line ends the entry's writeback match,
  // and the tag stays quarantined for a late response. An INV_SET entry
  // keeps no list of lines, so a grant of any line of its set ends it for
  // the whole set. The host was dropped from the set at the timeout, so an
  // old copy of another line then meets the filter's holder check instead.
  always_comb begin
    for (int entry = 0; entry < QUARANTINE_DEPTH; entry++) begin
      granted[entry] = 1'b0;
      for (int port = 0; port < FilterResultPorts; port++) begin
        granted[entry] = granted[entry] ||
            (held_q[entry] && grant_valid[port] &&
             covers(held_set_q[entry], held_line_q[entry], grant_line[port]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_granted_q <= '0;
    end else begin
      held_granted_q <= held_granted_q | granted;
      if (quarantine_write) begin
        held_granted_q[newest_q] <= 1'b0;
      end
    end
  end

  // WRITEBACK CHECK
  for (genvar entry = 0; entry < QUARANTINE_DEPTH; entry++) begin : g_held
    assign held_match[entry] = held_q[entry] && !held_granted_q[entry] && covers(
        held_set_q[entry], held_line_q[entry], check_line
    );
  end

  assign check_quarantined = held_match != '0;

endmodule
