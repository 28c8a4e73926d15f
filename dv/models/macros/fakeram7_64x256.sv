// ============================================================================
// fakeram7_64x256.sv : simulation model of the 64x256 single-port RAM
// ============================================================================

module fakeram7_64x256 (
    input  logic         clk,
    output logic [255:0] rd_out,
    input  logic         we_in,
    input  logic         ce_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in
);

  logic [255:0] words[64];

  // Write cycles leave the output register unchanged
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      words[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= words[addr_in];
    end
  end

endmodule
