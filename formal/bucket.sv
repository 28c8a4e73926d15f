// ============================================================================
// bucket.sv : BIST share token bucket level bounds
// ============================================================================

module formal_bucket
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [SHARE_W-1:0] share,
    input logic               w_beat,
    input logic               r_beat,
    input logic               refill_held,
    input logic               ar_spend,
    input logic               aw_spend
);

  localparam int unsigned LEVEL_W = 12;
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned MODEL_W = 16;
  localparam logic signed [MODEL_W-1:0] ONE = MODEL_W'(1) << FRACTION_W;
  localparam logic signed [MODEL_W-1:0] LEVEL_MAX = MODEL_W'(8) << FRACTION_W;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic               one_token;
  logic               two_tokens;
  logic [LEVEL_W-1:0] level;

  ow_share_bucket #(
      .LEVEL_W   (LEVEL_W),
      .FRACTION_W(FRACTION_W)
  ) u_bucket (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .share        (share),
      .w_beat       (w_beat),
      .r_beat       (r_beat),
      .refill_held  (refill_held),
      .ar_spend     (ar_spend),
      .aw_spend     (aw_spend),
      .one_token    (one_token),
      .two_tokens   (two_tokens),
      .level        (level)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // A grant needs a whole token of the registered level, two grants need
  // two, as ow_share grants them (proof firewall, a_bucket_grants)
  logic signed [MODEL_W-1:0] model;
  logic signed [MODEL_W-1:0] spend;
  logic                      started = 1'b0;

  assign spend = (ar_spend ? ONE : '0) + (aw_spend ? ONE : '0);

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (spend <= model);
  end

  // ==========================================================================
  // Reference level
  // ==========================================================================
  // Signed and wide, so a level below zero or above eight tokens shows as
  // such instead of wrapping
  logic signed [MODEL_W-1:0] gain;
  logic signed [MODEL_W-1:0] next;

  always_comb begin
    gain = MODEL_W'(share) * (MODEL_W'(w_beat) + MODEL_W'(r_beat));
    if (!w_beat && !r_beat && !refill_held) begin
      gain = ONE;
    end
    next = model + gain - spend;
    if (next > LEVEL_MAX) begin
      next = LEVEL_MAX;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      model <= '0;
    end else begin
      model <= next;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_level : assert (MODEL_W'(level) == model);
      a_not_negative : assert (model >= 0);
      a_max : assert (model <= LEVEL_MAX);
      a_tokens : assert ((one_token == (model >= ONE)) && (two_tokens == (model >= 2 * ONE)));
    end
  end

endmodule
