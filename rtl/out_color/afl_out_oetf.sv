// OETF lane: the output transfer curve from the TABLE_OETF entries. The
// curve lookup is not built yet, so the stage passes its input through with
// the stage's full latency and the configuration check keeps it disabled.
module afl_out_oetf
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input  logic              clk,
    input  logic              en,
    // The stage is in bypass until its arithmetic is built
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              enable,
    input  afl_oetf_cfg_t     oetf_cfg,
           afl_tbl_wr_if.sink tbl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  afl_drain_t        in_item,
    output afl_drain_t        out_item
);

  // Bypass path
  afl_out_delay #(
      .WIDTH ($bits(afl_drain_t)),
      .STAGES(OETF_LATENCY)
  ) u_bypass (
      .clk     (clk),
      .en      (en),
      .in_data (in_item),
      .out_data(out_item)
  );

endmodule
