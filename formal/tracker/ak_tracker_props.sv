// Response, ordering and drain properties of the request tracker for simulation.
module ak_tracker_props
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = 256,
    parameter int unsigned DRAIN_BOUND = 12 * TRACKERS + 16
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input logic       [NumLanes-1:0]                 alloc_valid,
    input logic       [NumLanes-1:0]                 alloc_ready,
    input logic       [NumLanes-1:0][EntryWidth-1:0] alloc_entry,
    input alloc_req_t [NumLanes-1:0]                 alloc_req,
    input logic       [NumLanes-1:0]                 fill_valid,
    input logic       [NumLanes-1:0][EntryWidth-1:0] fill_entry,

    // MEMORY COMMANDS AND COMPLETIONS
    input logic [NumMemChannels-1:0]                    read_valid,
    input logic [NumMemChannels-1:0]                    read_ready,
    input logic [NumMemChannels-1:0][   EntryWidth-1:0] read_entry,
    input logic [NumMemChannels-1:0][LineAddrWidth-1:0] read_line,
    input logic [NumMemChannels-1:0]                    write_valid,
    input logic [NumMemChannels-1:0]                    write_ready,
    input logic [NumMemChannels-1:0][   EntryWidth-1:0] write_entry,
    input logic [NumMemChannels-1:0][LineAddrWidth-1:0] write_line,
    input logic [NumMemChannels-1:0]                    write_poison,

    input logic [NumMemChannels-1:0]                 read_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] read_done_entry,
    input logic [NumMemChannels-1:0]                 read_done_poison,
    input logic [NumMemChannels-1:0]                 read_done_error,
    input logic [NumMemChannels-1:0]                 write_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] write_done_entry,

    // ATOMIC UNIT
    input logic       amo_valid,
    input logic       amo_ready,
    input amo_issue_t amo_issue,
    input logic       amo_done_valid,
    input amo_done_t  amo_done,

    // RESPONSES
    input logic [NumLanes-1:0] response_valid,
    input logic [NumLanes-1:0] response_ready,
    input rsp_t [NumLanes-1:0] response,

    // SNOOPS AND DIRTY LANDINGS
    input logic                  snoop_valid,
    input logic                  snoop_ready,
    input snoop_req_t            snoop_req,
    input logic                  snoop_done_valid,
    input snoop_done_t           snoop_done,
    input logic                  land_valid,
    input logic                  land_ready,
    input logic [EntryWidth-1:0] land_entry,

    input logic idle
);

  localparam int unsigned DrainWidth = $clog2(DRAIN_BOUND + 1);

  logic [      NumLanes-1:0] env_alloc_ok;
  logic [      NumLanes-1:0] env_fill_ok;
  logic [NumMemChannels-1:0] env_read_done_ok;
  logic [NumMemChannels-1:0] env_write_done_ok;
  logic                      env_amo_done_ok;
  logic [      NumLanes-1:0] response_ok;
  logic                      amo_issue_ok;
  logic [NumMemChannels-1:0] read_command_ok;
  logic [NumMemChannels-1:0] write_command_ok;
  logic                      issue_order_ok;
  logic                      read_after_write_ok;
  logic                      write_order_ok;
  logic                      amo_order_ok;
  logic [      NumLanes-1:0] alloc_ok;
  logic                      idle_ok;
  logic [    DrainWidth-1:0] drain_count;
  logic                      env_snoop_done_ok;
  logic                      env_land_ok;
  logic                      snoop_request_ok;
  logic [NumMemChannels-1:0] write_while_held_ok;

  /* verilator lint_off PINCONNECTEMPTY */
  ak_tracker_shadow #(
      .TRACKERS   (TRACKERS),
      .DRAIN_BOUND(DRAIN_BOUND)
  ) u_shadow (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .alloc_valid            (alloc_valid),
      .alloc_ready            (alloc_ready),
      .alloc_entry            (alloc_entry),
      .alloc_req              (alloc_req),
      .fill_valid             (fill_valid),
      .fill_entry             (fill_entry),
      .read_valid             (read_valid),
      .read_ready             (read_ready),
      .read_entry             (read_entry),
      .read_line              (read_line),
      .write_valid            (write_valid),
      .write_ready            (write_ready),
      .write_entry            (write_entry),
      .write_line             (write_line),
      .write_poison           (write_poison),
      .read_done_valid        (read_done_valid),
      .read_done_entry        (read_done_entry),
      .read_done_poison       (read_done_poison),
      .read_done_error        (read_done_error),
      .write_done_valid       (write_done_valid),
      .write_done_entry       (write_done_entry),
      .amo_valid              (amo_valid),
      .amo_ready              (amo_ready),
      .amo_issue              (amo_issue),
      .amo_done_valid         (amo_done_valid),
      .amo_done               (amo_done),
      .response_valid         (response_valid),
      .response_ready         (response_ready),
      .response               (response),
      .snoop_valid            (snoop_valid),
      .snoop_ready            (snoop_ready),
      .snoop_req              (snoop_req),
      .snoop_done_valid       (snoop_done_valid),
      .snoop_done             (snoop_done),
      .land_valid             (land_valid),
      .land_ready             (land_ready),
      .land_entry             (land_entry),
      .idle                   (idle),
      .env_alloc_ok           (env_alloc_ok),
      .env_fill_ok            (env_fill_ok),
      .env_read_done_ok       (env_read_done_ok),
      .env_write_done_ok      (env_write_done_ok),
      .env_amo_done_ok        (env_amo_done_ok),
      .env_snoop_done_ok      (env_snoop_done_ok),
      .env_land_ok            (env_land_ok),
      .snoop_request_ok       (snoop_request_ok),
      .write_while_held_ok    (write_while_held_ok),
      .cover_dirty_write      (),
      .fair_quiet             (),
      .response_ok            (response_ok),
      .amo_issue_ok           (amo_issue_ok),
      .read_command_ok        (read_command_ok),
      .write_command_ok       (write_command_ok),
      .issue_order_ok         (issue_order_ok),
      .read_after_write_ok    (read_after_write_ok),
      .write_order_ok         (write_order_ok),
      .amo_order_ok           (amo_order_ok),
      .alloc_ok               (alloc_ok),
      .idle_ok                (idle_ok),
      .drain_ok               (),
      .drain_count            (drain_count),
      .cover_full             (),
      .cover_pair             (),
      .cover_forward          (),
      .cover_retire_at_compare(),
      .cover_retire_at_link   (),
      .cover_drained          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ENVIRONMENT CONTRACTS
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_contract
    // Covers the request fields, tag reuse and holding the request until ready
    lane_request_legal :
    assume property (@(posedge clk) disable iff (!rst_n) env_alloc_ok[lane]);

    fill_once_for_own_entry :
    assume property (@(posedge clk) disable iff (!rst_n) fill_valid[lane] |-> env_fill_ok[lane]);
  end

  for (genvar channel = 0; channel < NumMemChannels; channel++) begin : g_memory_contract
    read_done_once_for_command :
    assume property (@(posedge clk) disable iff (!rst_n)
        read_done_valid[channel] |-> env_read_done_ok[channel]);

    write_done_once_for_command :
    assume property (@(posedge clk) disable iff (!rst_n)
        write_done_valid[channel] |-> env_write_done_ok[channel]);
  end

  atomic_done_in_issue_order :
  assume property (@(posedge clk) disable iff (!rst_n) amo_done_valid |-> env_amo_done_ok);

  snoop_done_and_landing :
  assume property (@(posedge clk) disable iff (!rst_n) env_snoop_done_ok && env_land_ok);

  // SINGLE RESPONSE
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_response
    single_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        response_valid[lane] && response_ready[lane] |-> response_ok[lane]);
  end

  single_atomic_issue :
  assert property (@(posedge clk) disable iff (!rst_n) amo_valid && amo_ready |-> amo_issue_ok);

  for (genvar channel = 0; channel < NumMemChannels; channel++) begin : g_command
    single_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[channel] && read_ready[channel] |-> read_command_ok[channel]);

    single_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[channel] && write_ready[channel] |-> write_command_ok[channel]);
  end

  single_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_request_ok);

  for (genvar channel = 0; channel < NumMemChannels; channel++) begin : g_held
    no_write_while_held :
    assert property (@(posedge clk) disable iff (!rst_n) write_while_held_ok[channel]);
  end

  // SAME-LINE ORDER
  same_line_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) issue_order_ok);

  read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) (|(read_valid & read_ready)) |-> read_after_write_ok);

  same_line_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) (|(write_valid & write_ready)) |-> write_order_ok);

  same_line_atomic_order :
  assert property (@(posedge clk) disable iff (!rst_n) amo_valid && amo_ready |-> amo_order_ok);

  // ENTRIES AND DRAIN
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_entry
    entry_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[lane] && alloc_ready[lane] |-> alloc_ok[lane]);
  end

  idle_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> idle_ok);

  drain_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n) drain_count == DrainWidth'(DRAIN_BOUND) |-> idle);

endmodule
