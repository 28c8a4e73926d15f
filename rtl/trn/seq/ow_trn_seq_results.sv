// ============================================================================
// ow_trn_seq_results.sv : eye result scan, verdicts and shadow values
// ============================================================================

module ow_trn_seq_results
  import ow_trn_pkg::*;
  import ow_trn_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ow_trn_cfg_if.unit cfg,

    // Scan control
    input logic [    RANK_W-1:0] rank,
    input logic                  scan_clear,
    input logic                  scan_run,
    input logic [     BIT_W-1:0] scan_bit,
    input logic                  min_apply,
    input logic [STEP_LOG_W-1:0] step_log,
    input logic                  write_eye,
    input logic [      BITS-1:0] bit_skip,
    input logic [     BYTES-1:0] byte_skip,

    // Eye results
    input logic [ BITS-1:0]             bit_found,
    input logic [ BITS-1:0]             bit_clipped,
    input logic [ BITS-1:0][CODE_W-1:0] bit_left,
    input logic [ BITS-1:0][CODE_W-1:0] bit_right,
    input logic [BYTES-1:0]             byte_found,

    // Edge records
    output logic              edge_valid,
    output logic [RANK_W-1:0] edge_rank,
    output logic              edge_write,
    output logic [ BIT_W-1:0] edge_bit,
    output logic [CODE_W-1:0] edge_left,
    output logic [CODE_W-1:0] edge_right,

    // Verdicts
    output logic [ BITS-1:0] bit_fail,
    output logic [ BITS-1:0] active_bits,
    output logic [BYTES-1:0] byte_pass,
    output logic [BYTES-1:0] byte_fail,

    // Shadow, lanes at a step's start and cycle-select candidates
    input  logic                                        step_first,       // first phase of a step
    input  code_kind_e                                  step_kind,        // byte kind of the step
    input  logic                                        settled,
    output logic                                        shadow_busy,
           ow_trn_master_if.seq                         master,
    output logic                [BYTES-1:0][CODE_W-1:0] codes_now,
    output logic                [BYTES-1:0][CODE_W-1:0] delay_now,
    output logic                [BYTES-1:0]             entry_byte_skip,
    output logic                [ BITS-1:0]             entry_bits,
    output logic                [ GATE_W:0]             cycle_points,

    // Deskews written after a step
    input  logic [      1:0]               bits_mode,
    input  logic [BYTES-1:0]               fail_bytes,
    input  logic [ BITS-1:0][DESKEW_W-1:0] bit_deskew,
    output logic [ BITS-1:0][DESKEW_W-1:0] bit_values
);

  // ==========================================================================
  // Shadow
  // ==========================================================================
  // A step begins when its first phase runs after the shadow's last write
  logic                             step_begin;
  logic [   BITS-1:0][DESKEW_W-1:0] deskew_now;
  logic [WIDTH_W-1:0]               min_width;
  logic [   WL_W-1:0]               lowest_leveled;

  assign step_begin = step_first && !shadow_busy;
  assign min_width  = write_eye ? cfg.write_min_width : cfg.read_min_width;

  ow_trn_seq_shadow u_shadow (
      .clk       (clk),
      .rst_n     (rst_n),
      .rank      (rank),
      .load      (step_begin),
      .load_kind (step_kind),
      .load_write(write_eye),
      .settled   (settled),
      .busy      (shadow_busy),
      .master    (master),
      .codes_now (codes_now),
      .delay_now (delay_now),
      .deskew_now(deskew_now)
  );

  // Candidates of WL_CYCLE: every m for which some byte's leveled code plus
  // m whole CK still fits the field
  always_comb begin
    lowest_leveled = '1;
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      if (!byte_skip[byte_index] && (WL_W'(codes_now[byte_index]) < lowest_leveled)) begin
        lowest_leveled = WL_W'(codes_now[byte_index]);
      end
    end
    cycle_points = (GATE_W + 1)'(WL_W'(~lowest_leveled) >> CYCLE_STEP_LOG) + 1'b1;
  end

  // ==========================================================================
  // Deskews written after a step
  // ==========================================================================
  logic [BITS-1:0] keep_bits;

  always_comb begin
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      unique case (bits_mode)
        BITS_RESULT:
        bit_values[bit_index] = keep_bits[bit_index] ? bit_deskew[bit_index] :
            deskew_now[bit_index];
        BITS_CYCLE:
        bit_values[bit_index] = fail_bytes[bit_index/BITS_PER_BYTE] ? deskew_now[bit_index] : '0;
        default: bit_values[bit_index] = '0;
      endcase
    end
  end

  // Lanes a step starts with, restored when they fail it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_byte_skip <= '0;
      entry_bits      <= '0;
    end else if (step_begin) begin
      entry_byte_skip <= byte_skip;
      entry_bits      <= active_bits;
    end
  end

  // ==========================================================================
  // Bit scan
  // ==========================================================================
  logic              scan_valid;
  logic [ BIT_W-1:0] scan_index;
  logic              scan_found;
  logic              scan_skip;
  logic [CODE_W-1:0] scan_left;
  logic [CODE_W-1:0] scan_right;
  logic [  CODE_W:0] scan_width;
  logic              scan_clipped;
  logic              pick_found;
  logic              pick_clipped;
  logic              pick_skip;
  logic [CODE_W-1:0] pick_left;
  logic [CODE_W-1:0] pick_right;

  always_comb begin
    pick_found   = 1'b0;
    pick_clipped = 1'b0;
    pick_skip    = 1'b0;
    pick_left  = '0;
    pick_right = '0;
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      if (scan_bit == BIT_W'(bit_index)) begin
        pick_found = bit_found[bit_index];
        pick_clipped = bit_clipped[bit_index];
        pick_skip = bit_skip[bit_index] || byte_skip[bit_index/BITS_PER_BYTE];
        pick_left = bit_left[bit_index];
        pick_right = bit_right[bit_index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
      scan_index <= '0;
      scan_found <= 1'b0;
      scan_clipped <= 1'b0;
      scan_skip <= 1'b0;
      scan_left <= '0;
      scan_right <= '0;
    end else begin
      scan_valid <= scan_run;
      scan_index <= scan_bit;
      scan_found <= pick_found;
      scan_clipped <= pick_clipped;
      scan_skip <= pick_skip;
      scan_left <= pick_left;
      scan_right <= pick_right;
    end
  end

  // Width in taps, counting both edge points
  assign scan_width = {1'b0, scan_right} - {1'b0, scan_left} + ((CODE_W + 1)'(1) << step_log);

  always_ff @(posedge clk) begin
    if (!rst_n || scan_clear) begin
      bit_fail <= '0;
    end else if (scan_valid) begin
      bit_fail[scan_index] <= !scan_skip && (!scan_found || scan_clipped ||
          (min_apply && (scan_width < (CODE_W + 1)'(min_width))));
    end
  end

  // A bit with no passing run keeps its earlier edges
  assign edge_valid = scan_valid && !scan_skip && scan_found;
  assign edge_rank  = rank;
  assign edge_write = write_eye;
  assign edge_bit   = scan_index;
  assign edge_left  = scan_left;
  assign edge_right = scan_right;

  // ==========================================================================
  // Verdicts
  // ==========================================================================
  always_comb begin
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      active_bits[bit_index] = !bit_skip[bit_index] && !byte_skip[bit_index/BITS_PER_BYTE];
      keep_bits[bit_index] = bit_found[bit_index] && !bit_fail[bit_index] && active_bits[bit_index];
    end
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      byte_pass[byte_index] = byte_found[byte_index] &&
          (keep_bits[byte_index*BITS_PER_BYTE+:BITS_PER_BYTE] != '0);
    end
    byte_fail = ~byte_pass & ~byte_skip;
  end

endmodule
