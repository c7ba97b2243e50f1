// Curve capture from the table bus: entries are passed on one by one with
// their index, in whatever order the table reads return, and each channel's
// header word is turned into segment sizes and first entries, one segment
// per clock.
module afl_lut_capture
  import afl_pkg::*;
  import afl_color_pkg::*;
#(
    parameter afl_table_e  TABLE     = TABLE_FITP,
    parameter int unsigned INTERVALS = 512
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
           afl_tbl_wr_if.sink                     tbl,
    // Entries, R, G and B in bits 15:0, 31:16 and 47:32
    output logic                                  entry_valid,
    output logic              [       SLOT_W-1:0] entry_slot,
    output logic              [TABLE_INDEX_W-1:0] entry_index,
    output logic              [             47:0] entry_data,
    // Channel headers
    output logic                                  header_valid,
    output logic              [       SLOT_W-1:0] header_slot,
    output logic              [              1:0] header_channel,
    output afl_curve_hdr_t                        header
);

  localparam int unsigned Channels = 3;

  // Entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= tbl.valid && tbl.table_id == TABLE && !tbl.header &&
          tbl.index <= TABLE_INDEX_W'(INTERVALS);
    end
  end

  always_ff @(posedge clk) begin
    entry_slot  <= tbl.slot;
    entry_index <= tbl.index;
    entry_data  <= tbl.data[47:0];
  end

  // Headers: running sums of the segment sizes
  logic [Channels-1:0] busy_q;
  logic [Channels-1:0][47:0] word_q;
  logic [Channels-1:0][4:0] step_q;
  logic [Channels-1:0][BASE_W:0] sum_q;
  afl_curve_hdr_t [Channels-1:0] header_q;
  logic [Channels-1:0][SLOT_W-1:0] slot_q;
  logic [Channels-1:0] done;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q[c] <= 1'b0;
      end else if (tbl.valid && tbl.table_id == TABLE && tbl.header && tbl.index == TABLE_INDEX_W'(c)) begin
        busy_q[c] <= 1'b1;
      end else if (step_q[c] == 5'd15) begin
        busy_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (tbl.valid && tbl.table_id == TABLE && tbl.header && tbl.index == TABLE_INDEX_W'(c)) begin
        word_q[c] <= tbl.data[47:0];
        slot_q[c] <= tbl.slot;
        step_q[c] <= '0;
        sum_q[c]  <= '0;
      end else if (busy_q[c]) begin
        header_q[c].lns[step_q[c][3:0]] <= word_q[c][LNS_W*step_q[c][3:0]+:LNS_W];
        header_q[c].base[step_q[c][3:0]] <= sum_q[c][BASE_W-1:0];
        sum_q[c] <= sum_q[c] + ((BASE_W + 1)'(1) << word_q[c][LNS_W*step_q[c][3:0]+:LNS_W]);
        step_q[c] <= step_q[c] + 5'd1;
      end
    end

    assign done[c] = busy_q[c] && step_q[c] == 5'd15;
  end

  // At most one channel finishes per clock because header words arrive one
  // per clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_valid <= 1'b0;
    end else begin
      header_valid <= done != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Channels; c++) begin
      if (done[c]) begin
        header_slot    <= slot_q[c];
        header_channel <= 2'(c);
      end
    end
  end

  // The last segment is written in the same clock as done, so the header is
  // taken one clock later, when header_valid is high.
  always_comb begin
    header = header_q[0];
    for (int c = 1; c < Channels; c++) begin
      if (header_channel == 2'(c)) begin
        header = header_q[c];
      end
    end
  end

endmodule
