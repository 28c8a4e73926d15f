// ============================================================================
// ow_fmap_regs.sv : register reads of the failure map
// ============================================================================

module ow_fmap_regs
  import ow_pkg::*;
#(
    parameter int unsigned BITMAP_WORD_W     = 64,
    parameter int unsigned BITMAP_WORD_IDX_W = 10
) (
    input logic clk,
    input logic rst_n,

    // Register read request
    input  logic                  rd_req,
    // Byte offsets inside a word are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [APB_ADDR_W-1:0] rd_addr,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  rd_ack,
    output logic [APB_DATA_W-1:0] rd_data,

    // Counters
    input logic [   LOG_IDX_W:0] log_count,
    input logic [          31:0] log_dropped,
    input logic [          31:0] suppressed,
    input logic [          31:0] read_err_count,
    input logic [          31:0] write_err_count,
    input logic                  werr_valid,
    input logic [ BIST_ID_W-1:0] werr_id,
    input logic [           1:0] werr_resp,
    input logic [AXI_ADDR_W-1:0] werr_addr,
    input logic [          31:0] read_count,
    input logic [          31:0] fail_count,
    input logic [          31:0] bitmap_overflow,

    // Lane, column and row read ports
    output logic [              DQ_IDX_W-1:0] dq_index,
    input  logic [             COUNTER_W-1:0] dq_count,
    output logic [                 COL_W-1:0] col_index,
    input  logic [             COUNTER_W-1:0] col_count,
    output logic [$clog2(ROW_TABLE_SIZE)-1:0] row_index,
    input  logic                              row_valid,
    input  logic [             ROW_KEY_W-1:0] row_key,
    input  logic [             COUNTER_W-1:0] row_fails,

    // Log read port
    output logic                 log_request,
    output logic [LOG_IDX_W-1:0] log_index,
    input  logic                 log_grant,
    input  logic [ RECORD_W-1:0] log_record,

    // Bitmap read port
    output logic                         bitmap_request,
    output logic [BITMAP_WORD_IDX_W-1:0] bitmap_word,
    input  logic [    BITMAP_WORD_W-1:0] bitmap_data
);

  localparam int unsigned WORD_SEL_W = $clog2(RECORD_W / APB_DATA_W);

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_LOOKUP,
    READ_LOG_WAIT,
    READ_LOG_DATA,
    READ_BITMAP_DATA,
    READ_ACK,
    READ_SETTLE
  } read_state_e;

  read_state_e                  state;
  logic        [APB_ADDR_W-1:0] word_addr;
  logic        [APB_DATA_W-1:0] lookup_data;
  logic        [APB_DATA_W-1:0] read_data;

  logic        [APB_ADDR_W-1:0] dq_offset;
  logic        [APB_ADDR_W-1:0] col_offset;
  logic        [APB_ADDR_W-1:0] row_offset;
  logic        [APB_ADDR_W-1:0] log_offset;
  logic        [APB_ADDR_W-1:0] bitmap_offset;
  logic                         in_dq;
  logic                         in_col;
  logic                         in_row;
  logic                         in_log;
  logic                         in_bitmap;
  logic                         bitmap_half;
  logic        [APB_DATA_W-1:0] bitmap_half_data;
  logic        [WORD_SEL_W-1:0] log_word;

  // ==========================================================================
  // Request sequence
  // ==========================================================================
  // A request is taken only from idle. The cycle after rd_ack is skipped, so a
  // request line that falls one cycle late is not taken twice.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= READ_IDLE;
      word_addr <= '0;
    end else begin
      case (state)
        READ_IDLE: begin
          if (rd_req) begin
            state     <= READ_LOOKUP;
            word_addr <= {rd_addr[APB_ADDR_W-1:2], 2'b00};
          end
        end
        READ_LOOKUP: begin
          if (in_log) begin
            state <= READ_LOG_WAIT;
          end else if (in_bitmap) begin
            state <= READ_BITMAP_DATA;
          end else begin
            state <= READ_ACK;
          end
        end
        READ_LOG_WAIT:    state <= log_grant ? READ_LOG_DATA : READ_LOG_WAIT;
        READ_LOG_DATA:    state <= READ_ACK;
        READ_BITMAP_DATA: state <= READ_ACK;
        READ_ACK:         state <= READ_SETTLE;
        default:          state <= READ_IDLE;
      endcase
    end
  end

  // Read data
  // The held value is the default of the select, so that synthesis does not
  // fill the states left out with an unknown value.
  logic [APB_DATA_W-1:0] read_next;

  always_comb begin
    case (state)
      READ_LOOKUP:      read_next = lookup_data;
      READ_LOG_DATA:    read_next = log_record[APB_DATA_W*log_word+:APB_DATA_W];
      READ_BITMAP_DATA: read_next = bitmap_half_data;
      default:          read_next = read_data;
    endcase
  end

  always_ff @(posedge clk) begin
    read_data <= read_next;
  end

  assign rd_ack = (state == READ_ACK);
  assign rd_data = read_data;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  assign dq_offset = word_addr - REG_DQ_COUNT_BASE;
  assign col_offset = word_addr - REG_COL_COUNT_BASE;
  assign row_offset = word_addr - REG_ROW_TABLE_BASE;
  assign log_offset = word_addr - REG_LOG_BASE;
  assign bitmap_offset = word_addr - REG_BITMAP_WINDOW;

  assign in_dq = (word_addr >= REG_DQ_COUNT_BASE) && (dq_offset < APB_ADDR_W'(4 * DQ_LANES));
  assign in_col = (word_addr >= REG_COL_COUNT_BASE) && (col_offset < APB_ADDR_W'(4 * COLUMNS));
  assign in_row = (word_addr >= REG_ROW_TABLE_BASE)
      && (row_offset < APB_ADDR_W'(8 * ROW_TABLE_SIZE));
  assign in_log = (word_addr >= REG_LOG_BASE) && (log_offset < APB_ADDR_W'(32 * LOG_DEPTH));
  assign in_bitmap = (word_addr >= REG_BITMAP_WINDOW)
      && (bitmap_offset < APB_ADDR_W'(8 << BITMAP_WORD_IDX_W));

  assign dq_index = DQ_IDX_W'(dq_offset >> 2);
  assign col_index = COL_W'(col_offset >> 2);
  assign row_index = row_offset[3+:$clog2(ROW_TABLE_SIZE)];
  assign log_index = log_offset[5+:LOG_IDX_W];
  assign log_word = word_addr[2+:WORD_SEL_W];

  assign log_request = (state == READ_LOG_WAIT);

  // The register copy of the bitmap serves only these reads, so the request
  // of the lookup cycle is always taken.
  assign bitmap_request = (state == READ_LOOKUP) && in_bitmap;
  assign bitmap_word = bitmap_offset[3+:BITMAP_WORD_IDX_W];
  assign bitmap_half = bitmap_offset[2];
  assign bitmap_half_data = bitmap_data[APB_DATA_W*bitmap_half+:APB_DATA_W];

  // ==========================================================================
  // Register data
  // ==========================================================================
  always_comb begin
    lookup_data = '0;
    if (in_dq) begin
      lookup_data = APB_DATA_W'(dq_count);
    end else if (in_col) begin
      lookup_data = APB_DATA_W'(col_count);
    end else if (in_row) begin
      if (row_offset[2]) begin
        lookup_data = APB_DATA_W'(row_fails);
      end else begin
        lookup_data = {row_valid, {(APB_DATA_W - 1 - ROW_KEY_W) {1'b0}}, row_key};
      end
    end else begin
      case (word_addr)
        REG_LOG_COUNT:    lookup_data = APB_DATA_W'(log_count);
        REG_LOG_DROPPED:  lookup_data = log_dropped;
        REG_SUPPRESSED:   lookup_data = suppressed;
        REG_READ_ERR:     lookup_data = read_err_count;
        REG_WRITE_ERR:    lookup_data = write_err_count;
        REG_WERR_ADDR_LO: lookup_data = werr_addr[31:0];
        REG_WERR_ADDR_HI: lookup_data = APB_DATA_W'(werr_addr[AXI_ADDR_W-1:32]);
        REG_WERR_INFO: begin
          lookup_data[BIST_ID_W-1:0] = werr_id;
          lookup_data[9:8]           = werr_resp;
          lookup_data[31]            = werr_valid;
        end
        REG_READ_COUNT:   lookup_data = read_count;
        REG_FAIL_COUNT:   lookup_data = fail_count;
        REG_BITMAP_OVF:   lookup_data = bitmap_overflow;
        default:          lookup_data = '0;
      endcase
    end
  end

endmodule
