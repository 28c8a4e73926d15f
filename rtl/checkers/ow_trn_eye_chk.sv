// ============================================================================
// ow_trn_eye_chk.sv : bound checks of the eye unit
// ============================================================================

module ow_trn_eye_chk
  import ow_trn_pkg::*;
#(
    parameter int unsigned LEN_W        = POINT_W + 1,
    parameter int unsigned VREF_INDEX_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Sweep control and settings
    input logic                     sweep_begin,
    input logic                     sweep_end,
    input logic                     sweep_active,
    input sweep_mode_e              mode,
    input logic        [VOTE_W-1:0] bursts,
    input logic        [ BYTES-1:0] byte_skip,
    input logic                     burst_valid,

    // Vote state
    input logic [BYTES-1:0]             result_taken,
    input logic [BYTES-1:0][VOTE_W-1:0] result_count,
    input logic [ BITS-1:0][VOTE_W-1:0] fail_count,
    input logic [ BITS-1:0][ LEN_W-1:0] run_len,
    input logic [ BITS-1:0][ LEN_W-1:0] best_len,
    input logic [POINT_W:0]             point_index,
    input logic                         point_done,

    // Results
    input logic                           result_valid,
    input logic [ BITS-1:0]               bit_found,
    input logic [ BITS-1:0][  CODE_W-1:0] bit_left,
    input logic [ BITS-1:0][  CODE_W-1:0] bit_right,
    input logic [ BITS-1:0][DESKEW_W-1:0] bit_deskew,
    input logic [ BITS-1:0]               bit_clipped,
    input logic [BYTES-1:0]               byte_found,
    input logic [BYTES-1:0][  CODE_W-1:0] byte_code,

    // Vref scan
    input logic                  vref_begin,
    input logic                  vref_point,
    input logic                  vref_end,
    input logic                  vref_valid,
    input logic [VREF_INDEX_W:0] vref_index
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

  // Cycles from sweep_end to result_valid and from vref_end to vref_valid
  localparam int unsigned RESULT_LATENCY = BYTES + 6;
  localparam int unsigned VREF_LATENCY = BYTES + 3;

  // Cycles from a burst at the input to its result at the counters, and from
  // the result that completes a point to point_done
  localparam int unsigned COMPARE_LATENCY = 3;
  localparam int unsigned VOTE_LATENCY = 2;

  localparam int unsigned POINTS = 1 << POINT_W;
  localparam int unsigned VREF_POINTS = 1 << VREF_INDEX_W;

  logic                                 eye_mode;
  logic                                 wl_mode;

  // Earlier values: history[k] is the value k + 1 cycles ago. They are reset
  // with the unit, because a reset of one cycle would otherwise leave results
  // of the lost sweep in them after the counters have cleared.
  logic [RESULT_LATENCY-1:0]            end_history;
  logic [  VREF_LATENCY-1:0]            vref_end_history;
  logic [  VOTE_LATENCY-1:0][BYTES-1:0] taken_history;
  logic [  VOTE_LATENCY-1:0]            begin_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_history      <= '0;
      vref_end_history <= '0;
      taken_history    <= '0;
      begin_history    <= '0;
    end else begin
      end_history      <= {end_history[RESULT_LATENCY-2:0], sweep_end};
      vref_end_history <= {vref_end_history[VREF_LATENCY-2:0], vref_end};
      taken_history    <= {taken_history[VOTE_LATENCY-2:0], result_taken};
      begin_history    <= {begin_history[VOTE_LATENCY-2:0], sweep_begin};
    end
  end

  assign eye_mode = (mode == SWEEP_READ_EYE) || (mode == SWEEP_WRITE_EYE);
  assign wl_mode  = (mode == SWEEP_WL_EDGE);

  // ==========================================================================
  // Results only after sweep_end
  // ==========================================================================
  a_result_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) $rose(
      result_valid
  ) |-> end_history[RESULT_LATENCY-1])
  else $error("result_valid rose without sweep_end %0d cycles before", RESULT_LATENCY);

  a_result_follows_end :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (sweep_end && !sweep_begin) ##1 (!sweep_begin) [* (RESULT_LATENCY - 1)] |=> result_valid)
  else $error("no results %0d cycles after sweep_end", RESULT_LATENCY);

  a_result_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      sweep_begin |=> !result_valid)
  else $error("result_valid held over sweep_begin");

  a_no_result_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      sweep_active |-> !result_valid)
  else $error("result_valid during a sweep");

  a_end_complete :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      sweep_end |-> (result_count == '0))
  else $error("sweep_end with a point partly collected");

  // ==========================================================================
  // One point_done per N results
  // ==========================================================================
  // Results are counted per byte as they reach the counters. The result that
  // completes a point is seen VOTE_LATENCY cycles before its point_done.
  logic [BYTES-1:0][5:0] taken_since;
  logic [BYTES-1:0]      taken_late;

  assign taken_late = taken_history[VOTE_LATENCY-1];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < BYTES; lane++) begin
      if (!rst_n || sweep_begin || point_done) begin
        taken_since[lane] <= '0;
      end else if (taken_late[lane]) begin
        taken_since[lane] <= taken_since[lane] + 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < BYTES; lane++) begin : g_lane
    logic [5:0] taken_total;

    assign taken_total = taken_since[lane] + 6'(taken_late[lane]);

    a_point_results :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed || sweep_begin)
        point_done && !(wl_mode && byte_skip[lane]) |-> (taken_total == 6'(bursts)))
    else $error("point_done after %0d results of byte %0d, N is %0d", taken_total, lane, bursts);

    a_results_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        taken_total <= 6'(bursts) || (begin_history != '0))
    else $error("byte %0d holds more than N results", lane);

    a_result_range :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed || sweep_begin)
        result_count[lane] <= bursts || (result_count[lane] == '0))
    else $error("result counter of byte %0d out of range", lane);

    for (genvar bit_index = 0; bit_index < BITS_PER_BYTE; bit_index++) begin : g_bit
      localparam int unsigned DQ = lane * BITS_PER_BYTE + bit_index;

      a_fail_range :
      assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
          fail_count[DQ] <= result_count[lane])
      else $error("fail counter of bit %0d above its results", DQ);

      a_run_range :
      assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
          run_len[DQ] <= best_len[DQ] && LEN_W'(best_len[DQ]) <= LEN_W'(point_index))
      else $error("run tracker of bit %0d out of range", DQ);
    end
  end

  a_burst_counted :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      burst_valid && !wl_mode && !sweep_begin && !sweep_end |->
      ##COMPARE_LATENCY (result_taken == '1) || !sweep_active || $past(
      sweep_begin
  ))
  else $error("trainer burst not counted");

  a_point_range :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      point_index <= (POINT_W + 1)'(POINTS))
  else $error("point index out of range");

  // ==========================================================================
  // Result contents
  // ==========================================================================
  for (genvar dq = 0; dq < BITS; dq++) begin : g_result
    localparam int unsigned LANE = dq / BITS_PER_BYTE;

    logic [CODE_W-1:0] center;

    assign center = CODE_W'(({1'b0, bit_left[dq]} + {1'b0, bit_right[dq]}) >> 1);

    a_left_right :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        result_valid && bit_found[dq] |-> bit_left[dq] <= bit_right[dq])
    else $error("bit %0d: left edge beyond the right edge", dq);

    a_found_only_eye :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        result_valid && bit_found[dq] |-> eye_mode && byte_found[LANE])
    else $error("bit %0d found outside an eye sweep or in a dead byte", dq);

    a_clip_value :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        result_valid && bit_clipped[dq] |-> bit_found[dq] && (bit_deskew[dq] == '1))
    else $error("bit %0d clipped below the field maximum", dq);

    a_dead_deskew :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        result_valid && !bit_found[dq] |-> (bit_deskew[dq] == '0))
    else $error("bit %0d without an eye carries a deskew", dq);

    a_deskew_read :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        result_valid && bit_found[dq] && !bit_clipped[dq] && (mode == SWEEP_READ_EYE) |->
        byte_code[LANE] == center + CODE_W'(bit_deskew[dq]))
    else $error("bit %0d: read deskew does not reach the byte code", dq);

    a_deskew_write :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        result_valid && bit_found[dq] && !bit_clipped[dq] && (mode == SWEEP_WRITE_EYE) |->
        center == byte_code[LANE] + CODE_W'(bit_deskew[dq]))
    else $error("bit %0d: write deskew does not reach the byte code", dq);
  end

  // ==========================================================================
  // Vref scan
  // ==========================================================================
  a_vref_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) $rose(
      vref_valid
  ) |-> vref_end_history[VREF_LATENCY-1])
  else $error("vref_valid rose without vref_end %0d cycles before", VREF_LATENCY);

  a_vref_point_results :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      vref_point |-> result_valid)
  else $error("vref_point without the results of a sweep");

  a_vref_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      vref_begin |=> !vref_valid)
  else $error("vref_valid held over vref_begin");

  a_vref_range :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      vref_index <= (VREF_INDEX_W + 1)'(VREF_POINTS))
  else $error("Vref point index out of range");

endmodule

bind ow_trn_eye ow_trn_eye_chk #(
    .LEN_W       (LEN_W),
    .VREF_INDEX_W(VREF_INDEX_W)
) u_trn_eye_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .sweep_begin (eye.sweep_begin),
    .sweep_end   (eye.sweep_end),
    .sweep_active(sweep_active),
    .mode        (mode),
    .bursts      (bursts),
    .byte_skip   (byte_skip),
    .burst_valid (burst_valid),
    .result_taken(result_taken),
    .result_count(result_count),
    .fail_count  (fail_count),
    .run_len     (run_len),
    .best_len    (best_len),
    .point_index (point_index),
    .point_done  (eye.point_done),
    .result_valid(eye.result_valid),
    .bit_found   (eye.bit_found),
    .bit_left    (eye.bit_left),
    .bit_right   (eye.bit_right),
    .bit_deskew  (eye.bit_deskew),
    .bit_clipped (eye.bit_clipped),
    .byte_found  (eye.byte_found),
    .byte_code   (eye.byte_code),
    .vref_begin  (eye.vref_begin),
    .vref_point  (eye.vref_point),
    .vref_end    (eye.vref_end),
    .vref_valid  (eye.vref_valid),
    .vref_index  (vref_index)
);
