// Descriptor and table reads through the read DMA
//
// A fetch command is cut into bursts of at most 256 bytes that never cross a
// 4 KB boundary, and each burst gets a free tag that remembers where its data
// goes. Responses are routed by tag, so bursts may return in any order.
// Table data lands in the loader's beat FIFO, whose space is reserved before
// a burst is requested because responses cannot be held off. A cancel ends a
// table command at once, and the bursts already requested still return and
// are counted. A descriptor fetch always runs to its end.
module afl_fe_reader
  import afl_pkg::*;
  import afl_fe_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Commands
    input  logic                                       cmd_valid,
    output logic                                       cmd_ready,
    input  afl_fe_fetch_t                              cmd,
    input  logic                                       cancel,
    // Read client
           afl_rd_client_if.client                     rd,
    // Descriptor beats into the pending bank
    output logic                                       desc_wr_valid,
    output logic                   [      CHUNK_W-1:0] desc_wr_chunk,
    output logic                   [       AXI_DW-1:0] desc_wr_data,
    // Table beats into the loader
    output logic                                       tbl_push_valid,
    output logic                   [       AXI_DW-1:0] tbl_push_data,
    output afl_table_e                                 tbl_push_table,
    output logic                   [       SLOT_W-1:0] tbl_push_slot,
    output logic                   [TABLE_INDEX_W-1:0] tbl_push_word,
    input  logic                                       tbl_pop,
    // Status
    input  logic                                       clear_err,
    output logic                                       idle,
    output logic                                       err,
    output logic                   [       SLOT_W-1:0] err_slot,
    output logic                                       err_slot_valid
);

  localparam int unsigned Tags = READ_TAGS;
  localparam int unsigned BeatShift = $clog2(AXI_BYTES);
  localparam int unsigned BeatCountW = $clog2(MAX_BURST_BYTES / AXI_BYTES);
  localparam int unsigned ReserveW = TABLE_COUNT_W;
  localparam logic [FETCH_BYTES_W-1:0] MaxBurst = FETCH_BYTES_W'(MAX_BURST_BYTES);
  localparam logic [FETCH_BYTES_W-1:0] PageBytes = FETCH_BYTES_W'(4096);

  typedef struct packed {
    afl_fe_fetch_e            kind;
    afl_table_e               table_id;
    logic [SLOT_W-1:0]        slot;
    logic [FETCH_BYTES_W-1:0] offset;
  } tag_entry_t;

  // Command state
  logic cmd_active_q;
  afl_fe_fetch_t fetch_q;
  logic [FETCH_BYTES_W-1:0] offset_q;
  logic [FETCH_BYTES_W-1:0] burst_bytes_q;
  logic burst_fresh_q;
  logic [FETCH_BYTES_W-1:0] page_left;
  logic [FETCH_BYTES_W-1:0] burst_bytes;
  logic [8:0] burst_beats;
  logic [ReserveW-1:0] reserved_q;
  logic room;
  logic issue;
  logic cancel_active;
  logic cancel_new;

  // Tags
  logic [Tags-1:0] tag_busy_q;
  logic [RD_TAG_W-1:0] free_tag;
  logic free_found;
  tag_entry_t tag_entry_q[Tags];
  logic [BeatCountW-1:0] beat_q[Tags];

  // Request
  logic req_valid_q;
  logic [ADDR_W-1:0] req_addr_q;
  logic [7:0] req_len_q;
  logic [RD_TAG_W-1:0] req_tag_q;

  // Response stages
  logic resp_valid_q;
  logic [AXI_DW-1:0] resp_data_q;
  logic [RD_TAG_W-1:0] resp_tag_q;
  logic resp_last_q;
  logic resp_err_q;
  tag_entry_t resp_entry;
  logic [FETCH_BYTES_W-1:0] resp_offset;
  logic out_valid_q;
  afl_fe_fetch_e out_kind_q;
  afl_table_e out_table_q;
  logic [SLOT_W-1:0] out_slot_q;
  logic [FETCH_BYTES_W-1:0] out_offset_q;
  logic [AXI_DW-1:0] out_data_q;
  logic err_q;
  logic [SLOT_W-1:0] err_slot_q;
  logic err_slot_valid_q;

  // Burst size
  assign page_left = PageBytes - FETCH_BYTES_W'(fetch_q.addr[11:0]);

  always_comb begin
    burst_bytes = MaxBurst;
    if (page_left < burst_bytes) begin
      burst_bytes = page_left;
    end
    if (fetch_q.bytes < burst_bytes) begin
      burst_bytes = fetch_q.bytes;
    end
  end

  // Lowest free tag
  always_comb begin
    free_tag   = '0;
    free_found = 1'b0;
    for (int unsigned k = 0; k < Tags; k++) begin
      if (!tag_busy_q[(Tags-1-k)]) begin
        free_tag   = RD_TAG_W'((Tags - 1 - k));
        free_found = 1'b1;
      end
    end
  end

  assign burst_beats = 9'(burst_bytes_q >> BeatShift);
  assign room = fetch_q.kind == FETCH_DESC ||
      32'(reserved_q) + 32'(burst_beats) <= TABLE_FIFO_DEPTH;
  assign cmd_ready = !cmd_active_q;

  // Cancel, also of a table command taken in the same cycle
  assign cancel_active = cancel && cmd_active_q && fetch_q.kind == FETCH_TABLE;
  assign cancel_new = cancel && cmd.kind == FETCH_TABLE;
  assign issue = cmd_active_q && burst_fresh_q && !req_valid_q && free_found && room &&
      !cancel_active;

  // Command walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_active_q  <= 1'b0;
      burst_fresh_q <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      cmd_active_q  <= !cancel_new;
      burst_fresh_q <= 1'b0;
    end else if (cancel_active) begin
      cmd_active_q  <= 1'b0;
      burst_fresh_q <= 1'b0;
    end else if (issue) begin
      cmd_active_q  <= fetch_q.bytes != burst_bytes_q;
      burst_fresh_q <= 1'b0;
    end else begin
      burst_fresh_q <= cmd_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      fetch_q      <= cmd;
      fetch_q.addr <= {cmd.addr[ADDR_W-1:5], 5'd0};
      offset_q     <= '0;
    end else if (issue) begin
      fetch_q.addr  <= fetch_q.addr + ADDR_W'(burst_bytes_q);
      fetch_q.bytes <= fetch_q.bytes - burst_bytes_q;
      offset_q      <= offset_q + burst_bytes_q;
    end
    burst_bytes_q <= burst_bytes;
  end

  // Request and tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      tag_busy_q  <= '0;
      reserved_q  <= '0;
    end else begin
      if (issue) begin
        req_valid_q <= 1'b1;
      end else if (rd.req_ready) begin
        req_valid_q <= 1'b0;
      end
      for (int unsigned i = 0; i < Tags; i++) begin
        if (issue && free_tag == RD_TAG_W'(i)) begin
          tag_busy_q[i] <= 1'b1;
        end else if (resp_valid_q && resp_last_q && resp_tag_q == RD_TAG_W'(i)) begin
          tag_busy_q[i] <= 1'b0;
        end
      end
      reserved_q <= reserved_q + (issue && fetch_q.kind == FETCH_TABLE ? ReserveW'(burst_beats) : '0)
          - ReserveW'(tbl_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_addr_q <= fetch_q.addr;
      req_len_q <= 8'(burst_beats - 1'b1);
      req_tag_q <= free_tag;
      tag_entry_q[free_tag] <= '{
          kind: fetch_q.kind,
          table_id: fetch_q.table_id,
          slot: fetch_q.slot,
          offset: offset_q
      };
    end
  end

  assign rd.req_valid = req_valid_q;
  assign rd.req_addr  = req_addr_q;
  assign rd.req_len   = req_len_q;
  assign rd.req_tag   = req_tag_q;

  // Response capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= rd.resp_valid;
    end
  end

  always_ff @(posedge clk) begin
    resp_data_q <= rd.resp_data;
    resp_tag_q  <= rd.resp_tag;
    resp_last_q <= rd.resp_last;
    resp_err_q  <= rd.resp_err;
  end

  // Beat position
  assign resp_entry  = tag_entry_q[resp_tag_q];
  assign resp_offset = resp_entry.offset + (FETCH_BYTES_W'(beat_q[resp_tag_q]) << BeatShift);

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < Tags; i++) begin
      if (issue && free_tag == RD_TAG_W'(i)) begin
        beat_q[i] <= '0;
      end else if (resp_valid_q && resp_tag_q == RD_TAG_W'(i)) begin
        beat_q[i] <= beat_q[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= resp_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    out_kind_q   <= resp_entry.kind;
    out_table_q  <= resp_entry.table_id;
    out_slot_q   <= resp_entry.slot;
    out_offset_q <= resp_offset;
    out_data_q   <= resp_data_q;
  end

  assign desc_wr_valid  = out_valid_q && out_kind_q == FETCH_DESC;
  assign desc_wr_chunk  = CHUNK_W'(out_offset_q >> BeatShift);
  assign desc_wr_data   = out_data_q;
  assign tbl_push_valid = out_valid_q && out_kind_q == FETCH_TABLE;
  assign tbl_push_data  = out_data_q;
  assign tbl_push_table = out_table_q;
  assign tbl_push_slot  = out_slot_q;
  assign tbl_push_word  = TABLE_INDEX_W'(out_offset_q >> 3);

  // First error since the last clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q            <= 1'b0;
      err_slot_q       <= '0;
      err_slot_valid_q <= 1'b0;
    end else if (clear_err) begin
      err_q <= 1'b0;
    end else if (resp_valid_q && resp_err_q && !err_q) begin
      err_q <= 1'b1;
      err_slot_q <= resp_entry.slot;
      err_slot_valid_q <= resp_entry.kind == FETCH_TABLE &&
          resp_entry.table_id inside {TABLE_EOTF, TABLE_TONE, TABLE_SCALER};
    end
  end

  assign err = err_q;
  assign err_slot = err_slot_q;
  assign err_slot_valid = err_slot_valid_q;
  assign idle = !cmd_active_q && !req_valid_q && tag_busy_q == '0 && !resp_valid_q && !out_valid_q;

endmodule
