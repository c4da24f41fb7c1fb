// Checker binds for the line and operand buffers.
bind ak_line_buffer ak_line_buffer_chk #(
    .TRACKERS        (TRACKERS),
    .PRIORITY_CLIENTS(PriorityClients),
    .PRIORITY_LIMIT  (PriorityLimit)
) u_ak_line_buffer_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .client_valid  (client_valid),
    .client_ready  (client_ready),
    .client_entry  (client_entry),
    .write_data    (write_data),
    .bank_request  (bank_request),
    .bank_grant    (bank_grant),
    .response_valid(response_valid_q),
    .response_data (response_data)
);

bind ak_operand_buffer ak_operand_buffer_chk #(
    .TRACKERS(TRACKERS)
) u_ak_operand_buffer_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_request(write_request),
    .write_grant  (write_grant),
    .write_entry  ({wr_lane1.entry, wr_lane0.entry}),
    .write_data   ({wr_lane1.data, wr_lane0.data}),
    .read_valid   (rd.req_valid),
    .read_entry   (rd.req_entry),
    .read_data    (rd.rsp_data)
);
