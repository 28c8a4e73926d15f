// ============================================================================
// ow_seq_tb.sv : sequencer and address map with flat ports
// ============================================================================

module ow_seq_tb
  import ow_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Configuration
    input  logic [                        1:0] mode,
    input  logic [             PROG_IDX_W-1:0] diag_index,
    input  logic [      $bits(geometry_t)-1:0] geometry,
    input  logic [  RANGES*$bits(range_t)-1:0] ranges,
    input  logic [WINDOWS*$bits(window_t)-1:0] windows,
    input  logic                               window_commit,
    input  logic [                WINDOWS-1:0] window_changed,
    input  logic [                WINDOWS-1:0] window_new,
    input  logic [           $bits(map_t)-1:0] map,
    // Program store
    input  logic                               prog_we,
    input  logic [             PROG_IDX_W-1:0] prog_waddr,
    input  logic [                INSTR_W-1:0] prog_wdata,
    output logic [             PROG_IDX_W-1:0] prog_rd_addr,
    // Commands and status
    input  logic                               cmd_start,
    input  logic                               cmd_abort,
    output logic [                        3:0] state,
    output logic [                        3:0] error,
    output logic [             PROG_IDX_W-1:0] error_index,
    output logic                               busy,
    output logic                               ev_done,
    output logic                               ev_prog_error,
    output logic                               ev_fatal,
    // Run control
    input  logic                               issue_idle,
    input  logic                               cmp_busy,
    input  logic                               fmap_busy,
    input  logic                               mission_drained,
    input  logic                               drain_busy,
    input  logic                               fatal,
    input  logic [                        3:0] fatal_code,
    output logic                               run_start,
    output logic                               run_active,
    output logic                               halt,
    output logic                               engine_idle,
    output logic                               addr_idle,
    output logic [                WINDOWS-1:0] in_use,
    output logic [                WINDOWS-1:0] windows_busy,
    // Steps after the address map
    output logic                               step_valid,
    input  logic                               step_ready,
    output logic [          $bits(phys_t)-1:0] step_phys,
    output logic [             AXI_ADDR_W-1:0] step_addr,
    output logic [              2*MAX_OPS-1:0] step_ops,
    output logic [                        2:0] step_op_count,
    output logic [                        2:0] step_background,
    output logic [             PROG_IDX_W-1:0] step_element,
    output logic [                 ITER_W-1:0] step_iteration,
    output logic                               step_fence,
    output logic                               step_row_order
);

  ow_cfg_if cfg ();
  ow_prog_if prog ();
  ow_seq_ctl_if ctl ();
  ow_run_if run ();
  ow_step_if walk_bus ();
  ow_step_if step_bus ();
  ow_rret_if ret_in_bus ();
  ow_rdec_if ret_out_bus ();

  // ==========================================================================
  // Configuration
  // ==========================================================================
  assign cfg.mode             = mode_e'(mode);
  assign cfg.seed             = '0;
  assign cfg.bg_word          = '0;
  assign cfg.geometry         = geometry_t'(geometry);
  assign cfg.ranges           = ranges;
  assign cfg.map              = map;
  assign cfg.diag_index       = diag_index;
  assign cfg.weight_tm        = '0;
  assign cfg.weight_cpu       = '0;
  assign cfg.share            = '0;
  assign cfg.lane_threshold   = '0;
  assign cfg.row_threshold    = '0;
  assign cfg.col_threshold    = '0;
  assign cfg.bitmap_rank      = '0;
  assign cfg.bitmap_row_first = '0;
  assign cfg.windows          = windows;
  assign cfg.window_commit    = window_commit;
  assign cfg.window_changed   = window_changed;
  assign cfg.window_new       = window_new;

  // ==========================================================================
  // Program store
  // ==========================================================================
  logic [INSTR_W-1:0] program_words[PROG_DEPTH];

  always_ff @(posedge clk) begin
    if (prog_we) begin
      program_words[prog_waddr] <= prog_wdata;
    end
    prog.rd_data <= program_words[prog.rd_addr];
  end

  assign prog_rd_addr        = prog.rd_addr;

  // ==========================================================================
  // Commands, status and run control
  // ==========================================================================
  assign ctl.start           = cmd_start;
  assign ctl.abort           = cmd_abort;

  assign state               = ctl.state;
  assign error               = ctl.error;
  assign error_index         = ctl.error_index;
  assign busy                = ctl.busy;
  assign ev_done             = ctl.ev_done;
  assign ev_prog_error       = ctl.ev_prog_error;
  assign ev_fatal            = ctl.ev_fatal;

  assign run.issue_idle      = issue_idle;
  assign run.cmp_busy        = cmp_busy;
  assign run.fmap_busy       = fmap_busy;
  assign run.mission_drained = mission_drained;
  assign run.drain_busy      = drain_busy;
  assign run.fatal           = fatal;
  assign run.fatal_code      = error_e'(fatal_code);

  assign run_start           = run.run_start;
  assign run_active          = run.run_active;
  assign halt                = run.halt;
  assign engine_idle         = run.engine_idle;
  assign addr_idle           = run.addr_idle;
  assign in_use              = u_seq.u_emit.in_use_q;
  assign windows_busy        = run.windows_busy;

  // ==========================================================================
  // Steps
  // ==========================================================================
  assign step_valid          = step_bus.valid;
  assign step_bus.ready      = step_ready;
  assign step_phys           = step_bus.step.phys;
  assign step_addr           = step_bus.step.addr;
  assign step_ops            = step_bus.step.ops;
  assign step_op_count       = step_bus.step.op_count;
  assign step_background     = step_bus.step.background;
  assign step_element        = step_bus.step.element;
  assign step_iteration      = step_bus.step.iteration;
  assign step_fence          = step_bus.step.fence;
  assign step_row_order      = step_bus.step.row_order;

  // ==========================================================================
  // Units
  // ==========================================================================
  ow_seq u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .prog (prog.seq),
      .ctl  (ctl.seq),
      .run  (run.seq),
      .step (walk_bus.source)
  );

  // Returns are not used here
  assign ret_in_bus.valid  = 1'b0;
  assign ret_in_bus.ret    = '0;
  assign ret_out_bus.ready = 1'b1;

  ow_addr u_addr (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.unit),
      .step_in (walk_bus.sink),
      .step_out(step_bus.source),
      .ret_in  (ret_in_bus.sink),
      .ret_out (ret_out_bus.source),
      .run     (run.addr)
  );

endmodule
