// Single-port RAM wrapper with one cycle of read latency.
module ak_ram_sp #(
    parameter  int DEPTH = 64,
    parameter  int WIDTH = 32,
    localparam int AddrW = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam bit UseFlops = DEPTH * WIDTH <= ak_ram_pkg::FlopMaxBits;

  if (DEPTH < 1 || WIDTH < 1) begin : g_bad_shape
    $error("ak_ram_sp: DEPTH and WIDTH must be at least 1");
  end

  if (UseFlops) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem          [DEPTH];
    logic             unused_reset;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

    assign unused_reset = rst_n;

  end else begin : g_macros

    // MACRO TILING
    localparam ak_ram_pkg::macro_e Macro = ak_ram_pkg::pick_single_port(DEPTH, WIDTH);
    localparam int MacroDepth = ak_ram_pkg::macro_depth(Macro);
    localparam int MacroWidth = ak_ram_pkg::macro_width(Macro);
    localparam int MacroAddrW = $clog2(MacroDepth);
    localparam int Slices = ak_ram_pkg::ceil_ratio(WIDTH, MacroWidth);
    localparam int Banks = ak_ram_pkg::ceil_ratio(DEPTH, MacroDepth);
    localparam int BankW = Banks > 1 ? $clog2(Banks) : 1;
    localparam int RowW = Slices * MacroWidth;

    logic [MacroAddrW+BankW-1:0] addr_wide;
    logic [      MacroAddrW-1:0] macro_addr;
    logic [           BankW-1:0] bank;
    logic [           Banks-1:0] bank_ce;
    logic [            RowW-1:0] wdata_row;
    logic [            RowW-1:0] rdata_row      [Banks];
    logic [            RowW-1:0] rdata_selected;

    // Address split and padding
    assign addr_wide  = (MacroAddrW + BankW)'(addr);
    assign macro_addr = addr_wide[MacroAddrW-1:0];
    assign bank       = addr_wide[MacroAddrW+:BankW];
    assign wdata_row  = RowW'(wdata);

    for (genvar bank_index = 0; bank_index < Banks; bank_index++) begin : g_bank
      assign bank_ce[bank_index] = en && (bank == BankW'(bank_index));

      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        case (Macro)
          ak_ram_pkg::MacroRam32x46: begin : g_ram
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[bank_index]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_row[slice*MacroWidth+:MacroWidth]),
                .rd_out (rdata_row[bank_index][slice*MacroWidth+:MacroWidth])
            );
          end
          ak_ram_pkg::MacroRam64x256: begin : g_ram
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[bank_index]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_row[slice*MacroWidth+:MacroWidth]),
                .rd_out (rdata_row[bank_index][slice*MacroWidth+:MacroWidth])
            );
          end
          ak_ram_pkg::MacroRam128x64: begin : g_ram
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[bank_index]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_row[slice*MacroWidth+:MacroWidth]),
                .rd_out (rdata_row[bank_index][slice*MacroWidth+:MacroWidth])
            );
          end
          ak_ram_pkg::MacroRam256x64: begin : g_ram
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[bank_index]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_row[slice*MacroWidth+:MacroWidth]),
                .rd_out (rdata_row[bank_index][slice*MacroWidth+:MacroWidth])
            );
          end
          ak_ram_pkg::MacroRam256x128: begin : g_ram
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[bank_index]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_row[slice*MacroWidth+:MacroWidth]),
                .rd_out (rdata_row[bank_index][slice*MacroWidth+:MacroWidth])
            );
          end
          ak_ram_pkg::MacroRam256x256: begin : g_ram
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[bank_index]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_row[slice*MacroWidth+:MacroWidth]),
                .rd_out (rdata_row[bank_index][slice*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : g_ram
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[bank_index]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_row[slice*MacroWidth+:MacroWidth]),
                .rd_out (rdata_row[bank_index][slice*MacroWidth+:MacroWidth])
            );
          end
        endcase
      end
    end

    // READ MUX
    if (Banks > 1) begin : g_bank_select
      logic [BankW-1:0] read_bank_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read_bank_q <= '0;
        end else if (en && !we) begin
          read_bank_q <= bank;
        end
      end

      // Bank counts that are not a power of two use an AND-OR select, so an
      // index past the last bank reads zero in simulation and in the netlist.
      if (Banks == (1 << BankW)) begin : g_index_select
        assign rdata_selected = rdata_row[read_bank_q];
      end else begin : g_and_or_select
        always_comb begin
          rdata_selected = '0;
          for (int bank_index = 0; bank_index < Banks; bank_index++) begin
            rdata_selected = rdata_selected |
                (rdata_row[bank_index] & {RowW{read_bank_q == BankW'(bank_index)}});
          end
        end
      end
    end else begin : g_one_bank
      logic unused_bank;

      assign rdata_selected = rdata_row[0];
      assign unused_bank    = rst_n ^ bank[0];
    end

    assign rdata = rdata_selected[WIDTH-1:0];

    if (RowW > WIDTH) begin : g_padding
      logic unused_padding;

      assign unused_padding = ^rdata_selected[RowW-1:WIDTH];
    end

  end

endmodule
