// ============================================================================
// ow_trn_pkg.sv : training block widths, records and register map
// ============================================================================

package ow_trn_pkg;

  // ==========================================================================
  // Channel
  // ==========================================================================
  localparam int unsigned RANKS         = 4;
  localparam int unsigned RANK_W        = 2;
  localparam int unsigned BYTES         = 9;
  localparam int unsigned BYTE_W        = 4;
  localparam int unsigned BITS_PER_BYTE = 8;
  localparam int unsigned BITS          = BYTES * BITS_PER_BYTE;
  localparam int unsigned BIT_W         = 7;
  localparam int unsigned BEATS         = 8;
  localparam int unsigned PHASES        = 4;
  localparam int unsigned PHASE_W       = 2;

  // ==========================================================================
  // DFI at a 1:4 ratio
  // ==========================================================================
  // Bit p*144+h*72+d of the data word is phase p, half h (beat 2p+h of a burst
  // that starts in phase 0), DQ d. Mask bit p*18+h*9+b is byte b of that beat.
  localparam int unsigned DFI_ADDR_W     = 17;
  localparam int unsigned DFI_BANK_W     = 2;
  localparam int unsigned DFI_BG_W       = 2;
  localparam int unsigned PHASE_DATA_W   = 2 * BITS;
  localparam int unsigned DFI_DATA_W     = PHASES * PHASE_DATA_W;
  localparam int unsigned PHASE_MASK_W   = 2 * BYTES;
  localparam int unsigned DFI_MASK_W     = PHASES * PHASE_MASK_W;
  localparam int unsigned PHYMSTR_TYPE_W = 2;
  localparam int unsigned CTRLUPD_TYPE_W = 2;
  localparam int unsigned PHYUPD_TYPE_W  = 2;

  // DDR4 command bits on the address bus when act_n is high
  localparam int unsigned ADDR_RAS_N = 16;
  localparam int unsigned ADDR_CAS_N = 15;
  localparam int unsigned ADDR_WE_N  = 14;
  localparam int unsigned ADDR_BC_N  = 12;
  localparam int unsigned ADDR_AP    = 10;

  typedef struct packed {
    logic [DFI_ADDR_W-1:0] address;
    logic [DFI_BANK_W-1:0] bank;
    logic [DFI_BG_W-1:0]   bg;
    logic                  act_n;
    logic [RANKS-1:0]      cs_n;
    logic [RANKS-1:0]      cke;
    logic [RANKS-1:0]      odt;
    logic                  reset_n;
  } dfi_cmd_t;

  // Controller-to-PHY direction of one DFI cycle
  typedef struct packed {
    dfi_cmd_t [PHASES-1:0]  cmd;
    logic [PHASES-1:0]      wrdata_en;
    logic [DFI_DATA_W-1:0]  wrdata;
    logic [DFI_MASK_W-1:0]  wrdata_mask;
    logic [PHASES-1:0]      rddata_en;
  } dfi_drive_t;

  // Deselect: no rank selected, DRAM powered up and out of reset
  localparam dfi_cmd_t DFI_DESELECT = '{
      address: '0,
      bank:    '0,
      bg:      '0,
      act_n:   1'b1,
      cs_n:    '1,
      cke:     '1,
      odt:     '0,
      reset_n: 1'b1
  };

  // ==========================================================================
  // Codes
  // ==========================================================================
  // Delays are in taps of 1/64 UI, so one CK is 128 taps.
  localparam int unsigned TAPS_PER_UI  = 64;
  localparam int unsigned TAPS_PER_CK  = 128;
  localparam int unsigned CODE_KIND_W  = 3;
  localparam int unsigned CODE_INDEX_W = 7;
  localparam int unsigned CODE_W       = 11;
  localparam int unsigned WL_W         = 9;
  localparam int unsigned GATE_W       = 11;
  localparam int unsigned DELAY_W      = 7;
  localparam int unsigned DESKEW_W     = 6;
  localparam int unsigned VREF_W       = 6;

  typedef enum logic [CODE_KIND_W-1:0] {
    CODE_WL        = 3'd0,   // write-leveling DQS delay, per byte
    CODE_GATE      = 3'd1,   // read gate delay, per byte
    CODE_RD_DQS    = 3'd2,   // read DQS delay, per byte
    CODE_WR_DQ     = 3'd3,   // write DQ delay, per byte
    CODE_RD_VREF   = 3'd4,   // PHY read Vref, per byte
    CODE_RD_DESKEW = 3'd5,   // read deskew, per bit
    CODE_WR_DESKEW = 3'd6    // write deskew, per bit
  } code_kind_e;

  localparam int unsigned CODE_KINDS = 7;

  typedef struct packed {
    logic [RANK_W-1:0]       rank;
    code_kind_e              kind;
    logic [CODE_INDEX_W-1:0] index;
    logic [CODE_W-1:0]       value;
  } code_t;

  // Source of a code on the code channel
  typedef enum logic [1:0] {
    SOURCE_SWEEP    = 2'd0,
    SOURCE_STEP     = 2'd1,
    SOURCE_OVERRIDE = 2'd2
  } code_source_e;

  function automatic logic [CODE_W-1:0] code_max(input code_kind_e kind);
    case (kind)
      CODE_WL:                       return CODE_W'((1 << WL_W) - 1);
      CODE_GATE:                     return CODE_W'((1 << GATE_W) - 1);
      CODE_RD_DQS, CODE_WR_DQ:       return CODE_W'((1 << DELAY_W) - 1);
      CODE_RD_VREF:                  return CODE_W'((1 << VREF_W) - 1);
      default:                       return CODE_W'((1 << DESKEW_W) - 1);
    endcase
  endfunction

  function automatic logic code_per_bit(input code_kind_e kind);
    return (kind == CODE_RD_DESKEW) || (kind == CODE_WR_DESKEW);
  endfunction

  // The PHY applies an accepted code to data enables it receives this many
  // cycles or more after the acceptance.
  localparam int unsigned CODE_APPLY_CYCLES = 4;

  // ==========================================================================
  // Read tags
  // ==========================================================================
  localparam int unsigned EPOCH_W       = 2;
  localparam int unsigned RANK_EPOCH_W  = BYTES * EPOCH_W;
  localparam int unsigned PATTERN_KEY_W = 16;
  localparam int unsigned TAG_DEPTH     = 32;

  typedef enum logic [2:0] {
    READ_GATE  = 3'd0,   // MPR read for gate samples, data not compared
    READ_MPR   = 3'd1,   // MPR read compared against the MPR page
    READ_DATA  = 3'd2,   // training-row read compared against the keyed pattern
    READ_PROBE = 3'd3    // tracking-window read, compared and voted
  } read_kind_e;

  typedef struct packed {
    read_kind_e               kind;
    logic [PATTERN_KEY_W-1:0] key;
  } trn_tag_t;

  typedef struct packed {
    logic                    trainer;
    logic [RANK_W-1:0]       rank;
    logic [RANK_EPOCH_W-1:0] epoch;
    trn_tag_t                trn;
  } read_tag_t;

  // PHY sideband returned with each read burst
  typedef struct packed {
    logic [BYTES-1:0] gate_sample;
    logic [BYTES-1:0] phase_early;
    logic [BYTES-1:0] phase_late;
    logic [BYTES-1:0] gate_early;
    logic [BYTES-1:0] gate_late;
  } read_flags_t;

  // ==========================================================================
  // Training patterns
  // ==========================================================================
  // Keyed pattern of one burst, bit b*72+d for beat b and DQ d. Nine 64-bit
  // lanes, each three xorshift rounds of the seed, key and lane number.
  localparam int unsigned PATTERN_LANES = (BEATS * BITS) / 64;

  function automatic logic [BEATS*BITS-1:0] trn_pattern(input logic [31:0] seed,
                                                        input logic [PATTERN_KEY_W-1:0] key);
    logic [BEATS*BITS-1:0] word;
    logic [63:0] lane_value;
    for (int lane = 0; lane < PATTERN_LANES; lane++) begin
      lane_value = {seed, 8'(lane), 8'hA5, key} ^ 64'h9E37_79B9_7F4A_7C15;
      lane_value = lane_value ^ (lane_value << 13);
      lane_value = lane_value ^ (lane_value >> 7);
      lane_value = lane_value ^ (lane_value << 17);
      lane_value = lane_value ^ (lane_value << 13);
      lane_value = lane_value ^ (lane_value >> 7);
      lane_value = lane_value ^ (lane_value << 17);
      word[lane*64+:64] = lane_value;
    end
    return word;
  endfunction

  // MPR page 0 in staggered format: DQ d of every byte returns location d mod 4,
  // most significant bit first.
  localparam int unsigned MPR_LOCATIONS = 4;

  function automatic logic [BEATS*BITS-1:0] mpr_pattern(input logic [MPR_LOCATIONS*8-1:0] page);
    logic [BEATS*BITS-1:0] word;
    for (int beat = 0; beat < BEATS; beat++) begin
      for (int dq = 0; dq < BITS; dq++) begin
        word[beat*BITS+dq] = page[(dq % MPR_LOCATIONS)*8+(7-beat)];
      end
    end
    return word;
  endfunction

  // ==========================================================================
  // Operations from the sequencer to the command generator
  // ==========================================================================
  localparam int unsigned WAIT_W = 16;

  typedef enum logic [3:0] {
    OP_MRS      = 4'd0,    // bg[0], bank = MR number, address[13:0] = value
    OP_ACT      = 4'd1,    // bg, bank, address = row
    OP_PRE      = 4'd2,    // bg, bank
    OP_PREA     = 4'd3,
    OP_REF      = 4'd4,
    OP_WR       = 4'd5,    // bg, bank, address = column, tag.key = pattern
    OP_RD       = 4'd6,    // bg, bank, address = column, tag to the eye unit
    OP_MPR_WR   = 4'd7,    // bank = MPR location, address[7:0] = data
    OP_MPR_RD   = 4'd8,    // bank = MPR location, tag to the eye unit
    OP_WL_PULSE = 4'd9,    // byte_mask = bytes strobed
    OP_WAIT     = 4'd10    // wait_cycles idle DFI cycles
  } op_kind_e;

  typedef struct packed {
    op_kind_e              kind;
    logic [RANK_W-1:0]     rank;
    logic [DFI_BG_W-1:0]   bg;
    logic [DFI_BANK_W-1:0] bank;
    logic [DFI_ADDR_W-1:0] address;
    logic [BYTES-1:0]      byte_mask;
    trn_tag_t              tag;
    logic [WAIT_W-1:0]     wait_cycles;
  } op_t;

  // ==========================================================================
  // DDR4 timings, in CK
  // ==========================================================================
  typedef struct packed {
    logic [7:0]  t_mrd;
    logic [7:0]  t_mod;
    logic [7:0]  t_rcd;
    logic [7:0]  t_rp;
    logic [7:0]  t_ras;
    logic [7:0]  t_ccd_s;
    logic [7:0]  t_ccd_l;
    logic [7:0]  t_wtr_s;
    logic [7:0]  t_wtr_l;
    logic [7:0]  t_rtp;
    logic [7:0]  t_wr;
    logic [9:0]  t_rfc;
    logic [7:0]  t_wlmrd;
    logic [7:0]  t_wlo;
    logic [15:0] t_refi;
    logic [7:0]  t_mprr;
    logic [9:0]  t_vrefdqe;
    logic [5:0]  cl;
    logic [5:0]  cwl;
    logic [5:0]  t_phy_wrlat;
    logic [5:0]  t_rddata_en;
  } timing_t;

  // ==========================================================================
  // Training steps and results
  // ==========================================================================
  localparam int unsigned STEPS  = 7;
  localparam int unsigned STEP_W = 3;

  typedef enum logic [STEP_W-1:0] {
    STEP_WL       = 3'd0,
    STEP_GATE     = 3'd1,
    STEP_RD_EYE   = 3'd2,
    STEP_RD_VREF  = 3'd3,
    STEP_WL_CYCLE = 3'd4,
    STEP_WR_EYE   = 3'd5,
    STEP_WR_VREF  = 3'd6
  } step_e;

  localparam int unsigned STATE_W = 3;

  typedef enum logic [STATE_W-1:0] {
    STATE_IDLE     = 3'd0,
    STATE_RUNNING  = 3'd1,
    STATE_DONE     = 3'd2,
    STATE_FAILED   = 3'd3,
    STATE_ABORTED  = 3'd4,
    STATE_NO_GRANT = 3'd5
  } run_state_e;

  // Eye unit sweep modes
  typedef enum logic [2:0] {
    SWEEP_WL_EDGE   = 3'd0,   // first 0 to 1 of the voted WL sample, per byte
    SWEEP_GATE_EDGE = 3'd1,   // first 1 to 0 of the voted gate sample, per byte
    SWEEP_READ_EYE  = 3'd2,   // widest passing run per bit, read deskew
    SWEEP_WRITE_EYE = 3'd3,   // widest passing run per bit, write deskew
    SWEEP_FIRST     = 3'd4    // point with the most passing bits of a byte, lowest on ties
  } sweep_mode_e;

  localparam int unsigned POINT_W     = 8;
  localparam int unsigned VOTE_W      = 5;    // N of 1 to 16 bursts
  localparam int unsigned STEP_LOG_W  = 3;
  localparam int unsigned WIDTH_W     = 8;

  // Interrupt causes
  localparam int unsigned IRQ_CAUSES    = 8;
  localparam int unsigned IRQ_DONE      = 0;
  localparam int unsigned IRQ_FAILED    = 1;
  localparam int unsigned IRQ_ABORTED   = 2;
  localparam int unsigned IRQ_NO_GRANT  = 3;
  localparam int unsigned IRQ_PROTOCOL  = 4;
  localparam int unsigned IRQ_DRIFT     = 5;
  localparam int unsigned IRQ_COLLAPSE  = 6;
  localparam int unsigned IRQ_WIN_SKIP  = 7;

  // ==========================================================================
  // Register map, byte offsets
  // ==========================================================================
  localparam int unsigned APB_ADDR_W = 12;

  localparam logic [APB_ADDR_W-1:0] REG_ID          = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL        = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS      = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS  = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE  = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_RANKS       = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_STEPS       = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_SWEEP       = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_WIDTH       = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RD_VREF     = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_WR_VREF     = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_TRAIN_ROW   = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_SEED        = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_GRANT       = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_REFRESH     = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_MPR_PAGE    = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING0     = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING1     = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING2     = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING3     = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING4     = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING5     = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_MR0         = 12'h060;   // MR0 to MR6 at 0x060 + 4n
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_CTRL  = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_LIMIT = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_WIN   = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_STAT  = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_LOCK   = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_FLAG  = 12'h094;   // 0x094 + 4n, rank n
  localparam logic [APB_ADDR_W-1:0] REG_PROTO_ERR   = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_COLLAPSE    = 12'h0B0;   // 0x0B0 + 4n, rank n
  localparam logic [APB_ADDR_W-1:0] REG_CODE_SEL    = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_DATA   = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_EDGE_SEL    = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_EDGE_DATA   = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_FAIL_SEL    = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_FAIL_DATA   = 12'h0D4;   // 0x0D4 to 0x0E0, four words
  localparam logic [APB_ADDR_W-1:0] REG_CYCLES      = 12'h0E4;

  localparam logic [31:0] TRN_ID_VALUE = 32'h4F57_5401;

endpackage
