// First-word-fall-through FIFO
//
// Up to 4,096 bits the entries are flops and out_data is read straight from
// the array. Larger FIFOs keep their entries in a one-read one-write RAM and
// prefetch into a two-entry output stage, so out_data is registered and one
// word per clock still flows in and out. The prefetch stage counts towards
// DEPTH, and in_ready and out_valid are flops in both forms.
module afl_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned FlopLimitBits = 4096;
  localparam int PtrWidth = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(DEPTH);

  logic push;
  logic pop;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_next;
  logic in_ready_q;
  logic [PtrWidth-1:0] wr_ptr_q;

  assign push = in_valid && in_ready_q;
  assign pop = out_valid && out_ready;
  assign in_ready = in_ready_q;
  assign count = count_q;

  // Occupancy
  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      in_ready_q <= 1'b0;
      wr_ptr_q <= '0;
    end else begin
      count_q <= count_next;
      in_ready_q <= count_next != Full;
      if (push) begin
        wr_ptr_q <= wr_ptr_q == LastPtr ? '0 : wr_ptr_q + 1'b1;
      end
    end
  end

  if (WIDTH * DEPTH <= FlopLimitBits) begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];
    logic [PtrWidth-1:0] rd_ptr_q;
    logic out_valid_q;

    always_ff @(posedge clk) begin
      if (push) begin
        mem[wr_ptr_q] <= in_data;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
        out_valid_q <= 1'b0;
      end else begin
        out_valid_q <= count_next != '0;
        if (pop) begin
          rd_ptr_q <= rd_ptr_q == LastPtr ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end

    assign out_valid = out_valid_q;
    assign out_data  = mem[rd_ptr_q];

  end else begin : g_ram

    localparam int unsigned StageCount = 2;
    localparam int unsigned StageWidth = $clog2(StageCount + 1);

    logic [PtrWidth-1:0] rd_ptr_q;
    logic [CountWidth-1:0] stored_q;
    logic read;
    logic read_pending_q;
    logic [WIDTH-1:0] rd_data;
    logic head_valid_q;
    logic [WIDTH-1:0] head_q;
    logic spare_valid_q;
    logic [WIDTH-1:0] spare_q;
    logic [StageWidth-1:0] staged;

    afl_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (push),
        .wr_addr(wr_ptr_q),
        .wr_data(in_data),
        .rd_en  (read),
        .rd_addr(rd_ptr_q),
        .rd_data(rd_data)
    );

    // Prefetch credit
    // Words in the output stage plus the one in flight must fit in two
    // entries after this cycle's pop. A write never meets a read of the same
    // address, because the read pointer only reaches the write pointer when
    // the RAM is empty, and the write pointer only reaches it when it is full.
    assign staged = StageWidth'(head_valid_q) + StageWidth'(spare_valid_q)
        + StageWidth'(read_pending_q) - StageWidth'(pop);
    assign read = stored_q != '0 && staged < StageWidth'(StageCount);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
        stored_q <= '0;
        read_pending_q <= 1'b0;
      end else begin
        read_pending_q <= read;
        if (read) begin
          rd_ptr_q <= rd_ptr_q == LastPtr ? '0 : rd_ptr_q + 1'b1;
        end
        if (push && !read) begin
          stored_q <= stored_q + 1'b1;
        end else if (read && !push) begin
          stored_q <= stored_q - 1'b1;
        end
      end
    end

    // Output stage valid
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_valid_q  <= 1'b0;
        spare_valid_q <= 1'b0;
      end else if (!head_valid_q || pop) begin
        head_valid_q  <= spare_valid_q || read_pending_q;
        spare_valid_q <= spare_valid_q && read_pending_q;
      end else if (read_pending_q) begin
        spare_valid_q <= 1'b1;
      end
    end

    // Output stage data
    always_ff @(posedge clk) begin
      if (!head_valid_q || pop) begin
        if (spare_valid_q) begin
          head_q  <= spare_q;
          spare_q <= rd_data;
        end else begin
          head_q <= rd_data;
        end
      end else if (read_pending_q) begin
        spare_q <= rd_data;
      end
    end

    assign out_valid = head_valid_q;
    assign out_data  = head_q;

  end

endmodule
