// Checker and commit monitor of the request tracker.
bind ak_tracker ak_tracker_chk #(
    .TRACKERS(TRACKERS)
) u_tracker_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (cfg),
    .alloc_valid     (alloc_valid),
    .alloc_ready     (alloc_ready),
    .alloc_req       (alloc_req),
    .offer_valid     (offer_valid),
    .offer_entry     (offer_entry),
    .lane_count      (lane_count_q),
    .free_count      (free_count),
    .entry_valid     (entry_valid),
    .entry_head      (entry_head),
    .cam_match       (u_cam.match_q),
    .cam_stage_valid (u_cam.stage_valid_q),
    .link_valid      (link_valid),
    .link_head       (link_head),
    .link_prev       (link_prev),
    .retire_valid    (retire_valid),
    .retire_entry    (retire_entry),
    .wake_valid      (wake_valid),
    .wake_entry      (wake_entry),
    .push_valid      (push_valid),
    .push_entry      (push_entry),
    .queue_count     (u_queues.count_q),
    .read_done_valid (read_done_valid),
    .read_done_entry (read_done_entry),
    .write_done_valid(write_done_valid),
    .write_done_entry(write_done_entry),
    .amo_done_valid  (amo.done_valid),
    .amo_done_entry  (amo.done.entry),
    .read_valid      (read_valid_q),
    .read_ready      (read_ready),
    .read_entry      (read_entry_q),
    .read_line       (read_line_q),
    .write_valid     (write_valid_q),
    .write_ready     (write_ready),
    .write_entry     (write_entry_q),
    .write_line      (write_line_q),
    .write_poison    (write_poison_q),
    .amo_valid       (amo_valid_q),
    .amo_ready       (amo.issue_ready),
    .amo_issue       (amo_issue_q),
    .forward_valid   (forward_valid),
    .response_valid  (response_valid_q),
    .response_ready  (response_ready),
    .response        (response_q),
    .elog_valid      (elog_valid_q),
    .elog_ready      (elog.ready),
    .elog_entry      (elog_entry_q),
    .idle            (idle)
);

// The testbench reads the monitor outputs by hierarchical name.
/* verilator lint_off PINCONNECTEMPTY */
bind ak_tracker ak_tracker_commit_mon u_commit_mon (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_fire   (alloc_fire),
    .alloc_req    (alloc_req),
    .commit_valid (),
    .commit_source(),
    .commit_tag   (),
    .commit_line  ()
);
/* verilator lint_on PINCONNECTEMPTY */
