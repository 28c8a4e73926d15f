// ============================================================================
// ow_fmap.sv : failure map
// ============================================================================

module ow_fmap
  import ow_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               bist_rst_n,
          ow_cfg_if.unit      cfg,
          ow_run_if.fmap      run,
          ow_cmp_if.sink      result,
          ow_werr_if.sink     werr,
          ow_fmap_ctl_if.fmap ctl
);

  localparam int unsigned STAT_W = 32;

  // Row bitmap, 4,096 rows of 16 banks in 64-bit words
  localparam int unsigned BANKS = 1 << (BG_W + BA_W);
  localparam int unsigned BITMAP_ROWS = 4096;
  localparam int unsigned BITMAP_WORD_W = 64;
  localparam int unsigned BITMAP_WORD_IDX_W = $clog2(BITMAP_ROWS * BANKS / BITMAP_WORD_W);
  localparam int unsigned BANK_COUNT_W = $clog2(BITMAP_ROWS + 1);

  // Either reset empties the log and clears the counters, and a run start
  // does the same.
  logic state_rst_n;
  logic clear;

  assign state_rst_n = rst_n && bist_rst_n;
  assign clear       = run.run_start;

  // ==========================================================================
  // Input register
  // ==========================================================================
  // The map takes one read a cycle and never stalls the compare.
  logic     in_valid;
  logic     in_error;
  logic     in_fail;
  logic     in_fail_flag;
  compare_t in_read;

  assign result.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!state_rst_n || clear) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= result.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result.valid) begin
      in_fail_flag <= result.fail;
      in_read      <= result.result;
    end
  end

  assign in_error = (in_read.kind == REC_RESP_ERR);
  assign in_fail  = in_fail_flag && !in_error;

  // ==========================================================================
  // Read counters
  // ==========================================================================
  logic [STAT_W-1:0] read_count;
  logic [STAT_W-1:0] fail_count;
  logic [STAT_W-1:0] read_err_count;
  logic              data_fail;
  logic              read_error;

  assign data_fail  = in_valid && in_fail;
  assign read_error = in_valid && in_error;

  always_ff @(posedge clk) begin
    if (!state_rst_n || clear) begin
      read_count     <= '0;
      fail_count     <= '0;
      read_err_count <= '0;
    end else begin
      if (in_valid && !(&read_count)) begin
        read_count <= read_count + 1'b1;
      end
      if (data_fail && !(&fail_count)) begin
        fail_count <= fail_count + 1'b1;
      end
      if (read_error && !(&read_err_count)) begin
        read_err_count <= read_err_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Lanes, columns and rows
  // ==========================================================================
  logic [              DQ_LANES-1:0] new_storm_lanes;
  logic                              fresh_lane;
  logic                              col_before;
  logic                              col_new;
  logic                              row_before;
  logic                              row_new;
  logic [              DQ_IDX_W-1:0] dq_index;
  logic [             COUNTER_W-1:0] dq_count;
  logic [                 COL_W-1:0] col_index;
  logic [             COUNTER_W-1:0] col_count;
  logic [$clog2(ROW_TABLE_SIZE)-1:0] row_index;
  logic                              row_valid;
  logic [             ROW_KEY_W-1:0] row_key;
  logic [             COUNTER_W-1:0] row_fails;
  logic [              DQ_LANES-1:0] masked_lanes;
  logic [                 COL_W-1:0] class_column;
  logic [             COUNTER_W-1:0] class_column_count;
  logic [             ROW_KEY_W-1:0] class_row_key;
  logic                              class_row_hit;
  logic [             COUNTER_W-1:0] class_row_fails;

  ow_fmap_lanes u_lanes (
      .clk       (clk),
      .rst_n     (state_rst_n),
      .clear     (clear),
      .update    (data_fail),
      .dq_mask   (in_read.dq_mask),
      .lane_qual (in_read.lane_qual),
      .threshold (cfg.lane_threshold),
      .new_storm (new_storm_lanes),
      .fresh_lane(fresh_lane),
      .masked    (masked_lanes),
      .read_index(dq_index),
      .read_count(dq_count)
  );

  ow_fmap_cols u_cols (
      .clk         (clk),
      .rst_n       (state_rst_n),
      .clear       (clear),
      .update      (data_fail),
      .column      (in_read.phys.col),
      .threshold   (cfg.col_threshold),
      .storm_before(col_before),
      .storm_new   (col_new),
      .read_index  (col_index),
      .read_count  (col_count),
      .class_index (class_column),
      .class_count (class_column_count)
  );

  ow_fmap_rowtab u_rowtab (
      .clk         (clk),
      .rst_n       (state_rst_n),
      .clear       (clear),
      .update      (data_fail),
      .row_key     ({in_read.phys.rank, in_read.phys.bg, in_read.phys.ba, in_read.phys.row}),
      .threshold   (cfg.row_threshold),
      .storm_before(row_before),
      .storm_new   (row_new),
      .read_index  (row_index),
      .read_valid  (row_valid),
      .read_key    (row_key),
      .read_fails  (row_fails),
      .class_key   (class_row_key),
      .class_hit   (class_row_hit),
      .class_fails (class_row_fails)
  );

  // ==========================================================================
  // Record stage
  // ==========================================================================
  logic        log_valid;
  logic        log_error;
  logic        log_fail;
  logic        log_fresh_lane;
  logic        log_row_before;
  logic        log_col_before;
  log_record_t log_record;
  log_record_t next_record;

  always_comb begin
    next_record             = '0;
    next_record.kind        = in_error ? REC_RESP_ERR : REC_DATA_FAIL;
    next_record.resp        = in_read.resp;
    next_record.element     = in_read.element;
    next_record.op          = in_read.op;
    next_record.iteration   = in_read.iteration;
    next_record.fault_class = CLASS_NONE;
    next_record.phys        = in_read.phys;
    if (!in_error) begin
      next_record.row_storm   = row_new;
      next_record.col_storm   = col_new;
      next_record.beat_mask   = in_read.beat_mask;
      next_record.dq_mask     = in_read.dq_mask;
      next_record.storm_lanes = new_storm_lanes;
    end
  end

  always_ff @(posedge clk) begin
    if (!state_rst_n || clear) begin
      log_valid <= 1'b0;
    end else begin
      log_valid <= in_valid && (in_error || in_fail);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      log_error      <= in_error;
      log_fail       <= in_fail;
      log_fresh_lane <= fresh_lane;
      log_row_before <= row_before;
      log_col_before <= col_before;
      log_record     <= next_record;
    end
  end

  // ==========================================================================
  // Log
  // ==========================================================================
  logic [  LOG_IDX_W:0] log_count;
  logic [   STAT_W-1:0] log_dropped;
  logic [   STAT_W-1:0] suppressed;
  logic                 log_busy;
  logic                 log_request;
  logic [LOG_IDX_W-1:0] log_index;
  logic                 log_grant;
  logic [ RECORD_W-1:0] log_read_record;
  logic                 class_read;
  logic [LOG_IDX_W-1:0] class_read_index;
  logic [ RECORD_W-1:0] class_read_record;
  logic                 class_write;
  logic [LOG_IDX_W-1:0] class_write_index;
  logic [ RECORD_W-1:0] class_write_record;

  ow_fmap_log u_log (
      .clk               (clk),
      .rst_n             (state_rst_n),
      .clear             (clear),
      .in_valid          (log_valid),
      .in_error          (log_error),
      .in_fail           (log_fail),
      .in_fresh_lane     (log_fresh_lane),
      .in_row_before     (log_row_before),
      .in_col_before     (log_col_before),
      .in_record         (log_record),
      .log_count         (log_count),
      .dropped           (log_dropped),
      .suppressed        (suppressed),
      .log_full          (ctl.log_full),
      .ev_log_full       (ctl.ev_log_full),
      .busy              (log_busy),
      .read_request      (log_request),
      .read_index        (log_index),
      .read_grant        (log_grant),
      .read_record       (log_read_record),
      .class_read        (class_read),
      .class_read_index  (class_read_index),
      .class_read_record (class_read_record),
      .class_write       (class_write),
      .class_write_index (class_write_index),
      .class_write_record(class_write_record)
  );

  // ==========================================================================
  // Write errors
  // ==========================================================================
  logic [    STAT_W-1:0] write_err_count;
  logic                  werr_valid;
  logic [ BIST_ID_W-1:0] werr_id;
  logic [           1:0] werr_resp;
  logic [AXI_ADDR_W-1:0] werr_addr;

  ow_fmap_werr u_werr (
      .clk           (clk),
      .rst_n         (state_rst_n),
      .clear         (clear),
      .in_valid      (werr.valid),
      .in_id         (werr.id),
      .in_resp       (werr.resp),
      .in_addr       (werr.addr),
      .count         (write_err_count),
      .captured      (werr_valid),
      .first_id      (werr_id),
      .first_resp    (werr_resp),
      .first_addr    (werr_addr),
      .ev_write_error(ctl.ev_write_error)
  );

  // ==========================================================================
  // Row bitmap
  // ==========================================================================
  logic [           STAT_W-1:0] bitmap_overflow;
  logic [     BANK_COUNT_W-1:0] bank_count      [BANKS];
  logic                         bitmap_request;
  logic [BITMAP_WORD_IDX_W-1:0] bitmap_word;
  logic [    BITMAP_WORD_W-1:0] bitmap_data;
  logic                         bitmap_busy;

  ow_fmap_bitmap u_bitmap (
      .clk             (clk),
      .rst_n           (state_rst_n),
      .clear           (clear),
      .update          (data_fail),
      .rank            (in_read.phys.rank),
      .bank_group      (in_read.phys.bg),
      .bank            (in_read.phys.ba),
      .row             (in_read.phys.row),
      .window_rank     (cfg.bitmap_rank),
      .window_row_first(cfg.bitmap_row_first),
      .overflow_count  (bitmap_overflow),
      .overflow        (ctl.bitmap_overflow),
      .ev_overflow     (ctl.ev_bitmap_overflow),
      .bank_count      (bank_count),
      .read_request    (bitmap_request),
      .read_word       (bitmap_word),
      .read_data       (bitmap_data),
      .busy            (bitmap_busy)
  );

  // ==========================================================================
  // Classifier
  // ==========================================================================
  ow_fmap_classify #(
      .BANKS       (BANKS),
      .BANK_COUNT_W(BANK_COUNT_W)
  ) u_classify (
      .clk           (clk),
      .rst_n         (state_rst_n),
      .clear         (clear),
      .start         (ctl.classify),
      .log_count     (log_count),
      .lane_threshold(cfg.lane_threshold),
      .row_threshold (cfg.row_threshold),
      .col_threshold (cfg.col_threshold),
      .bitmap_rank   (cfg.bitmap_rank),
      .masked_lanes  (masked_lanes),
      .bank_count    (bank_count),
      .column        (class_column),
      .column_count  (class_column_count),
      .row_key       (class_row_key),
      .row_hit       (class_row_hit),
      .row_fails     (class_row_fails),
      .read_hold     (log_request),
      .read_valid    (class_read),
      .read_index    (class_read_index),
      .read_record   (class_read_record),
      .write_valid   (class_write),
      .write_index   (class_write_index),
      .write_record  (class_write_record),
      .busy          (ctl.classify_busy)
  );

  // ==========================================================================
  // Register reads
  // ==========================================================================
  // Register reads keep the block reset only, so a soft reset never drops a
  // read in progress.
  ow_fmap_regs #(
      .BITMAP_WORD_W    (BITMAP_WORD_W),
      .BITMAP_WORD_IDX_W(BITMAP_WORD_IDX_W)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_req         (ctl.rd_req),
      .rd_addr        (ctl.rd_addr),
      .rd_ack         (ctl.rd_ack),
      .rd_data        (ctl.rd_data),
      .log_count      (log_count),
      .log_dropped    (log_dropped),
      .suppressed     (suppressed),
      .read_err_count (read_err_count),
      .write_err_count(write_err_count),
      .werr_valid     (werr_valid),
      .werr_id        (werr_id),
      .werr_resp      (werr_resp),
      .werr_addr      (werr_addr),
      .read_count     (read_count),
      .fail_count     (fail_count),
      .bitmap_overflow(bitmap_overflow),
      .dq_index       (dq_index),
      .dq_count       (dq_count),
      .col_index      (col_index),
      .col_count      (col_count),
      .row_index      (row_index),
      .row_valid      (row_valid),
      .row_key        (row_key),
      .row_fails      (row_fails),
      .log_request    (log_request),
      .log_index      (log_index),
      .log_grant      (log_grant),
      .log_record     (log_read_record),
      .bitmap_request (bitmap_request),
      .bitmap_word    (bitmap_word),
      .bitmap_data    (bitmap_data)
  );

  // ==========================================================================
  // Busy
  // ==========================================================================
  // A result in flight between the units is covered by cmp_busy, so the busy
  // flag stays a register output.
  assign run.fmap_busy = in_valid || log_valid || log_busy || bitmap_busy;

endmodule
