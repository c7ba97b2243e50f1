// One-read one-write RAM wrapper, read latency one clock
//
// Arrays of up to 4,096 bits are flops. Larger arrays are tiled from the
// ASAP7 register-file macros chosen by afl_ram_pkg::pick_macro. Every size
// can be tiled from the register files, so there is no flop fallback above
// 4,096 bits. A read of the address written in the same cycle returns
// undefined data.
module afl_ram_1r1w
  import afl_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_macro

    localparam int unsigned Macro = pick_macro(MACRO_REGFILE, WIDTH, DEPTH);
    localparam int unsigned MacroDepth = macro_depth(MACRO_REGFILE, Macro);
    localparam int unsigned MacroWidth = macro_width(MACRO_REGFILE, Macro);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned BankWidth = Banks > 1 ? $clog2(Banks) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_wr_addr;
    logic [MacroAddrWidth-1:0] macro_rd_addr;
    logic [BankWidth-1:0] wr_bank;
    logic [BankWidth-1:0] rd_bank;
    logic [BankWidth-1:0] read_bank_q;
    logic [PaddedWidth-1:0] wr_data_padded;
    // Padding bits above WIDTH are never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] rd_data_bank[2**BankWidth];
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    assign macro_wr_addr = MacroAddrWidth'(wr_addr);
    assign macro_rd_addr = MacroAddrWidth'(rd_addr);
    if (Banks > 1) begin : g_bank
      assign wr_bank = BankWidth'(wr_addr >> MacroAddrWidth);
      assign rd_bank = BankWidth'(rd_addr >> MacroAddrWidth);
    end else begin : g_one_bank
      assign wr_bank = '0;
      assign rd_bank = '0;
    end
    assign wr_data_padded = PaddedWidth'(wr_data);

    // Read bank select, not reset because rd_data is undefined before the first read
    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_bank_q <= rd_bank;
      end
    end

    assign rd_data = rd_data_bank[read_bank_q][WIDTH-1:0];

    // Unused select values read zero
    for (genvar b = Banks; b < 2 ** BankWidth; b++) begin : g_spare
      assign rd_data_bank[b] = '0;
    end

    // Macro tiles
    for (genvar b = 0; b < Banks; b++) begin : g_row
      logic write_enable;
      logic read_enable;
      assign write_enable = wr_en && (wr_bank == BankWidth'(unsigned'(b)));
      assign read_enable  = rd_en && (rd_bank == BankWidth'(unsigned'(b)));

      for (genvar c = 0; c < Columns; c++) begin : g_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;
        assign tile_wdata = wr_data_padded[c*MacroWidth+:MacroWidth];
        assign rd_data_bank[b][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Macro)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end

  end

endmodule
