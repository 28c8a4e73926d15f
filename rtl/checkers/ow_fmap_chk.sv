// ============================================================================
// ow_fmap_chk.sv : bound checks of the failure map
// ============================================================================

module ow_fmap_chk
  import ow_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  read_rst_n,
    input logic                  clear,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic                  busy,
    input logic                  rd_req,
    input logic [APB_ADDR_W-1:0] rd_addr,
    input logic                  rd_ack,
    input logic                  ev_write_error,
    input logic                  werr_captured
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

  // APB wait states allowed to a failure map read
  localparam int unsigned ACK_BOUND = 8;

  // ==========================================================================
  // Result channel
  // ==========================================================================
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) in_ready)
  else $error("failure map not ready for a compare result");

  // The reset is sampled in the antecedent as well, because a result may be
  // presented in the last cycle of a reset and dropped.
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) rst_n && in_valid && !clear |=> busy)
  else $error("fmap_busy low with a result in the input register");

  // ==========================================================================
  // Register reads
  // ==========================================================================
  // rd_req may stay high for one cycle after rd_ack, and that cycle is not
  // a new request. The count runs on the block reset alone, like the register
  // read sequencer, so a soft reset does not restart it.
  localparam int unsigned WAIT_W = $clog2(ACK_BOUND + 2);

  logic              ack_seen;
  logic              waiting;
  logic [WAIT_W-1:0] wait_cycles;

  assign waiting = rd_req && !rd_ack && !ack_seen;

  always_ff @(posedge clk) begin
    if (!read_rst_n) begin
      ack_seen    <= 1'b0;
      wait_cycles <= '0;
    end else begin
      ack_seen <= rd_ack;
      if (!waiting) begin
        wait_cycles <= '0;
      end else if (wait_cycles != WAIT_W'(ACK_BOUND + 1)) begin
        wait_cycles <= wait_cycles + 1'b1;
      end
    end
  end

  // Every read, log words included
  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      waiting |-> wait_cycles < WAIT_W'(ACK_BOUND))
  else $error("failure map read not answered within %0d wait cycles", ACK_BOUND);

  a_address_held :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) waiting |=> $stable(
      rd_addr
  ))
  else $error("read address changed while waiting");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) rd_ack |=> !rd_ack)
  else $error("rd_ack held for two cycles");

  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) rd_ack |-> rd_req)
  else $error("rd_ack without a request");

  // ==========================================================================
  // Write errors
  // ==========================================================================
  a_first_error :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ev_write_error |-> werr_captured)
  else $error("write error event without a capture");

endmodule

bind ow_fmap ow_fmap_chk u_fmap_chk (
    .clk           (clk),
    .rst_n         (rst_n && bist_rst_n),
    .read_rst_n    (rst_n),
    .clear         (run.run_start),
    .in_valid      (result.valid),
    .in_ready      (result.ready),
    .busy          (run.fmap_busy),
    .rd_req        (ctl.rd_req),
    .rd_addr       (ctl.rd_addr),
    .rd_ack        (ctl.rd_ack),
    .ev_write_error(ctl.ev_write_error),
    .werr_captured (werr_valid)
);
