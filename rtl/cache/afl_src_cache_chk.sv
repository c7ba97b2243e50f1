// Assertions for afl_src_cache
module afl_src_cache_chk
  import afl_pkg::*;
  import afl_cache_pkg::*;
(
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         req_valid,
    input logic                                                         req_ready,
    input afl_fp_req_t                                                  req,
    input logic                                                         out_valid,
    input logic                                                         out_ready,
    input afl_fp_data_t                                                 out_data,
    input logic                                                         fill_req_valid,
    input logic                                                         fill_req_ready,
    input afl_fill_req_t                                                fill_req,
    input logic                                                         fill_data_valid,
    input afl_fill_data_t                                               fill_data,
    input logic                                                         lookup_valid,
    input lookup_t                                                      lookup,
    input logic                                                         alloc_valid,
    input logic                                                         alloc_ready,
    input fill_alloc_t                                                  alloc,
    input logic                                                         release_valid,
    input line_slot_t     [               FP_LINES-1:0]                 release_lines,
    input logic           [             CACHE_SETS-1:0][CACHE_WAYS-1:0] filling,
    input logic           [             CACHE_SETS-1:0][CACHE_WAYS-1:0] referenced,
    input logic           [            CACHE_BANKS-1:0]                 bank_read,
    input logic           [            CACHE_BANKS-1:0]                 bank_write,
    input logic           [$clog2(LATENCY_DEPTH+1)-1:0]                 latency_count,
    input logic                                                         fill_overflow
);

  logic release_unreferenced;
  logic sets_shared;
  logic alloc_busy;

  always_comb begin
    release_unreferenced = 1'b0;
    sets_shared = 1'b0;
    for (int l = 0; l < FP_LINES; l++) begin
      if (release_valid && release_lines[l].valid
          && !referenced[release_lines[l].set][release_lines[l].way]) begin
        release_unreferenced = 1'b1;
      end
      for (int m = l + 1; m < FP_LINES; m++) begin
        if (lookup.line[l].valid && lookup.line[m].valid
            && lookup.line[l].set == lookup.line[m].set) begin
          sets_shared = 1'b1;
        end
      end
    end
    alloc_busy = referenced[alloc.set][alloc.way] || filling[alloc.set][alloc.way];
  end

  // Handshakes
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_fill_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_req_valid && !fill_req_ready |=> fill_req_valid && $stable(
      fill_req
  ));

  // Banks
  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_write) == '0);

  a_bank_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_write));

  // Lines and references
  a_lookup_sets_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> !sets_shared);

  a_ref_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !release_unreferenced);

  a_alloc_idle_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_ready |-> !alloc_busy);

  // The tag stage writes an allocation's line state a clock later, so the
  // next allocation must be in another set
  a_alloc_sets_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_ready ##1 alloc_valid && alloc_ready |-> alloc.set != $past(
      alloc.set
  ));

  // FIFO bounds
  a_latency_bound :
  assert property (@(posedge clk) disable iff (!rst_n) latency_count <= ($clog2(
      LATENCY_DEPTH + 1
  ))'(LATENCY_DEPTH));

  a_fill_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_overflow);

  // Halves of a word arrive back to back on the narrow bus
  if (AXI_DW < WORD_W) begin : g_half
    a_fill_halves :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_data_valid && fill_data.half |-> $past(
        fill_data_valid && !fill_data.half
    ) && $past(
        fill_data.set
    ) == fill_data.set && $past(
        fill_data.way
    ) == fill_data.way && $past(
        fill_data.word
    ) == fill_data.word);
  end

  c_alloc_wait :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid && alloc_valid && !alloc_ready);

  c_fill_read_clash :
  cover property (@(posedge clk) disable iff (!rst_n) bank_read != '0 && bank_write != '0);

endmodule
