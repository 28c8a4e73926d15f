// ============================================================================
// ow_cmp_tb.sv : flat-port wrapper around ow_cmp and ow_datagen
// ============================================================================

module ow_cmp_tb
  import ow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [        63:0] cfg_seed,
    input logic [DQ_LANES-1:0] cfg_bg_word,

    // Standalone generator
    input  logic                gen_in_valid,
    input  logic [  PHYS_W-1:0] gen_phys,
    input  logic [         2:0] gen_background,
    input  logic                gen_invert,
    input  logic [        63:0] gen_seed,
    input  logic [DQ_LANES-1:0] gen_bg_word,
    input  logic [        15:0] gen_in_tag,
    output logic                gen_out_valid,
    output logic [ BURST_W-1:0] gen_out_data,
    output logic [        15:0] gen_out_tag,

    // Decoded read return
    input  logic                   ret_valid,
    output logic                   ret_ready,
    input  logic [     PHYS_W-1:0] ret_phys,
    input  logic [ PROG_IDX_W-1:0] ret_element,
    input  logic [   OP_IDX_W-1:0] ret_op,
    input  logic [     ITER_W-1:0] ret_iteration,
    input  logic [            2:0] ret_background,
    input  logic                   ret_invert,
    input  logic [            1:0] ret_resp,
    input  logic [AXI_CHECK_W-1:0] ret_check,
    input  logic [ AXI_DATA_W-1:0] ret_data,

    // Compare result
    output logic                  res_valid,
    input  logic                  res_ready,
    output logic                  res_fail,
    output logic [           1:0] res_kind,
    output logic [           1:0] res_resp,
    output logic [    PHYS_W-1:0] res_phys,
    output logic [PROG_IDX_W-1:0] res_element,
    output logic [  OP_IDX_W-1:0] res_op,
    output logic [    ITER_W-1:0] res_iteration,
    output logic [ DDR_BEATS-1:0] res_beat_mask,
    output logic [  DQ_LANES-1:0] res_dq_mask,
    output logic [  DQ_LANES-1:0] res_lane_qual,

    // Run control
    input  logic run_start,
    output logic cmp_busy
);

  // ==========================================================================
  // Standalone generator
  // ==========================================================================
  ow_datagen #(
      .TAG_W(16)
  ) u_datagen (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (gen_in_valid),
      .phys      (phys_t'(gen_phys)),
      .background(background_e'(gen_background)),
      .invert    (gen_invert),
      .seed      (gen_seed),
      .bg_word   (gen_bg_word),
      .in_tag    (gen_in_tag),
      .out_valid (gen_out_valid),
      .out_data  (gen_out_data),
      .out_tag   (gen_out_tag)
  );

  // ==========================================================================
  // Compare
  // ==========================================================================
  ow_cfg_if cfg ();
  ow_run_if run ();
  ow_rdec_if ret ();
  ow_cmp_if result ();

  assign cfg.mode             = MODE_OFFLINE;
  assign cfg.seed             = cfg_seed;
  assign cfg.bg_word          = cfg_bg_word;
  assign cfg.geometry         = '0;
  assign cfg.ranges           = '0;
  assign cfg.map              = '0;
  assign cfg.diag_index       = '0;
  assign cfg.weight_tm        = '0;
  assign cfg.weight_cpu       = '0;
  assign cfg.share            = '0;
  assign cfg.lane_threshold   = '0;
  assign cfg.row_threshold    = '0;
  assign cfg.col_threshold    = '0;
  assign cfg.bitmap_rank      = '0;
  assign cfg.bitmap_row_first = '0;
  assign cfg.windows          = '0;
  assign cfg.window_commit    = 1'b0;

  assign run.run_start        = run_start;
  assign run.run_active       = 1'b0;
  assign run.halt             = 1'b0;
  assign run.issue_idle       = 1'b1;
  assign run.fmap_busy        = 1'b0;
  assign run.mission_drained  = 1'b0;
  assign run.fatal            = 1'b0;
  assign run.fatal_code       = ERR_NONE;
  assign cmp_busy             = run.cmp_busy;

  assign ret.valid            = ret_valid;
  assign ret_ready            = ret.ready;
  assign ret.ret.phys         = phys_t'(ret_phys);
  assign ret.ret.element      = ret_element;
  assign ret.ret.op           = ret_op;
  assign ret.ret.iteration    = ret_iteration;
  assign ret.ret.background   = background_e'(ret_background);
  assign ret.ret.invert       = ret_invert;
  assign ret.ret.resp         = ret_resp;
  assign ret.ret.check        = ret_check;
  assign ret.ret.data         = ret_data;

  assign res_valid            = result.valid;
  assign result.ready         = res_ready;
  assign res_fail             = result.fail;
  assign res_kind             = result.result.kind;
  assign res_resp             = result.result.resp;
  assign res_phys             = result.result.phys;
  assign res_element          = result.result.element;
  assign res_op               = result.result.op;
  assign res_iteration        = result.result.iteration;
  assign res_beat_mask        = result.result.beat_mask;
  assign res_dq_mask          = result.result.dq_mask;
  assign res_lane_qual        = result.result.lane_qual;

  ow_cmp u_cmp (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.unit),
      .run   (run.cmp),
      .ret   (ret.sink),
      .result(result.source)
  );

endmodule
