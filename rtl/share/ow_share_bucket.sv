// ============================================================================
// ow_share_bucket.sv : BIST share token bucket
// ============================================================================

module ow_share_bucket
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned LEVEL_W    = 12,
    parameter int unsigned FRACTION_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [SHARE_W-1:0] share,

    // Data beats at the controller and heads holding back the idle refill
    input logic w_beat,
    input logic r_beat,
    input logic refill_held,

    // BIST grants of the cycle
    input logic ar_spend,
    input logic aw_spend,

    output logic               one_token,
    output logic               two_tokens,
    output logic [LEVEL_W-1:0] level
);

  localparam int unsigned SUM_W = LEVEL_W + 1;
  localparam logic [SUM_W-1:0] ONE = SUM_W'(1) << FRACTION_W;
  localparam logic [SUM_W-1:0] TWO = SUM_W'(2) << FRACTION_W;
  localparam logic [SUM_W-1:0] LEVEL_MAX = SUM_W'(8) << FRACTION_W;

  // ==========================================================================
  // Gain
  // ==========================================================================
  logic [SUM_W-1:0] gain;
  logic [SUM_W-1:0] sum;

  always_comb begin
    if (w_beat && r_beat) begin
      gain = SUM_W'(share) << 1;
    end else if (w_beat || r_beat) begin
      gain = SUM_W'(share);
    end else if (!refill_held) begin
      gain = ONE;
    end else begin
      gain = '0;
    end
  end

  assign sum = SUM_W'(level) + gain;

  // ==========================================================================
  // Spend and cap
  // ==========================================================================
  // The three outcomes are formed ahead of the grants, so the grants only
  // select one. A grant needs a whole token and two grants need two, so the
  // chosen difference is never negative.
  logic [SUM_W-1:0] after_none;
  logic [SUM_W-1:0] after_one;
  logic [SUM_W-1:0] after_two;
  logic [SUM_W-1:0] next;

  assign after_none = sum;
  assign after_one  = sum - ONE;
  assign after_two  = sum - TWO;

  always_comb begin
    if (ar_spend && aw_spend) begin
      next = after_two;
    end else if (ar_spend || aw_spend) begin
      next = after_one;
    end else begin
      next = after_none;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      level <= '0;
    end else if (next > LEVEL_MAX) begin
      level <= LEVEL_W'(LEVEL_MAX);
    end else begin
      level <= LEVEL_W'(next);
    end
  end

  assign one_token  = SUM_W'(level) >= ONE;
  assign two_tokens = SUM_W'(level) >= TWO;

endmodule
