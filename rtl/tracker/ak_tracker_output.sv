// Resource queues and their issue to memory, the atomic unit and egress, with the tracker's error log.
module ak_tracker_output
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter int unsigned TRACKERS = 256
) (
    input logic clk,
    input logic rst_n,

    // ENTRY STATE
    input alloc_req_t   [TRACKERS-1:0] entry_req,
    input logic         [TRACKERS-1:0] entry_dirty,
    input logic         [TRACKERS-1:0] entry_line_poison,
    input grant_state_e [TRACKERS-1:0] entry_grant,
    input logic         [TRACKERS-1:0] entry_stale,
    input logic         [TRACKERS-1:0] entry_dropped,

    // RESOURCE QUEUES
    input  logic [NumPushPorts-1:0]                 push_valid,
    input  logic [NumPushPorts-1:0][QueueWidth-1:0] push_queue,
    input  logic [NumPushPorts-1:0][EntryWidth-1:0] push_entry,
    output logic                                    retire_queue_valid,
    output logic [  EntryWidth-1:0]                 retire_queue_entry,
    input  logic                                    retire_queue_pop,

    // MEMORY
    ak_mem_cmd_if.tracker rd_cmd0,
    ak_mem_cmd_if.tracker rd_cmd1,
    ak_mem_cmd_if.tracker wr_cmd0,
    ak_mem_cmd_if.tracker wr_cmd1,

    input logic [NumMemChannels-1:0]                 cpl_read_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] cpl_read_entry,
    input logic [NumMemChannels-1:0]                 cpl_read_poison,
    input logic [NumMemChannels-1:0]                 cpl_read_error,
    input logic [NumMemChannels-1:0]                 write_done_valid,
    input logic [NumMemChannels-1:0][EntryWidth-1:0] write_done_entry,
    input logic [NumMemChannels-1:0]                 write_done_error,

    output logic [NumMemChannels-1:0]                 read_done_valid,
    output logic [NumMemChannels-1:0][EntryWidth-1:0] read_done_entry,
    output logic [NumMemChannels-1:0]                 read_issue_valid,
    output logic [NumMemChannels-1:0]                 read_pop_valid,
    output logic [NumMemChannels-1:0][EntryWidth-1:0] read_pop_entry,

    // ATOMIC UNIT
    ak_amo_if.tracker amo,

    input  logic                  forward_valid,
    input  logic [EntryWidth-1:0] forward_entry,
    input  logic                  forward_poison,
    output logic                  forward_take,
    output logic                  amo_fire,

    // RESPONSES
    ak_rsp_if.src rsp0,
    ak_rsp_if.src rsp1,

    output logic [NumLanes-1:0]                 response_sent,
    output logic [NumLanes-1:0][EntryWidth-1:0] response_sent_entry,

    // ERROR LOG AND EVENTS
    input logic [         NumLanes-1:0]                 stale_route_valid,
    input logic [         NumLanes-1:0][EntryWidth-1:0] stale_route_entry,
    input logic [2*FilterResultPorts-1:0]                 stale_pass_valid,
    input logic [2*FilterResultPorts-1:0][EntryWidth-1:0] stale_pass_entry,

    ak_elog_if.src elog,

    output logic evt_atomic,
    output logic evt_mem_read,
    output logic evt_mem_write
);

  logic [     NumQueues-1:0]                 queue_valid;
  logic [     NumQueues-1:0][EntryWidth-1:0] queue_entry;
  logic [     NumQueues-1:0]                 queue_pop;
  logic [     NumQueues-1:0]                 issue_pop;
  logic [      NumLanes-1:0]                 stale_answer_valid;
  logic [      NumLanes-1:0][EntryWidth-1:0] stale_answer_entry;
  logic [NumMemChannels-1:0]                 read_fire;
  logic [NumMemChannels-1:0]                 write_fire;

  // RESOURCE QUEUES
  ak_tracker_queues #(
      .TRACKERS  (TRACKERS),
      .NUM_QUEUES(NumQueues),
      .NUM_PUSH  (NumPushPorts)
  ) u_queues (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_queue(push_queue),
      .push_entry(push_entry),
      .pop_valid (queue_valid),
      .pop_entry (queue_entry),
      .pop_ready (queue_pop)
  );

  always_comb begin
    queue_pop = issue_pop;
    queue_pop[QueueRetire] = retire_queue_pop;
  end

  assign retire_queue_valid = queue_valid[QueueRetire];
  assign retire_queue_entry = queue_entry[QueueRetire];

  // ISSUE
  ak_tracker_issue #(
      .TRACKERS(TRACKERS)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_req          (entry_req),
      .entry_dirty        (entry_dirty),
      .entry_line_poison  (entry_line_poison),
      .entry_grant        (entry_grant),
      .entry_stale        (entry_stale),
      .entry_dropped      (entry_dropped),
      .queue_valid        (queue_valid),
      .queue_entry        (queue_entry),
      .queue_pop          (issue_pop),
      .rd_cmd0            (rd_cmd0),
      .rd_cmd1            (rd_cmd1),
      .wr_cmd0            (wr_cmd0),
      .wr_cmd1            (wr_cmd1),
      .cpl_read_valid     (cpl_read_valid),
      .cpl_read_entry     (cpl_read_entry),
      .read_done_valid    (read_done_valid),
      .read_done_entry    (read_done_entry),
      .read_issue_valid   (read_issue_valid),
      .read_pop_valid     (read_pop_valid),
      .read_pop_entry     (read_pop_entry),
      .read_fire          (read_fire),
      .write_fire         (write_fire),
      .amo                (amo),
      .forward_valid      (forward_valid),
      .forward_entry      (forward_entry),
      .forward_poison     (forward_poison),
      .forward_take       (forward_take),
      .amo_fire           (amo_fire),
      .rsp0               (rsp0),
      .rsp1               (rsp1),
      .response_sent      (response_sent),
      .response_sent_entry(response_sent_entry),
      .stale_log_valid    (stale_answer_valid),
      .stale_log_entry    (stale_answer_entry)
  );

  // ERROR LOG AND EVENTS
  // An atomic on a poisoned line is done without executing, so only the
  // atomic unit's clean completions count as executed.
  logic amo_executed;

  assign amo_executed = amo.done_valid && !amo.done.poison;

  ak_tracker_elog #(
      .TRACKERS(TRACKERS)
  ) u_elog (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_req         (entry_req),
      .read_done_valid   (cpl_read_valid),
      .read_done_entry   (cpl_read_entry),
      .read_done_poison  (cpl_read_poison),
      .read_done_error   (cpl_read_error),
      .write_done_valid  (write_done_valid),
      .write_done_entry  (write_done_entry),
      .write_done_error  (write_done_error),
      .stale_route_valid (stale_route_valid),
      .stale_route_entry (stale_route_entry),
      .stale_pass_valid  (stale_pass_valid),
      .stale_pass_entry  (stale_pass_entry),
      .stale_answer_valid(stale_answer_valid),
      .stale_answer_entry(stale_answer_entry),
      .elog              (elog),
      .read_fire         (read_fire),
      .write_fire        (write_fire),
      .amo_executed      (amo_executed),
      .evt_atomic        (evt_atomic),
      .evt_mem_read      (evt_mem_read),
      .evt_mem_write     (evt_mem_write)
  );

endmodule
