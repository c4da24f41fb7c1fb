// One pass lane of the snoop filter: set decode, decision and write-back.
module ak_filter_lane
  import ak_pkg::*, ak_filter_pkg::*;
#(
    parameter  int unsigned FILTER_SETS  = 4096,
    localparam int unsigned SetBits      = set_bits(FILTER_SETS),
    localparam int unsigned RowBits      = SetBits - FilterBankWidth,
    localparam int unsigned TagWidth     = tag_width(FILTER_SETS),
    localparam int unsigned WayDataWidth = way_data_width(FILTER_SETS),
    localparam int unsigned WayWidth     = way_width(FILTER_SETS),
    localparam int unsigned SetWordWidth = set_word_width(FILTER_SETS)
) (
    input logic clk,
    input logic rst_n,

    // PARTITIONS
    input logic [  NumHosts-1:0][FilterWays-1:0] way_mask,
    input logic [FilterWays-1:0]                 shared_way_mask,

    // ISSUE
    input logic                               issue_valid,
    input logic         [FilterBankWidth-1:0] issue_bank,
    input logic         [        RowBits-1:0] issue_row,
    input logic                               issue_query,
    input filter_pass_t [    FilterBanks-1:0] issued_pass,
    input logic         [    FilterBanks-1:0] issued_locked,

    // SET READ
    input logic [FilterBanks-1:0][SetWordWidth-1:0] bank_rdata,

    // BUSY WAYS
    output logic                  query_valid,
    output logic [   SetBits-1:0] query_set,
    input  logic [FilterWays-1:0] busy_ways,

    // SETS IN FLIGHT
    output logic [StagesInFlight-1:0]              stage_valid,
    output logic [StagesInFlight-1:0][SetBits-1:0] stage_set,

    // UNCORRECTABLE SET
    output logic               lock_request,
    output logic [SetBits-1:0] lock_set,

    // WRITE BACK
    output logic                       write_valid,
    output logic [FilterBankWidth-1:0] write_bank,
    output logic [        RowBits-1:0] write_row,
    output logic [   SetWordWidth-1:0] write_data,

    // RESULT
    output logic                               result_valid,
    output filter_result_t                     result,
    output logic           [LineAddrWidth-1:0] result_line,
    output source_e                            result_source,
    output logic                               corrected
);

  localparam int unsigned CheckWidth = WayWidth - WayDataWidth;

  // READ STAGE
  // The bank returns the set in the cycle after issue, and holds the pass
  // for that cycle.
  logic                                                 read_valid_q;
  logic         [FilterBankWidth-1:0]                   read_bank_q;
  logic         [        RowBits-1:0]                   read_row_q;
  logic                                                 read_query_q;
  filter_pass_t                                         read_pass;
  logic                                                 read_locked;
  logic         [   SetWordWidth-1:0]                   read_word;
  logic         [     FilterWays-1:0]                   way_single;
  logic         [     FilterWays-1:0]                   way_double;
  logic         [     FilterWays-1:0][WayDataWidth-1:0] way_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_bank_q  <= '0;
      read_row_q   <= '0;
      read_query_q <= 1'b0;
    end else if (issue_valid) begin
      read_bank_q  <= issue_bank;
      read_row_q   <= issue_row;
      read_query_q <= issue_query;
    end
  end

  assign read_pass   = issued_pass[read_bank_q];
  assign read_locked = issued_locked[read_bank_q];
  assign read_word   = bank_rdata[read_bank_q];

  for (genvar index = 0; index < FilterWays; index++) begin : g_decode
    logic [CheckWidth-1:0] unused_syndrome;

    ak_secded_dec #(
        .DATA_W(WayDataWidth)
    ) u_dec (
        .data        (read_word[index*WayWidth+:WayDataWidth]),
        .check       (read_word[index*WayWidth+WayDataWidth+:CheckWidth]),
        .data_out    (way_data[index]),
        .single_error(way_single[index]),
        .double_error(way_double[index]),
        .syndrome    (unused_syndrome)
    );
  end

  // Only cached reads can allocate, so only they need the busy ways.
  assign query_valid = read_valid_q && read_query_q;
  assign query_set   = {read_row_q, read_bank_q};

  // DECIDE STAGE
  logic                                        decide_valid_q;
  filter_pass_t                                decide_pass_q;
  logic                                        decide_locked_q;
  logic                                        decide_single_q;
  logic                                        decide_double_q;
  logic         [FilterWays-1:0][TagWidth-1:0] decide_tags_q;
  logic         [FilterWays-1:0][NumHosts-1:0] decide_presence_q;
  logic         [FilterWays-1:0]               decide_exclusive_q;
  logic         [  LruWidth-1:0]               decide_lru_q;
  logic         [FilterWays-1:0]               decide_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_valid_q <= 1'b0;
    end else begin
      decide_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_pass_q   <= '0;
      decide_locked_q <= 1'b0;
      decide_single_q <= 1'b0;
      decide_double_q <= 1'b0;
      decide_busy_q   <= '0;
    end else if (read_valid_q) begin
      decide_pass_q   <= read_pass;
      decide_locked_q <= read_locked;
      decide_single_q <= !read_locked && (way_single != '0);
      decide_double_q <= !read_locked && (way_double != '0);
      decide_busy_q   <= busy_ways;
    end
  end

  // Set words go without reset, as the bank that holds them does
  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      decide_lru_q <= read_word[FilterWays*WayWidth+:LruWidth];
      for (int index = 0; index < FilterWays; index++) begin
        decide_tags_q[index]      <= way_data[index][TagLsb+:TagWidth];
        decide_presence_q[index]  <= way_data[index][PresenceLsb+:NumHosts];
        decide_exclusive_q[index] <= way_data[index][ExclusiveBit];
      end
    end
  end

  pass_status_e                      table_status;
  logic         [      NumHosts-1:0] snoop_hosts;
  logic         [      NumHosts-1:0] snoop_excl;
  grant_state_e                      grant;
  logic                              holds_way;
  logic         [FilterWayWidth-1:0] way;
  logic                              requester_excl;
  logic                              held;
  logic         [FilterWayWidth-1:0] victim_way;
  logic         [      TagWidth-1:0] victim_tag;
  logic                              update;
  logic                              allocate;
  logic         [      NumHosts-1:0] new_presence;
  logic                              new_exclusive;
  logic         [      LruWidth-1:0] lru_next;
  logic                              changed;

  ak_filter_decide #(
      .FILTER_SETS(FILTER_SETS)
  ) u_decide (
      .pass           (decide_pass_q),
      .way_mask       (way_mask),
      .shared_way_mask(shared_way_mask),
      .tags           (decide_tags_q),
      .presence       (decide_presence_q),
      .exclusive      (decide_exclusive_q),
      .lru            (decide_lru_q),
      .busy_ways      (decide_busy_q),
      .status         (table_status),
      .snoop_hosts    (snoop_hosts),
      .snoop_excl     (snoop_excl),
      .grant          (grant),
      .holds_way      (holds_way),
      .way            (way),
      .requester_excl (requester_excl),
      .held           (held),
      .victim_way     (victim_way),
      .victim_tag     (victim_tag),
      .update         (update),
      .allocate       (allocate),
      .new_presence   (new_presence),
      .new_exclusive  (new_exclusive),
      .lru_next       (lru_next),
      .changed        (changed)
  );

  // RESULT
  // A locked set was refused at issue and its RAM word was never read. An
  // uncorrectable set writes nothing, because the set invalidation rewrites
  // it.
  logic                         decide_writeback;
  logic                         decide_is_writeback_op;
  filter_result_t               decide_result;
  logic           [SetBits-1:0] decide_set;

  assign decide_set = decide_pass_q.line[SetBits-1:0];
  assign decide_is_writeback_op =
      (decide_pass_q.op == TrkWrEvict) || (decide_pass_q.op == TrkEvict);

  always_comb begin
    decide_result       = '0;
    decide_result.entry = decide_pass_q.entry;
    decide_result.set   = FilterSetWidthMax'(decide_set);
    if (decide_locked_q) begin
      decide_result.status = decide_is_writeback_op ? PassLockedWb : PassLocked;
    end else if (decide_double_q) begin
      decide_result.status = PassSetErr;
    end else begin
      decide_result.status = table_status;
      if (table_status == PassDone) begin
        decide_result.snoop_hosts    = snoop_hosts;
        decide_result.snoop_excl     = snoop_excl;
        decide_result.grant          = grant;
        decide_result.holds_way      = holds_way;
        decide_result.way            = way;
        decide_result.requester_excl = requester_excl;
        decide_result.held           = held;
      end else if (table_status == PassVictim) begin
        decide_result.victim_line = {victim_tag, decide_set};
        decide_result.victim_way  = victim_way;
      end
    end
  end

  assign decide_writeback = decide_valid_q && !decide_locked_q && !decide_double_q &&
      (changed || decide_single_q);

  assign lock_request = decide_valid_q && !decide_locked_q && decide_double_q;
  assign lock_set = decide_set;

  // WRITE STAGE
  logic                                             write_stage_q;
  logic                                             write_ram_q;
  logic           [      SetBits-1:0]               write_set_q;
  logic           [   FilterWays-1:0][TagWidth-1:0] write_tags_q;
  logic           [   FilterWays-1:0][NumHosts-1:0] write_presence_q;
  logic           [   FilterWays-1:0]               write_exclusive_q;
  logic           [     LruWidth-1:0]               write_lru_q;
  filter_result_t                                   write_result_q;
  logic           [LineAddrWidth-1:0]               write_line_q;
  source_e                                          write_source_q;
  logic                                             write_corrected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_stage_q     <= 1'b0;
      write_ram_q       <= 1'b0;
      write_corrected_q <= 1'b0;
    end else begin
      write_stage_q     <= decide_valid_q;
      write_ram_q       <= decide_writeback;
      write_corrected_q <= decide_valid_q && decide_single_q && !decide_double_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_set_q    <= '0;
      write_result_q <= '0;
      write_line_q   <= '0;
      write_source_q <= SrcHost0;
    end else if (decide_valid_q) begin
      write_set_q    <= decide_set;
      write_result_q <= decide_result;
      write_line_q   <= decide_pass_q.line;
      write_source_q <= decide_pass_q.source;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid_q) begin
      write_lru_q <= lru_next;
      for (int index = 0; index < FilterWays; index++) begin
        if (update && (way == FilterWayWidth'(index))) begin
          write_tags_q[index]      <= allocate ? decide_pass_q.line[LineAddrWidth-1:SetBits] :
              decide_tags_q[index];
          write_presence_q[index] <= new_presence;
          write_exclusive_q[index] <= new_exclusive;
        end else begin
          write_tags_q[index]      <= decide_tags_q[index];
          write_presence_q[index]  <= decide_presence_q[index];
          write_exclusive_q[index] <= decide_exclusive_q[index];
        end
      end
    end
  end

  assign write_data[FilterWays*WayWidth+:LruWidth] = write_lru_q;

  // Every way is encoded again, which also rewrites corrected check bits.
  for (genvar index = 0; index < FilterWays; index++) begin : g_encode
    logic [WayDataWidth-1:0] data;
    logic [  CheckWidth-1:0] check;

    assign data[PresenceLsb+:NumHosts] = write_presence_q[index];
    assign data[ExclusiveBit]          = write_exclusive_q[index];
    assign data[TagLsb+:TagWidth]      = write_tags_q[index];

    ak_secded_enc #(
        .DATA_W(WayDataWidth)
    ) u_enc (
        .data (data),
        .check(check)
    );

    assign write_data[index*WayWidth+:WayWidth] = {check, data};
  end

  assign write_valid   = write_ram_q;
  assign write_bank    = write_set_q[FilterBankWidth-1:0];
  assign write_row     = write_set_q[SetBits-1:FilterBankWidth];

  assign result_valid  = write_stage_q;
  assign result        = write_result_q;
  assign result_line   = write_line_q;
  assign result_source = write_source_q;
  assign corrected     = write_corrected_q;

  // SETS IN FLIGHT
  assign stage_valid   = {write_stage_q, decide_valid_q, read_valid_q};
  assign stage_set     = {write_set_q, decide_set, query_set};

endmodule
