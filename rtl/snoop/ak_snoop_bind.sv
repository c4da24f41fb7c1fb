// Checker bind of the back-invalidate engine.
bind ak_snoop_engine ak_snoop_engine_chk #(
    .HOSTS        (HOSTS),
    .BACKLOG_WIDTH(BacklogWidth)
) u_snoop_engine_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .req_valid        (snoop.req_valid),
    .req_ready        (snoop.req_ready),
    .req              (snoop.req),
    .done_valid       (snoop.done_valid),
    .done             (snoop.done),
    .land_valid       (snoop.land_valid),
    .land_ready       (snoop.land_ready),
    .land_entry       (snoop.land_entry),
    .setinv_valid     (setinv.req_valid),
    .setinv_ready     (setinv.req_ready),
    .setinv_req       (setinv.req),
    .setinv_done_valid(setinv.done_valid),
    .snp_valid        (snp_valid),
    .snp_ready        (snp_ready),
    .snp              (snp),
    .rsp_valid        (rsp_valid),
    .rsp_ready        (rsp_ready),
    .rsp              (rsp),
    .lbuf_valid       (lbuf_wr.valid),
    .lbuf_ready       (lbuf_wr.ready),
    .lbuf_entry       (lbuf_wr.entry),
    .lbuf_data        (lbuf_wr.data),
    .elog_valid       (elog.valid),
    .elog_ready       (elog.ready),
    .elog_entry       (elog.entry),
    .accept_targets   (accept_targets),
    .slot_offer_valid (slot_offer_valid),
    .tag_offer_valid  (tag_offer_valid),
    .issue_overflow   (issue_overflow),
    .sent_unknown     (sent_unknown),
    .sent_backlog     (sent_backlog_q)
);

bind ak_snoop_requests ak_snoop_requests_chk #(
    .HOSTS(HOSTS)
) u_snoop_requests_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (req_valid),
    .req_ready (req_ready),
    .named     (named),
    .push_ready(push_ready),
    .head_valid(head_valid),
    .fits      (fits),
    .pick      (pick),
    .host_room (host_room),
    .hold      (hold),
    .take_valid(take_valid),
    .take_req  (take_req)
);
