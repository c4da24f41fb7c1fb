// Cover point binds of the coverage builds.
bind ak_dcoh_1h ak_dcoh_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_fire    (h0_req_valid && h0_req_ready),
    .req_opcode  (h0_req_opcode),
    .rwd_fire    (h0_rwd_valid && h0_rwd_ready && h0_rwd_last),
    .rwd_opcode  (h0_rwd_opcode),
    .rwd_amo_op  (h0_rwd_amo_op),
    .rwd_amo_size(h0_rwd_amo_size),
    .rwd_quarter (h0_rwd_addr[5:4]),
    .ndr_fire    (h0_ndr_valid && h0_ndr_ready),
    .ndr_err_code(h0_ndr_err_code),
    .drs_fire    (h0_drs_valid && h0_drs_ready),
    .drs_poison  (h0_drs_poison),
    .birsp_fire  (h0_birsp_valid && h0_birsp_ready),
    .birsp_state (h0_birsp_state),
    .read_fire0  (m0_rvalid && m0_rready),
    .read_resp0  (m0_rresp),
    .read_poison0(m0_ruser),
    .read_fire1  (m1_rvalid && m1_rready),
    .read_resp1  (m1_rresp),
    .read_poison1(m1_ruser),
    .write_fire0 (m0_bvalid && m0_bready),
    .write_resp0 (m0_bresp),
    .write_fire1 (m1_bvalid && m1_bready),
    .write_resp1 (m1_bresp)
);

bind ak_dcoh_2h ak_dcoh_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_fire    (h0_req_valid && h0_req_ready),
    .req_opcode  (h0_req_opcode),
    .rwd_fire    (h0_rwd_valid && h0_rwd_ready && h0_rwd_last),
    .rwd_opcode  (h0_rwd_opcode),
    .rwd_amo_op  (h0_rwd_amo_op),
    .rwd_amo_size(h0_rwd_amo_size),
    .rwd_quarter (h0_rwd_addr[5:4]),
    .ndr_fire    (h0_ndr_valid && h0_ndr_ready),
    .ndr_err_code(h0_ndr_err_code),
    .drs_fire    (h0_drs_valid && h0_drs_ready),
    .drs_poison  (h0_drs_poison),
    .birsp_fire  (h0_birsp_valid && h0_birsp_ready),
    .birsp_state (h0_birsp_state),
    .read_fire0  (m0_rvalid && m0_rready),
    .read_resp0  (m0_rresp),
    .read_poison0(m0_ruser),
    .read_fire1  (m1_rvalid && m1_rready),
    .read_resp1  (m1_rresp),
    .read_poison1(m1_ruser),
    .write_fire0 (m0_bvalid && m0_bready),
    .write_resp0 (m0_bresp),
    .write_fire1 (m1_bvalid && m1_bready),
    .write_resp1 (m1_bresp)
);

bind ak_amo_unit ak_amo_cover u_amo_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .exec_valid(exec_valid_q),
    .exec_op   (4'(exec_info_q.op)),
    .exec_size (2'(exec_info_q.size)),
    .exec_wrote(exec_wrote)
);

bind ak_regs ak_elog_cover u_elog_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .logged  (report_take && log_push_ready),
    .class_id(5'(taken_entry.class_id))
);
