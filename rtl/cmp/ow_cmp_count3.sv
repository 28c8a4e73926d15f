// ============================================================================
// ow_cmp_count3.sv : set-bit count saturating at three
// ============================================================================

module ow_cmp_count3 #(
    parameter int unsigned WIDTH = 72
) (
    input  logic [WIDTH-1:0] bits,
    output logic [      1:0] count
);

  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned LEAVES = 1 << LEVELS;

  // Balanced tree, reduced in place one level at a time. Node k of a level
  // reads nodes 2k and 2k+1 of the level below, which no lower k overwrites.
  always_comb begin
    logic [1:0] node[LEAVES];
    logic [2:0] sum;

    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      node[leaf] = (leaf < WIDTH) ? {1'b0, bits[leaf]} : 2'd0;
    end

    for (int level = LEVELS - 1; level >= 0; level--) begin
      for (int k = 0; k < (1 << level); k++) begin
        sum     = 3'(node[2*k]) + 3'(node[2*k+1]);
        node[k] = sum[2] ? 2'd3 : sum[1:0];
      end
    end

    count = node[0];
  end

endmodule
