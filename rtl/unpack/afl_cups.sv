// Chroma upsampler. A YUV luma footprint is sent through the row engines,
// three footprint rows per clock, after its taps are gathered from the kept
// chroma windows; the rows come back six clocks later and the footprint
// leaves with Y, U, V and opaque alpha once its last rows are in. Items of
// other formats wait until the engines are empty and pass unchanged, so the
// order of items is kept.
module afl_cups
  import afl_pkg::*;
  import afl_cups_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          afl_cfg_if.unit cfg,

    input  logic           enable,
    input  logic           in_valid,
    output logic           in_ready,
    input  afl_fp_comp_t   in,
    input  afl_cups_plan_t plan,

    input afl_sample_t [CUPS_ENTRIES-1:0][CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] u,
    input afl_sample_t [CUPS_ENTRIES-1:0][CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] v,

    output logic         out_valid,
    output afl_fp_comp_t out
);

  localparam int unsigned Latency = 6;
  localparam int unsigned StepW = 1;
  localparam logic [SRC_COMP_W-1:0] Opaque = SRC_COMP_W'(UNIT_MAX);

  typedef afl_sample_t [CUPS_ENTRIES-1:0][CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] store_t;

  // Item carried beside the row engines
  typedef struct packed {
    logic                               last;
    logic [CUPS_ROWS-1:0]               row_valid;
    logic [CUPS_ROWS-1:0][2:0]          row;
    logic [2:0]                         row_first;
    logic [2:0]                         row_last;
    logic                               unit_range;
    logic                               clamp_8b;
    logic [FP_PIXELS-1:0][SAMPLE_W-1:0] luma;
    logic                               nofetch;
    logic [SLOT_W-1:0]                  slot;
    logic [PLANE_W-1:0]                 plane;
    logic [FP_REC_W-1:0]                rec;
  } token_t;

  // Item class
  // Only the format and upsampler controls are read
  /* verilator lint_off UNUSEDSIGNAL */
  afl_slot_cfg_t slot_cfg;
  afl_cups_fmt_t fmt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic compute;
  logic bypass;

  assign slot_cfg = cfg.cfg.slot[in.slot];
  assign fmt = cups_format(slot_cfg.fmt.pixel_format);
  assign compute = fmt.yuv && !in.nofetch;
  assign bypass = !fmt.yuv;

  // Steps of three rows
  logic [StepW-1:0] step_q;
  logic [CUPS_ROWS-1:0][3:0] step_row;
  logic last_step;
  token_t issue;
  token_t done;
  logic [Latency:0] token_valid_q;
  logic engines_busy;
  logic issue_go;
  logic bypass_go;

  always_comb begin
    for (int g = 0; g < CUPS_ROWS; g++) begin
      step_row[g] = 4'(plan.row_first) + 4'(CUPS_ROWS * step_q) + 4'(g);
    end
    last_step = !compute || 4'(plan.row_first) + 4'(CUPS_ROWS * (step_q + 1)) > 4'(plan.row_last);
  end

  assign engines_busy = token_valid_q != '0;

  assign issue_go = enable && in_valid && !bypass;
  assign bypass_go = enable && in_valid && bypass && !engines_busy;
  assign in_ready = enable && (bypass ? !engines_busy : last_step);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (issue_go) begin
      step_q <= last_step ? '0 : step_q + 1'b1;
    end
  end

  always_comb begin
    issue = '0;
    issue.last = last_step;
    for (int g = 0; g < CUPS_ROWS; g++) begin
      issue.row_valid[g] = compute && step_row[g] <= 4'(plan.row_last);
      issue.row[g] = 3'(step_row[g]);
    end
    issue.row_first  = plan.row_first;
    issue.row_last   = plan.row_last;
    issue.unit_range = slot_cfg.ctrl.cups_clamp_mode;
    issue.clamp_8b   = slot_cfg.ctrl.cups_8b_clamp;
    for (int index = 0; index < FP_PIXELS; index++) begin
      issue.luma[index] = in.pixel[index][1][SAMPLE_W-1:0];
    end
    issue.nofetch = in.nofetch;
    issue.slot = in.slot;
    issue.plane = in.plane;
    issue.rec = in.rec;
  end

  // Taps from the kept windows: the span of nine columns from every window
  // row, then each tap's row
  afl_sample_t [1:0][CUPS_ENTRIES-1:0][CUPS_WIN_ROWS-1:0][CUPS_SPAN-1:0] span_all;
  afl_sample_t [CUPS_ROWS-1:0][1:0][CUPS_TAPS-1:0][CUPS_SPAN-1:0] span;
  afl_cups_weights_t [CUPS_ROWS-1:0] vertical;

  always_comb begin
    for (int e = 0; e < CUPS_ENTRIES; e++) begin
      for (int w = 0; w < CUPS_WIN_ROWS; w++) begin
        for (int i = 0; i < CUPS_SPAN; i++) begin
          logic [CUPS_WIN_COL_W:0] column;
          column = (CUPS_WIN_COL_W + 1)'(plan.base) + (CUPS_WIN_COL_W + 1)'(i);
          if (column > (CUPS_WIN_COL_W + 1)'(plan.last_col)) begin
            column = (CUPS_WIN_COL_W + 1)'(plan.last_col);
          end
          span_all[0][e][w][i] = u[e][w][CUPS_WIN_COL_W'(column)];
          span_all[1][e][w][i] = v[e][w][CUPS_WIN_COL_W'(column)];
        end
      end
    end
    for (int g = 0; g < CUPS_ROWS; g++) begin
      afl_cups_row_t row;
      row = plan.row[step_row[g]<4'(FP_ROWS)?3'(step_row[g]) : 3'(FP_ROWS-1)];
      vertical[g] = row.weight;
      for (int k = 0; k < CUPS_TAPS; k++) begin
        logic entry;
        logic [2:0] window_row;
        if (row.vrow[k] < CUPS_VROW_W'(CUPS_WIN_ROWS)) begin
          entry = plan.top;
          window_row = 3'(row.vrow[k]);
        end else begin
          entry = plan.bottom;
          window_row = 3'(row.vrow[k] - CUPS_VROW_W'(CUPS_WIN_ROWS));
        end
        for (int comp = 0; comp < 2; comp++) begin
          span[g][comp][k] = '0;
          for (int w = 0; w < CUPS_WIN_ROWS; w++) begin
            if (window_row == 3'(w)) span[g][comp][k] = span_all[comp][entry][w];
          end
        end
      end
    end
  end

  afl_sample_t [CUPS_ROWS-1:0][1:0][CUPS_TAPS-1:0][CUPS_SPAN-1:0] span_q;
  afl_cups_weights_t [CUPS_ROWS-1:0] vertical_q;
  afl_cups_col_t [FP_COLS-1:0] col_q;
  logic unit_q;

  always_ff @(posedge clk) begin
    if (issue_go) begin
      span_q <= span;
      vertical_q <= vertical;
      col_q <= plan.col;
      unit_q <= slot_cfg.ctrl.cups_clamp_mode;
    end
  end

  // Items beside the engines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_valid_q <= '0;
    end else if (enable) begin
      token_valid_q <= {token_valid_q[Latency-1:0], issue_go};
    end
  end

  afl_delay #(
      .WIDTH($bits(token_t)),
      .DEPTH(Latency + 1)
  ) u_token (
      .clk     (clk),
      .enable  (enable),
      .in_data (issue),
      .out_data(done)
  );

  // Row engines
  afl_comp_t [CUPS_ROWS-1:0][1:0][FP_COLS-1:0] chroma;

  for (genvar g = 0; g < CUPS_ROWS; g++) begin : g_row
    afl_cups_row u_row (
        .clk       (clk),
        .enable    (enable),
        .span      (span_q[g]),
        .vertical  (vertical_q[g]),
        .col       (col_q),
        .unit_range(unit_q),
        .chroma    (chroma[g])
    );
  end

  // Rows of the footprint, kept until its last step is in
  logic done_valid;
  afl_comp_t [FP_ROWS-1:0][1:0][FP_COLS-1:0] rows_q;
  afl_comp_t [FP_ROWS-1:0][1:0][FP_COLS-1:0] rows;

  assign done_valid = token_valid_q[Latency];

  always_comb begin
    rows = rows_q;
    for (int g = 0; g < CUPS_ROWS; g++) begin
      if (done.row_valid[g]) rows[done.row[g]] = chroma[g];
    end
  end

  always_ff @(posedge clk) begin
    if (enable && done_valid) begin
      rows_q <= rows;
    end
  end

  // Output, with rows outside the clamp box repeating the nearest inside
  afl_fp_comp_t assembled;

  always_comb begin
    assembled = '0;
    assembled.nofetch = done.nofetch;
    assembled.slot = done.slot;
    assembled.plane = done.plane;
    assembled.rec = done.rec;
    for (int r = 0; r < FP_ROWS && !done.nofetch; r++) begin
      logic [2:0] source;
      source = held_index(3'(r), done.row_first, done.row_last);
      for (int c = 0; c < FP_COLS; c++) begin
        afl_comp_t luma;
        afl_comp_t cb;
        afl_comp_t cr;
        luma = SRC_COMP_W'(done.luma[FP_COLS*r+c]);
        cb   = '0;
        cr   = '0;
        for (int row = 0; row < FP_ROWS; row++) begin
          if (source == 3'(row)) begin
            cb = rows[row][0][c];
            cr = rows[row][1][c];
          end
        end
        if (done.clamp_8b) begin
          luma = round_8b(luma, done.unit_range);
          cb   = round_8b(cb, done.unit_range);
          cr   = round_8b(cr, done.unit_range);
        end
        assembled.pixel[FP_COLS*r+c][0] = cr;
        assembled.pixel[FP_COLS*r+c][1] = luma;
        assembled.pixel[FP_COLS*r+c][2] = cb;
        assembled.pixel[FP_COLS*r+c][3] = Opaque;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (enable) begin
      out_valid <= (done_valid && done.last) || bypass_go;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      out <= bypass_go ? in : assembled;
    end
  end

endmodule
