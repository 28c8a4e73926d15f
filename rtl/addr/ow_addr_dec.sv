// ============================================================================
// ow_addr_dec.sv : AXI to physical address through the bit map
// ============================================================================

module ow_addr_dec
  import ow_pkg::*;
(
    input  map_t                   map,
    input  logic  [AXI_ADDR_W-1:0] addr,
    output phys_t                  phys
);

  logic [PHYS_W-1:0] phys_bits;

  // A select above the top AXI bit reads as zero
  always_comb begin
    phys_bits = '0;
    for (int i = 0; i < PHYS_W; i++) begin
      for (int j = 0; j < AXI_ADDR_W; j++) begin
        if (map[i] == MAP_SEL_W'(j)) begin
          phys_bits[i] = addr[j];
        end
      end
    end
  end

  assign phys = phys_bits;

endmodule
