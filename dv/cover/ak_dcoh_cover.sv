// Cover points of the test plan at the host and memory ports of a top.
module ak_dcoh_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       req_fire,
    input logic [3:0] req_opcode,
    input logic       rwd_fire,
    input logic [3:0] rwd_opcode,
    input logic [3:0] rwd_amo_op,
    input logic [1:0] rwd_amo_size,
    input logic [1:0] rwd_quarter,   // address bits 5:4
    input logic       ndr_fire,
    input logic [3:0] ndr_err_code,
    input logic       drs_fire,
    input logic       drs_poison,
    input logic       birsp_fire,
    input logic [1:0] birsp_state,
    input logic       read_fire0,
    input logic [1:0] read_resp0,
    input logic       read_poison0,
    input logic       read_fire1,
    input logic [1:0] read_resp1,
    input logic       read_poison1,
    input logic       write_fire0,
    input logic [1:0] write_resp0,
    input logic       write_fire1,
    input logic [1:0] write_resp1
);

  localparam logic [3:0] OpAtomic = 4'hA;
  localparam logic [3:0] AmoCas = 4'd9;

  // HOST REQUESTS
  covergroup request @(posedge clk);
    req_opcode: coverpoint req_opcode iff (rst_n && req_fire) {
      bins rd = {4'h0};
      bins rd_s = {4'h1};
      bins rd_e = {4'h2};
      bins evict = {4'h3};
      bins unsupported = {[4'h4 : 4'hF]};
    }
    rwd_opcode: coverpoint rwd_opcode iff (rst_n && rwd_fire) {
      bins wr = {4'h8};
      bins wr_evict = {4'h9};
      bins atomic = {4'hA};
      bins unsupported = {[4'h0 : 4'h7], [4'hB : 4'hF]};
    }
  endgroup

  // ATOMICS
  // The 128-bit size is legal for CAS alone, so it has a point of its own
  // and the cross covers the 32 and 64-bit sizes.
  covergroup atomic @(posedge clk);
    op: coverpoint rwd_amo_op iff (rst_n && rwd_fire && rwd_opcode == OpAtomic) {
      bins add = {0};
      bins swap = {1};
      bins and_ = {2};
      bins or_ = {3};
      bins xor_ = {4};
      bins smin = {5};
      bins smax = {6};
      bins umin = {7};
      bins umax = {8};
      bins cas = {9};
    }
    size: coverpoint rwd_amo_size iff (rst_n && rwd_fire && rwd_opcode == OpAtomic) {
      bins bits32 = {0};
      bins bits64 = {1};
    }
    cas128: coverpoint rwd_amo_size iff (rst_n && rwd_fire && rwd_opcode == OpAtomic &&
                                         rwd_amo_op == AmoCas) {
      bins bits128 = {2};
    }
    quarter: coverpoint rwd_quarter iff (rst_n && rwd_fire && rwd_opcode == OpAtomic);
    op_x_size: cross op, size;
  endgroup

  // RESPONSES
  covergroup response @(posedge clk);
    error: coverpoint ndr_err_code iff (rst_n && ndr_fire) {
      bins unsupported = {1};
      bins beat_count = {2};
      bins atomic_form = {3};
      bins window = {4};
      bins contained = {6};
    }
    poison: coverpoint drs_poison iff (rst_n && drs_fire);
    snoop_answer: coverpoint birsp_state iff (rst_n && birsp_fire) {
      bins rsp_i = {0};
      bins rsp_i_dirty = {1};
    }
  endgroup

  // MEMORY FAULTS
  // A fault on either channel counts. Channel 0 wins when both answer in the
  // same cycle.
  logic [1:0] read_resp;
  logic [1:0] write_resp;
  logic       read_poison;

  assign read_resp = read_fire0 && read_resp0 != 2'b00 ? read_resp0 :
      read_fire1 ? read_resp1 : 2'b00;
  assign write_resp = write_fire0 && write_resp0 != 2'b00 ? write_resp0 :
      write_fire1 ? write_resp1 : 2'b00;
  assign read_poison = (read_fire0 && read_poison0) || (read_fire1 && read_poison1);

  covergroup memory_fault @(posedge clk);
    read: coverpoint read_resp iff (rst_n) {
      bins slverr = {2};
      bins decerr = {3};
    }
    read_poison: coverpoint read_poison iff (rst_n) {
      bins poison = {1};
    }
    write: coverpoint write_resp iff (rst_n) {
      bins slverr = {2};
      bins decerr = {3};
    }
  endgroup

  request request_points = new;
  atomic atomic_points = new;
  response response_points = new;
  memory_fault memory_points = new;

endmodule
