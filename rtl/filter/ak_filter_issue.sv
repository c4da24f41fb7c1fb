// Pass queues of the banks, set hazard and lock checks, and issue onto the pass lanes.
module ak_filter_issue
  import ak_pkg::*, ak_filter_pkg::*;
#(
    parameter  int unsigned FILTER_SETS = 4096,
    localparam int unsigned SetBits     = set_bits(FILTER_SETS),
    localparam int unsigned RowBits     = SetBits - FilterBankWidth
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // PASS PORTS
    input  logic         [FilterBanks-1:0] pass_valid,
    output logic         [FilterBanks-1:0] pass_ready,
    input  filter_pass_t [FilterBanks-1:0] pass,

    // HAZARDS
    input logic [ LockEntries-1:0]              lock_valid,
    input logic [ LockEntries-1:0][SetBits-1:0] lock_set,
    input logic [ FilterBanks-1:0]              bank_written,
    input logic [NumPassLanes-1:0]              lane_hold,

    // ISSUE
    output logic         [NumPassLanes-1:0]                      issue_valid,
    output logic         [NumPassLanes-1:0][FilterBankWidth-1:0] issue_bank,
    output logic         [NumPassLanes-1:0][        RowBits-1:0] issue_row,
    output logic         [NumPassLanes-1:0]                      issue_query,    // needs busy ways
    output filter_pass_t [ FilterBanks-1:0]                      issued_pass,
    output logic         [ FilterBanks-1:0]                      issued_locked,
    output logic         [ FilterBanks-1:0]                      read_en,
    output logic         [ FilterBanks-1:0][        RowBits-1:0] read_row
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned PassWidth = $bits(filter_pass_t);
  localparam int unsigned OrderWidth = 2 * FilterBanks;

  if (NumPassLanes != 2 || PollLane != 1) begin : g_bad_lanes
    $error("ak_filter_issue: the pick below is written for two lanes, the second one polling");
  end

  logic         [ FilterBanks-1:0]                  head_valid;
  filter_pass_t [ FilterBanks-1:0]                  head;
  logic         [ FilterBanks-1:0]                  head_locked;
  logic         [ FilterBanks-1:0]                  head_hazard;
  logic         [ FilterBanks-1:0]                  eligible;
  logic         [ FilterBanks-1:0]                  taken;
  logic         [NumPassLanes-1:0][FilterBanks-1:0] lane_grant;

  // PASS QUEUES
  // The head is read through the registered pointer rather than loaded into
  // an output register, so the late pop only steps the pointer. Nothing is
  // taken before the sets are cleared.
  for (genvar bank = 0; bank < FilterBanks; bank++) begin : g_queue
    logic                 push_ready;
    logic [PassWidth-1:0] head_bits;

    ak_fifo #(
        .WIDTH     (PassWidth),
        .DEPTH     (QueueDepth),
        .OUTPUT_REG(1'b0)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(pass_valid[bank] && init_done),
        .push_ready(push_ready),
        .push_data (pass[bank]),
        .pop_valid (head_valid[bank]),
        .pop_ready (taken[bank]),
        .pop_data  (head_bits),
        /* verilator lint_off PINCONNECTEMPTY */
        .count     (),                               // push_ready tells full
        .full      (),
        .empty     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign pass_ready[bank] = push_ready && init_done;
    assign head[bank]       = filter_pass_t'(head_bits);
    assign read_row[bank]   = head[bank].line[SetBits-1:FilterBankWidth];
  end

  // SET HAZARD
  // A lane never stalls, so the passes a bank issued in the last three
  // cycles are exactly its passes in the read, decide and write stages. Each
  // bank keeps their rows, and a head that matches one waits.
  logic [FilterBanks-1:0][StagesInFlight-1:0]              recent_valid_q;
  logic [FilterBanks-1:0][StagesInFlight-1:0][RowBits-1:0] recent_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid_q <= '0;
    end else begin
      for (int bank = 0; bank < FilterBanks; bank++) begin
        recent_valid_q[bank] <= {recent_valid_q[bank][StagesInFlight-2:0], taken[bank]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_row_q <= '0;
    end else begin
      for (int bank = 0; bank < FilterBanks; bank++) begin
        recent_row_q[bank] <= {recent_row_q[bank][StagesInFlight-2:0], read_row[bank]};
      end
    end
  end

  // SET CHECKS
  always_comb begin
    for (int bank = 0; bank < FilterBanks; bank++) begin
      head_hazard[bank] = 1'b0;
      head_locked[bank] = 1'b0;
      for (int stage = 0; stage < StagesInFlight; stage++) begin
        head_hazard[bank] = head_hazard[bank] ||
            (recent_valid_q[bank][stage] && (recent_row_q[bank][stage] == read_row[bank]));
      end
      for (int slot = 0; slot < LockEntries; slot++) begin
        head_locked[bank] = head_locked[bank] ||
            (lock_valid[slot] && (lock_set[slot] == head[bank].line[SetBits-1:0]));
      end
      // A locked pass needs no RAM cycle, so a bank write does not hold it.
      eligible[bank] = head_valid[bank] && !head_hazard[bank] &&
          (head_locked[bank] || !bank_written[bank]);
    end
  end

  // PICK
  // One round-robin pointer orders the banks from the one after the last
  // bank taken. The first two eligible banks in that order go to the lanes.
  // Both picks come from prefix ORs over the ordered vector, so the second
  // does not wait for the first.
  logic [FilterBanks-1:0] after_last_q;
  logic [ OrderWidth-1:0] order;
  logic [ OrderWidth-1:0] one_below;
  logic [ OrderWidth-1:0] two_below;
  logic [ OrderWidth-1:0] first_pick;
  logic [ OrderWidth-1:0] second_pick;
  logic [FilterBanks-1:0] first_bank;
  logic [FilterBanks-1:0] second_bank;
  logic [FilterBanks-1:0] last_taken;
  logic [FilterBanks-1:0] after_taken;

  function automatic logic [OrderWidth-1:0] any_below(logic [OrderWidth-1:0] value);
    logic [OrderWidth-1:0] result;
    result = value << 1;
    for (int shift = 1; shift < OrderWidth; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  assign order       = {eligible & ~after_last_q, eligible & after_last_q};
  assign one_below   = any_below(order);
  assign two_below   = any_below(order & one_below);
  assign first_pick  = order & ~one_below;
  assign second_pick = order & one_below & ~two_below;
  assign first_bank  = first_pick[FilterBanks-1:0] | first_pick[OrderWidth-1:FilterBanks];
  assign second_bank = second_pick[FilterBanks-1:0] | second_pick[OrderWidth-1:FilterBanks];

  // The poll lane gives up its pick for a cycle when the set invalidation
  // needs its busy port.
  always_comb begin
    lane_grant[0] = lane_hold[0] ? '0 : first_bank;
    lane_grant[1] = lane_hold[1] ? '0 : lane_hold[0] ? first_bank : second_bank;
  end

  assign taken      = lane_grant[0] | lane_grant[1];
  assign last_taken = (lane_grant[1] != '0) ? lane_grant[1] : lane_grant[0];

  always_comb begin
    after_taken = '0;
    for (int bank = 1; bank < FilterBanks; bank++) begin
      after_taken[bank] = after_taken[bank-1] || last_taken[bank-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last_q <= '1;
    end else if (taken != '0) begin
      after_last_q <= after_taken;
    end
  end

  // ISSUE
  // A lane takes only the bank number at issue. Every bank copies its head
  // each cycle, and the read stage selects the copy of the bank it issued
  // from, so the late pick neither steers a wide multiplexer nor enables a
  // wide register.
  filter_pass_t [FilterBanks-1:0] issued_q;
  logic         [FilterBanks-1:0] issued_locked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q        <= '0;
      issued_locked_q <= '0;
    end else begin
      issued_q        <= head;
      issued_locked_q <= head_locked;
    end
  end

  // The set and the need for busy ways go with the lane, because the busy
  // query leaves the lane's read stage as an output.
  logic [FilterBanks-1:0] head_query;

  always_comb begin
    for (int bank = 0; bank < FilterBanks; bank++) begin
      head_query[bank] = !head_locked[bank] &&
          ((head[bank].op == TrkRdShared) || (head[bank].op == TrkRdExcl));
    end
    for (int lane = 0; lane < NumPassLanes; lane++) begin
      issue_valid[lane] = lane_grant[lane] != '0;
      issue_bank[lane]  = '0;
      issue_row[lane]   = '0;
      issue_query[lane] = 1'b0;
      for (int bank = 0; bank < FilterBanks; bank++) begin
        if (lane_grant[lane][bank]) begin
          issue_bank[lane] = issue_bank[lane] | FilterBankWidth'(bank);
        end
        issue_row[lane]   = issue_row[lane] | (read_row[bank] & {RowBits{lane_grant[lane][bank]}});
        issue_query[lane] = issue_query[lane] || (head_query[bank] && lane_grant[lane][bank]);
      end
    end
  end

  assign issued_pass   = issued_q;
  assign issued_locked = issued_locked_q;
  assign read_en       = taken & ~head_locked;

endmodule
