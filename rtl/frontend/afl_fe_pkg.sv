// Front end types and format helpers
package afl_fe_pkg;
  import afl_pkg::*;

  localparam int unsigned AXI_BYTES = AXI_DW / 8;
  localparam int unsigned CHUNKS = DESC_BYTES / AXI_BYTES;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned FETCH_BYTES_W = 14;
  localparam int unsigned QUEUE_COUNT_W = 3;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned REPORT_DEPTH = 8;
  localparam int unsigned REPORT_COUNT_W = $clog2(REPORT_DEPTH + 1);
  localparam int unsigned PLANE_COUNT = DESC_SLOTS * PLANES;
  localparam int unsigned TABLE_FIFO_DEPTH = 64;
  localparam int unsigned TABLE_COUNT_W = $clog2(TABLE_FIFO_DEPTH + 1);
  localparam int unsigned READ_TAGS = 1 << RD_TAG_W;
  localparam int unsigned TABLE_WORDS_PER_BEAT = AXI_DW / TABLE_DATA_W;
  localparam int unsigned CURVE_HEADER_WORDS = 4;
  localparam int unsigned SHORT_CURVE_WORDS = CURVE_HEADER_WORDS + 513;
  localparam int unsigned LONG_CURVE_WORDS = CURVE_HEADER_WORDS + 1025;
  localparam int unsigned SCALER_WORDS = 64 * 4;
  localparam logic [31:0] STEP_ONE = 32'h0001_0000;
  localparam logic [31:0] STEP_MAX = 32'h0004_0000;

  // What a read fetches
  typedef enum logic {
    FETCH_DESC  = 1'b0,
    FETCH_TABLE = 1'b1
  } afl_fe_fetch_e;

  typedef struct packed {
    logic [ADDR_W-1:0]        addr;
    logic [FETCH_BYTES_W-1:0] bytes;
    afl_fe_fetch_e            kind;
    afl_table_e               table_id;
    logic [SLOT_W-1:0]        slot;
  } afl_fe_fetch_t;

  // One report per job, in doorbell order
  typedef struct packed {
    afl_end_state_e    end_state;
    afl_err_code_e     code;
    logic [SLOT_W-1:0] slot;
    logic              slot_valid;
    logic [SEQ_W-1:0]  seq;
    logic [31:0]       tag;
    logic [31:0]       cycles;
  } afl_fe_report_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] planes;
    logic       sub_x;
    logic       sub_y;
    logic [1:0] luma_bytes_log2;
    logic [1:0] chroma_bytes_log2;
    logic       alpha_bytes;
    logic       fp16;
  } afl_fe_format_t;

  function automatic afl_fe_format_t format_info(input logic [9:0] code);
    afl_fe_format_t info;
    info = '0;
    info.valid = 1'b1;
    info.planes = 2'd1;
    case (code)
      10'd31, 10'd32, 10'd33, 10'd34: begin
        info.luma_bytes_log2 = 2'd2;
        info.alpha_bytes = 1'b1;
      end
      10'd40: info.luma_bytes_log2 = 2'd2;
      10'd121: begin
        info.luma_bytes_log2 = 2'd3;
        info.alpha_bytes = 1'b1;
        info.fp16 = 1'b1;
      end
      10'd61, 10'd63, 10'd67: begin
        info.planes = 2'd2;
        info.chroma_bytes_log2 = 2'd1;
      end
      10'd69, 10'd70, 10'd72: info.planes = 2'd3;
      10'd75, 10'd77, 10'd81, 10'd92, 10'd94, 10'd98, 10'd116, 10'd117, 10'd118: begin
        info.planes = 2'd2;
        info.luma_bytes_log2 = 2'd1;
        info.chroma_bytes_log2 = 2'd2;
      end
      10'd83, 10'd84, 10'd86, 10'd100, 10'd101, 10'd103, 10'd125, 10'd126, 10'd128: begin
        info.planes = 2'd3;
        info.luma_bytes_log2 = 2'd1;
        info.chroma_bytes_log2 = 2'd1;
      end
      default: info.valid = 1'b0;
    endcase

    // Chroma subsampling
    case (code)
      10'd63, 10'd70, 10'd77, 10'd84, 10'd94, 10'd101, 10'd117, 10'd128: info.sub_x = 1'b1;
      10'd67, 10'd72, 10'd81, 10'd86, 10'd98, 10'd103, 10'd118, 10'd125: begin
        info.sub_x = 1'b1;
        info.sub_y = 1'b1;
      end
      default: ;
    endcase
    return info;
  endfunction

  function automatic logic outhub_reserved(input afl_outhub_e code);
    return !(code inside {OUTHUB_OCSC0, OUTHUB_OETF, OUTHUB_OCSC1});
  endfunction

  function automatic logic alpha_fill_reserved(input afl_alpha_fill_e code);
    return !(code inside {ALPHA_FILL_OPAQUE, ALPHA_FILL_BACKGROUND, ALPHA_FILL_DESTINATION,
                          ALPHA_FILL_COMPOSITED, ALPHA_FILL_SOURCE_ALPHA});
  endfunction

  function automatic logic rect_out_of_order(input afl_rect16_t rect);
    return rect.left >= rect.right || rect.top >= rect.bottom;
  endfunction

endpackage
