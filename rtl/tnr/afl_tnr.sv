// Temporal noise reduction. The processing core (SAD, alpha and beta
// curves, bilateral filter, apron and previous-frame reads) is not built
// yet: the unit takes the output color tap and drops it, and issues no read
// or write, so it stays idle while TNR is disabled.
module afl_tnr
  import afl_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // Only the TNR enable is read until the core is built
    /* verilator lint_off UNUSEDSIGNAL */
          afl_cfg_if.unit         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
          afl_stream_if.sink      tap_in,
          afl_rd_client_if.client prev_rd,
          afl_rd_client_if.client alpha_rd,
          afl_rd_client_if.client apron_rd,
          afl_wr_client_if.client tnr_wr,
          afl_wr_client_if.client alpha_wr,
          afl_status_if.tnr       status
);

  // Stream ends, also seen by the bound checker
  logic tap_valid;
  logic tap_ready;
  afl_tnr_tap_t tap_data;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic enable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic prev_req_valid;
  logic alpha_req_valid;
  logic apron_req_valid;
  logic tnr_seg_valid;
  logic alpha_seg_valid;
  // Responses and completions, read once the core is built
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] rd_ready;
  logic [2:0] rd_resp_valid;
  logic [1:0] wr_ready;
  logic [1:0] fence_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tap_valid = tap_in.valid;
  assign tap_data = tap_in.data;
  assign tap_in.ready = tap_ready;
  assign enable = HAS_TNR && cfg.cfg.tnr.ctrl.enable;
  assign rd_ready = {apron_rd.req_ready, alpha_rd.req_ready, prev_rd.req_ready};
  assign rd_resp_valid = {apron_rd.resp_valid, alpha_rd.resp_valid, prev_rd.resp_valid};
  assign wr_ready = {alpha_wr.seg_ready, tnr_wr.seg_ready};
  assign fence_done = {alpha_wr.fence_done, tnr_wr.fence_done};

  // Tap intake
  logic item_valid;
  // The core that reads the tap is not built
  /* verilator lint_off UNUSEDSIGNAL */
  afl_tnr_tap_t item;
  /* verilator lint_on UNUSEDSIGNAL */

  afl_skid #(
      .WIDTH($bits(afl_tnr_tap_t))
  ) u_tap_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tap_valid),
      .in_ready (tap_ready),
      .in_data  (tap_data),
      .out_valid(item_valid),
      .out_ready(1'b1),
      .out_data (item)
  );

  // Read clients
  assign prev_req_valid = 1'b0;
  assign alpha_req_valid = 1'b0;
  assign apron_req_valid = 1'b0;

  assign prev_rd.req_valid = prev_req_valid;
  assign prev_rd.req_addr = '0;
  assign prev_rd.req_len = '0;
  assign prev_rd.req_tag = '0;
  assign alpha_rd.req_valid = alpha_req_valid;
  assign alpha_rd.req_addr = '0;
  assign alpha_rd.req_len = '0;
  assign alpha_rd.req_tag = '0;
  assign apron_rd.req_valid = apron_req_valid;
  assign apron_rd.req_addr = '0;
  assign apron_rd.req_len = '0;
  assign apron_rd.req_tag = '0;

  // Write clients
  assign tnr_seg_valid = 1'b0;
  assign alpha_seg_valid = 1'b0;

  assign tnr_wr.seg_valid = tnr_seg_valid;
  assign tnr_wr.seg = '0;
  assign alpha_wr.seg_valid = alpha_seg_valid;
  assign alpha_wr.seg = '0;

  // Status
  assign status.tnr_idle = !item_valid;

endmodule
