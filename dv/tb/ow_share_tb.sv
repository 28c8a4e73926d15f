// ============================================================================
// ow_share_tb.sv : flat-port wrapper of ow_share for cocotb
// ============================================================================

module ow_share_tb
  import ow_pkg::*;
#(
    parameter int unsigned WINDOWS_FLAT = WINDOWS * $bits(window_t),
    parameter int unsigned MAP_FLAT     = $bits(map_t),
    parameter int unsigned LANES        = 6,
    parameter int unsigned LANE_ADDR_W  = LANES * AXI_ADDR_W,
    parameter int unsigned LANE_RANK_W  = LANES * RANK_W,
    parameter int unsigned LANE_ROW_W   = LANES * ROW_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [             1:0] cfg_mode,
    input  logic [    WEIGHT_W-1:0] cfg_weight_tm,
    input  logic [    WEIGHT_W-1:0] cfg_weight_cpu,
    input  logic [     SHARE_W-1:0] cfg_share,
    input  logic                    windows_driven,
    input  logic                    map_driven,
    input  logic [    MAP_FLAT-1:0] cfg_map,
    input  logic [WINDOWS_FLAT-1:0] cfg_windows,
    input  logic                    cfg_window_commit,
    input  logic [     WINDOWS-1:0] cfg_window_changed,
    input  logic [     WINDOWS-1:0] cfg_window_new,
    input  logic                    run_start,
    input  logic                    run_active,
    input  logic                    run_engine_idle,
    input  logic [     WINDOWS-1:0] run_windows_busy,
    output logic                    run_mission_drained,
    output logic                    run_drain_busy,
    output logic                    run_fatal,
    output logic [             3:0] run_fatal_code,
    input  logic                    soft_reset,
    output logic                    soft_reset_busy,
    output logic [            31:0] stray_count,
    output logic                    ev_stray,
    output logic                    ev_outside,
    output logic [            31:0] violation_count,
    output logic [  AXI_ADDR_W-1:0] violation_addr,
    output logic                    ev_violation,
    output logic                    bist_outstanding,
    output logic                    drain_busy,
    output logic [     WINDOWS-1:0] windows_closed,
    input  logic                    bist_ar_valid,
    output logic                    bist_ar_ready,
    input  logic [   BIST_ID_W-1:0] bist_ar_id,
    input  logic [  AXI_ADDR_W-1:0] bist_ar_addr,
    input  logic                    bist_aw_valid,
    output logic                    bist_aw_ready,
    input  logic [   BIST_ID_W-1:0] bist_aw_id,
    input  logic [  AXI_ADDR_W-1:0] bist_aw_addr,
    input  logic                    bist_w_valid,
    output logic                    bist_w_ready,
    input  logic [  AXI_DATA_W-1:0] bist_w_data,
    input  logic [ AXI_CHECK_W-1:0] bist_w_check,
    output logic                    bist_r_valid,
    input  logic                    bist_r_ready,
    output logic [   BIST_ID_W-1:0] bist_r_id,
    output logic [  AXI_DATA_W-1:0] bist_r_data,
    output logic [ AXI_CHECK_W-1:0] bist_r_check,
    output logic [             1:0] bist_r_resp,
    output logic                    bist_r_last,
    output logic                    bist_b_valid,
    input  logic                    bist_b_ready,
    output logic [   BIST_ID_W-1:0] bist_b_id,
    output logic [             1:0] bist_b_resp,
    input  logic                    tm_axi_awvalid,
    output logic                    tm_axi_awready,
    input  logic [MISSION_ID_W-1:0] tm_axi_awid,
    input  logic [  AXI_ADDR_W-1:0] tm_axi_awaddr,
    input  logic [             7:0] tm_axi_awlen,
    input  logic [             2:0] tm_axi_awsize,
    input  logic [             1:0] tm_axi_awburst,
    input  logic                    tm_axi_awlock,
    input  logic [             3:0] tm_axi_awcache,
    input  logic [             2:0] tm_axi_awprot,
    input  logic [             3:0] tm_axi_awqos,
    input  logic                    tm_axi_wvalid,
    output logic                    tm_axi_wready,
    input  logic [  AXI_DATA_W-1:0] tm_axi_wdata,
    input  logic [  AXI_STRB_W-1:0] tm_axi_wstrb,
    input  logic                    tm_axi_wlast,
    output logic                    tm_axi_bvalid,
    input  logic                    tm_axi_bready,
    output logic [MISSION_ID_W-1:0] tm_axi_bid,
    output logic [             1:0] tm_axi_bresp,
    input  logic                    tm_axi_arvalid,
    output logic                    tm_axi_arready,
    input  logic [MISSION_ID_W-1:0] tm_axi_arid,
    input  logic [  AXI_ADDR_W-1:0] tm_axi_araddr,
    input  logic [             7:0] tm_axi_arlen,
    input  logic [             2:0] tm_axi_arsize,
    input  logic [             1:0] tm_axi_arburst,
    input  logic                    tm_axi_arlock,
    input  logic [             3:0] tm_axi_arcache,
    input  logic [             2:0] tm_axi_arprot,
    input  logic [             3:0] tm_axi_arqos,
    output logic                    tm_axi_rvalid,
    input  logic                    tm_axi_rready,
    output logic [MISSION_ID_W-1:0] tm_axi_rid,
    output logic [  AXI_DATA_W-1:0] tm_axi_rdata,
    output logic [             1:0] tm_axi_rresp,
    output logic                    tm_axi_rlast,
    input  logic                    cpu_axi_awvalid,
    output logic                    cpu_axi_awready,
    input  logic [MISSION_ID_W-1:0] cpu_axi_awid,
    input  logic [  AXI_ADDR_W-1:0] cpu_axi_awaddr,
    input  logic [             7:0] cpu_axi_awlen,
    input  logic [             2:0] cpu_axi_awsize,
    input  logic [             1:0] cpu_axi_awburst,
    input  logic                    cpu_axi_awlock,
    input  logic [             3:0] cpu_axi_awcache,
    input  logic [             2:0] cpu_axi_awprot,
    input  logic [             3:0] cpu_axi_awqos,
    input  logic                    cpu_axi_wvalid,
    output logic                    cpu_axi_wready,
    input  logic [  AXI_DATA_W-1:0] cpu_axi_wdata,
    input  logic [  AXI_STRB_W-1:0] cpu_axi_wstrb,
    input  logic                    cpu_axi_wlast,
    output logic                    cpu_axi_bvalid,
    input  logic                    cpu_axi_bready,
    output logic [MISSION_ID_W-1:0] cpu_axi_bid,
    output logic [             1:0] cpu_axi_bresp,
    input  logic                    cpu_axi_arvalid,
    output logic                    cpu_axi_arready,
    input  logic [MISSION_ID_W-1:0] cpu_axi_arid,
    input  logic [  AXI_ADDR_W-1:0] cpu_axi_araddr,
    input  logic [             7:0] cpu_axi_arlen,
    input  logic [             2:0] cpu_axi_arsize,
    input  logic [             1:0] cpu_axi_arburst,
    input  logic                    cpu_axi_arlock,
    input  logic [             3:0] cpu_axi_arcache,
    input  logic [             2:0] cpu_axi_arprot,
    input  logic [             3:0] cpu_axi_arqos,
    output logic                    cpu_axi_rvalid,
    input  logic                    cpu_axi_rready,
    output logic [MISSION_ID_W-1:0] cpu_axi_rid,
    output logic [  AXI_DATA_W-1:0] cpu_axi_rdata,
    output logic [             1:0] cpu_axi_rresp,
    output logic                    cpu_axi_rlast,
    output logic                    ddr_axi_awvalid,
    input  logic                    ddr_axi_awready,
    output logic [    DDR_ID_W-1:0] ddr_axi_awid,
    output logic [  AXI_ADDR_W-1:0] ddr_axi_awaddr,
    output logic [             7:0] ddr_axi_awlen,
    output logic [             2:0] ddr_axi_awsize,
    output logic [             1:0] ddr_axi_awburst,
    output logic                    ddr_axi_awlock,
    output logic [             3:0] ddr_axi_awcache,
    output logic [             2:0] ddr_axi_awprot,
    output logic [             3:0] ddr_axi_awqos,
    output logic                    ddr_axi_awuser,
    output logic                    ddr_axi_wvalid,
    input  logic                    ddr_axi_wready,
    output logic [  AXI_DATA_W-1:0] ddr_axi_wdata,
    output logic [  AXI_STRB_W-1:0] ddr_axi_wstrb,
    output logic                    ddr_axi_wlast,
    output logic [ AXI_CHECK_W-1:0] ddr_axi_wuser,
    input  logic                    ddr_axi_bvalid,
    output logic                    ddr_axi_bready,
    input  logic [    DDR_ID_W-1:0] ddr_axi_bid,
    input  logic [             1:0] ddr_axi_bresp,
    output logic                    ddr_axi_arvalid,
    input  logic                    ddr_axi_arready,
    output logic [    DDR_ID_W-1:0] ddr_axi_arid,
    output logic [  AXI_ADDR_W-1:0] ddr_axi_araddr,
    output logic [             7:0] ddr_axi_arlen,
    output logic [             2:0] ddr_axi_arsize,
    output logic [             1:0] ddr_axi_arburst,
    output logic                    ddr_axi_arlock,
    output logic [             3:0] ddr_axi_arcache,
    output logic [             2:0] ddr_axi_arprot,
    output logic [             3:0] ddr_axi_arqos,
    output logic                    ddr_axi_aruser,
    input  logic                    ddr_axi_rvalid,
    output logic                    ddr_axi_rready,
    input  logic [    DDR_ID_W-1:0] ddr_axi_rid,
    input  logic [  AXI_DATA_W-1:0] ddr_axi_rdata,
    input  logic [             1:0] ddr_axi_rresp,
    input  logic                    ddr_axi_rlast,
    input  logic [ AXI_CHECK_W-1:0] ddr_axi_ruser,
    output logic [             1:0] probe_ar_waiting,
    output logic [             1:0] probe_aw_waiting,
    output logic [             1:0] probe_ar_grant,
    output logic [             1:0] probe_ar_held,
    output logic [             1:0] probe_aw_held,
    output logic [             1:0] probe_aw_grant,
    output logic                    probe_worder_room,
    output logic [            11:0] probe_bucket_level,
    output logic [             1:0] probe_ar_forward,
    output logic [             1:0] probe_aw_forward,
    output logic [ LANE_ADDR_W-1:0] probe_lane_addr,
    output logic [ LANE_RANK_W-1:0] probe_lane_rank,
    output logic [  LANE_ROW_W-1:0] probe_lane_row
);

  // ==========================================================================
  // Defaults for tests that leave the windows undriven
  // ==========================================================================
  // The map is the reset map of the interface specification. With the window
  // inputs not driven, the set holds one window over all of rank 3, no commit
  // comes and the engine is idle.
  localparam int unsigned AXI_COL = 6;
  localparam int unsigned AXI_BG = 13;
  localparam int unsigned AXI_BA = 15;
  localparam int unsigned AXI_ROW = 17;
  localparam int unsigned AXI_RANK = 34;
  localparam logic [RANK_W-1:0] DEFAULT_RANK = RANK_W'(3);
  localparam window_t DEFAULT_WINDOW = '{
      valid: 1'b1,
      rank: DEFAULT_RANK,
      row_first: '0,
      row_last: '1
  };
  localparam window_t [WINDOWS-1:0] DEFAULT_WINDOWS = {
    DEFAULT_WINDOW, {(WINDOWS - 1) {window_t'('0)}}
  };

  // With the windows undriven, BIST requests enter ow_share in rank 3 inside
  // the default window and reach the controller with the rank bits cleared,
  // so tests without windows see their own BIST addresses. Their mission
  // addresses stay below the rank bits.
  localparam logic [AXI_ADDR_W-1:0] DEFAULT_RANK_BITS = AXI_ADDR_W'(DEFAULT_RANK) << AXI_RANK;

  function automatic map_t tb_map();
    map_t selects;
    for (int index = 0; index < COL_W; index++) begin
      selects[PHYS_COL_LSB+index] = MAP_SEL_W'(AXI_COL + index);
    end
    for (int index = 0; index < ROW_W; index++) begin
      selects[PHYS_ROW_LSB+index] = MAP_SEL_W'(AXI_ROW + index);
    end
    for (int index = 0; index < BA_W; index++) begin
      selects[PHYS_BA_LSB+index] = MAP_SEL_W'(AXI_BA + index);
    end
    for (int index = 0; index < BG_W; index++) begin
      selects[PHYS_BG_LSB+index] = MAP_SEL_W'(AXI_BG + index);
    end
    for (int index = 0; index < RANK_W; index++) begin
      selects[PHYS_RANK_LSB+index] = MAP_SEL_W'(AXI_RANK + index);
    end
    return selects;
  endfunction

  localparam map_t TB_MAP = tb_map();

  // Tests without windows set windows_driven to 0 and get the defaults
  logic driven;

  assign driven = windows_driven === 1'b1;

  // ==========================================================================
  // Interfaces
  // ==========================================================================
  ow_cfg_if cfg ();
  ow_run_if run ();
  ow_share_ctl_if ctl ();
  ow_bist_axi_if bist ();
  ow_axi_if #(.ID_W(MISSION_ID_W)) tm ();
  ow_axi_if #(.ID_W(MISSION_ID_W)) cpu ();
  ow_axi_if #(.ID_W(DDR_ID_W)) ddr ();

  // ==========================================================================
  // Configuration and run control
  // ==========================================================================
  assign cfg.mode             = mode_e'(cfg_mode);
  assign cfg.seed             = '0;
  assign cfg.bg_word          = '0;
  assign cfg.geometry         = '0;
  assign cfg.ranges           = '0;
  assign cfg.map              = (map_driven === 1'b1) ? map_t'(cfg_map) : TB_MAP;
  assign cfg.diag_index       = '0;
  assign cfg.weight_tm        = cfg_weight_tm;
  assign cfg.weight_cpu       = cfg_weight_cpu;
  assign cfg.share            = cfg_share;
  assign cfg.lane_threshold   = '0;
  assign cfg.row_threshold    = '0;
  assign cfg.col_threshold    = '0;
  assign cfg.bitmap_rank      = '0;
  assign cfg.bitmap_row_first = '0;
  assign cfg.windows          = driven ? cfg_windows : DEFAULT_WINDOWS;
  assign cfg.window_commit    = driven && cfg_window_commit;
  assign cfg.window_changed   = driven ? cfg_window_changed : '0;
  assign cfg.window_new       = driven ? cfg_window_new : '0;

  assign run.run_start        = run_start;
  assign run.run_active       = run_active;
  assign run.engine_idle      = driven ? run_engine_idle : 1'b1;
  assign run.windows_busy     = driven ? run_windows_busy : '0;
  assign run.addr_idle        = 1'b1;
  assign run.halt             = 1'b0;
  assign run.issue_idle       = 1'b1;
  assign run.cmp_busy         = 1'b0;
  assign run.fmap_busy        = 1'b0;
  assign run_mission_drained  = run.mission_drained;
  assign run_drain_busy       = run.drain_busy;
  assign run_fatal            = run.fatal;
  assign run_fatal_code       = run.fatal_code;

  assign ctl.soft_reset       = soft_reset;
  assign soft_reset_busy      = ctl.soft_reset_busy;
  assign stray_count          = ctl.stray_count;
  assign ev_stray             = ctl.ev_stray;
  assign ev_outside           = ctl.ev_outside;
  assign violation_count      = ctl.violation_count;
  assign violation_addr       = ctl.violation_addr;
  assign bist_outstanding     = ctl.bist_outstanding;
  assign ev_violation         = ctl.ev_violation;
  assign drain_busy           = ctl.drain_busy;
  assign windows_closed       = ctl.windows_closed;

  // ==========================================================================
  // BIST port
  // ==========================================================================
  assign bist.ar_valid   = bist_ar_valid;
  assign bist_ar_ready   = bist.ar_ready;
  assign bist.ar_id      = bist_ar_id;
  assign bist.ar_addr    = driven ? bist_ar_addr : bist_ar_addr | DEFAULT_RANK_BITS;
  assign bist.aw_valid   = bist_aw_valid;
  assign bist_aw_ready   = bist.aw_ready;
  assign bist.aw_id      = bist_aw_id;
  assign bist.aw_addr    = driven ? bist_aw_addr : bist_aw_addr | DEFAULT_RANK_BITS;
  assign bist.w_valid    = bist_w_valid;
  assign bist_w_ready    = bist.w_ready;
  assign bist.w_data     = bist_w_data;
  assign bist.w_check    = bist_w_check;
  assign bist_r_valid    = bist.r_valid;
  assign bist.r_ready    = bist_r_ready;
  assign bist_r_id       = bist.r_id;
  assign bist_r_data     = bist.r_data;
  assign bist_r_check    = bist.r_check;
  assign bist_r_resp     = bist.r_resp;
  assign bist_r_last     = bist.r_last;
  assign bist_b_valid    = bist.b_valid;
  assign bist.b_ready    = bist_b_ready;
  assign bist_b_id       = bist.b_id;
  assign bist_b_resp     = bist.b_resp;

  // ==========================================================================
  // Traffic manager port
  // ==========================================================================
  assign tm.awvalid      = tm_axi_awvalid;
  assign tm_axi_awready  = tm.awready;
  assign tm.awid         = tm_axi_awid;
  assign tm.awaddr       = tm_axi_awaddr;
  assign tm.awlen        = tm_axi_awlen;
  assign tm.awsize       = tm_axi_awsize;
  assign tm.awburst      = tm_axi_awburst;
  assign tm.awlock       = tm_axi_awlock;
  assign tm.awcache      = tm_axi_awcache;
  assign tm.awprot       = tm_axi_awprot;
  assign tm.awqos        = tm_axi_awqos;
  assign tm.wvalid       = tm_axi_wvalid;
  assign tm_axi_wready   = tm.wready;
  assign tm.wdata        = tm_axi_wdata;
  assign tm.wstrb        = tm_axi_wstrb;
  assign tm.wlast        = tm_axi_wlast;
  assign tm_axi_bvalid   = tm.bvalid;
  assign tm.bready       = tm_axi_bready;
  assign tm_axi_bid      = tm.bid;
  assign tm_axi_bresp    = tm.bresp;
  assign tm.arvalid      = tm_axi_arvalid;
  assign tm_axi_arready  = tm.arready;
  assign tm.arid         = tm_axi_arid;
  assign tm.araddr       = tm_axi_araddr;
  assign tm.arlen        = tm_axi_arlen;
  assign tm.arsize       = tm_axi_arsize;
  assign tm.arburst      = tm_axi_arburst;
  assign tm.arlock       = tm_axi_arlock;
  assign tm.arcache      = tm_axi_arcache;
  assign tm.arprot       = tm_axi_arprot;
  assign tm.arqos        = tm_axi_arqos;
  assign tm_axi_rvalid   = tm.rvalid;
  assign tm.rready       = tm_axi_rready;
  assign tm_axi_rid      = tm.rid;
  assign tm_axi_rdata    = tm.rdata;
  assign tm_axi_rresp    = tm.rresp;
  assign tm_axi_rlast    = tm.rlast;
  assign tm.awuser       = 1'b0;
  assign tm.aruser       = 1'b0;
  assign tm.wuser        = '0;

  // ==========================================================================
  // Control CPU port
  // ==========================================================================
  assign cpu.awvalid     = cpu_axi_awvalid;
  assign cpu_axi_awready = cpu.awready;
  assign cpu.awid        = cpu_axi_awid;
  assign cpu.awaddr      = cpu_axi_awaddr;
  assign cpu.awlen       = cpu_axi_awlen;
  assign cpu.awsize      = cpu_axi_awsize;
  assign cpu.awburst     = cpu_axi_awburst;
  assign cpu.awlock      = cpu_axi_awlock;
  assign cpu.awcache     = cpu_axi_awcache;
  assign cpu.awprot      = cpu_axi_awprot;
  assign cpu.awqos       = cpu_axi_awqos;
  assign cpu.wvalid      = cpu_axi_wvalid;
  assign cpu_axi_wready  = cpu.wready;
  assign cpu.wdata       = cpu_axi_wdata;
  assign cpu.wstrb       = cpu_axi_wstrb;
  assign cpu.wlast       = cpu_axi_wlast;
  assign cpu_axi_bvalid  = cpu.bvalid;
  assign cpu.bready      = cpu_axi_bready;
  assign cpu_axi_bid     = cpu.bid;
  assign cpu_axi_bresp   = cpu.bresp;
  assign cpu.arvalid     = cpu_axi_arvalid;
  assign cpu_axi_arready = cpu.arready;
  assign cpu.arid        = cpu_axi_arid;
  assign cpu.araddr      = cpu_axi_araddr;
  assign cpu.arlen       = cpu_axi_arlen;
  assign cpu.arsize      = cpu_axi_arsize;
  assign cpu.arburst     = cpu_axi_arburst;
  assign cpu.arlock      = cpu_axi_arlock;
  assign cpu.arcache     = cpu_axi_arcache;
  assign cpu.arprot      = cpu_axi_arprot;
  assign cpu.arqos       = cpu_axi_arqos;
  assign cpu_axi_rvalid  = cpu.rvalid;
  assign cpu.rready      = cpu_axi_rready;
  assign cpu_axi_rid     = cpu.rid;
  assign cpu_axi_rdata   = cpu.rdata;
  assign cpu_axi_rresp   = cpu.rresp;
  assign cpu_axi_rlast   = cpu.rlast;
  assign cpu.awuser      = 1'b0;
  assign cpu.aruser      = 1'b0;
  assign cpu.wuser       = '0;

  // ==========================================================================
  // Controller port
  // ==========================================================================
  assign ddr_axi_awvalid = ddr.awvalid;
  assign ddr.awready     = ddr_axi_awready;
  assign ddr_axi_awid    = ddr.awid;
  assign ddr_axi_awaddr  = driven ? ddr.awaddr : ddr.awaddr & ~DEFAULT_RANK_BITS;
  assign ddr_axi_awlen   = ddr.awlen;
  assign ddr_axi_awsize  = ddr.awsize;
  assign ddr_axi_awburst = ddr.awburst;
  assign ddr_axi_awlock  = ddr.awlock;
  assign ddr_axi_awcache = ddr.awcache;
  assign ddr_axi_awprot  = ddr.awprot;
  assign ddr_axi_awqos   = ddr.awqos;
  assign ddr_axi_awuser  = ddr.awuser;
  assign ddr_axi_wvalid  = ddr.wvalid;
  assign ddr.wready      = ddr_axi_wready;
  assign ddr_axi_wdata   = ddr.wdata;
  assign ddr_axi_wstrb   = ddr.wstrb;
  assign ddr_axi_wlast   = ddr.wlast;
  assign ddr_axi_wuser   = ddr.wuser;
  assign ddr.bvalid      = ddr_axi_bvalid;
  assign ddr_axi_bready  = ddr.bready;
  assign ddr.bid         = ddr_axi_bid;
  assign ddr.bresp       = ddr_axi_bresp;
  assign ddr_axi_arvalid = ddr.arvalid;
  assign ddr.arready     = ddr_axi_arready;
  assign ddr_axi_arid    = ddr.arid;
  assign ddr_axi_araddr  = driven ? ddr.araddr : ddr.araddr & ~DEFAULT_RANK_BITS;
  assign ddr_axi_arlen   = ddr.arlen;
  assign ddr_axi_arsize  = ddr.arsize;
  assign ddr_axi_arburst = ddr.arburst;
  assign ddr_axi_arlock  = ddr.arlock;
  assign ddr_axi_arcache = ddr.arcache;
  assign ddr_axi_arprot  = ddr.arprot;
  assign ddr_axi_arqos   = ddr.arqos;
  assign ddr_axi_aruser  = ddr.aruser;
  assign ddr.rvalid      = ddr_axi_rvalid;
  assign ddr_axi_rready  = ddr.rready;
  assign ddr.rid         = ddr_axi_rid;
  assign ddr.rdata       = ddr_axi_rdata;
  assign ddr.rresp       = ddr_axi_rresp;
  assign ddr.rlast       = ddr_axi_rlast;
  assign ddr.ruser       = ddr_axi_ruser;

  // ==========================================================================
  // Unit
  // ==========================================================================
  ow_share u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .run  (run.share),
      .ctl  (ctl.share),
      .bist (bist.slave),
      .tm   (tm.slave),
      .cpu  (cpu.slave),
      .ddr  (ddr.master)
  );

  // ==========================================================================
  // Probes for the wait measurement
  // ==========================================================================
  // A head waits once it could be granted: at the head of its input stage,
  // for AW with its first W beat in the port, and not held by a full local
  // responder queue or by its ID at the outstanding limit.
  logic [1:0] aw_first_beat;

  assign aw_first_beat = {u_dut.w_credit[1] != '0, u_dut.w_credit[0] != '0};

  logic [1:0] ar_local;
  logic [1:0] aw_local;

  assign ar_local = u_dut.ar_refuse;
  assign aw_local = u_dut.aw_refuse;
  assign probe_ar_waiting = u_dut.ar_valid & u_dut.ar_seq_room & (~ar_local | u_dut.r_local_room);
  assign probe_aw_waiting  = u_dut.aw_present & aw_first_beat & u_dut.aw_seq_room
      & (~aw_local | u_dut.b_local_room);
  assign probe_ar_held = u_dut.ar_valid & ~probe_ar_waiting;
  assign probe_aw_held = u_dut.aw_present & aw_first_beat & ~probe_aw_waiting;
  assign probe_ar_grant = u_dut.ar_grant;
  assign probe_aw_grant = u_dut.aw_grant;
  assign probe_worder_room = u_dut.worder_room;
  assign probe_bucket_level = u_dut.bucket_level;
  assign probe_ar_forward = u_dut.ar_forward_grant;
  assign probe_aw_forward = u_dut.aw_forward_grant;

  // Firewall decode lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_probe
    assign probe_lane_addr[lane*AXI_ADDR_W+:AXI_ADDR_W] = u_dut.fwdec.addr[lane];
    assign probe_lane_rank[lane*RANK_W+:RANK_W]         = u_dut.fwdec.rank[lane];
    assign probe_lane_row[lane*ROW_W+:ROW_W]            = u_dut.fwdec.row[lane];
  end

endmodule
