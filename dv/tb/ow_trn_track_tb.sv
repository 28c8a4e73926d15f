// ============================================================================
// ow_trn_track_tb.sv : flat-port wrapper around ow_trn_track
// ============================================================================

module ow_trn_track_tb
  import ow_trn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tracking settings
    input logic               track_enable,
    input logic [  RANKS-1:0] track_lock,
    input logic [        7:0] read_threshold,
    input logic [        7:0] gate_threshold,
    input logic [DELAY_W-1:0] read_drift_limit,
    input logic [ GATE_W-2:0] gate_drift_limit,
    input logic [DELAY_W-1:0] write_drift_limit,
    input logic [WIDTH_W-1:0] track_guard,
    input logic [WIDTH_W-1:0] write_min_width,
    input logic [  RANKS-1:0] trackable,
    input logic [  RANKS-1:0] training,
    input logic [  RANKS-1:0] load,

    // Returned bursts
    input logic                    read_valid,
    input logic                    read_trainer,
    input logic [      RANK_W-1:0] read_rank,
    input logic [RANK_EPOCH_W-1:0] read_epoch,
    input logic [             2:0] read_kind,
    input logic [       BYTES-1:0] phase_early,
    input logic [       BYTES-1:0] phase_late,
    input logic [       BYTES-1:0] gate_early,
    input logic [       BYTES-1:0] gate_late,

    // Steps
    output logic                    step_valid,
    input  logic                    step_ready,
    output logic [      RANK_W-1:0] step_rank,
    output logic [ CODE_KIND_W-1:0] step_kind,
    output logic [CODE_INDEX_W-1:0] step_index,
    output logic [      CODE_W-1:0] step_value,

    // Codes accepted by the PHY
    input logic                    applied_valid,
    input logic [      RANK_W-1:0] applied_rank,
    input logic [ CODE_KIND_W-1:0] applied_kind,
    input logic [CODE_INDEX_W-1:0] applied_index,
    input logic [      CODE_W-1:0] applied_value,
    input logic [             1:0] applied_source,
    input logic                    applied_waiting,

    // Epochs
    output logic [RANKS*RANK_EPOCH_W-1:0] epoch,

    // Windows
    input  logic                     window_trained,
    input  logic [       RANK_W-1:0] window_trained_rank,
    input  logic [BYTES*WIDTH_W-1:0] window_trained_half,
    input  logic                     window_opened,
    output logic                     window_latched,
    input  logic [       RANK_W-1:0] window_rank,
    output logic [        BYTES-1:0] window_byte_ok,
    output logic [BYTES*DELAY_W-1:0] window_center,
    output logic [BYTES*DELAY_W-1:0] window_probe_left,
    output logic [BYTES*DELAY_W-1:0] window_probe_right,
    input  logic                     window_result,
    input  logic [        BYTES-1:0] window_left_pass,
    input  logic [        BYTES-1:0] window_right_pass,
    output logic [BYTES*DELAY_W-1:0] window_decided,
    input  logic                     window_skipped,

    // Flags
    output logic [RANKS*BYTES-1:0] drift_read,
    output logic [RANKS*BYTES-1:0] drift_gate,
    output logic [RANKS*BYTES-1:0] drift_write,
    output logic [RANKS*BYTES-1:0] collapse,
    output logic                   drift_event,
    output logic                   collapse_event,
    input  logic [      RANKS-1:0] flag_clear
);

  ow_trn_cfg_if cfg ();
  ow_trn_read_if reads ();
  ow_trn_code_if step_bus ();
  ow_trn_applied_if applied ();
  ow_trn_epoch_if epochs ();
  ow_trn_window_if window ();
  ow_trn_stat_if stat ();

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Training settings are not read by the tracker and stay at zero
  assign cfg.timing              = '0;
  assign cfg.mode_register       = '0;
  assign cfg.ranks_present       = '1;
  assign cfg.seed                = '0;
  assign cfg.mpr_page            = '0;
  assign cfg.train_row           = '0;
  assign cfg.train_bank          = '0;
  assign cfg.train_bg            = '0;
  assign cfg.grant_limit         = '0;
  assign cfg.refresh_pull_in     = '0;
  assign cfg.refresh_grant_debt  = '0;
  assign cfg.bursts              = '0;
  assign cfg.vote_limit          = '0;
  assign cfg.coarse_step_log     = '0;
  assign cfg.scan_step_log       = '0;
  assign cfg.eye_step_log        = '0;
  assign cfg.read_min_width      = '0;
  assign cfg.write_min_width     = write_min_width;
  assign cfg.read_vref_first     = '0;
  assign cfg.read_vref_count     = '0;
  assign cfg.read_vref_step      = '0;
  assign cfg.write_vref_first    = '0;
  assign cfg.write_vref_range    = '0;
  assign cfg.write_vref_count    = '0;
  assign cfg.write_vref_step     = '0;
  assign cfg.track_enable        = track_enable;
  assign cfg.track_lock          = track_lock;
  assign cfg.read_threshold      = read_threshold;
  assign cfg.gate_threshold      = gate_threshold;
  assign cfg.skip_limit          = '0;
  assign cfg.read_drift_limit    = read_drift_limit;
  assign cfg.gate_drift_limit    = gate_drift_limit;
  assign cfg.write_drift_limit   = write_drift_limit;
  assign cfg.track_guard         = track_guard;
  assign cfg.window_interval     = '0;

  // ==========================================================================
  // Bursts, steps and applied codes
  // ==========================================================================
  assign reads.valid             = read_valid;
  assign reads.tag.trainer       = read_trainer;
  assign reads.tag.rank          = read_rank;
  assign reads.tag.epoch         = read_epoch;
  assign reads.tag.trn.kind      = read_kind_e'(read_kind);
  assign reads.tag.trn.key       = '0;
  assign reads.data              = '0;
  assign reads.flags.gate_sample = '0;
  assign reads.flags.phase_early = phase_early;
  assign reads.flags.phase_late  = phase_late;
  assign reads.flags.gate_early  = gate_early;
  assign reads.flags.gate_late   = gate_late;

  assign step_valid              = step_bus.valid;
  assign step_bus.ready          = step_ready;
  assign step_rank               = step_bus.code.rank;
  assign step_kind               = step_bus.code.kind;
  assign step_index              = step_bus.code.index;
  assign step_value              = step_bus.code.value;

  assign applied.valid           = applied_valid;
  assign applied.code.rank       = applied_rank;
  assign applied.code.kind       = code_kind_e'(applied_kind);
  assign applied.code.index      = applied_index;
  assign applied.code.value      = applied_value;
  assign applied.source          = code_source_e'(applied_source);
  assign applied.waiting         = applied_waiting;
  assign applied.offered         = 1'b0;
  assign applied.offered_rank    = '0;

  assign epoch                   = epochs.epoch;

  // ==========================================================================
  // Windows and flags
  // ==========================================================================
  assign window.trained          = window_trained;
  assign window.trained_rank     = window_trained_rank;
  assign window.trained_half     = window_trained_half;
  assign window.opened           = window_opened;
  assign window_latched          = window.latched;
  assign window.rank             = window_rank;
  assign window.result           = window_result;
  assign window.left_pass        = window_left_pass;
  assign window.right_pass       = window_right_pass;
  assign window.skipped          = window_skipped;
  assign window_byte_ok          = window.byte_ok;
  assign window_center           = window.center;
  assign window_probe_left       = window.probe_left;
  assign window_probe_right      = window.probe_right;
  assign window_decided          = window.decided;

  assign drift_read              = stat.drift_read;
  assign drift_gate              = stat.drift_gate;
  assign drift_write             = stat.drift_write;
  assign collapse                = stat.collapse;
  assign drift_event             = stat.drift_event;
  assign collapse_event          = stat.collapse_event;
  assign stat.flag_clear         = flag_clear;
  assign stat.protocol_error     = 1'b0;
  assign stat.untagged_return    = 1'b0;

  // ==========================================================================
  // Tracker
  // ==========================================================================
  ow_trn_track u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg.unit),
      .reads    (reads.sink),
      .step     (step_bus.source),
      .applied  (applied.monitor),
      .epochs   (epochs.source),
      .window   (window.track),
      .stat     (stat.track),
      .trackable(trackable),
      .training (training),
      .load     (load)
  );

endmodule
