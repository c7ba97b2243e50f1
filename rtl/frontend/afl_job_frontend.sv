// Job front end
//
// Software rings the doorbell with a descriptor address. The descriptor of the
// job at the head of the queue is fetched into the pending bank and checked
// while the previous job runs. When that job has completed, the new job's
// tables are loaded and the pending bank is copied into the active bank in one
// cycle, which then holds still until the job completes.
module afl_job_frontend
  import afl_pkg::*;
  import afl_fe_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // APB
    input  logic                   [APB_AW-1:0] paddr,
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic                   [APB_DW-1:0] pwdata,
    input  logic                   [       3:0] pstrb,
    input  logic                   [       2:0] pprot,
    output logic                   [APB_DW-1:0] prdata,
    output logic                                pready,
    output logic                                pslverr,
    output logic                                irq,
    // Units
           afl_cfg_if.frontend                  cfg,
           afl_status_if.frontend               status,
           afl_rd_client_if.client              rd,
           afl_tbl_wr_if.loader                 tbl
);

  // Registers and queue
  logic doorbell_push;
  logic [ADDR_W-1:0] doorbell_addr;
  logic queue_full;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [SEQ_W-1:0] next_seq;
  logic head_valid;
  logic [ADDR_W-1:0] head_addr;
  logic [SEQ_W-1:0] head_seq;
  logic pop;
  logic flush;
  logic abort;
  logic discard;
  logic aborting;
  logic report_valid;
  afl_fe_report_t report;
  logic [31:0] cycle_count;
  logic [WARN_STAGES*3-1:0] warn_in;

  // Reader
  logic fetch_valid;
  logic fetch_ready;
  afl_fe_fetch_t fetch;
  logic table_cmd_valid;
  afl_fe_fetch_t table_cmd;
  logic reader_cmd_valid;
  afl_fe_fetch_t reader_cmd;
  logic reader_idle;
  logic reader_err;
  logic [SLOT_W-1:0] reader_err_slot;
  logic reader_err_slot_valid;
  logic clear_err;
  logic cancel;
  logic desc_wr_valid;
  logic [CHUNK_W-1:0] desc_wr_chunk;
  logic [AXI_DW-1:0] desc_wr_data;
  logic tbl_push_valid;
  logic [AXI_DW-1:0] tbl_push_data;
  afl_table_e tbl_push_table;
  logic [SLOT_W-1:0] tbl_push_slot;
  logic [TABLE_INDEX_W-1:0] tbl_push_word;
  logic tbl_pop;

  // Pending job
  logic [CHUNKS-1:0][AXI_DW-1:0] pending_q;
  afl_desc_t pending;
  logic check_start;
  logic check_done;
  logic check_fail;
  afl_err_code_e check_code;
  logic [SLOT_W-1:0] check_slot;
  logic check_slot_valid;
  logic surface_done;
  logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] surface_ids;
  logic tables_start;
  logic tables_busy;
  logic load;

  // Protection attributes carry no meaning here.
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  assign warn_in = {
    status.warn_output,
    status.warn_ocsc0,
    status.warn_blender,
    status.warn_bitp_csc1,
    status.warn_fitp_csc0,
    status.warn_unpack
  };

  afl_fe_apb_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .doorbell_push(doorbell_push),
      .doorbell_addr(doorbell_addr),
      .queue_full   (queue_full),
      .queue_count  (queue_count),
      .next_seq     (next_seq),
      .abort        (abort),
      .job_active   (cfg.job_active),
      .aborting     (aborting),
      .discard      (discard),
      .report_valid (report_valid),
      .report       (report),
      .cycle_count  (cycle_count),
      .warn_in      (warn_in)
  );

  afl_fe_doorbell u_doorbell (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (doorbell_push),
      .push_addr (doorbell_addr),
      .pop       (pop),
      .flush     (flush),
      .head_valid(head_valid),
      .head_addr (head_addr),
      .head_seq  (head_seq),
      .count     (queue_count),
      .full      (queue_full),
      .next_seq  (next_seq)
  );

  // A table load stops on an abort or on the first read error. A descriptor
  // fetch is not cancelled and always runs to its end.
  assign cancel = abort || reader_err;

  // Descriptor fetch and table reads never overlap.
  assign reader_cmd_valid = fetch_valid || table_cmd_valid;
  assign reader_cmd = fetch_valid ? fetch : table_cmd;

  afl_fe_reader u_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (reader_cmd_valid),
      .cmd_ready     (fetch_ready),
      .cmd           (reader_cmd),
      .cancel        (cancel),
      .rd            (rd),
      .desc_wr_valid (desc_wr_valid),
      .desc_wr_chunk (desc_wr_chunk),
      .desc_wr_data  (desc_wr_data),
      .tbl_push_valid(tbl_push_valid),
      .tbl_push_data (tbl_push_data),
      .tbl_push_table(tbl_push_table),
      .tbl_push_slot (tbl_push_slot),
      .tbl_push_word (tbl_push_word),
      .tbl_pop       (tbl_pop),
      .clear_err     (clear_err),
      .idle          (reader_idle),
      .err           (reader_err),
      .err_slot      (reader_err_slot),
      .err_slot_valid(reader_err_slot_valid)
  );

  // Pending bank
  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < CHUNKS; c++) begin
      if (desc_wr_valid && desc_wr_chunk == CHUNK_W'(c)) begin
        pending_q[c] <= desc_wr_data;
      end
    end
  end

  assign pending = afl_desc_t'(pending_q);

  afl_fe_cfg_check u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc      (pending),
      .start     (check_start),
      .done      (check_done),
      .fail      (check_fail),
      .code      (check_code),
      .slot      (check_slot),
      .slot_valid(check_slot_valid)
  );

  afl_fe_surface_ids u_surface_ids (
      .clk  (clk),
      .rst_n(rst_n),
      .desc (pending),
      .start(check_start),
      .done (surface_done),
      .ids  (surface_ids)
  );

  afl_fe_table_loader u_tables (
      .clk        (clk),
      .rst_n      (rst_n),
      .desc       (pending),
      .start      (tables_start),
      .cancel     (cancel),
      .busy       (tables_busy),
      .cmd_valid  (table_cmd_valid),
      .cmd_ready  (fetch_ready),
      .cmd        (table_cmd),
      .reader_idle(reader_idle),
      .push_valid (tbl_push_valid),
      .push_data  (tbl_push_data),
      .push_table (tbl_push_table),
      .push_slot  (tbl_push_slot),
      .push_word  (tbl_push_word),
      .pop        (tbl_pop),
      .tbl        (tbl)
  );

  afl_fe_job_ctrl u_ctrl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .head_valid           (head_valid),
      .head_addr            (head_addr),
      .head_seq             (head_seq),
      .queue_count          (queue_count),
      .pop                  (pop),
      .flush                (flush),
      .abort                (abort),
      .fetch_valid          (fetch_valid),
      .fetch_ready          (fetch_ready),
      .fetch                (fetch),
      .reader_idle          (reader_idle),
      .reader_err           (reader_err),
      .reader_err_slot      (reader_err_slot),
      .reader_err_slot_valid(reader_err_slot_valid),
      .clear_err            (clear_err),
      .check_start          (check_start),
      .check_done           (check_done),
      .check_fail           (check_fail),
      .check_code           (check_code),
      .check_slot           (check_slot),
      .check_slot_valid     (check_slot_valid),
      .surface_done         (surface_done),
      .tables_start         (tables_start),
      .tables_busy          (tables_busy),
      .pending_tag          (pending.header.job_tag),
      .load                 (load),
      .job_start            (cfg.job_start),
      .job_active           (cfg.job_active),
      .stop                 (cfg.stop),
      .status               (status),
      .report_valid         (report_valid),
      .report               (report),
      .discard              (discard),
      .aborting             (aborting),
      .cycle_count          (cycle_count)
  );

  // Active bank, loaded only between jobs
  always_ff @(posedge clk) begin
    if (load) begin
      cfg.cfg        <= pending;
      cfg.surface_id <= surface_ids;
    end
  end

endmodule
