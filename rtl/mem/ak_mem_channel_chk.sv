// Assertions bound into ak_mem_channel.
module ak_mem_channel_chk
  import ak_pkg::*;
#(
    parameter int unsigned CHANNEL  = 0,
    parameter int unsigned TRACKERS = MaxTrackers
) (
    input logic clk,
    input logic rst_n,

    // TRACKER SIDE
    input logic                     rd_cmd_valid,
    input logic                     rd_cmd_ready,
    input logic [   EntryWidth-1:0] rd_cmd_entry,
    input logic [LineAddrWidth-1:0] rd_cmd_line,
    input logic                     wr_cmd_valid,
    input logic                     wr_cmd_ready,
    input logic [   EntryWidth-1:0] wr_cmd_entry,
    input logic [LineAddrWidth-1:0] wr_cmd_line,
    input logic                     wr_cmd_poison,
    input logic                     cpl_rd_valid,
    input logic [   EntryWidth-1:0] cpl_rd_entry,
    input logic                     cpl_rd_poison,
    input logic                     cpl_rd_error,
    input logic                     cpl_wr_valid,
    input logic [   EntryWidth-1:0] cpl_wr_entry,

    // LINE BUFFER
    input logic                  slot_wr_valid,
    input logic                  slot_wr_ready,
    input logic [EntryWidth-1:0] slot_wr_entry,
    input logic [ LineWidth-1:0] slot_wr_data,
    input logic                  slot_rd_req_valid,
    input logic                  slot_rd_req_ready,
    input logic [EntryWidth-1:0] slot_rd_req_entry,

    // BIAS TABLE PORT
    input logic                     bias_rd_valid,
    input logic                     bias_rd_ready,
    input logic [LineAddrWidth-1:0] bias_rd_line,
    input logic [BiasFillWidth-1:0] bias_rd_id,
    input logic                     bias_rsp_valid,
    input logic [BiasFillWidth-1:0] bias_rsp_id,
    input logic                     bias_rsp_poison,
    input logic                     bias_rsp_error,
    input logic                     bias_wr_valid,
    input logic                     bias_wr_ready,
    input logic [LineAddrWidth-1:0] bias_wr_line,
    input logic [    LineBytes-1:0] bias_wr_strobe,
    input logic [              7:0] bias_wr_byte,
    input logic                     bias_wr_done_valid,

    // AXI4
    input logic [  MemIdWidth-1:0] awid,
    input logic [MemAddrWidth-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic [             2:0] awsize,
    input logic [             1:0] awburst,
    input logic                    awvalid,
    input logic                    awready,
    input logic [   LineWidth-1:0] wdata,
    input logic [   LineBytes-1:0] wstrb,
    input logic                    wlast,
    input logic                    wuser,
    input logic                    wvalid,
    input logic                    wready,
    input logic [  MemIdWidth-1:0] bid,
    input logic [             1:0] bresp,
    input logic                    bvalid,
    input logic                    bready,
    input logic [  MemIdWidth-1:0] arid,
    input logic [MemAddrWidth-1:0] araddr,
    input logic [             7:0] arlen,
    input logic [             2:0] arsize,
    input logic [             1:0] arburst,
    input logic                    arvalid,
    input logic                    arready,
    input logic [  MemIdWidth-1:0] rid,
    input logic [   LineWidth-1:0] rdata,
    input logic [             1:0] rresp,
    input logic                    rlast,
    input logic                    ruser,
    input logic                    rvalid,
    input logic                    rready,

    // INTERNAL
    input logic read_head_valid,
    input logic read_pop,

    // ORDER SORTING
    input logic                       rd_accept,
    input logic                       table_rd_accept,
    input logic [     MemIdWidth-1:0] ar_push_id,
    input logic                       r_table,
    input logic [BiasFillBuffers-1:0] r_table_match
);

  localparam int unsigned CountWidth = EntryWidth + 2;
  localparam int unsigned NumIds = 2 ** MemIdWidth;

  /* verilator lint_off UNUSEDSIGNAL */  // the hash covers address bits 26 to 9
  function automatic logic [MemIdWidth-1:0] line_hash(input logic [MemAddrWidth-1:0] address);
    return address[14:9] ^ address[20:15] ^ address[26:21];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // AXI HANDSHAKES
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("ak_mem_channel: AW dropped or changed before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast, wuser}
  ))
  else $error("ak_mem_channel: W dropped or changed before wready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("ak_mem_channel: AR dropped or changed before arready");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast, ruser}
  ))
  else $error("ak_mem_channel: memory dropped or changed R before rready");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("ak_mem_channel: memory dropped or changed B before bready");

  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready, rvalid, bvalid}
  ))
  else $error("ak_mem_channel: AXI valid or ready unknown");

  // BURST SHAPE
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen == '0 && awsize == 3'd6 && awburst == 2'b01 && awaddr[5:0] == '0)
  else $error("ak_mem_channel: AW is not one aligned 64-byte INCR beat");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen == '0 && arsize == 3'd6 && arburst == 2'b01 && araddr[5:0] == '0)
  else $error("ak_mem_channel: AR is not one aligned 64-byte INCR beat");

  a_r_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rlast)
  else $error("ak_mem_channel: memory returned a multi-beat read");

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awid == line_hash(awaddr))
  else $error("ak_mem_channel: awid is not the hash of awaddr");

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arid == line_hash(araddr))
  else $error("ak_mem_channel: arid is not the hash of araddr");

  a_aw_channel :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr[8] == CHANNEL[0])
  else $error("ak_mem_channel: AW address of the other channel");

  a_ar_channel :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[8] == CHANNEL[0])
  else $error("ak_mem_channel: AR address of the other channel");

  // W AFTER AW
  logic [CountWidth-1:0] aw_minus_w_q;
  logic                  aw_fire;
  logic                  w_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_minus_w_q <= '0;
    end else begin
      aw_minus_w_q <= aw_minus_w_q + CountWidth'(aw_fire) - CountWidth'(w_fire);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> aw_minus_w_q != '0)
  else $error("ak_mem_channel: W offered before its AW was accepted");

  // TRACKER COMMANDS
  a_rd_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid && $stable(
      {rd_cmd_entry, rd_cmd_line}
  ))
  else $error("ak_mem_channel: read command dropped or changed before ready");

  a_wr_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid && !wr_cmd_ready |=>
      wr_cmd_valid && $stable(
      {wr_cmd_entry, wr_cmd_line, wr_cmd_poison}
  ))
  else $error("ak_mem_channel: write command dropped or changed before ready");

  a_rd_cmd_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid |-> rd_cmd_line[2] == CHANNEL[0])
  else $error("ak_mem_channel: read command for the other channel");

  a_wr_cmd_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid |-> wr_cmd_line[2] == CHANNEL[0])
  else $error("ak_mem_channel: write command for the other channel");

  a_rd_cmd_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid |-> int'(rd_cmd_entry) < TRACKERS)
  else $error("ak_mem_channel: read command entry past TRACKERS");

  a_wr_cmd_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid |-> int'(wr_cmd_entry) < TRACKERS)
  else $error("ak_mem_channel: write command entry past TRACKERS");

  // OUTSTANDING ENTRIES
  // One bit per entry from command acceptance to its completion.
  logic [TRACKERS-1:0] read_busy_q;
  logic [TRACKERS-1:0] write_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
    end else begin
      if (cpl_rd_valid) begin
        read_busy_q[cpl_rd_entry] <= 1'b0;
      end
      if (rd_cmd_valid && rd_cmd_ready) begin
        read_busy_q[rd_cmd_entry] <= 1'b1;
      end
      if (cpl_wr_valid) begin
        write_busy_q[cpl_wr_entry] <= 1'b0;
      end
      if (wr_cmd_valid && wr_cmd_ready) begin
        write_busy_q[wr_cmd_entry] <= 1'b1;
      end
    end
  end

  a_rd_cmd_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid && rd_cmd_ready |-> !read_busy_q[rd_cmd_entry] && !write_busy_q[rd_cmd_entry])
  else $error("ak_mem_channel: read issued for an entry with a command outstanding");

  a_wr_cmd_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid && wr_cmd_ready |-> !read_busy_q[wr_cmd_entry] && !write_busy_q[wr_cmd_entry])
  else $error("ak_mem_channel: write issued for an entry with a command outstanding");

  a_rd_cpl_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_rd_valid |-> read_busy_q[cpl_rd_entry])
  else $error("ak_mem_channel: read completion for an entry with no read outstanding");

  a_wr_cpl_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_wr_valid |-> write_busy_q[cpl_wr_entry])
  else $error("ak_mem_channel: write completion for an entry with no write outstanding");

  a_rd_cpl_flags :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_rd_valid && cpl_rd_error |-> cpl_rd_poison)
  else $error("ak_mem_channel: read error without poison");

  // RESPONSE ROUTING
  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) read_pop |-> read_head_valid)
  else $error("ak_mem_channel: R beat for an ID with no read outstanding");

  a_rd_cpl_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_wr_valid && slot_wr_ready |=> cpl_rd_valid)
  else $error("ak_mem_channel: read completion lost");

  // LINE BUFFER CLIENTS
  a_slot_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_wr_valid && !slot_wr_ready |=> slot_wr_valid && $stable(
      {slot_wr_entry, slot_wr_data}
  ))
  else $error("ak_mem_channel: slot write dropped or changed before ready");

  a_slot_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_rd_req_valid && !slot_rd_req_ready |=> slot_rd_req_valid && $stable(
      slot_rd_req_entry
  ))
  else $error("ak_mem_channel: slot read dropped or changed before ready");

  // BIAS TABLE PORT
  a_table_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_rd_valid && !bias_rd_ready |=> bias_rd_valid && $stable(
      {bias_rd_line, bias_rd_id}
  ))
  else $error("ak_mem_channel: table read dropped or changed before ready");

  a_table_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_wr_valid && !bias_wr_ready |=> bias_wr_valid && $stable(
      {bias_wr_line, bias_wr_strobe, bias_wr_byte}
  ))
  else $error("ak_mem_channel: table write dropped or changed before ready");

  a_table_rd_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_rd_valid |-> bias_rd_line[2] == CHANNEL[0])
  else $error("ak_mem_channel: table read for the other channel");

  a_table_wr_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_wr_valid |-> bias_wr_line[2] == CHANNEL[0])
  else $error("ak_mem_channel: table write for the other channel");

  a_table_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bias_rsp_valid, bias_wr_done_valid}
  ))
  else $error("ak_mem_channel: table response valid unknown");

  a_table_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) bias_rsp_valid |-> !$isunknown(
      {bias_rsp_id, bias_rsp_poison, bias_rsp_error}
  ))
  else $error("ak_mem_channel: table response unknown");

  // One read per fill id is outstanding, from the port handshake to its data.
  logic [BiasFillBuffers-1:0] table_read_busy_q;
  logic [       EntryWidth:0] table_writes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_read_busy_q <= '0;
      table_writes_q    <= '0;
    end else begin
      if (bias_rsp_valid) begin
        table_read_busy_q[bias_rsp_id] <= 1'b0;
      end
      if (bias_rd_valid && bias_rd_ready) begin
        table_read_busy_q[bias_rd_id] <= 1'b1;
      end
      table_writes_q <= table_writes_q + (EntryWidth + 1)'(bias_wr_valid && bias_wr_ready) -
          (EntryWidth + 1)'(bias_wr_done_valid);
    end
  end

  a_table_rd_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_rd_valid && bias_rd_ready |-> !table_read_busy_q[bias_rd_id])
  else $error("ak_mem_channel: second table read for one fill id");

  a_table_rsp_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_rsp_valid |-> table_read_busy_q[bias_rsp_id])
  else $error("ak_mem_channel: table data for a fill id with no read outstanding");

  a_table_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) bias_wr_done_valid |-> table_writes_q != '0)
  else $error("ak_mem_channel: table write response with no table write outstanding");

  a_r_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(r_table_match))
  else $error("ak_mem_channel: two table reads claim one beat");

  a_one_ar_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_accept && table_rd_accept))
  else $error("ak_mem_channel: tracker and table read issued in one cycle");

  // Reference order of every ID, kept as queues of owners (1 for a table
  // line), which the read sorting must match.
  bit read_owner_q[NumIds][$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NumIds; id++) begin
        read_owner_q[id].delete();
      end
    end else begin
      if (rvalid && rready) begin
        if (read_owner_q[rid].size() == 0) begin
          $error("ak_mem_channel: R beat on ID %0d with no read outstanding", rid);
        end else begin
          if (read_owner_q[rid][0] != r_table) begin
            $error("ak_mem_channel: R beat on ID %0d given to the %s", rid,
                   r_table ? "table" : "tracker");
          end
          read_owner_q[rid].pop_front();
        end
      end
      if (rd_accept || table_rd_accept) begin
        read_owner_q[ar_push_id].push_back(table_rd_accept);
      end
    end
  end

endmodule
