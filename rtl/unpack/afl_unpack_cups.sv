// Unpack and chroma upsampler. Footprints from the surface cache are unpacked
// to components, YUV luma footprints get their chroma from the kept chroma
// windows, and everything leaves through a skid buffer in arrival order.
// Chroma window reads only fill a kept window and leave no item behind.
module afl_unpack_cups
  import afl_pkg::*;
  import afl_cups_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          afl_cfg_if.unit      cfg,
          afl_stream_if.sink   fp_in,
          afl_stream_if.source comp_out,
          afl_status_if.unpack status,

    // UNPACK warnings of the strip path, raised by the resampler
    input afl_pkg::afl_fp16_warn_t strip_warn
);

  // Stream ends, also seen by the bound checker
  logic fp_in_valid;
  logic fp_in_ready;
  afl_fp_data_t fp_in_data;
  logic comp_out_valid;
  logic comp_out_ready;
  afl_fp_comp_t comp_out_data;

  assign fp_in_valid = fp_in.valid;
  assign fp_in_data = fp_in.data;
  assign fp_in.ready = fp_in_ready;
  assign comp_out.valid = comp_out_valid;
  assign comp_out.data = comp_out_data;
  assign comp_out_ready = comp_out.ready;

  // Footprint input. The slot's upsampler fields are picked here and ride
  // through the skid buffer, which keeps the slot select out of the plan's
  // path.
  logic skid_valid;
  logic skid_ready;
  afl_fp_data_t skid_data;
  afl_cups_slot_t skid_slot;

  afl_skid #(
      .WIDTH($bits(afl_cups_slot_t) + $bits(afl_fp_data_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fp_in_valid),
      .in_ready (fp_in_ready),
      .in_data  ({cups_slot(cfg.cfg.slot[fp_in_data.slot]), fp_in_data}),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data ({skid_slot, skid_data})
  );

  // Plan front. The taps of every column and row are registered here, one
  // clock ahead of the plan, because the taps and the clamps to the chroma
  // box did not fit one clock together. Window reads pass through in order,
  // so the box a plan reads is still the one of the last window read ahead.
  afl_cups_axis_t [FP_COLS-1:0] col_axis;
  afl_cups_axis_t [FP_ROWS-1:0] row_axis;
  afl_cups_pos_t base_raw;

  afl_cups_axes u_axes (
      .slot    (skid_slot),
      .side    (skid_data.cups),
      .col_axis(col_axis),
      .row_axis(row_axis),
      .base    (base_raw)
  );

  logic data_valid_q;
  afl_fp_data_t data_q;
  afl_cups_slot_t slot_q;
  afl_cups_axis_t [FP_COLS-1:0] col_axis_q;
  afl_cups_axis_t [FP_ROWS-1:0] row_axis_q;
  afl_cups_pos_t base_raw_q;
  logic data_valid;
  logic data_ready;
  afl_fp_data_t data;
  afl_cups_slot_t slot_fields;
  logic window_read;

  assign skid_ready = !data_valid_q || data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else if (skid_ready) begin
      data_valid_q <= skid_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_ready && skid_valid) begin
      data_q     <= skid_data;
      slot_q     <= skid_slot;
      col_axis_q <= col_axis;
      row_axis_q <= row_axis;
      base_raw_q <= base_raw;
    end
  end

  assign data_valid  = data_valid_q;
  assign data        = data_q;
  assign slot_fields = slot_q;

  assign window_read = data.plane != '0;

  // Kept chroma windows
  afl_sample_t [CUPS_ENTRIES-1:0][CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] window_u;
  afl_sample_t [CUPS_ENTRIES-1:0][CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] window_v;
  afl_cups_win_t [CUPS_ENTRIES-1:0] window_bounds;

  logic window_room;
  logic unpack_enable;

  afl_cups_window u_window (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot_fields),
      .accept(data_valid && window_read),
      .room  (window_room),
      .commit(unpack_enable),
      .in    (data),
      .u     (window_u),
      .v     (window_v),
      .bounds(window_bounds)
  );

  // Unpack and upsampler plan
  logic unpacked_valid;
  afl_fp_comp_t unpacked;
  afl_cups_plan_t plan;
  afl_cups_plan_t plan_q;
  afl_fp16_warn_t footprint_warn;

  // A window read waits only for the holding register, and its samples are
  // written once the footprint ahead of it has left the unpack register.
  assign data_ready = window_read ? window_room : unpack_enable;

  afl_unpack_fmt u_fmt (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .enable   (unpack_enable),
      .in_valid (data_valid && !window_read),
      .in       (data),
      .out_valid(unpacked_valid),
      .out      (unpacked),
      .warn     (footprint_warn)
  );

  assign status.warn_unpack = footprint_warn | strip_warn;

  afl_cups_plan u_plan (
      .slot    (slot_fields),
      .side    (data.cups),
      .col_axis(col_axis_q),
      .row_axis(row_axis_q),
      .base_raw(base_raw_q),
      .bounds  (window_bounds),
      .plan    (plan)
  );

  always_ff @(posedge clk) begin
    if (unpack_enable) begin
      plan_q <= plan;
    end
  end

  // Chroma upsampler
  logic comp_valid;
  afl_fp_comp_t comp;
  logic comp_ready;
  logic cups_enable;
  logic cups_ready;

  assign cups_enable   = !comp_valid || comp_ready;
  assign unpack_enable = !unpacked_valid || cups_ready;

  afl_cups u_cups (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .enable   (cups_enable),
      .in_valid (unpacked_valid),
      .in_ready (cups_ready),
      .in       (unpacked),
      .plan     (plan_q),
      .u        (window_u),
      .v        (window_v),
      .out_valid(comp_valid),
      .out      (comp)
  );

  // Component output
  afl_skid #(
      .WIDTH($bits(afl_fp_comp_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (comp_valid),
      .in_ready (comp_ready),
      .in_data  (comp),
      .out_valid(comp_out_valid),
      .out_ready(comp_out_ready),
      .out_data (comp_out_data)
  );

endmodule
