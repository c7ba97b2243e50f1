// LUT lanes of every kind in the colour units, each with its own curve copy,
// synthesized alone. The lane inputs come from registers here, as they do in
// the units, so the port delays stay off the lanes' first stages.
module afl_syn_lut_lane
  import afl_color_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           en,
    input  logic           [4:0][       31:0]              in_value,
    input  afl_lut_set_t   [4:0]                           set,
    input  afl_curve_hdr_t [4:0]                           header,
    input  logic           [4:0][        7:0]              wr_mask,
    input  logic           [4:0][        6:0]              wr_addr,
    input  logic           [4:0][        7:0][ENTRY_W-1:0] wr_entries,
    input  logic           [4:0]                           end_en,
    input  logic           [4:0][ENTRY_W-1:0]              end_value,
    output logic           [4:0][       31:0]              out_value
);

  localparam afl_lut_addr_e Addr[5] = '{
      LUT_ADDR_CODE16,
      LUT_ADDR_LIGHT,
      LUT_ADDR_CODE24,
      LUT_ADDR_CODE24,
      LUT_ADDR_LIGHT
  };
  localparam afl_lut_result_e Result[5] = '{
      LUT_RESULT_FP32,
      LUT_RESULT_P,
      LUT_RESULT_P,
      LUT_RESULT_FP32,
      LUT_RESULT_CODE
  };
  localparam int unsigned Intervals[5] = '{512, 512, 1024, 512, 512};
  localparam bit Scaling[5] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0};

  // Input registers
  logic en_q;
  logic [4:0][31:0] in_value_q;
  afl_lut_set_t [4:0] set_q;
  afl_curve_hdr_t [4:0] header_q;

  always_ff @(posedge clk) begin
    en_q <= en;
    in_value_q <= in_value;
    set_q <= set;
    header_q <= header;
  end

  for (genvar k = 0; k < 5; k++) begin : g_lane
    localparam int unsigned WordAddrW = $clog2(Intervals[k] / 8);
    logic [7:0][WordAddrW-1:0] rd_addr;
    logic [7:0][ENTRY_W-1:0] rd_data;
    logic [ENTRY_W-1:0] end_entry;

    afl_lut_bank #(
        .INTERVALS(Intervals[k])
    ) u_bank (
        .clk       (clk),
        .wr_mask   (wr_mask[k]),
        .wr_addr   (wr_addr[k][WordAddrW-1:0]),
        .wr_entries(wr_entries[k]),
        .end_en    (end_en[k]),
        .end_value (end_value[k]),
        .rd_en     (en_q),
        .rd_addr   ({rd_addr}),
        .rd_data   ({rd_data}),
        .end_entry (end_entry)
    );

    afl_lut_lane #(
        .ADDR     (Addr[k]),
        .RESULT   (Result[k]),
        .INTERVALS(Intervals[k]),
        .SCALING  (Scaling[k])
    ) u_lane (
        .clk      (clk),
        .en       (en_q),
        .in_value (in_value_q[k]),
        .set      (set_q[k]),
        .header   (header_q[k]),
        .rd_addr  (rd_addr),
        .rd_data  (rd_data),
        .end_entry(end_entry),
        .out_value(out_value[k])
    );
  end

endmodule
