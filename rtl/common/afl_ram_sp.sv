// Single-port RAM wrapper, read latency one clock
//
// Arrays of up to 4,096 bits are flops. Larger arrays are tiled from the
// ASAP7 single-port macros chosen by afl_ram_pkg::pick_macro. The macro's
// output register is the read register, so the wrapper adds no latency of
// its own.
module afl_ram_sp
  import afl_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     req,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];

    // A write cycle leaves rdata holding the last read here, but callers
    // must treat it as undefined because the macros do not.
    always_ff @(posedge clk) begin
      if (req) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macro

    localparam int unsigned Macro = pick_macro(MACRO_SINGLE_PORT, WIDTH, DEPTH);
    localparam int unsigned MacroDepth = macro_depth(MACRO_SINGLE_PORT, Macro);
    localparam int unsigned MacroWidth = macro_width(MACRO_SINGLE_PORT, Macro);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned BankWidth = Banks > 1 ? $clog2(Banks) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [BankWidth-1:0] bank;
    logic [BankWidth-1:0] read_bank_q;
    logic [PaddedWidth-1:0] wdata_padded;
    // Padding bits above WIDTH are never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] rdata_bank[2**BankWidth];
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    assign macro_addr = MacroAddrWidth'(addr);
    if (Banks > 1) begin : g_bank
      assign bank = BankWidth'(addr >> MacroAddrWidth);
    end else begin : g_one_bank
      assign bank = '0;
    end
    assign wdata_padded = PaddedWidth'(wdata);

    // Read bank select, not reset because rdata is undefined before the first read
    always_ff @(posedge clk) begin
      if (req && !we) begin
        read_bank_q <= bank;
      end
    end

    assign rdata = rdata_bank[read_bank_q][WIDTH-1:0];

    // Unused select values read zero
    for (genvar b = Banks; b < 2 ** BankWidth; b++) begin : g_spare
      assign rdata_bank[b] = '0;
    end

    // Macro tiles
    for (genvar b = 0; b < Banks; b++) begin : g_row
      logic enable;
      assign enable = req && (bank == BankWidth'(unsigned'(b)));

      for (genvar c = 0; c < Columns; c++) begin : g_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;
        assign tile_wdata = wdata_padded[c*MacroWidth+:MacroWidth];
        assign rdata_bank[b][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Macro)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          8: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          9: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          10: begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          11: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          12: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          13: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

  end

endmodule
