// Checker binds for host ingress.
bind ak_host_ingress ak_host_ingress_chk #(
    .SOURCE(SOURCE)
) u_ak_host_ingress_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .opened          (opened_q),
    .credit_enable   (init_done && cfg.enable),
    .req_valid       (req_valid),
    .req_ready       (req_ready),
    .req_credit      (req_credit),
    .rwd_valid       (rwd_valid),
    .rwd_ready       (rwd_ready),
    .rwd_credit      (rwd_credit),
    .birsp_valid     (birsp_valid),
    .birsp_ready     (birsp_ready),
    .birsp_credit    (birsp_credit),
    .alloc_valid     (alloc.valid),
    .alloc_ready     (alloc.ready),
    .alloc_req       (alloc.req),
    .alloc_entry     (alloc.entry),
    .alloc_fill_valid(alloc.fill_valid),
    .alloc_fill_entry(alloc.fill_entry),
    .lbuf_valid      (lbuf_wr.valid),
    .lbuf_ready      (lbuf_wr.ready),
    .lbuf_entry      (lbuf_wr.entry),
    .lbuf_data       (lbuf_wr.data),
    .opbuf_valid     (opbuf_wr.valid),
    .opbuf_ready     (opbuf_wr.ready),
    .opbuf_entry     (opbuf_wr.entry),
    .opbuf_data      (opbuf_wr.data),
    .rsp_valid       (err_rsp.valid),
    .rsp_ready       (err_rsp.ready),
    .rsp             (err_rsp.rsp),
    .log_valid       (elog.valid),
    .log_ready       (elog.ready),
    .log_entry       (elog.entry),
    .birsp_out_valid (birsp.valid),
    .birsp_out_ready (birsp.ready),
    .birsp_out       (birsp.rsp)
);

bind ak_ingress_tags ak_ingress_tags_chk u_ak_ingress_tags_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_use         (in_use_q),
    .set_valid      (set_valid),
    .set_tag        (set_tag),
    .ndr_clear_valid(ndr_clear_valid),
    .ndr_clear_tag  (ndr_clear_tag),
    .drs_clear_valid(drs_clear_valid),
    .drs_clear_tag  (drs_clear_tag)
);
