// ============================================================================
// ow_issue_first.sv : lowest set bit of a request vector
// ============================================================================

module ow_issue_first #(
    parameter  int unsigned WAYS    = 64,
    localparam int unsigned INDEX_W = $clog2(WAYS)
) (
    input  logic [   WAYS-1:0] request,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  // Each node of the tree keeps its lower half when that half has a request
  localparam int unsigned LEVELS = INDEX_W;
  localparam int unsigned LEAVES = 1 << LEVELS;

  logic [LEAVES-1:0] padded;

  assign padded = LEAVES'(request);

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;
    logic [NODES-1:0] node_found;

    if (level == 0) begin : g_tree
      assign node_found = padded;
    end else begin : g_tree
      logic [level-1:0] node_index[NODES];

      for (genvar node = 0; node < NODES; node++) begin : g_node
        logic low_found;
        logic high_found;

        assign low_found        = g_level[level-1].node_found[2*node];
        assign high_found       = g_level[level-1].node_found[2*node+1];
        assign node_found[node] = low_found || high_found;

        if (level == 1) begin : g_bit
          assign node_index[node] = !low_found;
        end else begin : g_bits
          assign node_index[node] = low_found ?
              {1'b0, g_level[level-1].g_tree.node_index[2*node]} :
              {1'b1, g_level[level-1].g_tree.node_index[2*node+1]};
        end
      end
    end
  end

  assign found = g_level[LEVELS].node_found[0];
  assign index = g_level[LEVELS].g_tree.node_index[0];

endmodule
