// Checker of the snoop filter.
bind ak_snoop_filter ak_snoop_filter_chk #(
    .FILTER_SETS(FILTER_SETS),
    .TRACKERS   (TRACKERS)
) u_snoop_filter_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pass_valid       (filter.pass_valid),
    .pass_ready       (filter.pass_ready),
    .pass             (filter.pass),
    .result_valid     (filter.result_valid),
    .result           (filter.result),
    .init_done        (init_done),
    .flight_valid     (flight_valid),
    .flight_set       (flight_set),
    .read_en          (read_en),
    .write_en         (write_en),
    .lock_valid       (lock_valid),
    .lock_set         (lock_set),
    .lock_state       (u_lock.state_q),
    .setinv_req_valid (setinv.req_valid),
    .setinv_req_ready (setinv.req_ready),
    .setinv_req       (setinv.req),
    .setinv_done_valid(setinv.done_valid),
    .setinv_done_id   (setinv.done_id),
    .elog_valid       (elog.valid),
    .elog_ready       (elog.ready),
    .elog_entry       (elog.entry)
);
