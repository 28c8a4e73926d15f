// ============================================================================
// ow_top.sv : Owerri-MBIST top level with flat ports
// ============================================================================

module ow_top
  import ow_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,

    // APB registers
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [APB_ADDR_W-1:0]   apb_paddr,
    input  logic [31:0]             apb_pwdata,
    input  logic [3:0]              apb_pstrb,
    input  logic [2:0]              apb_pprot,
    output logic [31:0]             apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,
    output logic                    irq,

    // Traffic manager AXI4 slave
    input  logic                    tm_axi_awvalid,
    output logic                    tm_axi_awready,
    input  logic [MISSION_ID_W-1:0] tm_axi_awid,
    input  logic [AXI_ADDR_W-1:0]   tm_axi_awaddr,
    input  logic [7:0]              tm_axi_awlen,
    input  logic [2:0]              tm_axi_awsize,
    input  logic [1:0]              tm_axi_awburst,
    input  logic                    tm_axi_awlock,
    input  logic [3:0]              tm_axi_awcache,
    input  logic [2:0]              tm_axi_awprot,
    input  logic [3:0]              tm_axi_awqos,
    input  logic                    tm_axi_wvalid,
    output logic                    tm_axi_wready,
    input  logic [AXI_DATA_W-1:0]   tm_axi_wdata,
    input  logic [AXI_STRB_W-1:0]   tm_axi_wstrb,
    input  logic                    tm_axi_wlast,
    output logic                    tm_axi_bvalid,
    input  logic                    tm_axi_bready,
    output logic [MISSION_ID_W-1:0] tm_axi_bid,
    output logic [1:0]              tm_axi_bresp,
    input  logic                    tm_axi_arvalid,
    output logic                    tm_axi_arready,
    input  logic [MISSION_ID_W-1:0] tm_axi_arid,
    input  logic [AXI_ADDR_W-1:0]   tm_axi_araddr,
    input  logic [7:0]              tm_axi_arlen,
    input  logic [2:0]              tm_axi_arsize,
    input  logic [1:0]              tm_axi_arburst,
    input  logic                    tm_axi_arlock,
    input  logic [3:0]              tm_axi_arcache,
    input  logic [2:0]              tm_axi_arprot,
    input  logic [3:0]              tm_axi_arqos,
    output logic                    tm_axi_rvalid,
    input  logic                    tm_axi_rready,
    output logic [MISSION_ID_W-1:0] tm_axi_rid,
    output logic [AXI_DATA_W-1:0]   tm_axi_rdata,
    output logic [1:0]              tm_axi_rresp,
    output logic                    tm_axi_rlast,

    // Control CPU AXI4 slave
    input  logic                    cpu_axi_awvalid,
    output logic                    cpu_axi_awready,
    input  logic [MISSION_ID_W-1:0] cpu_axi_awid,
    input  logic [AXI_ADDR_W-1:0]   cpu_axi_awaddr,
    input  logic [7:0]              cpu_axi_awlen,
    input  logic [2:0]              cpu_axi_awsize,
    input  logic [1:0]              cpu_axi_awburst,
    input  logic                    cpu_axi_awlock,
    input  logic [3:0]              cpu_axi_awcache,
    input  logic [2:0]              cpu_axi_awprot,
    input  logic [3:0]              cpu_axi_awqos,
    input  logic                    cpu_axi_wvalid,
    output logic                    cpu_axi_wready,
    input  logic [AXI_DATA_W-1:0]   cpu_axi_wdata,
    input  logic [AXI_STRB_W-1:0]   cpu_axi_wstrb,
    input  logic                    cpu_axi_wlast,
    output logic                    cpu_axi_bvalid,
    input  logic                    cpu_axi_bready,
    output logic [MISSION_ID_W-1:0] cpu_axi_bid,
    output logic [1:0]              cpu_axi_bresp,
    input  logic                    cpu_axi_arvalid,
    output logic                    cpu_axi_arready,
    input  logic [MISSION_ID_W-1:0] cpu_axi_arid,
    input  logic [AXI_ADDR_W-1:0]   cpu_axi_araddr,
    input  logic [7:0]              cpu_axi_arlen,
    input  logic [2:0]              cpu_axi_arsize,
    input  logic [1:0]              cpu_axi_arburst,
    input  logic                    cpu_axi_arlock,
    input  logic [3:0]              cpu_axi_arcache,
    input  logic [2:0]              cpu_axi_arprot,
    input  logic [3:0]              cpu_axi_arqos,
    output logic                    cpu_axi_rvalid,
    input  logic                    cpu_axi_rready,
    output logic [MISSION_ID_W-1:0] cpu_axi_rid,
    output logic [AXI_DATA_W-1:0]   cpu_axi_rdata,
    output logic [1:0]              cpu_axi_rresp,
    output logic                    cpu_axi_rlast,

    // Controller AXI4 master
    output logic                    ddr_axi_awvalid,
    input  logic                    ddr_axi_awready,
    output logic [DDR_ID_W-1:0]     ddr_axi_awid,
    output logic [AXI_ADDR_W-1:0]   ddr_axi_awaddr,
    output logic [7:0]              ddr_axi_awlen,
    output logic [2:0]              ddr_axi_awsize,
    output logic [1:0]              ddr_axi_awburst,
    output logic                    ddr_axi_awlock,
    output logic [3:0]              ddr_axi_awcache,
    output logic [2:0]              ddr_axi_awprot,
    output logic [3:0]              ddr_axi_awqos,
    output logic                    ddr_axi_awuser,
    output logic                    ddr_axi_wvalid,
    input  logic                    ddr_axi_wready,
    output logic [AXI_DATA_W-1:0]   ddr_axi_wdata,
    output logic [AXI_STRB_W-1:0]   ddr_axi_wstrb,
    output logic                    ddr_axi_wlast,
    output logic [AXI_CHECK_W-1:0]  ddr_axi_wuser,
    input  logic                    ddr_axi_bvalid,
    output logic                    ddr_axi_bready,
    input  logic [DDR_ID_W-1:0]     ddr_axi_bid,
    input  logic [1:0]              ddr_axi_bresp,
    output logic                    ddr_axi_arvalid,
    input  logic                    ddr_axi_arready,
    output logic [DDR_ID_W-1:0]     ddr_axi_arid,
    output logic [AXI_ADDR_W-1:0]   ddr_axi_araddr,
    output logic [7:0]              ddr_axi_arlen,
    output logic [2:0]              ddr_axi_arsize,
    output logic [1:0]              ddr_axi_arburst,
    output logic                    ddr_axi_arlock,
    output logic [3:0]              ddr_axi_arcache,
    output logic [2:0]              ddr_axi_arprot,
    output logic [3:0]              ddr_axi_arqos,
    output logic                    ddr_axi_aruser,
    input  logic                    ddr_axi_rvalid,
    output logic                    ddr_axi_rready,
    input  logic [DDR_ID_W-1:0]     ddr_axi_rid,
    input  logic [AXI_DATA_W-1:0]   ddr_axi_rdata,
    input  logic [1:0]              ddr_axi_rresp,
    input  logic                    ddr_axi_rlast,
    input  logic [AXI_CHECK_W-1:0]  ddr_axi_ruser
);

  // ==========================================================================
  // Interfaces between units
  // ==========================================================================
  ow_axi_if #(.ID_W(MISSION_ID_W)) tm_axi ();
  ow_axi_if #(.ID_W(MISSION_ID_W)) cpu_axi ();
  ow_axi_if #(.ID_W(DDR_ID_W))     ddr_axi ();

  ow_cfg_if       cfg ();
  ow_prog_if      prog ();
  ow_seq_ctl_if   seq_ctl ();
  ow_share_ctl_if share_ctl ();
  ow_fmap_ctl_if  fmap_ctl ();
  ow_run_if       run ();
  ow_step_if      walk_step ();
  ow_step_if      issue_step ();
  ow_bist_axi_if  bist_axi ();
  ow_rret_if      read_return ();
  ow_rdec_if      read_decoded ();
  ow_cmp_if       compare ();
  ow_werr_if      write_error ();

  // BIST soft reset, held with the block reset
  logic bist_rst_n;

  // ==========================================================================
  // Flat ports to interfaces
  // ==========================================================================
  // tm_axi port
  assign tm_axi.awvalid  = tm_axi_awvalid;
  assign tm_axi_awready  = tm_axi.awready;
  assign tm_axi.awid     = tm_axi_awid;
  assign tm_axi.awaddr   = tm_axi_awaddr;
  assign tm_axi.awlen    = tm_axi_awlen;
  assign tm_axi.awsize   = tm_axi_awsize;
  assign tm_axi.awburst  = tm_axi_awburst;
  assign tm_axi.awlock   = tm_axi_awlock;
  assign tm_axi.awcache  = tm_axi_awcache;
  assign tm_axi.awprot   = tm_axi_awprot;
  assign tm_axi.awqos    = tm_axi_awqos;
  assign tm_axi.wvalid   = tm_axi_wvalid;
  assign tm_axi_wready   = tm_axi.wready;
  assign tm_axi.wdata    = tm_axi_wdata;
  assign tm_axi.wstrb    = tm_axi_wstrb;
  assign tm_axi.wlast    = tm_axi_wlast;
  assign tm_axi_bvalid   = tm_axi.bvalid;
  assign tm_axi.bready   = tm_axi_bready;
  assign tm_axi_bid      = tm_axi.bid;
  assign tm_axi_bresp    = tm_axi.bresp;
  assign tm_axi.arvalid  = tm_axi_arvalid;
  assign tm_axi_arready  = tm_axi.arready;
  assign tm_axi.arid     = tm_axi_arid;
  assign tm_axi.araddr   = tm_axi_araddr;
  assign tm_axi.arlen    = tm_axi_arlen;
  assign tm_axi.arsize   = tm_axi_arsize;
  assign tm_axi.arburst  = tm_axi_arburst;
  assign tm_axi.arlock   = tm_axi_arlock;
  assign tm_axi.arcache  = tm_axi_arcache;
  assign tm_axi.arprot   = tm_axi_arprot;
  assign tm_axi.arqos    = tm_axi_arqos;
  assign tm_axi_rvalid   = tm_axi.rvalid;
  assign tm_axi.rready   = tm_axi_rready;
  assign tm_axi_rid      = tm_axi.rid;
  assign tm_axi_rdata    = tm_axi.rdata;
  assign tm_axi_rresp    = tm_axi.rresp;
  assign tm_axi_rlast    = tm_axi.rlast;

  assign tm_axi.awuser = 1'b0;
  assign tm_axi.aruser = 1'b0;
  assign tm_axi.wuser  = '0;

  // cpu_axi port
  assign cpu_axi.awvalid  = cpu_axi_awvalid;
  assign cpu_axi_awready  = cpu_axi.awready;
  assign cpu_axi.awid     = cpu_axi_awid;
  assign cpu_axi.awaddr   = cpu_axi_awaddr;
  assign cpu_axi.awlen    = cpu_axi_awlen;
  assign cpu_axi.awsize   = cpu_axi_awsize;
  assign cpu_axi.awburst  = cpu_axi_awburst;
  assign cpu_axi.awlock   = cpu_axi_awlock;
  assign cpu_axi.awcache  = cpu_axi_awcache;
  assign cpu_axi.awprot   = cpu_axi_awprot;
  assign cpu_axi.awqos    = cpu_axi_awqos;
  assign cpu_axi.wvalid   = cpu_axi_wvalid;
  assign cpu_axi_wready   = cpu_axi.wready;
  assign cpu_axi.wdata    = cpu_axi_wdata;
  assign cpu_axi.wstrb    = cpu_axi_wstrb;
  assign cpu_axi.wlast    = cpu_axi_wlast;
  assign cpu_axi_bvalid   = cpu_axi.bvalid;
  assign cpu_axi.bready   = cpu_axi_bready;
  assign cpu_axi_bid      = cpu_axi.bid;
  assign cpu_axi_bresp    = cpu_axi.bresp;
  assign cpu_axi.arvalid  = cpu_axi_arvalid;
  assign cpu_axi_arready  = cpu_axi.arready;
  assign cpu_axi.arid     = cpu_axi_arid;
  assign cpu_axi.araddr   = cpu_axi_araddr;
  assign cpu_axi.arlen    = cpu_axi_arlen;
  assign cpu_axi.arsize   = cpu_axi_arsize;
  assign cpu_axi.arburst  = cpu_axi_arburst;
  assign cpu_axi.arlock   = cpu_axi_arlock;
  assign cpu_axi.arcache  = cpu_axi_arcache;
  assign cpu_axi.arprot   = cpu_axi_arprot;
  assign cpu_axi.arqos    = cpu_axi_arqos;
  assign cpu_axi_rvalid   = cpu_axi.rvalid;
  assign cpu_axi.rready   = cpu_axi_rready;
  assign cpu_axi_rid      = cpu_axi.rid;
  assign cpu_axi_rdata    = cpu_axi.rdata;
  assign cpu_axi_rresp    = cpu_axi.rresp;
  assign cpu_axi_rlast    = cpu_axi.rlast;

  assign cpu_axi.awuser = 1'b0;
  assign cpu_axi.aruser = 1'b0;
  assign cpu_axi.wuser  = '0;

  // ddr_axi port
  assign ddr_axi_awvalid  = ddr_axi.awvalid;
  assign ddr_axi.awready  = ddr_axi_awready;
  assign ddr_axi_awid     = ddr_axi.awid;
  assign ddr_axi_awaddr   = ddr_axi.awaddr;
  assign ddr_axi_awlen    = ddr_axi.awlen;
  assign ddr_axi_awsize   = ddr_axi.awsize;
  assign ddr_axi_awburst  = ddr_axi.awburst;
  assign ddr_axi_awlock   = ddr_axi.awlock;
  assign ddr_axi_awcache  = ddr_axi.awcache;
  assign ddr_axi_awprot   = ddr_axi.awprot;
  assign ddr_axi_awqos    = ddr_axi.awqos;
  assign ddr_axi_awuser   = ddr_axi.awuser;
  assign ddr_axi_wvalid   = ddr_axi.wvalid;
  assign ddr_axi.wready   = ddr_axi_wready;
  assign ddr_axi_wdata    = ddr_axi.wdata;
  assign ddr_axi_wstrb    = ddr_axi.wstrb;
  assign ddr_axi_wlast    = ddr_axi.wlast;
  assign ddr_axi_wuser    = ddr_axi.wuser;
  assign ddr_axi.bvalid   = ddr_axi_bvalid;
  assign ddr_axi_bready   = ddr_axi.bready;
  assign ddr_axi.bid      = ddr_axi_bid;
  assign ddr_axi.bresp    = ddr_axi_bresp;
  assign ddr_axi_arvalid  = ddr_axi.arvalid;
  assign ddr_axi.arready  = ddr_axi_arready;
  assign ddr_axi_arid     = ddr_axi.arid;
  assign ddr_axi_araddr   = ddr_axi.araddr;
  assign ddr_axi_arlen    = ddr_axi.arlen;
  assign ddr_axi_arsize   = ddr_axi.arsize;
  assign ddr_axi_arburst  = ddr_axi.arburst;
  assign ddr_axi_arlock   = ddr_axi.arlock;
  assign ddr_axi_arcache  = ddr_axi.arcache;
  assign ddr_axi_arprot   = ddr_axi.arprot;
  assign ddr_axi_arqos    = ddr_axi.arqos;
  assign ddr_axi_aruser   = ddr_axi.aruser;
  assign ddr_axi.rvalid   = ddr_axi_rvalid;
  assign ddr_axi_rready   = ddr_axi.rready;
  assign ddr_axi.rid      = ddr_axi_rid;
  assign ddr_axi.rdata    = ddr_axi_rdata;
  assign ddr_axi.rresp    = ddr_axi_rresp;
  assign ddr_axi.rlast    = ddr_axi_rlast;
  assign ddr_axi.ruser    = ddr_axi_ruser;
  // ==========================================================================
  // Units
  // ==========================================================================
  ow_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (apb_psel),
      .penable     (apb_penable),
      .pwrite      (apb_pwrite),
      .paddr       (apb_paddr),
      .pwdata      (apb_pwdata),
      .pstrb       (apb_pstrb),
      .pprot       (apb_pprot),
      .prdata      (apb_prdata),
      .pready      (apb_pready),
      .pslverr     (apb_pslverr),
      .irq         (irq),
      .bist_rst_n  (bist_rst_n),
      .cfg         (cfg.regs),
      .prog        (prog.regs),
      .seq_ctl     (seq_ctl.regs),
      .share_ctl   (share_ctl.regs),
      .fmap_ctl    (fmap_ctl.regs)
  );

  ow_seq u_seq (
      .clk         (clk),
      .rst_n       (bist_rst_n),
      .cfg         (cfg.unit),
      .prog        (prog.seq),
      .ctl         (seq_ctl.seq),
      .run         (run.seq),
      .step        (walk_step.source)
  );

  ow_addr u_addr (
      .clk         (clk),
      .rst_n       (bist_rst_n),
      .cfg         (cfg.unit),
      .step_in     (walk_step.sink),
      .step_out    (issue_step.source),
      .ret_in      (read_return.sink),
      .ret_out     (read_decoded.source),
      .run         (run.addr)
  );

  ow_issue u_issue (
      .clk         (clk),
      .rst_n       (bist_rst_n),
      .cfg         (cfg.unit),
      .run         (run.issue),
      .step        (issue_step.sink),
      .axi         (bist_axi.master),
      .ret         (read_return.source),
      .werr        (write_error.source)
  );

  ow_cmp u_cmp (
      .clk         (clk),
      .rst_n       (bist_rst_n),
      .cfg         (cfg.unit),
      .run         (run.cmp),
      .ret         (read_decoded.sink),
      .result      (compare.source)
  );

  ow_fmap u_fmap (
      .clk         (clk),
      .rst_n       (rst_n),
      .bist_rst_n  (bist_rst_n),
      .cfg         (cfg.unit),
      .run         (run.fmap),
      .result      (compare.sink),
      .werr        (write_error.sink),
      .ctl         (fmap_ctl.fmap)
  );

  ow_share u_share (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg.unit),
      .run         (run.share),
      .ctl         (share_ctl.share),
      .bist        (bist_axi.slave),
      .tm          (tm_axi.slave),
      .cpu         (cpu_axi.slave),
      .ddr         (ddr_axi.master)
  );

endmodule
