// ============================================================================
// ow_fmap_werr.sv : write error count and first capture
// ============================================================================

module ow_fmap_werr
  import ow_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  in_valid,
    input  logic [ BIST_ID_W-1:0] in_id,
    input  logic [           1:0] in_resp,
    input  logic [AXI_ADDR_W-1:0] in_addr,
    output logic [          31:0] count,
    output logic                  captured,
    output logic [ BIST_ID_W-1:0] first_id,
    output logic [           1:0] first_resp,
    output logic [AXI_ADDR_W-1:0] first_addr,
    output logic                  ev_write_error
);

  logic error;

  assign error = in_valid && (in_resp != 2'b00);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count          <= '0;
      captured       <= 1'b0;
      first_id       <= '0;
      first_resp     <= '0;
      first_addr     <= '0;
      ev_write_error <= 1'b0;
    end else begin
      ev_write_error <= error && !captured;
      if (error && !(&count)) begin
        count <= count + 1'b1;
      end
      if (error && !captured) begin
        captured   <= 1'b1;
        first_id   <= in_id;
        first_resp <= in_resp;
        first_addr <= in_addr;
      end
    end
  end

endmodule
