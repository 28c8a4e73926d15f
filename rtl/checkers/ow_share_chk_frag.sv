// ============================================================================
// ow_share_chk_frag.sv : fragment head and W balance checks of a port
// ============================================================================

module ow_share_chk_frag
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fragment heads, AR then AW
    input logic         [1:0]      head_valid,
    input mission_req_t [1:0]      head,
    input logic         [1:0][7:0] head_rest,
    input logic         [1:0]      head_grant,

    // W side
    input logic [      BALANCE_W-1:0] balance,
    input logic [       CREDIT_W-1:0] w_credit,
    input logic                       aw_valid,
    input logic                       dispose_valid,
    input logic [                7:0] dispose_len,
    input logic [                7:0] w_beat_index,
    input logic                       w_stage_take,
    input logic                       w_master_last,
    input logic                       w_fragment_last,
    input logic [DISPOSE_COUNT_W-1:0] dispose_count,

    // Master handshakes
    input logic w_last_taken,
    input logic b_valid,
    input logic b_ready
);

  // Reset taken at the last edge, checks off until the first reset
  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  localparam int signed BALANCE_MIN = 1 - 256;
  localparam int signed BALANCE_MAX = 3;

  // ==========================================================================
  // Fragment heads
  // ==========================================================================
  for (genvar c = 0; c < 2; c++) begin : g_channel
    logic                     split_kind;
    logic [PAGE_OFFSET_W-1:0] beat_mask;

    assign split_kind = (head[c].burst == BURST_INCR) && !head[c].lock;
    assign beat_mask  = (PAGE_OFFSET_W'(1) << head[c].size) - 1'b1;

    // Head and page one cycle back. The flags are reset with the port, which
    // empties its heads, so that a reset of one cycle is no change of a head.
    logic               held;
    logic               advanced;
    mission_req_t       head_q;
    logic         [7:0] rest_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held     <= 1'b0;
        advanced <= 1'b0;
      end else begin
        held     <= head_valid[c] && !head_grant[c];
        advanced <= head_grant[c] && !head[c].last_fragment;
      end
      head_q <= head[c];
      rest_q <= head_rest[c];
    end

    a_head_persistent :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        held |-> head_valid[c] && (head[c] == head_q) && (head_rest[c] == rest_q))
    else $error("channel %0d fragment head changed without a grant", c);

    a_grant_valid :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        head_grant[c] |-> head_valid[c])
    else $error("channel %0d granted with no fragment head", c);

    a_rest_step :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        advanced |-> 32'(head_rest[c]) + 32'(head[c].len) + 1 == 32'(rest_q))
    else $error("channel %0d fragment rest went from %0d to %0d", c, rest_q, head_rest[c]);

    a_last_no_rest :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        head_valid[c] |-> (head[c].last_fragment == (head_rest[c] == '0)))
    else $error("channel %0d last fragment bit and rest %0d disagree", c, head_rest[c]);

    a_fragment_len :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        head_valid[c] && split_kind |-> 32'(head[c].len) < FRAGMENT_BEATS)
    else $error("channel %0d INCR fragment of %0d beats", c, head[c].len + 1);

    a_whole_len :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        head_valid[c] && !head[c].last_fragment |-> 32'(head[c].len) == FRAGMENT_BEATS - 1)
    else $error("channel %0d short fragment before the last", c);

    a_same_page :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        advanced |-> head_valid[c]
        && (head[c].addr[AXI_ADDR_W-1:PAGE_OFFSET_W] == head_q.addr[AXI_ADDR_W-1:PAGE_OFFSET_W])
        && ((head[c].addr[PAGE_OFFSET_W-1:0] & beat_mask) == '0))
    else $error("channel %0d next fragment left its page or is unaligned", c);
  end

  // ==========================================================================
  // W balance and beats
  // ==========================================================================
  a_balance_range :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ($signed(
      balance
  ) >= BALANCE_W'(BALANCE_MIN)) && ($signed(
      balance
  ) <= BALANCE_W'(BALANCE_MAX)))
  else $error("W balance %0d out of range", $signed(balance));

  a_credit_view :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (w_credit != '0) == ($signed(
      balance
  ) > 0))
  else $error("W credit %0d disagrees with the balance", w_credit);

  a_aw_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) aw_valid |-> $signed(
      balance
  ) > 0)
  else $error("AW fragment eligible with no W beat in the port");

  a_beat_index :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      dispose_valid ? (w_beat_index <= dispose_len) : (w_beat_index == '0))
  else $error("W beat %0d past fragment len %0d", w_beat_index, dispose_len);

  // The end of the master's burst is always the end of a fragment
  a_master_last :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      w_stage_take && w_master_last |-> w_fragment_last)
  else $error("master wlast inside a fragment");

  // ==========================================================================
  // B after wlast
  // ==========================================================================
  // Bursts whose wlast the port took and whose B has not left. A B, local or
  // merged, never goes out ahead of its burst's last W beat.
  localparam int unsigned WRITTEN_W = 16;

  logic [WRITTEN_W-1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      written <= written + WRITTEN_W'(w_last_taken) - WRITTEN_W'(b_valid && b_ready);
    end
  end

  a_b_after_wlast :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      b_valid |-> written != '0)
  else $error("B sent before the wlast of its burst");

  a_dispose_depth :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      32'(dispose_count) <= DISPOSE_DEPTH)
  else $error("disposition queue over depth");

endmodule

bind ow_share_port ow_share_chk_frag u_frag_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .head_valid     (head_valid),
    .head           (head),
    .head_rest      (head_rest),
    .head_grant     (head_grant),
    .balance        (balance),
    .w_credit       (w_credit),
    .aw_valid       (aw_valid),
    .dispose_valid  (dispose_valid),
    .dispose_len    (dispose_head.len),
    .w_beat_index   (w_beat_index),
    .w_stage_take   (w_stage_take),
    .w_master_last  (w_stage.last),
    .w_fragment_last(w_fragment_last),
    .dispose_count  (dispose_count),
    .w_last_taken   (axi.wvalid && axi.wready && axi.wlast),
    .b_valid        (axi.bvalid),
    .b_ready        (axi.bready)
);
