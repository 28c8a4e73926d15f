// ============================================================================
// ow_fmap_log.sv : logging decision and banked failure log
// ============================================================================

module ow_fmap_log
  import ow_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Processed read
    input logic        in_valid,
    input logic        in_error,
    input logic        in_fail,
    input logic        in_fresh_lane,
    input logic        in_row_before,
    input logic        in_col_before,
    input log_record_t in_record,

    // Counters and status
    output logic [LOG_IDX_W:0] log_count,
    output logic [       31:0] dropped,
    output logic [       31:0] suppressed,
    output logic               log_full,
    output logic               ev_log_full,
    output logic               busy,

    // Register read port
    input  logic                 read_request,
    input  logic [LOG_IDX_W-1:0] read_index,
    output logic                 read_grant,
    output logic [ RECORD_W-1:0] read_record,

    // Classifier port
    input  logic                 class_read,
    input  logic [LOG_IDX_W-1:0] class_read_index,
    output logic [ RECORD_W-1:0] class_read_record,
    input  logic                 class_write,
    input  logic [LOG_IDX_W-1:0] class_write_index,
    input  logic [ RECORD_W-1:0] class_write_record
);

  localparam int unsigned LOG_BANKS = 4;
  localparam int unsigned BANK_SEL_W = $clog2(LOG_BANKS);
  localparam int unsigned BANK_DEPTH = LOG_DEPTH / LOG_BANKS;
  localparam int unsigned BANK_ADDR_W = LOG_IDX_W - BANK_SEL_W;

  // ==========================================================================
  // Decision
  // ==========================================================================
  logic new_storm;
  logic logged;
  logic has_room;

  assign new_storm = (|in_record.storm_lanes) || in_record.row_storm || in_record.col_storm;
  assign logged = in_valid
      && (in_error || (in_fail && (new_storm
      || (in_fresh_lane && !in_row_before && !in_col_before))));
  assign has_room = (log_count < (LOG_IDX_W + 1)'(LOG_DEPTH));
  assign log_full = !has_room;

  // ==========================================================================
  // Counters
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      log_count   <= '0;
      dropped     <= '0;
      suppressed  <= '0;
      ev_log_full <= 1'b0;
    end else begin
      ev_log_full <= logged && has_room && (log_count == (LOG_IDX_W + 1)'(LOG_DEPTH - 1));
      if (logged && has_room) begin
        log_count <= log_count + 1'b1;
      end
      if (logged && !has_room && !(&dropped)) begin
        dropped <= dropped + 1'b1;
      end
      if (in_valid && in_fail && !in_error && !logged && !(&suppressed)) begin
        suppressed <= suppressed + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Record write
  // ==========================================================================
  logic                        write_valid;
  logic        [LOG_IDX_W-1:0] write_index;
  log_record_t                 write_record;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= logged && has_room;
    end
  end

  always_ff @(posedge clk) begin
    if (logged && has_room) begin
      write_index  <= log_count[LOG_IDX_W-1:0];
      write_record <= in_record;
    end
  end

  assign busy = write_valid;

  // ==========================================================================
  // Log banks
  // ==========================================================================
  // A register read waits only for a write to its own bank. Records and
  // classified records are written at consecutive indices, so a bank is
  // written at most once in four cycles and a read that waits is granted in
  // the next cycle. The classifier reads only while no register read waits.
  logic [BANK_SEL_W-1:0] write_bank;
  logic [BANK_SEL_W-1:0] class_write_bank;
  logic [BANK_SEL_W-1:0] class_read_bank;
  logic [BANK_SEL_W-1:0] read_bank;
  logic [BANK_SEL_W-1:0] read_bank_q;
  logic [BANK_SEL_W-1:0] class_bank_q;
  logic [  RECORD_W-1:0] bank_record      [LOG_BANKS];
  logic                  read_blocked;

  assign write_bank = write_index[BANK_SEL_W-1:0];
  assign class_write_bank = class_write_index[BANK_SEL_W-1:0];
  assign class_read_bank = class_read_index[BANK_SEL_W-1:0];
  assign read_bank = read_index[BANK_SEL_W-1:0];
  assign read_blocked     = (write_valid && (write_bank == read_bank))
      || (class_write && (class_write_bank == read_bank));
  assign read_grant = read_request && !read_blocked;

  for (genvar bank = 0; bank < LOG_BANKS; bank++) begin : g_bank
    logic                   record_write;
    logic                   classified_write;
    logic                   register_read;
    logic                   classifier_read;
    logic [BANK_ADDR_W-1:0] bank_addr;
    logic [   RECORD_W-1:0] bank_wdata;

    assign record_write     = write_valid && (write_bank == BANK_SEL_W'(bank));
    assign classified_write = class_write && (class_write_bank == BANK_SEL_W'(bank));
    assign register_read    = read_grant && (read_bank == BANK_SEL_W'(bank));
    assign classifier_read  = class_read && (class_read_bank == BANK_SEL_W'(bank));

    always_comb begin
      if (record_write) begin
        bank_addr = write_index[LOG_IDX_W-1:BANK_SEL_W];
      end else if (classified_write) begin
        bank_addr = class_write_index[LOG_IDX_W-1:BANK_SEL_W];
      end else if (register_read) begin
        bank_addr = read_index[LOG_IDX_W-1:BANK_SEL_W];
      end else begin
        bank_addr = class_read_index[LOG_IDX_W-1:BANK_SEL_W];
      end
    end

    assign bank_wdata = record_write ? write_record : class_write_record;

    ow_ram_sp #(
        .WIDTH(RECORD_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (record_write || classified_write || register_read || classifier_read),
        .we   (record_write || classified_write),
        .addr (bank_addr),
        .wdata(bank_wdata),
        .rdata(bank_record[bank])
    );
  end

  // Output selects follow the bank output registers
  always_ff @(posedge clk) begin
    if (read_grant) begin
      read_bank_q <= read_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (class_read) begin
      class_bank_q <= class_read_bank;
    end
  end

  assign read_record       = bank_record[read_bank_q];
  assign class_read_record = bank_record[class_bank_q];

endmodule
