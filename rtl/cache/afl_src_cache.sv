// Surface cache.
// Footprint requests are turned into line lookups, looked up and allocated
// in the tag stage, and wait in a latency FIFO while their line fills are in
// flight. The data stage then reads each request, in order, from sixteen
// single-port banks and returns its 8x5 window of pixels.
module afl_src_cache
  import afl_pkg::*;
  import afl_cache_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          afl_cfg_if.unit      cfg,
          afl_stream_if.sink   fp_req_in,
          afl_stream_if.source fp_data_out,
          afl_fill_if.cache    fill
);

  // Way assignment
  logic [SHAPES-1:0][CACHE_WAYS-1:0] shape_ways;
  logic ways_ready;

  afl_cache_ways u_ways (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .shape_ways(shape_ways),
      .ready     (ways_ready)
  );

  // Request input
  logic req_valid;
  logic req_ready;
  afl_fp_req_t req;
  logic addr_ready;

  afl_skid #(
      .WIDTH($bits(afl_fp_req_t))
  ) u_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fp_req_in.valid),
      .in_ready (fp_req_in.ready),
      .in_data  (fp_req_in.data),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req)
  );

  assign req_ready = addr_ready && ways_ready;

  // Line lookups
  logic lookup_valid;
  logic lookup_ready;
  lookup_t lookup;

  afl_cache_addr u_addr (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .in_valid  (req_valid && ways_ready),
      .in_ready  (addr_ready),
      .in_req    (req),
      .out_valid (lookup_valid),
      .out_ready (lookup_ready),
      .out_lookup(lookup)
  );

  // Tags
  logic resolved_valid;
  logic resolved_ready;
  resolved_t resolved;
  logic alloc_valid;
  logic alloc_ready;
  fill_alloc_t alloc;
  logic done_valid;
  logic [SET_W-1:0] done_set;
  logic [WAY_W-1:0] done_way;
  logic release_valid;
  line_slot_t [FP_LINES-1:0] release_lines;
  logic [CACHE_SETS-1:0][CACHE_WAYS-1:0] filling;
  // Observed by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CACHE_SETS-1:0][CACHE_WAYS-1:0] referenced;
  logic [$clog2(LATENCY_DEPTH+1)-1:0] latency_count;
  logic fill_overflow;
  logic [CACHE_BANKS-1:0] bank_read;
  logic [CACHE_BANKS-1:0] bank_write;
  /* verilator lint_on UNUSEDSIGNAL */

  afl_cache_tags u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_start    (cfg.job_start),
      .shape_ways   (shape_ways),
      .in_valid     (lookup_valid),
      .in_ready     (lookup_ready),
      .in_lookup    (lookup),
      .out_valid    (resolved_valid),
      .out_ready    (resolved_ready),
      .out_resolved (resolved),
      .alloc_valid  (alloc_valid),
      .alloc_ready  (alloc_ready),
      .alloc        (alloc),
      .done_valid   (done_valid),
      .done_set     (done_set),
      .done_way     (done_way),
      .release_valid(release_valid),
      .release_lines(release_lines),
      .filling      (filling),
      .referenced   (referenced)
  );

  // Fill requests
  afl_cache_fill_req u_fill_req (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc      (alloc),
      .req_valid  (fill.req_valid),
      .req_ready  (fill.req_ready),
      .req        (fill.req)
  );

  // Latency FIFO
  logic head_valid;
  logic head_ready;
  latency_entry_t head;

  afl_cache_latency_fifo u_latency (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (resolved_valid),
      .in_ready   (resolved_ready),
      .in_resolved(resolved),
      .out_valid  (head_valid),
      .out_ready  (head_ready),
      .out_entry  (head),
      .count      (latency_count)
  );

  // Fill buffer
  logic fill_valid;
  fill_word_t fill_word;
  logic fill_write;
  logic fill_urgent;

  logic [CACHE_BANKS-1:0] read_banks;

  always_comb begin
    for (int b = 0; b < CACHE_BANKS; b++) begin
      read_banks[b] = head_valid && head.bank[b].valid;
    end
  end

  afl_cache_fill_buf u_fill_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .shape_ways(shape_ways),
      .beat_valid(fill.data_valid),
      .beat      (fill.data),
      .read_banks(read_banks),
      .head_valid(fill_valid),
      .head      (fill_word),
      .head_write(fill_write),
      .urgent    (fill_urgent),
      .overflow  (fill_overflow),
      .done_valid(done_valid),
      .done_set  (done_set),
      .done_way  (done_way)
  );

  // Data stage

  afl_cache_data u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_valid   (head_valid),
      .head_ready   (head_ready),
      .head         (head),
      .filling      (filling),
      .fill_valid   (fill_valid),
      .fill_word    (fill_word),
      .fill_urgent  (fill_urgent),
      .fill_write   (fill_write),
      .release_valid(release_valid),
      .release_lines(release_lines),
      .out_valid    (fp_data_out.valid),
      .out_ready    (fp_data_out.ready),
      .out_data     (fp_data_out.data),
      .bank_read    (bank_read),
      .bank_write   (bank_write)
  );

endmodule
