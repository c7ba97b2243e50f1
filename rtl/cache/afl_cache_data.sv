// Data stage of the surface cache.
// The oldest request is read once every line it needs is valid: its up to
// fifteen words come from distinct banks in one clock, and the fill buffer
// writes into a bank that this read leaves free. The words are then rotated
// into window rows and the bytes steered to the 8x5 output, registered, in
// request order.
module afl_cache_data
  import afl_pkg::*;
  import afl_cache_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Latency FIFO head
    input  logic                                             head_valid,
    output logic                                             head_ready,
    input  latency_entry_t                                   head,
    input  logic           [ CACHE_SETS-1:0][CACHE_WAYS-1:0] filling,
    // Fill buffer head
    input  logic                                             fill_valid,
    // The line slot of the word is used by the tags, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fill_word_t                                       fill_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             fill_urgent,
    output logic                                             fill_write,
    // References read
    output logic                                             release_valid,
    output line_slot_t     [   FP_LINES-1:0]                 release_lines,
    // Footprints
    output logic                                             out_valid,
    input  logic                                             out_ready,
    output afl_fp_data_t                                     out_data,
    // Bank activity
    output logic           [CACHE_BANKS-1:0]                 bank_read,
    output logic           [CACHE_BANKS-1:0]                 bank_write
);

  // Requests between the read and the output, counted against the read
  // register, three stages and the two entries of the output skid buffer.
  // The read register must move on in the next clock because the RAM output
  // is not held, so a read is issued only while at most four others are in
  // the pipe or one is leaving it.
  localparam int unsigned PipeSlots = 5;
  localparam int unsigned InflightW = $clog2(PipeSlots + 2);

  logic lines_ready;
  logic fill_conflict;
  logic room;
  logic issue;
  logic [InflightW-1:0] inflight_q;
  logic out_fire;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  always_comb begin
    lines_ready = 1'b1;
    for (int l = 0; l < FP_LINES; l++) begin
      if (head.line[l].valid && filling[head.line[l].set][head.line[l].way]) begin
        lines_ready = 1'b0;
      end
    end
  end

  assign fill_conflict = fill_valid && fill_urgent && head.bank[fill_word.bank].valid;
  assign room = inflight_q < InflightW'(PipeSlots)
      || (inflight_q == InflightW'(PipeSlots) && out_fire);
  assign issue = head_valid && lines_ready && room && !fill_conflict;
  assign head_ready = issue;

  always_comb begin
    for (int b = 0; b < CACHE_BANKS; b++) begin
      bank_read[b] = issue && head.bank[b].valid;
    end
  end

  assign fill_write = fill_valid && !bank_read[fill_word.bank];

  always_comb begin
    bank_write = '0;
    bank_write[fill_word.bank] = fill_write;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= '0;
      release_valid <= 1'b0;
    end else begin
      inflight_q <= inflight_q + InflightW'(issue) - InflightW'(out_fire);
      release_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      release_lines <= head.line;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [CACHE_BANKS-1:0][WORD_W-1:0] bank_rdata;

  for (genvar b = 0; b < CACHE_BANKS; b++) begin : g_bank
    afl_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(CACHE_BANK_DEPTH)
    ) u_bank (
        .clk  (clk),
        .req  (bank_read[b] || bank_write[b]),
        .we   (bank_write[b]),
        .addr (bank_write[b] ? fill_word.addr : head.bank[b].addr),
        .wdata(fill_word.data),
        .rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Read, word, row and pixel stages
  // ---------------------------------------------------------------------------
  logic valid_r;
  logic valid_a;
  logic valid_b;
  logic valid_c;
  logic ready_a;
  logic ready_b;
  logic ready_c;
  logic skid_ready;
  steer_t steer_r;
  steer_t steer_a;
  // The last stage needs only the byte steering
  /* verilator lint_off UNUSEDSIGNAL */
  steer_t steer_b;
  /* verilator lint_on UNUSEDSIGNAL */
  fp_meta_t meta_r;
  fp_meta_t meta_a;
  fp_meta_t meta_b;
  afl_fp_data_t data_c;
  logic [CACHE_BANKS-1:0][WORD_W-1:0] words_a;
  logic [FP_ROWS-1:0][ROW_BYTES-1:0][7:0] rows_b;

  assign ready_c = !valid_c || skid_ready;
  assign ready_b = !valid_b || ready_c;
  assign ready_a = !valid_a || ready_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= 1'b0;
      valid_a <= 1'b0;
      valid_b <= 1'b0;
      valid_c <= 1'b0;
    end else begin
      valid_r <= issue;
      if (ready_a) valid_a <= valid_r;
      if (ready_b) valid_b <= valid_a;
      if (ready_c) valid_c <= valid_b;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      steer_r <= head.steer;
      meta_r  <= head.meta;
    end
  end

  // Bank words
  always_ff @(posedge clk) begin
    if (valid_r && ready_a) begin
      words_a <= bank_rdata;
      steer_a <= steer_r;
      meta_a  <= meta_r;
    end
  end

  // Window rows
  always_ff @(posedge clk) begin
    if (ready_b) begin
      for (int r = 0; r < FP_ROWS; r++) begin
        for (int k = 0; k < FP_WORD_COLS; k++) begin
          logic [BANK_W-1:0] bank;
          bank = steer_a.bank0 + BANK_W'(k) + BANK_W'(steer_a.row[r]) + BANK_W'(steer_a.row[r])
              + BANK_W'(steer_a.row[r]);
          rows_b[r][k*WORD_BYTES+:WORD_BYTES] <= words_a[bank];
        end
      end
      steer_b <= steer_a;
      meta_b  <= meta_a;
    end
  end

  // Pixels
  always_ff @(posedge clk) begin
    if (ready_c) begin
      for (int r = 0; r < FP_ROWS; r++) begin
        for (int c = 0; c < FP_COLS; c++) begin
          for (int j = 0; j < FP_PIXEL_BYTES; j++) begin
            logic [COL_OFFSET_W-1:0] position;
            logic [7:0] value;
            position = steer_b.col_offset[c] + COL_OFFSET_W'(j);
            value = '0;
            for (int p = 0; p < ROW_BYTES; p++) begin
              if (position == COL_OFFSET_W'(p) && j < (1 << steer_b.bpp)) value = rows_b[r][p];
            end
            data_c.data[8*(FP_PIXEL_BYTES*(FP_COLS*r+c)+j)+:8] <= value;
          end
        end
      end
      data_c.cups <= meta_b.cups;
      data_c.nofetch <= meta_b.nofetch;
      data_c.slot <= meta_b.slot;
      data_c.plane <= meta_b.plane;
      data_c.rec <= meta_b.rec;
    end
  end

  afl_skid #(
      .WIDTH($bits(afl_fp_data_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_c),
      .in_ready (skid_ready),
      .in_data  (data_c),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  assign out_fire = out_valid && out_ready;

endmodule
