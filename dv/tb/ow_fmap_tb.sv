// ============================================================================
// ow_fmap_tb.sv : flat-port wrapper around ow_fmap
// ============================================================================

module ow_fmap_tb
  import ow_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic bist_rst_n,

    // Configuration and run control
    input  logic [THRESHOLD_W-1:0] cfg_lane_threshold,
    input  logic [THRESHOLD_W-1:0] cfg_row_threshold,
    input  logic [THRESHOLD_W-1:0] cfg_col_threshold,
    input  logic [     RANK_W-1:0] cfg_bitmap_rank,
    input  logic [      ROW_W-1:0] cfg_bitmap_row_first,
    input  logic                   run_start,
    output logic                   fmap_busy,

    // Compare results
    input  logic                  res_valid,
    output logic                  res_ready,
    input  logic                  res_fail,
    input  logic [           1:0] res_kind,
    input  logic [           1:0] res_resp,
    input  logic [    PHYS_W-1:0] res_phys,
    input  logic [PROG_IDX_W-1:0] res_element,
    input  logic [  OP_IDX_W-1:0] res_op,
    input  logic [    ITER_W-1:0] res_iteration,
    input  logic [ DDR_BEATS-1:0] res_beat_mask,
    input  logic [  DQ_LANES-1:0] res_dq_mask,
    input  logic [  DQ_LANES-1:0] res_lane_qual,

    // Write errors
    input logic                  werr_valid,
    input logic [ BIST_ID_W-1:0] werr_id,
    input logic [           1:0] werr_resp,
    input logic [AXI_ADDR_W-1:0] werr_addr,

    // Register reads and events
    input  logic                  rd_req,
    input  logic [APB_ADDR_W-1:0] rd_addr,
    output logic                  rd_ack,
    output logic [          31:0] rd_data,
    input  logic                  classify,
    output logic                  log_full,
    output logic                  bitmap_overflow,
    output logic                  classify_busy,
    output logic                  ev_log_full,
    output logic                  ev_write_error,
    output logic                  ev_bitmap_overflow
);

  ow_cfg_if cfg ();
  ow_run_if run ();
  ow_cmp_if result ();
  ow_werr_if werr ();
  ow_fmap_ctl_if ctl ();

  // ==========================================================================
  // Configuration and run control
  // ==========================================================================
  assign cfg.mode                = MODE_OFFLINE;
  assign cfg.seed                = '0;
  assign cfg.bg_word             = '0;
  assign cfg.geometry            = '0;
  assign cfg.ranges              = '0;
  assign cfg.map                 = '0;
  assign cfg.diag_index          = '0;
  assign cfg.weight_tm           = '0;
  assign cfg.weight_cpu          = '0;
  assign cfg.share               = '0;
  assign cfg.lane_threshold      = cfg_lane_threshold;
  assign cfg.row_threshold       = cfg_row_threshold;
  assign cfg.col_threshold       = cfg_col_threshold;
  assign cfg.bitmap_rank         = cfg_bitmap_rank;
  assign cfg.bitmap_row_first    = cfg_bitmap_row_first;
  assign cfg.windows             = '0;
  assign cfg.window_commit       = 1'b0;

  assign run.run_start           = run_start;
  assign run.run_active          = 1'b0;
  assign run.halt                = 1'b0;
  assign run.issue_idle          = 1'b1;
  assign run.cmp_busy            = 1'b0;
  assign run.mission_drained     = 1'b0;
  assign run.fatal               = 1'b0;
  assign run.fatal_code          = ERR_NONE;
  assign fmap_busy               = run.fmap_busy;

  // ==========================================================================
  // Results, write errors and register reads
  // ==========================================================================
  assign result.valid            = res_valid;
  assign res_ready               = result.ready;
  assign result.fail             = res_fail;
  assign result.result.kind      = record_type_e'(res_kind);
  assign result.result.resp      = res_resp;
  assign result.result.phys      = phys_t'(res_phys);
  assign result.result.element   = res_element;
  assign result.result.op        = res_op;
  assign result.result.iteration = res_iteration;
  assign result.result.beat_mask = res_beat_mask;
  assign result.result.dq_mask   = res_dq_mask;
  assign result.result.lane_qual = res_lane_qual;

  assign werr.valid              = werr_valid;
  assign werr.id                 = werr_id;
  assign werr.resp               = werr_resp;
  assign werr.addr               = werr_addr;

  assign ctl.rd_req              = rd_req;
  assign ctl.rd_addr             = rd_addr;
  assign ctl.classify            = classify;
  assign rd_ack                  = ctl.rd_ack;
  assign rd_data                 = ctl.rd_data;
  assign log_full                = ctl.log_full;
  assign bitmap_overflow         = ctl.bitmap_overflow;
  assign classify_busy           = ctl.classify_busy;
  assign ev_log_full             = ctl.ev_log_full;
  assign ev_write_error          = ctl.ev_write_error;
  assign ev_bitmap_overflow      = ctl.ev_bitmap_overflow;

  ow_fmap u_fmap (
      .clk       (clk),
      .rst_n     (rst_n),
      .bist_rst_n(bist_rst_n),
      .cfg       (cfg.unit),
      .run       (run.fmap),
      .result    (result.sink),
      .werr      (werr.sink),
      .ctl       (ctl.fmap)
  );

endmodule
