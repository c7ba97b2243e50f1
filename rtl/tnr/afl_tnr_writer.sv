// TNR writes: results wait in a FIFO whose room the walker checks before it
// issues, then the TNR frame and alpha quads are packed into word segments.
// The TNR client carries the TNR frame and the apron writes, which take
// turns when both are waiting.
module afl_tnr_writer
  import afl_pkg::*;
  import afl_tnr_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 32
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              result_valid,
    input  tnr_result_t                                       result,
    input  logic                   [              ADDR_W-1:0] tnr_row_addr,
    input  logic                   [              ADDR_W-1:0] alpha_row_addr,
    output logic                   [$clog2(FIFO_DEPTH+1)-1:0] fifo_count,
    // Apron segments from the intake
    input  logic                                              apron_valid,
    output logic                                              apron_ready,
    input  afl_wr_seg_t                                       apron_seg,
    output logic                                              idle,
           afl_wr_client_if.client                            tnr_wr,
           afl_wr_client_if.client                            alpha_wr
);

  typedef struct packed {
    tnr_result_t       result;
    logic [ADDR_W-1:0] tnr_row;
    logic [ADDR_W-1:0] alpha_row;
  } entry_t;

  // The walker's credit keeps the FIFO from filling, so in_ready is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic   in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t in_entry;
  logic   out_valid;
  entry_t out_entry;
  logic   pop;
  logic   tnr_in_ready;
  logic   alpha_in_ready;

  afl_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_valid),
      .in_ready (in_ready),
      .in_data  (in_entry),
      .out_valid(out_valid),
      .out_ready(pop),
      .out_data (out_entry),
      .count    (fifo_count)
  );

  assign in_entry.result = result;
  assign in_entry.tnr_row = tnr_row_addr;
  assign in_entry.alpha_row = alpha_row_addr;

  assign pop = out_valid && tnr_in_ready && alpha_in_ready;

  // Packing
  logic tnr_seg_valid;
  logic tnr_seg_ready;
  afl_wr_seg_t tnr_seg;
  logic tnr_idle;
  logic alpha_idle;

  afl_tnr_pack #(
      .PIXEL_BYTES(4)
  ) u_tnr_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (pop),
      .in_ready   (tnr_in_ready),
      .in_row_addr(out_entry.tnr_row),
      .in_x       (out_entry.result.x),
      .in_lanes   (out_entry.result.lanes),
      .in_row_end (out_entry.result.row_end),
      .in_data    (out_entry.result.pixel),
      .seg_valid  (tnr_seg_valid),
      .seg_ready  (tnr_seg_ready),
      .seg        (tnr_seg),
      .idle       (tnr_idle)
  );

  afl_tnr_pack #(
      .PIXEL_BYTES(2)
  ) u_alpha_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (pop),
      .in_ready   (alpha_in_ready),
      .in_row_addr(out_entry.alpha_row),
      .in_x       (out_entry.result.x),
      .in_lanes   (out_entry.result.lanes),
      .in_row_end (out_entry.result.row_end),
      .in_data    (out_entry.result.alpha),
      .seg_valid  (alpha_wr.seg_valid),
      .seg_ready  (alpha_wr.seg_ready),
      .seg        (alpha_wr.seg),
      .idle       (alpha_idle)
  );

  // TNR client: TNR frame and apron take turns
  // A choice holds while its segment waits, so the offer stays stable
  logic apron_turn_q;
  logic held_q;
  logic held_apron_q;
  logic pick_apron;
  assign pick_apron = held_q ? held_apron_q : apron_valid && (!tnr_seg_valid || apron_turn_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apron_turn_q <= 1'b0;
      held_q <= 1'b0;
      held_apron_q <= 1'b0;
    end else begin
      if (tnr_wr.seg_valid && tnr_wr.seg_ready) begin
        apron_turn_q <= !pick_apron;
      end
      held_q <= tnr_wr.seg_valid && !tnr_wr.seg_ready;
      held_apron_q <= pick_apron;
    end
  end

  assign tnr_wr.seg_valid = apron_valid || tnr_seg_valid;
  assign tnr_wr.seg = pick_apron ? apron_seg : tnr_seg;
  assign apron_ready = pick_apron && tnr_wr.seg_ready;
  assign tnr_seg_ready = !pick_apron && tnr_wr.seg_ready;

  assign idle = !out_valid && tnr_idle && alpha_idle;

endmodule
