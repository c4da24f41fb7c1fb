// Bias cache: one lookup copy per lane, 256 sets of 4 ways, each way one table line.
module ak_bias_cache
  import ak_pkg::*, ak_bias_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // READ, one a cycle on each copy, answered in the next cycle
    input logic [NumLanes-1:0] read_valid,
    input logic [NumLanes-1:0][TableLineWidth-1:0] read_line,
    input logic [NumLanes-1:0] read_touch,  // a lookup, which updates the LRU state
    output logic [NumLanes-1:0] hit,
    output logic [NumLanes-1:0][CacheWayWidth-1:0] hit_way,
    output logic [NumLanes-1:0][PagesPerLine-1:0] hit_bits,

    // WRITE, into both copies in the next cycle
    input logic                      write_valid,
    input logic                      write_fill,   // a fill takes the victim way of its set
    input logic [TableLineWidth-1:0] write_line,
    input logic [ CacheWayWidth-1:0] write_way,    // a flip rewrites the way it hit
    input logic [  PagesPerLine-1:0] write_bits,

    input logic invalidate
);

  // VALID AND LRU STATE
  // Kept in flops so that reset and a table change empty the cache at once.
  logic [CacheSets-1:0][CacheWays-1:0] valid_q;
  logic [CacheSets-1:0][PlruWidth-1:0] plru_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CacheSetWidth-1:0] set_of(input logic [TableLineWidth-1:0] line);
    return line[CacheSetWidth-1:0];
  endfunction

  function automatic logic [CacheTagWidth-1:0] tag_of(input logic [TableLineWidth-1:0] line);
    return line[TableLineWidth-1:CacheSetWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Tree pseudo-LRU: bit 0 points to the half holding the victim, bits 1
  // and 2 to the victim within the low and the high half.
  function automatic logic [PlruWidth-1:0] plru_touch(input logic [PlruWidth-1:0] state,
                                                      input logic [CacheWayWidth-1:0] way);
    logic [PlruWidth-1:0] next;
    next = state;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  function automatic logic [CacheWayWidth-1:0] plru_victim(input logic [PlruWidth-1:0] state);
    return state[0] ? {1'b1, state[2]} : {1'b0, state[1]};
  endfunction

  // READ STAGE
  logic [NumLanes-1:0]                                        stage_valid_q;
  logic [NumLanes-1:0]                                        stage_touch_q;
  logic [NumLanes-1:0][CacheSetWidth-1:0]                     stage_set_q;
  logic [NumLanes-1:0][CacheTagWidth-1:0]                     stage_tag_q;
  logic [NumLanes-1:0][    CacheWays-1:0]                     stage_ways;  // valid at the read
  logic [NumLanes-1:0][    CacheWays-1:0][CacheWordWidth-1:0] way_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_touch_q <= '0;
    end else begin
      stage_valid_q <= read_valid;
      stage_touch_q <= read_valid & read_touch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_set_q <= '0;
      stage_tag_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        stage_set_q[lane] <= set_of(read_line[lane]);
        stage_tag_q[lane] <= tag_of(read_line[lane]);
      end
    end
  end

  // The valid bits are read in the compare stage, from the registered set,
  // which keeps the 256-way select off the lookup inputs. A way that the
  // write of the read cycle made valid is masked, because the RAM returned
  // the old word of that way.
  logic                     fresh_valid_q;
  logic [CacheSetWidth-1:0] fresh_set_q;
  logic [    CacheWays-1:0] fresh_ways_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      stage_ways[lane] = valid_q[stage_set_q[lane]];
      if (fresh_valid_q && (fresh_set_q == stage_set_q[lane])) begin
        stage_ways[lane] = stage_ways[lane] & ~fresh_ways_q;
      end
    end
  end

  // WRITE STAGE
  // Writes are registered with their set decoded, so the victim choice, the
  // RAM write enables and the 256-set update start from flops. A write lands
  // in the cycle after it is presented.
  logic                      write_valid_q;
  logic                      write_fill_q;
  logic [TableLineWidth-1:0] write_line_q;
  logic [ CacheWayWidth-1:0] write_way_q;
  logic [  PagesPerLine-1:0] write_bits_q;
  logic [     CacheSets-1:0] write_decoded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_fill_q    <= 1'b0;
      write_line_q    <= '0;
      write_way_q     <= '0;
      write_decoded_q <= '0;
    end else begin
      write_fill_q    <= write_fill;
      write_line_q    <= write_line;
      write_way_q     <= write_way;
      write_decoded_q <= CacheSets'(1) << set_of(write_line);
    end
  end

  always_ff @(posedge clk) begin
    write_bits_q <= write_bits;
  end

  // WAY RAMS
  logic [    CacheWays-1:0] way_write;
  logic [CacheWayWidth-1:0] victim_way;
  logic [CacheWayWidth-1:0] chosen_way;
  logic [CacheSetWidth-1:0] write_set;

  assign write_set = set_of(write_line_q);

  for (genvar copy = 0; copy < NumLanes; copy++) begin : g_copy
    for (genvar way = 0; way < CacheWays; way++) begin : g_way
      ak_ram_1r1w #(
          .DEPTH(CacheSets),
          .WIDTH(CacheWordWidth)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .we   (way_write[way]),
          .waddr(write_set),
          .wdata({tag_of(write_line_q), write_bits_q}),
          .re   (read_valid[copy]),
          .raddr(set_of(read_line[copy])),
          .rdata(way_word[copy][way])
      );
    end
  end

  // COMPARE
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      hit[lane]      = 1'b0;
      hit_way[lane]  = '0;
      hit_bits[lane] = '0;
      for (int way = 0; way < CacheWays; way++) begin
        if (stage_valid_q[lane] && stage_ways[lane][way] &&
            (way_word[lane][way][CacheWordWidth-1:PagesPerLine] == stage_tag_q[lane])) begin
          hit[lane]      = 1'b1;
          hit_way[lane]  = CacheWayWidth'(way);
          hit_bits[lane] = hit_bits[lane] | way_word[lane][way][PagesPerLine-1:0];
        end
      end
    end
  end

  // VICTIM
  // The set's state is picked with the decoded set, and an empty way is taken
  // before the pseudo-LRU victim.
  logic [CacheWays-1:0] write_ways;
  logic [PlruWidth-1:0] write_plru;
  logic [PlruWidth-1:0] write_plru_next;

  always_comb begin
    write_ways = '0;
    write_plru = '0;
    for (int set = 0; set < CacheSets; set++) begin
      write_ways = write_ways | (valid_q[set] & {CacheWays{write_decoded_q[set]}});
      write_plru = write_plru | (plru_q[set] & {PlruWidth{write_decoded_q[set]}});
    end
    victim_way = plru_victim(write_plru);
    for (int way = CacheWays - 1; way >= 0; way--) begin
      if (!write_ways[way]) begin
        victim_way = CacheWayWidth'(way);
      end
    end
    chosen_way = write_fill_q ? victim_way : write_way_q;
    write_plru_next = plru_touch(write_plru, chosen_way);
    for (int way = 0; way < CacheWays; way++) begin
      way_write[way] = write_valid_q && (chosen_way == CacheWayWidth'(way));
    end
  end

  // STATE UPDATE
  // Hits touch the LRU state one cycle late, with their set decoded, which
  // only ages a choice. A fill's update wins over a hit to its set in the
  // same cycle.
  logic [ NumLanes-1:0][    CacheSets-1:0] touch_decoded_q;
  logic [ NumLanes-1:0][CacheWayWidth-1:0] touch_way_q;
  logic [CacheSets-1:0][    PlruWidth-1:0] plru_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touch_decoded_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        touch_decoded_q[lane] <= (stage_touch_q[lane] && hit[lane]) ?
            CacheSets'(1) << stage_set_q[lane] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touch_way_q <= '0;
    end else begin
      touch_way_q <= hit_way;
    end
  end

  always_comb begin
    for (int set = 0; set < CacheSets; set++) begin
      plru_next[set] = plru_q[set];
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (touch_decoded_q[lane][set]) begin
          plru_next[set] = plru_touch(plru_next[set], touch_way_q[lane]);
        end
      end
      if (write_valid_q && write_fill_q && write_decoded_q[set]) begin
        plru_next[set] = write_plru_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_valid_q <= 1'b0;
    end else begin
      fresh_valid_q <= write_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_set_q  <= '0;
      fresh_ways_q <= '0;
    end else begin
      fresh_set_q  <= write_set;
      fresh_ways_q <= CacheWays'(way_write) & ~write_ways;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      plru_q <= plru_next;
      for (int set = 0; set < CacheSets; set++) begin
        if (invalidate) begin
          valid_q[set] <= '0;
        end else if (write_valid_q && write_decoded_q[set]) begin
          valid_q[set] <= valid_q[set] | CacheWays'(way_write);
        end
      end
    end
  end

endmodule
