// ============================================================================
// ow_trn_track.sv : read and gate drift tracking, epochs, window decisions
// ============================================================================

module ow_trn_track
  import ow_trn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ow_trn_cfg_if.unit        cfg,
    ow_trn_read_if.sink       reads,
    ow_trn_code_if.source     step,
    ow_trn_applied_if.monitor applied,
    ow_trn_epoch_if.source    epochs,
    ow_trn_window_if.track    window,
    ow_trn_stat_if.track      stat,

    input logic [RANKS-1:0] trackable,
    input logic [RANKS-1:0] training,

    input logic [RANKS-1:0] load
);

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // A lane is one tracked code of a rank and byte: the read DQS delay or the
  // gate delay. Both share the epoch of their rank and byte.
  localparam int unsigned LANE_KINDS = 2;
  localparam int unsigned KIND_READ = 0;
  localparam int unsigned KIND_GATE = 1;
  localparam int unsigned COUNT_W = 9;
  localparam int unsigned NEXT_W = COUNT_W + 1;
  localparam int unsigned DIFF_W = CODE_W + 2;
  localparam int unsigned LANES = RANKS * BYTES * LANE_KINDS;
  localparam int unsigned LANE_W = $clog2(LANES);

  typedef logic [RANKS-1:0][BYTES-1:0][LANE_KINDS-1:0] lane_mask_t;

  function automatic logic [LANE_W-1:0] lane_index(
      input int unsigned rank, input int unsigned byte_index, input int unsigned kind);
    return LANE_W'((rank * BYTES + byte_index) * LANE_KINDS + kind);
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  logic signed [RANKS-1:0][       BYTES-1:0][LANE_KINDS-1:0][COUNT_W-1:0] counter_q;
  logic        [RANKS-1:0][RANK_EPOCH_W-1:0]                              epoch_q;
  logic        [RANKS-1:0][       BYTES-1:0][   DELAY_W-1:0]              read_current_q;
  logic        [RANKS-1:0][       BYTES-1:0][   DELAY_W-1:0]              read_trained_q;
  logic        [RANKS-1:0][       BYTES-1:0][    GATE_W-1:0]              gate_current_q;
  logic        [RANKS-1:0][       BYTES-1:0][    GATE_W-1:0]              gate_trained_q;

  // Lane progress: busy from the threshold crossing to the epoch advance
  lane_mask_t                                                             busy_q;
  lane_mask_t                                                             request_q;
  lane_mask_t                                                             request_up_q;
  lane_mask_t                                                             held_q;

  // ==========================================================================
  // Rank events
  // ==========================================================================
  // A rank's trained values are taken from its current values when its
  // training ends or when software marks it loaded.
  logic        [RANKS-1:0]                                                training_before_q;
  logic        [RANKS-1:0]                                                trackable_before_q;
  logic        [RANKS-1:0]                                                settle;
  logic        [RANKS-1:0]                                                voting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      training_before_q  <= '0;
      trackable_before_q <= '0;
    end else begin
      training_before_q  <= training;
      trackable_before_q <= trackable;
    end
  end

  assign settle = (training_before_q & ~training) | (trackable & ~trackable_before_q) | load;
  assign voting = {RANKS{cfg.track_enable}} & cfg.ranks_present & trackable & ~cfg.track_lock &
                  ~training;

  // Counters restart when a threshold changes, so they stay inside the new one
  logic [7:0] read_threshold_q;
  logic [7:0] gate_threshold_q;
  logic       threshold_changed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_threshold_q <= '0;
      gate_threshold_q <= '0;
    end else begin
      read_threshold_q <= cfg.read_threshold;
      gate_threshold_q <= cfg.gate_threshold;
    end
  end

  assign threshold_changed = read_threshold_q != cfg.read_threshold ||
                             gate_threshold_q != cfg.gate_threshold;

  // ==========================================================================
  // Applied codes, stage 1
  // ==========================================================================
  // The monitor is registered once. The epoch of a code accepted by the PHY
  // in cycle a advances at the edge that ends cycle a+2, so data enables
  // registered by the DFI path from cycle a+3 on carry the new epoch.
  logic                      applied_valid_q;
  logic                      applied_waiting_q;
  logic                      applied_offered_q;
  logic         [RANK_W-1:0] applied_offered_rank_q;
  logic         [RANK_W-1:0] applied_rank_q;
  code_kind_e                applied_kind_q;
  logic         [BYTE_W-1:0] applied_byte_q;
  logic         [CODE_W-1:0] applied_value_q;
  code_source_e              applied_source_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied_valid_q <= 1'b0;
    end else begin
      applied_valid_q <= applied.valid && applied.code.index < CODE_INDEX_W'(BYTES) &&
                         !code_per_bit(applied.code.kind);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied_waiting_q <= 1'b1;
      applied_offered_q <= 1'b0;
    end else begin
      applied_waiting_q <= applied.waiting;
      applied_offered_q <= applied.offered;
    end
  end

  always_ff @(posedge clk) begin
    applied_offered_rank_q <= applied.offered_rank;
  end

  always_ff @(posedge clk) begin
    applied_rank_q   <= applied.code.rank;
    applied_kind_q   <= applied.code.kind;
    applied_byte_q   <= applied.code.index[BYTE_W-1:0];
    applied_value_q  <= applied.code.value;
    applied_source_q <= applied.source;
  end

  // Every read DQS or gate code advances its byte's epoch. A code of another
  // source clears the lane's counter and ends its step, because the code
  // channel drops a step of a lane that another source has overtaken. Outside
  // training such a code becomes the trained value.
  logic                        applied_lane;
  logic       [LANE_KINDS-1:0] applied_kind_hit;
  logic                        applied_other;
  logic                        applied_override;
  lane_mask_t                  cancel;

  always_comb begin
    applied_kind_hit = '0;
    applied_kind_hit[KIND_READ] = applied_kind_q == CODE_RD_DQS;
    applied_kind_hit[KIND_GATE] = applied_kind_q == CODE_GATE;
    applied_lane = applied_valid_q && |applied_kind_hit;
    applied_other = applied_lane && applied_source_q != SOURCE_STEP;
    applied_override = applied_other && !training[applied_rank_q];
    cancel = '0;
    if (applied_other) begin
      cancel[applied_rank_q][applied_byte_q] = applied_kind_hit;
    end
  end

  // ==========================================================================
  // Applied codes, stage 2: epoch advance
  // ==========================================================================
  logic                        advance_q;
  logic                        advance_other_q;
  logic       [    RANK_W-1:0] advance_rank_q;
  logic       [    BYTE_W-1:0] advance_byte_q;
  logic       [LANE_KINDS-1:0] advance_kind_q;
  lane_mask_t                  advance_lane;
  lane_mask_t                  advance_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_q       <= 1'b0;
      advance_other_q <= 1'b0;
    end else begin
      advance_q       <= applied_lane;
      advance_other_q <= applied_other;
    end
  end

  always_ff @(posedge clk) begin
    advance_rank_q <= applied_rank_q;
    advance_byte_q <= applied_byte_q;
    advance_kind_q <= applied_kind_hit;
  end

  always_comb begin
    advance_lane  = '0;
    advance_clear = '0;
    if (advance_q) begin
      advance_lane[advance_rank_q][advance_byte_q] = advance_kind_q;
      if (advance_other_q) begin
        advance_clear[advance_rank_q][advance_byte_q] = advance_kind_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (advance_q) begin
      for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
        if (advance_byte_q == BYTE_W'(byte_index)) begin
          epoch_q[advance_rank_q][byte_index*EPOCH_W+:EPOCH_W] <=
              epoch_q[advance_rank_q][byte_index*EPOCH_W+:EPOCH_W] + 1'b1;
        end
      end
    end
  end

  assign epochs.epoch = epoch_q;

  // ==========================================================================
  // Current and trained values
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_current_q <= '0;
      read_trained_q <= '0;
      gate_current_q <= '0;
      gate_trained_q <= '0;
    end else begin
      for (int rank = 0; rank < RANKS; rank++) begin
        if (settle[rank]) begin
          read_trained_q[rank] <= read_current_q[rank];
          gate_trained_q[rank] <= gate_current_q[rank];
        end
      end
      if (applied_lane && applied_kind_hit[KIND_READ]) begin
        read_current_q[applied_rank_q][applied_byte_q] <= applied_value_q[DELAY_W-1:0];
        if (applied_override) begin
          read_trained_q[applied_rank_q][applied_byte_q] <= applied_value_q[DELAY_W-1:0];
        end
      end
      if (applied_lane && applied_kind_hit[KIND_GATE]) begin
        gate_current_q[applied_rank_q][applied_byte_q] <= applied_value_q[GATE_W-1:0];
        if (applied_override) begin
          gate_trained_q[applied_rank_q][applied_byte_q] <= applied_value_q[GATE_W-1:0];
        end
      end
    end
  end

  // ==========================================================================
  // Votes, stage 1: burst registered
  // ==========================================================================
  // Controller reads and window probe reads vote. Sweep reads of the trainer
  // never do.
  logic                           vote_valid_q;
  logic [RANK_W-1:0]              vote_rank_q;
  logic [ BYTES-1:0][EPOCH_W-1:0] vote_epoch_q;
  logic [ BYTES-1:0]              read_up_q;
  logic [ BYTES-1:0]              read_down_q;
  logic [ BYTES-1:0]              gate_up_q;
  logic [ BYTES-1:0]              gate_down_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vote_valid_q <= 1'b0;
    end else begin
      vote_valid_q <= reads.valid && (!reads.tag.trainer || reads.tag.trn.kind == READ_PROBE);
    end
  end

  always_ff @(posedge clk) begin
    vote_rank_q  <= reads.tag.rank;
    vote_epoch_q <= reads.tag.epoch;
    read_up_q    <= reads.flags.phase_early & ~reads.flags.phase_late;
    read_down_q  <= reads.flags.phase_late & ~reads.flags.phase_early;
    gate_up_q    <= reads.flags.gate_early & ~reads.flags.gate_late;
    gate_down_q  <= reads.flags.gate_late & ~reads.flags.gate_early;
  end

  // ==========================================================================
  // Votes, stage 2: counter update of the burst's rank
  // ==========================================================================
  // The epoch compare and the busy test use the same cycle's state, so a
  // burst is either dropped as busy (before the advance) or as stale (after).
  // A byte counts neither code from a crossing of one of its lanes until the
  // step's epoch advance, nor in the two cycles between another transfer of
  // one of its codes and that epoch advance.
  logic signed [NEXT_W-1:0]                 read_limit;
  logic signed [NEXT_W-1:0]                 gate_limit;
  logic        [ BYTES-1:0]                 epoch_match;
  logic        [ BYTES-1:0][LANE_KINDS-1:0] vote_up;
  logic        [ BYTES-1:0][LANE_KINDS-1:0] vote_count;
  logic signed [NEXT_W-1:0]                 vote_next   [BYTES][LANE_KINDS];
  logic        [ BYTES-1:0][LANE_KINDS-1:0] vote_cross;

  assign read_limit = NEXT_W'(cfg.read_threshold);
  assign gate_limit = NEXT_W'(cfg.gate_threshold);

  // A threshold of 0 turns off the code's steps
  logic [LANE_KINDS-1:0] threshold_set;

  assign threshold_set[KIND_READ] = cfg.read_threshold != '0;
  assign threshold_set[KIND_GATE] = cfg.gate_threshold != '0;

  always_comb begin
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      epoch_match[byte_index] = vote_epoch_q[byte_index] ==
          epoch_q[vote_rank_q][byte_index*EPOCH_W+:EPOCH_W];
      vote_up[byte_index][KIND_READ] = read_up_q[byte_index];
      vote_up[byte_index][KIND_GATE] = gate_up_q[byte_index];
      for (int kind = 0; kind < LANE_KINDS; kind++) begin
        vote_count[byte_index][kind] = vote_valid_q && voting[vote_rank_q] &&
            epoch_match[byte_index] && !threshold_changed && threshold_set[kind] &&
            !(|busy_q[vote_rank_q][byte_index]) && !held_q[vote_rank_q][byte_index][kind] &&
            !(|advance_clear[vote_rank_q][byte_index]) && !(|cancel[vote_rank_q][byte_index]);
        vote_next[byte_index][kind] = NEXT_W'(signed'(counter_q[vote_rank_q][byte_index][kind])) +
            (vote_up[byte_index][kind] ? NEXT_W'(1) : -NEXT_W'(1));
      end
      vote_count[byte_index][KIND_READ] = vote_count[byte_index][KIND_READ] &&
          (read_up_q[byte_index] || read_down_q[byte_index]);
      vote_count[byte_index][KIND_GATE] = vote_count[byte_index][KIND_GATE] &&
          (gate_up_q[byte_index] || gate_down_q[byte_index]);
      vote_cross[byte_index][KIND_READ] = vote_count[byte_index][KIND_READ] &&
          (vote_next[byte_index][KIND_READ] >= read_limit ||
           vote_next[byte_index][KIND_READ] <= -read_limit);
      vote_cross[byte_index][KIND_GATE] = vote_count[byte_index][KIND_GATE] &&
          (vote_next[byte_index][KIND_GATE] >= gate_limit ||
           vote_next[byte_index][KIND_GATE] <= -gate_limit);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else if (threshold_changed) begin
      counter_q <= '0;
    end else begin
      for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
        for (int kind = 0; kind < LANE_KINDS; kind++) begin
          if (vote_count[byte_index][kind]) begin
            counter_q[vote_rank_q][byte_index][kind] <= vote_cross[byte_index][kind] ?
                '0 : vote_next[byte_index][kind][COUNT_W-1:0];
          end
        end
      end
      for (int rank = 0; rank < RANKS; rank++) begin
        if (settle[rank] || !voting[rank]) begin
          counter_q[rank] <= '0;
        end
        for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
          for (int kind = 0; kind < LANE_KINDS; kind++) begin
            if (advance_clear[rank][byte_index][kind]) begin
              counter_q[rank][byte_index][kind] <= '0;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Step checks, beside the counter update
  // ==========================================================================
  // A step that would leave the field or the drift limit holds the lane
  // instead. The check needs only the lane's current and trained values, so
  // it runs in parallel with the counter add.
  logic       [BYTES-1:0][LANE_KINDS-1:0] check_up;
  logic       [BYTES-1:0][LANE_KINDS-1:0] check_pass;
  lane_mask_t                             check_request;
  lane_mask_t                             check_hold;

  always_comb begin
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      for (int kind = 0; kind < LANE_KINDS; kind++) begin
        logic [CODE_W-1:0] current;
        logic [CODE_W-1:0] trained;
        logic [CODE_W-1:0] field_max;
        logic [CODE_W-1:0] limit;
        logic signed [DIFF_W-1:0] moved;
        logic signed [DIFF_W-1:0] reach;
        logic in_field;
        if (kind == KIND_READ) begin
          current   = CODE_W'(read_current_q[vote_rank_q][byte_index]);
          trained   = CODE_W'(read_trained_q[vote_rank_q][byte_index]);
          field_max = code_max(CODE_RD_DQS);
          limit     = CODE_W'(cfg.read_drift_limit);
        end else begin
          current   = gate_current_q[vote_rank_q][byte_index];
          trained   = gate_trained_q[vote_rank_q][byte_index];
          field_max = code_max(CODE_GATE);
          limit     = CODE_W'(cfg.gate_drift_limit);
        end
        check_up[byte_index][kind] = vote_up[byte_index][kind];
        in_field = check_up[byte_index][kind] ? current != field_max : current != '0;
        moved = DIFF_W'(current) - DIFF_W'(trained) +
            (check_up[byte_index][kind] ? DIFF_W'(1) : -DIFF_W'(1));
        reach = signed'(DIFF_W'(limit));
        check_pass[byte_index][kind] = in_field && moved <= reach && moved >= -reach;
      end
    end
  end

  always_comb begin
    check_request = '0;
    check_hold    = '0;
    check_request[vote_rank_q] = vote_cross & check_pass;
    check_hold[vote_rank_q]    = vote_cross & ~check_pass;
  end

  // ==========================================================================
  // Step channel
  // ==========================================================================
  // Waiting requests are served round robin into the output register. The
  // step value is taken from the current value when it is loaded, which is
  // stable because an override cancels the request of its own lane. Requests
  // of a rank that is not tracked are withdrawn in every cycle, but a step
  // already in the output register still goes out.
  logic                    step_valid_q;
  code_t                   step_code_q;
  logic       [LANE_W-1:0] last_pick_q;
  logic                    step_free;
  logic       [ LANES-1:0] candidates;
  logic       [ LANES-1:0] candidates_after;
  logic                    pick_valid;
  logic       [LANE_W-1:0] pick_lane;
  logic       [RANK_W-1:0] pick_rank;
  logic       [BYTE_W-1:0] pick_byte;
  logic                    pick_gate;
  logic                    pick_up;
  logic       [CODE_W-1:0] pick_current;
  lane_mask_t              picked;
  lane_mask_t              untracked;

  always_comb begin
    for (int rank = 0; rank < RANKS; rank++) begin
      untracked[rank] = {(BYTES * LANE_KINDS) {!voting[rank]}};
    end
  end

  assign step_free  = !step_valid_q || step.ready;
  assign candidates = request_q & ~cancel & ~untracked;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      candidates_after[lane] = candidates[lane] && LANE_W'(lane) > last_pick_q;
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_lane  = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (candidates[lane]) begin
        pick_valid = 1'b1;
        pick_lane  = LANE_W'(lane);
      end
    end
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (candidates_after[lane]) begin
        pick_lane = LANE_W'(lane);
      end
    end
  end

  always_comb begin
    pick_rank = '0;
    pick_byte = '0;
    pick_gate = 1'b0;
    pick_up   = 1'b0;
    for (int rank = 0; rank < RANKS; rank++) begin
      for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
        for (int kind = 0; kind < LANE_KINDS; kind++) begin
          if (pick_lane == lane_index(rank, byte_index, kind)) begin
            pick_rank = RANK_W'(rank);
            pick_byte = BYTE_W'(byte_index);
            pick_gate = kind == KIND_GATE;
            pick_up   = request_up_q[rank][byte_index][kind];
          end
        end
      end
    end
    pick_current = pick_gate ? gate_current_q[pick_rank][pick_byte] :
        CODE_W'(read_current_q[pick_rank][pick_byte]);
  end

  always_comb begin
    picked = '0;
    if (step_free && pick_valid) begin
      picked[pick_rank][pick_byte][pick_gate] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
      last_pick_q  <= '0;
    end else if (step_free) begin
      step_valid_q <= pick_valid;
      if (pick_valid) begin
        last_pick_q <= pick_lane;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_free && pick_valid) begin
      step_code_q.rank  <= pick_rank;
      step_code_q.kind  <= pick_gate ? CODE_GATE : CODE_RD_DQS;
      step_code_q.index <= CODE_INDEX_W'(pick_byte);
      step_code_q.value <= pick_up ? pick_current + 1'b1 : pick_current - 1'b1;
    end
  end

  assign step.valid = step_valid_q;
  assign step.code  = step_code_q;

  // ==========================================================================
  // Lane progress
  // ==========================================================================
  lane_mask_t cleared_hold;

  always_comb begin
    cleared_hold = '0;
    for (int rank = 0; rank < RANKS; rank++) begin
      cleared_hold[rank] = {(BYTES * LANE_KINDS) {stat.flag_clear[rank]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q       <= '0;
      request_q    <= '0;
      request_up_q <= '0;
      held_q       <= '0;
    end else begin
      busy_q    <= (busy_q | check_request) & ~advance_lane & ~(request_q & untracked);
      request_q <= (request_q | check_request) & ~cancel & ~picked & ~untracked;
      for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
        for (int kind = 0; kind < LANE_KINDS; kind++) begin
          if (check_request[vote_rank_q][byte_index][kind]) begin
            request_up_q[vote_rank_q][byte_index][kind] <= check_up[byte_index][kind];
          end
        end
      end
      held_q <= (held_q | check_hold) & ~cleared_hold;
    end
  end

  // ==========================================================================
  // Flags
  // ==========================================================================
  logic read_drift_event;

  always_comb begin
    for (int rank = 0; rank < RANKS; rank++) begin
      for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
        stat.drift_read[rank][byte_index] = held_q[rank][byte_index][KIND_READ];
        stat.drift_gate[rank][byte_index] = held_q[rank][byte_index][KIND_GATE];
      end
    end
  end

  assign read_drift_event = |(check_hold & ~held_q);

  // ==========================================================================
  // Write tracking windows
  // ==========================================================================
  logic write_drift_event;
  logic write_applied;

  assign write_applied = applied_valid_q && applied_kind_q == CODE_WR_DQ;

  ow_trn_track_window u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .window        (window),
      .trackable     (trackable),
      .training      (training),
      .settle        (settle),
      .flag_clear    (stat.flag_clear),
      .applied_valid (write_applied),
      .applied_source(applied_source_q),
      .applied_rank  (applied_rank_q),
      .applied_byte  (applied_byte_q),
      .applied_value (applied_value_q[DELAY_W-1:0]),
      .codes_waiting (applied_waiting_q),
      .offered       (applied_offered_q),
      .offered_rank  (applied_offered_rank_q),
      .drift_write   (stat.drift_write),
      .collapse      (stat.collapse),
      .drift_event   (write_drift_event),
      .collapse_event(stat.collapse_event)
  );

  // Read and gate flags are set from stage 3 and write flags from a window
  // decision, so both can be new in one cycle and share the pulse.
  logic drift_event_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drift_event_q <= 1'b0;
    end else begin
      drift_event_q <= read_drift_event;
    end
  end

  assign stat.drift_event = drift_event_q || write_drift_event;

endmodule
