// Tile scheduler
//
// Tiles from the walk are clipped against every slot's destination rectangle
// in one stage and culled against the empty box and the slot's clear
// rectangles in the next. The issue stage then sends one pass per surviving
// slot in slot order, one per cycle, or a single background pass for a tile
// with none. Passes in flight are limited by credits that the blender returns.
module afl_tile_sched
  import afl_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          afl_cfg_if.unit      cfg,
          afl_status_if.sched  status,
          afl_stream_if.source pass_out
);

  localparam int unsigned CreditW = $clog2(PASS_CREDITS + 1);
  localparam int unsigned SlotIndexW = $clog2(NUM_SLOTS);

  typedef struct packed {
    afl_coord_t x;
    afl_coord_t y;
    afl_box_t   box;
    logic       last;
  } tile_t;

  // Walk
  logic walk_valid;
  logic walk_ready;
  tile_t walk_tile;

  // Clip and cull
  logic clip_valid_q;
  logic clip_ready;
  tile_t clip_tile_q;
  logic [NUM_SLOTS-1:0] clip_enable_q;
  afl_box_t [NUM_SLOTS-1:0] clip_box_q;
  logic cull_valid_q;
  logic cull_ready;
  tile_t cull_tile_q;
  logic [NUM_SLOTS-1:0] cull_pass_q;
  afl_box_t [NUM_SLOTS-1:0] cull_box_q;

  // Issue
  logic issue_valid_q;
  tile_t issue_tile_q;
  logic [NUM_SLOTS-1:0] issue_pass_q;
  afl_box_t [NUM_SLOTS-1:0] issue_box_q;
  logic issue_started_q;
  logic [SlotIndexW-1:0] issue_slot;
  logic [NUM_SLOTS-1:0] issue_rest;
  logic issue_background;
  logic issue_last;
  logic emit;
  logic emit_last;
  afl_pass_t pass;
  logic skid_ready;
  logic [CreditW-1:0] credits_q;
  logic flush;
  logic done_q;
  logic [31:0] tiles_q;

  // Tiles not yet started are dropped on stop.
  assign flush = cfg.job_start || cfg.stop;

  afl_sched_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc      (cfg.cfg),
      .job_start (cfg.job_start),
      .stop      (cfg.stop),
      .tile_valid(walk_valid),
      .tile_ready(walk_ready),
      .tile_x    (walk_tile.x),
      .tile_y    (walk_tile.y),
      .tile_box  (walk_tile.box),
      .tile_last (walk_tile.last)
  );

  // Clip
  assign walk_ready = !clip_valid_q || clip_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_valid_q <= 1'b0;
    end else if (flush) begin
      clip_valid_q <= 1'b0;
    end else if (walk_ready) begin
      clip_valid_q <= walk_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_ready) begin
      clip_tile_q <= walk_tile;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        afl_rect16_t dest;
        dest = cfg.cfg.slot[s].dst_rect;
        clip_enable_q[s] <= cfg.cfg.slot[s].ctrl.enable;
        clip_box_q[s].x0 <= walk_tile.box.x0 > dest.left ? walk_tile.box.x0 : dest.left;
        clip_box_q[s].y0 <= walk_tile.box.y0 > dest.top ? walk_tile.box.y0 : dest.top;
        clip_box_q[s].x1 <= walk_tile.box.x1 < dest.right ? walk_tile.box.x1 : dest.right;
        clip_box_q[s].y1 <= walk_tile.box.y1 < dest.bottom ? walk_tile.box.y1 : dest.bottom;
      end
    end
  end

  // Cull
  assign clip_ready = !cull_valid_q || cull_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cull_valid_q <= 1'b0;
    end else if (flush) begin
      cull_valid_q <= 1'b0;
    end else if (clip_ready) begin
      cull_valid_q <= clip_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (clip_ready) begin
      cull_tile_q <= clip_tile_q;
      cull_box_q  <= clip_box_q;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        logic covered;
        afl_box_t box;
        box = clip_box_q[s];
        covered = 1'b0;
        for (int unsigned i = 0; i < 8; i++) begin
          afl_rect16_t clear;
          clear = cfg.cfg.clear_rect[i];
          if (cfg.cfg.slot[s].clear_rect_mask[i] && box.x0 >= clear.left &&
              box.x1 <= clear.right && box.y0 >= clear.top && box.y1 <= clear.bottom) begin
            covered = 1'b1;
          end
        end
        cull_pass_q[s] <= clip_enable_q[s] && box.x0 < box.x1 && box.y0 < box.y1 && !covered;
      end
    end
  end

  // Issue
  always_comb begin
    issue_slot = '0;
    for (int unsigned k = 0; k < NUM_SLOTS; k++) begin
      if (issue_pass_q[(NUM_SLOTS-1-k)]) begin
        issue_slot = SlotIndexW'((NUM_SLOTS - 1 - k));
      end
    end
    issue_rest = issue_pass_q;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (issue_slot == SlotIndexW'(s)) begin
        issue_rest[s] = 1'b0;
      end
    end
  end

  assign issue_background = issue_pass_q == '0;
  assign issue_last = issue_rest == '0;
  assign emit = issue_valid_q && skid_ready && credits_q != '0;
  assign emit_last = emit && issue_last;
  assign cull_ready = !issue_valid_q || (emit_last && !cfg.stop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_q   <= 1'b0;
      issue_started_q <= 1'b0;
    end else if (cfg.job_start) begin
      issue_valid_q   <= 1'b0;
      issue_started_q <= 1'b0;
    end else if (cfg.stop && !issue_started_q && !emit) begin
      issue_valid_q <= 1'b0;
    end else if (cull_ready) begin
      issue_valid_q   <= cull_valid_q && !cfg.stop;
      issue_started_q <= 1'b0;
    end else if (emit) begin
      issue_valid_q   <= !issue_last;
      issue_started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cull_ready) begin
      issue_tile_q <= cull_tile_q;
      issue_pass_q <= cull_pass_q;
      issue_box_q  <= cull_box_q;
    end else if (emit) begin
      issue_pass_q <= issue_rest;
    end
  end

  always_comb begin
    pass.tile_x = issue_tile_q.x;
    pass.tile_y = issue_tile_q.y;
    pass.tile_box = issue_tile_q.box;
    pass.pass_box = issue_background ? issue_tile_q.box : issue_box_q[issue_slot];
    pass.slot = SLOT_W'(issue_slot);
    pass.background = issue_background;
    pass.first = !issue_started_q;
    pass.last = issue_last;
    pass.job_last = issue_last && (issue_tile_q.last || cfg.stop);
  end

  afl_skid #(
      .WIDTH($bits(afl_pass_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (skid_ready),
      .in_data  (pass),
      .out_valid(pass_out.valid),
      .out_ready(pass_out.ready),
      .out_data (pass_out.data)
  );

  // Credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_q <= CreditW'(PASS_CREDITS);
    end else begin
      credits_q <= credits_q - CreditW'(emit) + CreditW'(status.pass_retired);
    end
  end

  // Progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q  <= 1'b1;
      tiles_q <= '0;
    end else if (cfg.job_start) begin
      done_q  <= 1'b0;
      tiles_q <= '0;
    end else begin
      if (emit && !issue_started_q) begin
        tiles_q <= tiles_q + 1'b1;
      end
      if (emit_last && (issue_tile_q.last || cfg.stop)) begin
        done_q <= 1'b1;
      end else if (cfg.stop && !issue_started_q && !emit) begin
        done_q <= 1'b1;
      end
    end
  end

  assign status.sched_done   = done_q;
  assign status.tiles_issued = tiles_q;

endmodule
