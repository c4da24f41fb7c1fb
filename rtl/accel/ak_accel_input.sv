// Address checks and the AW, W and AR input queues of the accelerator port.
module ak_accel_input
  import ak_pkg::*;
  import ak_accel_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,    // only the containment bit and the bias table are read
    /* verilator lint_on UNUSEDSIGNAL */

    // WRITE ADDRESS
    input  logic [  AccIdWidth-1:0] awid,
    input  logic [AccAddrWidth-1:0] awaddr,
    input  logic [  AxLenWidth-1:0] awlen,
    input  logic [ AxSizeWidth-1:0] awsize,
    input  logic [AxBurstWidth-1:0] awburst,
    input  logic [   AtopWidth-1:0] awatop,
    input  logic                    aw_push,
    output logic                    aw_room,

    // WRITE DATA
    input  logic [     LineWidth-1:0] wdata,
    input  logic [     LineBytes-1:0] wstrb,
    input  logic [AccPoisonWidth-1:0] wpoison,
    input  logic                      w_push,
    output logic                      w_room,

    // READ ADDRESS
    input  logic      [  AccIdWidth-1:0] arid,
    input  logic      [AccAddrWidth-1:0] araddr,
    input  logic      [  AxLenWidth-1:0] arlen,
    input  logic      [ AxSizeWidth-1:0] arsize,
    input  logic      [AxBurstWidth-1:0] arburst,
    input  logic                         ar_push,
    output logic                         ar_room,
    output axi_resp_e                    ar_resp,

    // QUEUE HEADS
    output logic        aw_head_valid,
    input  logic        aw_head_ready,
    output write_word_t aw_head,
    output logic        w_head_valid,
    input  logic        w_head_ready,
    output w_beat_t     w_head,
    output logic        ar_head_valid,
    input  logic        ar_head_ready,
    output read_word_t  ar_head
);

  localparam int unsigned AddrDepth = 2;
  localparam int unsigned DataDepth = 4;
  localparam int unsigned AddrCountWidth = $clog2(AddrDepth + 1);
  localparam int unsigned DataCountWidth = $clog2(DataDepth + 1);

  logic        [ DpaGranuleWidth:0] bias_end_q;
  ax_t                              aw_fields;
  logic                             aw_atomic_ok;
  logic                             aw_form_ok;
  logic                             aw_in_table;
  atomic_t                          aw_atomic;
  write_word_t                      aw_word;
  ax_t                              ar_fields;
  logic                             ar_form_ok;
  logic                             ar_in_table;
  read_word_t                       ar_word;
  w_beat_t                          w_word;
  logic        [AddrCountWidth-1:0] unused_aw_count;
  logic        [AddrCountWidth-1:0] unused_ar_count;
  logic        [DataCountWidth-1:0] unused_w_count;
  logic        [               2:0] unused_full;
  logic        [               2:0] unused_empty;

  // BIAS TABLE END
  // The end is kept in a register so that the address checks compare only.
  // A change of BIAS_BASE or BIAS_SIZE reaches them one cycle late.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bias_end_q <= '0;
    end else begin
      bias_end_q <= bias_table_end(cfg.bias_table_base, cfg.bias_table_size);
    end
  end

  // FIELDS
  assign aw_fields.id    = awid;
  assign aw_fields.addr  = awaddr;
  assign aw_fields.len   = awlen;
  assign aw_fields.size  = awsize;
  assign aw_fields.burst = awburst;
  assign aw_fields.atop  = awatop;

  assign ar_fields.id    = arid;
  assign ar_fields.addr  = araddr;
  assign ar_fields.len   = arlen;
  assign ar_fields.size  = arsize;
  assign ar_fields.burst = arburst;
  assign ar_fields.atop  = '0;

  // ADDRESS CHECKS
  // The verdict is found as the address is taken, with the containment bit
  // and bias table of that cycle, and travels with it through the queue.
  always_comb begin
    aw_atomic = decode_atomic(aw_fields, aw_atomic_ok);
  end

  assign aw_form_ok = (awatop != '0) ? aw_atomic_ok : line_burst_ok(aw_fields);
  assign aw_in_table = in_bias_table(awaddr, cfg.bias_table_base, bias_end_q);
  assign aw_word.ax = aw_fields;
  assign aw_word.atomic = aw_atomic;
  assign aw_word.verdict = decide(cfg.contained[SrcAccel], aw_form_ok, aw_in_table);

  assign ar_form_ok = line_burst_ok(ar_fields);
  assign ar_in_table = in_bias_table(araddr, cfg.bias_table_base, bias_end_q);
  assign ar_word.ax = ar_fields;
  assign ar_word.verdict = decide(cfg.contained[SrcAccel], ar_form_ok, ar_in_table);
  assign ar_resp = ar_word.verdict.resp;

  assign w_word.data = wdata;
  assign w_word.strobe = wstrb;
  assign w_word.poison = wpoison;

  // QUEUES
  ak_fifo #(
      .WIDTH     ($bits(write_word_t)),
      .DEPTH     (AddrDepth),
      .OUTPUT_REG(1'b1)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_push),
      .push_ready(aw_room),
      .push_data (aw_word),
      .pop_valid (aw_head_valid),
      .pop_ready (aw_head_ready),
      .pop_data  (aw_head),
      .count     (unused_aw_count),
      .full      (unused_full[0]),
      .empty     (unused_empty[0])
  );

  ak_fifo #(
      .WIDTH     ($bits(read_word_t)),
      .DEPTH     (AddrDepth),
      .OUTPUT_REG(1'b1)
  ) u_ar_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ar_push),
      .push_ready(ar_room),
      .push_data (ar_word),
      .pop_valid (ar_head_valid),
      .pop_ready (ar_head_ready),
      .pop_data  (ar_head),
      .count     (unused_ar_count),
      .full      (unused_full[1]),
      .empty     (unused_empty[1])
  );

  ak_fifo #(
      .WIDTH     ($bits(w_beat_t)),
      .DEPTH     (DataDepth),
      .OUTPUT_REG(1'b1)
  ) u_w_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_push),
      .push_ready(w_room),
      .push_data (w_word),
      .pop_valid (w_head_valid),
      .pop_ready (w_head_ready),
      .pop_data  (w_head),
      .count     (unused_w_count),
      .full      (unused_full[2]),
      .empty     (unused_empty[2])
  );

endmodule
