// Idle TNR ports for the build without TNR
module afl_tnr_tieoff (
    afl_stream_if.sink      tap_in,
    afl_rd_client_if.client prev_rd,
    afl_rd_client_if.client alpha_rd,
    afl_rd_client_if.client apron_rd,
    afl_wr_client_if.client tnr_wr,
    afl_wr_client_if.client alpha_wr,
    afl_status_if.tnr       status
);
  import afl_pkg::*;

  assign tap_in.ready = 1'b1;

  assign prev_rd.req_valid = 1'b0;
  assign prev_rd.req_addr = '0;
  assign prev_rd.req_len = '0;
  assign prev_rd.req_tag = '0;

  assign alpha_rd.req_valid = 1'b0;
  assign alpha_rd.req_addr = '0;
  assign alpha_rd.req_len = '0;
  assign alpha_rd.req_tag = '0;

  assign apron_rd.req_valid = 1'b0;
  assign apron_rd.req_addr = '0;
  assign apron_rd.req_len = '0;
  assign apron_rd.req_tag = '0;

  assign tnr_wr.seg_valid = 1'b0;
  assign tnr_wr.seg = '0;

  assign alpha_wr.seg_valid = 1'b0;
  assign alpha_wr.seg = '0;

  assign status.tnr_idle = 1'b1;

endmodule
