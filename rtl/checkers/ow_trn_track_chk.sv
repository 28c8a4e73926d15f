// ============================================================================
// ow_trn_track_chk.sv : bound checks of the drift tracker
// ============================================================================

module ow_trn_track_chk
  import ow_trn_pkg::*;
#(
    parameter int unsigned LANE_KINDS = 2,
    parameter int unsigned COUNT_W    = 9
) (
    input logic clk,
    input logic rst_n,
    input logic step_valid,
    input logic step_ready,
    input code_t step_code,
    input logic applied_valid,
    input logic [RANK_W-1:0] applied_rank,
    input code_kind_e applied_kind,
    input logic [CODE_INDEX_W-1:0] applied_index,
    input code_source_e applied_source,
    input logic applied_waiting,
    input logic applied_offered,
    input logic [RANK_W-1:0] applied_offered_rank,
    input logic [RANKS-1:0][RANK_EPOCH_W-1:0] epoch,
    input logic vote_valid,
    input logic [RANK_W-1:0] vote_rank,
    input logic [BYTES-1:0][EPOCH_W-1:0] vote_epoch,
    input logic signed [RANKS-1:0][BYTES-1:0][LANE_KINDS-1:0][COUNT_W-1:0] counter,
    input logic [RANKS-1:0][BYTES-1:0][LANE_KINDS-1:0] busy,
    input logic [7:0] read_threshold,
    input logic [7:0] gate_threshold,
    input logic [RANK_W-1:0] window_rank,
    input logic window_latched,
    input logic [BYTES-1:0][DELAY_W-1:0] window_center,
    input logic [BYTES-1:0][DELAY_W-1:0] window_left,
    input logic [BYTES-1:0][DELAY_W-1:0] window_right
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

  localparam int unsigned KIND_READ = 0;
  localparam int unsigned KIND_GATE = 1;

  // ==========================================================================
  // Step channel
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH($bits(code_t))
  ) u_step (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(step_valid),
      .ready(step_ready),
      .data (step_code)
  );

  a_step_code :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      step_valid |-> (step_code.kind == CODE_RD_DQS || step_code.kind == CODE_GATE) &&
      step_code.index < CODE_INDEX_W'(BYTES) && step_code.value <= code_max(
      step_code.kind
  ))
  else $error("step code outside its field or kind");

  // Probes are clamped to the field around the center they came from
  logic probes_around;

  always_comb begin
    probes_around = 1'b1;
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      if (window_left[byte_index] > window_center[byte_index] ||
          window_right[byte_index] < window_center[byte_index]) begin
        probes_around = 1'b0;
      end
    end
  end

  a_window_probes :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) probes_around)
  else $error("window probe on the wrong side of its center");

  // ==========================================================================
  // Latched centers of a window
  // ==========================================================================
  // The latch follows a cycle with an empty code output register by two
  // cycles, the registered monitor and the latch itself.
  a_window_latch_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) $rose(
      window_latched
  ) |-> !$past(
      applied_waiting, 2
  ))
  else $error("window centers latched while a code waited in the output register");

  a_window_latch_held :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      window_latched && $past(
      window_latched
  ) |-> $stable(
      window_center
  ) && $stable(
      window_left
  ) && $stable(
      window_right
  ))
  else $error("window centers or probes changed after the latch");

  a_window_latch_offered :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) $rose(
      window_latched
  ) |-> !$past(
      applied_offered && applied_offered_rank == window_rank, 2
  ))
  else $error("window centers latched while a write DQ override of its rank was offered");

  // The override check starts in the latch cycle, one before window_latched
  logic window_override;

  assign window_override = applied_valid && applied_source == SOURCE_OVERRIDE &&
      applied_kind == CODE_WR_DQ && applied_rank == window_rank;

  a_window_no_override :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      window_latched |-> !window_override && !$past(
      window_override
  ))
  else $error("write DQ override of the window's rank after its centers were latched");

  // ==========================================================================
  // One step outstanding per lane
  // ==========================================================================
  // A lane is outstanding from the step's acceptance on the channel to the
  // first code of the same lane accepted by the PHY. A step presented in the
  // cycle a code of its lane is accepted, or in the next cycle, is dropped by
  // the code channel and never becomes outstanding.
  logic [RANKS-1:0][BYTES-1:0][LANE_KINDS-1:0] outstanding;

  function automatic int unsigned lane_kind(input code_kind_e kind);
    return kind == CODE_GATE ? KIND_GATE : KIND_READ;
  endfunction

  logic                          applied_before_valid;
  logic       [      RANK_W-1:0] applied_before_rank;
  code_kind_e                    applied_before_kind;
  logic       [CODE_INDEX_W-1:0] applied_before_index;
  logic                          step_hit;
  logic                          step_dropped_q;
  logic                          step_dropped;
  logic                          step_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied_before_valid <= 1'b0;
    end else begin
      applied_before_valid <= applied_valid;
    end
    applied_before_rank  <= applied_rank;
    applied_before_kind  <= applied_kind;
    applied_before_index <= applied_index;
  end

  assign step_hit = step_valid && (
      (applied_valid && applied_rank == step_code.rank && applied_kind == step_code.kind &&
       applied_index == step_code.index) ||
      (applied_before_valid && applied_before_rank == step_code.rank &&
       applied_before_kind == step_code.kind && applied_before_index == step_code.index));
  assign step_dropped = step_dropped_q || step_hit;
  assign step_taken = step_valid && step_ready && !step_dropped;

  always_ff @(posedge clk) begin
    if (!rst_n || (step_valid && step_ready)) begin
      step_dropped_q <= 1'b0;
    end else if (step_hit) begin
      step_dropped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (applied_valid && (applied_kind == CODE_RD_DQS || applied_kind == CODE_GATE) &&
          applied_index < CODE_INDEX_W'(BYTES)) begin
        outstanding[applied_rank][applied_index[BYTE_W-1:0]][lane_kind(applied_kind)] <= 1'b0;
      end
      if (step_taken) begin
        outstanding[step_code.rank][step_code.index[BYTE_W-1:0]][lane_kind(step_code.kind)] <= 1'b1;
      end
    end
  end

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      step_taken |->
      !outstanding[step_code.rank][step_code.index[BYTE_W-1:0]][lane_kind(
      step_code.kind
  )])
  else
    $error(
        "second step of rank %0d byte %0d before the first applied", step_code.rank, step_code.index
    );

  // ==========================================================================
  // Epoch filter
  // ==========================================================================
  // A counter moves, or its lane turns busy at a threshold crossing, only
  // after a burst of its rank whose byte epoch equals the current one.
  logic [RANKS-1:0][BYTES-1:0] matching;

  always_comb begin
    matching = '0;
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      matching[vote_rank][byte_index] = vote_valid &&
          vote_epoch[byte_index] == epoch[vote_rank][byte_index*EPOCH_W+:EPOCH_W];
    end
  end

  for (genvar rank = 0; rank < RANKS; rank++) begin : g_rank
    for (genvar byte_index = 0; byte_index < BYTES; byte_index++) begin : g_byte
      for (genvar kind = 0; kind < LANE_KINDS; kind++) begin : g_kind
        a_vote_epoch :
        assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
            ((counter[rank][byte_index][kind] != $past(
            counter[rank][byte_index][kind]
        ) && counter[rank][byte_index][kind] != '0) || (busy[rank][byte_index][kind] && !$past(
            busy[rank][byte_index][kind]
        ))) |-> $past(
            matching[rank][byte_index]
        ))
        else
          $error("vote counted for rank %0d byte %0d without a matching epoch", rank, byte_index);
      end
    end
  end

  // ==========================================================================
  // Counter range
  // ==========================================================================
  logic [7:0] read_threshold_before;
  logic [7:0] gate_threshold_before;
  logic       thresholds_stable;

  // Cleared in reset, so that the thresholds count as changed by it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_threshold_before <= '0;
      gate_threshold_before <= '0;
    end else begin
      read_threshold_before <= read_threshold;
      gate_threshold_before <= gate_threshold;
    end
  end

  assign thresholds_stable = read_threshold == read_threshold_before &&
                             gate_threshold == gate_threshold_before;

  function automatic logic inside_threshold(input logic signed [COUNT_W-1:0] value,
                                            input logic [7:0] threshold);
    logic signed [COUNT_W:0] wide;
    logic signed [COUNT_W:0] limit;
    wide  = (COUNT_W + 1)'(value);
    limit = (COUNT_W + 1)'(threshold);
    return threshold == '0 ? value == '0 : (wide < limit && wide > -limit);
  endfunction

  logic counters_inside;

  always_comb begin
    counters_inside = 1'b1;
    for (int rank = 0; rank < RANKS; rank++) begin
      for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
        if (!inside_threshold(
                counter[rank][byte_index][KIND_READ], read_threshold
            ) || !inside_threshold(
                counter[rank][byte_index][KIND_GATE], gate_threshold
            )) begin
          counters_inside = 1'b0;
        end
      end
    end
  end

  a_counter_range :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      thresholds_stable && $past(
      thresholds_stable
  ) |-> counters_inside)
  else $error("vote counter outside its threshold");

endmodule

bind ow_trn_track ow_trn_track_chk #(
    .LANE_KINDS(LANE_KINDS),
    .COUNT_W   (COUNT_W)
) u_track_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .step_valid           (step.valid),
    .step_ready           (step.ready),
    .step_code            (step.code),
    .applied_valid        (applied.valid),
    .applied_rank         (applied.code.rank),
    .applied_kind         (applied.code.kind),
    .applied_index        (applied.code.index),
    .applied_source       (applied.source),
    .applied_waiting      (applied.waiting),
    .applied_offered      (applied.offered),
    .applied_offered_rank (applied.offered_rank),
    .epoch                (epoch_q),
    .vote_valid           (vote_valid_q),
    .vote_rank            (vote_rank_q),
    .vote_epoch           (vote_epoch_q),
    .counter              (counter_q),
    .busy                 (busy_q),
    .read_threshold       (cfg.read_threshold),
    .gate_threshold       (cfg.gate_threshold),
    .window_rank          (window.rank),
    .window_latched       (window.latched),
    .window_center        (window.center),
    .window_left          (window.probe_left),
    .window_right         (window.probe_right)
);
