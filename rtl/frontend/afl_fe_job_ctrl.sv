// Job control
//
// The pending side takes the head of the doorbell queue through descriptor
// fetch, checks and surface ids, then waits until the running job has
// completed, so a failed job is reported in doorbell order. A good job has its
// tables loaded and then becomes active, which loads the active bank. The
// active side counts cycles, turns errors and abort into stop, and detects
// completion.
module afl_fe_job_ctrl
  import afl_pkg::*;
  import afl_fe_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Doorbell queue
    input  logic                                      head_valid,
    input  logic                  [       ADDR_W-1:0] head_addr,
    input  logic                  [        SEQ_W-1:0] head_seq,
    input  logic                  [QUEUE_COUNT_W-1:0] queue_count,
    output logic                                      pop,
    output logic                                      flush,
    input  logic                                      abort,
    // Descriptor fetch
    output logic                                      fetch_valid,
    input  logic                                      fetch_ready,
    output afl_fe_fetch_t                             fetch,
    input  logic                                      reader_idle,
    input  logic                                      reader_err,
    input  logic                  [       SLOT_W-1:0] reader_err_slot,
    input  logic                                      reader_err_slot_valid,
    output logic                                      clear_err,
    // Checks, surface ids and tables
    output logic                                      check_start,
    input  logic                                      check_done,
    input  logic                                      check_fail,
    input  afl_err_code_e                             check_code,
    input  logic                  [       SLOT_W-1:0] check_slot,
    input  logic                                      check_slot_valid,
    input  logic                                      surface_done,
    output logic                                      tables_start,
    input  logic                                      tables_busy,
    input  logic                  [             31:0] pending_tag,
    // Active job
    output logic                                      load,
    output logic                                      job_start,
    output logic                                      job_active,
    output logic                                      stop,
           afl_status_if.frontend                     status,
    // Register file
    output logic                                      report_valid,
    output afl_fe_report_t                            report,
    output logic                                      discard,
    output logic                                      aborting,
    output logic                  [             31:0] cycle_count
);

  typedef enum logic [2:0] {
    PEND_IDLE,
    PEND_REQUEST,
    PEND_FETCH,
    PEND_CHECK,
    PEND_READY,
    PEND_TABLES,
    PEND_DRAIN
  } pend_state_e;

  typedef enum logic [1:0] {
    CAUSE_NONE,
    CAUSE_ABORT,
    CAUSE_READ,
    CAUSE_WRITE
  } cause_e;

  pend_state_e state_q;
  logic check_seen_q;
  logic surface_seen_q;
  logic fail_q;
  afl_err_code_e fail_code_q;
  logic [SLOT_W-1:0] fail_slot_q;
  logic fail_slot_valid_q;
  logic [ADDR_W-1:0] fetch_addr_q;
  logic pending_report;
  logic table_fail;

  logic job_start_q;
  logic job_active_q;
  logic stop_q;
  cause_e cause_q;
  logic [SEQ_W-1:0] active_seq_q;
  logic [31:0] active_tag_q;
  logic [31:0] cycles_q;
  logic [31:0] drained_q;
  logic idle_now;
  logic idle_q;
  logic complete;
  logic aborting_q;

  // -------------------------------------------------------------------------
  // Pending job
  // -------------------------------------------------------------------------
  assign pending_report = (state_q == PEND_READY && !job_active_q && fail_q) ||
      (state_q == PEND_TABLES && !tables_busy && reader_err);
  assign table_fail = state_q == PEND_TABLES && !tables_busy && reader_err;
  assign load = state_q == PEND_TABLES && !tables_busy && !reader_err && !abort;
  assign tables_start = state_q == PEND_READY && !job_active_q && !fail_q && !abort;
  assign check_start = state_q == PEND_FETCH && reader_idle && !reader_err && !abort;
  assign clear_err = state_q == PEND_IDLE || tables_start;
  assign pop = !abort && (load || pending_report);
  assign flush = abort;
  assign discard = abort && queue_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= PEND_IDLE;
      check_seen_q   <= 1'b0;
      surface_seen_q <= 1'b0;
      fail_q         <= 1'b0;
    end else if (abort && state_q != PEND_IDLE) begin
      state_q <= PEND_DRAIN;
    end else begin
      case (state_q)
        PEND_IDLE: begin
          if (head_valid && !abort) begin
            state_q <= PEND_REQUEST;
          end
        end
        PEND_REQUEST: begin
          if (fetch_ready) begin
            state_q <= PEND_FETCH;
          end
        end
        PEND_FETCH: begin
          if (reader_idle) begin
            state_q        <= reader_err ? PEND_READY : PEND_CHECK;
            fail_q         <= reader_err;
            check_seen_q   <= 1'b0;
            surface_seen_q <= 1'b0;
          end
        end
        PEND_CHECK: begin
          if (check_done) begin
            check_seen_q <= 1'b1;
            fail_q       <= check_fail;
          end
          if (surface_done) begin
            surface_seen_q <= 1'b1;
          end
          if ((check_seen_q || check_done) && (surface_seen_q || surface_done)) begin
            state_q <= PEND_READY;
          end
        end
        PEND_READY: begin
          if (!job_active_q) begin
            state_q <= fail_q ? PEND_IDLE : PEND_TABLES;
          end
        end
        PEND_TABLES: begin
          if (!tables_busy) begin
            state_q <= PEND_IDLE;
          end
        end
        PEND_DRAIN: begin
          if (reader_idle && !tables_busy) begin
            state_q <= PEND_IDLE;
          end
        end
        default: state_q <= PEND_IDLE;
      endcase
    end
  end

  // Failure of the pending job
  always_ff @(posedge clk) begin
    if (state_q == PEND_FETCH && reader_idle) begin
      fail_code_q       <= ERR_DESC_BUS;
      fail_slot_q       <= '0;
      fail_slot_valid_q <= 1'b0;
    end else if (state_q == PEND_CHECK && check_done) begin
      fail_code_q       <= check_code;
      fail_slot_q       <= check_slot;
      fail_slot_valid_q <= check_slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == PEND_IDLE) begin
      fetch_addr_q <= head_addr;
    end
  end

  assign fetch_valid = state_q == PEND_REQUEST;
  assign fetch.addr = fetch_addr_q;
  assign fetch.bytes = FETCH_BYTES_W'(DESC_BYTES);
  assign fetch.kind = FETCH_DESC;
  assign fetch.table_id = TABLE_EOTF;
  assign fetch.slot = '0;

  // -------------------------------------------------------------------------
  // Active job
  // -------------------------------------------------------------------------
  assign idle_now = status.sched_done && drained_q == status.tiles_issued && status.wr_idle &&
      status.rd_pixel_idle && status.tnr_idle;
  assign complete = job_active_q && !job_start_q && idle_now && idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_start_q  <= 1'b0;
      job_active_q <= 1'b0;
      stop_q       <= 1'b0;
      cause_q      <= CAUSE_NONE;
      idle_q       <= 1'b0;
      cycles_q     <= '0;
      drained_q    <= '0;
    end else begin
      job_start_q <= load;
      idle_q      <= job_active_q && !job_start_q && idle_now;
      if (load) begin
        job_active_q <= 1'b1;
        stop_q       <= 1'b0;
        cause_q      <= CAUSE_NONE;
        cycles_q     <= 32'd1;
        drained_q    <= '0;
      end else if (complete) begin
        job_active_q <= 1'b0;
        stop_q       <= 1'b0;
      end else if (job_active_q) begin
        if (cycles_q != '1) begin
          cycles_q <= cycles_q + 1'b1;
        end
        if (status.tile_drained) begin
          drained_q <= drained_q + 1'b1;
        end
        if (!stop_q && (abort || status.rd_err || status.wr_err)) begin
          stop_q  <= 1'b1;
          cause_q <= abort ? CAUSE_ABORT : status.rd_err ? CAUSE_READ : CAUSE_WRITE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      active_seq_q <= head_seq;
      active_tag_q <= pending_tag;
    end
  end

  // Abort in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborting_q <= 1'b0;
    end else if (abort) begin
      aborting_q <= 1'b1;
    end else if ((!job_active_q || complete) && state_q != PEND_DRAIN) begin
      aborting_q <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Reports
  // -------------------------------------------------------------------------
  always_comb begin
    report = '0;
    if (complete) begin
      report.seq    = active_seq_q;
      report.tag    = active_tag_q;
      report.cycles = cycles_q;
      case (cause_q)
        CAUSE_NONE:  report.end_state = END_DONE;
        CAUSE_ABORT: report.end_state = END_ABORTED;
        CAUSE_READ: begin
          report.end_state = END_BUS_ERR;
          report.code      = ERR_READ_BUS;
        end
        CAUSE_WRITE: begin
          report.end_state = END_BUS_ERR;
          report.code      = ERR_WRITE_BUS;
        end
        default:     report.end_state = END_DONE;
      endcase
    end else begin
      report.seq = head_seq;
      report.tag = pending_tag;
      if (table_fail) begin
        report.end_state  = END_BUS_ERR;
        report.code       = ERR_TABLE_BUS;
        report.slot       = reader_err_slot_valid ? reader_err_slot : '0;
        report.slot_valid = reader_err_slot_valid;
      end else begin
        report.end_state  = fail_code_q == ERR_DESC_BUS ? END_BUS_ERR : END_CONFIG_ERR;
        report.code       = fail_code_q;
        report.slot       = fail_slot_q;
        report.slot_valid = fail_slot_valid_q;
      end
    end
  end

  assign report_valid = complete || (pending_report && !abort);
  assign job_start = job_start_q;
  assign job_active = job_active_q;
  assign stop = stop_q;
  assign aborting = aborting_q;
  assign cycle_count = cycles_q;

endmodule
