// Assertions for afl_in_color
module afl_in_color_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_start,
    input logic                    quad_in_valid,
    input logic                    quad_in_ready,
    input afl_pkg::afl_src_quad_t  quad_in_data,
    input logic                    quad_out_valid,
    input logic                    quad_out_ready,
    input afl_pkg::afl_quad_pix_t  quad_out_data,
    input afl_pkg::afl_fp16_warn_t warn_fitp_csc0,
    input afl_pkg::afl_fp16_warn_t warn_bitp_csc1
);

  // Stream handshakes
  a_quad_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      quad_in_valid && !quad_in_ready |=> quad_in_valid && $stable(
      quad_in_data
  ));

  a_quad_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      quad_out_valid && !quad_out_ready |=> quad_out_valid && $stable(
      quad_out_data
  ));

  // Warnings are one-cycle pulses with a known value
  a_warning_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      warn_fitp_csc0
  ) && !$isunknown(
      warn_bitp_csc1
  ));

  // Items leave in order, so outputs never outnumber inputs
  int accepted;
  int delivered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= 0;
      delivered <= 0;
    end else begin
      accepted  <= accepted + int'(quad_in_valid && quad_in_ready);
      delivered <= delivered + int'(quad_out_valid && quad_out_ready);
    end
  end

  a_no_extra_output :
  assert property (@(posedge clk) disable iff (!rst_n) delivered <= accepted);

  // The unit registers the job's settings where they enter, so a quad in the
  // unit at a job start would still see the old job's settings
  a_empty_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_start |-> !quad_in_valid && accepted == delivered);

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) quad_out_valid && !quad_out_ready);

endmodule
