// ============================================================================
// ow_trn_track_window.sv : write DQ centers, window probes and decisions
// ============================================================================

module ow_trn_track_window
  import ow_trn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ow_trn_cfg_if.unit     cfg,
    ow_trn_window_if.track window,

    input logic [RANKS-1:0] trackable,
    input logic [RANKS-1:0] training,
    input logic [RANKS-1:0] settle,
    input logic [RANKS-1:0] flag_clear,

    // Write DQ codes accepted by the PHY and the output register, registered once
    input logic                       applied_valid,
    input code_source_e               applied_source,
    input logic         [ RANK_W-1:0] applied_rank,
    input logic         [ BYTE_W-1:0] applied_byte,
    input logic         [DELAY_W-1:0] applied_value,
    input logic                       codes_waiting,

    // Write DQ override offered to the code channel, registered once
    input logic                       offered,
    input logic         [ RANK_W-1:0] offered_rank,

    output logic [RANKS-1:0][BYTES-1:0] drift_write,
    output logic [RANKS-1:0][BYTES-1:0] collapse,
    output logic                        drift_event,
    output logic                        collapse_event
);

  localparam int unsigned SUM_W = WIDTH_W + 1;
  localparam int unsigned DIFF_W = DELAY_W + 2;
  localparam logic [DELAY_W-1:0] DELAY_MAX = DELAY_W'((1 << DELAY_W) - 1);

  // ==========================================================================
  // State
  // ==========================================================================
  logic [RANKS-1:0][  BYTES-1:0][DELAY_W-1:0] center_q;
  logic [RANKS-1:0][  BYTES-1:0][DELAY_W-1:0] trained_q;
  logic [RANKS-1:0][  BYTES-1:0][WIDTH_W-1:0] half_q;
  logic [RANKS-1:0]                           half_valid_q;
  logic [RANKS-1:0][  BYTES-1:0]              drift_q;
  logic [RANKS-1:0][  BYTES-1:0]              collapse_q;

  // ==========================================================================
  // Probes of the window's rank
  // ==========================================================================
  // A rank that was not trained since reset uses half the minimum write
  // width. The offset is at least one tap.
  logic [BYTES-1:0][DELAY_W-1:0]              probe_left;
  logic [BYTES-1:0][DELAY_W-1:0]              probe_right;
  logic [BYTES-1:0]                           byte_ok;
  logic                                       rank_ok;

  assign rank_ok = cfg.track_enable && cfg.ranks_present[window.rank] && trackable[window.rank] &&
                   !cfg.track_lock[window.rank] && !training[window.rank];

  always_comb begin
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      logic [WIDTH_W-1:0] half;
      logic [WIDTH_W-1:0] offset;
      logic [  SUM_W-1:0] right;
      logic [DELAY_W-1:0] center;
      center = center_q[window.rank][byte_index];
      half = half_valid_q[window.rank] ? half_q[window.rank][byte_index] :
          (cfg.write_min_width >> 1);
      offset = WIDTH_W'(1);
      if (half > cfg.track_guard && half - cfg.track_guard > WIDTH_W'(1)) begin
        offset = half - cfg.track_guard;
      end
      probe_left[byte_index] = SUM_W'(center) >= SUM_W'(offset) ?
          DELAY_W'(SUM_W'(center) - SUM_W'(offset)) : '0;
      right = SUM_W'(center) + SUM_W'(offset);
      probe_right[byte_index] = right > SUM_W'(DELAY_MAX) ? DELAY_MAX : DELAY_W'(right);
      byte_ok[byte_index] = rank_ok && !drift_q[window.rank][byte_index] &&
          !collapse_q[window.rank][byte_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window.byte_ok <= '0;
    end else begin
      window.byte_ok <= byte_ok;
    end
  end

  // ==========================================================================
  // Latch of the window's centers
  // ==========================================================================
  // The waiting flag is registered with the applied code, so when it shows
  // an empty output register every code transferred before has reached
  // center_q. Overrides are held from the window's request on, but one
  // offered before the request stays offered until the code channel takes
  // it, which a waiting tracking step can put off past the moment the
  // register runs empty. The latch therefore also waits for a write DQ
  // override of the rank offered in the cycle before. The wait is bounded,
  // because no override is newly offered during the window and steps come
  // only from requests already raised and reads in flight at the grant.
  logic                          latch;
  logic                          latched_q;
  logic [BYTES-1:0][DELAY_W-1:0] latched_center_q;
  logic [BYTES-1:0][DELAY_W-1:0] latched_left_q;
  logic [BYTES-1:0][DELAY_W-1:0] latched_right_q;

  assign latch = window.opened && !latched_q && !codes_waiting &&
      !(offered && offered_rank == window.rank);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latched_q        <= 1'b0;
      latched_center_q <= '0;
      latched_left_q   <= '0;
      latched_right_q  <= '0;
    end else begin
      latched_q <= window.opened && (latched_q || latch);
      if (latch) begin
        latched_center_q <= center_q[window.rank];
        latched_left_q   <= probe_left;
        latched_right_q  <= probe_right;
      end
    end
  end

  assign window.latched     = latched_q;
  assign window.center      = latched_center_q;
  assign window.probe_left  = latched_left_q;
  assign window.probe_right = latched_right_q;

  // ==========================================================================
  // Decision
  // ==========================================================================
  // A failing left probe moves the byte one tap right and a failing right
  // probe one tap left. A move past the field or the drift limit flags the
  // byte and keeps its center.
  logic [BYTES-1:0]              move_up;
  logic [BYTES-1:0]              move_down;
  logic [BYTES-1:0]              both_fail;
  logic [BYTES-1:0]              move_ok;
  logic [BYTES-1:0][DELAY_W-1:0] decided;
  logic [BYTES-1:0]              drift_new;
  logic [BYTES-1:0]              collapse_new;
  logic [BYTES-1:0]              decide_ok;

  // Bytes the window did not probe are skipped by the eye and pass both
  // probes, so only held bytes are left out here. A change of TRACK_EN or
  // CODE_LOCK during a window then takes effect after it.
  always_comb begin
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      logic [DELAY_W-1:0] center;
      logic [DELAY_W-1:0] trained;
      logic signed [DIFF_W-1:0] moved;
      logic signed [DIFF_W-1:0] reach;
      logic in_field;
      center = latched_center_q[byte_index];
      trained = trained_q[window.rank][byte_index];
      decide_ok[byte_index] = !drift_q[window.rank][byte_index] &&
          !collapse_q[window.rank][byte_index];
      move_up[byte_index] = decide_ok[byte_index] && !window.left_pass[byte_index] &&
          window.right_pass[byte_index];
      move_down[byte_index] = decide_ok[byte_index] && window.left_pass[byte_index] &&
          !window.right_pass[byte_index];
      both_fail[byte_index] = decide_ok[byte_index] && !window.left_pass[byte_index] &&
          !window.right_pass[byte_index];
      in_field = move_up[byte_index] ? center != DELAY_MAX : center != '0;
      moved = DIFF_W'(center) - DIFF_W'(trained) + (move_up[byte_index] ? DIFF_W'(1) : -DIFF_W'(1));
      reach = signed'(DIFF_W'(cfg.write_drift_limit));
      move_ok[byte_index] = in_field && moved <= reach && moved >= -reach;
      decided[byte_index] = center;
      if (move_ok[byte_index] && move_up[byte_index]) begin
        decided[byte_index] = center + 1'b1;
      end else if (move_ok[byte_index] && move_down[byte_index]) begin
        decided[byte_index] = center - 1'b1;
      end
      drift_new[byte_index] = window.result && (move_up[byte_index] || move_down[byte_index]) &&
          !move_ok[byte_index];
      collapse_new[byte_index] = window.result && both_fail[byte_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window.decided <= '0;
    end else if (window.result) begin
      window.decided <= decided;
    end
  end

  // ==========================================================================
  // Centers and trained values
  // ==========================================================================
  // Outside training, the sweep codes of a window whose centers are latched
  // (probes and decided values) change neither value, and the decision sets
  // the center of its rank. Every other write DQ code outside training, an
  // override or a sweep code of a run that reached the PHY after the run
  // ended, sets both, so the two follow the master copy.
  logic applied_training;
  logic applied_window;
  logic applied_settled;

  assign applied_training = applied_valid && training[applied_rank];
  assign applied_window = applied_source == SOURCE_SWEEP && latched_q &&
      applied_rank == window.rank;
  assign applied_settled = applied_valid && !training[applied_rank] && !applied_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      center_q  <= '0;
      trained_q <= '0;
    end else begin
      for (int rank = 0; rank < RANKS; rank++) begin
        if (settle[rank]) begin
          trained_q[rank] <= center_q[rank];
        end
      end
      if (window.result) begin
        center_q[window.rank] <= decided;
      end
      if (applied_training || applied_settled) begin
        center_q[applied_rank][applied_byte] <= applied_value;
      end
      if (applied_settled) begin
        trained_q[applied_rank][applied_byte] <= applied_value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_q       <= '0;
      half_valid_q <= '0;
    end else if (window.trained) begin
      half_q[window.trained_rank]       <= window.trained_half;
      half_valid_q[window.trained_rank] <= 1'b1;
    end
  end

  // ==========================================================================
  // Flags
  // ==========================================================================
  logic [RANKS-1:0][BYTES-1:0] drift_set;
  logic [RANKS-1:0][BYTES-1:0] collapse_set;
  logic [RANKS-1:0][BYTES-1:0] clear_mask;

  always_comb begin
    drift_set    = '0;
    collapse_set = '0;
    drift_set[window.rank]    = drift_new;
    collapse_set[window.rank] = collapse_new;
    for (int rank = 0; rank < RANKS; rank++) begin
      clear_mask[rank] = {BYTES{flag_clear[rank]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drift_q        <= '0;
      collapse_q     <= '0;
      drift_event    <= 1'b0;
      collapse_event <= 1'b0;
    end else begin
      drift_q        <= (drift_q | drift_set) & ~clear_mask;
      collapse_q     <= (collapse_q | collapse_set) & ~clear_mask;
      drift_event    <= |(drift_set & ~drift_q);
      collapse_event <= |(collapse_set & ~collapse_q);
    end
  end

  assign drift_write = drift_q;
  assign collapse    = collapse_q;

  // A refused window grant is counted by the sequencer
  // verilator lint_off UNUSEDSIGNAL
  logic unused_skipped;
  assign unused_skipped = window.skipped;
  // verilator lint_on UNUSEDSIGNAL

endmodule
