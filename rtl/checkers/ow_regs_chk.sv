// ============================================================================
// ow_regs_chk.sv : bound checks of the APB slave and its outputs
// ============================================================================

module ow_regs_chk
  import ow_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pready,
    input logic                     pslverr,
    input logic                     irq,
    input logic                     bist_rst_n,
    input logic                     start,
    input logic                     abort,
    input logic                     soft_reset,
    input logic                     classify,
    input logic                     window_commit,
    input window_t [   WINDOWS-1:0] windows,
    input logic                     fmap_rd_req,
    input logic                     fmap_rd_ack,
    input logic    [APB_ADDR_W-1:0] fmap_rd_addr
);

  // Reset taken at the last edge. A one-cycle synchronous reset has already
  // risen again when the edge's assertions are evaluated, so this keeps them
  // off in that cycle too.
  logic reset_seen;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  // Longest failure map read wait allowed to the failure map
  localparam int unsigned FMAP_WAIT_MAX = 8;

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("pready high in reset");

  a_no_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("irq high in reset");

  a_bist_reset_follows :
  assert property (@(posedge clk) !rst_n |-> !bist_rst_n)
  else $error("bist_rst_n high in block reset");

  // bist_rst_n is a gate on rst_n, so these use sampled values only and no
  // disable condition, which would race the release of rst_n
  a_soft_reset_one_cycle :
  assert property (@(posedge clk) rst_n && !bist_rst_n |=> bist_rst_n || !rst_n)
  else $error("soft reset longer than one cycle");

  a_soft_reset_together :
  assert property (@(posedge clk) rst_n |-> soft_reset == !bist_rst_n)
  else $error("soft_reset and bist_rst_n apart");

  // ==========================================================================
  // APB response
  // ==========================================================================
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready)
  else $error("pslverr without pready");

  // ==========================================================================
  // Command pulses
  // ==========================================================================
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) start |=> !start)
  else $error("start longer than one cycle");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) abort |=> !abort)
  else $error("abort longer than one cycle");

  a_classify_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) classify |=> !classify)
  else $error("classify longer than one cycle");

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) window_commit |=> !window_commit)
  else $error("window_commit longer than one cycle");

  // Active windows move only with the commit pulse
  a_windows_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) !window_commit |=> $stable(
      windows
  ) || window_commit)
  else $error("active windows changed without a commit");

  // ==========================================================================
  // Failure map read
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH      (APB_ADDR_W),
      .STALL_BOUND(FMAP_WAIT_MAX)
  ) u_fmap_read (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fmap_rd_req),
      .ready(fmap_rd_ack),
      .data (fmap_rd_addr)
  );

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) fmap_rd_req && fmap_rd_ack |=> !fmap_rd_req)
  else $error("failure map read requested again after rd_ack");

endmodule

bind ow_regs ow_regs_chk u_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq),
    .bist_rst_n   (bist_rst_n),
    .start        (start_q),
    .abort        (abort_q),
    .soft_reset   (soft_reset_q),
    .classify     (classify_q),
    .window_commit(window_commit_q),
    .windows      (windows_active_q),
    .fmap_rd_req  (fmap_req_q),
    .fmap_rd_ack  (fmap_ctl.rd_ack),
    .fmap_rd_addr (fmap_addr_q)
);
