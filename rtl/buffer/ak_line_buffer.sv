// Line data slots of the tracker entries in eight single-port banks.
module ak_line_buffer
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = MaxTrackers
) (
    input logic clk,
    input logic rst_n,

    // WRITE CLIENTS
    ak_lbuf_wr_if.buffer wr_lane0,
    ak_lbuf_wr_if.buffer wr_lane1,
    ak_lbuf_wr_if.buffer wr_mem0,
    ak_lbuf_wr_if.buffer wr_mem1,
    ak_lbuf_wr_if.buffer wr_amo,
    ak_lbuf_wr_if.buffer wr_snoop,

    // READ CLIENTS
    ak_lbuf_rd_if.buffer rd_mem0,
    ak_lbuf_rd_if.buffer rd_mem1,
    ak_lbuf_rd_if.buffer rd_egress0,
    ak_lbuf_rd_if.buffer rd_egress1,
    ak_lbuf_rd_if.buffer rd_amo
);

  localparam int unsigned Banks = 8;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned BankDepth = TRACKERS / Banks;
  localparam int unsigned RowWidth = BankDepth > 1 ? $clog2(BankDepth) : 1;
  localparam int unsigned WrClients = 6;
  localparam int unsigned RdClients = 5;
  localparam int unsigned Clients = WrClients + RdClients;
  localparam int unsigned ClientIndexWidth = $clog2(Clients);
  localparam int unsigned AmoWrClient = 4;
  localparam int unsigned EgressRdClient0 = 8;
  localparam int unsigned EgressRdClient1 = 9;
  localparam int unsigned AmoRdClient = 10;
  localparam logic [Clients-1:0] PriorityClients = (Clients'(1) << AmoWrClient) |
      (Clients'(1) << EgressRdClient0) | (Clients'(1) << EgressRdClient1) |
      (Clients'(1) << AmoRdClient);
  localparam int unsigned PriorityLimit = 8;  // cycles a client waits before round-robin
  localparam int unsigned WaitWidth = $clog2(PriorityLimit + 1);

  if (TRACKERS % Banks != 0 || TRACKERS > MaxTrackers) begin : g_bad_size
    $error("ak_line_buffer: TRACKERS must be a multiple of 8 and at most MaxTrackers");
  end

  // CLIENT ARRAYS
  // Write clients take indices 0 to 5 and read clients 6 to 10.
  logic [  Clients-1:0]                 client_valid;
  logic [  Clients-1:0]                 client_ready;
  logic [  Clients-1:0][EntryWidth-1:0] client_entry;
  logic [  Clients-1:0][ BankWidth-1:0] client_bank;
  logic [  Clients-1:0][  RowWidth-1:0] client_row;
  logic [WrClients-1:0][ LineWidth-1:0] write_data;
  logic [RdClients-1:0]                 read_accept;

  assign client_valid[0] = wr_lane0.valid;
  assign client_valid[1] = wr_lane1.valid;
  assign client_valid[2] = wr_mem0.valid;
  assign client_valid[3] = wr_mem1.valid;
  assign client_valid[4] = wr_amo.valid;
  assign client_valid[5] = wr_snoop.valid;
  assign client_valid[6] = rd_mem0.req_valid;
  assign client_valid[7] = rd_mem1.req_valid;
  assign client_valid[8] = rd_egress0.req_valid;
  assign client_valid[9] = rd_egress1.req_valid;
  assign client_valid[10] = rd_amo.req_valid;

  assign client_entry[0] = wr_lane0.entry;
  assign client_entry[1] = wr_lane1.entry;
  assign client_entry[2] = wr_mem0.entry;
  assign client_entry[3] = wr_mem1.entry;
  assign client_entry[4] = wr_amo.entry;
  assign client_entry[5] = wr_snoop.entry;
  assign client_entry[6] = rd_mem0.req_entry;
  assign client_entry[7] = rd_mem1.req_entry;
  assign client_entry[8] = rd_egress0.req_entry;
  assign client_entry[9] = rd_egress1.req_entry;
  assign client_entry[10] = rd_amo.req_entry;

  assign write_data[0] = wr_lane0.data;
  assign write_data[1] = wr_lane1.data;
  assign write_data[2] = wr_mem0.data;
  assign write_data[3] = wr_mem1.data;
  assign write_data[4] = wr_amo.data;
  assign write_data[5] = wr_snoop.data;

  assign wr_lane0.ready = client_ready[0];
  assign wr_lane1.ready = client_ready[1];
  assign wr_mem0.ready = client_ready[2];
  assign wr_mem1.ready = client_ready[3];
  assign wr_amo.ready = client_ready[4];
  assign wr_snoop.ready = client_ready[5];
  assign rd_mem0.req_ready = client_ready[6];
  assign rd_mem1.req_ready = client_ready[7];
  assign rd_egress0.req_ready = client_ready[8];
  assign rd_egress1.req_ready = client_ready[9];
  assign rd_amo.req_ready = client_ready[10];

  // Bank from the low entry bits, row from the bits above them
  for (genvar client = 0; client < Clients; client++) begin : g_client
    /* verilator lint_off UNUSEDSIGNAL */  // bits above the row exceed TRACKERS
    logic [EntryWidth-1:0] row_bits;
    /* verilator lint_on UNUSEDSIGNAL */

    assign client_bank[client] = client_entry[client][BankWidth-1:0];
    assign row_bits            = client_entry[client] >> BankWidth;
    assign client_row[client]  = RowWidth'(row_bits);
  end

  // WAIT COUNTERS
  // A client refused for PriorityLimit cycles is overdue and turns its bank
  // back to plain round-robin until it is served. The atomic unit and the
  // egress line reads can then take a bank first without starving the other
  // clients.
  logic [Clients-1:0][WaitWidth-1:0] wait_q;
  logic [Clients-1:0]                overdue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int client = 0; client < Clients; client++) begin
        if (!client_valid[client] || client_ready[client]) begin
          wait_q[client] <= '0;
        end else if (!overdue[client]) begin
          wait_q[client] <= wait_q[client] + 1'b1;
        end
      end
    end
  end

  for (genvar client = 0; client < Clients; client++) begin : g_overdue
    assign overdue[client] = wait_q[client] == WaitWidth'(PriorityLimit);
  end

  // BANKS
  logic [Banks-1:0][  Clients-1:0] bank_request;
  logic [Banks-1:0][  Clients-1:0] bank_grant;
  logic [Banks-1:0][LineWidth-1:0] bank_read_data;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic                        access;
    logic                        urgent;
    logic                        amo_read_first;
    logic                        amo_write_first;
    logic                        egress_first;
    logic [                 1:0] egress_grant;
    logic                        unused_egress_index;
    logic [         Clients-1:0] egress_bank_grant;
    logic [         Clients-1:0] rr_grant;
    logic                        write;
    logic [        RowWidth-1:0] row;
    logic [       LineWidth-1:0] data;
    /* verilator lint_off UNUSEDSIGNAL */  // the one-hot grant drives the selects
    logic [ClientIndexWidth-1:0] grant_index;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar client = 0; client < Clients; client++) begin : g_request
      assign bank_request[bank][client] = client_valid[client] &&
          client_bank[client] == BankWidth'(bank);
    end

    // Atomic read, atomic write, the egress reads, then round-robin over the
    // others. An overdue client on the bank hands every grant to the
    // round-robin, whose pointer moves only on its own grants. The egress
    // reads go early because a refused one holds the tracker response port,
    // while the other clients lose only latency.
    assign access = |bank_request[bank];
    assign urgent = |(bank_request[bank] & overdue);
    assign amo_read_first = !urgent && bank_request[bank][AmoRdClient];
    assign amo_write_first = !urgent && !bank_request[bank][AmoRdClient] &&
        bank_request[bank][AmoWrClient];
    assign egress_first = !urgent && !bank_request[bank][AmoRdClient] &&
        !bank_request[bank][AmoWrClient] &&
        (bank_request[bank][EgressRdClient0] || bank_request[bank][EgressRdClient1]);

    ak_rr_arb #(
        .NUM_REQ(2)
    ) u_egress_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        ({bank_request[bank][EgressRdClient1], bank_request[bank][EgressRdClient0]}),
        .advance    (egress_first),
        .grant      (egress_grant),
        .grant_index(unused_egress_index)
    );

    always_comb begin
      egress_bank_grant                  = '0;
      egress_bank_grant[EgressRdClient0] = egress_grant[0];
      egress_bank_grant[EgressRdClient1] = egress_grant[1];
    end

    ak_rr_arb #(
        .NUM_REQ(Clients)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (bank_request[bank]),
        .advance    (access && !amo_read_first && !amo_write_first && !egress_first),
        .grant      (rr_grant),
        .grant_index(grant_index)
    );

    assign bank_grant[bank] = amo_read_first ? Clients'(1) << AmoRdClient :
        amo_write_first ? Clients'(1) << AmoWrClient :
        egress_first ? egress_bank_grant : rr_grant;

    // One-hot grant selects the row and the write data
    always_comb begin
      write = 1'b0;
      row   = '0;
      data  = '0;
      for (int client = 0; client < Clients; client++) begin
        if (bank_grant[bank][client]) begin
          row = row | client_row[client];
        end
      end
      for (int client = 0; client < WrClients; client++) begin
        if (bank_grant[bank][client]) begin
          write = 1'b1;
          data  = data | write_data[client];
        end
      end
    end

    ak_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(LineWidth)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (access),
        .we   (write),
        .addr (row),
        .wdata(data),
        .rdata(bank_read_data[bank])
    );
  end

  // A client is served by the bank its entry selects
  always_comb begin
    client_ready = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      client_ready = client_ready | bank_grant[bank];
    end
  end

  // READ RESPONSES
  logic [RdClients-1:0]                response_valid_q;
  logic [RdClients-1:0][BankWidth-1:0] response_bank_q;
  logic [RdClients-1:0][LineWidth-1:0] response_data;

  assign read_accept = client_valid[Clients-1:WrClients] & client_ready[Clients-1:WrClients];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid_q <= '0;
      response_bank_q  <= '0;
    end else begin
      response_valid_q <= read_accept;
      for (int client = 0; client < RdClients; client++) begin
        if (read_accept[client]) begin
          response_bank_q[client] <= client_bank[WrClients+client];
        end
      end
    end
  end

  for (genvar client = 0; client < RdClients; client++) begin : g_response
    assign response_data[client] = bank_read_data[response_bank_q[client]];
  end

  assign rd_mem0.rsp_valid = response_valid_q[0];
  assign rd_mem1.rsp_valid = response_valid_q[1];
  assign rd_egress0.rsp_valid = response_valid_q[2];
  assign rd_egress1.rsp_valid = response_valid_q[3];
  assign rd_amo.rsp_valid = response_valid_q[4];

  assign rd_mem0.rsp_data = response_data[0];
  assign rd_mem1.rsp_data = response_data[1];
  assign rd_egress0.rsp_data = response_data[2];
  assign rd_egress1.rsp_data = response_data[3];
  assign rd_amo.rsp_data = response_data[4];

endmodule
