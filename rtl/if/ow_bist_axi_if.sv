// ============================================================================
// ow_bist_axi_if.sv : BIST AXI channels between issue and share
// ============================================================================

// Single-beat bursts only. ow_share adds length, size, burst, the raw flag,
// WSTRB and WLAST on the controller side.
interface ow_bist_axi_if;
  import ow_pkg::*;

  // Read address
  logic                   ar_valid;
  logic                   ar_ready;
  logic [BIST_ID_W-1:0]   ar_id;
  logic [AXI_ADDR_W-1:0]  ar_addr;

  // Write address
  logic                   aw_valid;
  logic                   aw_ready;
  logic [BIST_ID_W-1:0]   aw_id;
  logic [AXI_ADDR_W-1:0]  aw_addr;

  // Write data
  logic                   w_valid;
  logic                   w_ready;
  logic [AXI_DATA_W-1:0]  w_data;
  logic [AXI_CHECK_W-1:0] w_check;

  // Read data
  logic                   r_valid;
  logic                   r_ready;
  logic [BIST_ID_W-1:0]   r_id;
  logic [AXI_DATA_W-1:0]  r_data;
  logic [AXI_CHECK_W-1:0] r_check;
  logic [1:0]             r_resp;
  logic                   r_last;

  // Write response
  logic                   b_valid;
  logic                   b_ready;
  logic [BIST_ID_W-1:0]   b_id;
  logic [1:0]             b_resp;

  modport master(
      output ar_valid, output ar_id, output ar_addr, input ar_ready,
      output aw_valid, output aw_id, output aw_addr, input aw_ready,
      output w_valid, output w_data, output w_check, input w_ready,
      input r_valid, input r_id, input r_data, input r_check, input r_resp, input r_last,
      output r_ready,
      input b_valid, input b_id, input b_resp, output b_ready
  );

  modport slave(
      input ar_valid, input ar_id, input ar_addr, output ar_ready,
      input aw_valid, input aw_id, input aw_addr, output aw_ready,
      input w_valid, input w_data, input w_check, output w_ready,
      output r_valid, output r_id, output r_data, output r_check, output r_resp, output r_last,
      input r_ready,
      output b_valid, output b_id, output b_resp, input b_ready
  );

  modport monitor(
      input ar_valid, input ar_id, input ar_addr, input ar_ready,
      input aw_valid, input aw_id, input aw_addr, input aw_ready,
      input w_valid, input w_data, input w_check, input w_ready,
      input r_valid, input r_id, input r_data, input r_check, input r_resp, input r_last,
      input r_ready,
      input b_valid, input b_id, input b_resp, input b_ready
  );
endinterface
