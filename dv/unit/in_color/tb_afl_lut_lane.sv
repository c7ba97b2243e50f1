// Unit test of the segmented LUT lane and its banked curve copy against the
// reference model's curve lookups, for every address and result kind, and of
// the PQ and inverse PQ scalings of transfer selection 2 against our own model
`timescale 1ps / 1ps
module tb_afl_lut_lane_case
  import afl_color_pkg::*;
  import afl_model_pkg::*;
  import afl_in_color_tb_pkg::*;
#(
    parameter afl_lut_addr_e   ADDR      = LUT_ADDR_CODE16,
    parameter afl_lut_result_e RESULT    = LUT_RESULT_FP32,
    parameter int unsigned     INTERVALS = 512,
    parameter bit              SCALING   = 1'b0,
    parameter int unsigned     VECTORS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned WordAddrW = $clog2(INTERVALS / 8);
  localparam int unsigned Latency = LUT_LATENCY;

  logic en;
  logic [31:0] in_value;
  afl_lut_set_t set;
  afl_curve_hdr_t header;
  logic [7:0] wr_mask;
  logic [WordAddrW-1:0] wr_addr;
  logic [7:0][ENTRY_W-1:0] wr_entries;
  logic end_en;
  logic [ENTRY_W-1:0] end_value;
  logic [7:0][WordAddrW-1:0] rd_addr;
  logic [7:0][ENTRY_W-1:0] rd_data;
  logic [ENTRY_W-1:0] end_entry;
  logic [31:0] out_value;

  afl_lut_lane #(
      .ADDR     (ADDR),
      .RESULT   (RESULT),
      .INTERVALS(INTERVALS),
      .SCALING  (SCALING)
  ) u_lane (
      .clk      (clk),
      .en       (en),
      .in_value (in_value),
      .set      (set),
      .header   (header),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data),
      .end_entry(end_entry),
      .out_value(out_value)
  );

  afl_lut_bank #(
      .INTERVALS(INTERVALS)
  ) u_bank (
      .clk       (clk),
      .wr_mask   (wr_mask),
      .wr_addr   (wr_addr),
      .wr_entries(wr_entries),
      .end_en    (end_en),
      .end_value (end_value),
      .rd_en     (en),
      .rd_addr   ({rd_addr}),
      .rd_data   ({rd_data}),
      .end_entry (end_entry)
  );

  afl_curve curve;
  afl_curve_result_e kind;
  longint expected[$];
  int checked;
  int in_flight;
  bit [Latency-1:0] valid_pipe;

  function automatic afl_curve_result_e result_kind();
    case (RESULT)
      LUT_RESULT_P: return CURVE_P;
      LUT_RESULT_CODE: return CURVE_CODE;
      default: return CURVE_FP32;
    endcase
  endfunction

  // FP32 inputs that the pipeline can hold: curve values, specials and a few
  // past the FP16 range
  function automatic bit [31:0] random_light();
    bit [15:0] half;
    case ($urandom_range(
        0, 9
    ))
      0: return 32'h7F80_0000 | (32'($urandom_range(0, 1)) << 31);
      1: return 32'h7FC0_0000;
      2: return '0;
      3: return 32'h8000_0000;
      default: begin
        half = 16'($urandom());
        half[14:10] = 5'($urandom_range(0, 30));
        return afl_ref_color::widen(half) | 32'($urandom_range(0, 8191) & 32'h1FFF);
      end
    endcase
  endfunction

  function automatic longint random_code(int unsigned width);
    longint limit = 64'sd1 <<< width;
    case ($urandom_range(
        0, 7
    ))
      0: return -longint'($urandom_range(0, 1000));
      1: return limit + longint'($urandom_range(0, 5000));
      2: return limit - 1;
      3: return -limit - longint'($urandom_range(0, 100));
      default: return longint'({$urandom(), $urandom()} % (2 * limit)) - (limit / 2);
    endcase
  endfunction

  function automatic bit [15:0] random_scale();
    bit [15:0] scale;
    scale = 16'($urandom());
    case ($urandom_range(
        0, 9
    ))
      0: scale[14:0] = 15'h7C00;
      1: scale[14:0] = '0;
      2: scale[14:10] = '0;
      default: scale[14:10] = 5'($urandom_range(0, 30));
    endcase
    return scale;
  endfunction

  initial begin
    int unsigned base;
    done = 1'b0;
    errors = 0;
    checked = 0;
    en = 1'b0;
    wr_mask = '0;
    end_en = 1'b0;
    in_value = '0;
    set = '0;
    kind = result_kind();
    curve = new("lane", INTERVALS + 1);
    curve.random_layout(0);
    if (RESULT == LUT_RESULT_FP32) begin
      foreach (curve.value[0][i]) begin
        bit [15:0] half;
        half = 16'($urandom());
        half[14:10] = 5'($urandom_range(0, 24));
        curve.value[0][i] = $urandom_range(0, 30) == 0 ? 16'($urandom()) : half;
      end
    end else begin
      curve.fill_random();
    end

    // Header and entries
    base = 0;
    for (int k = 0; k < SEGMENTS; k++) begin
      header.lns[k]  = curve.lns[0][k];
      header.base[k] = BASE_W'(base);
      base += 1 << curve.lns[0][k];
    end
    // Entries one at a time in random order, as table reads may return them
    begin
      int unsigned order[$];
      for (int i = 0; i <= INTERVALS; i++) order.push_back(i);
      order.shuffle();
      foreach (order[n]) begin
        int unsigned i;
        i = order[n];
        @(negedge clk);
        wr_mask = i == INTERVALS ? '0 : 8'd1 << (i % 8);
        wr_addr = WordAddrW'(i / 8);
        wr_entries = {8{curve.value[0][i]}};
        end_en = i == INTERVALS;
        end_value = curve.value[0][i];
      end
    end
    @(negedge clk);
    wr_mask = '0;
    end_en  = 1'b0;

    // Vectors, with the lane stalled at random
    for (int n = 0; n < VECTORS + Latency; n++) begin
      @(negedge clk);
      en = $urandom_range(0, 3) != 0;
      if (en) begin
        bit feed;
        feed = n < VECTORS;
        set = '0;
        set.mirror = $urandom_range(0, 1);
        set.interp = $urandom_range(0, 4) != 0;
        set.direct = ADDR != LUT_ADDR_CODE24 && $urandom_range(0, 7) == 0;
        set.direct_round = $urandom_range(0, 1);
        set.last = INTERVALS;
        set.scaling = SCALING && $urandom_range(0, 3) == 0;
        set.scale = random_scale();
        if (ADDR == LUT_ADDR_LIGHT) begin
          set.norm = $urandom_range(0, 3) == 0 ? 32'h8000_0000 : $urandom();
          in_value = random_light();
          if (set.scaling) begin
            expected.push_back(pq_scaling(in_value, set.norm, set.mirror));
          end else begin
            expected.push_back(afl_ref_color::light_lookup(
                               curve,
                               0,
                               in_value,
                               set.norm,
                               set.interp,
                               set.mirror,
                               kind,
                               set.direct,
                               set.direct_round
                               ));
          end
        end else begin
          int unsigned width;
          int unsigned valid;
          longint value;
          width = ADDR == LUT_ADDR_CODE16 ? 16 : 24;
          valid = $urandom_range(0, 3) == 0 ? $urandom_range(0, INTERVALS + 3) : 0;
          set.last = last_index(11'(valid), 11'(INTERVALS));
          value = random_code(width);
          if (set.scaling && $urandom_range(0, 1) == 0) begin
            value = longint'($urandom_range(0, 32'h07FF_FFFF)) -
                ($urandom_range(0, 1) ? 0 : 64'sd1 <<< 27);
          end
          in_value = 32'(value);
          if (set.scaling) begin
            expected.push_back(longint'(inverse_pq_scaling(value, set.scale, set.mirror)));
          end else begin
            expected.push_back(afl_ref_color::code_lookup(
                               curve,
                               0,
                               value,
                               width,
                               valid,
                               set.interp,
                               set.mirror,
                               kind,
                               set.direct,
                               set.direct_round
                               ));
          end
        end
        if (!feed) begin
          void'(expected.pop_back());
        end
        valid_pipe = {valid_pipe[Latency-2:0], feed};
      end
      @(posedge clk);
      #1;
      if (en && valid_pipe[Latency-1]) begin
        longint want;
        longint got;
        want = expected.pop_front();
        got  = RESULT == LUT_RESULT_FP32 ? longint'(out_value) : longint'($signed(out_value));
        if (RESULT == LUT_RESULT_FP32) begin
          want = want & 64'hFFFF_FFFF;
        end
        checked++;
        if (got != want) begin
          errors++;
          if (errors < 8) begin
            $error("lut lane %s: got %h, expected %h", curve.name, got, want);
          end
        end
      end
    end
    $display("lut lane addr %0d result %0d: %0d lookups checked, %0d errors", ADDR, RESULT,
             checked, errors);
    done = 1'b1;
  end

endmodule

module tb_afl_lut_lane;
  import afl_color_pkg::*;

  logic clk;
  logic [4:0] done;
  int errors[5];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_afl_lut_lane_case #(
      .ADDR     (LUT_ADDR_CODE16),
      .RESULT   (LUT_RESULT_FP32),
      .INTERVALS(512)
  ) u_eotf (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_afl_lut_lane_case #(
      .ADDR     (LUT_ADDR_LIGHT),
      .RESULT   (LUT_RESULT_P),
      .INTERVALS(512),
      .SCALING  (1'b1),
      .VECTORS  (8000)
  ) u_pq (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_afl_lut_lane_case #(
      .ADDR     (LUT_ADDR_CODE24),
      .RESULT   (LUT_RESULT_P),
      .INTERVALS(1024)
  ) u_tone (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_afl_lut_lane_case #(
      .ADDR     (LUT_ADDR_CODE24),
      .RESULT   (LUT_RESULT_FP32),
      .INTERVALS(512),
      .SCALING  (1'b1),
      .VECTORS  (8000)
  ) u_inverse_pq (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_afl_lut_lane_case #(
      .ADDR     (LUT_ADDR_LIGHT),
      .RESULT   (LUT_RESULT_CODE),
      .INTERVALS(512)
  ) u_oetf (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    int total;
    wait (done == '1);
    total = 0;
    foreach (errors[k]) total += errors[k];
    if (total != 0) begin
      $fatal(1, "tb_afl_lut_lane: %0d errors", total);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "tb_afl_lut_lane: watchdog expired");
  end

endmodule
