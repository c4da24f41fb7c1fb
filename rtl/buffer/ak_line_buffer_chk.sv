// Assertions bound into ak_line_buffer.
module ak_line_buffer_chk
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = MaxTrackers,
    parameter int unsigned BANKS = 8,
    parameter int unsigned WR_CLIENTS = 6,
    parameter int unsigned RD_CLIENTS = 5,
    localparam int unsigned Clients = WR_CLIENTS + RD_CLIENTS,
    parameter logic [Clients-1:0] PRIORITY_CLIENTS = 11'h710,
    parameter int unsigned PRIORITY_LIMIT = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [   Clients-1:0]                 client_valid,
    input logic [   Clients-1:0]                 client_ready,
    input logic [   Clients-1:0][EntryWidth-1:0] client_entry,
    input logic [WR_CLIENTS-1:0][ LineWidth-1:0] write_data,
    input logic [     BANKS-1:0][   Clients-1:0] bank_request,
    input logic [     BANKS-1:0][   Clients-1:0] bank_grant,
    input logic [RD_CLIENTS-1:0]                 response_valid,
    input logic [RD_CLIENTS-1:0][ LineWidth-1:0] response_data
);

  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned PriorityPassBound = PRIORITY_LIMIT + $countones(PRIORITY_CLIENTS);
  localparam int unsigned WaitBound = PRIORITY_LIMIT + Clients - 1;
  localparam int unsigned WaitWidth = $clog2(WaitBound + 2);
  localparam int unsigned PassWidth = $clog2(PriorityPassBound + 2);

  logic [Clients-1:0] accept;

  assign accept = client_valid & client_ready;

  // PER CLIENT
  for (genvar client = 0; client < Clients; client++) begin : g_client
    logic                 waiting;
    logic [  Clients-1:0] same_bank;
    logic [  Clients-1:0] passed;
    logic [  Clients-1:0] passed_q;  // other clients served while this one waits
    logic [WaitWidth-1:0] wait_q;
    logic [PassWidth-1:0] priority_pass_q;

    a_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_valid[client] && !client_ready[client] |=>
        client_valid[client] && $stable(
        client_entry[client]
    ))
    else $error("ak_line_buffer: client %0d dropped or changed its request", client);

    a_entry_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_valid[client] |-> int'(client_entry[client]) < TRACKERS)
    else $error("ak_line_buffer: client %0d entry past TRACKERS", client);

    a_ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_ready[client] |-> client_valid[client])
    else $error("ak_line_buffer: client %0d granted without a request", client);

    // A waiting client sees every client outside PRIORITY_CLIENTS served at
    // most once first. The priority clients go first for at most
    // PRIORITY_LIMIT cycles and then take one round-robin turn each, so no
    // client waits more than PRIORITY_LIMIT + Clients - 1 cycles.
    assign waiting = client_valid[client] && !client_ready[client];

    for (genvar other = 0; other < Clients; other++) begin : g_other
      assign same_bank[other] = client_entry[other][BankWidth-1:0] ==
          client_entry[client][BankWidth-1:0];
    end

    assign passed = accept & same_bank & ~(Clients'(1) << client);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_q          <= '0;
        passed_q        <= '0;
        priority_pass_q <= '0;
      end else if (waiting) begin
        wait_q          <= wait_q + 1'b1;
        passed_q        <= passed_q | passed;
        priority_pass_q <= priority_pass_q + PassWidth'((passed & PRIORITY_CLIENTS) != '0);
      end else begin
        wait_q          <= '0;
        passed_q        <= '0;
        priority_pass_q <= '0;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WaitWidth'(WaitBound))
    else $error("ak_line_buffer: client %0d starved", client);

    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting |-> (passed & passed_q & ~PRIORITY_CLIENTS) == '0)
    else $error("ak_line_buffer: client %0d passed twice by another client", client);

    a_priority_limit :
    assert property (@(posedge clk) disable iff (!rst_n) priority_pass_q <= PassWidth'(PriorityPassBound))
    else
      $error("ak_line_buffer: priority clients went first too often ahead of client %0d", client);
  end

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_write_client
    a_data_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_valid[client] && !client_ready[client] |=> $stable(
        write_data[client]
    ))
    else $error("ak_line_buffer: write client %0d changed its data before ready", client);
  end

  // PER BANK
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_grant[bank]))
    else $error("ak_line_buffer: bank %0d granted twice", bank);

    a_no_bubble :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_request[bank] != '0 |-> bank_grant[bank] != '0)
    else $error("ak_line_buffer: bank %0d idle with a request", bank);

    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_grant[bank] & ~bank_request[bank]) == '0)
    else $error("ak_line_buffer: bank %0d granted a client that targets another bank", bank);
  end

  // SHADOW SLOTS
  // Slots written with known data since reset are compared on every read.
  logic [ LineWidth-1:0]                shadow     [TRACKERS];
  logic [  TRACKERS-1:0]                written_q;
  logic [RD_CLIENTS-1:0][LineWidth-1:0] expected_q;
  logic [RD_CLIENTS-1:0]                checked_q;
  logic [RD_CLIENTS-1:0]                accepted_q;

  always_ff @(posedge clk) begin
    for (int client = 0; client < WR_CLIENTS; client++) begin
      if (accept[client] && int'(client_entry[client]) < TRACKERS) begin
        shadow[client_entry[client]] <= write_data[client];
      end
    end
    for (int client = 0; client < RD_CLIENTS; client++) begin
      if (accept[WR_CLIENTS+client] && int'(client_entry[WR_CLIENTS+client]) < TRACKERS) begin
        expected_q[client] <= shadow[client_entry[WR_CLIENTS+client]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q  <= '0;
      checked_q  <= '0;
      accepted_q <= '0;
    end else begin
      for (int client = 0; client < WR_CLIENTS; client++) begin
        if (accept[client] && int'(client_entry[client]) < TRACKERS) begin
          written_q[client_entry[client]] <= !$isunknown(write_data[client]);
        end
      end
      for (int client = 0; client < RD_CLIENTS; client++) begin
        accepted_q[client] <= accept[WR_CLIENTS+client];
        checked_q[client] <= accept[WR_CLIENTS+client] &&
            int'(client_entry[WR_CLIENTS+client]) < TRACKERS &&
            written_q[client_entry[WR_CLIENTS+client]];
      end
    end
  end

  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_read_client
    a_response_timing :
    assert property (@(posedge clk) disable iff (!rst_n)
        response_valid[client] == accepted_q[client])
    else $error("ak_line_buffer: read client %0d response not the cycle after acceptance", client);

    a_response_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_q[client] |-> response_data[client] == expected_q[client])
    else $error("ak_line_buffer: read client %0d data differs from the slot", client);
  end

endmodule
