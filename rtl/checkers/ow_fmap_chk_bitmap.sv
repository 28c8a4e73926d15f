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
    input logic                  read_rst_n,
    input logic                  clear,
    input logic                  merge_valid,
    input logic [WORD_IDX_W-1:0] merge_word,
    input logic [ BIT_IDX_W-1:0] merge_bit,
    input logic [    WORD_W-1:0] old_word,
    input logic [    WORD_W-1:0] merged_word,
    input logic                  need_read,
    input logic                  ram_read,
    input logic [WORD_IDX_W-1:0] ram_read_word,
    input logic                  ram_write,
    input logic                  read_request,
    input logic                  read_grant,
    input logic                  queue_push,
    input logic                  queue_ready
);

  // Register read waits allowed to the bitmap port. The register sequencer
  // adds three cycles, which keeps the APB wait within eight.
  localparam int unsigned GRANT_BOUND = 4;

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
      need_read |-> !(ram_write && (merge_word == ram_read_word)))
  else $error("update reads the word written in the same cycle");

  // The failure map never stalls, so the update queue must always have room
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed || clear)
      queue_push |-> queue_ready)
  else $error("bitmap update queue full");

  // ==========================================================================
  // Register reads
  // ==========================================================================
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) !(need_read && read_grant))
  else $error("bitmap read port taken twice");

  a_read_enable :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      ram_read == (need_read || read_grant))
  else $error("bitmap RAM read without a requester");

  localparam int unsigned WAIT_W = $clog2(GRANT_BOUND + 2);

  logic [WAIT_W-1:0] wait_cycles;

  always_ff @(posedge clk) begin
    if (!read_rst_n) begin
      wait_cycles <= '0;
    end else if (!read_request || read_grant) begin
      wait_cycles <= '0;
    end else if (wait_cycles != WAIT_W'(GRANT_BOUND + 1)) begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  a_grant_bound :
  assert property (@(posedge clk) disable iff (!read_rst_n)
      read_request && !read_grant |-> wait_cycles < WAIT_W'(GRANT_BOUND))
  else $error("bitmap register read not granted within %0d cycles", GRANT_BOUND);

endmodule

bind ow_fmap_bitmap ow_fmap_chk_bitmap #(
    .WORD_W    (WORD_W),
    .WORD_IDX_W(WORD_IDX_W),
    .BIT_IDX_W (BIT_IDX_W)
) u_fmap_chk_bitmap (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_rst_n   (rst_n),
    .clear        (clear),
    .merge_valid  (merge_valid),
    .merge_word   (merge_word),
    .merge_bit    (merge_bit),
    .old_word     (old_word),
    .merged_word  (merged_word),
    .need_read    (need_read),
    .ram_read     (ram_read),
    .ram_read_word(ram_read_word),
    .ram_write    (ram_write),
    .read_request (read_request),
    .read_grant   (read_grant),
    .queue_push   (queue_push),
    .queue_ready  (queue_ready)
);
