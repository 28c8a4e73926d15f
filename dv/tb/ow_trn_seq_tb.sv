// ============================================================================
// ow_trn_seq_tb.sv : flat-port wrapper around ow_trn_seq
// ============================================================================

module ow_trn_seq_tb
  import ow_trn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [          15:0] t_refi,
    input logic [           5:0] t_phy_wrlat,
    input logic [      7*14-1:0] mode_registers,
    input logic [     RANKS-1:0] ranks_present,
    input logic [          31:0] mpr_page,
    input logic [DFI_ADDR_W-1:0] train_row,
    input logic [DFI_BANK_W-1:0] train_bank,
    input logic [  DFI_BG_W-1:0] train_bg,
    input logic [           3:0] refresh_pull_in,
    input logic [           3:0] refresh_grant_debt,
    input logic [    VOTE_W-1:0] bursts,
    input logic [    VOTE_W-1:0] vote_limit,
    input logic [STEP_LOG_W-1:0] coarse_step_log,
    input logic [STEP_LOG_W-1:0] scan_step_log,
    input logic [STEP_LOG_W-1:0] eye_step_log,
    input logic [   WIDTH_W-1:0] read_min_width,
    input logic [   WIDTH_W-1:0] write_min_width,
    input logic [    VREF_W-1:0] read_vref_first,
    input logic [           5:0] read_vref_count,
    input logic [           2:0] read_vref_step,
    input logic [    VREF_W-1:0] write_vref_first,
    input logic                  write_vref_range,
    input logic [           5:0] write_vref_count,
    input logic [           2:0] write_vref_step,
    input logic                  track_enable,
    input logic [     RANKS-1:0] track_lock,
    input logic [           7:0] skip_limit,
    input logic [          15:0] window_interval,

    // Run control
    input  logic                  run_start,
    input  logic                  run_abort,
    input  logic [     RANKS-1:0] run_rank_mask,
    input  logic [     STEPS-1:0] run_step_mask,
    input  logic [     RANKS-1:0] run_load_ranks,
    output logic [   STATE_W-1:0] run_state,
    output logic                  run_busy,
    output logic                  run_owned,
    output logic [    RANK_W-1:0] run_rank,
    output logic [    STEP_W-1:0] run_step,
    output logic [     RANKS-1:0] run_trackable,
    output logic [     RANKS-1:0] run_training,
    output logic [          31:0] run_cycles,
    output logic [          15:0] run_windows_run,
    output logic [           7:0] run_windows_skipped,
    output logic [           7:0] run_skips_in_row,
    output logic [IRQ_CAUSES-1:0] run_event_pulse,

    // Ownership
    output logic                      own_request,
    output logic [PHYMSTR_TYPE_W-1:0] own_request_type,
    input  logic                      own_granted,
    input  logic                      own_write_ready,
    input  logic                      own_refused,
    input  logic                      own_reads_pending,

    // Ops
    output logic                     op_valid,
    input  logic                     op_ready,
    input  logic                     op_idle,
    output logic [              3:0] op_kind,
    output logic [       RANK_W-1:0] op_rank,
    output logic [     DFI_BG_W-1:0] op_bg,
    output logic [   DFI_BANK_W-1:0] op_bank,
    output logic [   DFI_ADDR_W-1:0] op_address,
    output logic [        BYTES-1:0] op_byte_mask,
    output logic [              2:0] op_tag_kind,
    output logic [PATTERN_KEY_W-1:0] op_tag_key,
    output logic [       WAIT_W-1:0] op_wait_cycles,

    // Sweep codes
    output logic                    code_valid,
    input  logic                    code_ready,
    output logic [      RANK_W-1:0] code_rank,
    output logic [ CODE_KIND_W-1:0] code_kind,
    output logic [CODE_INDEX_W-1:0] code_index,
    output logic [      CODE_W-1:0] code_value,

    // Codes taken by the PHY
    input logic                    applied_valid,
    input logic [      RANK_W-1:0] applied_rank,
    input logic [ CODE_KIND_W-1:0] applied_kind,
    input logic [CODE_INDEX_W-1:0] applied_index,
    input logic [      CODE_W-1:0] applied_value,
    input logic [             1:0] applied_source,
    input logic                    applied_waiting,

    // Eye unit
    output logic                     eye_sweep_begin,
    output logic [              2:0] eye_mode,
    output logic [ BYTES*CODE_W-1:0] eye_base,
    output logic [   STEP_LOG_W-1:0] eye_sweep_step_log,
    output logic [       VOTE_W-1:0] eye_bursts,
    output logic [       VOTE_W-1:0] eye_vote_limit,
    output logic [         BITS-1:0] eye_bit_skip,
    output logic [        BYTES-1:0] eye_byte_skip,
    output logic                     eye_sweep_end,
    input  logic                     eye_point_done,
    input  logic                     eye_result_valid,
    input  logic [         BITS-1:0] eye_bit_found,
    input  logic [  BITS*CODE_W-1:0] eye_bit_left,
    input  logic [  BITS*CODE_W-1:0] eye_bit_right,
    input  logic [BITS*DESKEW_W-1:0] eye_bit_deskew,
    input  logic [         BITS-1:0] eye_bit_clipped,
    input  logic [        BYTES-1:0] eye_byte_found,
    input  logic [ BYTES*CODE_W-1:0] eye_byte_code,
    input  logic [BYTES*WIDTH_W-1:0] eye_byte_width,
    input  logic [BYTES*WIDTH_W-1:0] eye_byte_half,
    input  logic [        BYTES-1:0] eye_point_pass,
    output logic                     eye_vref_begin,
    output logic                     eye_vref_point,
    output logic [       VREF_W-1:0] eye_vref_value,
    output logic [      WIDTH_W-1:0] eye_vref_min_width,
    output logic                     eye_vref_end,
    input  logic                     eye_vref_valid,
    input  logic [        BYTES-1:0] eye_vref_byte_found,
    input  logic [ BYTES*VREF_W-1:0] eye_vref_byte_choice,
    input  logic                     eye_vref_rank_found,
    input  logic [       VREF_W-1:0] eye_vref_rank_choice,

    // Records
    output logic              record_clear,
    output logic [ RANKS-1:0] record_clear_ranks,
    output logic              record_edge_valid,
    output logic [RANK_W-1:0] record_edge_rank,
    output logic              record_edge_write,
    output logic [ BIT_W-1:0] record_edge_bit,
    output logic [CODE_W-1:0] record_edge_left,
    output logic [CODE_W-1:0] record_edge_right,
    output logic              record_fail_valid,
    output logic [RANK_W-1:0] record_fail_rank,
    output logic [STEP_W-1:0] record_fail_step,
    output logic [  BITS-1:0] record_fail_bits,
    output logic [ BYTES-1:0] record_fail_bytes,

    // Tracking windows
    output logic                     window_trained,
    output logic [       RANK_W-1:0] window_trained_rank,
    output logic [BYTES*WIDTH_W-1:0] window_trained_half,
    output logic                     window_opened,
    input  logic                     window_latched,
    output logic [       RANK_W-1:0] window_rank,
    input  logic [        BYTES-1:0] window_byte_ok,
    input  logic [BYTES*DELAY_W-1:0] window_center,
    input  logic [BYTES*DELAY_W-1:0] window_probe_left,
    input  logic [BYTES*DELAY_W-1:0] window_probe_right,
    output logic                     window_result,
    output logic [        BYTES-1:0] window_left_pass,
    output logic [        BYTES-1:0] window_right_pass,
    input  logic [BYTES*DELAY_W-1:0] window_decided,
    output logic                     window_skipped,

    // Pulses gathered for the testbench's per-cycle sample
    output logic [12:0] activity
);

  ow_trn_cfg_if cfg ();
  ow_trn_run_if run ();
  ow_trn_own_if own ();
  ow_trn_op_if ops ();
  ow_trn_eye_if eye ();
  ow_trn_code_if sweep ();
  ow_trn_applied_if applied ();
  ow_trn_record_if record ();
  ow_trn_window_if window ();
  ow_trn_master_if master ();

  // ==========================================================================
  // Configuration
  // ==========================================================================
  always_comb begin
    cfg.timing             = '0;
    cfg.timing.t_refi      = t_refi;
    cfg.timing.t_phy_wrlat = t_phy_wrlat;
  end

  assign cfg.mode_register = mode_registers;
  assign cfg.ranks_present = ranks_present;
  assign cfg.seed = '0;
  assign cfg.mpr_page = mpr_page;
  assign cfg.train_row = train_row;
  assign cfg.train_bank = train_bank;
  assign cfg.train_bg = train_bg;
  assign cfg.grant_limit = '0;
  assign cfg.refresh_pull_in = refresh_pull_in;
  assign cfg.refresh_grant_debt = refresh_grant_debt;
  assign cfg.bursts = bursts;
  assign cfg.vote_limit = vote_limit;
  assign cfg.coarse_step_log = coarse_step_log;
  assign cfg.scan_step_log = scan_step_log;
  assign cfg.eye_step_log = eye_step_log;
  assign cfg.read_min_width = read_min_width;
  assign cfg.write_min_width = write_min_width;
  assign cfg.read_vref_first = read_vref_first;
  assign cfg.read_vref_count = read_vref_count;
  assign cfg.read_vref_step = read_vref_step;
  assign cfg.write_vref_first = write_vref_first;
  assign cfg.write_vref_range = write_vref_range;
  assign cfg.write_vref_count = write_vref_count;
  assign cfg.write_vref_step = write_vref_step;
  assign cfg.track_enable = track_enable;
  assign cfg.track_lock = track_lock;
  assign cfg.read_threshold = '0;
  assign cfg.gate_threshold = '0;
  assign cfg.skip_limit = skip_limit;
  assign cfg.read_drift_limit = '0;
  assign cfg.gate_drift_limit = '0;
  assign cfg.write_drift_limit = '0;
  assign cfg.track_guard = '0;
  assign cfg.window_interval = window_interval;

  // ==========================================================================
  // Run control
  // ==========================================================================
  assign run.start = run_start;
  assign run.abort = run_abort;
  assign run.rank_mask = run_rank_mask;
  assign run.step_mask = run_step_mask;
  assign run.load_ranks = run_load_ranks;
  assign run_state = run.state;
  assign run_busy = run.busy;
  assign run_owned = run.owned;
  assign run_rank = run.rank;
  assign run_step = run.step;
  assign run_trackable = run.trackable;
  assign run_training = run.training;
  assign run_cycles = run.cycles;
  assign run_windows_run = run.windows_run;
  assign run_windows_skipped = run.windows_skipped;
  assign run_skips_in_row = run.skips_in_row;
  assign run_event_pulse = run.event_pulse;

  // ==========================================================================
  // Ownership, ops and codes
  // ==========================================================================
  assign own_request = own.request;
  assign own_request_type = own.request_type;
  assign own.granted = own_granted;
  assign own.write_ready = own_write_ready;
  assign own.refused = own_refused;
  assign own.reads_pending = own_reads_pending;

  assign op_valid = ops.valid;
  assign ops.ready = op_ready;
  assign ops.idle = op_idle;
  assign op_kind = ops.op.kind;
  assign op_rank = ops.op.rank;
  assign op_bg = ops.op.bg;
  assign op_bank = ops.op.bank;
  assign op_address = ops.op.address;
  assign op_byte_mask = ops.op.byte_mask;
  assign op_tag_kind = ops.op.tag.kind;
  assign op_tag_key = ops.op.tag.key;
  assign op_wait_cycles = ops.op.wait_cycles;

  assign code_valid = sweep.valid;
  assign sweep.ready = code_ready;
  assign code_rank = sweep.code.rank;
  assign code_kind = sweep.code.kind;
  assign code_index = sweep.code.index;
  assign code_value = sweep.code.value;

  assign applied.valid = applied_valid;
  assign applied.code.rank = applied_rank;
  assign applied.code.kind = code_kind_e'(applied_kind);
  assign applied.code.index = applied_index;
  assign applied.code.value = applied_value;
  assign applied.source = code_source_e'(applied_source);
  assign applied.waiting = applied_waiting;
  assign applied.offered = 1'b0;
  assign applied.offered_rank = '0;

  // ==========================================================================
  // Eye unit
  // ==========================================================================
  assign eye_sweep_begin = eye.sweep_begin;
  assign eye_mode = eye.mode;
  assign eye_base = eye.base;
  assign eye_sweep_step_log = eye.step_log;
  assign eye_bursts = eye.bursts;
  assign eye_vote_limit = eye.vote_limit;
  assign eye_bit_skip = eye.bit_skip;
  assign eye_byte_skip = eye.byte_skip;
  assign eye_sweep_end = eye.sweep_end;
  assign eye.point_done = eye_point_done;
  assign eye.result_valid = eye_result_valid;
  assign eye.bit_found = eye_bit_found;
  assign eye.bit_left = eye_bit_left;
  assign eye.bit_right = eye_bit_right;
  assign eye.bit_deskew = eye_bit_deskew;
  assign eye.bit_clipped = eye_bit_clipped;
  assign eye.byte_found = eye_byte_found;
  assign eye.byte_code = eye_byte_code;
  assign eye.byte_width = eye_byte_width;
  assign eye.byte_half = eye_byte_half;
  assign eye.point_pass = eye_point_pass;
  assign eye_vref_begin = eye.vref_begin;
  assign eye_vref_point = eye.vref_point;
  assign eye_vref_value = eye.vref_value;
  assign eye_vref_min_width = eye.vref_min_width;
  assign eye_vref_end = eye.vref_end;
  assign eye.vref_valid = eye_vref_valid;
  assign eye.vref_byte_found = eye_vref_byte_found;
  assign eye.vref_byte_choice = eye_vref_byte_choice;
  assign eye.vref_rank_found = eye_vref_rank_found;
  assign eye.vref_rank_choice = eye_vref_rank_choice;

  // ==========================================================================
  // Records and windows
  // ==========================================================================
  assign record_clear = record.clear;
  assign record_clear_ranks = record.clear_ranks;
  assign record_edge_valid = record.edge_valid;
  assign record_edge_rank = record.edge_rank;
  assign record_edge_write = record.edge_write;
  assign record_edge_bit = record.edge_bit;
  assign record_edge_left = record.edge_left;
  assign record_edge_right = record.edge_right;
  assign record_fail_valid = record.fail_valid;
  assign record_fail_rank = record.fail_rank;
  assign record_fail_step = record.fail_step;
  assign record_fail_bits = record.fail_bits;
  assign record_fail_bytes = record.fail_bytes;

  assign window_trained = window.trained;
  assign window_trained_rank = window.trained_rank;
  assign window_trained_half = window.trained_half;
  assign window_opened = window.opened;
  assign window.latched = window_latched;
  assign window_rank = window.rank;
  assign window.byte_ok = window_byte_ok;
  assign window.center = window_center;
  assign window.probe_left = window_probe_left;
  assign window.probe_right = window_probe_right;
  assign window_result = window.result;
  assign window_left_pass = window.left_pass;
  assign window_right_pass = window.right_pass;
  assign window.decided = window_decided;
  assign window_skipped = window.skipped;

  assign activity = {
    own.request,
    ops.valid,
    sweep.valid,
    eye.sweep_begin,
    eye.sweep_end,
    eye.vref_begin,
    eye.vref_point,
    eye.vref_end,
    record.fail_valid,
    record.edge_valid,
    record.clear,
    run.event_pulse != '0,
    window.trained || window.result
  };

  // ==========================================================================
  // Unit
  // ==========================================================================
  ow_trn_seq u_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.unit),
      .run   (run.seq),
      .own   (own.seq),
      .ops   (ops.source),
      .eye   (eye.seq),
      .sweep (sweep.source),
      .record(record.source),
      .window(window.seq),
      .applied(applied.monitor),
      .master(master.seq)
  );

  // Master copy of the codes the PHY took, from every source
  ow_trn_codes_store u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (applied.valid),
      .code        (applied.code),
      .read_rank   ('0),
      .read_kind   (CODE_WL),
      .read_index  ('0),
      .read_value  (),
      .rank_select (master.rank),
      .rank_codes  (master.byte_code),
      .rank_deskews(master.deskew)
  );

  // No override path in this testbench
  assign master.code_pending = 1'b0;

endmodule
