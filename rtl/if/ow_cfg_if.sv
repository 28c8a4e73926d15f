// ============================================================================
// ow_cfg_if.sv : configuration from the registers to every unit
// ============================================================================

// Every field is a register output, stable while the BIST runs.
interface ow_cfg_if;
  import ow_pkg::*;

  mode_e                        mode;
  logic [63:0]                  seed;
  logic [DQ_LANES-1:0]          bg_word;
  geometry_t                    geometry;
  range_t [RANGES-1:0]          ranges;
  map_t                         map;
  logic [PROG_IDX_W-1:0]        diag_index;

  // Mission share
  logic [WEIGHT_W-1:0]          weight_tm;
  logic [WEIGHT_W-1:0]          weight_cpu;
  logic [SHARE_W-1:0]           share;

  // Failure map
  logic [THRESHOLD_W-1:0]       lane_threshold;
  logic [THRESHOLD_W-1:0]       row_threshold;
  logic [THRESHOLD_W-1:0]       col_threshold;
  logic [RANK_W-1:0]            bitmap_rank;
  logic [ROW_W-1:0]             bitmap_row_first;

  // Quarantine windows, active copy, all four change on one edge
  window_t [WINDOWS-1:0]        windows;
  logic                         window_commit;    // pulse, the set in windows changes on the next edge
  logic [WINDOWS-1:0]           window_changed;   // with the pulse, old version was valid and differs
  logic [WINDOWS-1:0]           window_new;       // with the pulse, valid and not valid before, or changed

  modport regs(
      output mode, output seed, output bg_word, output geometry, output ranges, output map,
      output diag_index, output weight_tm, output weight_cpu, output share,
      output lane_threshold, output row_threshold, output col_threshold,
      output bitmap_rank, output bitmap_row_first, output windows, output window_commit,
      output window_changed, output window_new
  );

  modport unit(
      input mode, input seed, input bg_word, input geometry, input ranges, input map,
      input diag_index, input weight_tm, input weight_cpu, input share,
      input lane_threshold, input row_threshold, input col_threshold,
      input bitmap_rank, input bitmap_row_first, input windows, input window_commit,
      input window_changed, input window_new
  );
endinterface
