// ============================================================================
// ow_fmap_bitmap.sv : row bitmap and bank row counts
// ============================================================================

module ow_fmap_bitmap
  import ow_pkg::*;
#(
    localparam int unsigned WINDOW_ROWS  = 4096,
    localparam int unsigned BANKS        = 1 << (BG_W + BA_W),
    localparam int unsigned WORD_W       = 64,
    localparam int unsigned WORDS        = WINDOW_ROWS * BANKS / WORD_W,
    localparam int unsigned WORD_IDX_W   = $clog2(WORDS),
    localparam int unsigned BIT_IDX_W    = $clog2(WORD_W),
    localparam int unsigned BANK_COUNT_W = $clog2(WINDOW_ROWS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Failing read, in the counter stage
    input logic              update,
    input logic [RANK_W-1:0] rank,
    input logic [  BG_W-1:0] bank_group,
    input logic [  BA_W-1:0] bank,
    input logic [ ROW_W-1:0] row,
    input logic [RANK_W-1:0] window_rank,
    input logic [ ROW_W-1:0] window_row_first,

    // Overflow
    output logic [31:0] overflow_count,
    output logic        overflow,
    output logic        ev_overflow,

    // Bank row counts
    output logic [BANK_COUNT_W-1:0] bank_count[BANKS],

    // Register read port
    input  logic                  read_request,
    input  logic [WORD_IDX_W-1:0] read_word,
    output logic [    WORD_W-1:0] read_data,

    output logic busy
);

  localparam int unsigned OFFSET_W = $clog2(WINDOW_ROWS);
  localparam int unsigned ROW_SEL_W = BIT_IDX_W - BG_W - BA_W;

  // ==========================================================================
  // Window
  // ==========================================================================
  logic [     ROW_W-1:0] row_offset;
  logic                  in_window;
  logic [WORD_IDX_W-1:0] window_word;
  logic [ BIT_IDX_W-1:0] window_bit;

  assign row_offset = row - window_row_first;
  assign in_window   = (rank == window_rank) && (row >= window_row_first)
      && (row_offset[ROW_W-1:OFFSET_W] == '0);
  assign window_word = row_offset[OFFSET_W-1:ROW_SEL_W];
  assign window_bit = {row_offset[ROW_SEL_W-1:0], bank_group, bank};

  // ==========================================================================
  // Update stage
  // ==========================================================================
  logic                  accept;
  logic                  update_valid;
  logic [WORD_IDX_W-1:0] update_word;
  logic [ BIT_IDX_W-1:0] update_bit;
  logic                  update_outside;

  assign accept = update && in_window;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      update_valid   <= 1'b0;
      update_outside <= 1'b0;
    end else begin
      update_valid   <= accept;
      update_outside <= update && !in_window;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      update_word <= window_word;
      update_bit  <= window_bit;
    end
  end

  // ==========================================================================
  // Overflow
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      overflow_count <= '0;
      overflow       <= 1'b0;
      ev_overflow    <= 1'b0;
    end else begin
      ev_overflow <= update_outside && !overflow;
      if (update_outside) begin
        overflow <= 1'b1;
      end
      if (update_outside && !(&overflow_count)) begin
        overflow_count <= overflow_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Word valid bits
  // ==========================================================================
  // A run start clears these flops instead of the RAM. A word whose bit is
  // clear reads as zero and its first update writes it whole, so no sweep
  // can race the first fail of a run.
  logic [     WORDS-1:0] word_valid;

  // Merge stage
  logic                  merge_valid;
  logic                  merge_read;
  logic [WORD_IDX_W-1:0] merge_word;
  logic [ BIT_IDX_W-1:0] merge_bit;

  // Last word written
  logic                  written_valid;
  logic [WORD_IDX_W-1:0] written_word;
  logic [    WORD_W-1:0] written_data;

  // ==========================================================================
  // Bitmap copies
  // ==========================================================================
  // Both copies take every write. The read port of the update copy belongs to
  // the read-modify-write and that of the register copy to register reads,
  // so neither side ever waits for the other.
  logic                  need_read;
  logic                  ram_write;
  logic [    WORD_W-1:0] merged_word;
  logic [    WORD_W-1:0] update_data;
  logic [    WORD_W-1:0] register_data;

  assign need_read = update_valid && word_valid[update_word]
      && !(merge_valid && (merge_word == update_word));

  ow_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_update_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(merge_word),
      .wr_data(merged_word),
      .rd_en  (need_read),
      .rd_addr(update_word),
      .rd_data(update_data)
  );

  ow_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_register_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(merge_word),
      .wr_data(merged_word),
      .rd_en  (read_request),
      .rd_addr(read_word),
      .rd_data(register_data)
  );

  // ==========================================================================
  // Merge stage
  // ==========================================================================
  // A read and a write of one word at one edge return the old word, so the
  // word written at the last edge is forwarded in its place.
  logic [WORD_W-1:0] old_word;
  logic              forward;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      merge_valid <= 1'b0;
      merge_read  <= 1'b0;
    end else begin
      merge_valid <= update_valid;
      merge_read  <= need_read;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid) begin
      merge_word <= update_word;
      merge_bit  <= update_bit;
    end
  end

  assign forward = written_valid && (written_word == merge_word);

  always_comb begin
    if (forward) begin
      old_word = written_data;
    end else if (merge_read) begin
      old_word = update_data;
    end else begin
      old_word = '0;
    end
  end

  assign merged_word = old_word | (WORD_W'(1) << merge_bit);
  assign ram_write   = merge_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      written_valid <= 1'b0;
      word_valid    <= '0;
    end else begin
      written_valid <= ram_write;
      if (ram_write) begin
        word_valid[merge_word] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write) begin
      written_word <= merge_word;
      written_data <= merged_word;
    end
  end

  // ==========================================================================
  // Bank row counts
  // ==========================================================================
  logic                 count_valid;
  logic [BG_W+BA_W-1:0] count_bank;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_valid <= 1'b0;
    end else begin
      count_valid <= merge_valid && !old_word[merge_bit];
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      count_bank <= merge_bit[BG_W+BA_W-1:0];
    end
  end

  for (genvar index = 0; index < BANKS; index++) begin : g_bank
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        bank_count[index] <= '0;
      end else if (count_valid && (count_bank == (BG_W + BA_W)'(index))) begin
        bank_count[index] <= bank_count[index] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Register read data
  // ==========================================================================
  logic                  reply_valid;
  logic [WORD_IDX_W-1:0] reply_word;

  // A read in the cycle of a run start already sees the cleared map
  always_ff @(posedge clk) begin
    if (read_request) begin
      reply_valid <= word_valid[read_word] && !clear;
      reply_word  <= read_word;
    end
  end

  // The register copy returns the old word when the merge stage writes the
  // same word at the edge of the read, so the written word is taken instead.
  always_comb begin
    if (written_valid && (written_word == reply_word)) begin
      read_data = written_data;
    end else if (reply_valid) begin
      read_data = register_data;
    end else begin
      read_data = '0;
    end
  end

  assign busy = update_valid || update_outside || merge_valid || count_valid;

endmodule
