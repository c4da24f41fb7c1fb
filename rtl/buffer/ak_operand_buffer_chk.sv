// Assertions bound into ak_operand_buffer.
module ak_operand_buffer_chk
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = MaxTrackers
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [             1:0]                   write_request,
    input logic [             1:0]                   write_grant,
    input logic [             1:0][  EntryWidth-1:0] write_entry,
    input logic [             1:0][OperandWidth-1:0] write_data,
    input logic                                      read_valid,
    input logic [  EntryWidth-1:0]                   read_entry,
    input logic [OperandWidth-1:0]                   read_data
);

  // WRITE PORT
  for (genvar client = 0; client < 2; client++) begin : g_client
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_request[client] && !write_grant[client] |=>
        write_request[client] && $stable(
        {write_entry[client], write_data[client]}
    ))
    else $error("ak_operand_buffer: writer %0d dropped or changed its request", client);

    a_entry_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_request[client] |-> int'(write_entry[client]) < TRACKERS)
    else $error("ak_operand_buffer: writer %0d entry past TRACKERS", client);

    // With two writers a refused one must win the next cycle
    a_alternate :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_request[client] && !write_grant[client] |=> write_grant[client])
    else $error("ak_operand_buffer: writer %0d refused twice in a row", client);
  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_grant))
  else $error("ak_operand_buffer: both writers granted");

  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) write_request != '0 |-> write_grant != '0)
  else $error("ak_operand_buffer: write port idle with a request");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (write_grant & ~write_request) == '0)
  else $error("ak_operand_buffer: writer granted without a request");

  // READ PORT
  a_read_entry :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> !$isunknown(
      read_entry
  ) && int'(read_entry) < TRACKERS)
  else $error("ak_operand_buffer: read entry unknown or past TRACKERS");

  // The register file returns the old word on a same-cycle read and write of
  // one address. The tracker only reads an operand after its fill, so this
  // never happens in a correct system.
  for (genvar client = 0; client < 2; client++) begin : g_collision
    a_no_read_of_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid && write_grant[client] |-> read_entry != write_entry[client])
    else $error("ak_operand_buffer: operand read in the cycle it is written");
  end

  // SHADOW SLOTS
  logic [OperandWidth-1:0] shadow     [TRACKERS];
  logic [    TRACKERS-1:0] written_q;
  logic [OperandWidth-1:0] expected_q;
  logic                    checked_q;

  always_ff @(posedge clk) begin
    for (int client = 0; client < 2; client++) begin
      if (write_grant[client] && int'(write_entry[client]) < TRACKERS) begin
        shadow[write_entry[client]] <= write_data[client];
      end
    end
    if (read_valid && int'(read_entry) < TRACKERS) begin
      expected_q <= shadow[read_entry];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      checked_q <= 1'b0;
    end else begin
      for (int client = 0; client < 2; client++) begin
        if (write_grant[client] && int'(write_entry[client]) < TRACKERS) begin
          written_q[write_entry[client]] <= !$isunknown(write_data[client]);
        end
      end
      checked_q <= read_valid && int'(read_entry) < TRACKERS && written_q[read_entry];
    end
  end

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) checked_q |-> read_data == expected_q)
  else $error("ak_operand_buffer: operand differs from the last write");

endmodule
