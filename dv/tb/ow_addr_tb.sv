// ============================================================================
// ow_addr_tb.sv : flat-port wrapper of the address map
// ============================================================================

module ow_addr_tb
  import ow_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [         $bits(map_t)-1:0] map,
    // Steps
    input  logic                             step_in_valid,
    output logic                             step_in_ready,
    input  logic [        $bits(step_t)-1:0] step_in,
    output logic                             step_out_valid,
    input  logic                             step_out_ready,
    output logic [        $bits(step_t)-1:0] step_out,
    // Read returns
    input  logic                             ret_in_valid,
    output logic                             ret_in_ready,
    input  logic [ $bits(read_return_t)-1:0] ret_in,
    output logic                             ret_out_valid,
    input  logic                             ret_out_ready,
    output logic [$bits(read_decoded_t)-1:0] ret_out,
    // Idle flag
    output logic                             addr_idle
);

  ow_cfg_if cfg ();
  ow_step_if step_in_bus ();
  ow_step_if step_out_bus ();
  ow_rret_if ret_in_bus ();
  ow_rdec_if ret_out_bus ();
  ow_run_if run ();

  // ==========================================================================
  // Configuration
  // ==========================================================================
  assign cfg.mode             = MODE_OFFLINE;
  assign cfg.seed             = '0;
  assign cfg.bg_word          = '0;
  assign cfg.geometry         = '0;
  assign cfg.ranges           = '0;
  assign cfg.map              = map;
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

  // ==========================================================================
  // Channels
  // ==========================================================================
  assign step_in_bus.valid    = step_in_valid;
  assign step_in_ready        = step_in_bus.ready;
  assign step_in_bus.step     = step_in;
  assign step_out_valid       = step_out_bus.valid;
  assign step_out_bus.ready   = step_out_ready;
  assign step_out             = step_out_bus.step;

  assign ret_in_bus.valid     = ret_in_valid;
  assign ret_in_ready         = ret_in_bus.ready;
  assign ret_in_bus.ret       = ret_in;
  assign ret_out_valid        = ret_out_bus.valid;
  assign ret_out_bus.ready    = ret_out_ready;
  assign ret_out              = ret_out_bus.ret;

  assign addr_idle            = run.addr_idle;

  // ==========================================================================
  // Unit
  // ==========================================================================
  ow_addr u_addr (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.unit),
      .step_in (step_in_bus.sink),
      .step_out(step_out_bus.source),
      .ret_in  (ret_in_bus.sink),
      .ret_out (ret_out_bus.source),
      .run     (run.addr)
  );

endmodule
