// Stand-in for afl_vpp_top used only to exercise the testbench environment.
// It is a small copy engine: software sets a source, a destination and a
// length, and the engine moves the bytes in 256-byte bursts through four
// slots, each with its own AXI id, so reads can return out of order.
`timescale 1ps/1ps
`ifdef AFL_BUILD_SMALL
`define AFL_SELFTEST_DW 128
`else
`define AFL_SELFTEST_DW 256
`endif

module afl_vpp_top (
  input logic clk,
  input logic rst_n,
  input logic [11:0] paddr,
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [31:0] pwdata,
  input logic [3:0] pstrb,
  input logic [2:0] pprot,
  output logic [31:0] prdata,
  output logic pready,
  output logic pslverr,
  output logic arvalid,
  input logic arready,
  output logic [8:0] arid,
  output logic [39:0] araddr,
  output logic [7:0] arlen,
  output logic [2:0] arsize,
  output logic [1:0] arburst,
  output logic [3:0] arcache,
  output logic [2:0] arprot,
  input logic rvalid,
  output logic rready,
  input logic [8:0] rid,
  input logic [`AFL_SELFTEST_DW-1:0] rdata,
  input logic [1:0] rresp,
  input logic rlast,
  output logic awvalid,
  input logic awready,
  output logic [3:0] awid,
  output logic [39:0] awaddr,
  output logic [7:0] awlen,
  output logic [2:0] awsize,
  output logic [1:0] awburst,
  output logic [3:0] awcache,
  output logic [2:0] awprot,
  output logic wvalid,
  input logic wready,
  output logic [`AFL_SELFTEST_DW-1:0] wdata,
  output logic [`AFL_SELFTEST_DW/8-1:0] wstrb,
  output logic wlast,
  input logic bvalid,
  output logic bready,
  input logic [3:0] bid,
  input logic [1:0] bresp,
  output logic irq
);

  localparam int unsigned DATA_WIDTH = `AFL_SELFTEST_DW;
  localparam int unsigned BYTES = DATA_WIDTH / 8;
  localparam int unsigned BEATS = 256 / BYTES;
  localparam int unsigned BEAT_BITS = $clog2(BEATS);
  localparam int unsigned SLOTS = 4;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_SCRATCH = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_SRC_LO = 12'h00C;
  localparam logic [11:0] REG_SRC_HI = 12'h010;
  localparam logic [11:0] REG_DST_LO = 12'h014;
  localparam logic [11:0] REG_DST_HI = 12'h018;
  localparam logic [11:0] REG_LENGTH = 12'h01C;
  localparam logic [11:0] REG_STATUS = 12'h020;
  localparam logic [31:0] ID_VALUE = 32'hAF1A_5E1F;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_READING,
    SLOT_FILLED,
    SLOT_WRITING
  } slot_state_e;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_ADDRESS,
    WR_DATA
  } wr_state_e;

  // Registers
  logic [31:0] scratch;
  logic [39:0] source;
  logic [39:0] destination;
  logic [31:0] length;
  logic write_first;
  logic irq_enable;
  logic busy;
  logic done;
  logic read_error;
  logic write_error;

  // APB decode
  logic apb_live;
  logic read_wait;
  logic known_address;
  logic write_access;
  logic start_request;

  always_comb begin
    known_address = paddr inside {REG_ID, REG_SCRATCH, REG_CTRL, REG_SRC_LO, REG_SRC_HI, REG_DST_LO,
                                  REG_DST_HI, REG_LENGTH, REG_STATUS};
    pready = apb_live && psel && penable && (pwrite || read_wait);
    pslverr = !known_address || (pwrite && paddr == REG_ID) ||
              (pwrite && paddr == REG_CTRL && pwdata[0] && busy);
    write_access = pready && pwrite && !pslverr;
    start_request = write_access && paddr == REG_CTRL && pstrb[0] && pwdata[0];
    case (paddr)
      REG_ID: prdata = ID_VALUE;
      REG_SCRATCH: prdata = scratch;
      REG_CTRL: prdata = {29'd0, irq_enable, write_first, 1'b0};
      REG_SRC_LO: prdata = source[31:0];
      REG_SRC_HI: prdata = {24'd0, source[39:32]};
      REG_DST_LO: prdata = destination[31:0];
      REG_DST_HI: prdata = {24'd0, destination[39:32]};
      REG_LENGTH: prdata = length;
      REG_STATUS: prdata = {28'd0, write_error, read_error, done, busy};
      default: prdata = 32'd0;
    endcase
  end

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value, logic [3:0] strobe);
    logic [31:0] result = old_value;
    for (int i = 0; i < 4; i++) if (strobe[i]) result[i*8 +: 8] = new_value[i*8 +: 8];
    return result;
  endfunction

  // Engine state
  slot_state_e slot_state [SLOTS];
  logic [23:0] slot_chunk [SLOTS];
  logic [BEAT_BITS:0] slot_beats [SLOTS];
  logic [DATA_WIDTH-1:0] buffer [SLOTS][BEATS];
  logic [23:0] total_chunks;
  logic [23:0] next_chunk;
  logic [23:0] done_chunks;
  wr_state_e wr_state;
  logic [1:0] wr_slot;
  logic [1:0] wr_pointer;
  logic [BEAT_BITS-1:0] wr_beat;

  function automatic logic [7:0] chunk_len(logic [23:0] chunk, logic [31:0] total_length);
    logic [31:0] remaining = total_length - {chunk, 8'd0};
    if (remaining >= 256) return 8'(BEATS - 1);
    return 8'((remaining + BYTES - 1) / BYTES - 1);
  endfunction

  // Free and filled slot choice
  logic free_found;
  logic [1:0] free_slot;
  logic filled_found;
  logic [1:0] filled_slot;
  logic [1:0] candidate;

  always_comb begin
    free_found = 1'b0;
    free_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) if (slot_state[i] == SLOT_FREE) begin
      free_found = 1'b1;
      free_slot = 2'(i);
    end
    filled_found = 1'b0;
    filled_slot = '0;
    for (int i = 0; i < SLOTS; i++) begin
      candidate = 2'(wr_pointer + 2'(i));
      if (!filled_found && slot_state[candidate] == SLOT_FILLED) begin
        filled_found = 1'b1;
        filled_slot = candidate;
      end
    end
  end

  // Write beat
  logic [31:0] beat_offset;
  logic [31:0] beat_remaining;

  always_comb begin
    beat_offset = {slot_chunk[wr_slot], 8'd0} + 32'(wr_beat) * BYTES;
    beat_remaining = length - beat_offset;
    wdata = buffer[wr_slot][wr_beat];
    wstrb = '1;
    if (beat_remaining < BYTES) wstrb = wstrb >> (BYTES - beat_remaining);
    wlast = wr_beat == BEAT_BITS'(awlen);
  end

  assign arsize = 3'($clog2(BYTES));
  assign arburst = 2'b01;
  assign arcache = 4'b0011;
  assign arprot = 3'b000;
  assign awsize = 3'($clog2(BYTES));
  assign awburst = 2'b01;
  assign awcache = 4'b0011;
  assign awprot = 3'b000;
  assign irq = irq_enable && done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_live <= 1'b0;
      read_wait <= 1'b0;
      scratch <= '0;
      source <= '0;
      destination <= '0;
      length <= '0;
      write_first <= 1'b0;
      irq_enable <= 1'b0;
      busy <= 1'b0;
      done <= 1'b0;
      read_error <= 1'b0;
      write_error <= 1'b0;
      total_chunks <= '0;
      next_chunk <= '0;
      done_chunks <= '0;
      arvalid <= 1'b0;
      arid <= '0;
      araddr <= '0;
      arlen <= '0;
      rready <= 1'b0;
      awvalid <= 1'b0;
      awid <= '0;
      awaddr <= '0;
      awlen <= '0;
      wvalid <= 1'b0;
      bready <= 1'b0;
      wr_state <= WR_IDLE;
      wr_slot <= '0;
      wr_pointer <= '0;
      wr_beat <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_state[i] <= SLOT_FREE;
        slot_chunk[i] <= '0;
        slot_beats[i] <= '0;
      end
    end else begin
      apb_live <= 1'b1;
      rready <= 1'b1;
      bready <= 1'b1;
      read_wait <= psel && penable && !pwrite && !read_wait;

      // register writes
      if (write_access) begin
        case (paddr)
          REG_SCRATCH: scratch <= merge(scratch, pwdata, pstrb);
          REG_CTRL: if (pstrb[0]) begin
            write_first <= pwdata[1];
            irq_enable <= pwdata[2];
          end
          REG_SRC_LO: source[31:0] <= merge(source[31:0], pwdata, pstrb);
          REG_SRC_HI: if (pstrb[0]) source[39:32] <= pwdata[7:0];
          REG_DST_LO: destination[31:0] <= merge(destination[31:0], pwdata, pstrb);
          REG_DST_HI: if (pstrb[0]) destination[39:32] <= pwdata[7:0];
          REG_LENGTH: length <= merge(length, pwdata, pstrb);
          REG_STATUS: if (pstrb[0]) begin
            if (pwdata[1]) done <= 1'b0;
            if (pwdata[2]) read_error <= 1'b0;
            if (pwdata[3]) write_error <= 1'b0;
          end
          default: ;
        endcase
      end

      // start and finish
      if (start_request) begin
        busy <= 1'b1;
        done <= 1'b0;
        total_chunks <= 24'((length + 255) >> 8);
        next_chunk <= '0;
        done_chunks <= '0;
      end else if (busy && done_chunks == total_chunks) begin
        busy <= 1'b0;
        done <= 1'b1;
      end

      // read address
      if (arvalid && arready) begin
        arvalid <= 1'b0;
      end else if (!arvalid && busy && !start_request && next_chunk < total_chunks && free_found) begin
        arvalid <= 1'b1;
        arid <= 9'(free_slot) + 9'h010;
        araddr <= source + {16'd0, next_chunk, 8'd0};
        arlen <= chunk_len(next_chunk, length);
        slot_state[free_slot] <= SLOT_READING;
        slot_chunk[free_slot] <= next_chunk;
        slot_beats[free_slot] <= '0;
        next_chunk <= next_chunk + 1;
      end

      // read data
      if (rvalid && rready) begin
        buffer[rid[1:0]][slot_beats[rid[1:0]][BEAT_BITS-1:0]] <= rdata;
        slot_beats[rid[1:0]] <= slot_beats[rid[1:0]] + 1;
        if (rresp != 2'b00) read_error <= 1'b1;
        if (rlast) slot_state[rid[1:0]] <= SLOT_FILLED;
      end

      // write engine
      case (wr_state)
        WR_IDLE: if (filled_found) begin
          wr_slot <= filled_slot;
          wr_pointer <= filled_slot + 2'd1;
          wr_beat <= '0;
          slot_state[filled_slot] <= SLOT_WRITING;
          awid <= {2'b10, filled_slot};
          awaddr <= destination + {16'd0, slot_chunk[filled_slot], 8'd0};
          awlen <= chunk_len(slot_chunk[filled_slot], length);
          if (write_first) begin
            wvalid <= 1'b1;
            wr_state <= WR_DATA;
          end else begin
            awvalid <= 1'b1;
            wr_state <= WR_ADDRESS;
          end
        end
        WR_ADDRESS: if (awready) begin
          awvalid <= 1'b0;
          if (write_first) begin
            wr_state <= WR_IDLE;
          end else begin
            wvalid <= 1'b1;
            wr_state <= WR_DATA;
          end
        end
        WR_DATA: if (wready) begin
          if (wlast) begin
            wvalid <= 1'b0;
            if (write_first) begin
              awvalid <= 1'b1;
              wr_state <= WR_ADDRESS;
            end else begin
              wr_state <= WR_IDLE;
            end
          end else begin
            wr_beat <= wr_beat + 1;
          end
        end
        default: wr_state <= WR_IDLE;
      endcase

      // write response
      if (bvalid && bready) begin
        slot_state[bid[1:0]] <= SLOT_FREE;
        done_chunks <= done_chunks + 1;
        if (bresp != 2'b00) write_error <= 1'b1;
      end
    end
  end

endmodule
