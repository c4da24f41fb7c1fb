// Tracker intake: lane readies, free list, bias lookups and the line CAM up to the link stage.
module ak_tracker_intake
  import ak_pkg::*, ak_tracker_pkg::*;
#(
    parameter  int unsigned TRACKERS          = 256,
    parameter  int unsigned HOSTS             = NumHosts,
    parameter  int unsigned WRITEBACK_RESERVE = 32,
    localparam int unsigned CountWidth        = EntryWidth + 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    ak_alloc_if.tracker alloc0,
    ak_alloc_if.tracker alloc1,

    ak_bias_if.tracker      bias,
    ak_bias_flip_if.tracker bias_flip,

    // ALLOCATION
    input  logic       [NumLanes-1:0]                 writeback_room,
    output logic       [NumLanes-1:0]                 alloc_fire,
    output alloc_req_t [NumLanes-1:0]                 alloc_req,
    output logic       [NumLanes-1:0]                 offer_valid,
    output logic       [NumLanes-1:0][EntryWidth-1:0] offer_entry,
    output alloc_req_t [NumLanes-1:0]                 lane_req,
    output logic       [CountWidth-1:0]               free_count,
    output logic                                      init_done,

    // VICTIM RECALLS
    input  logic       recall_valid,
    input  alloc_req_t recall_req,
    output logic       recall_take,
    output logic       internal_take,  // lane 1's slot holds any internal entry

    // LINK STAGE
    input  logic       [NumLanes-1:0]                 transparent,
    output alloc_req_t [NumLanes-1:0]                 cam_req,
    output logic       [NumLanes-1:0]                 stage_valid,
    output logic       [NumLanes-1:0][EntryWidth-1:0] stage_entry,
    output logic       [NumLanes-1:0][  TRACKERS-1:0] stage_member,
    output logic                                      stage_pair,
    output logic                                      first_head,
    output logic       [NumLanes-1:0]                 stage_head,
    output logic       [NumLanes-1:0]                 link_valid,
    output logic       [NumLanes-1:0][EntryWidth-1:0] link_entry,
    output logic       [NumLanes-1:0]                 link_head,
    output logic       [NumLanes-1:0][EntryWidth-1:0] link_prev,
    output logic                                      link_pair,

    input  logic [NumHeadPorts-1:0][EntryWidth-1:0] head_entry,
    output logic [NumHeadPorts-1:0]                 head_device,

    // ENTRY STATE AND EVENTS
    input logic       [TRACKERS-1:0] entry_valid,
    input logic       [TRACKERS-1:0] entry_tail,
    input alloc_req_t [TRACKERS-1:0] entry_req,
    input pool_e      [TRACKERS-1:0] entry_pool,

    input filter_result_t [FilterResultPorts-1:0] result,
    input logic           [FilterResultPorts-1:0] result_done,

    input logic [NumRetirePorts-1:0]                 retire_valid,
    input logic [NumRetirePorts-1:0][EntryWidth-1:0] retire_entry
);

  // LANES
  logic       [NumLanes-1:0]                 lane_valid;
  logic       [NumLanes-1:0]                 lane_ready;
  logic       [NumLanes-1:0]                 lane_ready_writeback;
  logic       [NumLanes-1:0]                 lane_bias_ready;
  logic       [NumLanes-1:0][CountWidth-1:0] lane_count;

  assign lane_valid[0] = alloc0.valid;
  assign lane_valid[1] = alloc1.valid;
  assign lane_req[0]   = alloc0.req;
  assign lane_req[1]   = alloc1.req;

  // INTERNAL ENTRIES AND WAITER LINKS
  logic                                 internal_valid;
  alloc_req_t                           internal_req;
  logic                                 slot_hold;
  logic       [NumLanes-1:0]                 intake_fire;
  logic       [NumLanes-1:0][EntryWidth-1:0] intake_entry;
  alloc_req_t [NumLanes-1:0]                 intake_req;
  logic       [NumLanes-1:0]                 cam_fire;
  logic                                 verdict_hold;
  logic       [NumLanes-1:0][EntryWidth-1:0] cam_entry;
  logic       [NumLanes-1:0]                 stage_wait;
  logic       [NumLanes-1:0]                 unlinked;
  logic                                      cam_first_head;

  // ALLOCATION
  ak_tracker_alloc #(
      .TRACKERS         (TRACKERS),
      .HOSTS            (HOSTS),
      .WRITEBACK_RESERVE(WRITEBACK_RESERVE)
  ) u_alloc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .lane_valid          (lane_valid),
      .lane_req            (lane_req),
      .lane_ready          (lane_ready),
      .lane_ready_writeback(lane_ready_writeback),
      .writeback_room      (writeback_room),
      .bias_ready          (lane_bias_ready),
      .slot_hold           (slot_hold),
      .verdict_hold        (verdict_hold),
      .recall_valid        (internal_valid),
      .recall_req          (internal_req),
      .recall_take         (internal_take),
      .offer_valid         (offer_valid),
      .free_count          (free_count),
      .retire_valid        (retire_valid),
      .retire_entry        (retire_entry),
      .entry_pool          (entry_pool),
      .alloc_fire          (alloc_fire),
      .alloc_req           (alloc_req),
      .lane_count          (lane_count),
      .init_done           (init_done)
  );

  assign alloc0.ready           = lane_ready[0];
  assign alloc1.ready           = lane_ready[1];
  assign alloc0.ready_writeback = lane_ready_writeback[0];
  assign alloc1.ready_writeback = lane_ready_writeback[1];
  assign alloc0.entry           = offer_entry[0];
  assign alloc1.entry           = offer_entry[1];

  ak_tracker_free_list #(
      .TRACKERS   (TRACKERS),
      .NUM_RELEASE(NumRetirePorts)
  ) u_free_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .take         (alloc_fire),
      .offer_valid  (offer_valid),
      .offer_entry  (offer_entry),
      .release_valid(retire_valid),
      .release_entry(retire_entry),
      .free_count   (free_count)
  );

  // BIAS
  // A request that waits for its page's bias stays out of the line CAM until
  // a release links it through lane 1's CAM port.
  ak_tracker_bias #(
      .TRACKERS(TRACKERS)
  ) u_bias (
      .clk            (clk),
      .rst_n          (rst_n),
      .bias           (bias),
      .flip           (bias_flip),
      .lane_req       (lane_req),
      .lane_bias_ready(lane_bias_ready),
      .slot_hold      (slot_hold),
      .verdict_hold   (verdict_hold),
      .alloc_fire     (alloc_fire),
      .alloc_entry    (offer_entry),
      .alloc_req      (alloc_req),
      .intake_fire    (intake_fire),
      .intake_entry   (intake_entry),
      .intake_req     (intake_req),
      .stage_valid    (stage_valid),
      .stage_entry    (stage_entry),
      .stage_wait     (stage_wait),
      .link_valid     (link_valid),
      .link_entry     (link_entry),
      .head_entry     (head_entry),
      .head_device    (head_device),
      .recall_valid   (recall_valid),
      .recall_req     (recall_req),
      .recall_take    (recall_take),
      .internal_valid (internal_valid),
      .internal_req   (internal_req),
      .internal_take  (internal_take),
      .entry_valid    (entry_valid),
      .entry_req      (entry_req),
      .result         (result),
      .result_done    (result_done),
      .retire_valid   (retire_valid),
      .retire_entry   (retire_entry)
  );

  assign unlinked = transparent | stage_wait;

  // INTAKE REGISTER
  // Requests and released waiters reach the line CAM one cycle after
  // allocation, so that they link in the cycle the registered bias answer
  // arrives. Writebacks and internal entries take the same step, which keeps
  // the CAM in allocation order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cam_fire <= '0;
    end else begin
      cam_fire <= intake_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cam_entry <= '0;
      cam_req   <= '0;
    end else begin
      cam_entry <= intake_entry;
      cam_req   <= intake_req;
    end
  end

  // LINE CAM
  logic [TRACKERS-1:0][LineAddrWidth-1:0] entry_line;

  always_comb begin
    for (int entry = 0; entry < TRACKERS; entry++) begin
      entry_line[entry] = entry_req[entry].line;
    end
  end

  ak_tracker_cam #(
      .TRACKERS  (TRACKERS),
      .NUM_RETIRE(NumRetirePorts)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_fire  (cam_fire),
      .alloc_entry (cam_entry),
      .alloc_line  ({cam_req[1].line, cam_req[0].line}),
      .entry_valid (entry_valid),
      .entry_tail  (entry_tail),
      .entry_line  (entry_line),
      .retire_valid(retire_valid),
      .retire_entry(retire_entry),
      .transparent (unlinked),
      .stage_valid (stage_valid),
      .stage_entry (stage_entry),
      .stage_member(stage_member),
      .stage_pair  (stage_pair),
      .first_head  (cam_first_head),
      .stage_head  (stage_head),
      .link_valid  (link_valid),
      .link_entry  (link_entry),
      .link_head   (link_head),
      .link_prev   (link_prev),
      .link_pair   (link_pair)
  );

  // A lane 0 request that waits on a bias list heads nothing, so a lane 1
  // writeback of the same cycle cannot merge into it.
  assign first_head = cam_first_head && !stage_wait[0];

endmodule
