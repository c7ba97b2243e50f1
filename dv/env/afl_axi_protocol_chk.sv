// AXI4 manager rules for the block's read and write ports
`timescale 1ps/1ps
module afl_axi_protocol_chk #(
  parameter int unsigned DATA_WIDTH = 256,
  parameter int unsigned RID_WIDTH = 9,
  parameter int unsigned WID_WIDTH = 4,
  parameter int unsigned ADDR_WIDTH = 40
) (
  input logic clk,
  input logic rst_n,
  input logic arvalid,
  input logic arready,
  input logic [RID_WIDTH-1:0] arid,
  input logic [ADDR_WIDTH-1:0] araddr,
  input logic [7:0] arlen,
  input logic [2:0] arsize,
  input logic [1:0] arburst,
  input logic [3:0] arcache,
  input logic [2:0] arprot,
  input logic rvalid,
  input logic rready,
  input logic [RID_WIDTH-1:0] rid,
  input logic [DATA_WIDTH-1:0] rdata,
  input logic [1:0] rresp,
  input logic rlast,
  input logic awvalid,
  input logic awready,
  input logic [WID_WIDTH-1:0] awid,
  input logic [ADDR_WIDTH-1:0] awaddr,
  input logic [7:0] awlen,
  input logic [2:0] awsize,
  input logic [1:0] awburst,
  input logic [3:0] awcache,
  input logic [2:0] awprot,
  input logic wvalid,
  input logic wready,
  input logic [DATA_WIDTH-1:0] wdata,
  input logic [DATA_WIDTH/8-1:0] wstrb,
  input logic wlast,
  input logic bvalid,
  input logic bready,
  input logic [WID_WIDTH-1:0] bid,
  input logic [1:0] bresp
);

  localparam int unsigned BYTES = DATA_WIDTH / 8;
  localparam int unsigned SIZE = $clog2(BYTES);
  localparam int unsigned MAX_LEN = 256 / BYTES - 1;
  localparam int unsigned READ_IDS = 2 ** RID_WIDTH;
  localparam int unsigned WRITE_IDS = 2 ** WID_WIDTH;

  // Reset state
  // The specification holds the handshakes low from the first reset cycle.
  wire in_reset = !rst_n;

  function automatic bit crosses_4k(logic [ADDR_WIDTH-1:0] address, logic [7:0] len);
    logic [12:0] start;
    logic [13:0] stop;
    start = {1'b0, address[11:0]} & ~13'(BYTES - 1);
    stop = 14'(start) + 14'((int'(len) + 1) * BYTES);
    return stop > 14'd4096;
  endfunction

  // Quiet in reset
  a_ar_quiet_in_reset: assert property (@(posedge clk) in_reset |-> !arvalid && !rready)
    else $error("arvalid or rready high in reset");
  a_aw_quiet_in_reset: assert property (@(posedge clk) in_reset |-> !awvalid && !wvalid && !bready)
    else $error("awvalid, wvalid or bready high in reset");
  a_no_handshake_in_reset: assert property (@(posedge clk) in_reset |->
      !(arvalid && arready) && !(rvalid && rready) && !(awvalid && awready) && !(wvalid && wready) &&
      !(bvalid && bready))
    else $error("AXI handshake in reset");

  // Known control outside reset
  a_control_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({arvalid, rready, awvalid, wvalid, bready}))
    else $error("AXI valid or ready unknown");
  a_ar_payload_known: assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> !$isunknown({arid, araddr, arlen, arsize, arburst, arcache, arprot}))
    else $error("AR payload unknown");
  a_aw_payload_known: assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> !$isunknown({awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
    else $error("AW payload unknown");
  a_w_control_known: assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> !$isunknown({wstrb, wlast}))
    else $error("wstrb or wlast unknown");

  // Valid and payload held until ready
  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst, arcache, arprot}))
    else $error("AR dropped or changed before arready");
  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
    else $error("AW dropped or changed before awready");
  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
    else $error("W dropped or changed before wready");
  a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
    else $error("memory model: R dropped or changed before rready");
  a_b_stable: assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && !bready |=> bvalid && $stable({bid, bresp}))
    else $error("memory model: B dropped or changed before bready");

  // Burst shape
  a_ar_size: assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arsize == 3'(SIZE))
    else $error("arsize %0d, bus needs %0d", arsize, SIZE);
  a_aw_size: assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awsize == 3'(SIZE))
    else $error("awsize %0d, bus needs %0d", awsize, SIZE);
  a_ar_incr: assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arburst == 2'b01)
    else $error("arburst %0d is not INCR", arburst);
  a_aw_incr: assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awburst == 2'b01)
    else $error("awburst %0d is not INCR", awburst);
  a_ar_max_bytes: assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen <= 8'(MAX_LEN))
    else $error("read burst of %0d beats exceeds 256 bytes", arlen + 1);
  a_aw_max_bytes: assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen <= 8'(MAX_LEN))
    else $error("write burst of %0d beats exceeds 256 bytes", awlen + 1);
  a_ar_4k: assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !crosses_4k(araddr, arlen))
    else $error("read burst at 0x%010h len %0d crosses 4 KB", araddr, arlen);
  a_aw_4k: assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !crosses_4k(awaddr, awlen))
    else $error("write burst at 0x%010h len %0d crosses 4 KB", awaddr, awlen);

  // Outstanding ids and W beat counts
  // Completions at an edge free their id before an address at the same edge
  // is checked.
  logic read_busy [READ_IDS];
  logic write_busy [WRITE_IDS];
  int unsigned aw_lengths [$];
  int unsigned w_burst_beats [$];
  int unsigned w_beats = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (read_busy[i]) read_busy[i] <= 1'b0;
      foreach (write_busy[i]) write_busy[i] <= 1'b0;
      aw_lengths.delete();
      w_burst_beats.delete();
      w_beats = 0;
    end else begin
      logic read_free [READ_IDS];
      logic write_free [WRITE_IDS];
      foreach (read_busy[i]) read_free[i] = !read_busy[i];
      foreach (write_busy[i]) write_free[i] = !write_busy[i];

      if (rvalid && rready) begin
        a_r_id_known: assert (read_busy[rid])
          else $error("memory model: R beat for id %0d with no read outstanding", rid);
        if (rlast) begin
          read_free[rid] = 1'b1;
          read_busy[rid] <= 1'b0;
        end
      end
      if (arvalid && arready) begin
        a_arid_unique: assert (read_free[arid])
          else $error("arid %0d reused while a read with that id is outstanding", arid);
        read_busy[arid] <= 1'b1;
      end

      if (bvalid && bready) begin
        a_b_id_known: assert (write_busy[bid])
          else $error("memory model: B response for id %0d with no write outstanding", bid);
        write_free[bid] = 1'b1;
        write_busy[bid] <= 1'b0;
      end
      if (awvalid && awready) begin
        a_awid_unique: assert (write_free[awid])
          else $error("awid %0d reused while a write with that id awaits its B response", awid);
        write_busy[awid] <= 1'b1;
        aw_lengths.push_back(int'(awlen) + 1);
      end

      if (wvalid && wready) begin
        w_beats++;
        if (aw_lengths.size() > w_burst_beats.size()) begin
          a_wlast_position: assert (wlast == (w_beats == aw_lengths[w_burst_beats.size()]))
            else $error("wlast %0d on W beat %0d of a %0d-beat burst", wlast, w_beats,
                        aw_lengths[w_burst_beats.size()]);
        end
        if (wlast) begin
          w_burst_beats.push_back(w_beats);
          w_beats = 0;
        end
      end

      // bursts whose data ran ahead of their AW are checked when it arrives
      while (aw_lengths.size() > 0 && w_burst_beats.size() > 0) begin
        a_w_burst_length: assert (aw_lengths[0] == w_burst_beats[0])
          else $error("W burst of %0d beats for an AW of %0d beats", w_burst_beats[0], aw_lengths[0]);
        void'(aw_lengths.pop_front());
        void'(w_burst_beats.pop_front());
      end
    end
  end

  // Write channel order of the block
  // AXI4 lets W data lead its AW, but the interface specification does not
  // let the block do so, and once an AW is out its data follows with gaps of
  // at most two cycles. The stand-in engine of the environment self-test
  // sends W first on purpose, so these rules are off there.
`ifdef AFL_ENV_SELFTEST
  localparam bit BLOCK_WRITE_ORDER = 1'b0;
`else
  localparam bit BLOCK_WRITE_ORDER = 1'b1;
`endif
  localparam int unsigned MAX_W_GAP = 2;

  longint unsigned cycle = 0;
  longint unsigned aws_shown = 0;
  longint unsigned w_bursts_started = 0;
  longint unsigned w_bursts_sent = 0;
  longint unsigned aw_shown_cycle [longint unsigned];
  bit aw_waiting = 1'b0;
  bit w_waiting = 1'b0;
  bit w_in_burst = 1'b0;
  int unsigned w_gap = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aws_shown = 0;
      w_bursts_started = 0;
      w_bursts_sent = 0;
      aw_shown_cycle.delete();
      aw_waiting = 1'b0;
      w_waiting = 1'b0;
      w_in_burst = 1'b0;
      w_gap = 0;
    end else if (BLOCK_WRITE_ORDER) begin
      // An AW first shown in this cycle owes nothing before the next one
      bit data_owed;
      data_owed = aws_shown > w_bursts_sent;

      // AWs and W bursts numbered from 1 in the order they first appear
      if (awvalid && !aw_waiting) begin
        aws_shown++;
        if (aws_shown > w_bursts_sent) aw_shown_cycle[aws_shown] = cycle;
      end
      if (wvalid && !w_waiting && !w_in_burst) begin
        w_bursts_started++;
        a_w_after_aw: assert (w_bursts_started <= aws_shown)
          else $error("%s", $sformatf({"first W beat of write burst %0d offered in cycle %0d, before its AW; ",
                                        "AXI4 allows this, but the interface specification (Ports) does not ",
                                        "let the block send W data ahead of its AW"},
                                       w_bursts_started, cycle));
      end

      // W gaps while an issued AW still has data to send
      if (data_owed && !wvalid) begin
        w_gap++;
        a_w_gap: assert (w_gap != MAX_W_GAP + 1)
          else $error("%s", $sformatf({"wvalid low for %0d cycles in a row up to cycle %0d while write burst %0d ",
                                        "(AW shown in cycle %0d) still has data to send; the interface ",
                                        "specification (Ports) allows at most %0d"},
                                       w_gap, cycle, w_bursts_sent + 1, aw_shown_cycle[w_bursts_sent + 1],
                                       MAX_W_GAP));
      end else begin
        w_gap = 0;
      end

      if (wvalid && wready) begin
        w_in_burst = !wlast;
        if (wlast) begin
          w_bursts_sent++;
          if (aw_shown_cycle.exists(w_bursts_sent)) aw_shown_cycle.delete(w_bursts_sent);
        end
      end
      aw_waiting = awvalid && !awready;
      w_waiting = wvalid && !wready;
    end
    cycle++;
  end

endmodule
