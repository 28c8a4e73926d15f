// ============================================================================
// ow_issue_chk.sv : bound checks of the burst issue unit
// ============================================================================

module ow_issue_chk
  import ow_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  halt,
    input logic  issue_idle,
    input logic  ar_pick,
    input logic  aw_pick,
    input logic  head_valid,
    input logic  fence_wait,
    input logic  row_wait,
    input logic  step_valid,
    input logic  step_ready,
    input step_t step_data,

    input logic                   ar_valid,
    input logic                   ar_ready,
    input logic [  BIST_ID_W-1:0] ar_id,
    input logic [ AXI_ADDR_W-1:0] ar_addr,
    input logic                   aw_valid,
    input logic                   aw_ready,
    input logic [  BIST_ID_W-1:0] aw_id,
    input logic [ AXI_ADDR_W-1:0] aw_addr,
    input logic                   w_valid,
    input logic                   w_ready,
    input logic [ AXI_DATA_W-1:0] w_data,
    input logic [AXI_CHECK_W-1:0] w_check,
    input logic                   r_valid,
    input logic                   r_ready,
    input logic [  BIST_ID_W-1:0] r_id,
    input logic                   b_valid,
    input logic                   b_ready,
    input logic [  BIST_ID_W-1:0] b_id,
    input logic                   ret_ready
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

  localparam int unsigned BURST_COUNT_W = 16;

  // ==========================================================================
  // Returns never stall
  // ==========================================================================
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) r_ready)
  else $error("r_ready low");

  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) b_ready)
  else $error("b_ready low");

  a_ret_ready :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ret_ready)
  else $error("read return sink not ready");

  // ==========================================================================
  // Step and request channels
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH      ($bits(step_t)),
      .STALL_BOUND(0)
  ) u_step (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(step_valid),
      .ready(step_ready),
      .data (step_data)
  );

  ow_chk_handshake #(
      .WIDTH      (BIST_ID_W + AXI_ADDR_W),
      .STALL_BOUND(0)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ar_valid),
      .ready(ar_ready),
      .data ({ar_id, ar_addr})
  );

  ow_chk_handshake #(
      .WIDTH      (BIST_ID_W + AXI_ADDR_W),
      .STALL_BOUND(0)
  ) u_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(aw_valid),
      .ready(aw_ready),
      .data ({aw_id, aw_addr})
  );

  ow_chk_handshake #(
      .WIDTH      (AXI_DATA_W + AXI_CHECK_W),
      .STALL_BOUND(0)
  ) u_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(w_valid),
      .ready(w_ready),
      .data ({w_data, w_check})
  );

  // ==========================================================================
  // Outstanding IDs
  // ==========================================================================
  // Shadow copies kept from the AXI handshakes alone
  logic [ READ_IDS-1:0] read_out;
  logic [WRITE_IDS-1:0] write_out;
  logic                 ar_fire;
  logic                 aw_fire;

  assign ar_fire = ar_valid && ar_ready;
  assign aw_fire = aw_valid && aw_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out  <= '0;
      write_out <= '0;
    end else begin
      for (int id = 0; id < READ_IDS; id++) begin
        if (ar_fire && (ar_id == BIST_ID_W'(id))) begin
          read_out[id] <= 1'b1;
        end else if (r_valid && (r_id == BIST_ID_W'(id))) begin
          read_out[id] <= 1'b0;
        end
      end
      for (int id = 0; id < WRITE_IDS; id++) begin
        if (aw_fire && (aw_id == BIST_ID_W'(id))) begin
          write_out[id] <= 1'b1;
        end else if (b_valid && (b_id == BIST_ID_W'(id))) begin
          write_out[id] <= 1'b0;
        end
      end
    end
  end

  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) r_valid |-> read_out[r_id])
  else $error("R with read ID %0d not outstanding", r_id);

  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      b_valid |-> (b_id < BIST_ID_W'(WRITE_IDS)) && write_out[b_id[WRITE_ID_W-1:0]])
  else $error("B with write ID %0d not outstanding", b_id);

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ar_valid |-> !read_out[ar_id])
  else $error("AR reuses outstanding read ID %0d", ar_id);

  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      aw_valid |-> (aw_id < BIST_ID_W'(WRITE_IDS)) && !write_out[aw_id[WRITE_ID_W-1:0]])
  else $error("AW reuses outstanding write ID %0d", aw_id);

  // ==========================================================================
  // W beats follow AW
  // ==========================================================================
  logic [BURST_COUNT_W-1:0] aw_count;
  logic [BURST_COUNT_W-1:0] w_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
    end else begin
      aw_count <= aw_count + BURST_COUNT_W'(aw_fire);
      w_count  <= w_count + BURST_COUNT_W'(w_valid && w_ready);
    end
  end

  // The fork holds each token until both branches took it, so either side
  // leads by one burst at most.
  logic [BURST_COUNT_W-1:0] aw_lead;

  assign aw_lead = aw_count - w_count;

  a_aw_w_lead :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (aw_lead == '0) || (aw_lead == BURST_COUNT_W'(1)) || (aw_lead == '1))
  else $error("AW and W counts apart by more than one burst");

  // ==========================================================================
  // Halt and idle
  // ==========================================================================
  a_halt_no_pick :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) halt |-> !ar_pick && !aw_pick)
  else $error("pick while halted");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      issue_idle |-> (read_out == '0) && (write_out == '0) && (aw_count == w_count)
      && !ar_valid && !aw_valid && !w_valid)
  else $error("issue_idle with requests or responses outstanding");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_fence_wait :
  cover property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) head_valid && fence_wait);

  c_row_wait :
  cover property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) head_valid && row_wait && !fence_wait);

  c_both_picks :
  cover property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ar_pick && aw_pick);

  c_halt_with_w_owed :
  cover property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) halt && (aw_lead == BURST_COUNT_W'(1)));

endmodule
