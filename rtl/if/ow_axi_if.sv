// ============================================================================
// ow_axi_if.sv : full AXI4 channel set for the block's ports
// ============================================================================

// The user fields exist on the controller port only. Mission ports tie them
// to zero at the top level.
interface ow_axi_if #(
    parameter int unsigned ID_W = 4
);
  import ow_pkg::*;

  // Write address
  logic                   awvalid;
  logic                   awready;
  logic [ID_W-1:0]        awid;
  logic [AXI_ADDR_W-1:0]  awaddr;
  logic [7:0]             awlen;
  logic [2:0]             awsize;
  logic [1:0]             awburst;
  logic                   awlock;
  logic [3:0]             awcache;
  logic [2:0]             awprot;
  logic [3:0]             awqos;
  logic                   awuser;

  // Write data
  logic                   wvalid;
  logic                   wready;
  logic [AXI_DATA_W-1:0]  wdata;
  logic [AXI_STRB_W-1:0]  wstrb;
  logic                   wlast;
  logic [AXI_CHECK_W-1:0] wuser;

  // Write response
  logic                   bvalid;
  logic                   bready;
  logic [ID_W-1:0]        bid;
  logic [1:0]             bresp;

  // Read address
  logic                   arvalid;
  logic                   arready;
  logic [ID_W-1:0]        arid;
  logic [AXI_ADDR_W-1:0]  araddr;
  logic [7:0]             arlen;
  logic [2:0]             arsize;
  logic [1:0]             arburst;
  logic                   arlock;
  logic [3:0]             arcache;
  logic [2:0]             arprot;
  logic [3:0]             arqos;
  logic                   aruser;

  // Read data
  logic                   rvalid;
  logic                   rready;
  logic [ID_W-1:0]        rid;
  logic [AXI_DATA_W-1:0]  rdata;
  logic [1:0]             rresp;
  logic                   rlast;
  logic [AXI_CHECK_W-1:0] ruser;

  modport master(
      output awvalid, output awid, output awaddr, output awlen, output awsize, output awburst,
      output awlock, output awcache, output awprot, output awqos, output awuser, input awready,
      output wvalid, output wdata, output wstrb, output wlast, output wuser, input wready,
      input bvalid, input bid, input bresp, output bready,
      output arvalid, output arid, output araddr, output arlen, output arsize, output arburst,
      output arlock, output arcache, output arprot, output arqos, output aruser, input arready,
      input rvalid, input rid, input rdata, input rresp, input rlast, input ruser, output rready
  );

  modport slave(
      input awvalid, input awid, input awaddr, input awlen, input awsize, input awburst,
      input awlock, input awcache, input awprot, input awqos, input awuser, output awready,
      input wvalid, input wdata, input wstrb, input wlast, input wuser, output wready,
      output bvalid, output bid, output bresp, input bready,
      input arvalid, input arid, input araddr, input arlen, input arsize, input arburst,
      input arlock, input arcache, input arprot, input arqos, input aruser, output arready,
      output rvalid, output rid, output rdata, output rresp, output rlast, output ruser, input rready
  );

  modport monitor(
      input awvalid, input awid, input awaddr, input awlen, input awsize, input awburst,
      input awlock, input awcache, input awprot, input awqos, input awuser, input awready,
      input wvalid, input wdata, input wstrb, input wlast, input wuser, input wready,
      input bvalid, input bid, input bresp, input bready,
      input arvalid, input arid, input araddr, input arlen, input arsize, input arburst,
      input arlock, input arcache, input arprot, input arqos, input aruser, input arready,
      input rvalid, input rid, input rdata, input rresp, input rlast, input ruser, input rready
  );
endinterface
