// ============================================================================
// ow_seq.sv : program sequencer and run control
// ============================================================================

module ow_seq
  import ow_pkg::*;
  import ow_seq_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          ow_cfg_if.unit    cfg,
          ow_prog_if.seq    prog,
          ow_seq_ctl_if.seq ctl,
          ow_run_if.seq     run,
          ow_step_if.source step
);

  // ==========================================================================
  // Run state
  // ==========================================================================
  run_state_e                  state;
  logic                        stop_error;
  logic                        stop_halt;
  error_e                      error_code;
  logic       [PROG_IDX_W-1:0] error_index;
  logic                        run_start;
  logic                        ev_done;
  logic                        ev_prog_error;
  logic                        ev_fatal;

  logic                        quiet;
  logic                        engine_idle;
  logic                        emit_finish;
  logic                        emit_fail;
  error_e                      emit_fail_code;
  logic       [PROG_IDX_W-1:0] emit_fail_index;
  logic                        emit_idle;
  logic       [   WINDOWS-1:0] emit_in_use;
  logic       [PROG_IDX_W-1:0] emit_running;
  logic                        drain_done;
  logic                        window_stop;
  logic                        drained;

  assign drained = quiet && emit_idle;

  // Online and diagnostic runs wait for a window drain, offline runs for the
  // mission side
  assign drain_done = cfg.mode == MODE_OFFLINE ? run.mission_drained : !run.drain_busy;

  // The windows marked by a start in the cycle of the commit pulse count as
  // in use, because that start was checked against the old set. Offline runs
  // own the channel and ignore the windows.
  assign window_stop = cfg.window_commit && cfg.mode != MODE_OFFLINE &&
      (cfg.window_changed & emit_in_use) != '0;

  run_state_e                  state_next;
  logic                        stop_error_next;
  logic                        stop_halt_next;
  error_e                      error_code_next;
  logic       [PROG_IDX_W-1:0] error_index_next;
  logic                        run_start_next;
  logic                        ev_done_next;
  logic                        ev_prog_error_next;
  logic                        ev_fatal_next;

  always_comb begin
    state_next         = state;
    stop_error_next    = stop_error;
    stop_halt_next     = stop_halt;
    error_code_next    = error_code;
    error_index_next   = error_index;
    run_start_next     = 1'b0;
    ev_done_next       = 1'b0;
    ev_prog_error_next = 1'b0;
    ev_fatal_next      = 1'b0;

    if (run.fatal && state != RUN_FATAL) begin
      state_next       = RUN_FATAL;
      ev_fatal_next    = 1'b1;
      error_code_next  = run.fatal_code;
      error_index_next = '0;
    end else begin
      unique case (state)
        RUN_IDLE, RUN_DONE, RUN_ABORTED, RUN_PROG_ERROR: begin
          if (ctl.start) begin
            state_next       = RUN_WAIT_DRAIN;
            run_start_next   = 1'b1;
            stop_error_next  = 1'b0;
            stop_halt_next   = 1'b0;
            error_code_next  = ERR_NONE;
            error_index_next = '0;
          end
        end

        RUN_WAIT_DRAIN: begin
          if (ctl.abort) begin
            state_next = RUN_ABORTING;
          end else if (drain_done) begin
            state_next = RUN_ACTIVE;
          end
        end

        RUN_ACTIVE: begin
          if (ctl.abort) begin
            state_next = RUN_ABORTING;
          end else if (window_stop) begin
            state_next       = RUN_STOPPING;
            stop_error_next  = 1'b1;
            stop_halt_next   = 1'b1;
            error_code_next  = ERR_WINDOW_CHG;
            error_index_next = emit_running;
          end else if (emit_fail) begin
            state_next       = RUN_STOPPING;
            stop_error_next  = 1'b1;
            error_code_next  = emit_fail_code;
            error_index_next = emit_fail_index;
          end else if (emit_finish) begin
            state_next = RUN_STOPPING;
          end
        end

        RUN_STOPPING: begin
          if (ctl.abort) begin
            state_next = RUN_ABORTING;
          end else if (drained && stop_error) begin
            state_next         = RUN_PROG_ERROR;
            ev_prog_error_next = 1'b1;
          end else if (drained) begin
            state_next   = RUN_DONE;
            ev_done_next = 1'b1;
          end
        end

        RUN_ABORTING: begin
          if (drained) begin
            state_next   = RUN_ABORTED;
            ev_done_next = 1'b1;
          end
        end

        RUN_FATAL: ;

        default: state_next = RUN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= RUN_IDLE;
      stop_error    <= 1'b0;
      stop_halt     <= 1'b0;
      error_code    <= ERR_NONE;
      error_index   <= '0;
      run_start     <= 1'b0;
      ev_done       <= 1'b0;
      ev_prog_error <= 1'b0;
      ev_fatal      <= 1'b0;
    end else begin
      state         <= state_next;
      stop_error    <= stop_error_next;
      stop_halt     <= stop_halt_next;
      error_code    <= error_code_next;
      error_index   <= error_index_next;
      run_start     <= run_start_next;
      ev_done       <= ev_done_next;
      ev_prog_error <= ev_prog_error_next;
      ev_fatal      <= ev_fatal_next;
    end
  end

  // ==========================================================================
  // Drain detection
  // ==========================================================================
  // Each stage reports its own contents: the step register here, the
  // address map buffer and the issue unit with its input buffer. A step in
  // transit between two of them is always seen by one.
  assign engine_idle = !step.valid && run.addr_idle && run.issue_idle;
  assign quiet = engine_idle && !run.cmp_busy && !run.fmap_busy;

  // ==========================================================================
  // Fetch and checks
  // ==========================================================================
  logic  pass_valid;
  logic  pass_ready;
  pass_t pass;

  ow_seq_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch       (run_start),
      .go           (state == RUN_ACTIVE),
      .mode         (cfg.mode),
      .diag_index   (cfg.diag_index),
      .geometry     (cfg.geometry),
      .ranges       (cfg.ranges),
      .windows      (cfg.windows),
      .window_commit(cfg.window_commit),
      .rd_addr      (prog.rd_addr),
      .rd_data      (prog.rd_data),
      .pass_valid   (pass_valid),
      .pass_ready   (pass_ready),
      .pass         (pass)
  );

  // ==========================================================================
  // Step emitter
  // ==========================================================================
  ow_seq_emit u_emit (
      .clk            (clk),
      .rst_n          (rst_n),
      .launch         (run_start),
      .enable         (state == RUN_ACTIVE),
      .quiet          (quiet),
      .engine_idle    (engine_idle),
      .drain_busy     (run.drain_busy),
      .announce_new   (cfg.window_commit && cfg.window_new != '0),
      .release_windows(!(state inside {RUN_ACTIVE, RUN_STOPPING, RUN_ABORTING})),
      .pass_valid     (pass_valid),
      .pass_ready     (pass_ready),
      .pass           (pass),
      .step_valid     (step.valid),
      .step_ready     (step.ready),
      .step           (step.step),
      .finish         (emit_finish),
      .fail           (emit_fail),
      .fail_code      (emit_fail_code),
      .fail_index     (emit_fail_index),
      .idle           (emit_idle),
      .in_use         (emit_in_use),
      .running_index  (emit_running)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign run.run_start = run_start;
  assign run.run_active = state == RUN_ACTIVE || state == RUN_ABORTING || state == RUN_STOPPING;
  assign run.halt = state == RUN_ABORTING || state == RUN_FATAL ||
                    (state == RUN_STOPPING && stop_halt);
  assign run.engine_idle = engine_idle;

  // Windows whose ops may remain
  // The mask of the windows in use is kept after the run ends until the
  // engine is empty, because a stopped or failed run can still owe
  // responses to ops of its windows.
  logic [WINDOWS-1:0] windows_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows_busy <= '0;
    end else if (state inside {RUN_ACTIVE, RUN_STOPPING, RUN_ABORTING}) begin
      windows_busy <= emit_in_use;
    end else if (engine_idle) begin
      windows_busy <= '0;
    end
  end

  assign run.windows_busy = windows_busy;

  assign ctl.state = state;
  assign ctl.error = error_code;
  assign ctl.error_index = error_index;
  assign ctl.busy          = state == RUN_WAIT_DRAIN || state == RUN_ACTIVE ||
                             state == RUN_ABORTING || state == RUN_STOPPING;
  assign ctl.ev_done = ev_done;
  assign ctl.ev_prog_error = ev_prog_error;
  assign ctl.ev_fatal = ev_fatal;

endmodule
