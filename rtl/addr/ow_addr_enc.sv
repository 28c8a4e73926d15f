// ============================================================================
// ow_addr_enc.sv : physical to AXI address through the bit map
// ============================================================================

module ow_addr_enc
  import ow_pkg::*;
(
    input  map_t                   map,
    input  phys_t                  phys,
    output logic  [AXI_ADDR_W-1:0] addr
);

  logic [PHYS_W-1:0] phys_bits;

  assign phys_bits = phys;

  // AXI bit j is the OR of the physical bits that select it, so an
  // unselected bit stays zero
  always_comb begin
    addr = '0;
    for (int j = 0; j < AXI_ADDR_W; j++) begin
      for (int i = 0; i < PHYS_W; i++) begin
        if (map[i] == MAP_SEL_W'(j)) begin
          addr[j] = addr[j] | phys_bits[i];
        end
      end
    end
  end

endmodule
