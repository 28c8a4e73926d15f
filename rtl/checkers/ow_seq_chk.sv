// ============================================================================
// ow_seq_chk.sv : bound checks of the sequencer
// ============================================================================

module ow_seq_chk
  import ow_pkg::*;
  import ow_seq_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start,
    input logic                        abort,
    input logic                        fatal,
    input run_state_e                  state,
    input logic                        busy,
    input logic                        ev_done,
    input logic                        ev_prog_error,
    input logic                        ev_fatal,
    input logic                        run_start,
    input mode_e                       mode,
    input logic       [PROG_IDX_W-1:0] diag_index,
    input geometry_t                   geometry,
    input range_t     [    RANGES-1:0] ranges,
    input logic                        pass_valid,
    input logic                        pass_ready,
    input pass_t                       pass,
    input logic                        step_valid,
    input logic                        step_ready,
    input step_t                       step,
    input error_e                      error,
    input logic                        halt,
    input logic                        drain_busy,
    input logic                        addr_idle,
    input logic                        issue_idle,
    input logic                        cmp_busy,
    input logic                        fmap_busy,
    input logic                        engine_idle,
    input logic                        window_commit,
    input logic       [   WINDOWS-1:0] window_changed,
    input logic       [   WINDOWS-1:0] window_new,
    input logic       [   WINDOWS-1:0] in_use,
    input logic       [   WINDOWS-1:0] in_use_held,
    input logic       [   WINDOWS-1:0] windows_busy
);

  // Reset taken at the last edge. A one-cycle synchronous reset has already
  // risen again when the edge's assertions are evaluated, so this keeps them
  // off in that cycle too. The checks stay off until the first reset, because
  // a simulator may start from a random state with reset released.
  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  // ==========================================================================
  // Step channel
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH      ($bits(step_t)),
      .STALL_BOUND(0)
  ) u_step (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(step_valid),
      .ready(step_ready),
      .data (step)
  );

  // START flushes a pass left over from an aborted run. The flush shows in
  // the cycle after run_start, and disable iff reads current values, so the
  // check is held off by a registered copy of run_start.
  // A pass held at a commit pulse is withdrawn for one cycle and checked
  // again, so the check is held off in the cycle after a pulse as well.
  logic flushed;
  logic recheck;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed <= 1'b0;
      recheck <= 1'b0;
    end else begin
      flushed <= run_start;
      recheck <= window_commit;
    end
  end

  ow_chk_handshake #(
      .WIDTH      ($bits(pass_t)),
      .STALL_BOUND(0)
  ) u_pass (
      .clk  (clk),
      .rst_n(rst_n && !flushed && !recheck),
      .valid(pass_valid),
      .ready(pass_ready),
      .data (pass)
  );

  // A step that was not on the channel a cycle before is new
  logic step_waited;
  logic step_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_waited <= 1'b0;
    end else begin
      step_waited <= step_valid && !step_ready;
    end
  end

  assign step_new = step_valid && !step_waited;

  a_step_only_active :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) step_new |-> $past(
      state
  ) == RUN_ACTIVE)
  else $error("step presented outside an active run");

  a_step_ops :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      step_valid |-> step.op_count != '0 && step.op_count <= 3'(MAX_OPS))
  else $error("step op count out of range");

  a_hammer_step :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      step_valid && step.background == BG_NONE |->
      step.fence && step.op_count == 3'd1 && !step.ops[0].write && step.phys.col == '0)
  else $error("malformed hammer step");

  // ==========================================================================
  // Steps against their instruction
  // ==========================================================================
  // The descriptor taken by the emitter is kept, and every step until the
  // next one must carry its index, iteration and op list and stay in its
  // range or on its hammer rows.
  logic                         taken_valid;
  // Only the fields of each format are compared
  /* verilator lint_off UNUSEDSIGNAL */
  pass_t                        taken;
  element_instr_t               taken_element;
  hammer_instr_t                taken_hammer;
  /* verilator lint_on UNUSEDSIGNAL */
  op_t            [MAX_OPS-1:0] expected_ops;
  logic                         expected_writes;
  logic                         expected_reads;
  background_e                  expected_background;
  logic                         in_span;
  logic                         on_hammer_rows;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      taken_valid <= 1'b0;
    end else if (pass_valid && pass_ready) begin
      taken_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_valid && pass_ready) begin
      taken <= pass;
    end
  end

  assign taken_element = element_instr_t'(taken.instr);
  assign taken_hammer  = hammer_instr_t'(taken.instr);

  always_comb begin
    expected_writes = 1'b0;
    expected_reads  = 1'b0;
    for (int k = 0; k < MAX_OPS; k++) begin
      if (k < int'(taken_element.op_count)) begin
        expected_ops[k] = taken_element.ops[k];
        expected_writes = expected_writes || taken_element.ops[k].write;
        expected_reads  = expected_reads || !taken_element.ops[k].write;
      end else begin
        expected_ops[k] = '0;
      end
    end
  end

  assign expected_background = taken_element.background > BG_KEYED ? BG_SOLID :
                               taken_element.background;

  assign in_span =
      step.phys.col >= taken.span.first.col && step.phys.col <= taken.span.last.col &&
      step.phys.row >= taken.span.first.row && step.phys.row <= taken.span.last.row &&
      step.phys.ba >= taken.span.first.ba && step.phys.ba <= taken.span.last.ba &&
      step.phys.bg >= taken.span.first.bg && step.phys.bg <= taken.span.last.bg &&
      step.phys.rank >= taken.span.first.rank && step.phys.rank <= taken.span.last.rank;

  assign on_hammer_rows =
      step.phys.rank == taken_hammer.rank && step.phys.bg == taken_hammer.bg &&
      step.phys.ba == taken_hammer.ba && step.phys.col == '0 &&
      (step.phys.row == taken_hammer.row_a || step.phys.row == taken_hammer.row_b);

  a_step_instruction :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      step_valid && taken_valid |->
      step.element == taken.index && step.iteration == taken.iteration &&
      taken.kind inside {PASS_ELEMENT, PASS_HAMMER})
  else $error("step index or iteration differs from its pass");

  a_step_element :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      step_valid && taken_valid && taken.kind == PASS_ELEMENT |->
      step.op_count == taken_element.op_count && step.ops == expected_ops &&
      step.background == expected_background &&
      step.row_order == (expected_writes && expected_reads) && in_span)
  else $error("element step differs from its instruction");

  a_step_hammer :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      step_valid && taken_valid && taken.kind == PASS_HAMMER |->
      step.background == BG_NONE && on_hammer_rows)
  else $error("hammer step off its rows");

  // ==========================================================================
  // Fence at a pass boundary
  // ==========================================================================
  // A change of element or iteration starts a new pass. When the new or the
  // previous pass writes, the first step of the new pass carries fence.
  logic                  any_step;
  logic                  pass_wrote;
  logic [PROG_IDX_W-1:0] last_element;
  logic [    ITER_W-1:0] last_iteration;
  logic                  step_writes;
  logic                  step_new_pass;

  always_comb begin
    step_writes = 1'b0;
    for (int k = 0; k < MAX_OPS; k++) begin
      if (k < int'(step.op_count)) begin
        step_writes = step_writes || step.ops[k].write;
      end
    end
  end

  assign step_new_pass = step.element != last_element || step.iteration != last_iteration;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      any_step   <= 1'b0;
      pass_wrote <= 1'b0;
    end else if (step_valid && step_ready) begin
      any_step   <= 1'b1;
      pass_wrote <= step_writes || (pass_wrote && !step_new_pass);
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid && step_ready) begin
      last_element   <= step.element;
      last_iteration <= step.iteration;
    end
  end

  a_pass_fence :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      step_valid && any_step && step_new_pass && (pass_wrote || step_writes) |-> step.fence)
  else $error("first step of a pass after writes without fence");

  // ==========================================================================
  // Run control
  // ==========================================================================
  function automatic logic legal_move(run_state_e from, run_state_e to);
    unique case (from)
      RUN_IDLE, RUN_DONE, RUN_ABORTED, RUN_PROG_ERROR: return to == RUN_WAIT_DRAIN;
      RUN_WAIT_DRAIN: return to inside {RUN_ACTIVE, RUN_ABORTING};
      RUN_ACTIVE: return to inside {RUN_STOPPING, RUN_ABORTING};
      RUN_STOPPING: return to inside {RUN_DONE, RUN_PROG_ERROR, RUN_ABORTING};
      RUN_ABORTING: return to == RUN_ABORTED;
      default: return 1'b0;
    endcase
  endfunction

  // Values of the cycle before
  run_state_e state_before;
  logic       reset_before;
  logic       start_before;
  logic       abort_before;
  logic       fatal_before;
  logic       moved;

  always_ff @(posedge clk) begin
    state_before <= state;
    reset_before <= !rst_n;
    start_before <= start;
    abort_before <= abort;
    fatal_before <= fatal;
  end

  assign moved = state != state_before && !reset_before;

  a_state_move :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      moved |-> state == RUN_FATAL || legal_move(
      state_before, state
  ))
  else $error("state moved from %0d to %0d", state_before, state);

  a_state_start :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      moved && state == RUN_WAIT_DRAIN |-> start_before)
  else $error("run started without START");

  a_state_abort :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      moved && state == RUN_ABORTING |-> abort_before)
  else $error("aborting without ABORT");

  a_state_fatal :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      moved && state == RUN_FATAL |-> fatal_before)
  else $error("fatal without a fatal error");

  a_ev_done :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      ev_done |-> state inside {RUN_DONE, RUN_ABORTED} && $changed(
      state
  ))
  else $error("done event without entering done or aborted");

  a_ev_prog_error :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      ev_prog_error |-> state == RUN_PROG_ERROR && $changed(
      state
  ))
  else $error("program error event without entering program error");

  a_ev_fatal :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ev_fatal |-> state == RUN_FATAL && $changed(
      state
  ))
  else $error("fatal event without entering fatal");

  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) state == RUN_FATAL |=> state == RUN_FATAL)
  else $error("left the fatal state without a reset");

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      abort && !start && !fatal && state inside {RUN_IDLE, RUN_DONE, RUN_ABORTED, RUN_PROG_ERROR} |=>
      $stable(
      state
  ))
  else $error("abort while not busy changed the state");

  // ==========================================================================
  // Windows and drain
  // ==========================================================================
  // Only the fields of each format are compared
  /* verilator lint_off UNUSEDSIGNAL */
  element_instr_t pass_element;
  hammer_instr_t  pass_hammer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           pass_start;
  logic           pass_mark;
  logic           pass_writes;
  logic           final_before;
  logic           run_state;

  assign pass_element = element_instr_t'(pass.instr);
  assign pass_hammer  = hammer_instr_t'(pass.instr);
  assign pass_start   = pass_valid && pass_ready && pass.kind inside {PASS_ELEMENT, PASS_HAMMER};
  assign pass_mark    = pass_start && (pass.kind == PASS_ELEMENT || pass_hammer.count != '0);
  assign run_state    = state inside {RUN_ACTIVE, RUN_STOPPING, RUN_ABORTING};

  always_comb begin
    pass_writes = 1'b0;
    for (int k = 0; k < MAX_OPS; k++) begin
      if (3'(k) < pass_element.op_count) begin
        pass_writes = pass_writes || pass_element.ops[k].write;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_before <= 1'b1;
    end else begin
      final_before <= !run_state;
    end
  end

  // Fence of the next boundary
  // A hammer of no pairs is not a pass here.
  logic last_wrote;
  logic pause_after_write;
  logic pause_last;
  logic pause_before_write;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      last_wrote <= 1'b0;
    end else if (pass_mark || (pass_valid && pass_ready && pass.kind == PASS_PAUSE)) begin
      last_wrote <= pass.kind == PASS_ELEMENT && pass_writes;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      pause_after_write <= 1'b0;
    end else if (pass_valid && pass_ready) begin
      pause_after_write <= pass.kind == PASS_PAUSE && last_wrote;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      pause_last <= 1'b0;
    end else if (pass_valid && pass_ready) begin
      pause_last <= pass.kind == PASS_PAUSE;
    end
  end

  // A writing element that waits behind a pause fences it. Once the pause is
  // over the element only waits for a drain or its announcement.
  assign pause_before_write = pause_last && pass_valid && pass.kind == PASS_ELEMENT &&
      pass_writes && !drain_busy && !(window_commit && window_new != '0);

  a_no_start_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pass_start |-> !drain_busy && !(window_commit && window_new != '0))
  else $error("element or hammer started during a window drain or its announcement");

  a_fenced_drained :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pass_start && ((pass.kind == PASS_ELEMENT && pass_writes) || last_wrote) &&
      (in_use_held & ~pass.hits) != '0 |-> engine_idle)
  else $error("fenced pass started before the engine drained");

  a_engine_idle :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      engine_idle |-> !step_valid && addr_idle && issue_idle)
  else $error("engine idle with a step in a stage");

  a_wait_drain :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      state == RUN_WAIT_DRAIN && mode != MODE_OFFLINE && drain_busy |=> state != RUN_ACTIVE)
  else $error("run went active during a window drain");

  a_end_drained :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      moved && state inside {RUN_DONE, RUN_ABORTED, RUN_PROG_ERROR} |->
      $past(
      engine_idle && !cmp_busy && !fmap_busy
  ))
  else $error("run ended with the engine not drained");

  a_window_stop :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      state == RUN_ACTIVE && mode != MODE_OFFLINE && window_commit &&
      (window_changed & in_use) != '0 && !abort && !fatal |=>
      state == RUN_STOPPING && error == ERR_WINDOW_CHG && halt)
  else $error("window in use changed without a stop");

  a_window_stop_halts :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      state == RUN_STOPPING && error == ERR_WINDOW_CHG |-> halt)
  else $error("window change stop without halt");

  a_pause_released :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (pause_after_write || pause_before_write) && state == RUN_ACTIVE && engine_idle &&
      !(pass_valid && pass_ready) |=> in_use_held == '0)
  else $error("window still in use in a fenced pause");

  a_in_use_released :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      final_before && !reset_before |-> in_use_held == '0)
  else $error("windows still in use after the run");

  a_in_use_marked :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pass_mark |-> (in_use & pass.hits) == pass.hits)
  else $error("started pass did not mark its windows");

  // ==========================================================================
  // Windows busy
  // ==========================================================================
  // The share unit releases an old window version once its bit is low, so
  // every step must find the windows of its pass in the mask in the cycle
  // after it leaves, and a bit may fall only after a cycle with the engine
  // empty. The values of the cycle before are stale after a reset, which
  // disable iff no longer sees at that edge, so those checks leave it out.
  logic               sent_before;
  logic [WINDOWS-1:0] sent_hits;
  logic [WINDOWS-1:0] windows_busy_before;
  logic               engine_idle_before;
  logic               run_ended;

  assign run_ended = state inside {RUN_IDLE, RUN_DONE, RUN_ABORTED, RUN_PROG_ERROR, RUN_FATAL};

  always_ff @(posedge clk) begin
    sent_before         <= step_valid && step_ready && taken_valid && mode != MODE_OFFLINE;
    sent_hits           <= taken.hits;
    windows_busy_before <= windows_busy;
    engine_idle_before  <= engine_idle;
  end

  a_busy_step :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      sent_before && !reset_before |-> (sent_hits & ~windows_busy) == '0)
  else $error("step left with a window of its pass not busy");

  a_busy_in_run :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      run_state && !final_before |-> windows_busy == in_use_held)
  else $error("windows busy differ from the windows in use during a run");

  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (windows_busy & ~windows_busy_before) != '0 && !reset_before |-> !final_before)
  else $error("window marked busy outside a run");

  a_busy_fall :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (windows_busy_before & ~windows_busy) != '0 && !reset_before |-> engine_idle_before)
  else $error("busy window released with the engine not empty");

  a_busy_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      run_ended && engine_idle |=> windows_busy == '0)
  else $error("windows busy kept after the run with the engine empty");

  // The registers lock these while the BIST is busy. A reset returns them to
  // their reset values, so the cycle after it is left out.
  logic                       busy_before;
  mode_e                      mode_before;
  logic      [PROG_IDX_W-1:0] diag_index_before;
  geometry_t                  geometry_before;
  range_t    [    RANGES-1:0] ranges_before;

  always_ff @(posedge clk) begin
    busy_before       <= busy;
    mode_before       <= mode;
    diag_index_before <= diag_index;
    geometry_before   <= geometry;
    ranges_before     <= ranges;
  end

  a_config_stable :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      busy_before && !reset_before |->
      mode == mode_before && diag_index == diag_index_before &&
      geometry == geometry_before && ranges == ranges_before)
  else $error("locked configuration changed during a run");

endmodule

bind ow_seq ow_seq_chk u_seq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (ctl.start),
    .abort         (ctl.abort),
    .fatal         (run.fatal),
    .state         (ctl.state),
    .busy          (ctl.busy),
    .ev_done       (ctl.ev_done),
    .ev_prog_error (ctl.ev_prog_error),
    .ev_fatal      (ctl.ev_fatal),
    .run_start     (run.run_start),
    .mode          (cfg.mode),
    .diag_index    (cfg.diag_index),
    .geometry      (cfg.geometry),
    .ranges        (cfg.ranges),
    .pass_valid    (pass_valid),
    .pass_ready    (pass_ready),
    .pass          (pass),
    .step_valid    (step.valid),
    .step_ready    (step.ready),
    .step          (step.step),
    .error         (ctl.error),
    .halt          (run.halt),
    .drain_busy    (run.drain_busy),
    .addr_idle     (run.addr_idle),
    .issue_idle    (run.issue_idle),
    .cmp_busy      (run.cmp_busy),
    .fmap_busy     (run.fmap_busy),
    .engine_idle   (run.engine_idle),
    .window_commit (cfg.window_commit),
    .window_changed(cfg.window_changed),
    .window_new    (cfg.window_new),
    .in_use        (emit_in_use),
    .in_use_held   (u_emit.in_use_q),
    .windows_busy  (run.windows_busy)
);
