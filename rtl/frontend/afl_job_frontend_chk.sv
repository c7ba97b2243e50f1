// Assertions for afl_job_frontend
module afl_job_frontend_chk
  import afl_pkg::*;
  import afl_fe_pkg::*;
(
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      psel,
    input logic      [        APB_AW-1:0]                            paddr,
    input logic                                                      penable,
    input logic                                                      pready,
    input logic                                                      pslverr,
    input logic      [ QUEUE_COUNT_W-1:0]                            queue_count,
    input afl_desc_t                                                 cfg_bank,
    input logic      [    DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] surface_id,
    input logic                                                      job_start,
    input logic                                                      job_active,
    input logic                                                      stop,
    input logic                                                      rd_req_valid,
    input logic                                                      rd_req_ready,
    input logic      [        ADDR_W-1:0]                            rd_req_addr,
    input logic      [               7:0]                            rd_req_len,
    input logic      [      RD_TAG_W-1:0]                            rd_req_tag,
    input logic                                                      cancel,
    input logic                                                      fetch_valid,
    input logic                                                      fetch_ready,
    input logic                                                      tables_start,
    input logic                                                      tables_busy,
    input logic                                                      reader_table,
    input logic      [     READ_TAGS-1:0]                            reader_tags_busy,
    input logic      [ TABLE_COUNT_W-1:0]                            reader_reserved,
    input logic      [ TABLE_COUNT_W-1:0]                            table_fifo_count,
    input logic                                                      table_push,
    input logic                                                      table_fifo_ready,
    input logic                                                      report_valid,
    input logic                                                      report_push,
    input logic                                                      report_pop,
    input logic      [REPORT_COUNT_W-1:0]                            report_count,
    input logic                                                      report_lost
);

  // APB
  // The register file decodes its write selects in the setup phase
  a_paddr_held :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(paddr));
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  // Queue
  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_COUNT_W'(DOORBELL_DEPTH));

  // Active bank
  a_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_active && !job_start |-> $stable(
      cfg_bank
  ) && $stable(
      surface_id
  ));

  a_start_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> job_active && !$past(
      job_active
  ));

  a_stop_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> job_active);

  // Read requests
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_len
  ) && $stable(
      rd_req_tag
  ));

  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> rd_req_addr[4:0] == '0 &&
      13'(rd_req_addr[11:0]) + 13'((32'(rd_req_len) + 1) * AXI_BYTES) <= 13'h1000 &&
      (32'(rd_req_len) + 1) * AXI_BYTES <= MAX_BURST_BYTES);

  // Cancelled table loads
  // A request first presented in the cycle of the cancel was issued before it
  // and still goes out, so the check starts one cycle later.
  logic cancelled_q;
  logic req_held_q;
  logic new_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancelled_q <= 1'b0;
      req_held_q  <= 1'b0;
    end else begin
      cancelled_q <= !tables_start && (cancelled_q || cancel);
      req_held_q  <= rd_req_valid && !rd_req_ready;
    end
  end

  assign new_req = rd_req_valid && !req_held_q;

  a_cancel_no_table_req :
  assert property (@(posedge clk) disable iff (!rst_n) cancelled_q && new_req |-> !reader_table);

  // Nothing outstanding when a load ends or the next read starts
  a_tables_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      tables_busy
  ) |-> reader_tags_busy == '0 && reader_reserved == '0 && table_fifo_count == '0);

  a_fetch_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid && fetch_ready |-> reader_tags_busy == '0 && reader_reserved == '0);

  a_tables_start_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      tables_start |-> reader_tags_busy == '0 && reader_reserved == '0 &&
      table_fifo_count == '0);

  c_cancel_table_load :
  cover property (@(posedge clk) disable iff (!rst_n) cancel && tables_busy);

  // Table beats always find room
  a_table_room :
  assert property (@(posedge clk) disable iff (!rst_n) table_push |-> table_fifo_ready);

  // Report queue
  a_report_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_count <= REPORT_COUNT_W'(REPORT_DEPTH));

  a_report_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 report_count == $past(
      report_count
  ) + REPORT_COUNT_W'($past(
      report_push
  )) - REPORT_COUNT_W'($past(
      report_pop
  )));

  a_report_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid && (report_count != REPORT_COUNT_W'(REPORT_DEPTH) || report_pop) |->
      report_push);

  a_report_push_source :
  assert property (@(posedge clk) disable iff (!rst_n) report_push |-> report_valid);

  a_report_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) report_pop |-> report_count != '0);

  a_report_lost_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_lost |-> report_count == REPORT_COUNT_W'(REPORT_DEPTH));

  a_report_lost_set :
  assert property (@(posedge clk) disable iff (!rst_n) !report_lost ##1 report_lost |-> $past(
      report_valid && !report_push
  ));

  c_report_drop :
  cover property (@(posedge clk) disable iff (!rst_n) report_valid && !report_push);

  c_report_pop_push :
  cover property (@(posedge clk) disable iff (!rst_n) report_push && report_pop);

  c_report_pop_push_full :
  cover property (@(posedge clk) disable iff (!rst_n) report_push && report_pop &&
      report_count == REPORT_COUNT_W'(REPORT_DEPTH));

  c_stop :
  cover property (@(posedge clk) disable iff (!rst_n) stop);

endmodule
