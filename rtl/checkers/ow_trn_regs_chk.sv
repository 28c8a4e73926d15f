// ============================================================================
// ow_trn_regs_chk.sv : bound checks of the training block's APB slave
// ============================================================================

module ow_trn_regs_chk
  import ow_trn_pkg::*;
#(
    parameter int unsigned ACCESS_LATENCY = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic    [APB_ADDR_W-1:0]       paddr,
    input logic                           start_bit,
    input logic                           pready,
    input logic                           pslverr,
    input logic                           irq,
    input logic    [IRQ_CAUSES-1:0]       irq_status,
    input logic    [IRQ_CAUSES-1:0]       irq_enable,
    input logic    [IRQ_CAUSES-1:0]       irq_events,
    input logic                           busy,
    input logic                           start,
    input logic                           abort,
    input logic                           run_busy,
    input logic                           run_owned,
    input logic    [     RANKS-1:0]       train_mask,
    input logic    [     RANKS-1:0]       present_mask,
    input logic    [     STEPS-1:0]       step_mask,
    input logic    [    VOTE_W-1:0]       sweep_bursts,
    input timing_t                        timing,
    input logic    [           6:0][13:0] mode_register,
    input logic    [          31:0]       seed,
    input logic    [          31:0]       mpr_page,
    input logic    [DFI_ADDR_W-1:0]       train_row,
    input logic    [DFI_BANK_W-1:0]       train_bank,
    input logic    [  DFI_BG_W-1:0]       train_bg,
    input logic    [          15:0]       grant_limit,
    input logic    [           3:0]       refresh_pull_in,
    input logic    [           3:0]       refresh_grant_debt,
    input logic    [    VOTE_W-1:0]       vote_limit,
    input logic    [STEP_LOG_W-1:0]       coarse_step_log,
    input logic    [STEP_LOG_W-1:0]       scan_step_log,
    input logic    [STEP_LOG_W-1:0]       eye_step_log,
    input logic    [   WIDTH_W-1:0]       read_min_width,
    input logic    [   WIDTH_W-1:0]       write_min_width,
    input logic    [   WIDTH_W-1:0]       track_guard,
    input logic    [    VREF_W-1:0]       read_vref_first,
    input logic    [           5:0]       read_vref_count,
    input logic    [           2:0]       read_vref_step,
    input logic    [    VREF_W-1:0]       write_vref_first,
    input logic                           write_vref_range,
    input logic    [           5:0]       write_vref_count,
    input logic    [           2:0]       write_vref_step,
    input logic                           override_valid,
    input logic                           override_ready,
    input code_t                          override_code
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
  // Training settings, locked while busy
  // ==========================================================================
  localparam int unsigned CFG_W = $bits(
      timing_t
  ) + 7 * 14 + 64 + DFI_ADDR_W + DFI_BANK_W + DFI_BG_W + 16 + 8 + 2 * VOTE_W + 3 * STEP_LOG_W +
      3 * WIDTH_W + 2 * VREF_W + 19 + 2 * RANKS + STEPS;

  logic [CFG_W-1:0] locked_cfg;

  assign locked_cfg = {
    timing,
    mode_register,
    seed,
    mpr_page,
    train_row,
    train_bank,
    train_bg,
    grant_limit,
    refresh_pull_in,
    refresh_grant_debt,
    sweep_bursts,
    vote_limit,
    coarse_step_log,
    scan_step_log,
    eye_step_log,
    read_min_width,
    write_min_width,
    track_guard,
    read_vref_first,
    read_vref_count,
    read_vref_step,
    write_vref_first,
    write_vref_range,
    write_vref_count,
    write_vref_step,
    train_mask,
    present_mask,
    step_mask
  };

  // ==========================================================================
  // Address classes
  // ==========================================================================
  logic slow_access;
  logic code_write;
  logic start_access;

  assign slow_access = !pwrite && (paddr == REG_CODE_DATA || paddr == REG_EDGE_DATA ||
                       (paddr >= REG_FAIL_DATA && paddr <= REG_FAIL_DATA + 12'h00C &&
                        paddr[1:0] == 2'b00));
  assign code_write = pwrite && paddr == REG_CODE_DATA;
  assign start_access = pwrite && paddr == REG_CTRL && start_bit;

  // ==========================================================================
  // Values of the cycle before
  // ==========================================================================
  logic                  setup_before;
  logic                  busy_before;
  logic                  lock_before;
  logic                  refused_before;
  logic                  reset_before;
  logic [     CFG_W-1:0] locked_before;
  logic [IRQ_CAUSES-1:0] events_before;
  logic                  irq_before;
  logic                  start_allowed_before;

  // The checks that take busy_before and start_allowed_before without
  // reset_before see the reset cycle as one with no run and no START allowed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_before          <= 1'b0;
      start_allowed_before <= 1'b0;
    end else begin
      busy_before <= busy;
      start_allowed_before <= !busy && train_mask != '0 && (train_mask & ~present_mask) == '0 &&
                              step_mask != '0 && sweep_bursts != '0 && sweep_bursts <= VOTE_W'(16);
    end
  end

  always_ff @(posedge clk) begin
    setup_before <= rst_n && psel && !penable;
    lock_before <= busy || run_owned;
    refused_before <= pready && pslverr;
    reset_before <= !rst_n;
    locked_before <= locked_cfg;
    events_before <= irq_events;
    irq_before <= |(irq_status & irq_enable);
  end

  // Access-phase cycles of the current transfer
  logic [3:0] access_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !(psel && penable) || pready) begin
      access_cycles <= '0;
    end else if (access_cycles != '1) begin
      access_cycles <= access_cycles + 1'b1;
    end
  end

  // ==========================================================================
  // APB response
  // ==========================================================================
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> rst_n && psel && penable)
  else $error("pready outside an access phase or in reset");

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready)
  else $error("pslverr without pready");

  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      psel && penable && setup_before && !slow_access && !code_write |-> pready)
  else $error("wait state on a register at 0x%h", paddr);

  a_slow_latency :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pready && slow_access && !pslverr |-> access_cycles >= 4'(ACCESS_LATENCY))
  else $error("code store read at 0x%h completed before its latency", paddr);

  a_start_refused :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pready && start_access && !start_allowed_before && busy_before == busy |-> pslverr)
  else $error("START accepted while busy or with illegal settings");

  a_refused_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      refused_before && !reset_before |-> locked_cfg == locked_before && !start)
  else $error("a refused access had an effect");

  a_locked_stable :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      lock_before && !reset_before |-> locked_cfg == locked_before)
  else $error("training configuration changed while busy or owned");

  // ==========================================================================
  // Pulses and interrupt
  // ==========================================================================
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) start |=> !start)
  else $error("start longer than one cycle");

  // A start pulse follows an accepted CTRL write with START and without ABORT
  logic start_written_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_written_before <= 1'b0;
    end else begin
      start_written_before <= pready && !pslverr && start_access;
    end
  end

  a_start_written :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      start |-> start_written_before)
  else $error("start pulse without an accepted START write");

  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      start |-> start_allowed_before)
  else $error("START pulse while busy or with illegal settings");

  a_abort_busy :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) abort |-> $past(
      run_busy
  ))
  else $error("ABORT pulse without a busy run");

  // irq follows IRQ_STATUS & IRQ_ENABLE of the cycle before
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      !reset_before |-> irq == irq_before)
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE of the cycle before");

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("irq high in reset");

  a_irq_set :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      !reset_before |-> (irq_status & events_before) == events_before)
  else $error("interrupt event did not set its status bit");

  // ==========================================================================
  // Override channel
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH($bits(code_t))
  ) u_override (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(override_valid),
      .ready(override_ready),
      .data (override_code)
  );

  // A new override is not offered while a tracking window holds the DFI
  logic override_waiting_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      override_waiting_before <= 1'b0;
    end else begin
      override_waiting_before <= override_valid && !override_ready;
    end
  end

  a_override_window_hold :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      override_valid && !override_waiting_before |-> !(run_owned && !run_busy))
  else $error("override offered while a tracking window holds the DFI");

  a_override_field :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      override_valid |-> override_code.value <= code_max(
      override_code.kind
  ) && override_code.index < CODE_INDEX_W'(code_per_bit(
      override_code.kind
  ) ? BITS : BYTES))
  else $error("override outside its field or index range");

endmodule

bind ow_trn_regs ow_trn_regs_chk #(
    .ACCESS_LATENCY(ACCESS_LATENCY)
) u_regs_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (apb_psel),
    .penable           (apb_penable),
    .pwrite            (apb_pwrite),
    .paddr             (apb_paddr),
    .start_bit         (apb_pwdata[CTRL_START] && !apb_pwdata[CTRL_ABORT]),
    .pready            (apb_pready),
    .pslverr           (apb_pslverr),
    .irq               (irq),
    .irq_status        (irq_status_q),
    .irq_enable        (irq_enable_q),
    .irq_events        (irq_events),
    .busy              (busy),
    .start             (start_q),
    .abort             (abort_q),
    .run_busy          (run.busy),
    .run_owned         (run.owned),
    .train_mask        (train_mask),
    .present_mask      (present_mask),
    .step_mask         (step_mask),
    .sweep_bursts      (sweep_bursts),
    .timing            (cfg.timing),
    .mode_register     (cfg.mode_register),
    .seed              (cfg.seed),
    .mpr_page          (cfg.mpr_page),
    .train_row         (cfg.train_row),
    .train_bank        (cfg.train_bank),
    .train_bg          (cfg.train_bg),
    .grant_limit       (cfg.grant_limit),
    .refresh_pull_in   (cfg.refresh_pull_in),
    .refresh_grant_debt(cfg.refresh_grant_debt),
    .vote_limit        (cfg.vote_limit),
    .coarse_step_log   (cfg.coarse_step_log),
    .scan_step_log     (cfg.scan_step_log),
    .eye_step_log      (cfg.eye_step_log),
    .read_min_width    (cfg.read_min_width),
    .write_min_width   (cfg.write_min_width),
    .track_guard       (cfg.track_guard),
    .read_vref_first   (cfg.read_vref_first),
    .read_vref_count   (cfg.read_vref_count),
    .read_vref_step    (cfg.read_vref_step),
    .write_vref_first  (cfg.write_vref_first),
    .write_vref_range  (cfg.write_vref_range),
    .write_vref_count  (cfg.write_vref_count),
    .write_vref_step   (cfg.write_vref_step),
    .override_valid    (override.valid),
    .override_ready    (override.ready),
    .override_code     (override.code)
);
