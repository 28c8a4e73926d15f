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
    output logic                  read_grant,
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
  logic [WORD_IDX_W-1:0] update_word;
  logic [ BIT_IDX_W-1:0] update_bit;

  assign row_offset = row - window_row_first;
  assign in_window   = (rank == window_rank) && (row >= window_row_first)
      && (row_offset[ROW_W-1:OFFSET_W] == '0);
  assign update_word = row_offset[OFFSET_W-1:ROW_SEL_W];
  assign update_bit = {row_offset[ROW_SEL_W-1:0], bank_group, bank};

  // ==========================================================================
  // Update queue
  // ==========================================================================
  // Updates pass through a short queue, which is empty unless a register read
  // has taken the RAM read port. An update never waits to enter it.
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ENTRY_W = WORD_IDX_W + BIT_IDX_W;

  logic                     queue_rst_n;
  logic                     queue_push;
  logic                     queue_ready;
  logic                     address_valid;
  logic                     address_pop;
  logic [      ENTRY_W-1:0] address_entry;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [   WORD_IDX_W-1:0] address_word;
  logic [    BIT_IDX_W-1:0] address_bit;
  logic                     address_outside;

  assign queue_rst_n = rst_n && !clear;
  assign queue_push  = update && in_window;

  ow_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .in_valid (queue_push),
      .in_ready (queue_ready),
      .in_data  ({update_word, update_bit}),
      .out_valid(address_valid),
      .out_ready(address_pop),
      .out_data (address_entry),
      .count    (queue_count)
  );

  assign {address_word, address_bit} = address_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      address_outside <= 1'b0;
    end else begin
      address_outside <= update && !in_window;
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
      ev_overflow <= address_outside && !overflow;
      if (address_outside) begin
        overflow <= 1'b1;
      end
      if (address_outside && !(&overflow_count)) begin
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
  // RAM read port
  // ==========================================================================
  // The head update reads the RAM only when its word holds data and is not
  // being written in this cycle. Any other cycle is free for a register read.
  // A register read that finds the port taken takes it anyway while the queue
  // has room for two more updates, and the head update waits in the queue.
  logic                  need_read;
  logic                  take_port;
  logic                  ram_read;
  logic [WORD_IDX_W-1:0] ram_read_word;
  logic [    WORD_W-1:0] ram_data;
  logic                  ram_write;
  logic [    WORD_W-1:0] merged_word;
  logic                  head_read;

  assign head_read = address_valid && word_valid[address_word]
      && !(merge_valid && (merge_word == address_word));
  assign take_port = read_request && (queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH - 1));
  assign read_grant = read_request && (!head_read || take_port);
  assign address_pop = address_valid && !(head_read && read_grant);
  assign need_read = head_read && address_pop;
  assign ram_read = need_read || read_grant;
  assign ram_read_word = read_grant ? read_word : address_word;

  ow_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(merge_word),
      .wr_data(merged_word),
      .rd_en  (ram_read),
      .rd_addr(ram_read_word),
      .rd_data(ram_data)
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
      merge_valid <= address_pop;
      merge_read  <= need_read;
    end
  end

  always_ff @(posedge clk) begin
    if (address_pop) begin
      merge_word <= address_word;
      merge_bit  <= address_bit;
    end
  end

  assign forward = written_valid && (written_word == merge_word);

  always_comb begin
    if (forward) begin
      old_word = written_data;
    end else if (merge_read) begin
      old_word = ram_data;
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

  // A read granted in the cycle of a run start already sees the cleared map
  always_ff @(posedge clk) begin
    if (read_grant) begin
      reply_valid <= word_valid[read_word] && !clear;
      reply_word  <= read_word;
    end
  end

  always_comb begin
    if (written_valid && (written_word == reply_word)) begin
      read_data = written_data;
    end else if (reply_valid) begin
      read_data = ram_data;
    end else begin
      read_data = '0;
    end
  end

  assign busy = address_valid || address_outside || merge_valid || count_valid;

  // The queue holds at most DEPTH - 1 updates, so it always has room
  logic unused_queue_ready;

  assign unused_queue_ready = queue_ready;

endmodule
