// Write-backs of table lines whose read failed, in the order the reads returned.
module ak_bias_rewrite
  import ak_pkg::*, ak_bias_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic [DpaGranuleWidth-1:0] table_base,

    // BAD READS
    input  logic                                             push_valid,
    input  logic [  DpaGranuleWidth-1:0]                     push_base,   // base the read used
    input  logic [   TableLineWidth-1:0]                     push_line,
    output logic [RewriteCountWidth-1:0]                     pending,     // entries in use
    input  logic [  BiasFillBuffers-1:0][TableLineWidth-1:0] fill_line,
    output logic [  BiasFillBuffers-1:0]                     fill_held,   // read must wait

    // FLIP UPDATE
    input logic                      flip_valid,
    input logic [TableLineWidth-1:0] flip_line,
    input logic [PageIndexWidth-1:0] flip_page,

    // TABLE WRITE
    input  logic                     allowed,          // no flip or clear owns the write port
    output logic                     busy,             // write offered or outstanding
    output logic                     wr_valid,
    input  logic                     wr_ready,
    output logic [LineAddrWidth-1:0] wr_line,
    output logic [    LineBytes-1:0] wr_strobe,        // every byte not flipped since, 0 for host
    input  logic                     wr_done_valid,
    input  logic                     wr_done_error,
    output logic                     write_error,
    output logic [LineAddrWidth-1:0] write_error_line
);

  typedef enum logic [1:0] {
    RewriteIdle,
    RewriteOffer,
    RewriteWait
  } rewrite_state_e;

  // ENTRIES
  logic           [     BiasRewrites-1:0]                      valid_q;
  logic           [     BiasRewrites-1:0][DpaGranuleWidth-1:0] base_q;
  logic           [     BiasRewrites-1:0][ TableLineWidth-1:0] line_q;
  logic           [     BiasRewrites-1:0][   PagesPerLine-1:0] strobe_q;
  logic           [     RewriteWidth-1:0]                      head_q;
  logic           [     RewriteWidth-1:0]                      tail_q;
  logic           [RewriteCountWidth-1:0]                      count_q;

  rewrite_state_e                                              state_q;
  logic                                                        start;
  logic                                                        done;
  logic           [     BiasRewrites-1:0]                      current_table;

  assign start = (state_q == RewriteIdle) && valid_q[head_q] && allowed;
  assign done  = (state_q == RewriteWait) && wr_done_valid;

  always_comb begin
    for (int entry = 0; entry < BiasRewrites; entry++) begin
      current_table[entry] = valid_q[entry] && (base_q[entry] == table_base);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_valid) begin
        valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      if (done) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + RewriteCountWidth'(push_valid) - RewriteCountWidth'(done);
    end
  end

  // A flip that updates a pending line writes its byte before the write-back
  // issues, because the write-back never starts between a flip's table write
  // and its update. Its byte is left out of the strobe so the flip stays.
  // Base and strobe need no reset, they are read only while valid.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      for (int entry = 0; entry < BiasRewrites; entry++) begin
        if (push_valid && (tail_q == RewriteWidth'(entry))) begin
          line_q[entry] <= push_line;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < BiasRewrites; entry++) begin
      if (push_valid && (tail_q == RewriteWidth'(entry))) begin
        base_q[entry]   <= push_base;
        strobe_q[entry] <= '1;
      end else if (flip_valid && current_table[entry] && (line_q[entry] == flip_line)) begin
        strobe_q[entry][flip_page] <= 1'b0;
      end
    end
  end

  assign pending = count_q;

  // READ HOLD
  // A fill buffer of a line whose write-back is pending in the current table
  // may not issue its read until the write's response has returned.
  always_comb begin
    for (int slot = 0; slot < BiasFillBuffers; slot++) begin
      fill_held[slot] = 1'b0;
      for (int entry = 0; entry < BiasRewrites; entry++) begin
        if (current_table[entry] && (line_q[entry] == fill_line[slot])) begin
          fill_held[slot] = 1'b1;
        end
      end
    end
  end

  // WRITE
  // One write-back is outstanding at a time, because write responses carry
  // no id. The head entry is written and leaves with its response.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RewriteIdle;
    end else begin
      case (state_q)
        RewriteIdle: begin
          if (start) begin
            state_q <= RewriteOffer;
          end
        end
        RewriteOffer: begin
          if (wr_ready) begin
            state_q <= RewriteWait;
          end
        end
        default: begin
          if (wr_done_valid) begin
            state_q <= RewriteIdle;
          end
        end
      endcase
    end
  end

  assign busy             = state_q != RewriteIdle;
  assign wr_valid         = state_q == RewriteOffer;
  assign wr_line          = table_address(base_q[head_q], line_q[head_q]);
  assign wr_strobe        = LineBytes'(strobe_q[head_q]);
  assign write_error      = done && wr_done_error;
  assign write_error_line = wr_line;

endmodule
