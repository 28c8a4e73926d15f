// ============================================================================
// ow_share_bist.sv : BIST ID tracking, soft reset and response registers
// ============================================================================

module ow_share_bist
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    // Grants
    input logic                 ar_grant,
    input logic [BIST_ID_W-1:0] ar_id,
    input logic                 aw_grant,
    input logic [BIST_ID_W-1:0] aw_id,

    // Responses from the routers
    input logic                   r_deliver,
    input logic                   r_retire,
    input logic [  BIST_ID_W-1:0] r_id,
    input logic [ AXI_DATA_W-1:0] r_data,
    input logic [AXI_CHECK_W-1:0] r_check,
    input logic [            1:0] r_resp,
    input logic                   r_last,
    input logic                   b_deliver,
    input logic                   b_retire,
    input logic [  BIST_ID_W-1:0] b_id,
    input logic [            1:0] b_resp,

    // Tracking
    output logic [ READ_IDS-1:0] read_outstanding,
    output logic [WRITE_IDS-1:0] write_outstanding,
    output logic                 flush,
    output logic                 soft_reset_busy,

    // Responses to issue
    output logic                   r_valid,
    output logic [  BIST_ID_W-1:0] bist_r_id,
    output logic [ AXI_DATA_W-1:0] bist_r_data,
    output logic [AXI_CHECK_W-1:0] bist_r_check,
    output logic [            1:0] bist_r_resp,
    output logic                   bist_r_last,
    output logic                   b_valid,
    output logic [  BIST_ID_W-1:0] bist_b_id,
    output logic [            1:0] bist_b_resp
);

  // Write IDs stop at WRITE_IDS, so the top ID bit is only checked
  logic unused_aw_id;

  assign unused_aw_id = aw_id[BIST_ID_W-1];

  // ==========================================================================
  // One bit per ID
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_outstanding  <= '0;
      write_outstanding <= '0;
    end else begin
      if (ar_grant) begin
        read_outstanding[ar_id] <= 1'b1;
      end
      if (r_retire) begin
        read_outstanding[r_id] <= 1'b0;
      end
      if (aw_grant) begin
        write_outstanding[aw_id[WRITE_ID_W-1:0]] <= 1'b1;
      end
      if (b_retire) begin
        write_outstanding[b_id[WRITE_ID_W-1:0]] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Soft reset
  // ==========================================================================
  // Responses to IDs issued before the soft reset are retired here and never
  // reach issue, which has forgotten them. Busy ends when the last one is in.
  logic any_outstanding;

  assign any_outstanding = (read_outstanding != '0) || (write_outstanding != '0);
  assign flush           = soft_reset || soft_reset_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_reset_busy <= 1'b0;
    end else begin
      soft_reset_busy <= soft_reset || (soft_reset_busy && any_outstanding);
    end
  end

  // ==========================================================================
  // Response registers
  // ==========================================================================
  // Issue takes every R and B beat, so these registers have no ready.
  logic bist_r_valid;
  logic bist_b_valid;

  assign r_valid = bist_r_valid && rst_n;
  assign b_valid = bist_b_valid && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bist_r_valid <= 1'b0;
      bist_b_valid <= 1'b0;
    end else begin
      bist_r_valid <= r_deliver;
      bist_b_valid <= b_deliver;
    end
  end

  always_ff @(posedge clk) begin
    if (r_deliver) begin
      bist_r_id    <= r_id;
      bist_r_data  <= r_data;
      bist_r_check <= r_check;
      bist_r_resp  <= r_resp;
      bist_r_last  <= r_last;
    end
    if (b_deliver) begin
      bist_b_id   <= b_id;
      bist_b_resp <= b_resp;
    end
  end

endmodule
