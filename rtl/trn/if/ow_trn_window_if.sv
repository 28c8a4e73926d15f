// ============================================================================
// ow_trn_window_if.sv : write tracking windows between sequencer and tracker
// ============================================================================

interface ow_trn_window_if;
  import ow_trn_pkg::*;

  // Trained results handed to the tracker at the end of a rank's run
  logic                         trained;        // pulse
  logic [RANK_W-1:0]            trained_rank;
  logic [BYTES-1:0][WIDTH_W-1:0] trained_half;  // half the write eye of each byte, taps

  // Window phase and the latch of its centers
  logic                         opened;         // past the write switch, up to the hand-back
  logic                         latched;        // centers and probes held until opened falls

  // byte_ok follows rank one cycle later, the rest is held from the latch
  logic [RANK_W-1:0]            rank;
  logic [BYTES-1:0]             byte_ok;        // byte tracked, not flagged
  logic [BYTES-1:0][DELAY_W-1:0] center;
  logic [BYTES-1:0][DELAY_W-1:0] probe_left;
  logic [BYTES-1:0][DELAY_W-1:0] probe_right;

  // Probe results and the decision
  logic                         result;         // pulse
  logic [BYTES-1:0]             left_pass;
  logic [BYTES-1:0]             right_pass;
  logic [BYTES-1:0][DELAY_W-1:0] decided;       // new centers, valid one cycle after result
  logic                         skipped;        // pulse, a window grant was refused

  modport seq(output trained, output trained_rank, output trained_half, output opened,
              input latched, output rank, input byte_ok, input center, input probe_left,
              input probe_right, output result, output left_pass, output right_pass,
              input decided, output skipped);
  modport track(input trained, input trained_rank, input trained_half, input opened,
                output latched, input rank, output byte_ok, output center, output probe_left,
                output probe_right, input result, input left_pass, input right_pass,
                output decided, input skipped);
endinterface
