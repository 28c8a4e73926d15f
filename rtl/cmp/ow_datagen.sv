// ============================================================================
// ow_datagen.sv : burst data generator
// ============================================================================

module ow_datagen
  import ow_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  phys_t                      phys,
    input  background_e                background,
    input  logic                       invert,
    input  logic        [        63:0] seed,
    input  logic        [DQ_LANES-1:0] bg_word,
    input  logic        [   TAG_W-1:0] in_tag,
    output logic                       out_valid,
    output logic        [ BURST_W-1:0] out_data,
    output logic        [   TAG_W-1:0] out_tag
);

  // ==========================================================================
  // Keyed background constants
  // ==========================================================================
  localparam int unsigned KEY_W = 64;
  localparam int unsigned KEY_LANES = BURST_W / KEY_W;
  localparam logic [KEY_W-1:0] GOLDEN = 64'h9E37_79B9_7F4A_7C15;
  localparam int unsigned ROTATION[MIX_ROUNDS] = '{13, 29, 41, 7};
  localparam int unsigned STAGES = MIX_ROUNDS;

  typedef logic [KEY_W-1:0] key_t;

  if (DATAGEN_LATENCY != MIX_ROUNDS + 1) begin : g_latency_check
    $error("DATAGEN_LATENCY must be MIX_ROUNDS + 1");
  end

  function automatic key_t rotl(input key_t value, input int unsigned amount);
    return (value << amount) | (value >> (KEY_W - amount));
  endfunction

  // Fixed backgrounds travel as their few control bits and are expanded at the
  // last stage, to avoid carrying 576 bits through every stage.
  typedef struct packed {
    logic [DQ_LANES-1:0] word;
    logic                row0;
    logic                row_term;
    logic                beat_term;
    logic                keyed;
    logic                invert;
  } pattern_t;

  // ==========================================================================
  // Stage valids and tags
  // ==========================================================================
  logic     [STAGES-1:0] stage_valid;
  logic     [ TAG_W-1:0] stage_tag    [STAGES];
  pattern_t              stage_pattern[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
      out_valid   <= stage_valid[STAGES-1];
    end
  end

  // ==========================================================================
  // Input register
  // ==========================================================================
  key_t     mix_start;
  key_t     key_start;
  pattern_t pattern_in;

  always_comb begin
    pattern_in.word      = bg_word;
    pattern_in.row0      = phys.row[0];
    pattern_in.row_term  = (background == BG_CHECKER) || (background == BG_ROWSTR);
    pattern_in.beat_term = (background == BG_CHECKER) || (background == BG_COLSTR);
    pattern_in.keyed     = (background == BG_KEYED);
    pattern_in.invert    = invert;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mix_start        <= seed ^ KEY_W'(phys);
      key_start        <= {seed[31:0], seed[63:32]} ^ GOLDEN;
      stage_pattern[0] <= pattern_in;
      stage_tag[0]     <= in_tag;
    end
  end

  // ==========================================================================
  // Mixing rounds
  // ==========================================================================
  // Round r reads stage r and writes stage r+1. The last round feeds the
  // output register.
  key_t round_x[MIX_ROUNDS][KEY_LANES];
  key_t round_y[MIX_ROUNDS][KEY_LANES];
  key_t hold_x[MIX_ROUNDS-1][KEY_LANES];
  key_t hold_y[MIX_ROUNDS-1][KEY_LANES];
  key_t lane_word[KEY_LANES];

  for (genvar round = 0; round < MIX_ROUNDS; round++) begin : g_round
    for (genvar lane = 0; lane < KEY_LANES; lane++) begin : g_lane
      key_t sum;
      key_t mixed;

      // The lane number enters at the first round, so all nine lanes share
      // the input register.
      if (round == 0) begin : g_first
        assign round_x[round][lane] = mix_start;
        assign round_y[round][lane] = key_start ^ {8{8'(lane)}};
      end else begin : g_next
        assign round_x[round][lane] = hold_x[round-1][lane];
        assign round_y[round][lane] = hold_y[round-1][lane];
      end

      assign sum   = round_x[round][lane] + round_y[round][lane];
      assign mixed = rotl(round_y[round][lane], ROTATION[round]) ^ sum;

      if (round < MIX_ROUNDS - 1) begin : g_hold
        always_ff @(posedge clk) begin
          if (stage_valid[round]) begin
            hold_x[round][lane] <= sum;
            hold_y[round][lane] <= mixed;
          end
        end
      end else begin : g_last
        assign lane_word[lane] = sum ^ mixed;
      end
    end

    if (round < MIX_ROUNDS - 1) begin : g_carry
      always_ff @(posedge clk) begin
        if (stage_valid[round]) begin
          stage_pattern[round+1] <= stage_pattern[round];
          stage_tag[round+1]     <= stage_tag[round];
        end
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  pattern_t               last_pattern;
  logic     [BURST_W-1:0] burst_keyed;
  logic     [BURST_W-1:0] burst_word;

  assign last_pattern = stage_pattern[STAGES-1];

  for (genvar lane = 0; lane < KEY_LANES; lane++) begin : g_keyed
    assign burst_keyed[lane*KEY_W+:KEY_W] = lane_word[lane];
  end

  for (genvar beat = 0; beat < DDR_BEATS; beat++) begin : g_beat
    logic [DQ_LANES-1:0] fixed_beat;
    logic [DQ_LANES-1:0] chosen_beat;
    logic                flip;

    assign flip = (last_pattern.row_term && last_pattern.row0)
        ^ (last_pattern.beat_term && (beat % 2 == 1));
    assign fixed_beat = last_pattern.word ^ {DQ_LANES{flip}};
    assign chosen_beat = last_pattern.keyed ? burst_keyed[beat*DQ_LANES+:DQ_LANES] : fixed_beat;
    assign burst_word[beat*DQ_LANES+:DQ_LANES] = chosen_beat ^ {DQ_LANES{last_pattern.invert}};
  end

  always_ff @(posedge clk) begin
    if (stage_valid[STAGES-1]) begin
      out_data <= burst_word;
      out_tag  <= stage_tag[STAGES-1];
    end
  end

endmodule
