// ============================================================================
// ow_trn_seq.sv : training sequencer, run control and DFI ownership
// ============================================================================

module ow_trn_seq
  import ow_trn_pkg::*;
  import ow_trn_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ow_trn_cfg_if.unit        cfg,
    ow_trn_run_if.seq         run,
    ow_trn_own_if.seq         own,
    ow_trn_op_if.source       ops,
    ow_trn_eye_if.seq         eye,
    ow_trn_code_if.source     sweep,
    ow_trn_record_if.source   record,
    ow_trn_window_if.seq      window,
    ow_trn_applied_if.monitor applied,
    ow_trn_master_if.seq      master
);

  localparam logic [PHYMSTR_TYPE_W-1:0] TYPE_TRAINING = PHYMSTR_TYPE_W'(3);
  localparam logic [PHYMSTR_TYPE_W-1:0] TYPE_WINDOW = PHYMSTR_TYPE_W'(0);

  typedef enum logic [2:0] {
    R_IDLE,
    R_WAIT_WINDOW,
    R_REQUEST,
    R_RUN,
    R_WITHDRAW,
    R_RELEASE
  } run_state_e;

  // ==========================================================================
  // Unit signals
  // ==========================================================================
  run_state_e                                 run_fsm;
  logic                                       run_busy;
  logic                                       abort_pending;
  logic        [     RANKS-1:0]               rank_mask;
  logic        [     STEPS-1:0]               step_mask;
  logic                                       run_request;
  logic                                       grant_pulse;
  logic                                       withdraw;
  logic                                       abort_now;

  // Step and sweep engines
  logic                                       svc_valid;
  logic                                       svc_ready;
  service_e                                   svc_kind;
  dram_mode_e                                 svc_mode;
  logic                                       svc_partial;
  job_t                                       svc_job;
  point_kind_e                                svc_point_kind;
  logic        [      GATE_W:0]               svc_points;
  code_kind_e                                 svc_code_kind;
  logic        [STEP_LOG_W-1:0]               svc_step_log;
  logic        [     BYTES-1:0]               svc_byte_skip;
  logic        [      VREF_W:0]               svc_vref;
  logic        [     BYTES-1:0][  CODE_W-1:0] step_values;
  logic        [      BITS-1:0][DESKEW_W-1:0] bit_values;
  logic                                       step_sweep_begin;
  logic                                       step_sweep_end;
  logic                                       run_done;
  logic                                       cmd_valid;
  command_e                                   cmd;
  logic                                       cmd_done;
  logic                                       rank_failed;
  logic                                       record_clear;
  logic        [     RANKS-1:0]               record_clear_ranks;
  logic                                       run_aborted;
  logic        [     RANKS-1:0]               failed_ranks;
  logic        [     RANKS-1:0]               trained_ranks;
  logic                                       trained;
  logic        [     BYTES-1:0][ WIDTH_W-1:0] trained_half;

  // Emitter
  logic                                       sweep_job_valid;
  job_t                                       sweep_job;
  logic                                       sweep_halt;
  logic                                       job_valid;
  logic                                       job_ready;
  job_t                                       job;
  logic        [     BYTES-1:0][  CODE_W-1:0] job_values;
  logic                                       ops_empty;
  logic                                       codes_settled;

  // Refresh
  logic                                       refreshed;
  logic        [     RANKS-1:0]               owed;
  logic        [     RANKS-1:0]               short;
  logic        [     RANKS-1:0]               due;

  // Window
  logic                                       window_active;
  logic                                       window_busy;
  logic                                       window_request;
  logic                                       window_job_valid;
  job_t                                       window_job;
  logic        [     BYTES-1:0][  CODE_W-1:0] window_values;
  logic                                       window_sweep_begin;
  logic                                       window_sweep_end;
  logic                                       window_skip_event;
  logic        [          15:0]               window_stats_run;
  logic        [           7:0]               window_stats_skipped;
  logic        [           7:0]               window_stats_row;
  logic        [     BYTES-1:0]               window_bytes;

  // Result scan and shadow
  logic                                       scan_clear;
  logic                                       scan_run;
  logic        [     BIT_W-1:0]               scan_bit;
  logic                                       min_apply;
  logic                                       write_eye;
  logic        [      BITS-1:0]               bit_skip;
  logic        [     BYTES-1:0]               byte_skip;
  logic        [      BITS-1:0]               bit_fail;
  logic        [      BITS-1:0]               active_bits;
  logic        [     BYTES-1:0]               byte_pass;
  logic        [     BYTES-1:0]               byte_fail;
  logic                                       step_first;
  code_kind_e                                 step_kind;
  logic                                       shadow_busy;
  logic        [     BYTES-1:0][  CODE_W-1:0] shadow_now;
  logic        [     BYTES-1:0][  CODE_W-1:0] shadow_delay;
  logic        [     BYTES-1:0]               entry_byte_skip;
  logic        [      BITS-1:0]               entry_bits;
  logic        [      GATE_W:0]               cycle_points;
  logic        [           1:0]               bits_mode;
  logic        [     BYTES-1:0]               step_fail_bytes;

  ow_trn_eye_if step_eye ();

  // ==========================================================================
  // Run control
  // ==========================================================================
  assign run_busy = (run_fsm != R_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_fsm         <= R_IDLE;
      abort_pending   <= 1'b0;
      rank_mask       <= '0;
      step_mask       <= '0;
      run.state       <= STATE_IDLE;
      run.training    <= '0;
      run.trackable   <= '0;
      run.cycles      <= '0;
      run.event_pulse <= '0;
    end else begin
      run.event_pulse <= '0;
      run.event_pulse[IRQ_WIN_SKIP] <= window_skip_event;
      run.trackable <= run.trackable | run.load_ranks;

      if (run_busy) begin
        run.cycles <= run.cycles + 1'b1;
        if (run.abort) begin
          abort_pending <= 1'b1;
        end
      end

      unique case (run_fsm)
        R_IDLE: begin
          abort_pending <= 1'b0;
          if (run.start) begin
            rank_mask    <= run.rank_mask;
            step_mask    <= run.step_mask;
            run.training <= run.rank_mask;
            run.cycles   <= '0;
            run.state    <= STATE_RUNNING;
            run_fsm      <= R_WAIT_WINDOW;
          end
        end
        R_WAIT_WINDOW: begin
          if (!window_busy) begin
            run_fsm <= R_REQUEST;
          end
        end
        // An abort withdraws the request in its own cycle and hides a refusal.
        // After a grant the run goes on to pay the debt and hand back.
        R_REQUEST: begin
          if (withdraw) begin
            run_fsm <= R_WITHDRAW;
          end else if (own.refused) begin
            run.state                     <= STATE_NO_GRANT;
            run.training                  <= '0;
            run.event_pulse[IRQ_NO_GRANT] <= 1'b1;
            run_fsm                       <= R_IDLE;
          end else if (own.granted && own.write_ready) begin
            run.trackable <= (run.trackable | run.load_ranks) & ~rank_mask;
            run_fsm       <= R_RUN;
          end
        end
        R_RUN: begin
          if (run_done) begin
            run_fsm <= R_RELEASE;
          end
        end
        // The handshake can take an ack in the cycle in which the withdrawal
        // is decided, and shows the grant one cycle later. Such a run holds
        // its request and goes back to take the grant with the abort pending.
        R_WITHDRAW, R_RELEASE: begin
          if ((run_fsm == R_WITHDRAW) && own.granted) begin
            run_fsm <= R_REQUEST;
          end else if (!own.granted) begin
            run.training <= '0;
            run_fsm <= R_IDLE;
            // A rank of the run is trackable afterwards only when it ran
            // every step with no fail bit
            run.trackable <= ((run.trackable | run.load_ranks) & ~rank_mask) |
                (trained_ranks & ~failed_ranks);
            if ((run_fsm == R_WITHDRAW) || run_aborted) begin
              run.state                    <= STATE_ABORTED;
              run.event_pulse[IRQ_ABORTED] <= 1'b1;
              run.trackable                <= (run.trackable | run.load_ranks) & ~rank_mask;
            end else if (failed_ranks != '0) begin
              run.state                   <= STATE_FAILED;
              run.event_pulse[IRQ_FAILED] <= 1'b1;
            end else begin
              run.state                 <= STATE_DONE;
              run.event_pulse[IRQ_DONE] <= 1'b1;
            end
          end
        end
        default: run_fsm <= R_IDLE;
      endcase
    end
  end

  assign abort_now = abort_pending || (run.abort && run_busy);
  assign withdraw = abort_now && !own.granted;
  assign grant_pulse = (run_fsm == R_REQUEST) && !withdraw && !own.refused && own.granted &&
      own.write_ready;

  assign run.busy = run_busy;
  assign run.owned = own.granted;
  assign run.window_hold = window_busy;
  assign run.windows_run = window_stats_run;
  assign run.windows_skipped = window_stats_skipped;
  assign run.skips_in_row = window_stats_row;

  // ==========================================================================
  // Ownership
  // ==========================================================================
  assign run_request = (run_fsm == R_REQUEST) || (run_fsm == R_RUN) ||
      ((run_fsm == R_WITHDRAW) && own.granted);
  assign own.request = run_request || window_request;
  assign own.request_type = window_busy ? TYPE_WINDOW : TYPE_TRAINING;

  // ==========================================================================
  // Step procedures and the sweep engine
  // ==========================================================================
  ow_trn_seq_run u_run (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_start         (grant_pulse),
      .rank_mask         (rank_mask),
      .step_mask         (step_mask),
      .abort             (abort_now),
      .run_done          (run_done),
      .run_aborted       (run_aborted),
      .failed_ranks      (failed_ranks),
      .trained_ranks     (trained_ranks),
      .rank              (run.rank),
      .step              (run.step),
      .ops_idle          (ops.idle),
      .ops_empty         (ops_empty),
      .reads_pending     (own.reads_pending),
      .svc_ready         (svc_ready),
      .cmd_valid         (cmd_valid),
      .cmd               (cmd),
      .cmd_done          (cmd_done),
      .failed            (rank_failed),
      .record_clear      (record_clear),
      .record_clear_ranks(record_clear_ranks),
      .trained           (trained)
  );

  ow_trn_seq_step u_step (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .cmd_valid         (cmd_valid),
      .cmd               (cmd),
      .cmd_done          (cmd_done),
      .rank              (run.rank),
      .step              (run.step),
      .read_vref_on      (step_mask[STEP_RD_VREF]),
      .write_vref_on     (step_mask[STEP_WR_VREF]),
      .abort             (abort_now),
      .failed            (rank_failed),
      .record_clear      (record_clear),
      .record_clear_ranks(record_clear_ranks),
      .svc_valid         (svc_valid),
      .svc_ready         (svc_ready),
      .svc_kind          (svc_kind),
      .svc_mode          (svc_mode),
      .svc_partial       (svc_partial),
      .svc_job           (svc_job),
      .svc_point_kind    (svc_point_kind),
      .svc_points        (svc_points),
      .svc_code_kind     (svc_code_kind),
      .svc_step_log      (svc_step_log),
      .svc_byte_skip     (svc_byte_skip),
      .svc_vref          (svc_vref),
      .byte_values       (step_values),
      .sweep_begin       (step_sweep_begin),
      .sweep_end         (step_sweep_end),
      .eye               (step_eye.seq),
      .scan_clear        (scan_clear),
      .scan_run          (scan_run),
      .scan_bit          (scan_bit),
      .min_apply         (min_apply),
      .write_eye         (write_eye),
      .bit_skip          (bit_skip),
      .byte_skip         (byte_skip),
      .bit_fail          (bit_fail),
      .active_bits       (active_bits),
      .byte_pass         (byte_pass),
      .byte_fail         (byte_fail),
      .step_first        (step_first),
      .step_kind         (step_kind),
      .shadow_busy       (shadow_busy),
      .shadow_now        (shadow_now),
      .shadow_delay      (shadow_delay),
      .entry_byte_skip   (entry_byte_skip),
      .entry_bits        (entry_bits),
      .cycle_points      (cycle_points),
      .bits_mode         (bits_mode),
      .step_fail_bytes   (step_fail_bytes),
      .record            (record),
      .trained_half      (trained_half)
  );

  // Result scan, verdicts and shadow of the step procedures
  ow_trn_seq_results u_results (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .rank           (run.rank),
      .scan_clear     (scan_clear),
      .scan_run       (scan_run),
      .scan_bit       (scan_bit),
      .min_apply      (min_apply),
      .step_log       (svc_step_log),
      .write_eye      (write_eye),
      .bit_skip       (bit_skip),
      .byte_skip      (byte_skip),
      .bit_found      (eye.bit_found),
      .bit_clipped    (eye.bit_clipped),
      .bit_left       (eye.bit_left),
      .bit_right      (eye.bit_right),
      .byte_found     (eye.byte_found),
      .edge_valid     (record.edge_valid),
      .edge_rank      (record.edge_rank),
      .edge_write     (record.edge_write),
      .edge_bit       (record.edge_bit),
      .edge_left      (record.edge_left),
      .edge_right     (record.edge_right),
      .bit_fail       (bit_fail),
      .active_bits    (active_bits),
      .byte_pass      (byte_pass),
      .byte_fail      (byte_fail),
      .step_first     (step_first),
      .step_kind      (step_kind),
      .settled        (codes_settled),
      .shadow_busy    (shadow_busy),
      .master         (master),
      .codes_now      (shadow_now),
      .delay_now      (shadow_delay),
      .entry_byte_skip(entry_byte_skip),
      .entry_bits     (entry_bits),
      .cycle_points   (cycle_points),
      .bits_mode      (bits_mode),
      .fail_bytes     (step_fail_bytes),
      .bit_deskew     (eye.bit_deskew),
      .bit_values     (bit_values)
  );

  ow_trn_seq_sweep u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .svc_valid     (svc_valid),
      .svc_ready     (svc_ready),
      .svc_kind      (svc_kind),
      .svc_mode      (svc_mode),
      .svc_partial   (svc_partial),
      .svc_rank      (run.rank),
      .svc_step      (run.step),
      .svc_job       (svc_job),
      .svc_point_kind(svc_point_kind),
      .svc_points    (svc_points),
      .svc_code_kind (svc_code_kind),
      .svc_step_log  (svc_step_log),
      .svc_byte_skip (svc_byte_skip),
      .svc_vref      (svc_vref),
      .abort         (abort_now),
      .sweep_begin   (step_sweep_begin),
      .sweep_end     (step_sweep_end),
      .point_done    (step_eye.point_done),
      .owed          (owed),
      .short         (short),
      .due           (due),
      .job_valid     (sweep_job_valid),
      .job_ready     (job_ready && !window_busy),
      .job           (sweep_job),
      .halt          (sweep_halt),
      .ops_empty     (ops_empty),
      .ops_idle      (ops.idle),
      .reads_pending (own.reads_pending)
  );

  ow_trn_seq_refresh u_refresh (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .grant         (grant_pulse),
      .counting      (run_fsm == R_RUN),
      .refreshed     (refreshed),
      .refreshed_rank(ops.op.rank),
      .owed          (owed),
      .short         (short),
      .due           (due)
  );

  assign refreshed = ops.valid && ops.ready && (ops.op.kind == OP_REF);

  // ==========================================================================
  // Tracking windows
  // ==========================================================================
  ow_trn_seq_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .trackable      (run.trackable),
      .training       (run.training),
      .run_busy       (run_busy || run.start),
      .active         (window_active),
      .busy           (window_busy),
      .request        (window_request),
      .granted        (own.granted),
      .write_ready    (own.write_ready),
      .refused        (own.refused && window_busy),
      .reads_pending  (own.reads_pending),
      .ops_idle       (ops.idle),
      .ops_empty      (ops_empty),
      .codes_settled  (codes_settled),
      .window         (window),
      .trained        (trained),
      .trained_rank   (run.rank),
      .trained_half   (trained_half),
      .job_valid      (window_job_valid),
      .job_ready      (job_ready && window_busy),
      .job            (window_job),
      .byte_values    (window_values),
      .sweep_begin    (window_sweep_begin),
      .sweep_end      (window_sweep_end),
      .point_done     (eye.point_done && window_active),
      .point_pass     (eye.point_pass),
      .windows_run    (window_stats_run),
      .windows_skipped(window_stats_skipped),
      .skips_in_row   (window_stats_row),
      .skip_event     (window_skip_event),
      .probed         (window_bytes)
  );

  // ==========================================================================
  // Emitter
  // ==========================================================================
  assign job_valid  = window_busy ? window_job_valid : sweep_job_valid;
  assign job        = window_busy ? window_job : sweep_job;
  assign job_values = window_busy ? window_values : step_values;

  ow_trn_seq_ops u_ops (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job        (job),
      .byte_values(job_values),
      .bit_values (bit_values),
      .halt       (sweep_halt && !window_busy),
      .empty      (ops_empty),
      .settled    (codes_settled),
      .ops        (ops),
      .sweep      (sweep),
      .applied    (applied)
  );

  // ==========================================================================
  // Eye unit, shared by runs and windows
  // ==========================================================================
  assign eye.sweep_begin    = window_active ? window_sweep_begin : step_eye.sweep_begin;
  assign eye.sweep_end      = window_active ? window_sweep_end : step_eye.sweep_end;
  assign eye.mode           = window_active ? SWEEP_WRITE_EYE : step_eye.mode;
  assign eye.step_log       = window_active ? '0 : step_eye.step_log;
  assign eye.bursts         = window_active ? VOTE_W'(1) : step_eye.bursts;
  assign eye.vote_limit     = window_active ? '0 : step_eye.vote_limit;
  assign eye.bit_skip       = window_active ? '0 : step_eye.bit_skip;
  assign eye.byte_skip      = window_active ? ~window_bytes : step_eye.byte_skip;
  assign eye.vref_begin     = step_eye.vref_begin;
  assign eye.vref_point     = step_eye.vref_point;
  assign eye.vref_value     = step_eye.vref_value;
  assign eye.vref_min_width = step_eye.vref_min_width;
  assign eye.vref_end       = step_eye.vref_end;

  always_comb begin
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      eye.base[byte_index] = window_active ? CODE_W'(window.probe_left[byte_index]) :
          step_eye.base[byte_index];
    end
  end

  assign step_eye.point_done       = eye.point_done && !window_active;
  assign step_eye.result_valid     = eye.result_valid;
  assign step_eye.bit_found        = eye.bit_found;
  assign step_eye.bit_left         = eye.bit_left;
  assign step_eye.bit_right        = eye.bit_right;
  assign step_eye.bit_deskew       = eye.bit_deskew;
  assign step_eye.bit_clipped      = eye.bit_clipped;
  assign step_eye.byte_found       = eye.byte_found;
  assign step_eye.byte_code        = eye.byte_code;
  assign step_eye.byte_width       = eye.byte_width;
  assign step_eye.byte_half        = eye.byte_half;
  assign step_eye.point_pass       = eye.point_pass;
  assign step_eye.vref_valid       = eye.vref_valid;
  assign step_eye.vref_byte_found  = eye.vref_byte_found;
  assign step_eye.vref_byte_choice = eye.vref_byte_choice;
  assign step_eye.vref_rank_found  = eye.vref_rank_found;
  assign step_eye.vref_rank_choice = eye.vref_rank_choice;

endmodule
