// Binds the common library checkers into their modules.

bind ak_fifo ak_fifo_chk #(
    .DEPTH     (DEPTH),
    .RING_DEPTH(RingDepth),
    .USE_RAM   (UseRam),
    .WIDTH     (WIDTH)
) u_ak_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count),
    .full      (full),
    .empty     (empty),
    .ring_push (ring_push),
    .ring_count(ring_count_q)
);

bind ak_credit_tx ak_credit_tx_chk #(
    .MAX_CREDITS(MAX_CREDITS)
) u_ak_credit_tx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .credit_in   (credit_in),
    .consume     (consume),
    .credit_avail(credit_avail),
    .credit_count(credit_count)
);

bind ak_credit_rx ak_credit_rx_chk #(
    .CREDITS(CREDITS)
) u_ak_credit_rx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .credit_release(credit_release),
    .credit_out    (credit_out),
    .owed          (owed_q)
);

bind ak_rr_arb ak_rr_arb_chk #(
    .NUM_REQ(NUM_REQ)
) u_ak_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index)
);

bind ak_secded_enc ak_secded_enc_chk #(
    .DATA_W(DATA_W)
) u_ak_secded_enc_chk (
    .data (data),
    .check(check)
);

bind ak_secded_dec ak_secded_dec_chk #(
    .DATA_W(DATA_W)
) u_ak_secded_dec_chk (
    .data        (data),
    .check       (check),
    .data_out    (data_out),
    .single_error(single_error),
    .double_error(double_error),
    .syndrome    (syndrome)
);

bind ak_ram_sp ak_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ak_ram_sp_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);

bind ak_ram_1r1w ak_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ak_ram_1r1w_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (we),
    .waddr(waddr),
    .wdata(wdata),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata)
);
