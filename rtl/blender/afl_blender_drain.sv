// Drain of one finished tile accumulator in output order
//
// The tile box is walked as row quads in raster order, or as column quads in
// column-major order when the output is transposed. Reads are issued only
// while the output FIFO has room for every read in flight, so the pipeline
// never stalls. Uncovered pixels drain as background, and the alpha-fill mode
// picks the drained alpha.
module afl_blender_drain (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Tile to drain
    input  logic                                         start,
    input  logic                                         start_buffer,
    input  afl_pkg::afl_coord_t                          tile_x,
    input  afl_pkg::afl_coord_t                          tile_y,
    input  afl_pkg::afl_box_t                            tile_box,
    input  logic                                         job_last,
    output logic                                         busy,
    output logic                                         done,
    // Settings of the job
    input  logic                                         column,
    input  afl_pkg::afl_alpha_fill_e                     fill_mode,
    input  afl_pkg::afl_drain_pixel_t                    background,
    // Accumulator read
    output logic                                         rd_en,
    output logic                                         rd_buffer,
    output logic                                         rd_column,
    output afl_blender_pkg::local_x_t                    rd_x,
    output afl_blender_pkg::local_y_t                    rd_y,
    input  afl_pkg::afl_drain_pixel_t [afl_pkg::PPC-1:0] rd_word,
    input  logic                      [afl_pkg::PPC-1:0] rd_covered,
    // Output
    output logic                                         out_valid,
    input  logic                                         out_ready,
    output afl_pkg::afl_drain_t                          out_data
);
  import afl_pkg::*;
  import afl_blender_pkg::*;
  import afl_fp16_pkg::FP16_ONE;

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned CountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned ReadStages = 2;
  localparam int unsigned SpanWidth = TILE_X_BITS + 1;  // 0 to 64
  localparam int unsigned Alpha = 3;

  typedef logic [SpanWidth-1:0] span_t;

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_LOAD,
    DRAIN_FIRST,
    DRAIN_RUN
  } drain_state_e;

  drain_state_e state_q;
  logic buffer_q;
  logic column_q;
  logic job_last_q;
  afl_coord_t tile_x_q;
  afl_coord_t tile_y_q;
  afl_box_t box_q;
  span_t x0_q;
  span_t x1_q;
  span_t y0_q;
  span_t y1_q;
  span_t x_q;
  span_t y_q;
  span_t x_first;
  span_t y_first;
  logic row_end;
  logic column_end;
  logic last_quad;
  logic issue;
  logic [PPC-1:0] lanes;

  // Output FIFO credits
  logic [CountWidth-1:0] fifo_count;
  logic [ReadStages:1] stage_valid_q;
  logic room;

  assign room = 32'(fifo_count) + 32'(stage_valid_q[1]) + 32'(stage_valid_q[2]) < FifoDepth;
  assign issue = state_q == DRAIN_RUN && room;

  // Walk
  assign x_first = column_q ? x0_q : x0_q & ~span_t'(PPC - 1);
  assign y_first = column_q ? y0_q & ~span_t'(PPC - 1) : y0_q;
  assign row_end = column_q ? y_q + span_t'(PPC) >= y1_q : x_q + span_t'(PPC) >= x1_q;
  assign column_end = column_q ? x_q + span_t'(1) >= x1_q : y_q + span_t'(1) >= y1_q;
  assign last_quad = row_end && column_end;

  always_comb begin
    for (int i = 0; i < PPC; i++) begin
      if (column_q) begin
        lanes[i] = y_q + span_t'(i) >= y0_q && y_q + span_t'(i) < y1_q;
      end else begin
        lanes[i] = x_q + span_t'(i) >= x0_q && x_q + span_t'(i) < x1_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= DRAIN_IDLE;
    end else begin
      case (state_q)
        DRAIN_IDLE: begin
          if (start) begin
            state_q <= DRAIN_LOAD;
          end
        end
        DRAIN_LOAD:  state_q <= DRAIN_FIRST;
        DRAIN_FIRST: state_q <= DRAIN_RUN;
        default: begin
          if (issue && last_quad) begin
            state_q <= DRAIN_IDLE;
          end
        end
      endcase
    end
  end

  // Box in tile coordinates
  always_ff @(posedge clk) begin
    if (state_q == DRAIN_IDLE && start) begin
      buffer_q <= start_buffer;
      column_q <= column;
      job_last_q <= job_last;
      tile_x_q <= tile_x;
      tile_y_q <= tile_y;
      box_q <= tile_box;
    end
    if (state_q == DRAIN_LOAD) begin
      x0_q <= span_t'(box_q.x0 - tile_x_q);
      x1_q <= span_t'(box_q.x1 - tile_x_q);
      y0_q <= span_t'(box_q.y0 - tile_y_q);
      y1_q <= span_t'(box_q.y1 - tile_y_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == DRAIN_FIRST) begin
      x_q <= x_first;
      y_q <= y_first;
    end else if (issue) begin
      if (column_q) begin
        if (row_end) begin
          y_q <= y_first;
          x_q <= x_q + span_t'(1);
        end else begin
          y_q <= y_q + span_t'(PPC);
        end
      end else begin
        if (row_end) begin
          x_q <= x_first;
          y_q <= y_q + span_t'(1);
        end else begin
          x_q <= x_q + span_t'(PPC);
        end
      end
    end
  end

  assign busy = state_q != DRAIN_IDLE;
  assign done = issue && last_quad;

  assign rd_en = issue;
  assign rd_buffer = buffer_q;
  assign rd_column = column_q;
  assign rd_x = local_x_t'(x_q);
  assign rd_y = local_y_t'(y_q);

  // Position of the quad, alongside the read
  afl_drain_pos_t pos;
  afl_drain_pos_t pos_q[1:ReadStages];

  always_comb begin
    pos = '0;
    pos.x = tile_x_q + afl_coord_t'(x_q);
    pos.y = tile_y_q + afl_coord_t'(y_q);
    pos.column = column_q;
    pos.lanes = lanes;
    pos.tile_end = last_quad;
    pos.job_last = last_quad && job_last_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[ReadStages-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    pos_q[1] <= pos;
    pos_q[2] <= pos_q[1];
  end

  // Background and alpha fill
  afl_drain_t drained;

  always_comb begin
    drained.pos = pos_q[ReadStages];
    for (int i = 0; i < PPC; i++) begin
      drained.pixel[i] = rd_covered[i] ? rd_word[i] : background;
      case (fill_mode)
        ALPHA_FILL_OPAQUE: drained.pixel[i].color[Alpha] = FP16_ONE;
        ALPHA_FILL_BACKGROUND: drained.pixel[i].color[Alpha] = background.color[Alpha];
        ALPHA_FILL_SOURCE_ALPHA: drained.pixel[i].color[Alpha] = drained.pixel[i].fill_alpha;
        default: ;
      endcase
    end
  end

  // Output FIFO and registered output
  logic fifo_out_valid;
  logic fifo_out_ready;
  afl_drain_t fifo_out_data;
  logic unused_fifo_in_ready;

  afl_fifo #(
      .WIDTH($bits(afl_drain_t)),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_q[ReadStages]),
      .in_ready (unused_fifo_in_ready),
      .in_data  (drained),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  afl_skid #(
      .WIDTH($bits(afl_drain_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_out_valid),
      .in_ready (fifo_out_ready),
      .in_data  (fifo_out_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

endmodule
