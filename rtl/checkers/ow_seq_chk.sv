// ============================================================================
// ow_seq_chk.sv : bound checks of the sequencer
// ============================================================================

module ow_seq_chk
  import ow_pkg::*;
  import ow_seq_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       abort,
    input logic       fatal,
    input run_state_e state,
    input logic       busy,
    input logic       ev_done,
    input logic       ev_prog_error,
    input logic       ev_fatal,
    input logic       run_start,
    input logic       run_active,
    input logic       halt,
    input logic       pass_valid,
    input logic       pass_ready,
    input pass_t      pass,
    input logic       quiet,
    input logic       step_valid,
    input logic       step_ready,
    input step_t      step
);

  // Reset taken at the last edge. A one-cycle synchronous reset has already
  // risen again when the edge's assertions are evaluated, so this keeps them
  // off in that cycle too.
  logic reset_seen;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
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
  logic flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed <= 1'b0;
    end else begin
      flushed <= run_start;
    end
  end

  ow_chk_handshake #(
      .WIDTH      ($bits(pass_t)),
      .STALL_BOUND(0)
  ) u_pass (
      .clk  (clk),
      .rst_n(rst_n && !flushed),
      .valid(pass_valid),
      .ready(pass_ready),
      .data (pass)
  );

  a_quiet_empty :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) step_valid |=> !quiet)
  else $error("drained right after a step was presented");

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
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) step_new |-> $past(
      state
  ) == RUN_ACTIVE)
  else $error("step presented outside an active run");

  a_step_ops :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      step_valid |-> step.op_count != '0 && step.op_count <= 3'(MAX_OPS))
  else $error("step op count out of range");

  a_step_addr_clear :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) step_valid |-> step.addr == '0)
  else $error("sequencer set a step address");

  a_hammer_step :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      step_valid && step.background == BG_NONE |->
      step.fence && step.op_count == 3'd1 && !step.ops[0].write && step.phys.col == '0)
  else $error("malformed hammer step");

  // ==========================================================================
  // Run control
  // ==========================================================================
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      busy == (state inside {RUN_WAIT_DRAIN, RUN_ACTIVE, RUN_ABORTING, RUN_STOPPING}))
  else $error("busy does not match the state");

  a_active :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      run_active == (state inside {RUN_ACTIVE, RUN_ABORTING, RUN_STOPPING}))
  else $error("run_active does not match the state");

  a_halt :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      halt == (state inside {RUN_ABORTING, RUN_FATAL}))
  else $error("halt does not match the state");

  a_run_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) run_start |=> !run_start)
  else $error("run_start longer than one cycle");

  a_run_start_state :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) run_start |-> state == RUN_WAIT_DRAIN)
  else $error("run_start outside the start of a run");

  a_ev_done :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      ev_done |-> state inside {RUN_DONE, RUN_ABORTED} && $changed(
      state
  ))
  else $error("done event without entering done or aborted");

  a_ev_prog_error :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      ev_prog_error |-> state == RUN_PROG_ERROR && $changed(
      state
  ))
  else $error("program error event without entering program error");

  a_ev_fatal :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) ev_fatal |-> state == RUN_FATAL && $changed(
      state
  ))
  else $error("fatal event without entering fatal");

  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) state == RUN_FATAL |=> state == RUN_FATAL)
  else $error("left the fatal state without a reset");

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      abort && !start && !fatal && state inside {RUN_IDLE, RUN_DONE, RUN_ABORTED, RUN_PROG_ERROR} |=>
      $stable(
      state
  ))
  else $error("abort while not busy changed the state");

endmodule

bind ow_seq ow_seq_chk u_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (ctl.start),
    .abort        (ctl.abort),
    .fatal        (run.fatal),
    .state        (ctl.state),
    .busy         (ctl.busy),
    .ev_done      (ctl.ev_done),
    .ev_prog_error(ctl.ev_prog_error),
    .ev_fatal     (ctl.ev_fatal),
    .run_start    (run.run_start),
    .run_active   (run.run_active),
    .halt         (run.halt),
    .pass_valid   (pass_valid),
    .pass_ready   (pass_ready),
    .pass         (pass),
    .quiet        (quiet),
    .step_valid   (step.valid),
    .step_ready   (step.ready),
    .step         (step.step)
);
