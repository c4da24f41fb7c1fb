// Snoop filter: eight banks of 16-way sets, two pass lanes and the set invalidation.
module ak_snoop_filter
  import ak_pkg::*, ak_filter_pkg::*;
#(
    parameter int unsigned FILTER_SETS = 4096,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned TRACKERS    = 256,      // entry range, checked by the bound checker
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned HOSTS       = NumHosts
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,    // partition masks only
    /* verilator lint_on UNUSEDSIGNAL */

    ak_filter_if.filter filter,
    ak_setinv_if.filter setinv,
    ak_elog_if.src      elog,

    output logic evt_filter_corr
);

  localparam int unsigned SetBits = set_bits(FILTER_SETS);
  localparam int unsigned RowBits = SetBits - FilterBankWidth;
  localparam int unsigned SetWordWidth = set_word_width(FILTER_SETS);
  localparam int unsigned InFlight = NumPassLanes * StagesInFlight;
  localparam int unsigned BacklogWidth = 4;

  if (FILTER_SETS < 2 * FilterBanks || (FILTER_SETS & (FILTER_SETS - 1)) != 0) begin : g_bad_sets
    $error("ak_snoop_filter: FILTER_SETS must be a power of two of at least %0d", 2 * FilterBanks);
  end
  if (SetBits > FilterSetWidthMax) begin : g_too_many_sets
    $error("ak_snoop_filter: FILTER_SETS is above %0d", 1 << FilterSetWidthMax);
  end
  if (HOSTS < 1 || HOSTS > NumHosts) begin : g_bad_hosts
    $error("ak_snoop_filter: HOSTS must be 1 to %0d", NumHosts);
  end

  logic                                  init_done;

  // PARTITIONS
  // The masks are taken into flops here, because they feed the decision
  // stage deep into its cycle.
  logic [  NumHosts-1:0][FilterWays-1:0] way_mask_q;
  logic [FilterWays-1:0]                 shared_way_mask_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_mask_q        <= '1;
      shared_way_mask_q <= '1;
    end else begin
      way_mask_q        <= cfg.filter_way_mask;
      shared_way_mask_q <= cfg.shared_way_mask;
    end
  end

  // ISSUE
  /* verilator lint_off UNUSEDSIGNAL */  // sets in the lanes, read by the bound checker
  logic         [    InFlight-1:0]                      flight_valid;
  logic         [    InFlight-1:0][        SetBits-1:0] flight_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ LockEntries-1:0]                      lock_valid;
  logic         [ LockEntries-1:0][        SetBits-1:0] lock_set;
  logic         [ FilterBanks-1:0]                      bank_written;
  logic         [NumPassLanes-1:0]                      lane_hold;
  logic         [NumPassLanes-1:0]                      issue_valid;
  logic         [NumPassLanes-1:0][FilterBankWidth-1:0] issue_bank;
  logic         [NumPassLanes-1:0][        RowBits-1:0] issue_row;
  logic         [NumPassLanes-1:0]                      issue_query;
  filter_pass_t [ FilterBanks-1:0]                      issued_pass;
  logic         [ FilterBanks-1:0]                      issued_locked;
  logic         [ FilterBanks-1:0]                      read_en;
  logic         [ FilterBanks-1:0][        RowBits-1:0] read_row;
  logic                                                 poll_hold;

  always_comb begin
    lane_hold           = '0;
    lane_hold[PollLane] = poll_hold;
  end

  ak_filter_issue #(
      .FILTER_SETS(FILTER_SETS)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .pass_valid   (filter.pass_valid),
      .pass_ready   (filter.pass_ready),
      .pass         (filter.pass),
      .lock_valid   (lock_valid),
      .lock_set     (lock_set),
      .bank_written (bank_written),
      .lane_hold    (lane_hold),
      .issue_valid  (issue_valid),
      .issue_bank   (issue_bank),
      .issue_row    (issue_row),
      .issue_query  (issue_query),
      .issued_pass  (issued_pass),
      .issued_locked(issued_locked),
      .read_en      (read_en),
      .read_row     (read_row)
  );

  // PASS LANES
  logic [ FilterBanks-1:0][   SetWordWidth-1:0] bank_rdata;

  logic [NumPassLanes-1:0]                      query_valid;
  logic [NumPassLanes-1:0][        SetBits-1:0] query_set;
  logic [NumPassLanes-1:0]                      lock_request;
  logic [NumPassLanes-1:0][        SetBits-1:0] lock_request_set;
  logic [NumPassLanes-1:0]                      lane_write;
  logic [NumPassLanes-1:0][FilterBankWidth-1:0] lane_write_bank;
  logic [NumPassLanes-1:0][        RowBits-1:0] lane_write_row;
  logic [NumPassLanes-1:0][   SetWordWidth-1:0] lane_write_data;
  logic [NumPassLanes-1:0]                      corrected;

  for (genvar lane = 0; lane < NumPassLanes; lane++) begin : g_lane
    ak_filter_lane #(
        .FILTER_SETS(FILTER_SETS)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .way_mask       (way_mask_q),
        .shared_way_mask(shared_way_mask_q),
        .issue_valid    (issue_valid[lane]),
        .issue_bank     (issue_bank[lane]),
        .issue_row      (issue_row[lane]),
        .issue_query    (issue_query[lane]),
        .issued_pass    (issued_pass),
        .issued_locked  (issued_locked),
        .bank_rdata     (bank_rdata),
        .query_valid    (query_valid[lane]),
        .query_set      (query_set[lane]),
        .busy_ways      (filter.busy_ways[lane]),
        .stage_valid    (flight_valid[lane*StagesInFlight+:StagesInFlight]),
        .stage_set      (flight_set[lane*StagesInFlight+:StagesInFlight]),
        .lock_request   (lock_request[lane]),
        .lock_set       (lock_request_set[lane]),
        .write_valid    (lane_write[lane]),
        .write_bank     (lane_write_bank[lane]),
        .write_row      (lane_write_row[lane]),
        .write_data     (lane_write_data[lane]),
        .result_valid   (filter.result_valid[lane]),
        .result         (filter.result[lane]),
        .result_line    (filter.result_line[lane]),
        .result_source  (filter.result_source[lane]),
        .corrected      (corrected[lane])
    );
  end

  // BUSY QUERIES
  // The set invalidation polls on its lane's port while that lane's read
  // stage has no query of its own.
  logic               poll_valid;
  logic [SetBits-1:0] poll_set;

  always_comb begin
    for (int lane = 0; lane < NumPassLanes; lane++) begin
      filter.busy_query_valid[lane] = query_valid[lane];
      filter.busy_query_set[lane]   = FilterSetWidthMax'(query_set[lane]);
    end
    if (poll_valid) begin
      filter.busy_query_valid[PollLane] = 1'b1;
      filter.busy_query_set[PollLane]   = FilterSetWidthMax'(poll_set);
    end
  end

  // SET INVALIDATION
  logic               clear_valid;
  logic [SetBits-1:0] clear_set;
  logic               clear_fire;

  ak_filter_lock #(
      .FILTER_SETS(FILTER_SETS),
      .HOSTS      (HOSTS)
  ) u_lock (
      .clk             (clk),
      .rst_n           (rst_n),
      .lock_request    (lock_request),
      .lock_request_set(lock_request_set),
      .lock_valid      (lock_valid),
      .lock_set        (lock_set),
      .poll_port_free  (!query_valid[PollLane]),
      .poll_valid      (poll_valid),
      .poll_set        (poll_set),
      .poll_busy       (filter.busy_ways[PollLane]),
      .poll_hold       (poll_hold),
      .clear_valid     (clear_valid),
      .clear_set       (clear_set),
      .clear_fire      (clear_fire),
      .setinv          (setinv),
      .elog            (elog)
  );

  // BANK WRITES
  // The two lanes never write one bank in the same cycle, because a bank
  // issues one pass a cycle and every lane has the same depth. A set clear
  // takes a bank cycle that no lane writes, and its bank issues nothing while
  // the clear waits.
  logic [NumPassLanes-1:0][ FilterBanks-1:0] lane_bank_write;
  logic [ FilterBanks-1:0]                   write_en;
  logic [ FilterBanks-1:0][     RowBits-1:0] write_row;
  logic [ FilterBanks-1:0][SetWordWidth-1:0] write_data;

  always_comb begin
    for (int bank = 0; bank < FilterBanks; bank++) begin
      for (int lane = 0; lane < NumPassLanes; lane++) begin
        lane_bank_write[lane][bank] = lane_write[lane] &&
            (lane_write_bank[lane] == FilterBankWidth'(bank));
      end
    end
  end

  always_comb begin
    clear_fire = clear_valid;
    for (int lane = 0; lane < NumPassLanes; lane++) begin
      clear_fire = clear_fire && !lane_bank_write[lane][clear_set[FilterBankWidth-1:0]];
    end
  end

  always_comb begin
    for (int bank = 0; bank < FilterBanks; bank++) begin
      write_en[bank]   = 1'b0;
      write_row[bank]  = clear_set[SetBits-1:FilterBankWidth];
      write_data[bank] = '0;
      if (clear_fire && (clear_set[FilterBankWidth-1:0] == FilterBankWidth'(bank))) begin
        write_en[bank] = 1'b1;
      end
      for (int lane = 0; lane < NumPassLanes; lane++) begin
        if (lane_bank_write[lane][bank]) begin
          write_en[bank]   = 1'b1;
          write_row[bank]  = lane_write_row[lane];
          write_data[bank] = lane_write_data[lane];
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < FilterBanks; bank++) begin
      bank_written[bank] = clear_valid &&
          (clear_set[FilterBankWidth-1:0] == FilterBankWidth'(bank));
      for (int lane = 0; lane < NumPassLanes; lane++) begin
        bank_written[bank] = bank_written[bank] || lane_bank_write[lane][bank];
      end
    end
  end

  ak_filter_banks #(
      .FILTER_SETS(FILTER_SETS)
  ) u_banks (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (read_en),
      .read_row  (read_row),
      .write_en  (write_en),
      .write_row (write_row),
      .write_data(write_data),
      .read_data (bank_rdata),
      .init_done (init_done)
  );

  assign filter.init_done = init_done;

  // CORRECTED ERROR EVENT
  // Both lanes can correct in one cycle and the counter takes one a cycle,
  // so the surplus waits in a small backlog.
  logic [BacklogWidth-1:0] backlog_q;
  logic [BacklogWidth-1:0] backlog_sum;

  always_comb begin
    backlog_sum = backlog_q - BacklogWidth'(backlog_q != '0);
    for (int lane = 0; lane < NumPassLanes; lane++) begin
      if (backlog_sum != '1) begin
        backlog_sum = backlog_sum + BacklogWidth'(corrected[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog_q <= '0;
    end else begin
      backlog_q <= backlog_sum;
    end
  end

  assign evt_filter_corr = backlog_q != '0;

endmodule
