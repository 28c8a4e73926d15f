// ============================================================================
// ow_issue_tb.sv : flat-port wrapper around ow_issue
// ============================================================================

module ow_issue_tb
  import ow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [        63:0] seed,
    input logic [DQ_LANES-1:0] bg_word,

    // Run control
    input  logic halt,
    output logic issue_idle,

    // Steps
    input  logic                  step_valid,
    output logic                  step_ready,
    input  logic [    PHYS_W-1:0] step_phys,
    input  logic [AXI_ADDR_W-1:0] step_addr,
    input  logic [ 2*MAX_OPS-1:0] step_ops,
    input  logic [           2:0] step_op_count,
    input  logic [           2:0] step_background,
    input  logic [PROG_IDX_W-1:0] step_element,
    input  logic [    ITER_W-1:0] step_iteration,
    input  logic                  step_fence,
    input  logic                  step_row_order,

    // AXI
    output logic                   ar_valid,
    input  logic                   ar_ready,
    output logic [  BIST_ID_W-1:0] ar_id,
    output logic [ AXI_ADDR_W-1:0] ar_addr,
    output logic                   aw_valid,
    input  logic                   aw_ready,
    output logic [  BIST_ID_W-1:0] aw_id,
    output logic [ AXI_ADDR_W-1:0] aw_addr,
    output logic                   w_valid,
    input  logic                   w_ready,
    output logic [ AXI_DATA_W-1:0] w_data,
    output logic [AXI_CHECK_W-1:0] w_check,
    input  logic                   r_valid,
    output logic                   r_ready,
    input  logic [  BIST_ID_W-1:0] r_id,
    input  logic [ AXI_DATA_W-1:0] r_data,
    input  logic [AXI_CHECK_W-1:0] r_check,
    input  logic [            1:0] r_resp,
    input  logic                   r_last,
    input  logic                   b_valid,
    output logic                   b_ready,
    input  logic [  BIST_ID_W-1:0] b_id,
    input  logic [            1:0] b_resp,

    // Read return
    output logic                   ret_valid,
    output logic [ AXI_ADDR_W-1:0] ret_addr,
    output logic [ PROG_IDX_W-1:0] ret_element,
    output logic [   OP_IDX_W-1:0] ret_op,
    output logic [     ITER_W-1:0] ret_iteration,
    output logic [            2:0] ret_background,
    output logic                   ret_invert,
    output logic [            1:0] ret_resp,
    output logic [AXI_CHECK_W-1:0] ret_check,
    output logic [ AXI_DATA_W-1:0] ret_data,

    // Write errors
    output logic                  werr_valid,
    output logic [ BIST_ID_W-1:0] werr_id,
    output logic [           1:0] werr_resp,
    output logic [AXI_ADDR_W-1:0] werr_addr
);

  ow_cfg_if cfg ();
  ow_run_if run ();
  ow_step_if step_bus ();
  ow_bist_axi_if axi ();
  ow_rret_if ret_bus ();
  ow_werr_if werr ();

  // ==========================================================================
  // Configuration and run control
  // ==========================================================================
  assign cfg.mode                 = MODE_OFFLINE;
  assign cfg.seed                 = seed;
  assign cfg.bg_word              = bg_word;
  assign cfg.geometry             = '0;
  assign cfg.ranges               = '0;
  assign cfg.map                  = '0;
  assign cfg.diag_index           = '0;
  assign cfg.weight_tm            = '0;
  assign cfg.weight_cpu           = '0;
  assign cfg.share                = '0;
  assign cfg.lane_threshold       = '0;
  assign cfg.row_threshold        = '0;
  assign cfg.col_threshold        = '0;
  assign cfg.bitmap_rank          = '0;
  assign cfg.bitmap_row_first     = '0;
  assign cfg.windows              = '0;
  assign cfg.window_commit        = 1'b0;

  assign run.run_start            = 1'b0;
  assign run.run_active           = 1'b1;
  assign run.halt                 = halt;
  assign issue_idle               = run.issue_idle;

  // ==========================================================================
  // Steps
  // ==========================================================================
  assign step_bus.valid           = step_valid;
  assign step_ready               = step_bus.ready;
  assign step_bus.step.phys       = step_phys;
  assign step_bus.step.addr       = step_addr;
  assign step_bus.step.ops        = step_ops;
  assign step_bus.step.op_count   = step_op_count;
  assign step_bus.step.background = background_e'(step_background);
  assign step_bus.step.element    = step_element;
  assign step_bus.step.iteration  = step_iteration;
  assign step_bus.step.fence      = step_fence;
  assign step_bus.step.row_order  = step_row_order;

  // ==========================================================================
  // AXI
  // ==========================================================================
  assign ar_valid                 = axi.ar_valid;
  assign axi.ar_ready             = ar_ready;
  assign ar_id                    = axi.ar_id;
  assign ar_addr                  = axi.ar_addr;
  assign aw_valid                 = axi.aw_valid;
  assign axi.aw_ready             = aw_ready;
  assign aw_id                    = axi.aw_id;
  assign aw_addr                  = axi.aw_addr;
  assign w_valid                  = axi.w_valid;
  assign axi.w_ready              = w_ready;
  assign w_data                   = axi.w_data;
  assign w_check                  = axi.w_check;
  assign axi.r_valid              = r_valid;
  assign r_ready                  = axi.r_ready;
  assign axi.r_id                 = r_id;
  assign axi.r_data               = r_data;
  assign axi.r_check              = r_check;
  assign axi.r_resp               = r_resp;
  assign axi.r_last               = r_last;
  assign axi.b_valid              = b_valid;
  assign b_ready                  = axi.b_ready;
  assign axi.b_id                 = b_id;
  assign axi.b_resp               = b_resp;

  // ==========================================================================
  // Returns
  // ==========================================================================
  assign ret_bus.ready            = 1'b1;
  assign ret_valid                = ret_bus.valid;
  assign ret_addr                 = ret_bus.ret.addr;
  assign ret_element              = ret_bus.ret.element;
  assign ret_op                   = ret_bus.ret.op;
  assign ret_iteration            = ret_bus.ret.iteration;
  assign ret_background           = ret_bus.ret.background;
  assign ret_invert               = ret_bus.ret.invert;
  assign ret_resp                 = ret_bus.ret.resp;
  assign ret_check                = ret_bus.ret.check;
  assign ret_data                 = ret_bus.ret.data;

  assign werr_valid               = werr.valid;
  assign werr_id                  = werr.id;
  assign werr_resp                = werr.resp;
  assign werr_addr                = werr.addr;

  // ==========================================================================
  // Unit
  // ==========================================================================
  ow_issue u_issue (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .run  (run.issue),
      .step (step_bus.sink),
      .axi  (axi.master),
      .ret  (ret_bus.source),
      .werr (werr.source)
  );

endmodule
