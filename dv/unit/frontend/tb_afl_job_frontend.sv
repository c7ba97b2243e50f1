// Unit test of afl_job_frontend
`define AFL_F(N) N, N``_LSB, N``_WIDTH

module tb_afl_job_frontend;
  import afl_regmap_pkg::*;
  import afl_pkg::AXI_DW;
  import afl_pkg::RD_TAG_W;
  import afl_pkg::NUM_SLOTS;
  import afl_pkg::DESC_SLOTS;
  import afl_pkg::CACHE_KB;
  import afl_pkg::TRACKER_ENTRIES;
  import afl_pkg::HAS_MESH;
  import afl_pkg::HAS_TNR;
  import afl_pkg::PPC;
  import afl_pkg::TABLE_EOTF;
  import afl_pkg::TABLE_OETF;
  import afl_pkg::END_DONE;
  import afl_pkg::END_CONFIG_ERR;
  import afl_pkg::END_BUS_ERR;
  import afl_pkg::END_ABORTED;

  localparam int unsigned TimeoutCycles = 400_000;
  localparam int unsigned AxiBytes = AXI_DW / 8;
  localparam longint unsigned DescA = 64'h0_0001_0000;
  localparam longint unsigned DescB = 64'h0_0002_0000;
  localparam longint unsigned DescC = 64'h0_0003_0000;
  localparam longint unsigned DescBad = 64'h0_00E0_0000;
  localparam longint unsigned CurveA = 64'h0_0004_0000;
  localparam longint unsigned CurveB = 64'h0_0005_0F00;
  localparam longint unsigned CurveBad = 64'h0_00E1_0000;
  localparam longint unsigned CurveC = 64'h0_0006_0000;
  localparam longint unsigned CurveD = 64'h0_0007_0000;
  localparam longint unsigned ErrBase = 64'h0_00E0_0000;
  localparam longint unsigned ErrEnd = 64'h0_00F0_0000;
  localparam int unsigned ReportDepth = 8;
  localparam int unsigned CurveWords = 517;
  localparam longint unsigned CurveReadBytes = (CurveWords * 8 + 31) / 32 * 32;
  // A cancelled load may issue no table read later than 16 cycles after the
  // error response or the abort write, counted at the AXI ports. The read DMA
  // adds two cycles to a request and two to a response.
  localparam int CancelBound = 16;
  localparam int ArPath = 2;
  localparam int RPath = 2;

  typedef struct {
    int unsigned seq;
    int unsigned end_state;
    int unsigned code;
    int unsigned slot;
    bit slot_valid;
    int unsigned tag;
    int unsigned cycles;
    int at;
  } report_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    int sent;
    logic [RD_TAG_W-1:0] tag;
    bit err;
    int ready_at;
  } read_t;

  logic clk;
  logic rst_n;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  afl_cfg_if cfg_bus (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_rd_client_if rd (.clk(clk));
  afl_tbl_wr_if tbl (.clk(clk));

  afl_job_frontend u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg_bus),
      .status (status),
      .rd     (rd),
      .tbl    (tbl)
  );

  int errors;
  int cycle;
  logic [7:0] mem[longint unsigned];
  logic [7:0] image[DESC_SIZE];
  read_t reads[$];
  report_t reports[$];
  report_t queued[$];
  bit queued_lost;
  bit pop_push_seen;
  int report_latency;
  logic [3:0] write_strobe;
  logic [63:0] tables[int unsigned];
  int table_writes;

  longint unsigned active_addr;
  int started;

  // Status model
  bit hold_job;
  int run_left;
  int drained_left;
  bit inject_rd_err;

  // Read latency, and a responder without random stalls
  int latency_min;
  int latency_max;
  bit steady;

  // Table reads of a cancelled load
  bit watching;
  bit req_held;
  longint unsigned watch_eotf;
  longint unsigned watch_oetf;
  int cancel_at;
  int first_watched_at;
  int late_reads;
  int worst_lag;
  int lag_limit;
  int doorbell_at;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $error("tb_afl_job_frontend: %s", what);
  endtask

  // -------------------------------------------------------------------------
  // APB driver
  // -------------------------------------------------------------------------
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= write_strobe;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_err);
    logic [31:0] rdata;
    logic err;
    apb_access(1'b1, addr, data, rdata, err);
    if (err !== expect_err) fail($sformatf("write %03h: pslverr %b", addr, err));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb_access(1'b0, addr, '0, data, err);
    if (err !== 1'b0) fail($sformatf("read %03h: pslverr", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf("register %03h reads %08h, expected %08h", addr, data & mask, value & mask));
    end
  endtask

  // -------------------------------------------------------------------------
  // Descriptor images
  // -------------------------------------------------------------------------
  task automatic put(input int unsigned offset, input int unsigned lsb, input int unsigned width,
                     input longint unsigned value);
    for (int unsigned i = 0; i < width; i++) begin
      int unsigned position;
      position = offset * 8 + lsb + i;
      image[position/8][position%8] = value[i];
    end
  endtask

  task automatic put_slot(input int unsigned slot, input int unsigned offset,
                          input int unsigned lsb, input int unsigned width,
                          input longint unsigned value);
    put(DESC_SLOT_BASE + slot * DESC_SLOT_SIZE + offset, lsb, width, value);
  endtask

  task automatic put_wide(input int unsigned offset, input longint unsigned value);
    put(offset, 0, 64, value);
  endtask

  // ARGB8 slot reading a 256x128 image one to one
  task automatic slot_blit(input int unsigned s, input longint unsigned base);
    put_slot(s, `AFL_F(D_SLOT_SLOTENABLE), 1);
    put_slot(s, `AFL_F(D_SLOT_GEOTRANMODE), 1);
    put_slot(s, `AFL_F(D_SLOT_SLOTPIXELFORMAT), 32);
    put_slot(s, `AFL_F(D_SLOT_SOURCERECTRIGHT), 256 << 16);
    put_slot(s, `AFL_F(D_SLOT_SOURCERECTBOTTOM), 128 << 16);
    put_slot(s, `AFL_F(D_SLOT_DESTRECTRIGHT), 256);
    put_slot(s, `AFL_F(D_SLOT_DESTRECTBOTTOM), 128);
    put_slot(s, `AFL_F(D_SLOT_SLOTIMGWIDTH), 255);
    put_slot(s, `AFL_F(D_SLOT_SLOTIMGHEIGHT), 127);
    put_slot(s, `AFL_F(D_SLOT_SLOTLUMASFCWPAD), 255);
    put_slot(s, `AFL_F(D_SLOT_SLOTLUMASFCHPAD), 127);
    put_slot(s, `AFL_F(D_SLOT_STEPX), 'h10000);
    put_slot(s, `AFL_F(D_SLOT_STEPY), 'h10000);
    put_wide(DESC_SLOT_BASE + s * DESC_SLOT_SIZE + D_SLOT_PLANE0ADDR, base);
    put_slot(s, `AFL_F(D_SLOT_PLANE0PITCH), 1024);
  endtask

  task automatic base_image(input int unsigned tag);
    foreach (image[i]) image[i] = 8'h00;
    put(`AFL_F(D_HEADER_JOBTAG), tag);
    put(`AFL_F(D_OUT_OUTPIXELFORMAT), 32);
    put(`AFL_F(D_OUT_TARGETRECTRIGHT), 256);
    put(`AFL_F(D_OUT_TARGETRECTBOTTOM), 128);
    put(`AFL_F(D_OUT_OUTIMGWIDTH), 255);
    put(`AFL_F(D_OUT_OUTIMGHEIGHT), 127);
    put_wide(D_OUT_OUTPLANE0ADDR, 64'h80_0000);
    put(`AFL_F(D_OUT_OUTPLANE0PITCH), 1024);
    slot_blit(0, 64'h40_0000);
  endtask

  task automatic store_image(input longint unsigned addr);
    for (int i = 0; i < DESC_SIZE; i++) mem[addr+i] = image[i];
  endtask

  task automatic store_curve(input longint unsigned addr, input int words, input int seed);
    for (int i = 0; i < words * 8; i++) mem[addr+i] = 8'((i * 7 + seed * 13 + (i >> 8)) & 8'hFF);
  endtask

  function automatic logic [63:0] mem_word(input longint unsigned addr);
    logic [63:0] word;
    for (int i = 0; i < 8; i++) word[8*i+:8] = mem.exists(addr + i) ? mem[addr+i] : 8'h00;
    return word;
  endfunction

  // -------------------------------------------------------------------------
  // Read responder
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      rd.req_ready  <= 1'b0;
      rd.resp_valid <= 1'b0;
      reads.delete();
    end else begin
      if (rd.req_valid && rd.req_ready) begin
        read_t r;
        r.addr = rd.req_addr;
        r.beats = int'(rd.req_len) + 1;
        r.sent = 0;
        r.tag = rd.req_tag;
        r.err = r.addr >= ErrBase && r.addr < ErrEnd;
        r.ready_at = cycle + $urandom_range(latency_min, latency_max);
        foreach (reads[i]) if (reads[i].tag == r.tag) fail("read tag reused while outstanding");
        reads.push_back(r);
      end
      rd.req_ready  <= steady || $urandom_range(0, 3) != 0;
      rd.resp_valid <= 1'b0;
      if (reads.size() != 0 && (steady || $urandom_range(0, 4) != 0)) begin
        int pick;
        pick = steady ? 0 : $urandom_range(0, reads.size() - 1);
        if (reads[pick].ready_at <= cycle) begin
          logic [AXI_DW-1:0] data;
          longint unsigned beat_addr;
          beat_addr = reads[pick].addr + longint'(reads[pick].sent) * AxiBytes;
          for (int b = 0; b < AxiBytes; b++) begin
            data[8*b+:8] = mem.exists(beat_addr + b) ? mem[beat_addr+b] : 8'h00;
          end
          rd.resp_valid <= 1'b1;
          rd.resp_data  <= data;
          rd.resp_tag   <= reads[pick].tag;
          rd.resp_err   <= reads[pick].err;
          rd.resp_last  <= reads[pick].sent == reads[pick].beats - 1;
          reads[pick].sent++;
          if (reads[pick].sent == reads[pick].beats) reads.delete(pick);
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Status model: a job runs for run_left cycles, three tiles, then idles
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    status.tile_drained <= 1'b0;
    status.rd_err <= 1'b0;
    if (!rst_n) begin
      status.sched_done <= 1'b1;
      status.tiles_issued <= '0;
      run_left <= 0;
      drained_left <= 0;
    end else if (cfg_bus.job_start) begin
      status.sched_done <= 1'b0;
      status.tiles_issued <= '0;
      run_left <= 40;
      drained_left <= 3;
    end else if (cfg_bus.job_active) begin
      if (run_left == 30) status.tiles_issued <= 32'd3;
      if (run_left < 25 && drained_left > 0 && run_left % 4 == 0) begin
        status.tile_drained <= 1'b1;
        drained_left <= drained_left - 1;
      end
      if (inject_rd_err && run_left == 20) status.rd_err <= 1'b1;
      if (run_left > 0 && (!hold_job || cfg_bus.stop)) run_left <= run_left - 1;
      if (run_left == 1 && drained_left == 0) status.sched_done <= 1'b1;
      if (run_left == 0 && drained_left == 0) status.sched_done <= 1'b1;
    end
  end

  assign status.rd_pixel_idle = 1'b1;
  assign status.wr_idle = 1'b1;
  assign status.wr_err = 1'b0;
  assign status.tnr_idle = 1'b1;
  assign status.warn_unpack = '0;
  assign status.warn_fitp_csc0 = '0;
  assign status.warn_bitp_csc1 = '0;
  assign status.warn_ocsc0 = '0;
  assign status.warn_output = '0;
  assign status.pass_retired = 1'b0;

  logic [2:0] warn_pulse;
  assign status.warn_blender = warn_pulse;

  // -------------------------------------------------------------------------
  // Monitors
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    bit pop;
    bit full;
    pop = psel && penable && pready && pwrite && paddr == 12'(REG_REPORT_POP) && pstrb[0] &&
        pwdata[0];
    if (!rst_n) begin
      queued.delete();
      queued_lost = 1'b0;
    end else if (pop && queued.size() != 0) begin
      void'(queued.pop_front());
      queued_lost = 1'b0;
    end
    full = queued.size() == ReportDepth;
    if (rst_n && pop && u_dut.report_valid) pop_push_seen = 1'b1;
    if (rst_n && u_dut.report_valid) begin
      report_t r;
      r.seq = u_dut.report.seq;
      r.end_state = u_dut.report.end_state;
      r.code = u_dut.report.code;
      r.slot = u_dut.report.slot;
      r.slot_valid = u_dut.report.slot_valid;
      r.tag = u_dut.report.tag;
      r.cycles = u_dut.report.cycles;
      r.at = cycle;
      reports.push_back(r);
      if (full) queued_lost = 1'b1;
      else queued.push_back(r);
    end
    if (rst_n && tbl.valid) begin
      tables[{tbl.table_id, tbl.slot, tbl.header, tbl.index}] = tbl.data;
      table_writes++;
    end
    if (rst_n && cfg_bus.job_start) begin
      logic [DESC_SIZE*8-1:0] bank;
      bank = cfg_bus.cfg;
      for (int i = 0; i < DESC_SIZE; i++) begin
        if (bank[8*i+:8] !== mem[active_addr+i]) begin
          fail($sformatf(
               "active bank byte %0h is %02h, memory has %02h", i, bank[8*i+:8], mem[active_addr+i]
               ));
          break;
        end
      end
      started++;
    end
  end

  function automatic bit watched(input longint unsigned addr);
    return (addr >= watch_eotf && addr < watch_eotf + CurveReadBytes) ||
        (addr >= watch_oetf && addr < watch_oetf + CurveReadBytes);
  endfunction

  // A request counts from the first cycle it is presented
  always @(posedge clk) begin
    bit fresh;
    bit abort_write;
    fresh = rd.req_valid && !req_held;
    req_held <= rst_n && rd.req_valid && !rd.req_ready;
    abort_write = psel && penable && pready && pwrite && paddr == 12'(REG_CTRL) && pwdata[0];
    if (rst_n && watching) begin
      if (doorbell_at < 0 && psel && penable && pready && pwrite && paddr == 12'(REG_DOORBELL)) begin
        doorbell_at = cycle;
      end
      if (cancel_at < 0 && (abort_write || (rd.resp_valid && rd.resp_err))) cancel_at = cycle;
      if (fresh && watched(rd.req_addr)) begin
        if (first_watched_at < 0) first_watched_at = cycle;
        if (cancel_at >= 0 && cycle - cancel_at > worst_lag) worst_lag = cycle - cancel_at;
        if (cancel_at >= 0 && cycle - cancel_at > lag_limit) begin
          late_reads++;
          if (late_reads == 1) begin
            fail($sformatf(
                 "table read at %0h issued %0d cycles after the cancel",
                 rd.req_addr,
                 cycle - cancel_at
                 ));
          end
        end
      end
    end
  end

  task automatic doorbell(input longint unsigned addr, input logic expect_err);
    apb_write(12'(REG_DOORBELL_HI), 32'(addr >> 32), 1'b0);
    apb_write(12'(REG_DOORBELL), 32'(addr), expect_err);
  endtask

  task automatic wait_reports(input int count);
    int waited;
    waited = 0;
    while (reports.size() < count && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (reports.size() < count) fail($sformatf("only %0d of %0d reports", reports.size(), count));
  endtask

  task automatic check_report(input int index, input int unsigned seq, input int unsigned end_state,
                              input int unsigned code, input bit slot_valid,
                              input int unsigned slot);
    report_t r;
    if (index >= reports.size()) begin
      fail($sformatf("report %0d missing", index));
      return;
    end
    r = reports[index];
    if (r.seq != seq || r.end_state != end_state || r.code != code || r.slot_valid != slot_valid ||
        (slot_valid && r.slot != slot)) begin
      fail($sformatf(
           "report %0d: seq %0d end %0d code %02h slot %0d/%0b, expected seq %0d end %0d code %02h slot %0d/%0b",
           index,
           r.seq,
           r.end_state,
           r.code,
           r.slot,
           r.slot_valid,
           seq,
           end_state,
           code,
           slot,
           slot_valid
           ));
    end
  endtask

  // Oldest report and count against the model
  task automatic check_queue_head();
    report_t r;
    logic [31:0] status_value;
    status_value = {28'd0, queued_lost, 3'd0};
    if (queued.size() != 0) begin
      r = queued[0];
      status_value = {
        16'(r.seq), 8'(r.code), r.slot_valid, 3'(r.slot), queued_lost, 1'b1, 2'(r.end_state)
      };
    end
    expect_reg(12'(REG_QUEUE_STATUS), 32'(queued.size()) << REG_QUEUE_STATUS_REPORTS_LSB,
               32'hF << REG_QUEUE_STATUS_REPORTS_LSB);
    expect_reg(12'(REG_REPORT_STATUS), status_value, '1);
    expect_reg(12'(REG_REPORT_TAG), queued.size() != 0 ? r.tag : 0, '1);
    expect_reg(12'(REG_REPORT_CYCLES), queued.size() != 0 ? r.cycles : 0, '1);
  endtask

  // Read and pop every waiting report, oldest first
  task automatic drain_queue(input int expected);
    if (queued.size() != expected) begin
      fail($sformatf("%0d reports queued, expected %0d", queued.size(), expected));
    end
    while (queued.size() != 0) begin
      check_queue_head();
      apb_write(12'(REG_REPORT_POP), 32'h1, 1'b0);
    end
    check_queue_head();
  endtask

  // Jobs with a pop swept across the cycle of their report until the two meet.
  // With full set, config errors from DescC top the queue up before each job.
  task automatic pop_at_report(input bit full, inout int unsigned seq);
    pop_push_seen = 1'b0;
    for (int attempt = 0; attempt < 7 && !pop_push_seen; attempt++) begin
      int offset;
      int release_at;
      int earlier;
      offset = attempt % 2 == 0 ? attempt / 2 : -(attempt + 1) / 2;
      while (full && queued.size() < ReportDepth) begin
        earlier = reports.size();
        doorbell(DescC, 1'b0);
        wait_reports(earlier + 1);
        seq++;
      end
      earlier  = reports.size();
      hold_job = 1'b1;
      doorbell(DescA, 1'b0);
      wait (cfg_bus.job_active);
      @(posedge clk);
      release_at = cycle;
      hold_job   = 1'b0;
      while (cycle < release_at + report_latency - 2 + offset) @(posedge clk);
      apb_write(12'(REG_REPORT_POP), 32'h1, 1'b0);
      wait_reports(earlier + 1);
      seq++;
    end
    if (!pop_push_seen) fail("no pop met a report in the same cycle");
  endtask

  // One bad descriptor, checked for its code and slot
  task automatic config_case(input int unsigned seq, input int unsigned code, input bit slot_valid,
                             input int unsigned slot);
    int earlier;
    earlier = reports.size();
    store_image(DescC);
    doorbell(DescC, 1'b0);
    wait_reports(earlier + 1);
    check_report(earlier, seq, END_CONFIG_ERR, code, slot_valid, slot);
    if (reports.size() > earlier && reports[earlier].cycles != 0)
      fail("config error with nonzero cycles");
  endtask

  // Tables of a job B, checked word by word against memory
  task automatic check_tables(input longint unsigned eotf, input longint unsigned oetf);
    for (int w = 0; w < CurveWords; w++) begin
      int unsigned key_eotf;
      int unsigned key_oetf;
      key_eotf = {TABLE_EOTF, 3'd0, w < 4, 11'(w < 4 ? w : w - 4)};
      key_oetf = {TABLE_OETF, 3'd0, w < 4, 11'(w < 4 ? w : w - 4)};
      if (!tables.exists(key_eotf) || tables[key_eotf] !== mem_word(eotf + 8 * w)) begin
        fail($sformatf("EOTF word %0d wrong", w));
        break;
      end
      if (!tables.exists(key_oetf) || tables[key_oetf] !== mem_word(oetf + 8 * w)) begin
        fail($sformatf("OETF word %0d wrong", w));
        break;
      end
    end
  endtask

  // Job A's table load is cut short, by error responses to every read of one
  // curve (bad 0 and 1 name the slot of a bad EOTF, 2 a bad OETF) or by an
  // abort once its first table read is out. Job B follows with its own tables.
  task automatic cancelled_load(input bit by_abort, input int unsigned bad, input int delay,
                                inout int unsigned seq);
    int unsigned slot;
    int unsigned tag;
    int earlier;
    longint unsigned eotf;
    longint unsigned oetf;

    slot = bad == 1 ? 1 : 0;
    tag  = {8'hA5, 7'(by_abort), 1'(bad), 16'(seq)};
    eotf = !by_abort && bad != 2 ? CurveBad : CurveC;
    oetf = !by_abort && bad == 2 ? CurveBad : CurveD;
    reports.delete();

    // Job A, two slots and the output curve
    base_image(tag);
    slot_blit(1, 64'h41_0000);
    put_slot(slot, `AFL_F(D_SLOT_EOTFEN), 1);
    put_wide(DESC_SLOT_BASE + slot * DESC_SLOT_SIZE + D_SLOT_EOTFCURVEADDR, eotf);
    put(`AFL_F(D_OUT_OETFEN), 1);
    put_wide(D_OUT_OETFCURVEADDR, oetf);
    store_image(DescA);
    store_curve(CurveC, CurveWords, 5);
    store_curve(CurveD, CurveWords, 6);

    // Job B
    base_image(tag + 1);
    put_slot(0, `AFL_F(D_SLOT_EOTFEN), 1);
    put_wide(DESC_SLOT_BASE + D_SLOT_EOTFCURVEADDR, CurveA);
    put(`AFL_F(D_OUT_OETFEN), 1);
    put_wide(D_OUT_OETFCURVEADDR, CurveB);
    store_image(DescB);
    store_curve(CurveA, CurveWords, 7 + int'(bad));
    store_curve(CurveB, CurveWords, 11);
    active_addr = DescB;

    latency_min = 20;
    latency_max = 200;
    watch_eotf = eotf;
    watch_oetf = oetf;
    cancel_at = -1;
    first_watched_at = -1;
    late_reads = 0;
    worst_lag = -1;
    lag_limit = CancelBound - ArPath - (by_abort ? 0 : RPath);
    watching = 1'b1;
    earlier = reports.size();

    if (by_abort) begin
      doorbell(DescA, 1'b0);
      wait (first_watched_at >= 0);
      repeat (delay) @(posedge clk);
      apb_write(12'(REG_CTRL), 32'h1, 1'b0);
      doorbell(DescB, 1'b0);
      wait_reports(earlier + 1);
      check_report(earlier, seq + 1, END_DONE, 0, 0, 0);
      if (reports.size() > 0 && reports[earlier].tag != tag + 1) fail("aborted job A was reported");
    end else begin
      doorbell(DescA, 1'b0);
      doorbell(DescB, 1'b0);
      wait_reports(earlier + 2);
      check_report(earlier, seq, END_BUS_ERR, ERR_TABLE_BUS, bad != 2, slot);
      check_report(earlier + 1, seq + 1, END_DONE, 0, 0, 0);
    end
    watching = 1'b0;
    seq += 2;

    if (cancel_at < 0) fail("no error response or abort seen");
    if (reads.size() != 0) fail($sformatf("%0d reads still outstanding", reads.size()));
    check_tables(CurveA, CurveB);
    if (worst_lag < 0) begin
      $display("tb_afl_job_frontend: cancel by %s, no table read after it",
               by_abort ? "abort" : "error");
    end else begin
      $display("tb_afl_job_frontend: cancel by %s, last table read %0d cycles after",
               by_abort ? "abort" : "error", worst_lag);
    end
    latency_min = 4;
    latency_max = 40;
  endtask

  // Job A aborted at a chosen cycle after its doorbell, with the responder
  // steady so that every run has the same timing
  task automatic abort_at(input int offset, output int first_read, inout int unsigned seq);
    base_image(32'hA600_0000 + offset);
    put_slot(0, `AFL_F(D_SLOT_EOTFEN), 1);
    put_wide(DESC_SLOT_BASE + D_SLOT_EOTFCURVEADDR, CurveC);
    put(`AFL_F(D_OUT_OETFEN), 1);
    put_wide(D_OUT_OETFCURVEADDR, CurveD);
    store_image(DescA);
    reports.delete();

    steady = 1'b1;
    latency_min = 20;
    latency_max = 20;
    watch_eotf = CurveC;
    watch_oetf = CurveD;
    cancel_at = -1;
    doorbell_at = -1;
    first_watched_at = -1;
    late_reads = 0;
    worst_lag = -1;
    lag_limit = CancelBound - ArPath;
    watching = 1'b1;

    doorbell(DescA, 1'b0);
    if (offset < 0) begin
      wait (first_watched_at >= 0);
    end else begin
      while (cycle < doorbell_at + offset - 2) @(posedge clk);
    end
    apb_write(12'(REG_CTRL), 32'h1, 1'b0);
    while (reads.size() != 0 || cfg_bus.job_active) @(posedge clk);
    repeat (20) @(posedge clk);
    watching = 1'b0;
    steady = 1'b0;
    latency_min = 4;
    latency_max = 40;
    seq++;

    first_read = first_watched_at - doorbell_at;
    if (offset >= 0 && cancel_at - doorbell_at != offset) begin
      fail($sformatf(
           "abort landed %0d cycles after the doorbell, not %0d", cancel_at - doorbell_at, offset));
    end
    if (first_watched_at >= 0 && reports.size() != 0)
      fail("job aborted in its table load reported");
  endtask

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------
  initial begin
    int unsigned seq;
    logic [31:0] data;
    logic [31:0] build;

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    write_strobe = 4'hF;
    pprot = '0;
    hold_job = 1'b0;
    inject_rd_err = 1'b0;
    latency_min = 4;
    latency_max = 40;
    watching = 1'b0;
    steady = 1'b0;
    late_reads = 0;
    warn_pulse = '0;
    errors = 0;
    cycle = 0;
    table_writes = 0;
    started = 0;
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;

    // Reset values, the first access right after reset
    build = {
      8'(CACHE_KB),
      6'(TRACKER_ENTRIES),
      1'(HAS_MESH),
      1'(HAS_TNR),
      8'(AXI_DW / 8),
      4'(PPC),
      4'(NUM_SLOTS)
    };
    expect_reg(12'(REG_ID), 32'h4146_4C56, '1);
    expect_reg(12'(REG_VERSION), 32'h0001_0000, '1);
    expect_reg(12'(REG_BUILD), build, '1);
    expect_reg(12'(REG_CTRL), 0, '1);
    expect_reg(12'(REG_DOORBELL), 0, '1);
    expect_reg(12'(REG_DOORBELL_HI), 0, '1);
    expect_reg(12'(REG_QUEUE_STATUS), 0, '1);
    expect_reg(12'(REG_REFUSED), 0, '1);
    expect_reg(12'(REG_LAST_STATUS), 0, '1);
    expect_reg(12'(REG_LAST_TAG), 0, '1);
    expect_reg(12'(REG_LAST_CYCLES), 0, '1);
    expect_reg(12'(REG_CYCLE_COUNT), 0, '1);
    expect_reg(12'(REG_WARN), 0, '1);
    expect_reg(12'(REG_IRQ_RAW), 0, '1);
    expect_reg(12'(REG_IRQ_MASK), 32'h1F, '1);
    expect_reg(12'(REG_IRQ_STATUS), 0, '1);
    expect_reg(12'(REG_REPORT_STATUS), 0, '1);
    expect_reg(12'(REG_REPORT_TAG), 0, '1);
    expect_reg(12'(REG_REPORT_CYCLES), 0, '1);
    expect_reg(12'(REG_REPORT_POP), 0, '1);
    apb_write(12'(REG_REPORT_POP), 32'h1, 1'b0);
    expect_reg(12'(REG_QUEUE_STATUS), 0, '1);
    expect_reg(12'h0FC, 0, '1);
    expect_reg(12'h044, 0, '1);
    apb_write(12'(REG_ID), 32'h1234_5678, 1'b0);
    expect_reg(12'(REG_ID), 32'h4146_4C56, '1);
    apb_write(12'h0F0, 32'hFFFF_FFFF, 1'b0);
    apb_write(12'(REG_IRQ_MASK), 32'h0, 1'b0);
    if (irq !== 1'b0) fail("irq without events");

    // One good job with tables
    seq = 0;
    base_image(32'hA000_0001);
    put_slot(0, `AFL_F(D_SLOT_EOTFEN), 1);
    put_wide(DESC_SLOT_BASE + D_SLOT_EOTFCURVEADDR, CurveA);
    put(`AFL_F(D_OUT_OETFEN), 1);
    put_wide(D_OUT_OETFCURVEADDR, CurveB);
    store_image(DescA);
    store_curve(CurveA, 517, 1);
    store_curve(CurveB, 517, 2);
    active_addr = DescA;
    doorbell(DescA, 1'b0);
    wait_reports(1);
    check_report(0, seq, END_DONE, 0, 0, 0);
    if (reports.size() > 0 && (reports[0].tag != 32'hA000_0001 || reports[0].cycles < 40)) begin
      fail($sformatf("tag %h cycles %0d", reports[0].tag, reports[0].cycles));
    end
    if (started != 1) fail("job did not start");
    check_tables(CurveA, CurveB);
    if (table_writes != 2 * 517) fail($sformatf("%0d table writes", table_writes));
    expect_reg(12'(REG_LAST_STATUS), {16'(seq), 8'h00, 1'b0, 3'd0, 1'b0, 1'b1, 2'd0}, '1);
    expect_reg(12'(REG_LAST_TAG), 32'hA000_0001, '1);
    expect_reg(12'(REG_IRQ_RAW), 32'h1, '1);
    if (irq !== 1'b1) fail("irq not raised for done");
    apb_write(12'(REG_IRQ_STATUS), 32'h1, 1'b0);
    expect_reg(12'(REG_IRQ_RAW), 32'h0, '1);
    if (irq !== 1'b0) fail("irq not cleared");
    check_queue_head();
    apb_write(12'(REG_REPORT_POP), 32'h0, 1'b0);
    write_strobe = 4'hE;
    apb_write(12'(REG_REPORT_POP), 32'h1, 1'b0);
    write_strobe = 4'hF;
    drain_queue(1);
    seq++;

    // Queue full and refused doorbells
    base_image(32'hB000_0000);
    store_image(DescA);
    hold_job = 1'b1;
    doorbell(DescA, 1'b0);
    wait (started == 2);
    for (int i = 0; i < 4; i++) doorbell(DescA, 1'b0);
    expect_reg(12'(REG_QUEUE_STATUS), {16'(seq + 5), 10'd0, 1'b0, 1'b1, 1'b1, 3'd4}, '1);
    doorbell(DescA, 1'b1);
    doorbell(DescA + 4, 1'b1);
    expect_reg(12'(REG_REFUSED), 1, '1);
    expect_reg(12'(REG_IRQ_RAW), 32'h8, '1);
    expect_reg(12'(REG_QUEUE_STATUS), {16'(seq + 5), 16'h0}, 32'hFFFF_0000);
    hold_job = 1'b0;
    wait_reports(6);
    for (int i = 0; i < 5; i++) check_report(1 + i, seq + i, END_DONE, 0, 0, 0);
    seq += 5;

    // Configuration errors
    base_image(1);
    put(`AFL_F(D_OUT_TARGETRECTLEFT), 256);
    config_case(seq++, ERR_TARGET_RECT, 0, 0);

    base_image(2);
    slot_blit(2, 64'h41_0000);
    put_slot(2, `AFL_F(D_SLOT_DESTRECTRIGHT), 300);
    config_case(seq++, ERR_DEST_RECT, 1, 2);

    base_image(3);
    slot_blit(1, 64'h41_0000);
    put_slot(1, `AFL_F(D_SLOT_SOURCERECTBOTTOM), 129 << 16);
    slot_blit(3, 64'h42_0000);
    put_slot(3, `AFL_F(D_SLOT_SRCFACTCMATCHSELECT), 6);
    config_case(seq++, ERR_SOURCE_RECT, 1, 1);

    base_image(4);
    slot_blit(3, 64'h42_0000);
    put_slot(3, `AFL_F(D_SLOT_SLOTPIXELFORMAT), 67);
    put_slot(3, `AFL_F(D_SLOT_SLOTCHROMASFCWPAD), 127);
    put_slot(3, `AFL_F(D_SLOT_SLOTCHROMASFCHPAD), 63);
    put_wide(DESC_SLOT_BASE + 3 * DESC_SLOT_SIZE + D_SLOT_PLANE1ADDR, 64'h43_0000);
    put_slot(3, `AFL_F(D_SLOT_PLANE1PITCH), 512);
    // 2-tap chroma upsampling, so only the odd corner is wrong
    put_slot(3, `AFL_F(D_SLOT_CHROMAUPLENGTHX), 1);
    put_slot(3, `AFL_F(D_SLOT_CHROMAUPLENGTHY), 1);
    put_slot(3, `AFL_F(D_SLOT_DESTRECTTOP), 3);
    config_case(seq++, ERR_ODD_CORNER, 1, 3);

    base_image(5);
    put_slot(0, `AFL_F(D_SLOT_STEPX), 'h40001);
    config_case(seq++, ERR_SCALE_STEP, 1, 0);

    base_image(6);
    put_slot(0, `AFL_F(D_SLOT_SLOTPIXELFORMAT), 99);
    put_slot(0, `AFL_F(D_SLOT_DSTFACTAMATCHSELECT), 7);
    config_case(seq++, ERR_RESERVED_ENUM, 1, 0);

    base_image(7);
    put_slot(0, `AFL_F(D_SLOT_PLANE0PITCH), 992);
    config_case(seq++, ERR_ALIGNMENT, 1, 0);

    base_image(8);
    put(`AFL_F(D_OUT_ALPHAFILLMODE), 2);
    put(`AFL_F(D_OUT_OUTPIXELFORMAT), 40);
    put_slot(0, `AFL_F(D_SLOT_SLOTCACHEWIDTH), 5);
    config_case(seq++, ERR_ALPHA_FILL, 0, 0);

    base_image(9);
    put(`AFL_F(D_CLEAR_RECT_CLEARRECT2LEFT), 8);
    put(`AFL_F(D_CLEAR_RECT_CLEARRECT2RIGHT), 8);
    put_slot(0, `AFL_F(D_SLOT_CLEARRECTMASK), 4);
    config_case(seq++, ERR_CLEAR_RECT, 0, 0);

    base_image(10);
    put_slot(0, `AFL_F(D_SLOT_SLOTCACHEWIDTH), 4);
    config_case(seq++, ERR_LINE_SHAPE, 1, 0);

    base_image(11);
    put_slot(0, `AFL_F(D_SLOT_PXLGFILTERMODE), 2);
    put_slot(0, `AFL_F(D_SLOT_STEPY), 'h8000);
    config_case(seq++, ERR_CONV_RATIO, 1, 0);

    base_image(12);
    put_slot(0, `AFL_F(D_SLOT_SLOTPIXELFORMAT), 121);
    put_slot(0, `AFL_F(D_SLOT_SLOTLUMASFCWPAD), 127);
    put_slot(0, `AFL_F(D_SLOT_PLANE0PITCH), 2048);
    put_slot(0, `AFL_F(D_SLOT_FILTERLENGTHX), 1);
    config_case(seq++, ERR_IMAGE_SIZE, 1, 0);

    base_image(13);
    put(`AFL_F(D_OUT_SUBFRAMEEN), 1);
    put(`AFL_F(D_OUT_SUBFRAMERECTLEFT), 16);
    put(`AFL_F(D_OUT_SUBFRAMERECTRIGHT), 300);
    put(`AFL_F(D_OUT_SUBFRAMERECTBOTTOM), 16);
    config_case(seq++, ERR_SUBFRAME_RECT, 0, 0);

    if (NUM_SLOTS < DESC_SLOTS) begin
      base_image(14);
      slot_blit(NUM_SLOTS, 64'h41_0000);
      config_case(seq++, ERR_FEATURE, 1, NUM_SLOTS);
    end else begin
      base_image(14);
      put(`AFL_F(D_TNR_TNREN), 1);
      put(`AFL_F(D_TNR_TNROUTFORMAT), 32);
      put(`AFL_F(D_OUT_OUTFLIPX), 1);
      config_case(seq++, ERR_TNR_CONFIG, 0, 0);
    end

    // Full report queue: the first eight kept, the rest lost
    if (!queued_lost) fail("no report lost on a full queue");
    if (queued.size() != 0 && queued[0].seq != 1) fail("report queue does not start at seq 1");
    expect_reg(12'(REG_REPORT_STATUS), 32'h8, 32'h8);
    drain_queue(ReportDepth);

    // Descriptor error on a queued job while another job runs, in doorbell order
    reports.delete();
    base_image(32'hC000_0000);
    store_image(DescA);
    active_addr = DescA;
    base_image(32'hC000_0001);
    put_slot(0, `AFL_F(D_SLOT_DESTRECTLEFT), 1);
    put_slot(0, `AFL_F(D_SLOT_SLOTPIXELFORMAT), 63);
    put_slot(0, `AFL_F(D_SLOT_SLOTCHROMASFCWPAD), 127);
    put_slot(0, `AFL_F(D_SLOT_SLOTCHROMASFCHPAD), 127);
    put_wide(DESC_SLOT_BASE + D_SLOT_PLANE1ADDR, 64'h43_0000);
    put_slot(0, `AFL_F(D_SLOT_PLANE1PITCH), 1024);
    put_slot(0, `AFL_F(D_SLOT_CHROMAUPLENGTHX), 1);
    store_image(DescB);
    base_image(32'hC000_0002);
    put_slot(0, `AFL_F(D_SLOT_EOTFEN), 1);
    put_wide(DESC_SLOT_BASE + D_SLOT_EOTFCURVEADDR, CurveBad);
    store_image(DescC);
    hold_job = 1'b1;
    doorbell(DescA, 1'b0);
    wait (cfg_bus.job_active);
    doorbell(DescBad, 1'b0);
    doorbell(DescB, 1'b0);
    doorbell(DescC, 1'b0);
    doorbell(DescA, 1'b0);
    repeat (3000) @(posedge clk);
    if (reports.size() != 0) fail("a queued job was reported earlier the running one");
    if (!cfg_bus.job_active || cfg_bus.stop) fail("running job disturbed by a queued job's error");
    hold_job = 1'b0;
    wait_reports(5);
    check_report(0, seq, END_DONE, 0, 0, 0);
    check_report(1, seq + 1, END_BUS_ERR, ERR_DESC_BUS, 0, 0);
    check_report(2, seq + 2, END_CONFIG_ERR, ERR_ODD_CORNER, 1, 0);
    check_report(3, seq + 3, END_BUS_ERR, ERR_TABLE_BUS, 1, 0);
    check_report(4, seq + 4, END_DONE, 0, 0, 0);
    if (reports.size() > 1 && reports[1].at - reports[0].at > 4)
      fail("queued bus error reported late");
    expect_reg(12'(REG_LAST_STATUS), {16'(seq + 4), 16'h0004}, '1);
    drain_queue(5);
    seq += 5;

    // Done job and a queued config error, cycles apart
    reports.delete();
    base_image(32'hC100_0000);
    store_image(DescA);
    base_image(32'hC100_0001);
    put(`AFL_F(D_OUT_TARGETRECTLEFT), 256);
    store_image(DescB);
    hold_job = 1'b1;
    doorbell(DescA, 1'b0);
    wait (cfg_bus.job_active);
    doorbell(DescB, 1'b0);
    repeat (2000) @(posedge clk);
    hold_job = 1'b0;
    wait_reports(2);
    check_report(0, seq, END_DONE, 0, 0, 0);
    check_report(1, seq + 1, END_CONFIG_ERR, ERR_TARGET_RECT, 0, 0);
    if (reports.size() > 1 && reports[1].at - reports[0].at > 4) begin
      fail($sformatf(
           "config error reported %0d cycles after the done job", reports[1].at - reports[0].at));
    end
    expect_reg(12'(REG_LAST_STATUS), {
               16'(seq + 1), 8'(ERR_TARGET_RECT), 4'd0, 1'b0, 1'b1, 2'(END_CONFIG_ERR)}, '1);
    expect_reg(12'(REG_LAST_TAG), 32'hC100_0001, '1);
    drain_queue(2);
    seq += 2;

    // Pop and push in the same cycle, on a queue with one report and on a full one
    begin
      int release_at;
      reports.delete();
      base_image(32'hE000_0001);
      put(`AFL_F(D_OUT_TARGETRECTLEFT), 256);
      store_image(DescC);
      base_image(32'hE000_0000);
      store_image(DescA);
      active_addr = DescA;
      hold_job = 1'b1;
      doorbell(DescA, 1'b0);
      wait (cfg_bus.job_active);
      @(posedge clk);
      release_at = cycle;
      hold_job   = 1'b0;
      wait_reports(1);
      report_latency = reports[0].at - release_at;
      seq++;
      pop_at_report(1'b0, seq);
      if (queued.size() != 1 || queued[0].seq != seq - 1)
        fail("pop with push kept the wrong report");
      check_queue_head();
      pop_at_report(1'b1, seq);
      if (queued_lost || queued.size() != ReportDepth || queued[$].seq != seq - 1) begin
        fail("a report met by a pop on a full queue was lost");
      end
      drain_queue(ReportDepth);
    end

    // Read error on the running job
    reports.delete();
    base_image(32'hD000_0000);
    store_image(DescA);
    inject_rd_err = 1'b1;
    doorbell(DescA, 1'b0);
    wait_reports(1);
    check_report(0, seq, END_BUS_ERR, ERR_READ_BUS, 0, 0);
    inject_rd_err = 1'b0;
    seq++;

    // Abort with nothing running or queued
    apb_write(12'(REG_IRQ_RAW), 32'h1F, 1'b0);
    expect_reg(12'(REG_QUEUE_STATUS), 32'h0, 32'h3F);
    begin
      int earlier;
      earlier = reports.size();
      apb_write(12'(REG_CTRL), 32'h1, 1'b0);
      repeat (50) @(posedge clk);
      if (reports.size() != earlier || cfg_bus.job_active) fail("abort when idle had an effect");
    end
    expect_reg(12'(REG_IRQ_RAW), 32'h0, '1);
    expect_reg(12'(REG_QUEUE_STATUS), 32'h0, 32'h3F);
    if (irq !== 1'b0) fail("irq raised by an abort when idle");

    // Abort with queued jobs
    reports.delete();
    apb_write(12'(REG_IRQ_RAW), 32'h1F, 1'b0);
    hold_job = 1'b1;
    doorbell(DescA, 1'b0);
    doorbell(DescA, 1'b0);
    doorbell(DescA, 1'b0);
    wait (cfg_bus.job_active);
    repeat (300) @(posedge clk);
    apb_write(12'(REG_CTRL), 32'h1, 1'b0);
    if (!cfg_bus.stop) fail("stop not raised by abort");
    expect_reg(12'(REG_QUEUE_STATUS), 32'h0000_0008, 32'h0000_0007);
    wait_reports(1);
    check_report(0, seq, END_ABORTED, 0, 0, 0);
    hold_job = 1'b0;
    repeat (3000) @(posedge clk);
    if (reports.size() != 1) fail("discarded jobs were reported");
    expect_reg(12'(REG_IRQ_RAW), 32'h4, 32'h7);
    expect_reg(12'(REG_QUEUE_STATUS), 32'h0, 32'h3F);
    seq += 3;
    doorbell(DescA, 1'b0);
    wait_reports(2);
    check_report(1, seq, END_DONE, 0, 0, 0);
    seq++;

    // Warnings
    apb_write(12'(REG_IRQ_RAW), 32'h1F, 1'b0);
    @(posedge clk);
    warn_pulse <= 3'b100;
    @(posedge clk);
    warn_pulse <= 3'b000;
    repeat (2) @(posedge clk);
    expect_reg(12'(REG_WARN), 32'h0000_0800, '1);
    expect_reg(12'(REG_IRQ_RAW), 32'h10, '1);
    apb_write(12'(REG_IRQ_MASK), 32'h10, 1'b0);
    if (irq !== 1'b0) fail("masked warning raised irq");
    apb_write(12'(REG_WARN), 32'h0000_0800, 1'b0);
    expect_reg(12'(REG_WARN), 32'h0, '1);
    apb_write(12'(REG_IRQ_RAW), 32'h10, 1'b0);

    // Table loads cut short by read errors and by aborts
    for (int unsigned bad = 0; bad < 3; bad++) cancelled_load(1'b0, bad, 0, seq);
    for (int delay = 0; delay < 12; delay += 4) cancelled_load(1'b1, 0, delay, seq);

    // Aborts swept across the reader taking the first table command, which
    // comes three cycles before the first table read
    begin
      int first_read;
      int unused;
      abort_at(-1, first_read, seq);
      for (int offset = first_read - 6; offset <= first_read; offset++)
      abort_at(offset, unused, seq);
    end

    // Reset empties the report queue
    base_image(32'hF000_0000);
    put(`AFL_F(D_OUT_TARGETRECTLEFT), 256);
    for (int i = 0; i < ReportDepth + 1; i++) config_case(seq++, ERR_TARGET_RECT, 0, 0);
    expect_reg(12'(REG_QUEUE_STATUS), 32'h0800, 32'h0F00);
    expect_reg(12'(REG_REPORT_STATUS), 32'hC, 32'hC);
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    check_queue_head();
    expect_reg(12'(REG_QUEUE_STATUS), 0, '1);
    expect_reg(12'(REG_REPORT_STATUS), 0, '1);
    expect_reg(12'(REG_LAST_STATUS), 0, '1);

    $display("tb_afl_job_frontend: %0d cycles, %0d table writes", cycle, table_writes);
    if (errors == 0) $display("PASS");
    else $error("tb_afl_job_frontend: %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_job_frontend: watchdog expired");
  end

endmodule
