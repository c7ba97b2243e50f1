// Table loader
//
// Walks the job's table list (per slot EOTF, tone and scaler tables, then the
// job's OETF, FITP and BITP curves), asks the reader to fetch every enabled
// table, and writes the returned beats on the table bus one 8-byte word per
// cycle. A curve is four header words followed by its entries. An abort or a
// read error cancels the load: no further read is asked for, and the beats
// still to come are drained without being written.
module afl_fe_table_loader
  import afl_pkg::*;
  import afl_fe_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Only the table enables and addresses are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_desc_t                               desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    start,
    input  logic                                    cancel,
    output logic                                    busy,
    // Reader
    output logic                                    cmd_valid,
    input  logic                                    cmd_ready,
    output afl_fe_fetch_t                           cmd,
    input  logic                                    reader_idle,
    input  logic                                    push_valid,
    input  logic                [       AXI_DW-1:0] push_data,
    input  afl_table_e                              push_table,
    input  logic                [       SLOT_W-1:0] push_slot,
    input  logic                [TABLE_INDEX_W-1:0] push_word,
    output logic                                    pop,
    // Table bus
           afl_tbl_wr_if.loader                     tbl
);

  localparam int unsigned Entries = DESC_SLOTS * 3 + 3;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned TableIdW = $bits(afl_table_e);
  localparam int unsigned BeatW = AXI_DW + TableIdW + SLOT_W + TABLE_INDEX_W;
  localparam logic [FETCH_BYTES_W-1:0] WordRound = FETCH_BYTES_W'(WORD_BYTES - 1);
  localparam int unsigned WordSelW = TABLE_WORDS_PER_BEAT > 1 ? $clog2(TABLE_WORDS_PER_BEAT) : 1;

  typedef struct packed {
    logic [AXI_DW-1:0]        data;
    afl_table_e               table_id;
    logic [SLOT_W-1:0]        slot;
    logic [TABLE_INDEX_W-1:0] word;
  } beat_t;

  // Walk
  logic [(1<<EntryW)-1:0] enable_q;
  logic [Entries-1:0] enable;
  logic fitp_any;
  logic bitp_any;
  logic walking_q;
  logic [EntryW-1:0] entry_q;
  logic [SLOT_W-1:0] entry_slot;
  afl_table_e entry_table;
  logic [ADDR_W-1:0] entry_addr;
  logic [FETCH_BYTES_W-1:0] entry_bytes;
  logic cmd_valid_q;
  afl_fe_fetch_t cmd_q;
  logic last_entry;

  // Beats
  // Space is reserved before each table read, so the FIFO always has room.
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_in_ready;
  logic [TABLE_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fifo_out_valid;
  logic fifo_out_ready;
  beat_t fifo_in;
  beat_t fifo_out;
  logic beat_valid_q;
  beat_t beat_q;
  logic [WordSelW-1:0] word_sel_q;
  logic [TABLE_INDEX_W-1:0] word;
  logic [TABLE_INDEX_W:0] word_limit;
  logic curve;
  logic busy_q;

  // Table enables
  always_comb begin
    enable   = '0;
    fitp_any = 1'b0;
    bitp_any = 1'b0;
    for (int unsigned s = 0; s < DESC_SLOTS; s++) begin
      if (s < NUM_SLOTS && desc.slot[s].ctrl.enable) begin
        enable[3*s] = desc.slot[s].ctrl.eotf_en;
        enable[3*s+1] = desc.slot[s].ctrl.tone_map_en;
        enable[3*s+2] = desc.slot[s].ctrl.geo_mode == GEO_SCALE &&
            (desc.slot[s].sclr.length_x != FILTER_1TAP || desc.slot[s].sclr.length_y != FILTER_1TAP);
        fitp_any = fitp_any || desc.slot[s].ctrl.fitp_lut_en;
        bitp_any = bitp_any || desc.slot[s].ctrl.bitp_lut_en;
      end
    end
    enable[3*DESC_SLOTS]   = desc.out.ctrl.oetf_en;
    enable[3*DESC_SLOTS+1] = fitp_any;
    enable[3*DESC_SLOTS+2] = bitp_any;
  end

  always_ff @(posedge clk) begin
    enable_q <= (1 << EntryW)'(enable);
  end

  // Entry decode
  always_comb begin
    entry_slot  = '0;
    entry_table = TABLE_EOTF;
    entry_addr  = '0;
    entry_bytes = FETCH_BYTES_W'(SHORT_CURVE_WORDS * 8);
    for (int unsigned s = 0; s < DESC_SLOTS; s++) begin
      if (entry_q == EntryW'(3 * s)) begin
        entry_slot = SLOT_W'(s);
        entry_addr = ADDR_W'(desc.slot[s].eotf_curve_addr);
      end
      if (entry_q == EntryW'(3 * s + 1)) begin
        entry_slot  = SLOT_W'(s);
        entry_table = TABLE_TONE;
        entry_addr  = ADDR_W'(desc.slot[s].tone_curve_addr);
        entry_bytes = FETCH_BYTES_W'(LONG_CURVE_WORDS * 8);
      end
      if (entry_q == EntryW'(3 * s + 2)) begin
        entry_slot  = SLOT_W'(s);
        entry_table = TABLE_SCALER;
        entry_addr  = ADDR_W'(desc.slot[s].scaler_coeff_addr);
        entry_bytes = FETCH_BYTES_W'(SCALER_WORDS * 8);
      end
    end
    if (entry_q == EntryW'(3 * DESC_SLOTS)) begin
      entry_table = TABLE_OETF;
      entry_addr  = ADDR_W'(desc.out.oetf_curve_addr);
    end
    if (entry_q == EntryW'(3 * DESC_SLOTS + 1)) begin
      entry_table = TABLE_FITP;
      entry_addr  = ADDR_W'(desc.out.fitp_curve_addr);
    end
    if (entry_q == EntryW'(3 * DESC_SLOTS + 2)) begin
      entry_table = TABLE_BITP;
      entry_addr  = ADDR_W'(desc.out.bitp_curve_addr);
    end
  end

  // Reads cover whole 32-byte words, so a curve's last read runs past its end.
  assign last_entry = entry_q == EntryW'(Entries - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q   <= 1'b0;
      entry_q     <= '0;
      cmd_valid_q <= 1'b0;
    end else if (start) begin
      walking_q   <= 1'b1;
      entry_q     <= '0;
      cmd_valid_q <= 1'b0;
    end else if (cancel) begin
      walking_q   <= 1'b0;
      cmd_valid_q <= 1'b0;
    end else if (cmd_valid_q) begin
      if (cmd_ready) begin
        cmd_valid_q <= 1'b0;
        walking_q   <= !last_entry;
        entry_q     <= entry_q + 1'b1;
      end
    end else if (walking_q) begin
      if (enable_q[entry_q]) begin
        cmd_valid_q <= 1'b1;
      end else begin
        walking_q <= !last_entry;
        entry_q   <= entry_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walking_q && !cmd_valid_q) begin
      cmd_q.addr     <= entry_addr;
      cmd_q.bytes    <= (entry_bytes + WordRound) & ~WordRound;
      cmd_q.kind     <= FETCH_TABLE;
      cmd_q.table_id <= entry_table;
      cmd_q.slot     <= entry_slot;
    end
  end

  assign cmd_valid = cmd_valid_q;
  assign cmd = cmd_q;

  // Beat FIFO
  assign fifo_in = '{data: push_data, table_id: push_table, slot: push_slot, word: push_word};

  afl_fifo #(
      .WIDTH(BeatW),
      .DEPTH(TABLE_FIFO_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // Beat to words
  assign fifo_out_ready = !beat_valid_q || (word_sel_q == WordSelW'(TABLE_WORDS_PER_BEAT - 1));
  assign pop = fifo_out_valid && fifo_out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      word_sel_q   <= '0;
    end else if (pop) begin
      beat_valid_q <= 1'b1;
      word_sel_q   <= '0;
    end else if (beat_valid_q) begin
      beat_valid_q <= word_sel_q != WordSelW'(TABLE_WORDS_PER_BEAT - 1);
      word_sel_q   <= word_sel_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      beat_q <= fifo_out;
    end
  end

  assign word  = beat_q.word + TABLE_INDEX_W'(word_sel_q);
  assign curve = beat_q.table_id != TABLE_SCALER;

  always_comb begin
    case (beat_q.table_id)
      TABLE_TONE: word_limit = (TABLE_INDEX_W + 1)'(LONG_CURVE_WORDS);
      TABLE_SCALER: word_limit = (TABLE_INDEX_W + 1)'(SCALER_WORDS);
      TABLE_EOTF, TABLE_OETF, TABLE_FITP, TABLE_BITP:
      word_limit = (TABLE_INDEX_W + 1)'(SHORT_CURVE_WORDS);
      default: word_limit = (TABLE_INDEX_W + 1)'(SHORT_CURVE_WORDS);
    endcase
  end

  // Cancelled loads write nothing more until the next start
  logic dropping_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropping_q <= 1'b0;
    end else if (start) begin
      dropping_q <= 1'b0;
    end else if (cancel) begin
      dropping_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl.valid <= 1'b0;
    end else begin
      tbl.valid <= beat_valid_q && {1'b0, word} < word_limit && !dropping_q && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    tbl.table_id <= beat_q.table_id;
    tbl.slot <= beat_q.slot;
    tbl.header <= curve && word < TABLE_INDEX_W'(CURVE_HEADER_WORDS);
    tbl.index    <= curve && word >= TABLE_INDEX_W'(CURVE_HEADER_WORDS) ?
        word - TABLE_INDEX_W'(CURVE_HEADER_WORDS) : word;
    for (int unsigned k = 0; k < TABLE_WORDS_PER_BEAT; k++) begin
      if (word_sel_q == WordSelW'(k)) begin
        tbl.data <= beat_q.data[TABLE_DATA_W*k+:TABLE_DATA_W];
      end
    end
  end

  // Busy until every table word is on the bus. The FIFO's count, not its
  // output valid, says it is empty, because a RAM-backed FIFO shows a pushed
  // beat at its output only a few cycles later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q <= 1'b1;
    end else if (!walking_q && !cmd_valid_q && reader_idle && fifo_count == '0 && !beat_valid_q &&
                 !push_valid) begin
      busy_q <= 1'b0;
    end
  end

  assign busy = busy_q;

endmodule
