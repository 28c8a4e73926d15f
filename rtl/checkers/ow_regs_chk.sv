// ============================================================================
// ow_regs_chk.sv : bound checks of the APB slave and its outputs
// ============================================================================

module ow_regs_chk
  import ow_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic       [ APB_ADDR_W-1:0] paddr,
    input logic       [ APB_DATA_W-1:0] pwdata,
    input logic                         pready,
    input logic                         pslverr,
    input logic                         bist_rst_n,
    input logic                         start,
    input logic                         abort,
    input logic                         soft_reset,
    input logic                         classify,
    input logic                         window_commit,
    input window_t    [    WINDOWS-1:0] windows,
    input logic       [    WINDOWS-1:0] window_changed,
    input logic       [    WINDOWS-1:0] window_new,
    input window_t    [    WINDOWS-1:0] windows_shadow,
    input window_t    [    WINDOWS-1:0] windows_pending,
    input logic                         pending,
    input logic       [    WINDOWS-1:0] windows_closed,
    input logic                         drain_busy,
    input logic                         bist_outstanding,
    input logic       [    SHARE_W-1:0] share,
    input logic       [   IRQ_BITS-1:0] irq_status,
    input logic                         ev_done,
    input logic                         ev_prog_error,
    input logic                         ev_fatal,
    input logic                         ev_log_full,
    input logic                         ev_violation,
    input logic                         ev_bitmap_overflow,
    input logic                         ev_write_error,
    input mode_e                        mode,
    input logic       [           63:0] seed,
    input logic       [   DQ_LANES-1:0] bg_word,
    input geometry_t                    geometry,
    input range_t     [     RANGES-1:0] ranges,
    input map_t                         map,
    input logic       [ PROG_IDX_W-1:0] diag_index,
    input logic       [THRESHOLD_W-1:0] lane_threshold,
    input logic       [THRESHOLD_W-1:0] row_threshold,
    input logic       [THRESHOLD_W-1:0] col_threshold,
    input logic       [     RANK_W-1:0] bitmap_rank,
    input logic       [      ROW_W-1:0] bitmap_row_first,
    input run_state_e                   seq_state,
    input logic                         seq_busy,
    input logic                         soft_reset_busy,
    input logic                         classify_busy,
    input logic                         fmap_rd_req,
    input logic                         fmap_rd_ack,
    input logic       [ APB_ADDR_W-1:0] fmap_rd_addr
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

  // Longest failure map read wait allowed to the failure map
  localparam int unsigned FMAP_WAIT_MAX = 8;

  // ==========================================================================
  // Address classes
  // ==========================================================================
  function automatic logic in_fmap_set(logic [APB_ADDR_W-1:0] offset);
    return offset[1:0] == 2'b00 && (
        (offset >= 16'h00C0 && offset <= 16'h00DC) ||
        (offset >= 16'h00F0 && offset <= 16'h00F8) ||
        (offset >= 16'h0200 && offset <= 16'h031C) ||
        (offset >= 16'h0400 && offset <= 16'h05FC) ||
        (offset >= 16'h0600 && offset <= 16'h067C) ||
        (offset >= 16'h1000 && offset <= 16'h2FFC) ||
        (offset >= 16'h4000 && offset <= 16'h5FFC));
  endfunction

  logic fmap_access;
  logic map_access;
  logic start_access;
  logic classify_access;
  logic mode_access;
  logic commit_access;

  assign fmap_access = in_fmap_set(paddr);
  assign map_access   = paddr[1:0] == 2'b00 && paddr >= REG_MAP_BASE && paddr <= REG_MAP_BASE + 16'h1C;
  assign start_access = paddr == REG_CTRL && pwdata[CTRL_START];
  assign classify_access = paddr == REG_CTRL && pwdata[CTRL_CLASSIFY];
  assign mode_access = paddr == REG_MODE;
  assign commit_access = paddr == REG_WINDOW_COMMIT;

  // ==========================================================================
  // Map check, written from the address map rules
  // ==========================================================================
  logic map_legal;

  always_comb begin
    map_legal = 1'b1;
    for (int i = 0; i < PHYS_W; i++) begin
      if (map[i] < MAP_SEL_W'(MAP_SEL_MIN) || map[i] > MAP_SEL_W'(MAP_SEL_MAX)) begin
        map_legal = 1'b0;
      end
      if (i >= PHYS_ROW_LSB && i < PHYS_ROW_LSB + ROW_W && map[i] < MAP_SEL_W'(MAP_WINDOW_MIN)) begin
        map_legal = 1'b0;
      end
      if (i >= PHYS_RANK_LSB && map[i] < MAP_SEL_W'(MAP_WINDOW_MIN)) begin
        map_legal = 1'b0;
      end
      for (int j = i + 1; j < PHYS_W; j++) begin
        if (map[i] == map[j]) begin
          map_legal = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Values of the cycle before
  // ==========================================================================
  typedef struct packed {
    mode_e                  mode;
    logic [63:0]            seed;
    logic [DQ_LANES-1:0]    bg_word;
    geometry_t              geometry;
    range_t [RANGES-1:0]    ranges;
    map_t                   map;
    logic [PROG_IDX_W-1:0]  diag_index;
    logic [THRESHOLD_W-1:0] lane_threshold;
    logic [THRESHOLD_W-1:0] row_threshold;
    logic [THRESHOLD_W-1:0] col_threshold;
    logic [RANK_W-1:0]      bitmap_rank;
    logic [ROW_W-1:0]       bitmap_row_first;
  } locked_t;

  logic [IRQ_BITS-1:0] irq_events;

  always_comb begin
    irq_events                  = '0;
    irq_events[IRQ_DONE]        = ev_done;
    irq_events[IRQ_PROG_ERROR]  = ev_prog_error;
    irq_events[IRQ_FATAL]       = ev_fatal;
    irq_events[IRQ_LOG_FULL]    = ev_log_full;
    irq_events[IRQ_VIOLATION]   = ev_violation;
    irq_events[IRQ_BITMAP_OVF]  = ev_bitmap_overflow;
    irq_events[IRQ_WRITE_ERROR] = ev_write_error;
  end

  locked_t                locked;
  locked_t                locked_before;
  logic                   reset_before;
  logic                   busy_before;
  logic                   refused_before;
  logic                   setup_before;
  logic                   map_legal_before;
  logic                   start_allowed_before;
  logic                   window_before;
  window_t [ WINDOWS-1:0] windows_before;
  logic                   pending_before;
  logic    [ WINDOWS-1:0] closed_before;
  logic                   drain_before;
  logic                   commit_before;
  logic    [ WINDOWS-1:0] changed_before;
  logic    [ WINDOWS-1:0] new_before;
  logic    [IRQ_BITS-1:0] irq_events_before;

  assign locked = '{
          mode: mode,
          seed: seed,
          bg_word: bg_word,
          geometry: geometry,
          ranges: ranges,
          map: map,
          diag_index: diag_index,
          lane_threshold: lane_threshold,
          row_threshold: row_threshold,
          col_threshold: col_threshold,
          bitmap_rank: bitmap_rank,
          bitmap_row_first: bitmap_row_first
      };

  // Any valid window in the active or pending set, or a held window
  logic window_valid;
  logic shadow_valid;

  always_comb begin
    window_valid = |windows_closed;
    shadow_valid = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      window_valid = window_valid || windows[w].valid ||
          ((pending || window_commit) && windows_pending[w].valid);
      shadow_valid = shadow_valid || windows_shadow[w].valid;
    end
  end

  // The checks that take these without reset_before see the reset cycle as
  // one with no START allowed, no commit, drain or held window.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_legal_before     <= 1'b0;
      start_allowed_before <= 1'b0;
      closed_before        <= '0;
      drain_before         <= 1'b0;
      commit_before        <= 1'b0;
    end else begin
      map_legal_before <= map_legal;
      start_allowed_before <= !seq_busy && !soft_reset_busy && seq_state != RUN_FATAL &&
                              (mode == MODE_OFFLINE || share != '0);
      closed_before <= windows_closed;
      drain_before <= drain_busy;
      commit_before <= window_commit;
    end
  end

  always_ff @(posedge clk) begin
    locked_before <= locked;
    reset_before <= !rst_n;
    busy_before <= seq_busy || start;
    refused_before <= pready && pslverr;
    setup_before <= rst_n && psel && !penable;
    window_before <= window_valid;
    windows_before <= windows;
    pending_before <= pending;
    changed_before <= window_changed;
    new_before <= window_new;
    irq_events_before <= irq_events;
  end

  // ==========================================================================
  // Soft reset
  // ==========================================================================
  // bist_rst_n is a gate on rst_n, so this uses sampled values only and no
  // disable condition, which would race the release of rst_n
  a_soft_reset_one_cycle :
  assert property (@(posedge clk) rst_n && !bist_rst_n |=> bist_rst_n || !rst_n)
  else $error("soft reset longer than one cycle");

  // ==========================================================================
  // APB response
  // ==========================================================================
  // A local register completes in its first access cycle when its setup
  // phase was out of reset
  a_no_wait_local :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      psel && penable && setup_before && (pwrite || !fmap_access) |-> pready)
  else $error("wait state on a local register at 0x%h", paddr);

  a_fmap_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pready && pwrite && fmap_access |-> pslverr)
  else $error("write to the failure map set at 0x%h accepted", paddr);

  a_start_refused :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pready && pwrite && start_access &&
      (seq_busy || soft_reset_busy || seq_state == RUN_FATAL ||
       (mode != MODE_OFFLINE && share == '0)) |-> pslverr)
  else $error("START accepted while busy, fatal or online without a share");

  a_classify_refused :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pready && pwrite && classify_access && (seq_busy || classify_busy) |-> pslverr)
  else $error("CLASSIFY accepted while busy or classifying");

  a_map_refused :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pready && pwrite && map_access && window_valid |-> pslverr)
  else $error("MAP written while a window is valid or held");

  a_mode_refused :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pready && pwrite && mode_access && (soft_reset_busy || bist_outstanding) |-> pslverr)
  else $error("MODE written during a soft reset or with BIST requests outstanding");

  a_commit_map_refused :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      pready && pwrite && commit_access && shadow_valid && !map_legal |-> pslverr)
  else $error("window commit accepted under an illegal map");

  a_refused_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      refused_before && !reset_before |->
      locked == locked_before && !start && !abort && !soft_reset && !classify &&
      (!window_commit || pending_before))
  else $error("a refused access had an effect");

  // ==========================================================================
  // Locked configuration and START
  // ==========================================================================
  a_locked_stable :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      busy_before && !reset_before |-> locked == locked_before)
  else $error("locked configuration changed while busy");

  a_map_stable :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      window_before && !reset_before |-> locked.map == locked_before.map)
  else $error("map changed while a window was valid or held");

  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      start |-> start_allowed_before && map_legal_before)
  else $error("START pulse while busy, fatal, without a share or with an illegal map");

  // ==========================================================================
  // Interrupt status
  // ==========================================================================
  // Events of the interrupt table taken from the unit ports, MAP_ERROR left
  // out because it is the register block's own
  a_irq_set :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      !reset_before |-> (irq_status & irq_events_before) == irq_events_before)
  else $error("interrupt event did not set its status bit");

  // ==========================================================================
  // Command pulses
  // ==========================================================================
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) start |=> !start)
  else $error("start longer than one cycle");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) abort |=> !abort)
  else $error("abort longer than one cycle");

  a_classify_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) classify |=> !classify)
  else $error("classify longer than one cycle");

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) window_commit |=> !window_commit)
  else $error("window_commit longer than one cycle");

  // Active windows move only on the edge after a commit pulse
  a_windows_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      !window_commit |=> $stable(
      windows
  ))
  else $error("active windows changed without a commit");

  // A new set becomes active only outside a drain, with no window it changes
  // held, and never in two cycles in a row
  a_commit_free :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed || reset_before)
      window_commit |-> !drain_before && (window_changed & closed_before) == '0 &&
      $past(
      !window_commit
  ))
  else $error("windows activated during a drain or over a held window");

  // The pulse announces the set, which is active from the next cycle. Its
  // masks are compared there with the old and the new set.
  logic [WINDOWS-1:0] expected_changed;
  logic [WINDOWS-1:0] expected_new;

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      expected_changed[w] = windows_before[w].valid && windows_before[w] != windows[w];
      expected_new[w] = windows[w].valid && (!windows_before[w].valid || expected_changed[w]);
    end
  end

  a_commit_masks :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed || reset_before)
      commit_before |-> changed_before == expected_changed && new_before == expected_new)
  else $error("commit masks differ from the old and new sets");

  a_masks_with_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      !window_commit |-> window_changed == '0 && window_new == '0)
  else $error("commit masks outside the pulse");

  // ==========================================================================
  // Failure map read
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH      (APB_ADDR_W),
      .STALL_BOUND(FMAP_WAIT_MAX)
  ) u_fmap_read (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fmap_rd_req),
      .ready(fmap_rd_ack),
      .data (fmap_rd_addr)
  );

  // A request is raised only for a read in the set, with its own address
  a_fmap_request :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      fmap_rd_req |-> psel && penable && !pwrite && fmap_access && fmap_rd_addr == paddr)
  else $error("failure map request without a matching read");

endmodule

bind ow_regs ow_regs_chk u_regs_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .bist_rst_n        (bist_rst_n),
    .start             (start_q),
    .abort             (abort_q),
    .soft_reset        (soft_reset_q),
    .classify          (classify_q),
    .window_commit     (window_commit),
    .windows           (windows_active),
    .window_changed    (window_changed),
    .window_new        (window_new),
    .windows_shadow    (u_win.windows_shadow_q),
    .windows_pending   (u_win.windows_pending_q),
    .pending           (u_win.pending_q),
    .windows_closed    (share_ctl.windows_closed),
    .drain_busy        (share_ctl.drain_busy),
    .bist_outstanding  (share_ctl.bist_outstanding),
    .share             (cfg.share),
    .irq_status        (irq_status_q),
    .ev_done           (seq_ctl.ev_done),
    .ev_prog_error     (seq_ctl.ev_prog_error),
    .ev_fatal          (seq_ctl.ev_fatal),
    .ev_log_full       (fmap_ctl.ev_log_full),
    .ev_violation      (share_ctl.ev_violation),
    .ev_bitmap_overflow(fmap_ctl.ev_bitmap_overflow),
    .ev_write_error    (fmap_ctl.ev_write_error),
    .mode              (cfg.mode),
    .seed              (cfg.seed),
    .bg_word           (cfg.bg_word),
    .geometry          (cfg.geometry),
    .ranges            (cfg.ranges),
    .map               (cfg.map),
    .diag_index        (cfg.diag_index),
    .lane_threshold    (cfg.lane_threshold),
    .row_threshold     (cfg.row_threshold),
    .col_threshold     (cfg.col_threshold),
    .bitmap_rank       (cfg.bitmap_rank),
    .bitmap_row_first  (cfg.bitmap_row_first),
    .seq_state         (seq_ctl.state),
    .seq_busy          (seq_ctl.busy),
    .soft_reset_busy   (share_ctl.soft_reset_busy),
    .classify_busy     (fmap_ctl.classify_busy),
    .fmap_rd_req       (fmap_req_q),
    .fmap_rd_ack       (fmap_ctl.rd_ack),
    .fmap_rd_addr      (fmap_addr_q)
);
