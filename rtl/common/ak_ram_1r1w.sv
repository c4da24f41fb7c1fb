// One-read one-write RAM wrapper with one cycle of read latency.
module ak_ram_1r1w #(
    parameter  int DEPTH = 64,
    parameter  int WIDTH = 32,
    localparam int AddrW = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  localparam bit UseFlops = DEPTH * WIDTH <= ak_ram_pkg::FlopMaxBits;

  if (DEPTH < 1 || WIDTH < 1) begin : g_bad_shape
    $error("ak_ram_1r1w: DEPTH and WIDTH must be at least 1");
  end

  if (UseFlops) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem          [DEPTH];
    logic             unused_reset;

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    // A read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

    assign unused_reset = rst_n;

  end else begin : g_macros

    // MACRO TILING
    localparam ak_ram_pkg::macro_e Macro = ak_ram_pkg::pick_regfile(DEPTH, WIDTH);
    localparam int MacroDepth = ak_ram_pkg::macro_depth(Macro);
    localparam int MacroWidth = ak_ram_pkg::macro_width(Macro);
    localparam int MacroAddrW = $clog2(MacroDepth);
    localparam int Slices = ak_ram_pkg::ceil_ratio(WIDTH, MacroWidth);
    localparam int Banks = ak_ram_pkg::ceil_ratio(DEPTH, MacroDepth);
    localparam int BankW = Banks > 1 ? $clog2(Banks) : 1;
    localparam int RowW = Slices * MacroWidth;

    logic [MacroAddrW+BankW-1:0] waddr_wide;
    logic [MacroAddrW+BankW-1:0] raddr_wide;
    logic [      MacroAddrW-1:0] macro_waddr;
    logic [      MacroAddrW-1:0] macro_raddr;
    logic [           BankW-1:0] write_bank;
    logic [           BankW-1:0] read_bank;
    logic [           Banks-1:0] bank_we;
    logic [           Banks-1:0] bank_re;
    logic [      MacroAddrW-1:0] bank_waddr     [Banks];
    logic [      MacroAddrW-1:0] bank_raddr     [Banks];
    logic [            RowW-1:0] wdata_row;
    logic [            RowW-1:0] rdata_row      [Banks];
    logic [            RowW-1:0] rdata_selected;

    // Address split and padding
    assign waddr_wide  = (MacroAddrW + BankW)'(waddr);
    assign raddr_wide  = (MacroAddrW + BankW)'(raddr);
    assign macro_waddr = waddr_wide[MacroAddrW-1:0];
    assign macro_raddr = raddr_wide[MacroAddrW-1:0];
    assign write_bank  = waddr_wide[MacroAddrW+:BankW];
    assign read_bank   = raddr_wide[MacroAddrW+:BankW];
    assign wdata_row   = RowW'(wdata);

    // Each bank takes its addresses through gates of its own, which hold them
    // at zero while the address points at another bank. The caller's address
    // then loads one gate per bank instead of every macro of the array, and
    // the banks that are not addressed see no address change. The register
    // files have a bit write mask, which stays all ones.
    for (genvar bank_index = 0; bank_index < Banks; bank_index++) begin : g_bank
      assign bank_we[bank_index] = we && (write_bank == BankW'(bank_index));
      assign bank_re[bank_index] = re && (read_bank == BankW'(bank_index));
      assign bank_waddr[bank_index] =
          macro_waddr & {MacroAddrW{write_bank == BankW'(bank_index)}};
      assign bank_raddr[bank_index] =
          macro_raddr & {MacroAddrW{read_bank == BankW'(bank_index)}};

      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        case (Macro)
          ak_ram_pkg::MacroRegfile32x46: begin : g_regfile
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (bank_re[bank_index]),
                .raddr_in (bank_raddr[bank_index]),
                .rdata_out(rdata_row[bank_index][slice*MacroWidth+:MacroWidth]),
                .wclk     (clk),
                .wen_in   (bank_we[bank_index]),
                .waddr_in (bank_waddr[bank_index]),
                .wdata_in (wdata_row[slice*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}})
            );
          end
          default:
          begin : g_regfile
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (bank_re[bank_index]),
                .raddr_in (bank_raddr[bank_index]),
                .rdata_out(rdata_row[bank_index][slice*MacroWidth+:MacroWidth]),
                .wclk     (clk),
                .wen_in   (bank_we[bank_index]),
                .waddr_in (bank_waddr[bank_index]),
                .wdata_in (wdata_row[slice*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}})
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
        end else if (re) begin
          read_bank_q <= read_bank;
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
      assign unused_bank    = rst_n ^ read_bank[0] ^ write_bank[0];
    end

    assign rdata = rdata_selected[WIDTH-1:0];

    if (RowW > WIDTH) begin : g_padding
      logic unused_padding;

      assign unused_padding = ^rdata_selected[RowW-1:WIDTH];
    end

  end

endmodule
