// Opcode, atomic and window checks in the first two ingress stages.
module ak_ingress_decode
  import ak_pkg::*;
  import ak_ingress_pkg::*;
#(
    parameter bit TWO_HOSTS = 1'b0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  window_t                  private_window,
    input  window_t                  shared_window,
    input  logic                     contained,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  header_t                  in_header,
    input  logic     [LineWidth-1:0] in_data,
    output logic                     out_valid,
    input  logic                     out_ready,
    output decoded_t                 out_message,
    output logic     [LineWidth-1:0] out_data
);

  localparam int unsigned NumWindows = TWO_HOSTS ? 2 : 1;

  logic                            d1_valid_q;
  header_t                         d1_header_q;
  logic      [      LineWidth-1:0] d1_data_q;
  logic                            d1_advance;
  logic                            supported;
  trk_op_e                         op;
  logic                            form_error;
  err_code_e                       early_code;

  logic                            d2_valid_q;
  header_t                         d2_header_q;
  logic      [      LineWidth-1:0] d2_data_q;
  trk_op_e                         d2_op_q;
  err_code_e                       d2_early_code_q;
  logic                            d2_advance;

  window_t   [     NumWindows-1:0] windows;
  logic                            window_hit;
  logic      [     NumWindows-1:0] window_select;
  logic      [DpaGranuleWidth-1:0] dpa_granule;
  logic                            in_shared;
  err_code_e                       code;

  // PIPELINE CONTROL
  assign d2_advance = d2_valid_q && out_ready;
  assign d1_advance = d1_valid_q && (!d2_valid_q || d2_advance);
  assign in_ready   = !d1_valid_q || d1_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      if (in_ready) begin
        d1_valid_q <= in_valid;
      end
      if (!d2_valid_q || d2_advance) begin
        d2_valid_q <= d1_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_header_q <= '0;
    end else if (in_valid && in_ready) begin
      d1_header_q <= in_header;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      d1_data_q <= in_data;
    end
  end

  // STAGE 1: OPCODE
  // A Req opcode on RwD, or an RwD opcode on Req, is reserved.
  always_comb begin
    supported = 1'b1;
    op = TrkRd;
    if (d1_header_q.is_rwd) begin
      case (d1_header_q.opcode)
        OpWr: op = TrkWr;
        OpWrEvict: op = TrkWrEvict;
        OpAtomic: op = TrkAtomic;
        default: supported = 1'b0;
      endcase
    end else begin
      case (d1_header_q.opcode)
        OpRd: op = TrkRd;
        OpRdShared: op = TrkRdShared;
        OpRdExcl: op = TrkRdExcl;
        OpEvict: op = TrkEvict;
        default: supported = 1'b0;
      endcase
    end
  end

  // STAGE 1: ATOMIC FORM
  always_comb begin
    form_error = 1'b0;
    if (d1_header_q.amo_op > AmoCas) begin
      form_error = 1'b1;
    end
    case (d1_header_q.amo_size)
      AmoSize32: form_error |= d1_header_q.addr[1:0] != '0;
      AmoSize64: form_error |= d1_header_q.addr[2:0] != '0;
      AmoSize128: form_error |= (d1_header_q.addr[3:0] != '0) || (d1_header_q.amo_op != AmoCas);
      default: form_error = 1'b1;
    endcase
  end

  // FIRST FAILING EARLY CHECK
  always_comb begin
    if (d1_header_q.is_rwd && !d1_header_q.last) begin
      early_code = ErrBeatCount;
    end else if (contained) begin
      early_code = ErrContained;
    end else if (!supported) begin
      early_code = ErrUnsupported;
    end else if ((op == TrkAtomic) && form_error) begin
      early_code = ErrAtomicForm;
    end else begin
      early_code = ErrNone;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2_header_q     <= '0;
      d2_op_q         <= TrkRd;
      d2_early_code_q <= ErrNone;
    end else if (d1_advance) begin
      d2_header_q     <= d1_header_q;
      d2_op_q         <= op;
      d2_early_code_q <= early_code;
    end
  end

  always_ff @(posedge clk) begin
    if (d1_advance) begin
      d2_data_q <= d1_data_q;
    end
  end

  // WINDOW
  if (TWO_HOSTS) begin : g_two_windows
    logic unused_private_select;

    assign windows[0] = private_window;
    assign windows[1] = shared_window;
    assign in_shared = window_select[1];
    assign unused_private_select = window_select[0];
  end else begin : g_one_window
    logic unused_shared_window;

    assign windows[0] = private_window;
    assign in_shared = 1'b0;
    assign unused_shared_window = ^{shared_window, window_select};
  end

  ak_ingress_window #(
      .NUM_WINDOWS(NumWindows)
  ) u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .windows    (windows),
      .load       (d1_advance),
      .granule    (d1_header_q.addr[HostAddrWidth-1:WindowGranuleWidth]),
      .hit        (window_hit),
      .select     (window_select),
      .dpa_granule(dpa_granule)
  );

  // STAGE 2: FIRST FAILING CHECK
  always_comb begin
    if (d2_early_code_q != ErrNone) begin
      code = d2_early_code_q;
    end else if (!window_hit) begin
      code = ErrWindow;
    end else begin
      code = ErrNone;
    end
  end

  always_comb begin
    out_message.header = d2_header_q;
    out_message.code = code;
    out_message.op = d2_op_q;
    out_message.line = {dpa_granule, d2_header_q.addr[WindowGranuleWidth-1:LineOffsetWidth]};
    out_message.shared = in_shared;
    case (code)
      ErrContained: out_message.log_class = ElogContained;
      ErrBeatCount: out_message.log_class = ElogBeatCount;
      ErrUnsupported: out_message.log_class = ElogOpcode;
      ErrAtomicForm: out_message.log_class = ElogAtomicForm;
      ErrWindow: out_message.log_class = ElogWindow;
      default: out_message.log_class = d2_header_q.poison ? ElogWritePoison : ElogNone;
    endcase
  end

  assign out_valid = d2_valid_q;
  assign out_data  = d2_data_q;

endmodule
