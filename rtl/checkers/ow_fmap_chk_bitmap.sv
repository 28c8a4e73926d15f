// ============================================================================
// ow_fmap_chk_bitmap.sv : bound checks of the row bitmap
// ============================================================================

module ow_fmap_chk_bitmap #(
    parameter int unsigned WORD_W     = 64,
    parameter int unsigned WORD_IDX_W = 10,
    parameter int unsigned BIT_IDX_W  = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  accept,
    input logic                  update_valid,
    input logic [WORD_IDX_W-1:0] update_word,
    input logic [ BIT_IDX_W-1:0] update_bit,
    input logic                  need_read,
    input logic [    WORD_W-1:0] update_data,
    input logic                  merge_valid,
    input logic [WORD_IDX_W-1:0] merge_word,
    input logic [ BIT_IDX_W-1:0] merge_bit,
    input logic [    WORD_W-1:0] old_word,
    input logic [    WORD_W-1:0] merged_word,
    input logic                  ram_write,
    input logic                  read_request,
    input logic [WORD_IDX_W-1:0] read_word,
    input logic [    WORD_W-1:0] register_data
);

  // Reset taken at the last edge. A one-cycle synchronous reset has already
  // risen again when the edge's assertions are evaluated, so this keeps them
  // off in that cycle too. The checks stay off until the first reset, because
  // a simulator may start from a random state with reset released.
  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  // ==========================================================================
  // Update pipeline
  // ==========================================================================
  logic                  update_before;
  logic [WORD_IDX_W-1:0] update_word_before;
  logic [ BIT_IDX_W-1:0] update_bit_before;
  logic [WORD_IDX_W-1:0] read_word_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_before <= 1'b0;
    end else begin
      update_before <= update_valid;
    end
    update_word_before <= update_word;
    update_bit_before  <= update_bit;
    read_word_before   <= read_word;
  end

  // A fail in the window enters the update stage at the next edge and the
  // merge stage at the one after, unless a run start drops it.
  a_update_taken :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      accept && !clear |=> update_valid)
  else $error("bitmap update dropped at the update stage");

  a_update_merged :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      update_valid && !clear |=> merge_valid && (update_word_before == merge_word)
      && (update_bit_before == merge_bit))
  else $error("bitmap update dropped or changed at the merge stage");

  a_merge_source :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      merge_valid |-> update_before)
  else $error("bitmap merge without an update before it");

  // ==========================================================================
  // Read-modify-write
  // ==========================================================================
  // The previous update's word, kept here apart from the forwarding path
  logic                  last_valid;
  logic [WORD_IDX_W-1:0] last_word;
  logic [    WORD_W-1:0] last_data;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= merge_valid;
    end
    last_word <= merge_word;
    last_data <= merged_word;
  end

  a_forward_previous :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      merge_valid && last_valid && (last_word == merge_word) |->
      (old_word & last_data) == last_data)
  else $error("update of word %0d lost the bits of the update before it", merge_word);

  a_bit_set :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      merge_valid |-> merged_word[merge_bit] && ((merged_word & old_word) == old_word))
  else $error("bitmap write does not keep the old word with the new bit");

  a_write_each_update :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ram_write == merge_valid)
  else $error("bitmap write without an update in the merge stage");

  // The forwarding register covers only the word written at the last edge
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      need_read |-> update_valid && !(ram_write && (merge_word == update_word)))
  else $error("update reads the word written in the same cycle");

  // ==========================================================================
  // Copies
  // ==========================================================================
  // Both copies take the same writes, so two reads of one word at one edge
  // return the same data.
  a_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed || clear)
      need_read && read_request && (update_word == read_word) |=> update_data == register_data)
  else $error("bitmap copies differ in word %0d", read_word_before);

endmodule

bind ow_fmap_bitmap ow_fmap_chk_bitmap #(
    .WORD_W    (WORD_W),
    .WORD_IDX_W(WORD_IDX_W),
    .BIT_IDX_W (BIT_IDX_W)
) u_fmap_chk_bitmap (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .accept       (accept),
    .update_valid (update_valid),
    .update_word  (update_word),
    .update_bit   (update_bit),
    .need_read    (need_read),
    .update_data  (update_data),
    .merge_valid  (merge_valid),
    .merge_word   (merge_word),
    .merge_bit    (merge_bit),
    .old_word     (old_word),
    .merged_word  (merged_word),
    .ram_write    (ram_write),
    .read_request (read_request),
    .read_word    (read_word),
    .register_data(register_data)
);
