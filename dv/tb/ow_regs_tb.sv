// ============================================================================
// ow_regs_tb.sv : flat-port wrapper around ow_regs for cocotb
// ============================================================================

module ow_regs_tb
  import ow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,
    output logic                  bist_rst_n,

    // Configuration
    output logic [                        1:0] cfg_mode,
    output logic [                       63:0] cfg_seed,
    output logic [               DQ_LANES-1:0] cfg_bg_word,
    output logic [      $bits(geometry_t)-1:0] cfg_geometry,
    output logic [  $bits(range_t)*RANGES-1:0] cfg_ranges,
    output logic [       MAP_SEL_W*PHYS_W-1:0] cfg_map,
    output logic [             PROG_IDX_W-1:0] cfg_diag_index,
    output logic [               WEIGHT_W-1:0] cfg_weight_tm,
    output logic [               WEIGHT_W-1:0] cfg_weight_cpu,
    output logic [                SHARE_W-1:0] cfg_share,
    output logic [            THRESHOLD_W-1:0] cfg_lane_threshold,
    output logic [            THRESHOLD_W-1:0] cfg_row_threshold,
    output logic [            THRESHOLD_W-1:0] cfg_col_threshold,
    output logic [                 RANK_W-1:0] cfg_bitmap_rank,
    output logic [                  ROW_W-1:0] cfg_bitmap_row_first,
    output logic [$bits(window_t)*WINDOWS-1:0] cfg_windows,
    output logic                               cfg_window_commit,
    output logic [                WINDOWS-1:0] cfg_window_changed,
    output logic [                WINDOWS-1:0] cfg_window_new,

    // Program read port
    input  logic [PROG_IDX_W-1:0] prog_rd_addr,
    output logic [INSTR_W-1:0]    prog_rd_data,

    // Sequencer
    output logic                  seq_start,
    output logic                  seq_abort,
    input  logic [           3:0] seq_state,
    input  logic [           3:0] seq_error,
    input  logic [PROG_IDX_W-1:0] seq_error_index,
    input  logic                  seq_busy,
    input  logic                  seq_ev_done,
    input  logic                  seq_ev_prog_error,
    input  logic                  seq_ev_fatal,

    // Share
    output logic                  share_soft_reset,
    input  logic                  share_soft_reset_busy,
    input  logic [          31:0] share_stray_count,
    input  logic                  share_ev_stray,
    input  logic                  share_ev_outside,
    input  logic [          31:0] share_violation_count,
    input  logic [AXI_ADDR_W-1:0] share_violation_addr,
    input  logic                  share_ev_violation,
    input  logic                  share_drain_busy,
    input  logic [   WINDOWS-1:0] share_windows_closed,
    input  logic                  share_bist_outstanding,

    // Failure map
    output logic                  fmap_rd_req,
    output logic [APB_ADDR_W-1:0] fmap_rd_addr,
    input  logic                  fmap_rd_ack,
    input  logic [          31:0] fmap_rd_data,
    output logic                  fmap_classify,
    input  logic                  fmap_log_full,
    input  logic                  fmap_bitmap_overflow,
    input  logic                  fmap_classify_busy,
    input  logic                  fmap_ev_log_full,
    input  logic                  fmap_ev_write_error,
    input  logic                  fmap_ev_bitmap_overflow
);

  ow_cfg_if cfg ();
  ow_prog_if prog ();
  ow_seq_ctl_if seq_ctl ();
  ow_share_ctl_if share_ctl ();
  ow_fmap_ctl_if fmap_ctl ();

  ow_regs u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .bist_rst_n(bist_rst_n),
      .cfg       (cfg.regs),
      .prog      (prog.regs),
      .seq_ctl   (seq_ctl.regs),
      .share_ctl (share_ctl.regs),
      .fmap_ctl  (fmap_ctl.regs)
  );

  // ==========================================================================
  // Configuration
  // ==========================================================================
  assign cfg_mode                    = cfg.mode;
  assign cfg_seed                    = cfg.seed;
  assign cfg_bg_word                 = cfg.bg_word;
  assign cfg_geometry                = cfg.geometry;
  assign cfg_ranges                  = cfg.ranges;
  assign cfg_map                     = cfg.map;
  assign cfg_diag_index              = cfg.diag_index;
  assign cfg_weight_tm               = cfg.weight_tm;
  assign cfg_weight_cpu              = cfg.weight_cpu;
  assign cfg_share                   = cfg.share;
  assign cfg_lane_threshold          = cfg.lane_threshold;
  assign cfg_row_threshold           = cfg.row_threshold;
  assign cfg_col_threshold           = cfg.col_threshold;
  assign cfg_bitmap_rank             = cfg.bitmap_rank;
  assign cfg_bitmap_row_first        = cfg.bitmap_row_first;
  assign cfg_windows                 = cfg.windows;
  assign cfg_window_commit           = cfg.window_commit;
  assign cfg_window_changed          = cfg.window_changed;
  assign cfg_window_new              = cfg.window_new;

  // ==========================================================================
  // Unit sides
  // ==========================================================================
  assign prog.rd_addr                = prog_rd_addr;
  assign prog_rd_data                = prog.rd_data;

  assign seq_start                   = seq_ctl.start;
  assign seq_abort                   = seq_ctl.abort;
  assign seq_ctl.state               = run_state_e'(seq_state);
  assign seq_ctl.error               = error_e'(seq_error);
  assign seq_ctl.error_index         = seq_error_index;
  assign seq_ctl.busy                = seq_busy;
  assign seq_ctl.ev_done             = seq_ev_done;
  assign seq_ctl.ev_prog_error       = seq_ev_prog_error;
  assign seq_ctl.ev_fatal            = seq_ev_fatal;

  assign share_soft_reset            = share_ctl.soft_reset;
  assign share_ctl.soft_reset_busy   = share_soft_reset_busy;
  assign share_ctl.stray_count       = share_stray_count;
  assign share_ctl.ev_stray          = share_ev_stray;
  assign share_ctl.ev_outside        = share_ev_outside;
  assign share_ctl.violation_count   = share_violation_count;
  assign share_ctl.violation_addr    = share_violation_addr;
  assign share_ctl.ev_violation      = share_ev_violation;
  assign share_ctl.drain_busy        = share_drain_busy;
  assign share_ctl.windows_closed    = share_windows_closed;
  assign share_ctl.bist_outstanding  = share_bist_outstanding;

  assign fmap_rd_req                 = fmap_ctl.rd_req;
  assign fmap_rd_addr                = fmap_ctl.rd_addr;
  assign fmap_ctl.rd_ack             = fmap_rd_ack;
  assign fmap_ctl.rd_data            = fmap_rd_data;
  assign fmap_classify               = fmap_ctl.classify;
  assign fmap_ctl.log_full           = fmap_log_full;
  assign fmap_ctl.bitmap_overflow    = fmap_bitmap_overflow;
  assign fmap_ctl.classify_busy      = fmap_classify_busy;
  assign fmap_ctl.ev_log_full        = fmap_ev_log_full;
  assign fmap_ctl.ev_write_error     = fmap_ev_write_error;
  assign fmap_ctl.ev_bitmap_overflow = fmap_ev_bitmap_overflow;

endmodule
